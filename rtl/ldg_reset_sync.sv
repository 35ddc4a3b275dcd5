// Reset synchronizer, asynchronous assertion and synchronous release.
// rst_no drives the asynchronous reset pins of the whole block. ready_o is the same signal from a
// register of its own, for the logic that gates the ports, so that those data paths leave a
// register with a handful of loads rather than the reset net. ready_q holds its own value, which
// changes nothing (the stage before it stays set until the next reset) but keeps synthesis from
// merging it with the last stage, as it would two registers with the same inputs.
module ldg_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic ready_o
);

  if (STAGES < 2) begin : gen_stages_check
    $error("ldg_reset_sync: STAGES must be at least 2");
  end

  logic [STAGES-1:0] sync_q;
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q  <= '0;
      ready_q <= 1'b0;
    end else begin
      sync_q  <= {sync_q[STAGES-2:0], 1'b1};
      ready_q <= ready_q || sync_q[STAGES-2];
    end
  end

  assign rst_no  = sync_q[STAGES-1];
  assign ready_o = ready_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("ldg_reset_sync: reset output released while the input is asserted");

  assert property (@(posedge clk_i) !rst_ni |=> !rst_no [* STAGES])
  else $error("ldg_reset_sync: reset released in fewer than STAGES cycles");

  assert property (@(posedge clk_i) ready_o == rst_no)
  else $error("ldg_reset_sync: port enable differs from the synchronized reset");
`endif

endmodule
