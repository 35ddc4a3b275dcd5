// Received-vector queue of the lane, one entry per admitted RE.
// The head is read on the first pass of an RE and appears on head_o one cycle later.
// An entry must be pushed in an earlier cycle than the pop that takes it.
module ldg_lane_rx_queue
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         push_i,
    input  cplx_t [CFG.max_antennas-1:0] push_data_i,
    input  logic                         pop_i,
    output cplx_t [CFG.max_antennas-1:0] head_o,
    output logic                         empty_o
);

  localparam int unsigned Depth = CFG.rx_queue_depth;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic [  PtrW-1:0] write_ptr;
  logic [  PtrW-1:0] read_ptr;
  logic [CountW-1:0] count;

  ldg_lane_fifo_ptr #(
      .DEPTH(Depth)
  ) u_ptr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .pop_i      (pop_i),
      .write_ptr_o(write_ptr),
      .read_ptr_o (read_ptr),
      .count_o    (count)
  );

  assign empty_o = count == '0;

  ldg_ram_1r1w #(
      .WIDTH(column_bits(CFG.max_antennas)),
      .DEPTH(Depth)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (pop_i),
      .rd_addr_i(read_ptr),
      .rd_data_o(head_o),
      .wr_en_i  (push_i),
      .wr_addr_i(write_ptr),
      .wr_data_i(push_data_i)
  );

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_i}))
  else $error("ldg_lane_rx_queue: push or pop unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> count != '0)
  else $error("ldg_lane_rx_queue: first pass with an empty rx queue (underflow)");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && !pop_i |-> 32'(count) < Depth)
  else $error("ldg_lane_rx_queue: push into a full rx queue (overflow)");
`endif

endmodule
