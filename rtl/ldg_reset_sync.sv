// Reset synchronizer, asynchronous assertion and synchronous release
module ldg_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  if (STAGES < 2) begin : gen_stages_check
    $error("ldg_reset_sync: STAGES must be at least 2");
  end

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("ldg_reset_sync: reset output released while the input is asserted");

  assert property (@(posedge clk_i) !rst_ni |=> !rst_no [* STAGES])
  else $error("ldg_reset_sync: reset released in fewer than STAGES cycles");
`endif

endmodule
