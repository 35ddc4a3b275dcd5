// Received-vector queue of the lane, one entry per admitted RE.
// The head is read on the first pass of an RE and appears on head_o one cycle later.
// An entry must be pushed in an earlier cycle than the pop that takes it.
module ldg_lane_rx_queue
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    push_i,
    input  column_t push_data_i,
    input  logic    pop_i,
    output column_t head_o
);

  localparam int unsigned Depth = CFG.rx_queue_depth;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + PtrW'(1);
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
        count_q <= count_q + CountW'(1);
      end else if (pop_i && !push_i) begin
        count_q <= count_q - CountW'(1);
      end
    end
  end

  ldg_ram_1r1w #(
      .WIDTH(COLUMN_W),
      .DEPTH(Depth)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (pop_i),
      .rd_addr_i(read_ptr_q),
      .rd_data_o(head_o),
      .wr_en_i  (push_i),
      .wr_addr_i(write_ptr_q),
      .wr_data_i(push_data_i)
  );

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_i}))
  else $error("ldg_lane_rx_queue: push or pop unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> count_q != '0)
  else $error("ldg_lane_rx_queue: first pass with an empty rx queue (underflow)");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && !pop_i |-> 32'(count_q) < Depth)
  else $error("ldg_lane_rx_queue: push into a full rx queue (overflow)");
`endif

endmodule
