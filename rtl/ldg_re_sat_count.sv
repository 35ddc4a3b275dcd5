// Output saturations per job slot, counted over whole REs that arrive in two halves.
// An RE counts whole or not at all: its second half follows the first half's choice, and a
// first half of an aborted slot is not counted. A slot's count reads zero until its job's first
// RE has restarted it, so a job never shows the previous job's count.
module ldg_re_sat_count
  import ldg_pkg::*;
#(
    parameter int unsigned INCREMENT_W = 7
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  job_slots_t                         job_i,
    input  logic       [  NUM_SLOTS-1:0]       abort_slots_i,
    input  logic                               valid_i,
    input  logic       [     SLOT_W-1:0]       slot_i,
    input  logic                               first_i,
    input  logic                               half_i,
    input  logic       [INCREMENT_W-1:0]       increment_i,
    output logic       [  NUM_SLOTS-1:0][15:0] count_o
);

  logic count_valid;
  logic first_counted_q;
  logic [NUM_SLOTS-1:0][15:0] count;
  logic [NUM_SLOTS-1:0] started_q;

  assign count_valid = valid_i && (half_i ? first_counted_q : !abort_slots_i[slot_i]);

  ldg_slot_counter #(
      .COUNT_W    (16),
      .INCREMENT_W(INCREMENT_W)
  ) u_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (count_valid),
      .slot_i     (slot_i),
      .clear_i    (first_i && !half_i),
      .increment_i(increment_i),
      .count_o    (count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_counted_q <= 1'b0;
      started_q <= '0;
    end else begin
      first_counted_q <= count_valid;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (!job_i[s].valid) begin
          started_q[s] <= 1'b0;
        end else if (count_valid && slot_i == SLOT_W'(s) && first_i && !half_i) begin
          started_q[s] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      count_o[s] = started_q[s] ? count[s] : '0;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {slot_i, first_i, half_i}
  ))
  else $error("ldg_re_sat_count: slot, first or half unknown");
`endif

endmodule
