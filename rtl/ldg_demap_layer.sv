// Soft demapper datapath of one layer. We weight z into x, slice each axis against the Gray
// levels to find, for every label bit, the nearest level with the bit clear and with it set,
// and scale the distance difference by lambda into a clamped 8-bit LLR. The last stage
// applies the bit-order table, or builds the symbol fields when the job outputs symbols.
// Fixed latency of LATENCY cycles, no stalls and no control state.
module ldg_demap_layer
  import ldg_pkg::*;
(
    input  logic                           clk_i,
    input  cplx_t                          z_i,
    input  demap_param_t                   param_i,
    input  logic             [        1:0] mod_i,
    input  logic             [SCALE_W-1:0] scale_i,
    input  logic                           active_i,
    input  logic                           symbols_i,
    input  bit_order_table_t               order_i,     // bit-order table of the job in stage 8
    output logic             [       63:0] bytes_o,
    output logic             [        3:0] sat_count_o
);

  localparam int unsigned AxisBits = 4;
  localparam int unsigned LevelW = 6;
  localparam int unsigned ProdW = 33;  // z * w_mant
  localparam int unsigned WeightW = 50;  // z * w_mant shifted, one extra fraction bit
  localparam int unsigned DistW = 24;  // D_j
  localparam int unsigned ScaledW = 40;  // D_j * lam_mant
  localparam int unsigned LlrWideW = 49;  // D_j * lam_mant shifted, one extra fraction bit
  localparam int unsigned ShiftW = 7;  // signed shift amounts

  // Shifts beyond these limits give the same result: zero to the right, saturation to the left
  localparam int signed WeightShiftMin = -32;
  localparam int signed WeightShiftMax = 17;
  localparam int signed LlrShiftMin = -40;
  localparam int signed LlrShiftMax = 9;

  localparam logic signed [WeightW-1:0] SampleHigh = WeightW'(32767);
  localparam logic signed [WeightW-1:0] SampleLow = -WeightW'(32768);
  localparam logic signed [LlrWideW-1:0] LlrHigh = LlrWideW'(LLR_MAX);
  localparam logic signed [LlrWideW-1:0] LlrLow = -LlrHigh;

  typedef struct packed {
    logic signed [LevelW-1:0] a0;
    logic signed [LevelW-1:0] a1;
  } level_pair_t;

  typedef level_pair_t [AxisBits-1:0] axis_levels_t;

  typedef struct packed {
    logic [1:0] mod;
    logic symbols;
    logic active;
    logic zero;
    logic [MANT_W-1:0] rho_mant;
    exp_t rho_exp;
  } side_t;

  // Level A_i = 2i - (2^m - 1)
  function automatic logic signed [LevelW-1:0] level(logic [4:0] index, logic [3:0] top);
    return LevelW'(signed'({1'b0, index, 1'b0}) - signed'({3'b000, top}));
  endfunction

  // Nearest level with each label bit clear and set. The nearest level overall sits in a
  // run of levels whose bit j is equal. Runs change where index + 1 is an odd multiple of
  // 2^j, so the nearest level with bit j flipped is just below or just above that run.
  function automatic axis_levels_t slice_axis(logic signed [SAMPLE_W-1:0] x, logic [1:0] mod);
    axis_levels_t levels;
    logic [2:0] bits;
    logic [3:0] top;
    logic signed [SAMPLE_W+2:0] biased;
    logic signed [SAMPLE_W+2:0] rounded;
    logic [3:0] index;
    logic [3:0] label;
    logic [5:0] run;
    logic [5:0] low;
    logic [5:0] high;
    logic has_low;
    logic has_high;
    logic signed [LevelW-1:0] level_low;
    logic signed [LevelW-1:0] level_high;
    logic signed [LevelW-1:0] same;
    logic signed [LevelW-1:0] other;
    logic signed [SAMPLE_W+3:0] twice_x;
    logic signed [SAMPLE_W+3:0] middle;

    bits = 3'(mod) + 3'd1;
    top = 4'((5'd1 << bits) - 5'd1);
    biased = (SAMPLE_W + 3)'(x) + ((SAMPLE_W + 3)'(2048) <<< bits);
    rounded = biased >>> 12;
    if (rounded < 0) begin
      index = 4'd0;
    end else if (rounded > signed'((SAMPLE_W + 3)'(top))) begin
      index = top;
    end else begin
      index = rounded[3:0];
    end
    label = index ^ (index >> 1);
    same = level({1'b0, index}, top);
    twice_x = (SAMPLE_W + 4)'(x) <<< 1;

    for (int unsigned j = 0; j < AxisBits; j++) begin
      run  = (6'(index) + (6'd1 << j)) >> (j + 1);
      low  = (run == 6'd0) ? 6'd0 : ((6'd2 * run - 6'd1) << j);
      high = ((6'd2 * run + 6'd1) << j) - 6'd1;
      if (high > 6'(top)) begin
        high = 6'(top);
      end
      has_low = low != 6'd0;
      has_high = high != 6'(top);
      level_low = level(5'(low - 6'd1), top);
      level_high = level(5'(high + 6'd1), top);
      middle = (SAMPLE_W + 4)'(level_low + level_high) <<< 11;
      if (!has_low || (has_high && twice_x >= middle)) begin
        other = level_high;
      end else begin
        other = level_low;
      end
      levels[j].a0 = label[j] ? other : same;
      levels[j].a1 = label[j] ? same : other;
    end
    return levels;
  endfunction

  // Stage 1: weight product, lambda product, shift amounts
  logic signed [ProdW-1:0] weight_prod_q[2];
  logic signed [ShiftW-1:0] weight_shift_q;
  logic [23:0] lam_prod_q;
  side_t side_q[1:8];
  logic signed [ShiftW+2:0] weight_shift;

  assign weight_shift = (ShiftW + 3)'(param_i.w_exp) + (ShiftW + 3)'(1);

  always_ff @(posedge clk_i) begin
    weight_prod_q[0] <= ProdW'(z_i.i) * signed'(ProdW'({1'b0, param_i.w_mant}));
    weight_prod_q[1] <= ProdW'(z_i.q) * signed'(ProdW'({1'b0, param_i.w_mant}));
    if (weight_shift < (ShiftW + 3)'(WeightShiftMin)) begin
      weight_shift_q <= ShiftW'(WeightShiftMin);
    end else if (weight_shift > (ShiftW + 3)'(WeightShiftMax)) begin
      weight_shift_q <= ShiftW'(WeightShiftMax);
    end else begin
      weight_shift_q <= ShiftW'(weight_shift);
    end
    lam_prod_q <= 24'(param_i.rho_mant) * 24'(scale_i);
    side_q[1] <= '{
        mod: mod_i,
        symbols: symbols_i,
        active: active_i,
        zero: param_i.zero,
        rho_mant: param_i.rho_mant,
        rho_exp: param_i.rho_exp
    };
    for (int unsigned stage = 2; stage <= 8; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
  end

  // Stage 2: weight shift, lambda mantissa and the LLR shift
  logic signed [WeightW-1:0] weight_wide_q[2];
  logic [MANT_W-1:0] lam_mant_q[2:5];
  logic signed [ShiftW-1:0] llr_shift_q[2:5];
  logic signed [ShiftW+3:0] llr_shift;
  logic [MANT_W-1:0] lam_mant;

  assign lam_mant = MANT_W'((40'(lam_prod_q) * 40'(IK_MANT[side_q[1].mod])) >> 24);
  assign llr_shift = (ShiftW + 4)'(side_q[1].rho_exp) + (ShiftW + 4)'(3) -
      (ShiftW + 4)'(IK_SHIFT[side_q[1].mod]) - (ShiftW + 4)'(10);

  always_ff @(posedge clk_i) begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      if (weight_shift_q >= 0) begin
        weight_wide_q[axis] <= WeightW'(weight_prod_q[axis]) <<< weight_shift_q;
      end else begin
        weight_wide_q[axis] <= WeightW'(weight_prod_q[axis]) >>> (-weight_shift_q);
      end
    end
    lam_mant_q[2] <= lam_mant;
    if (llr_shift < (ShiftW + 4)'(LlrShiftMin)) begin
      llr_shift_q[2] <= ShiftW'(LlrShiftMin);
    end else if (llr_shift > (ShiftW + 4)'(LlrShiftMax)) begin
      llr_shift_q[2] <= ShiftW'(LlrShiftMax);
    end else begin
      llr_shift_q[2] <= ShiftW'(llr_shift);
    end
    for (int unsigned stage = 3; stage <= 5; stage++) begin
      lam_mant_q[stage] <= lam_mant_q[stage-1];
    end
    for (int unsigned stage = 3; stage <= 5; stage++) begin
      llr_shift_q[stage] <= llr_shift_q[stage-1];
    end
  end

  // Stage 3: weighted symbol x, rounded and saturated
  logic signed [SAMPLE_W-1:0] x_q[3:8][2];
  logic x_sat_q[3:8][2];
  logic signed [WeightW-1:0] weight_rounded[2];

  always_comb begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      weight_rounded[axis] = (weight_wide_q[axis] + WeightW'(1)) >>> 1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      if (weight_rounded[axis] > SampleHigh) begin
        x_q[3][axis] <= 16'sd32767;
        x_sat_q[3][axis] <= 1'b1;
      end else if (weight_rounded[axis] < SampleLow) begin
        x_q[3][axis] <= -16'sd32768;
        x_sat_q[3][axis] <= 1'b1;
      end else begin
        x_q[3][axis] <= SAMPLE_W'(weight_rounded[axis]);
        x_sat_q[3][axis] <= 1'b0;
      end
    end
    for (int unsigned stage = 4; stage <= 8; stage++) begin
      x_q[stage] <= x_q[stage-1];
      x_sat_q[stage] <= x_sat_q[stage-1];
    end
  end

  // Stage 4: slicing
  axis_levels_t levels_q[2];

  always_ff @(posedge clk_i) begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      levels_q[axis] <= slice_axis(x_q[3][axis], side_q[3].mod);
    end
  end

  // Stage 5: distance difference D_j = (A1 - A0) * (2x - (A0 + A1) * 2^11)
  logic signed [DistW-1:0] dist_q[2][AxisBits];
  logic signed [LevelW:0] level_diff[2][AxisBits];
  logic signed [SAMPLE_W+3:0] level_offset[2][AxisBits];

  always_comb begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned j = 0; j < AxisBits; j++) begin
        level_diff[axis][j] = (LevelW + 1)'(levels_q[axis][j].a1) -
            (LevelW + 1)'(levels_q[axis][j].a0);
        level_offset[axis][j] = ((SAMPLE_W + 4)'(x_q[4][axis]) <<< 1) -
            (((SAMPLE_W + 4)'(levels_q[axis][j].a0) + (SAMPLE_W + 4)'(levels_q[axis][j].a1)) <<< 11);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned j = 0; j < AxisBits; j++) begin
        dist_q[axis][j] <= DistW'(level_diff[axis][j]) * DistW'(level_offset[axis][j]);
      end
    end
  end

  // Stage 6: scale by lambda. The LLR shift of stage 7 has one copy per label bit, for the
  // shifters of both axes.
  logic signed [ScaledW-1:0] scaled_q[2][AxisBits];
  logic signed [ShiftW-1:0] llr_shift_copy_q[AxisBits];

  for (genvar j = 0; j < AxisBits; j++) begin : gen_shift_copy
    always_ff @(posedge clk_i) begin
      llr_shift_copy_q[j] <= llr_shift_q[5];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned j = 0; j < AxisBits; j++) begin
        scaled_q[axis][j] <= ScaledW'(dist_q[axis][j]) * signed'(ScaledW'({1'b0, lam_mant_q[5]}));
      end
    end
  end

  // Stage 7: LLR shift, one fraction bit kept for the rounding
  logic signed [LlrWideW-1:0] llr_wide_q[2][AxisBits];

  always_ff @(posedge clk_i) begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned j = 0; j < AxisBits; j++) begin
        if (llr_shift_copy_q[j] >= 0) begin
          llr_wide_q[axis][j] <= LlrWideW'(scaled_q[axis][j]) <<< llr_shift_copy_q[j];
        end else begin
          llr_wide_q[axis][j] <= LlrWideW'(scaled_q[axis][j]) >>> (-llr_shift_copy_q[j]);
        end
      end
    end
  end

  // Stage 8: round and clamp
  logic signed [LLR_W-1:0] llr_q[2][AxisBits];
  logic llr_sat_q[2][AxisBits];
  logic signed [LlrWideW-1:0] llr_rounded[2][AxisBits];

  always_comb begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned j = 0; j < AxisBits; j++) begin
        llr_rounded[axis][j] = (llr_wide_q[axis][j] + LlrWideW'(1)) >>> 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned j = 0; j < AxisBits; j++) begin
        if (llr_rounded[axis][j] > LlrHigh) begin
          llr_q[axis][j] <= LLR_W'(LlrHigh);
          llr_sat_q[axis][j] <= 1'b1;
        end else if (llr_rounded[axis][j] < LlrLow) begin
          llr_q[axis][j] <= LLR_W'(LlrLow);
          llr_sat_q[axis][j] <= 1'b1;
        end else begin
          llr_q[axis][j] <= LLR_W'(llr_rounded[axis][j]);
          llr_sat_q[axis][j] <= 1'b0;
        end
      end
    end
  end

  // Stage 9: bit order or symbol fields, saturation count
  logic [63:0] bytes;
  logic [3:0] sat_count;
  logic [2:0] axis_bits;
  logic invert;
  logic source_axis;
  logic [2:0] source_bit;
  logic signed [LLR_W-1:0] picked;

  assign axis_bits = 3'(side_q[8].mod) + 3'd1;

  always_comb begin
    bytes = '0;
    sat_count = '0;
    invert = 1'b0;
    source_axis = 1'b0;
    source_bit = '0;
    picked = '0;
    if (side_q[8].active && side_q[8].symbols) begin
      if (side_q[8].zero) begin
        bytes[63:56] = 8'h01;
      end else begin
        bytes = {8'h00, side_q[8].rho_exp, side_q[8].rho_mant, x_q[8][1], x_q[8][0]};
        sat_count = 4'(x_sat_q[8][0]) + 4'(x_sat_q[8][1]);
      end
    end else if (side_q[8].active && !side_q[8].zero) begin
      for (int unsigned o = 0; o < 8; o++) begin
        invert = order_i[side_q[8].mod][o].invert;
        source_axis = order_i[side_q[8].mod][o].axis;
        source_bit = order_i[side_q[8].mod][o].source_bit;
        picked = (source_bit < axis_bits) ? llr_q[source_axis][source_bit[1:0]] : '0;
        if (o < 2 * axis_bits) begin
          bytes[8*o+:8] = invert ? -picked : picked;
        end
      end
      for (int unsigned axis = 0; axis < 2; axis++) begin
        for (int unsigned j = 0; j < AxisBits; j++) begin
          if (j < axis_bits) begin
            sat_count = sat_count + 4'(llr_sat_q[axis][j]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    bytes_o <= bytes;
    sat_count_o <= sat_count;
  end

endmodule
