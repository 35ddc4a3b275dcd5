// Two-entry stream buffer whose input ready comes from a register
module ldg_formatter_skid #(
    parameter type data_t = logic
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  data_t in_data_i,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    output data_t out_data_o,
    output logic  out_valid_o,
    input  logic  out_ready_i
);

  data_t entry_q[2];
  logic [1:0] count_q;
  logic head_q;
  logic tail;
  logic push;
  logic pop;

  assign in_ready_o = count_q != 2'd2;
  assign out_valid_o = count_q != 2'd0;
  assign out_data_o = entry_q[head_q];
  assign tail = head_q ^ (count_q == 2'd1);
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= 2'd0;
      head_q  <= 1'b0;
    end else begin
      count_q <= count_q + 2'(push) - 2'(pop);
      if (pop) begin
        head_q <= !head_q;
      end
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
`endif

endmodule
