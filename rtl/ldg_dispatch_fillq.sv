// Fill requests and bundle closes to the channel buffer, in one ordered queue.
// A close may free its bundle in the buffer, so it must never overtake a fill of the same
// bundle. We keep both in one queue and send a close only after every fill ahead of it has
// been accepted, one cycle after its own fill at the earliest.
module ldg_dispatch_fillq
  import ldg_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CntW  = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [NUM_SLOTS-1:0] abort_slots_i,
    output logic                 abort_idle_o,

    input logic          push_i,
    input logic          push_fill_i,
    input fill_req_t     push_fill_req_i,
    input logic          push_close_i,
    input bundle_event_t push_close_event_i,

    output logic [CntW-1:0] count_o,

    output fill_req_t fill_req_o,
    output logic      fill_req_valid_o,
    input  logic      fill_req_ready_i,

    output bundle_event_t close_o,
    output logic          close_valid_o
);

  localparam int unsigned IdxW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef struct packed {
    logic fill;
    fill_req_t fill_req;
    logic close;
    bundle_event_t close_event;
  } entry_t;

  entry_t entry_q[DEPTH];
  logic [IdxW-1:0] rd_q;
  logic [IdxW-1:0] wr_q;
  logic [CntW-1:0] count_q;

  entry_t head;
  logic fill_sent;
  logic pop;
  logic head_aborted;
  logic close_go;

  // An entry of an aborted slot leaves the head unsent, its fill withdrawn if offered
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SLOT_W-1:0] entry_slot(entry_t entry);
    return entry.fill ? entry.fill_req.slot : entry.close_event.slot;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign head = entry_q[rd_q];
  assign head_aborted = count_q != '0 && abort_slots_i[entry_slot(head)];
  assign fill_req_o = head.fill_req;
  assign fill_req_valid_o = count_q != '0 && head.fill && !head_aborted;
  assign fill_sent = fill_req_valid_o && fill_req_ready_i;
  assign pop = count_q != '0 && (head_aborted || (fill_sent && !head.close) || !head.fill);
  assign close_go = pop && head.close && !head_aborted;
  assign count_o = count_q;

  logic [DEPTH-1:0] entry_aborted;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      int unsigned index;
      index = 32'(rd_q) + i;
      if (index >= DEPTH) index -= DEPTH;
      entry_aborted[i] = i < 32'(count_q) && abort_slots_i[entry_slot(entry_q[index])];
    end
  end

  assign abort_idle_o = entry_aborted == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q <= '0;
      wr_q <= '0;
      count_q <= '0;
      close_valid_o <= 1'b0;
      close_o <= '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        entry_q[i] <= '0;
      end
    end else begin
      count_q <= count_q + CntW'(push_i) - CntW'(pop);
      close_valid_o <= close_go;
      if (close_go) begin
        close_o <= head.close_event;
      end
      if (fill_sent) begin
        entry_q[rd_q].fill <= 1'b0;
      end
      if (pop) begin
        rd_q <= (32'(rd_q) == DEPTH - 1) ? '0 : rd_q + IdxW'(1);
      end
      if (push_i) begin
        entry_q[wr_q] <= '{
            fill: push_fill_i,
            fill_req: push_fill_req_i,
            close: push_close_i,
            close_event: push_close_event_i
        };
        wr_q <= (32'(wr_q) == DEPTH - 1) ? '0 : wr_q + IdxW'(1);
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // Nothing queued, read by the top level's checks at the end of an abort
  // verilator lint_off UNUSEDSIGNAL
  logic fillq_empty;
  // verilator lint_on UNUSEDSIGNAL
  assign fillq_empty = count_q == '0;

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> 32'(count_q) < DEPTH)
  else $error("ldg_dispatch_fillq: push into a full queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_fill_i || push_close_i)
  else $error("ldg_dispatch_fillq: empty entry pushed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_req_valid_o && !fill_req_ready_i |=> abort_slots_i[fill_req_o.slot] ||
      (fill_req_valid_o && $stable(
      fill_req_o
  )))
  else $error("ldg_dispatch_fillq: fill request changed before it was accepted");
`endif

endmodule
