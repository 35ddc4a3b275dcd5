// Pass tags of the lane loop, one register per stage.
// Stage k of stage_o is the pass that entered the lane k cycles ago, so every unit of the loop
// reads the context, layer and flags of the pass it is working on from its own stage.
module ldg_lane_tags
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t    CFG    = LDG_CFG_DEFAULT,
    parameter int unsigned STAGES = LOOP_STAGES
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  pass_t            pass_i,
    output pass_t [STAGES:0] stage_o
);

  if (STAGES < 2) begin : gen_stages_check
    $error("ldg_lane_tags: STAGES must be at least 2");
  end

  pass_t [STAGES:1] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-1:1], pass_i};
    end
  end

  assign stage_o = {stage_q, pass_i};

`ifndef SYNTHESIS
  // Phase tracking for the assertions
  localparam int unsigned Period = CFG.num_contexts;
  localparam int unsigned PhaseW = (Period > 1) ? $clog2(Period) : 1;

  if (Period != 2 ** PhaseW) begin : gen_period_check
    $error("ldg_lane_tags: the number of contexts must be a power of two");
  end

  logic [PhaseW-1:0] phase_q;
  logic [PhaseW-1:0] offset_q;
  logic              offset_valid_q;
  logic              context_pass;
  logic [PhaseW-1:0] pass_offset;

  assign context_pass = pass_i.kind inside {PASS_ITER, PASS_NORM, PASS_EMIT};
  assign pass_offset  = PhaseW'(32'(phase_q) - 32'(pass_i.ctx));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q        <= '0;
      offset_q       <= '0;
      offset_valid_q <= 1'b0;
    end else begin
      phase_q <= phase_q + PhaseW'(1);
      if (context_pass && !offset_valid_q) begin
        offset_q       <= pass_offset;
        offset_valid_q <= 1'b1;
      end
    end
  end

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_i.kind inside {PASS_NONE, PASS_PRE, PASS_ITER, PASS_NORM, PASS_EMIT})
  else $error("ldg_lane_tags: illegal pass kind");

  assert property (@(posedge clk_i) disable iff (!rst_ni) context_pass |-> 32'(pass_i.ctx) < Period)
  else $error("ldg_lane_tags: context beyond the number of contexts");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      context_pass && offset_valid_q |-> pass_offset == offset_q)
  else $error("ldg_lane_tags: context pass outside its phase (passes not a loop turn apart)");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_i.kind == PASS_ITER && pass_i.first |-> pass_i.iteration == '0 && pass_i.layer == '0)
  else $error("ldg_lane_tags: first flag on an iteration pass other than the first");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_i.kind inside {PASS_ITER, PASS_NORM} && pass_i.emit |-> pass_i.last)
  else $error("ldg_lane_tags: emit on an arithmetic pass that is not the last");
`endif

endmodule
