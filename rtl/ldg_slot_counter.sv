// Saturating event count per job slot, restarted by the first transfer of a job
module ldg_slot_counter
  import ldg_pkg::*;
#(
    parameter int unsigned COUNT_W     = 16,
    parameter int unsigned INCREMENT_W = 7
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                valid_i,
    input  logic [     SLOT_W-1:0]              slot_i,
    input  logic                                clear_i,
    input  logic [INCREMENT_W-1:0]              increment_i,
    output logic [  NUM_SLOTS-1:0][COUNT_W-1:0] count_o
);

  if (INCREMENT_W > COUNT_W) begin : gen_width_check
    $error("ldg_slot_counter: increment wider than the count");
  end

  logic [COUNT_W-1:0] count_q[NUM_SLOTS];
  logic [  COUNT_W:0] sum;

  assign sum = (clear_i ? '0 : (COUNT_W + 1)'(count_q[slot_i])) + (COUNT_W + 1)'(increment_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        count_q[s] <= '0;
      end
    end else if (valid_i) begin
      count_q[slot_i] <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      count_o[s] = count_q[s];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i))
  else $error("ldg_slot_counter: valid unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {slot_i, clear_i, increment_i}
  ))
  else $error("ldg_slot_counter: slot, clear or increment unknown");
`endif

endmodule
