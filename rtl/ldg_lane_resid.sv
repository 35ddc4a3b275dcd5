// Residual update, stages 12 to 14 of the lane loop.
// Every antenna multiplies its column entry by the pass's delta, rounds the product back to the
// residual's 11 fraction bits and subtracts it from r (uplink) or adds it to t (downlink) with
// saturation. Passes other than iterations carry the vector through unchanged.
module ldg_lane_resid
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic                     downlink_i,
    input  column_t                  column_i,
    input  logic signed [SAMPLE_W:0] delta_i_i,
    input  logic signed [SAMPLE_W:0] delta_q_i,
    input  res_vec_t                 vector_i,
    output res_vec_t                 vector_o
);

  localparam int unsigned NumAnt = CFG.max_antennas;
  localparam int unsigned DeltaW = SAMPLE_W + 1;
  localparam int unsigned ProdW = SAMPLE_W + DeltaW;
  localparam int unsigned PairW = ProdW + 1;
  localparam int unsigned UpdateW = PairW - FRAC_W;
  localparam int unsigned SumW = UpdateW + 1;

  localparam int ResMax = 2 ** (RES_W - 1) - 1;
  localparam int ResMin = -(2 ** (RES_W - 1));

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [PairW-1:0] pair_t;
  typedef logic signed [UpdateW-1:0] update_t;
  typedef logic signed [SumW-1:0] sum_t;

  function automatic res_t residual_sat(sum_t value);
    if (value > sum_t'(ResMax)) begin
      return res_t'(ResMax);
    end else if (value < sum_t'(ResMin)) begin
      return res_t'(ResMin);
    end
    return res_t'(value);
  endfunction

  // Control pipeline
  logic [1:0] valid_q;
  logic [1:0] downlink_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      downlink_q <= '0;
    end else begin
      valid_q    <= {valid_q[0], valid_i};
      downlink_q <= {downlink_q[0], downlink_i};
    end
  end

  // Stage 12: products h_a dz
  prod_t [MAX_ANT-1:0] prod_ii_q;
  prod_t [MAX_ANT-1:0] prod_qq_q;
  prod_t [MAX_ANT-1:0] prod_iq_q;
  prod_t [MAX_ANT-1:0] prod_qi_q;
  res_vec_t vector_product_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < MAX_ANT; a++) begin
      if (a < NumAnt) begin
        prod_ii_q[a] <= prod_t'(column_i[a].i) * prod_t'(delta_i_i);
        prod_qq_q[a] <= prod_t'(column_i[a].q) * prod_t'(delta_q_i);
        prod_iq_q[a] <= prod_t'(column_i[a].i) * prod_t'(delta_q_i);
        prod_qi_q[a] <= prod_t'(column_i[a].q) * prod_t'(delta_i_i);
      end else begin
        prod_ii_q[a] <= '0;
        prod_qq_q[a] <= '0;
        prod_iq_q[a] <= '0;
        prod_qi_q[a] <= '0;
      end
    end
    vector_product_q <= vector_i;
  end

  // Stage 13: complex combine and round_shift(Q, 11)
  update_t [MAX_ANT-1:0] update_i_q;
  update_t [MAX_ANT-1:0] update_q_q;
  res_vec_t vector_update_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < MAX_ANT; a++) begin
      update_i_q[a] <= update_t'(((pair_t'(prod_ii_q[a]) - pair_t'(prod_qq_q[a])) >>> (FRAC_W - 1))
                                 + pair_t'(1)) >>> 1;
      update_q_q[a] <= update_t'(((pair_t'(prod_iq_q[a]) + pair_t'(prod_qi_q[a])) >>> (FRAC_W - 1))
                                 + pair_t'(1)) >>> 1;
    end
    vector_update_q <= vector_product_q;
  end

  // Stage 14: subtract or add, saturate
  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < MAX_ANT; a++) begin
      vector_o[a] <= vector_update_q[a];
      if (valid_q[1] && a < NumAnt) begin
        if (downlink_q[1]) begin
          vector_o[a].i <= residual_sat(sum_t'(vector_update_q[a].i) + sum_t'(update_i_q[a]));
          vector_o[a].q <= residual_sat(sum_t'(vector_update_q[a].q) + sum_t'(update_q_q[a]));
        end else begin
          vector_o[a].i <= residual_sat(sum_t'(vector_update_q[a].i) - sum_t'(update_i_q[a]));
          vector_o[a].q <= residual_sat(sum_t'(vector_update_q[a].q) - sum_t'(update_q_q[a]));
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i))
  else $error("ldg_lane_resid: valid_i unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {delta_i_i, delta_q_i}
  ))
  else $error("ldg_lane_resid: unknown delta");
`endif

endmodule
