// Complex multiplier of one antenna, two register stages.
// The first stage registers the four real products of a and b, the second their complex
// combination, with a conjugated when CONJ is set, shifted right by DROP bits. With ROUND set
// the shift rounds half up as round_shift does, otherwise it truncates. The lane's vector units
// instantiate one per antenna so that synthesis maps each multiplier on its own.
module ldg_cmul #(
    parameter  int unsigned A_W   = 16,
    parameter  int unsigned B_W   = 20,
    parameter  bit          CONJ  = 1'b0,
    parameter  int unsigned DROP  = 1,
    parameter  bit          ROUND = 1'b0,
    parameter  int unsigned OUT_W = A_W + B_W + 1 - DROP,
    localparam int unsigned ProdW = A_W + B_W
) (
    input  logic                    clk_i,
    input  logic signed [  A_W-1:0] a_i_i,
    input  logic signed [  A_W-1:0] a_q_i,
    input  logic signed [  B_W-1:0] b_i_i,
    input  logic signed [  B_W-1:0] b_q_i,
    output logic signed [OUT_W-1:0] out_i_o,
    output logic signed [OUT_W-1:0] out_q_o
);

  localparam int unsigned PairW = ProdW + 1;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [PairW-1:0] pair_t;
  typedef logic signed [OUT_W-1:0] out_t;

  if (DROP < 1 || OUT_W > PairW) begin : gen_width_check
    $error("ldg_cmul: DROP must be at least 1 and OUT_W at most A_W + B_W + 1");
  end

  // Real products
  prod_t prod_ii_q;
  prod_t prod_qq_q;
  prod_t prod_iq_q;
  prod_t prod_qi_q;

  always_ff @(posedge clk_i) begin
    prod_ii_q <= prod_t'(a_i_i) * prod_t'(b_i_i);
    prod_qq_q <= prod_t'(a_q_i) * prod_t'(b_q_i);
    prod_iq_q <= prod_t'(a_i_i) * prod_t'(b_q_i);
    prod_qi_q <= prod_t'(a_q_i) * prod_t'(b_i_i);
  end

  // Complex combine
  pair_t pair_i;
  pair_t pair_q;

  always_comb begin
    if (CONJ) begin
      pair_i = pair_t'(prod_ii_q) + pair_t'(prod_qq_q);
      pair_q = pair_t'(prod_iq_q) - pair_t'(prod_qi_q);
    end else begin
      pair_i = pair_t'(prod_ii_q) - pair_t'(prod_qq_q);
      pair_q = pair_t'(prod_iq_q) + pair_t'(prod_qi_q);
    end
  end

  // Rounding narrows to OUT_W before the last shift, bit for bit as the residual update
  out_t rounded_i;
  out_t rounded_q;

  assign rounded_i = out_t'((pair_i >>> (DROP - 1)) + pair_t'(1));
  assign rounded_q = out_t'((pair_q >>> (DROP - 1)) + pair_t'(1));

  always_ff @(posedge clk_i) begin
    if (ROUND) begin
      out_i_o <= rounded_i >>> 1;
      out_q_o <= rounded_q >>> 1;
    end else begin
      out_i_o <= out_t'(pair_i >>> DROP);
      out_q_o <= out_t'(pair_q >>> DROP);
    end
  end

endmodule
