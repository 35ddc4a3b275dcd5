// Circular read and write pointers and fill count of a FIFO
module ldg_lane_fifo_ptr #(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic               pop_i,
    output logic [  PTR_W-1:0] write_ptr_o,
    output logic [  PTR_W-1:0] read_ptr_o,
    output logic [COUNT_W-1:0] count_o
);

  if (DEPTH < 1) begin : gen_depth_check
    $error("ldg_lane_fifo_ptr: DEPTH must be at least 1");
  end

  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + COUNT_W'(1);
      end else if (pop_i && !push_i) begin
        count_q <= count_q - COUNT_W'(1);
      end
    end
  end

  assign write_ptr_o = write_ptr_q;
  assign read_ptr_o  = read_ptr_q;
  assign count_o     = count_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH)
  else $error("ldg_lane_fifo_ptr: count beyond the depth");
`endif

endmodule
