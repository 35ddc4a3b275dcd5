// Alignment of a received vector from its block exponent to the job's reference exponent
module ldg_ingress_align
  import ldg_pkg::*;
(
    input  column_t                 data_i,
    input  exp_t                    exp_i,
    input  exp_t                    ref_i,
    input  ant_e                    antennas_i,
    output column_t                 data_o,
    output logic    [2*MAX_ANT-1:0] sat_o
);

  localparam int unsigned ShiftW = 6;
  localparam int signed MaxShift = SAMPLE_W;
  localparam int unsigned WideW = 2 * SAMPLE_W + MaxShift + 1;

  // Shift k = e_y - e_ref, limited to +-16 where every result is already saturated or zero
  logic signed [EXP_W:0] shift_full;
  logic [ShiftW-1:0] shift_up;

  always_comb begin
    shift_full = $signed({exp_i[EXP_W-1], exp_i}) - $signed({ref_i[EXP_W-1], ref_i});
    if (shift_full > (EXP_W + 1)'(MaxShift)) begin
      shift_up = ShiftW'(2 * MaxShift);
    end else if (shift_full < -(EXP_W + 1)'(MaxShift)) begin
      shift_up = '0;
    end else begin
      shift_up = ShiftW'(shift_full + (EXP_W + 1)'(MaxShift));
    end
  end

  // Y is shifted left by k + 16 and rounded at bit 16, which gives round_shift(Y, -k) for
  // either sign of k with one shifter.
  function automatic void align_one(input sample_t value, input logic [ShiftW-1:0] shift,
                                    output sample_t result, output logic saturated);
    logic signed [WideW-1:0] wide;
    logic signed [WideW-SAMPLE_W-1:0] rounded;
    wide = WideW'(value) <<< shift;
    wide = wide + WideW'(2 ** (SAMPLE_W - 1));
    rounded = wide[WideW-1:SAMPLE_W];
    saturated = rounded > (WideW - SAMPLE_W)'(2 ** (SAMPLE_W - 1) - 1) ||
                rounded < -(WideW - SAMPLE_W)'(2 ** (SAMPLE_W - 1));
    if (!saturated) begin
      result = rounded[SAMPLE_W-1:0];
    end else if (rounded < 0) begin
      result = sample_t'(-(2 ** (SAMPLE_W - 1)));
    end else begin
      result = sample_t'(2 ** (SAMPLE_W - 1) - 1);
    end
  endfunction

  // Every component of the active antennas
  logic [ANT_W-1:0] active;

  assign active = ANT_W'(antennas_of(antennas_i));

  always_comb begin
    for (int unsigned a = 0; a < MAX_ANT; a++) begin
      sample_t value_i;
      sample_t value_q;
      logic sat_i;
      logic sat_q;
      align_one(data_i[a].i, shift_up, value_i, sat_i);
      align_one(data_i[a].q, shift_up, value_q, sat_q);
      if (ANT_W'(a) < active) begin
        data_o[a].i  = value_i;
        data_o[a].q  = value_q;
        sat_o[2*a]   = sat_i;
        sat_o[2*a+1] = sat_q;
      end else begin
        data_o[a] = '0;
        sat_o[2*a] = 1'b0;
        sat_o[2*a+1] = 1'b0;
      end
    end
  end

endmodule
