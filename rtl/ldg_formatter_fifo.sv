// Credit-fed output FIFO: a RAM that the producer never overfills, read ahead into two
// registers so that the consumer can take one entry per cycle. Every RAM read returns one
// credit to the producer, which holds exactly DEPTH credits after reset.
module ldg_formatter_fifo #(
    parameter  type         data_t  = logic,
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned SLICE_W = 128,
    localparam int unsigned ADDR_W  = $clog2(DEPTH)
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  push_i,
    input  data_t push_data_i,
    output data_t head_o,
    output logic  head_valid_o,
    input  logic  pop_i,
    output logic  credit_o
);

  localparam int unsigned WIDTH = $bits(data_t);
  localparam int unsigned Slices = (WIDTH + SLICE_W - 1) / SLICE_W;

  if (DEPTH < 2 || 2 ** ADDR_W != DEPTH) begin : gen_depth_check
    $error("ldg_formatter_fifo: DEPTH must be a power of two");
  end

  // RAM side
  logic [ADDR_W-1:0] write_addr_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic [ADDR_W:0] stored_q;
  logic read;
  logic [WIDTH-1:0] read_data;

  ldg_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (read),
      .rd_addr_i(read_addr_q),
      .rd_data_o(read_data),
      .wr_en_i  (push_i),
      .wr_addr_i(write_addr_q),
      .wr_data_i(push_data_i)
  );

  // Read-ahead registers. Every slice of SLICE_W bits has its own copy of the head select and
  // of the two write enables, so that no copy drives more than one slice.
  logic [1:0] ahead_count_q;
  logic ahead_head_q;
  logic in_flight_q;
  logic ahead_tail;
  logic [2:0] room;
  logic head_next;
  logic [1:0] count_next;
  logic tail_next;
  logic [WIDTH-1:0] head_bits;
  logic [1:0][WIDTH-1:0] ahead_bits;
  logic [Slices-1:0] head_copy_q;
  logic [Slices-1:0][1:0] fill_copy_q;

  assign head_o = data_t'(head_bits);
  assign head_valid_o = ahead_count_q != 2'd0;
  assign ahead_tail = ahead_head_q ^ (ahead_count_q == 2'd1);

  // A read is started only when its word will find a free register next cycle.
  assign room = 3'd2 - 3'(ahead_count_q) - 3'(in_flight_q) + 3'(pop_i);
  assign read = stored_q != '0 && room != 3'd0;
  assign credit_o = read;

  // The register that a read started now fills next cycle
  assign head_next = ahead_head_q ^ pop_i;
  assign count_next = ahead_count_q + 2'(in_flight_q) - 2'(pop_i);
  assign tail_next = head_next ^ (count_next == 2'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q  <= '0;
      read_addr_q   <= '0;
      stored_q      <= '0;
      ahead_count_q <= 2'd0;
      ahead_head_q  <= 1'b0;
      in_flight_q   <= 1'b0;
    end else begin
      if (push_i) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
      if (read) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
      stored_q <= stored_q + (ADDR_W + 1)'(push_i) - (ADDR_W + 1)'(read);
      in_flight_q <= read;
      ahead_count_q <= count_next;
      ahead_head_q <= head_next;
    end
  end

  for (genvar s = 0; s < Slices; s++) begin : gen_slice
    localparam int unsigned Low = s * SLICE_W;
    localparam int unsigned Width = (Low + SLICE_W > WIDTH) ? WIDTH - Low : SLICE_W;

    logic [Width-1:0] slice_q[2];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_copy_q[s] <= 1'b0;
        fill_copy_q[s] <= 2'b00;
      end else begin
        head_copy_q[s] <= head_next;
        fill_copy_q[s] <= {read && tail_next, read && !tail_next};
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (fill_copy_q[s][k]) begin
          slice_q[k] <= read_data[Low+:Width];
        end
      end
    end

    assign head_bits[Low+:Width] = head_copy_q[s] ? slice_q[1] : slice_q[0];

    // The whole registers, for the checks only
    for (genvar k = 0; k < 2; k++) begin : gen_ahead_bits
      assign ahead_bits[k][Low+:Width] = slice_q[k];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && stored_q == (ADDR_W + 1)'(DEPTH) && !read))
  else $error("ldg_formatter_fifo: push into a full FIFO");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o)
  else $error("ldg_formatter_fifo: pop of an empty FIFO");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   3'(ahead_count_q) + 3'(in_flight_q) <= 3'd2)
  else $error("ldg_formatter_fifo: read-ahead overrun");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_copy_q == {Slices{ahead_head_q}} &&
                   fill_copy_q == {Slices{in_flight_q && ahead_tail, in_flight_q && !ahead_tail}})
  else $error("ldg_formatter_fifo: copies of the read-ahead selects disagree");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid_o |-> head_bits == ahead_bits[ahead_head_q])
  else $error("ldg_formatter_fifo: head differs from the register at the head pointer");
`endif

endmodule
