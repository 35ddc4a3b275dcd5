// Soft demapper: eight layers of an uplink RE per cycle, so a job with more than eight
// layers sends each RE as two halves on consecutive cycles. Every half leaves exactly nine
// cycles after it enters, as eight 8-byte layer blocks in fixed positions (the formatter
// packs them). We also keep the output saturation count and the SINR accumulators of each
// job slot, both cleared by the first half of the job's first RE. Neither counts a half of
// an aborted slot, so an aborted job's figures stop at the abort, and a job none of whose REs
// was counted reads zero.
module ldg_demap
  import ldg_pkg::*;
#(
    parameter  ldg_cfg_t    CFG        = LDG_CFG_DEFAULT,
    localparam int unsigned HalfLayers = MAX_LAYERS / 2,
    localparam int unsigned HalfCopies = 2 * NARROW_W / 128
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  job_slots_t                                          job_i,
    input  logic         [ NUM_SLOTS-1:0]                       abort_slots_i,
    input  logic                                                in_valid_i,
    input  logic         [    SLOT_W-1:0]                       in_slot_i,
    input  logic         [HalfLayers-1:0][    SLOT_W-1:0]       in_slot_copy_i,
    input  logic                                                in_half_i,
    input  logic                                                in_last_half_i,
    input  logic                                                in_first_i,
    input  logic                                                in_last_symbol_i,
    input  logic                                                in_last_job_i,
    input  cplx_t        [HalfLayers-1:0]                       in_z_i,
    input  demap_param_t [HalfLayers-1:0]                       in_param_i,
    output logic                                                out_valid_o,
    output logic         [    SLOT_W-1:0]                       out_slot_o,
    output logic         [           1:0][    SLOT_W-1:0]       out_slot_copy_o,
    output logic         [HalfCopies-1:0]                       out_half_copy_o,
    output logic                                                out_last_half_o,
    output logic                                                out_first_o,
    output logic                                                out_last_symbol_o,
    output logic                                                out_last_job_o,
    output logic         [  NARROW_W-1:0]                       out_data_o,
    output logic         [ NUM_SLOTS-1:0][          15:0]       sat_count_o,
    output logic         [ NUM_SLOTS-1:0][MAX_LAYERS-1:0][31:0] sinr_mean_o
);

  localparam int unsigned Latency = 9;
  localparam int unsigned AccW = 56;
  localparam int unsigned TermW = 48;
  localparam logic [AccW-1:0] AccBias = AccW'(1) << 15;  // rounding of the final mean
  localparam int unsigned LayersPerCopy = 4;
  localparam int unsigned StartCopies = MAX_LAYERS / LayersPerCopy;
  localparam int unsigned AccCopies = MAX_LAYERS / 2;

  if (CFG.max_layers > MAX_LAYERS) begin : gen_layer_check
    $error("ldg_demap: more layers than the datapath carries");
  end

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic half;
    logic last_half;
    logic first;
    logic last_symbol;
    logic last_job;
  } meta_t;

  // UQ16.16 SINR of one layer from its mantissa and exponent
  function automatic logic [31:0] rho_fixed(logic [MANT_W-1:0] mant, exp_t exponent);
    logic signed [EXP_W+1:0] shift;
    logic [47:0] wide;
    shift = (EXP_W + 2)'(exponent) + (EXP_W + 2)'(16);
    wide  = '0;
    if (shift >= 0) begin
      wide = 48'(mant) << shift[4:0];
      if (mant == '0) begin
        return '0;
      end else if (shift >= 32 || wide[47:32] != '0) begin
        return '1;
      end
      return wide[31:0];
    end
    if (shift <= -16) begin
      return '0;
    end
    return 32'(mant >> (-shift));
  endfunction

  // Pipeline control
  logic  valid_q [1:Latency+1];
  meta_t meta_q  [1:Latency+1];
  meta_t in_meta;

  assign in_meta = '{
          slot: in_slot_i,
          half: in_half_i,
          last_half: in_last_half_i,
          first: in_first_i,
          last_symbol: in_last_symbol_i,
          last_job: in_last_job_i
      };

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
    meta_q[1] <= in_meta;
    for (int unsigned stage = 2; stage <= Latency + 1; stage++) begin
      meta_q[stage] <= meta_q[stage-1];
    end
  end

  // The half flag selects the formatter's join of two halves, so it leaves with one copy per
  // 128 bits of the joined RE
  logic [HalfCopies-1:0] half_copy_q;
  logic [1:0][SLOT_W-1:0] slot_copy_q;

  for (genvar c = 0; c < 2; c++) begin : gen_slot_copy
    always_ff @(posedge clk_i) begin
      slot_copy_q[c] <= meta_q[Latency-1].slot;
    end
  end

  for (genvar c = 0; c < HalfCopies; c++) begin : gen_half_copy
    always_ff @(posedge clk_i) begin
      half_copy_q[c] <= meta_q[Latency-1].half;
    end
  end

  // Bit-order table of the job in stage 8, selected with one slot copy per two modulations
  bit_order_table_t order_table;
  logic [1:0][SLOT_W-1:0] order_slot_copy_q;

  for (genvar c = 0; c < 2; c++) begin : gen_order_copy
    always_ff @(posedge clk_i) begin
      order_slot_copy_q[c] <= meta_q[7].slot;
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < 4; m++) begin
      order_table[m] = job_i[order_slot_copy_q[m/2]].bit_order[m];
    end
  end

  // Layer datapaths
  logic [HalfLayers-1:0][63:0] layer_bytes;
  logic [HalfLayers-1:0][ 3:0] layer_sat;


  for (genvar l = 0; l < HalfLayers; l++) begin : gen_layer
    logic [LAYER_W-1:0] layer;

    assign layer = {in_half_i, 3'(l)};

    ldg_demap_layer u_layer (
        .clk_i      (clk_i),
        .z_i        (in_z_i[l]),
        .param_i    (in_param_i[l]),
        .mod_i      (job_i[in_slot_copy_i[l]].modulation[layer]),
        .scale_i    (job_i[in_slot_copy_i[l]].llr_scale[layer]),
        .active_i   (LAYER_CNT_W'(layer) < job_i[in_slot_copy_i[l]].layers),
        .symbols_i  (job_i[in_slot_copy_i[l]].out_symbols),
        .order_i    (order_table),
        .bytes_o    (layer_bytes[l]),
        .sat_count_o(layer_sat[l])
    );
  end

  assign out_valid_o = valid_q[Latency];
  assign out_slot_o = meta_q[Latency].slot;
  assign out_half_copy_o = half_copy_q;
  assign out_slot_copy_o = slot_copy_q;
  assign out_last_half_o = meta_q[Latency].last_half;
  assign out_first_o = meta_q[Latency].first;
  assign out_last_symbol_o = meta_q[Latency].last_symbol;
  assign out_last_job_o = meta_q[Latency].last_job;
  assign out_data_o = layer_bytes;

  // Output saturation count
  logic [6:0] half_sat;

  always_comb begin
    half_sat = '0;
    for (int unsigned l = 0; l < HalfLayers; l++) begin
      half_sat = half_sat + 7'(layer_sat[l]);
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

  // SINR terms: rho in UQ16.16 times the reciprocal RE count, split into 16-bit products
  logic [HalfLayers-1:0][31:0] rho_fix_q;
  logic [HalfLayers/LayersPerCopy-1:0][31:0] inverse_copy_q;  // one copy per four layers
  logic [HalfLayers-1:0][3:0][31:0] partial_q;
  logic [HalfLayers-1:0][TermW-1:0] term_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < HalfLayers / LayersPerCopy; c++) begin
      inverse_copy_q[c] <= job_i[in_slot_copy_i[c*LayersPerCopy]].inv_re_count;
    end
    for (int unsigned l = 0; l < HalfLayers; l++) begin
      if (LAYER_CNT_W'({in_half_i, 3'(l)}) < job_i[in_slot_copy_i[l]].layers &&
          !in_param_i[l].zero) begin
        rho_fix_q[l] <= rho_fixed(in_param_i[l].rho_mant, in_param_i[l].rho_exp);
      end else begin
        rho_fix_q[l] <= '0;
      end
      partial_q[l][0] <= 32'(rho_fix_q[l][15:0]) * 32'(inverse_copy_q[l/LayersPerCopy][15:0]);
      partial_q[l][1] <= 32'(rho_fix_q[l][15:0]) * 32'(inverse_copy_q[l/LayersPerCopy][31:16]);
      partial_q[l][2] <= 32'(rho_fix_q[l][31:16]) * 32'(inverse_copy_q[l/LayersPerCopy][15:0]);
      partial_q[l][3] <= 32'(rho_fix_q[l][31:16]) * 32'(inverse_copy_q[l/LayersPerCopy][31:16]);
      term_q[l] <= TermW'((((64'(partial_q[l][1]) + 64'(partial_q[l][2])) << 16) +
                           (64'(partial_q[l][3]) << 32) + 64'(partial_q[l][0])) >> 16);
    end
  end

  // SINR accumulators, biased by 2^15 so that the mean is a plain bit select
  logic [AccW-1:0] acc_q[NUM_SLOTS][MAX_LAYERS];
  logic acc_clear;
  logic acc_valid;
  logic acc_first_valid_q;

  // The started flag gates a slot's 512 mean bits, so it has one copy per four layers
  logic [NUM_SLOTS-1:0][StartCopies-1:0] acc_started_copy_q;

  // Slot and clear flag of the accumulator update, one copy per two layers (112 registers)
  logic [AccCopies-1:0][SLOT_W-1:0] acc_slot_copy_q;
  logic [AccCopies-1:0] acc_clear_copy_q;

  for (genvar c = 0; c < AccCopies; c++) begin : gen_acc_copy
    always_ff @(posedge clk_i) begin
      acc_slot_copy_q[c]  <= meta_q[2].slot;
      acc_clear_copy_q[c] <= meta_q[2].first && !meta_q[2].half;
    end
  end

  assign acc_clear = meta_q[3].first && !meta_q[3].half;
  assign acc_valid = valid_q[3] && (meta_q[3].half ? acc_first_valid_q :
      !abort_slots_i[meta_q[3].slot]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_first_valid_q  <= 1'b0;
      acc_started_copy_q <= '0;
    end else begin
      acc_first_valid_q <= acc_valid;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (!job_i[s].valid) begin
          acc_started_copy_q[s] <= '0;
        end else if (acc_valid && acc_clear && meta_q[3].slot == SLOT_W'(s)) begin
          acc_started_copy_q[s] <= '1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        for (int unsigned u = 0; u < MAX_LAYERS; u++) begin
          acc_q[s][u] <= AccBias;
        end
      end
    end else if (acc_valid) begin
      for (int unsigned u = 0; u < MAX_LAYERS; u++) begin
        if (u / HalfLayers == 32'(meta_q[3].half)) begin
          acc_q[acc_slot_copy_q[u/2]][u] <= (acc_clear_copy_q[u/2] ? AccBias :
              acc_q[acc_slot_copy_q[u/2]][u]) + AccW'(term_q[u%HalfLayers]);
        end else if (acc_clear_copy_q[u/2]) begin
          acc_q[acc_slot_copy_q[u/2]][u] <= AccBias;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      for (int unsigned u = 0; u < MAX_LAYERS; u++) begin
        if (!acc_started_copy_q[s][u/LayersPerCopy]) begin
          sinr_mean_o[s][u] = '0;
        end else if (acc_q[s][u][AccW-1:48] != '0) begin
          sinr_mean_o[s][u] = '1;
        end else begin
          sinr_mean_o[s][u] = acc_q[s][u][47:16];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> job_i[in_slot_i].valid)
  else $error("ldg_demap: input for an empty job slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i |-> in_slot_copy_i == {HalfLayers{in_slot_i}})
  else $error("ldg_demap: copies of the input slot disagree");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && in_half_i |-> job_i[in_slot_i].layers > LAYER_CNT_W'(HalfLayers))
  else $error("ldg_demap: second half for a job of eight layers or fewer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && !in_last_half_i |=> in_valid_i && in_half_i && in_last_half_i)
  else $error("ldg_demap: first half not followed by the second");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      in_valid_i
  ) |-> inverse_copy_q == {(HalfLayers / LayersPerCopy) {inverse_copy_q[0]}})
  else $error("ldg_demap: copies of the reciprocal RE count disagree");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   half_copy_q == {HalfCopies{meta_q[Latency].half}} &&
                   slot_copy_q == {2{meta_q[Latency].slot}})
  else $error("ldg_demap: copies of the output half flag disagree");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[8] |-> order_slot_copy_q == {2{meta_q[8].slot}})
  else $error("ldg_demap: copies of the bit-order slot disagree");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[3] |-> acc_slot_copy_q == {AccCopies{meta_q[3].slot}} &&
                   acc_clear_copy_q == {AccCopies{acc_clear}})
  else $error("ldg_demap: copies of the accumulator slot or clear flag disagree");

  for (genvar l = 0; l < HalfLayers; l++) begin : gen_layer_checks
    for (genvar j = 1; j < 4; j++) begin : gen_shift_copy_check
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       gen_layer[l].u_layer.llr_shift_copy_q[j] ==
                       gen_layer[l].u_layer.llr_shift_copy_q[0])
      else $error("ldg_demap: copies of layer %0d's LLR shift disagree", l);
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_started_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) acc_started_copy_q[s] inside {'0, '1})
    else $error("ldg_demap: copies of slot %0d's started flag disagree", s);
  end

  // An aborted job's figures stay frozen once the RE that was passing has been counted
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_abort_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) abort_slots_i[s] && $past(
        abort_slots_i[s]
    ) && $past(
        abort_slots_i[s], 2
    ) && job_i[s].valid |-> $stable(
        sat_count_o[s]
    ) && $stable(
        sinr_mean_o[s]
    ))
    else $error("ldg_demap: statistics of aborted slot %0d changed", s);
  end
`endif

endmodule
