// AXI4-Stream sink with random backpressure
module ldg_axis_sink #(
    parameter int unsigned SALT = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic tready_o
);

  int unsigned stall_percent = 0;
  bit hold = 1'b0;
  int unsigned state = 32'h8765_4321;

  function automatic void seed(int unsigned value);
    state = (value * 32'd2246822519) ^ (SALT * 32'd40503) ^ 32'h85eb_ca6b;
    if (state == 0) state = 1;
  endfunction

  function automatic int unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tready_o <= 1'b0;
    else tready_o <= !hold && next_random() % 100 >= stall_percent;
  end

endmodule
