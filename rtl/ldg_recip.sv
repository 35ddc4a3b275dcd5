// Reciprocal and inverse square root of an unsigned norm, one input per cycle.
// We find the leading one, shift it up to the top bit and let the bits below it address
// a constant mantissa table. The exponent is the leading-one index, halved for the inverse
// square root, whose table takes the index parity as its top address bit.
// Every result leaves RECIP_LATENCY cycles after its input and the pipeline never stalls.
module ldg_recip
  import ldg_pkg::*;
#(
    parameter type tag_t = logic [7:0]
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           in_valid_i,
    input  recip_func_e                    in_func_i,
    input  logic        [      NORM_W-1:0] in_x_i,
    input  tag_t                           in_tag_i,
    output logic                           out_valid_o,
    output logic                           out_zero_o,
    output logic        [RECIP_MANT_W-1:0] out_mant_o,
    output logic        [ RECIP_EXP_W-1:0] out_exp_o,
    output tag_t                           out_tag_o
);

  localparam int unsigned TableMsb = NORM_W - 2;

  if (ldg_recip_tables_pkg::TABLE_W != RECIP_MANT_W) begin : gen_width_check
    $error("ldg_recip: table width differs from RECIP_MANT_W");
  end
  if (ldg_recip_tables_pkg::TABLE_DEPTH != 2 ** RECIP_ADDR_W) begin : gen_depth_check
    $error("ldg_recip: table depth differs from 2^RECIP_ADDR_W");
  end
  if (2 ** RECIP_EXP_W < NORM_W) begin : gen_exp_check
    $error("ldg_recip: RECIP_EXP_W cannot hold the leading-one index");
  end

  function automatic logic [RECIP_EXP_W-1:0] leading_one(logic [NORM_W-1:0] value);
    logic [RECIP_EXP_W-1:0] index;
    index = '0;
    for (int unsigned bit_index = 0; bit_index < NORM_W; bit_index++) begin
      if (value[bit_index]) index = RECIP_EXP_W'(bit_index);
    end
    return index;
  endfunction

  // Leading one
  logic                          lead_valid_q;
  recip_func_e                   lead_func_q;
  logic                          lead_zero_q;
  tag_t                          lead_tag_q;
  logic        [RECIP_EXP_W-1:0] lead_index_q;
  logic        [     NORM_W-1:0] lead_x_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_valid_q <= 1'b0;
      lead_zero_q  <= 1'b0;
      lead_tag_q   <= '0;
    end else begin
      lead_valid_q <= in_valid_i;
      lead_zero_q  <= in_x_i == '0;
      lead_tag_q   <= in_tag_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lead_func_q  <= in_func_i;
    lead_index_q <= leading_one(in_x_i);
    lead_x_q     <= in_x_i;
  end

  // Normalize and form the table address
  logic [NORM_W-1:0] norm_x;
  logic [RECIP_ADDR_W-1:0] table_addr;
  logic [RECIP_EXP_W-1:0] table_exp;

  assign norm_x = lead_x_q << (RECIP_EXP_W'(NORM_W - 1) - lead_index_q);

  always_comb begin
    if (lead_func_q == RECIP_FUNC_ISQRT) begin
      table_addr = {lead_index_q[0], norm_x[TableMsb-:RECIP_ADDR_W-1]};
      table_exp  = lead_index_q >> 1;
    end else begin
      table_addr = norm_x[TableMsb-:RECIP_ADDR_W];
      table_exp  = lead_index_q;
    end
  end

  logic                           addr_valid_q;
  recip_func_e                    addr_func_q;
  logic                           addr_zero_q;
  tag_t                           addr_tag_q;
  logic        [RECIP_ADDR_W-1:0] addr_q;
  logic        [ RECIP_EXP_W-1:0] addr_exp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_valid_q <= 1'b0;
      addr_zero_q  <= 1'b0;
      addr_tag_q   <= '0;
    end else begin
      addr_valid_q <= lead_valid_q;
      addr_zero_q  <= lead_zero_q;
      addr_tag_q   <= lead_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_func_q <= lead_func_q;
    addr_q      <= table_addr;
    addr_exp_q  <= table_exp;
  end

  // Table read
  logic                    read_valid_q;
  logic                    read_zero_q;
  tag_t                    read_tag_q;
  logic [RECIP_MANT_W-1:0] read_mant_q;
  logic [ RECIP_EXP_W-1:0] read_exp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_zero_q  <= 1'b0;
      read_tag_q   <= '0;
    end else begin
      read_valid_q <= addr_valid_q;
      read_zero_q  <= addr_zero_q;
      read_tag_q   <= addr_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (addr_func_q == RECIP_FUNC_ISQRT) begin
      read_mant_q <= ldg_recip_tables_pkg::ISQRT_TABLE[addr_q];
    end else begin
      read_mant_q <= ldg_recip_tables_pkg::RECIP_TABLE[addr_q];
    end
    read_exp_q <= addr_exp_q;
  end

  // Output register, all zero for a zero input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_zero_o  <= 1'b0;
      out_tag_o   <= '0;
    end else begin
      out_valid_o <= read_valid_q;
      out_zero_o  <= read_zero_q;
      out_tag_o   <= read_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    out_mant_o <= read_zero_q ? '0 : read_mant_q;
    out_exp_o  <= read_zero_q ? '0 : read_exp_q;
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i))
  else $error("ldg_recip: in_valid_i unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_func_i, in_x_i}
  ))
  else $error("ldg_recip: unknown input with in_valid_i");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> ##RECIP_LATENCY out_valid_o)
  else $error("ldg_recip: result missing RECIP_LATENCY cycles after its input");

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(
      in_valid_i, RECIP_LATENCY
  ))
  else $error("ldg_recip: result without an input RECIP_LATENCY cycles before");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_zero_o |-> out_mant_o[RECIP_MANT_W-1])
  else $error("ldg_recip: mantissa below 2^(RECIP_MANT_W-1)");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_zero_o |-> out_mant_o == '0 && out_exp_o == '0)
  else $error("ldg_recip: zero input with a nonzero result");
`endif

endmodule
