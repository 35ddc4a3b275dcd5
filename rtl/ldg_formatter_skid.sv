// Two-entry stream buffer whose input ready comes from a register, and the stream port behind it.
// During an abort a head entry of an aborted slot is dropped unless it is already on offer, and
// the closing beat of an open packet is offered once no other beat is on offer. Whatever is on
// offer stays there until it is taken. Every slice of SLICE_W bits has its own copy of the head
// and tail pointers and of the offer flags that steer its port multiplexer.
module ldg_formatter_skid #(
    parameter type         data_t  = logic,
    parameter int unsigned SLICE_W = 128
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  data_t in_data_i,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    output data_t head_o,
    output logic  head_valid_o,
    input  logic  head_aborted_i,
    input  logic  close_i,
    input  data_t close_data_i,
    output data_t out_data_o,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output logic  fire_o,
    output logic  drop_o,
    output logic  close_fire_o
);

  localparam int unsigned WIDTH = $bits(data_t);
  localparam int unsigned Slices = (WIDTH + SLICE_W - 1) / SLICE_W;

  logic [1:0] count_q;
  logic head_q;
  logic tail;
  logic push;
  logic pop;
  logic head_next;
  logic [1:0] count_next;
  logic tail_next;

  assign in_ready_o = count_q != 2'd2;
  assign head_valid_o = count_q != 2'd0;
  assign tail = head_q ^ (count_q == 2'd1);
  assign push = in_valid_i && in_ready_o;
  assign head_next = head_q ^ pop;
  assign count_next = count_q + 2'(push) - 2'(pop);
  assign tail_next = head_next ^ (count_next == 2'd1);

  // Port
  logic offered_q;
  logic close_offered_q;
  logic close;
  logic show;

  assign close = close_offered_q || (close_i && !offered_q);
  assign show = !close && head_valid_o && (!head_aborted_i || offered_q);
  assign drop_o = head_valid_o && head_aborted_i && !offered_q;
  assign out_valid_o = show || close;
  assign fire_o = show && out_ready_i;
  assign close_fire_o = close && out_ready_i;
  assign pop = fire_o || drop_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= 2'd0;
      head_q          <= 1'b0;
      offered_q       <= 1'b0;
      close_offered_q <= 1'b0;
    end else begin
      count_q         <= count_next;
      head_q          <= head_next;
      offered_q       <= show && !out_ready_i;
      close_offered_q <= close && !out_ready_i;
    end
  end

  // Entries and port multiplexer, slice by slice
  logic [WIDTH-1:0] in_bits;
  logic [WIDTH-1:0] close_bits;
  logic [WIDTH-1:0] head_bits;
  logic [WIDTH-1:0] out_bits;
  logic [1:0][WIDTH-1:0] entry_bits;
  logic [Slices-1:0] head_copy_q;
  logic [Slices-1:0] tail_copy_q;
  logic [Slices-1:0] offered_copy_q;
  logic [Slices-1:0] close_offered_copy_q;

  assign in_bits = in_data_i;
  assign close_bits = close_data_i;
  assign head_o = data_t'(head_bits);
  assign out_data_o = data_t'(out_bits);

  for (genvar s = 0; s < Slices; s++) begin : gen_slice
    localparam int unsigned Low = s * SLICE_W;
    localparam int unsigned Width = (Low + SLICE_W > WIDTH) ? WIDTH - Low : SLICE_W;

    logic [Width-1:0] slice_q[2];
    logic close_slice;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_copy_q[s]          <= 1'b0;
        tail_copy_q[s]          <= 1'b0;
        offered_copy_q[s]       <= 1'b0;
        close_offered_copy_q[s] <= 1'b0;
      end else begin
        head_copy_q[s]          <= head_next;
        tail_copy_q[s]          <= tail_next;
        offered_copy_q[s]       <= show && !out_ready_i;
        close_offered_copy_q[s] <= close && !out_ready_i;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (push && tail_copy_q[s] == 1'(k)) begin
          slice_q[k] <= in_bits[Low+:Width];
        end
      end
    end

    assign close_slice = close_offered_copy_q[s] || (close_i && !offered_copy_q[s]);
    assign head_bits[Low+:Width] = head_copy_q[s] ? slice_q[1] : slice_q[0];
    assign out_bits[Low+:Width] = close_slice ? close_bits[Low+:Width] : head_bits[Low+:Width];

    // The whole entries, for the checks only
    for (genvar k = 0; k < 2; k++) begin : gen_entry_bits
      assign entry_bits[k][Low+:Width] = slice_q[k];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= 2'd2)
  else $error("ldg_formatter_skid: count beyond two");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("ldg_formatter_skid: output changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(offered_q && close_offered_q))
  else $error("ldg_formatter_skid: a beat and a closing beat on offer at once");

  // A beat of an aborted slot may leave only if the port has offered it, unchanged and not taken,
  // since a cycle in which its slot was not aborted. We follow the offer from the port side.
  logic kept_offer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_offer_q <= 1'b0;
    end else begin
      kept_offer_q <= out_valid_o && !out_ready_i && (kept_offer_q || !head_aborted_i);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fire_o && head_aborted_i |-> kept_offer_q && $stable(
      out_data_o
  ))
  else $error("ldg_formatter_skid: beat of an aborted slot left that was not on offer before");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_copy_q == {Slices{head_q}} && tail_copy_q == {Slices{tail}} &&
                   offered_copy_q == {Slices{offered_q}} &&
                   close_offered_copy_q == {Slices{close_offered_q}})
  else $error("ldg_formatter_skid: copies of the pointers or offer flags disagree");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_bits == (close ? close_bits : entry_bits[head_q]))
  else $error("ldg_formatter_skid: port differs from the entry or beat on offer");
`endif

endmodule
