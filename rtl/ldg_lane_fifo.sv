// Small register FIFO with a valid/ready output
module ldg_lane_fifo #(
    parameter type         data_t = logic,
    parameter int unsigned DEPTH  = 4
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  push_i,
    input  data_t push_data_i,
    output logic  valid_o,
    input  logic  ready_i,
    output data_t data_o
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  if (DEPTH < 1) begin : gen_depth_check
    $error("ldg_lane_fifo: DEPTH must be at least 1");
  end

  data_t [DEPTH-1:0] entry_q;
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic [CountW-1:0] count;
  logic pop;

  assign valid_o = count != '0;
  assign pop     = valid_o && ready_i;
  assign data_o  = entry_q[read_ptr];

  ldg_lane_fifo_ptr #(
      .DEPTH(DEPTH)
  ) u_ptr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .pop_i      (pop),
      .write_ptr_o(write_ptr),
      .read_ptr_o (read_ptr),
      .count_o    (count)
  );

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[write_ptr] <= push_data_i;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, ready_i}))
  else $error("ldg_lane_fifo: push or ready unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> 32'(count) < DEPTH)
  else $error("ldg_lane_fifo: push into a full FIFO (overflow)");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !ready_i |=> valid_o && $stable(
      data_o
  ))
  else $error("ldg_lane_fifo: output changed while waiting for ready");
`endif

endmodule
