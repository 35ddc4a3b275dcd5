// Test-plan cover point of the reorder buffer, bound into every ldg_reorder
module ldg_cover_reorder
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT,
    parameter int unsigned CreditW = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic meta_valid_i,
    input logic [CreditW-1:0] credit_o
);

  localparam int unsigned Depth = CFG.reorder_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // Entries admitted whose credit has not come back, credits returned as a count
  logic [CountW-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountW'(meta_valid_i) - CountW'(credit_o);
    end
  end

  reorder_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) held_q == CountW'(Depth));

endmodule

bind ldg_reorder ldg_cover_reorder #(
    .CFG(CFG),
    .CreditW($bits(credit_o))
) u_cover (.*);
