// Two-entry stream buffer whose input ready comes from a register, and the stream port behind it.
// During an abort a head entry of an aborted slot is dropped unless it is already on offer, and
// the closing beat of an open packet is offered once no other beat is on offer. Whatever is on
// offer stays there until it is taken.
module ldg_formatter_skid #(
    parameter type data_t = logic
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

  data_t entry_q[2];
  logic [1:0] count_q;
  logic head_q;
  logic tail;
  logic push;
  logic pop;

  assign in_ready_o = count_q != 2'd2;
  assign head_valid_o = count_q != 2'd0;
  assign head_o = entry_q[head_q];
  assign tail = head_q ^ (count_q == 2'd1);
  assign push = in_valid_i && in_ready_o;

  // Port
  logic offered_q;
  logic close_offered_q;
  logic close;
  logic show;

  assign close = close_offered_q || (close_i && !offered_q);
  assign show = !close && head_valid_o && (!head_aborted_i || offered_q);
  assign drop_o = head_valid_o && head_aborted_i && !offered_q;
  assign out_valid_o = show || close;
  assign out_data_o = close ? close_data_i : head_o;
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
      count_q <= count_q + 2'(push) - 2'(pop);
      if (pop) begin
        head_q <= !head_q;
      end
      offered_q       <= show && !out_ready_i;
      close_offered_q <= close && !out_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[tail] <= in_data_i;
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

  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_o && head_aborted_i |-> offered_q)
  else $error("ldg_formatter_skid: beat of an aborted slot taken without being on offer before");
`endif

endmodule
