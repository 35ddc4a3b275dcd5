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
  localparam int unsigned UpdateW = SAMPLE_W + DeltaW + 1 - FRAC_W;
  localparam int unsigned SumW = UpdateW + 1;

  localparam int ResMax = 2 ** (RES_W - 1) - 1;
  localparam int ResMin = -(2 ** (RES_W - 1));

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

  // Stages 12 and 13: products h_a dz, complex combine and round_shift(Q, 11)
  update_t [MAX_ANT-1:0] update_i_q;
  update_t [MAX_ANT-1:0] update_q_q;
  res_vec_t vector_product_q;
  res_vec_t vector_update_q;

  for (genvar a = 0; a < MAX_ANT; a++) begin : gen_antenna
    if (a < NumAnt) begin : gen_used
      ldg_cmul #(
          .A_W  (SAMPLE_W),
          .B_W  (DeltaW),
          .CONJ (1'b0),
          .DROP (FRAC_W),
          .ROUND(1'b1),
          .OUT_W(UpdateW)
      ) u_cmul (
          .clk_i  (clk_i),
          .a_i_i  (column_i[a].i),
          .a_q_i  (column_i[a].q),
          .b_i_i  (delta_i_i),
          .b_q_i  (delta_q_i),
          .out_i_o(update_i_q[a]),
          .out_q_o(update_q_q[a])
      );
    end else begin : gen_unused
      assign update_i_q[a] = '0;
      assign update_q_q[a] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    vector_product_q <= vector_i;
    vector_update_q  <= vector_product_q;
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
