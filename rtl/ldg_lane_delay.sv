// Fixed register delay for datapath values that travel with a pass
module ldg_lane_delay #(
    parameter type         data_t = logic,
    parameter int unsigned DEPTH  = 1
) (
    input  logic  clk_i,
    input  data_t data_i,
    output data_t data_o
);

  if (DEPTH == 0) begin : gen_wire
    assign data_o = data_i;
  end else begin : gen_regs
    data_t [DEPTH-1:0] stage_q;

    always_ff @(posedge clk_i) begin
      stage_q[0] <= data_i;
      for (int unsigned k = 1; k < DEPTH; k++) begin
        stage_q[k] <= stage_q[k-1];
      end
    end

    assign data_o = stage_q[DEPTH-1];
  end

endmodule
