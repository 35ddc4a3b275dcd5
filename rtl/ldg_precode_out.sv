// Precoder output: 32 antennas of a downlink RE per cycle, so every RE passes as two halves.
// We form the gain g_m from the amplitude target and the inverse norm once per half, scale
// every component of t', round it by the norm exponent and saturate it to Q4.11. Halves
// leave exactly four cycles after they enter, and saturations are counted per job slot
// except for halves of an aborted slot. A job none of whose REs was counted reads zero.
module ldg_precode_out
  import ldg_pkg::*;
#(
    parameter  ldg_cfg_t    CFG     = LDG_CFG_DEFAULT,
    localparam int unsigned HalfAnt = MAX_ANT / 2
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  job_slots_t                          job_i,
    input  logic       [   NUM_SLOTS-1:0]       abort_slots_i,
    input  logic                                in_valid_i,
    input  logic       [      SLOT_W-1:0]       in_slot_i,
    input  logic                                in_half_i,
    input  logic                                in_first_i,
    input  logic                                in_last_symbol_i,
    input  logic                                in_last_job_i,
    input  cplx_res_t  [     HalfAnt-1:0]       in_t_i,
    input  logic       [RECIP_MANT_W-1:0]       in_isqrt_mant_i,
    input  logic       [ RECIP_EXP_W-1:0]       in_isqrt_exp_i,
    input  logic                                in_zero_i,
    output logic                                out_valid_o,
    output logic       [      SLOT_W-1:0]       out_slot_o,
    output logic                                out_half_o,
    output logic                                out_first_o,
    output logic                                out_last_symbol_o,
    output logic                                out_last_job_o,
    output logic       [      WIDE_W-1:0]       out_data_o,
    output logic       [   NUM_SLOTS-1:0][15:0] sat_count_o
);

  localparam int unsigned Latency = 4;
  localparam int unsigned Parts = 2 * HalfAnt;  // I and Q of every antenna
  localparam int unsigned ProdW = RES_W + AMP_W + 1;
  localparam int unsigned ShiftW = 6;
  // round_shift by 2 + E for E up to 63, limited where every product rounds to zero
  localparam int unsigned ShiftMax = ProdW;

  localparam logic signed [ProdW-1:0] SampleHigh = ProdW'(32767);
  localparam logic signed [ProdW-1:0] SampleLow = -ProdW'(32768);

  if (CFG.max_antennas > MAX_ANT) begin : gen_antenna_check
    $error("ldg_precode_out: more antennas than the datapath carries");
  end

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic half;
    logic first;
    logic last_symbol;
    logic last_job;
  } meta_t;

  // Pipeline control
  logic  valid_q[1:Latency+1];
  meta_t meta_q [1:Latency+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= Latency + 1; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[1] <= in_valid_i;
      for (int unsigned stage = 2; stage <= Latency + 1; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[1] <= '{
        slot: in_slot_i,
        half: in_half_i,
        first: in_first_i,
        last_symbol: in_last_symbol_i,
        last_job: in_last_job_i
    };
    for (int unsigned stage = 2; stage <= Latency + 1; stage++) begin
      meta_q[stage] <= meta_q[stage-1];
    end
  end

  // Stage 1: gain, shift and the mask of active antennas. The gain has one copy per antenna,
  // which feeds that antenna's two multipliers.
  logic [AMP_W-1:0] gain;
  logic [ShiftW:0] shift_full;
  logic [HalfAnt-1:0][AMP_W-1:0] gain_copy_q;
  logic [ShiftW-1:0] shift_q;
  logic signed [RES_W-1:0] part_q[Parts];
  logic [Parts-1:0] keep_q[1:3];

  assign gain = AMP_W'(((AMP_W + RECIP_MANT_W)'(job_i[in_slot_i].amp_target) *
                        (AMP_W + RECIP_MANT_W)'(in_isqrt_mant_i)) >> RECIP_MANT_W);
  assign shift_full = (ShiftW + 1)'(in_isqrt_exp_i) + (ShiftW + 1)'(1);

  always_ff @(posedge clk_i) begin
    shift_q <= (shift_full > (ShiftW + 1)'(ShiftMax)) ? ShiftW'(ShiftMax) : ShiftW'(shift_full);
    for (int unsigned a = 0; a < HalfAnt; a++) begin
      gain_copy_q[a] <= gain;
      part_q[2*a] <= in_t_i[a].i;
      part_q[2*a+1] <= in_t_i[a].q;
      keep_q[1][2*a] <= !in_zero_i && ANT_W'({in_half_i, 5'(a)}) < ANT_W'(antennas_of(
          job_i[in_slot_i].antennas
      ));
      keep_q[1][2*a+1] <= !in_zero_i && ANT_W'({in_half_i, 5'(a)}) < ANT_W'(antennas_of(
          job_i[in_slot_i].antennas
      ));
    end
    keep_q[2] <= keep_q[1];
    keep_q[3] <= keep_q[2];
  end

  // Stage 2: scale. Each antenna has its own copy of the shift for stage 3.
  logic signed [ProdW-1:0] prod_q[Parts];
  logic [HalfAnt-1:0][ShiftW-1:0] shift_copy_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < Parts; c++) begin
      prod_q[c] <= ProdW'(part_q[c]) * signed'(ProdW'({1'b0, gain_copy_q[c/2]}));
    end
    for (int unsigned a = 0; a < HalfAnt; a++) begin
      shift_copy_q[a] <= shift_q;
    end
  end

  // Stage 3: shift by 1 + E, one fraction bit kept for the rounding
  logic signed [ProdW-1:0] wide_q[Parts];

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < Parts; c++) begin
      wide_q[c] <= prod_q[c] >>> shift_copy_q[c/2];
    end
  end

  // Stage 4: round, saturate, mask inactive antennas and zero REs
  logic signed [ProdW-1:0] rounded[Parts];
  logic [Parts-1:0][SAMPLE_W-1:0] sample_q;
  logic [Parts-1:0] sat_q;

  always_comb begin
    for (int unsigned c = 0; c < Parts; c++) begin
      rounded[c] = (wide_q[c] + ProdW'(1)) >>> 1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < Parts; c++) begin
      if (!keep_q[3][c]) begin
        sample_q[c] <= '0;
        sat_q[c] <= 1'b0;
      end else if (rounded[c] > SampleHigh) begin
        sample_q[c] <= 16'h7FFF;
        sat_q[c] <= 1'b1;
      end else if (rounded[c] < SampleLow) begin
        sample_q[c] <= 16'h8000;
        sat_q[c] <= 1'b1;
      end else begin
        sample_q[c] <= SAMPLE_W'(rounded[c]);
        sat_q[c] <= 1'b0;
      end
    end
  end

  assign out_valid_o = valid_q[Latency];
  assign out_slot_o = meta_q[Latency].slot;
  assign out_half_o = meta_q[Latency].half;
  assign out_first_o = meta_q[Latency].first;
  assign out_last_symbol_o = meta_q[Latency].last_symbol;
  assign out_last_job_o = meta_q[Latency].last_job;
  assign out_data_o = sample_q;

  // Stage 5: output saturation count
  logic [6:0] half_sat;

  always_comb begin
    half_sat = '0;
    for (int unsigned c = 0; c < Parts; c++) begin
      half_sat = half_sat + 7'(sat_q[c]);
    end
  end

  ldg_re_sat_count #(
      .INCREMENT_W(7)
  ) u_sat_count (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_i        (job_i),
      .abort_slots_i(abort_slots_i),
      .valid_i      (valid_q[Latency]),
      .slot_i       (meta_q[Latency].slot),
      .first_i      (meta_q[Latency].first),
      .half_i       (meta_q[Latency].half),
      .increment_i  (half_sat),
      .count_o      (sat_count_o)
  );

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> job_i[in_slot_i].valid)
  else $error("ldg_precode_out: input for an empty job slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && !in_half_i |=> in_valid_i && in_half_i)
  else $error("ldg_precode_out: first half not followed by the second");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gain_copy_q == {HalfAnt{gain_copy_q[0]}} &&
                   shift_copy_q == {HalfAnt{shift_copy_q[0]}})
  else $error("ldg_precode_out: copies of the gain or shift disagree");

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_abort_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) abort_slots_i[s] && $past(
        abort_slots_i[s]
    ) && $past(
        abort_slots_i[s], 2
    ) && job_i[s].valid |-> $stable(
        sat_count_o[s]
    ))
    else $error("ldg_precode_out: saturation count of aborted slot %0d changed", s);
  end
`endif

endmodule
