// Test-plan cover points of the reciprocal unit, bound into every ldg_recip
module ldg_cover_recip
  import ldg_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    in_valid_i,
    input logic [      NORM_W-1:0] in_x_i,
    input logic                    addr_valid_q,
    input logic                    addr_zero_q,
    input logic [RECIP_ADDR_W-1:0] addr_q
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Exact power of two, which addresses table entry 0
  recip_power_of_two :
  cover property (in_valid_i && in_x_i != '0 && (in_x_i & (in_x_i - 1'b1)) == '0);

  recip_top_entry :
  cover property (addr_valid_q && !addr_zero_q && addr_q == '1);

endmodule

bind ldg_recip ldg_cover_recip u_cover (.*);
