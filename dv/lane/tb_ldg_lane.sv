// Lane testbench: context sequencer and fill bus model, results checked against ldg_arith_pkg

// The testbench reads whole structures and indices in part, drives the sequencer model with
// blocking assignments in its clocked sampling block, and keeps its random source class here.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
module tb_ldg_lane;
  import ldg_pkg::*;
  import ldg_arith_pkg::*;

`ifdef TB_PNR_LANE
  localparam ldg_cfg_t Cfg = LDG_CFG_PNR_LANE;
`else
  localparam ldg_cfg_t Cfg = LDG_CFG_DEFAULT;
`endif
  localparam int Antennas = int'(Cfg.max_antennas);
  localparam logic [LANE_W-1:0] LaneId = 3'd5;
  localparam int RxDepth = int'(Cfg.rx_queue_depth);
  localparam int FifoDepth = int'(Cfg.result_fifo_depth);
  localparam int MaxBundles = 48;
  localparam int MaxRes = 640;
  localparam int MaxJobs = 8;
  localparam int MaxReports = 12;
  localparam int DrainCycles = 64;
  localparam longint unsigned MaxCycles = 400000;
  localparam real Sqrt3 = 1.7320508075688772;

  // An aborted lane is idle once its last passes have left the post-path (stage 20) and its
  // result FIFO and rx queue have dropped their entries, one per cycle.
  localparam longint unsigned AbortDrainLimit = 48;

  // Abort triggers
  localparam int AbortNone = -1;
  localparam int AbortBusy = 0;
  localparam int AbortTable = 1;
  localparam int AbortFifoFull = 2;
  localparam int AbortPassEntry = 3;
  localparam int AbortPre = 4;

  // Cycles that a held PRE pass waits before the abort, so that the passes before it have left
  // the post-path (stage 20)
  localparam longint unsigned PreSettleCycles = 24;

  // Context and quarter states of the sequencer model
  localparam int CtxFree = 0;
  localparam int CtxBusy = 1;
  localparam int CtxDone = 2;

  localparam int QuarterEmpty = 0;
  localparam int QuarterFill = 1;
  localparam int QuarterPre = 2;
  localparam int QuarterPreWait = 3;
  localparam int QuarterReady = 4;

  // Channel kinds
  localparam int ChanRayleigh = 0;
  localparam int ChanRecipCorner = 1;
  localparam int ChanZero = 2;
  localparam int ChanFullScale = 3;
  localparam int ChanHeadroom = 4;
  localparam int ChanCut = 5;
  localparam int ChanClamp = 6;
  localparam int ChanSaturate = 7;

  // Exponent corners, applied to a job and its bundles after the stimulus is built. The lane
  // sees the exponents only through c, k_reg and the SINR exponent, so the mantissas stay valid.
  localparam int ExpNone = 0;
  localparam int ExpHighC = 1;
  localparam int ExpLowC = 2;
  localparam int ExpRegular = 3;

  // Residual headroom case, in 64-QAM levels: one Q4.11 unit of z is one level
  localparam int HeadroomEh = -2;
  localparam int HeadroomEref = -3;
  localparam int HeadroomLevel = 7;
  localparam real HeadroomTolerance = 0.05;

  // Operand clamp case: weak columns of 0.7 per component, full-scale last column and symbols
  localparam real ClampWeakScale = 0.7;
  localparam longint ClampFull = 8191;
  localparam longint GradMax = (longint'(1) <<< (GRAD_W - 1)) - 1;
  localparam longint GradMin = -(longint'(1) <<< (GRAD_W - 1));

  // Saturation case: every column full scale on antenna 0, weak elsewhere
  localparam real SaturateWeakScale = 0.25;
  localparam longint SaturateFull = 8191;

  typedef struct {
    mode_e mode;
    int layers;
    int iterations;
    ant_e antennas;
    int bundles;
    int res_per_bundle;
    bit interleave;
    int e_ref;
    int e_y_spread;
    real snr_db;
    real channel_scale;
    int channel;
    real pre_fraction;
    bit out_symbols;
    int exponents;
  } job_spec_t;

  typedef cplx_t [Antennas-1:0] rx_vector_t;

  // Components of t whose residual update saturated, [antenna][0 for I, 1 for Q]

  // ---------------------------------------------------------------------------
  // Lane
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  job_slots_t job;
  pass_t pass;
  logic rx_push;
  rx_vector_t rx_data;
  fill_t fill;
  table_write_t table_wr;
  logic table_wr_valid;
  logic table_wr_ready;
  result_t result;
  logic result_valid;
  logic result_ready;
  logic result_drop;
  abort_t abort;
  logic abort_idle;

  ldg_lane #(
      .CFG(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .lane_id_i       (LaneId),
      .job_i           (job),
      .abort_i         (abort),
      .abort_idle_o    (abort_idle),
      .pass_i          (pass),
      .rx_push_i       (rx_push),
      .rx_data_i       (rx_data),
      .fill_i          (fill),
      .table_wr_o      (table_wr),
      .table_wr_valid_o(table_wr_valid),
      .table_wr_ready_i(table_wr_ready),
      .result_o        (result),
      .result_valid_o  (result_valid),
      .result_ready_i  (result_ready),
      .result_drop_o   (result_drop)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Random numbers on named seeds
  // ---------------------------------------------------------------------------

  class random_source;
    longint unsigned state;

    function void seed(longint unsigned value);
      state = value ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int range(int lo, int hi);
      return lo + int'((next() >> 33) % (longint'(hi) - longint'(lo) + 1));
    endfunction

    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function bit chance(real probability);
      return uniform() < probability;
    endfunction

    // Unit variance, sum of four uniforms
    function real gauss();
      real sum;
      sum = 0.0;
      for (int i = 0; i < 4; i++) sum += uniform();
      return (sum - 2.0) * Sqrt3;
    endfunction

    function column_t column();
      logic [COLUMN_W-1:0] value;
      for (int word = 0; word < COLUMN_W / 64; word++) value[word*64+:64] = next();
      return column_t'(value);
    endfunction
  endclass

  random_source rng = new();

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  string test_name;
  bit trace;
  int failures;
  int checks;
  int reports;
  longint unsigned cycle;

  job_spec_t specs[MaxJobs];
  job_t jobs[MaxJobs];
  int job_count;
  int job_loaded[MaxJobs];
  int job_res_left[MaxJobs];

  // Bundles
  int bundle_count;
  int bundle_job[MaxBundles];
  int bundle_eh[MaxBundles];
  int bundle_n[MaxBundles];
  column_t bundle_cols[MaxBundles][MAX_LAYERS];
  layer_table_t bundle_table[MaxBundles];
  int bundle_zeros[MaxBundles];
  bit bundle_has_table[MaxBundles];
  bit bundle_pre_here[MaxBundles];

  // Resource elements in stimulus order
  int re_count;
  int re_bundle[MaxRes];
  int re_job[MaxRes];
  column_t re_data[MaxRes];
  layer_vec_t re_tx[MaxRes];

  // Downlink symbols shared by every RE of an operand clamp or saturation bundle
  layer_vec_t bundle_symbols[MaxBundles];

  // Expected results by sequence number
  bit exp_valid[256];
  int exp_re[256];
  logic [PAYLOAD_W-1:0] exp_payload[256];
  res_vec_t exp_residual[256];
  layer_vec_t exp_v[256];
  res_mask_t exp_saturated[256];
  int exp_passes[256];

  // Model REs whose t saturated, and their saturated components
  int saturated_res;
  int saturated_parts;
  int saturated_outputs;

  // Sequencer model
  int ctx_state[NUM_CTX];
  int ctx_re[NUM_CTX];
  int ctx_pass[NUM_CTX];
  int ctx_seq[NUM_CTX];
  int ctx_quarter[NUM_CTX];

  int rxq_re[$];
  longint unsigned rxq_cycle[$];
  int rxq_seq[$];
  int next_re;
  int next_seq;
  int credits;
  int results_seen;

  int quarter_bundle[NUM_QUARTERS];
  int quarter_base[NUM_QUARTERS];
  int quarter_state[NUM_QUARTERS];
  int quarter_users[NUM_QUARTERS];
  longint unsigned quarter_free_at[NUM_QUARTERS];

  int fill_bundle_q[$];
  int fill_quarter_q[$];
  bit fill_table_q[$];
  int fill_active;
  int fill_row;

  int pre_bundle;
  int pre_quarter;
  int pre_next;

  // Behaviour knobs
  real result_ready_chance;
  real table_ready_chance;
  real fill_gap_chance;
  real foreign_chance;
  real push_chance;
  bit idle_noise;
  int refill_delay;
  bit want_full_run;
  int busy_run;
  int longest_busy_run;
  int most_busy;
  int emit_passes;
  int pre_passes;
  int table_writes;
  int corner_pow2;
  int corner_top;
  int exp_clamps;
  int radius_edges;

  // Abort
  int abort_trigger;
  bit abort_pass_emit;
  int abort_pre_passes;
  longint unsigned pre_held_at;
  longint unsigned rx_active_at;
  real abort_result_ready;
  real abort_table_ready;
  bit abort_running;
  bit abort_finished;
  bit abort_first_checked;
  longint unsigned abort_cycle;
  bit job_aborted[MaxJobs];
  int res_skipped;
  int rx_drops_left;
  int results_dropped;
  bit idle_sampled;
  abort_t abort_lane;

  // Job slot changes against the fill rows that follow them
  bit eager_fill;
  bit slot_reloaded[NUM_SLOTS];
  longint unsigned slot_loaded_at[NUM_SLOTS];
  longint unsigned fill_after_load;

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------

  function automatic void fail(string message);
    failures++;
    if (reports < MaxReports) $display("lane %s: cycle %0d: %s", test_name, cycle, message);
    reports++;
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs and stimulus
  // ---------------------------------------------------------------------------

  function automatic void real_to_mant_exp(real value, output logic [15:0] mant, output exp_t exp);
    real scaled;
    int exponent;
    longint rounded;
    scaled   = value;
    exponent = 0;
    while (scaled >= 65536.0) begin
      scaled = scaled / 2.0;
      exponent++;
    end
    while (scaled < 32768.0) begin
      scaled = scaled * 2.0;
      exponent--;
    end
    rounded = longint'(scaled + 0.5);
    if (rounded >= 65536) begin
      rounded = 32768;
      exponent++;
    end
    mant = 16'(rounded);
    exp  = exp_t'(exponent);
  endfunction

  // A build with fewer antennas than B sees antennas 0..Antennas-1 only. Its jobs keep their B and
  // carry zero on the antennas above, so the model's results at B are the build's exact results.
  function automatic int active_antennas(ant_e code);
    return (int'(antennas_of(code)) < Antennas) ? int'(antennas_of(code)) : Antennas;
  endfunction

  function automatic rx_vector_t rx_vector(column_t value);
    return value[Antennas-1:0];
  endfunction

  function automatic job_t make_job(job_spec_t spec, int index);
    job_t value;
    real  n0;
    value = '0;
    value.valid = 1'b1;
    value.tag = TAG_W'(index + 1);
    value.index = 16'(index);
    value.mode = spec.mode;
    value.out_symbols = spec.out_symbols;
    value.layers = LAYER_CNT_W'(spec.layers);
    value.iterations = ITER_CNT_W'(spec.iterations);
    value.antennas = spec.antennas;
    value.bundle_size = 4'd1;
    value.symbols = 5'd1;
    value.bundle_count = BUNDLE_CNT_W'(spec.bundles);
    value.subcarriers = SUBC_W'(spec.bundles);
    value.re_count = spec.bundles * spec.res_per_bundle;
    value.e_ref = exp_t'(spec.e_ref);
    n0 = 10.0 ** (-spec.snr_db / 10.0);
    if (spec.mode == MODE_DOWNLINK) n0 = 0.05 * real'(spec.layers);
    real_to_mant_exp(n0, value.reg_mant, value.reg_exp);
    real_to_mant_exp(1.0 / n0, value.inv_reg_mant, value.inv_reg_exp);
    value.inv_re_count = 32'hffff_ffff;
    for (int u = 0; u < MAX_LAYERS; u++) begin
      value.modulation[u] = 2'(rng.range(0, 3));
      value.llr_scale[u]  = 8'd32;
    end
    if (spec.channel == ChanHeadroom) begin
      for (int u = 0; u < MAX_LAYERS; u++) value.modulation[u] = 2'd2;
    end
    value.amp_target = 16'h0400;
    return value;
  endfunction

  function automatic longint qam_level(int modulation);
    int levels;
    int level;
    levels = 1 << AXIS_BITS[modulation];
    level  = 2 * rng.range(0, levels - 1) - (levels - 1);
    return longint'(real'(level) * 4096.0 * 2048.0 / real'(KAPPA_Q12[modulation]));
  endfunction

  // Entries whose floor-shifted products sum exactly to target, |component| below 2^13
  function automatic bit make_norm_column(longint target, int antennas, output column_t column);
    /* verilator no_inline_task */
    longint rest;
    longint chunk;
    longint low;
    longint high;
    longint q;
    bit found;
    column = '0;
    rest   = target;
    for (int a = 0; a < antennas && rest > 0; a++) begin
      chunk = (rest > 2000000) ? 2000000 : rest;
      found = 0;
      while (!found && chunk > 0) begin
        for (longint i = 8191; i >= 0 && !found; i--) begin
          low  = 64 * chunk - i * i;
          high = 64 * chunk + 63 - i * i;
          if (high < 0) continue;
          if (low < 0) low = 0;
          q = isqrt_floor(high);
          if (q <= 8191 && q * q >= low) begin
            column[a] = make_cplx(i, (a % 2 == 0) ? q : -q);
            found = 1;
          end
          if (i * i < 64 * chunk - 8191 * 8191) break;
        end
        if (!found) chunk--;
      end
      rest -= chunk;
    end
    return rest == 0;
  endfunction

  function automatic void make_channel(int b, job_spec_t spec, job_t job_value);
    column_t raw[MAX_LAYERS];
    int ant;
    int active;
    real sigma;
    longint target;
    longint first_entry[2];
    cplx_t head;
    int m_max;
    ant = int'(antennas_of(spec.antennas));
    active = active_antennas(spec.antennas);
    for (int u = 0; u < MAX_LAYERS; u++) raw[u] = '0;
    bundle_eh[b] = rng.range(-2, 2);
    sigma = spec.channel_scale / $sqrt(real'(spec.layers)) * 2048.0 * (2.0 ** (-bundle_eh[b]));
    for (int u = 0; u < spec.layers; u++) begin
      for (int a = 0; a < active; a++) begin
        raw[u][a] = make_cplx(
            sat(
                longint'(rng.gauss() * sigma / 1.4142), 16
            ),
            sat(
                longint'(rng.gauss() * sigma / 1.4142), 16)
        );
      end
    end
    case (spec.channel)
      ChanRecipCorner: begin
        // Layer 0 pins the bundle maximum at 2^12, so n = 0 and the others keep their norms
        bundle_eh[b] = 0;
        raw[0] = '0;
        raw[0][0] = make_cplx(4096, 0);
        for (int u = 1; u < spec.layers; u++) begin
          case (rng.range(
              0, 3
          ))
            0: target = longint'(1) <<< rng.range(0, 26);
            1: target = (longint'(1) <<< (rng.range(1, 26) + 1)) - 1;
            2: target = (longint'(1) <<< rng.range(1, 26)) + 1;
            default: target = (longint'(1) <<< rng.range(1, 26)) * 2047 / 1024;
          endcase
          while (target > 2000000 * longint'(active)) target = target >>> 2;
          if (!make_norm_column(target, active, raw[u]))
            fail($sformatf("no column for T = %0d", target));
        end
      end
      ChanZero: begin
        for (int u = 0; u < spec.layers; u++) begin
          case (u % 4)
            1: raw[u] = '0;
            3: begin
              raw[u] = '0;
              raw[u][rng.range(0, active-1)] = make_cplx(longint'(rng.range(-3, 3)), 0);
            end
            default: ;
          endcase
        end
      end
      // A zero column and a weak one (the Rayleigh column scaled by 2^-6) lead the bundle
      ChanCut: begin
        raw[0] = '0;
        for (int a = 0; a < active; a++) begin
          raw[1][a] = make_cplx(re_of(raw[1][a]) / 64, im_of(raw[1][a]) / 64);
        end
      end
      ChanHeadroom: begin
        // Mantissas four times the normalized entries, so n = -2 and c = e_ref - e_h + n = -3
        bundle_eh[b] = HeadroomEh;
        for (int u = 0; u < MAX_LAYERS; u++) raw[u] = '0;
        for (int a = 0; a < active - 1; a++) raw[0][a] = make_cplx(8192, 0);
        raw[0][active-1] = make_cplx(-8192, 0);
        raw[1][active-1] = make_cplx(25396, 0);
      end
      ChanFullScale: begin
        for (int a = 0; a < active; a++) raw[0][a] = make_cplx(-32768, 32767);
        if (spec.layers > 1) for (int a = 0; a < active; a++) raw[1][a] = make_cplx(32767, -32768);
        if (spec.layers > 2) begin
          for (int a = 0; a < active; a++) begin
            raw[2][a] = make_cplx(re_of(raw[2][a]) / 10, im_of(raw[2][a]) / 10);
          end
        end
      end
      ChanClamp: begin
        bundle_eh[b] = 0;
        for (int u = 0; u < spec.layers; u++) begin
          for (int a = 0; a < active; a++) begin
            if (u == spec.layers - 1) begin
              raw[u][a] = make_cplx(ClampFull, ClampFull);
            end else begin
              raw[u][a] = make_cplx(
                  clamp(
                      longint'(rng.gauss() * ClampWeakScale * 2048.0), -ClampFull, ClampFull
                  ),
                  clamp(
                      longint'(rng.gauss() * ClampWeakScale * 2048.0), -ClampFull, ClampFull)
              );
            end
          end
        end
      end
      // Every column is full scale on antenna 0 and weak elsewhere, so H^H H is close to rank
      // one. Each layer's first step clamps v at 16, and two layers in a row push antenna 0 of t
      // past 256.
      ChanSaturate: begin
        bundle_eh[b] = 0;
        for (int u = 0; u < spec.layers; u++) begin
          first_entry[0] = rng.chance(0.5) ? SaturateFull : -SaturateFull;
          first_entry[1] = rng.chance(0.5) ? SaturateFull : -SaturateFull;
          raw[u][0] = make_cplx(first_entry[0], first_entry[1]);
          for (int a = 1; a < active; a++) begin
            raw[u][a] = make_cplx(
                clamp(
                    longint'(rng.gauss() * SaturateWeakScale * 2048.0), -SaturateFull, SaturateFull
                ),
                clamp(
                    longint'(rng.gauss() * SaturateWeakScale * 2048.0), -SaturateFull, SaturateFull)
            );
          end
        end
      end
      default: ;
    endcase
    m_max = bundle_max(raw, spec.layers, ant);
    bundle_n[b] = norm_shift(m_max);
    for (int u = 0; u < MAX_LAYERS; u++) begin
      bundle_cols[b][u] = normalize_column(raw[u], bundle_n[b], ant);
    end
    if (spec.channel == ChanClamp) aim_clamp_column(b, spec, job_value);
    if (spec.channel == ChanSaturate) begin
      // Full-scale symbols along conj(h_u) on antenna 0, so every layer adds to t in one direction
      for (int u = 0; u < MAX_LAYERS; u++) begin
        head = bundle_cols[b][u][0];
        bundle_symbols[b][u] = make_cplx(full_scale(re_of(head) >= 0), full_scale(im_of(head) < 0));
      end
    end
  endfunction

  // The last column keeps its norm and takes, per component, the full-scale sign opposite to t
  // after the weak layers' first passes. Its first G_I is then -4 (|t_I| + |t_Q|) summed over the
  // antennas and divided by B, far below the Q8.15 range, while its symbol's I part is +16.
  function automatic void aim_clamp_column(int b, job_spec_t spec, job_t job_value);
    layer_table_t entries;
    int zero_count;
    res_vec_t t;
    layer_vec_t v;
    int last;
    last = spec.layers - 1;
    bundle_symbols[b] = '0;
    for (int u = 0; u < last; u++) begin
      bundle_symbols[b][u] =
          make_cplx(rng.chance(0.5) ? 32767 : -32768, rng.chance(0.5) ? 32767 : -32768);
    end
    bundle_symbols[b][last] = make_cplx(32767, 32767);
    preprocess_bundle(bundle_cols[b], job_value, bundle_eh[b], bundle_n[b], entries, zero_count);
    t = '0;
    v = '0;
    for (int u = 0; u < last; u++) begin
      iteration_pass(bundle_cols[b][u], u, entries[u], job_value, bundle_symbols[b], t, v);
    end
    for (int a = 0; a < active_antennas(spec.antennas); a++) begin
      bundle_cols[b][last][a] = make_cplx(res_re(t[a]) >= 0 ? -ClampFull : ClampFull,
                                          res_im(t[a]) >= 0 ? -ClampFull : ClampFull);
    end
  endfunction

  function automatic longint full_scale(bit positive);
    return positive ? 32767 : -32768;
  endfunction

  // The bundle's sign pattern turned by a quarter turn per step, kept full scale
  function automatic layer_vec_t turn_symbols(layer_vec_t symbols, int quarters);
    layer_vec_t turned;
    bit positive[2];
    bit kept;
    for (int u = 0; u < MAX_LAYERS; u++) begin
      positive[0] = re_of(symbols[u]) >= 0;
      positive[1] = im_of(symbols[u]) >= 0;
      for (int step = 0; step < quarters; step++) begin
        kept = positive[0];
        positive[0] = !positive[1];
        positive[1] = kept;
      end
      turned[u] = make_cplx(full_scale(positive[0]), full_scale(positive[1]));
    end
    return turned;
  endfunction

  function automatic void make_re(int index, int b, job_spec_t spec, job_t job_value);
    real y_i[MAX_ANT];
    real y_q[MAX_ANT];
    real scale;
    real noise;
    column_t raw;
    int e_y;
    int ant;
    int active;
    int saturations;
    ant = int'(antennas_of(spec.antennas));
    active = active_antennas(spec.antennas);
    re_bundle[index] = b;
    re_tx[index] = '0;
    if (spec.channel == ChanHeadroom) begin
      make_headroom_re(index, spec, job_value);
      return;
    end
    for (int u = 0; u < spec.layers; u++) begin
      re_tx[index][u] = make_cplx(qam_level(int'(job_value.modulation[u])),
                                  qam_level(int'(job_value.modulation[u])));
    end
    if (spec.channel == ChanClamp) re_tx[index] = bundle_symbols[b];
    if (spec.channel == ChanSaturate) begin
      re_tx[index] = turn_symbols(bundle_symbols[b], rng.range(0, 3));
    end
    if (spec.mode == MODE_DOWNLINK) begin
      // Layer u's symbol is word u of the vector, so a reduced build gets layers 0..Antennas-1
      for (int u = Antennas; u < MAX_LAYERS; u++) re_tx[index][u] = '0;
      re_data[index] = column_t'({{(COLUMN_W - NARROW_W) {1'b0}}, re_tx[index]});
      return;
    end

    // y = H x + noise in absolute units
    noise = $sqrt(10.0 ** (-spec.snr_db / 10.0) / 2.0);
    for (int a = 0; a < MAX_ANT; a++) begin
      y_i[a] = 0.0;
      y_q[a] = 0.0;
    end
    scale = 2.0 ** (bundle_eh[b] - bundle_n[b] - 22);
    for (int a = 0; a < active; a++) begin
      for (int u = 0; u < spec.layers; u++) begin
        y_i[a] += scale * real'(re_of(
            bundle_cols[b][u][a]
        ) * re_of(
            re_tx[index][u]
        ) - im_of(
            bundle_cols[b][u][a]
        ) * im_of(
            re_tx[index][u]
        ));
        y_q[a] += scale * real'(re_of(
            bundle_cols[b][u][a]
        ) * im_of(
            re_tx[index][u]
        ) + im_of(
            bundle_cols[b][u][a]
        ) * re_of(
            re_tx[index][u]
        ));
      end
      y_i[a] += noise * rng.gauss();
      y_q[a] += noise * rng.gauss();
    end
    e_y = spec.e_ref + rng.range(-spec.e_y_spread, spec.e_y_spread);
    raw = rng.column();
    for (int a = active; a < ant; a++) raw[a] = '0;
    for (int a = 0; a < active; a++) begin
      raw[a] = make_cplx(
          sat(
              longint'(y_i[a] * 2048.0 * (2.0 ** (-e_y))), 16
          ),
          sat(
              longint'(y_q[a] * 2048.0 * (2.0 ** (-e_y))), 16)
      );
    end
    if (spec.channel == ChanFullScale) begin
      for (int a = 0; a < active; a += 3) raw[a] = make_cplx(32767, -32768);
    end
    align_rx(raw, e_y, job_value, re_data[index], saturations);
  endfunction

  // Both layers send level 7, so y is 7.0 on antennas 0..62 and 7 * (3.1 - 1) = 14.7 on antenna
  // 63 (30106 after rounding). Odd REs arrive one exponent higher and are shifted back at ingress.
  function automatic void make_headroom_re(int index, job_spec_t spec, job_t job_value);
    column_t raw;
    int e_y;
    int active;
    int saturations;
    active = active_antennas(spec.antennas);
    for (int u = 0; u < spec.layers; u++) begin
      re_tx[index][u] = make_cplx(longint'(HeadroomLevel) * 8388608 / longint'(KAPPA_Q12[2]), 0);
    end
    e_y = spec.e_ref + index % 2;
    raw = '0;
    for (int a = 0; a < active - 1; a++) raw[a] = make_cplx(longint'(14336 >>> (index % 2)), 0);
    raw[active-1] = make_cplx((index % 2 == 0) ? 30106 : 15053, 0);
    align_rx(raw, e_y, job_value, re_data[index], saturations);
    if (saturations != 0) fail($sformatf("RE %0d: headroom case saturates at ingress", index));
  endfunction

  // Reciprocal inputs at an exact power of two and at the top table entry
  function automatic void count_corners(int b, job_t job_value);
    longint x;
    int top;
    for (int u = 0; u < job_layers(job_value); u++) begin
      x = column_norm(bundle_cols[b][u], job_antennas(job_value));
      if (x <= 0) continue;
      top = lead(x);
      if ((x & (x - 1)) == 0) corner_pow2++;
      if (top >= 11 && ((x >> (top - 11)) & 64'h7ff) == 64'h7ff) corner_top++;
    end
  endfunction

  // ExpHighC and ExpLowC put c near +250 and -250 (w_exp, rho_exp and the box radius clamp, and
  // R_reg saturates or vanishes). ExpRegular aims k_reg of each bundle at the edges of the
  // regularizer's alignment: 20, the largest shift that still fits 36 bits, 21, 36 and 37, which
  // saturate, and -15, -16 and -17, where the rounded mantissa goes from one to zero.
  function automatic void apply_exponents(int j, int first_bundle, int bundles);
    int k_even[4] = '{36, 20, -16, 0};
    int k_odd[4] = '{21, 37, -17, -15};
    int reg_exp;
    int target;
    int e_h;
    for (int i = 0; i < bundles; i++) begin
      int b;
      b = first_bundle + i;
      case (specs[j].exponents)
        ExpHighC: begin
          jobs[j].e_ref = exp_t'(127);
          bundle_eh[b] = -128 + i % 3;
        end
        ExpLowC: begin
          jobs[j].e_ref = exp_t'(-128);
          bundle_eh[b] = 127 - i % 3;
          jobs[j].inv_reg_exp = exp_t'(100);
        end
        ExpRegular: begin
          reg_exp = signed_exp(jobs[j].reg_exp);
          target = (reg_exp % 2 == 0) ? k_even[i%4] : k_odd[i%4];
          e_h = (reg_exp + 2 * bundle_n[b] + 16 - target) / 2;
          if (e_h < -128 || e_h > 127) fail($sformatf("bundle %0d: e_h %0d out of range", b, e_h));
          bundle_eh[b] = e_h;
        end
        default: ;
      endcase
      preprocess_bundle(bundle_cols[b], jobs[j], bundle_eh[b], bundle_n[b], bundle_table[b],
                        bundle_zeros[b]);
      for (int u = 0; u < specs[j].layers; u++) begin
        if (bundle_table[b][u].zero) continue;
        if (bundle_table[b][u].w_exp inside {exp_t'(127), exp_t'(-128)} ||
            bundle_table[b][u].rho_exp inside {exp_t'(127), exp_t'(-128)}) begin
          exp_clamps++;
        end
        if (specs[j].mode == MODE_BOX &&
            bundle_table[b][u].box_radius inside {16'sd0, 16'sd32767}) begin
          radius_edges++;
        end
      end
    end
  endfunction

  function automatic void build_stimulus();
    int first_bundle;
    int first_re;
    job_spec_t spec;
    bundle_count = 0;
    re_count = 0;
    corner_pow2 = 0;
    corner_top = 0;
    exp_clamps = 0;
    radius_edges = 0;
    for (int j = 0; j < job_count; j++) begin
      spec = specs[j];
      jobs[j] = make_job(spec, j);
      jobs[j].first_bundle = BUNDLE_W'(bundle_count);
      first_bundle = bundle_count;
      for (int i = 0; i < spec.bundles; i++) begin
        make_channel(bundle_count, spec, jobs[j]);
        bundle_job[bundle_count] = j;
        preprocess_bundle(bundle_cols[bundle_count], jobs[j], bundle_eh[bundle_count],
                          bundle_n[bundle_count], bundle_table[bundle_count],
                          bundle_zeros[bundle_count]);
        if (spec.channel == ChanRecipCorner) count_corners(bundle_count, jobs[j]);
        bundle_pre_here[bundle_count]  = rng.chance(spec.pre_fraction);
        bundle_has_table[bundle_count] = !bundle_pre_here[bundle_count];
        bundle_count++;
      end
      first_re = re_count;
      for (int i = 0; i < spec.bundles * spec.res_per_bundle; i++) begin
        int b;
        if (spec.interleave) b = first_bundle + i % spec.bundles;
        else b = first_bundle + i / spec.res_per_bundle;
        re_job[re_count] = j;
        make_re(re_count, b, spec, jobs[j]);
        re_count++;
      end
      job_res_left[j] = re_count - first_re;
      if (spec.exponents != ExpNone) apply_exponents(j, first_bundle, spec.bundles);
    end
    check_stimulus_width();
  endfunction

  // The passes of the cut bundle that run before the abort must hold a zero and a weak column,
  // and figures carried over from them must change the write-backs of the clean bundles after
  // the abort, or a stale count or L_min would go unseen
  function automatic int shift_of(job_t job_value, int l_min);
    int shift;
    if (job_value.mode != MODE_DOWNLINK || l_min < 0) return 0;
    shift = 14 + job_b(job_value) - l_min;
    return shift < 0 ? 0 : shift > 31 ? 31 : shift;
  endfunction

  function automatic void check_cut_stimulus();
    layer_entry_t entry;
    int l_x;
    int cut_zeros;
    int cut_l_min;
    int l_min;
    int stale_l_min;
    int downlink_bundles;
    int exposed;
    cut_zeros = 0;
    cut_l_min = -1;
    for (int u = 0; u < abort_pre_passes; u++) begin
      layer_entry(column_norm(bundle_cols[0][u], job_antennas(jobs[0])), jobs[0], u, bundle_eh[0],
                  bundle_n[0], entry, l_x);
      if (entry.zero) cut_zeros++;
      else if (cut_l_min < 0 || l_x < cut_l_min) cut_l_min = l_x;
    end
    if (cut_zeros == 0 || cut_l_min < 0) fail("cut bundle lacks a zero or a weak column");
    downlink_bundles = 0;
    exposed = 0;
    for (int b = 0; b < bundle_count; b++) begin
      if (bundle_job[b] < NUM_SLOTS) continue;
      if (!bundle_pre_here[b] || bundle_zeros[b] != 0) begin
        fail($sformatf("bundle %0d after the abort is not a clean bundle preprocessed here", b));
      end
      if (jobs[bundle_job[b]].mode != MODE_DOWNLINK) continue;
      downlink_bundles++;
      l_min = -1;
      for (int u = 0; u < job_layers(jobs[bundle_job[b]]); u++) begin
        layer_entry(column_norm(bundle_cols[b][u], job_antennas(jobs[bundle_job[b]])),
                    jobs[bundle_job[b]], u, bundle_eh[b], bundle_n[b], entry, l_x);
        if (!entry.zero && (l_min < 0 || l_x < l_min)) l_min = l_x;
      end
      stale_l_min = (l_min < 0 || cut_l_min < l_min) ? cut_l_min : l_min;
      if (shift_of(jobs[bundle_job[b]], stale_l_min) != int'(bundle_table[b][0].s_shift)) begin
        exposed++;
      end
    end
    if (jobs[0].mode == MODE_DOWNLINK && exposed == 0) begin
      fail("no downlink s_shift depends on the cut bundle");
    end
    $display("lane %s: %0d zero columns and L_min %0d in the cut passes, %0d of %0d exposed",
             test_name, cut_zeros, cut_l_min, exposed, downlink_bundles);
  endfunction

  // Nothing above the build's antennas, or its results would differ from the model's
  function automatic void check_stimulus_width();
    for (int b = 0; b < bundle_count; b++) begin
      for (int u = 0; u < MAX_LAYERS; u++) begin
        for (int a = Antennas; a < MAX_ANT; a++) begin
          if (bundle_cols[b][u][a] != '0) begin
            fail($sformatf("bundle %0d column %0d has antenna %0d set", b, u, a));
          end
        end
      end
    end
    for (int index = 0; index < re_count; index++) begin
      for (int a = Antennas; a < MAX_ANT; a++) begin
        if (re_data[index][a] != '0) fail($sformatf("RE %0d has antenna %0d set", index, a));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected results
  // ---------------------------------------------------------------------------

  // Runs the model's passes of a downlink RE one at a time and checks t = H v after each. Where
  // the model's t differs from the unsaturated sum, that component has saturated and no longer
  // holds H v (arithmetic specification, Ranges), so it leaves the check for the rest of the RE.
  function automatic void replay_downlink(int index, int b, job_t job_value, output res_vec_t t,
                                          output layer_vec_t v, output res_mask_t saturated,
                                          output int misses);
    layer_vec_t s;
    res_vec_t t_before;
    layer_vec_t v_before;
    column_t h;
    longint held_bad;
    longint sum_bad;
    int bad;
    int passes;
    s = active_symbols(re_tx[index], job_value);
    t = '0;
    v = '0;
    saturated = '0;
    misses = 0;
    passes = 0;
    for (int k = 0; k < job_iterations(job_value); k++) begin
      for (int u = 0; u < job_layers(job_value); u++) begin
        h = bundle_cols[b][u];
        t_before = t;
        v_before = v;
        iteration_pass(h, u, bundle_table[b][u], job_value, s, t, v);
        passes++;

        // Saturated components
        bad = mark_saturated(h, u, t_before, v_before, t, v, job_value, saturated, held_bad,
                             sum_bad);
        if (bad >= 0) begin
          fail($sformatf(
               "RE %0d pass %0d: model t[%0d] is %0d, the residual update gives %0d",
               index,
               passes,
               bad,
               held_bad,
               sum_bad
               ));
        end

        if (!residual_within_bound(
                downlink_miss(bundle_cols[b], t, v, job_value, saturated), passes
            )) begin
          misses++;
        end
      end
    end
  endfunction

  function automatic void expect_result(int seq, int index);
    job_t job_value;
    int b;
    res_vec_t r;
    layer_vec_t z;
    int isqrt_mant;
    int isqrt_exp;
    bit zero;
    up_payload_t up;
    down_payload_t down;
    int invariant_bad;
    res_vec_t t;
    layer_vec_t v;
    res_mask_t saturated;
    column_t x;
    int output_sat;
    job_value = jobs[re_job[index]];
    b = re_bundle[index];
    if (exp_valid[seq]) fail($sformatf("sequence number %0d reused while outstanding", seq));
    exp_valid[seq] = 1'b1;
    exp_re[seq] = index;
    exp_passes[seq] = job_layers(job_value) * job_iterations(job_value);
    exp_payload[seq] = '0;
    exp_saturated[seq] = '0;
    if (job_value.mode == MODE_DOWNLINK) begin
      run_passes(bundle_cols[b], bundle_table[b], '0, active_symbols(re_tx[index], job_value),
                 job_value, r, z, invariant_bad);

      // The invariant of unsaturated components replaces the model's count over all of them
      replay_downlink(index, b, job_value, t, v, saturated, invariant_bad);
      if (t != r || v != z) begin
        fail($sformatf("RE %0d: pass-by-pass replay differs from the model", index));
      end
      exp_saturated[seq] = saturated;
      if (saturated != '0) begin
        saturated_res++;
        saturated_parts += $countones(saturated);
      end
      if (specs[re_job[index]].channel == ChanSaturate && saturated == '0) begin
        fail($sformatf("RE %0d: t never saturates", index));
      end
      isqrt(2 * vector_norm(r, job_antennas(job_value)), isqrt_mant, isqrt_exp, zero);
      for (int a = Antennas; a < MAX_ANT; a++) begin
        if (r[a] != '0) fail($sformatf("RE %0d: model t[%0d] set above the build", index, a));
      end
      down = down_payload(r, isqrt_mant, isqrt_exp, zero);
      exp_payload[seq] = down;
      if (saturated != '0) begin
        precoder_output(r, isqrt_mant, isqrt_exp, zero, job_value, x, output_sat);
        if (output_sat != 0) saturated_outputs++;
      end
    end else begin
      run_passes(bundle_cols[b], bundle_table[b], re_data[index], '0, job_value, r, z,
                 invariant_bad);
      up = up_payload(z, bundle_table[b], job_value);
      exp_payload[seq][$bits(up_payload_t)-1:0] = up;
    end
    note_invariant(exp_passes[seq], invariant_bad);
    exp_residual[seq] = r;
    exp_v[seq] = z;
  endfunction

  function automatic string cplx_text(cplx_t value);
    return $sformatf("(%0d,%0d)", re_of(value), im_of(value));
  endfunction

  function automatic void check_result(result_t seen);
    int seq;
    int index;
    job_t job_value;
    int b;
    up_payload_t up_seen;
    up_payload_t up_exp;
    down_payload_t down_seen;
    down_payload_t down_exp;
    longint error;
    longint radius;
    int shown;
    seq = int'(seen.seq);
    checks++;
    if (!exp_valid[seq]) begin
      fail($sformatf("result for sequence number %0d that is not outstanding", seq));
      return;
    end
    exp_valid[seq] = 1'b0;
    results_seen++;
    index = exp_re[seq];
    job_value = jobs[re_job[index]];
    b = re_bundle[index];
    job_res_left[re_job[index]]--;
    if (int'(seen.slot) != re_job[index] % NUM_SLOTS) begin
      fail($sformatf(
           "seq %0d: slot expected %0d, seen %0d", seq, re_job[index] % NUM_SLOTS, seen.slot));
    end
    shown = 0;
    if (job_value.mode == MODE_DOWNLINK) begin
      down_seen = seen.payload;
      down_exp  = exp_payload[seq];
      if (down_seen != down_exp) begin
        for (int a = 0; a < MAX_ANT && shown < 2; a++) begin
          if (down_seen.t[a] != down_exp.t[a]) begin
            fail($sformatf(
                 "seq %0d RE %0d: t[%0d] expected (%0d,%0d), seen (%0d,%0d)",
                 seq,
                 index,
                 a,
                 res_re(
                     down_exp.t[a]
                 ),
                 res_im(
                     down_exp.t[a]
                 ),
                 res_re(
                     down_seen.t[a]
                 ),
                 res_im(
                     down_seen.t[a]
                 )
                 ));
            shown++;
          end
        end
        if ({down_seen.isqrt_mant, down_seen.isqrt_exp, down_seen.zero}
            != {down_exp.isqrt_mant, down_exp.isqrt_exp, down_exp.zero}) begin
          fail($sformatf(
               "seq %0d RE %0d: isqrt expected %0d/%0d/%0d, seen %0d/%0d/%0d",
               seq,
               index,
               down_exp.isqrt_mant,
               down_exp.isqrt_exp,
               down_exp.zero,
               down_seen.isqrt_mant,
               down_seen.isqrt_exp,
               down_seen.zero
               ));
        end
        if (shown == 0) fail($sformatf("seq %0d RE %0d: payload differs", seq, index));
      end

      if (specs[re_job[index]].channel == ChanClamp) check_clamp_reached(index);

      // Invariant through the lane's t, on the components that the model did not saturate
      error = downlink_miss(bundle_cols[b], down_seen.t, exp_v[seq], job_value, exp_saturated[seq]);
      if (!residual_within_bound(error, exp_passes[seq])) begin
        fail($sformatf("seq %0d: lane t misses H v by %0.2f LSB", seq, real'(error) / 2048.0));
      end
    end else begin
      up_seen = seen.payload[$bits(up_payload_t)-1:0];
      up_exp  = exp_payload[seq][$bits(up_payload_t)-1:0];
      if (up_seen != up_exp) begin
        for (int u = 0; u < MAX_LAYERS && shown < 3; u++) begin
          if (up_seen.z[u] != up_exp.z[u]) begin
            fail($sformatf(
                 "seq %0d RE %0d (bundle %0d, U %0d, K %0d): z[%0d] expected %s, seen %s",
                 seq,
                 index,
                 b,
                 job_layers(
                     job_value
                 ),
                 job_iterations(
                     job_value
                 ),
                 u,
                 cplx_text(
                     up_exp.z[u]
                 ),
                 cplx_text(
                     up_seen.z[u]
                 )
                 ));
            shown++;
          end
          if (up_seen.demap[u] != up_exp.demap[u]) begin
            fail($sformatf(
                 "seq %0d RE %0d: demap[%0d] expected w %0d*2^%0d rho %0d*2^%0d zero %0d, seen w %0d*2^%0d rho %0d*2^%0d zero %0d",
                 seq,
                 index,
                 u,
                 up_exp.demap[u].w_mant,
                 signed_exp(
                     up_exp.demap[u].w_exp
                 ),
                 up_exp.demap[u].rho_mant,
                 signed_exp(
                     up_exp.demap[u].rho_exp
                 ),
                 up_exp.demap[u].zero,
                 up_seen.demap[u].w_mant,
                 signed_exp(
                     up_seen.demap[u].w_exp
                 ),
                 up_seen.demap[u].rho_mant,
                 signed_exp(
                     up_seen.demap[u].rho_exp
                 ),
                 up_seen.demap[u].zero
                 ));
            shown++;
          end
        end
        if (shown == 0)
          fail($sformatf("seq %0d RE %0d: reserved bits of the payload set", seq, index));
      end
      if (seen.payload[PAYLOAD_W-1:$bits(up_payload_t)] != '0) begin
        fail($sformatf("seq %0d RE %0d: payload bits above the uplink result set", seq, index));
      end

      if (specs[re_job[index]].channel == ChanHeadroom) check_headroom(index, up_seen.z);

      // Invariant through the lane's z, and the box radius
      error =
          residual_error(bundle_cols[b], exp_residual[seq], re_data[index], up_seen.z, job_value);
      if (!residual_within_bound(error, exp_passes[seq])) begin
        fail($sformatf(
             "seq %0d: y - H z of the lane's z misses the residual by %0.2f LSB",
             seq,
             real'(error) / 2048.0
             ));
      end
      if (job_value.mode == MODE_BOX) begin
        for (int u = 0; u < job_layers(job_value); u++) begin
          radius = longint'($signed(bundle_table[b][u].box_radius));
          if (re_of(
                  up_seen.z[u]
              ) > radius || re_of(
                  up_seen.z[u]
              ) < -radius || im_of(
                  up_seen.z[u]
              ) > radius || im_of(
                  up_seen.z[u]
              ) < -radius) begin
            fail($sformatf(
                 "seq %0d: z[%0d] = %s outside the box radius %0d",
                 seq,
                 u,
                 cplx_text(
                     up_seen.z[u]
                 ),
                 radius
                 ));
          end
        end
      end
    end
  endfunction

  function automatic void check_table(table_write_t seen);
    int b;
    checks++;
    table_writes++;
    if (pre_bundle < 0 || quarter_state[pre_quarter] != QuarterPreWait) begin
      fail("table write-back with no preprocessing finished");
      return;
    end
    b = pre_bundle;
    if (int'(seen.bundle) != b || int'(seen.slot) != bundle_job[b] % NUM_SLOTS) begin
      fail($sformatf(
           "table write-back names bundle %0d slot %0d, expected %0d slot %0d",
           seen.bundle,
           seen.slot,
           b,
           bundle_job[b] % NUM_SLOTS
           ));
    end
    if (int'(seen.zero_columns) != bundle_zeros[b]) begin
      fail($sformatf(
           "bundle %0d: zero-column count expected %0d, seen %0d",
           b,
           bundle_zeros[b],
           seen.zero_columns
           ));
    end
    for (int u = 0; u < MAX_LAYERS; u++) begin
      if (seen.table_row[u] != bundle_table[b][u]) begin
        fail($sformatf(
             "bundle %0d layer %0d (U %0d): table entry expected %s, seen %s",
             b,
             u,
             job_layers(
                 jobs[bundle_job[b]]
             ),
             entry_text(
                 bundle_table[b][u]
             ),
             entry_text(
                 seen.table_row[u]
             )
             ));
      end
    end
    bundle_has_table[b] = 1'b1;
    quarter_state[pre_quarter] = QuarterReady;
    pre_bundle = -1;
  endfunction

  // Checked in real arithmetic without the model. Level 7 sits at 7.0 in z units, so a symbol is
  // z / kappa in unit power. No power-of-two c gives that scale with |y| < 16, and c = -3 puts the
  // box radius (alpha 2^-c = 8.64 levels) outside the level-7 point.
  function automatic void check_headroom(int index, layer_vec_t z);
    int  b;
    int  ant;
    int  c;
    real norm;
    real inner;
    real step;
    real peak;
    real kappa;
    real target;
    real symbol;
    real radius;
    real error;
    b = re_bundle[index];
    ant = active_antennas(jobs[re_job[index]].antennas);
    c = bundle_c(jobs[re_job[index]], bundle_eh[b], bundle_n[b]);
    kappa = real'(KAPPA_Q12[2]) / 4096.0;
    target = real'(HeadroomLevel) / $sqrt(42.0);
    checks++;
    if (c != -3 || bundle_n[b] != -2) begin
      fail($sformatf(
           "RE %0d: headroom case has c %0d and n %0d, expected -3 and -2", index, c, bundle_n[b]));
    end

    // The case must leave more than 16 on the last antenna after the first step
    norm  = 0.0;
    inner = 0.0;
    for (int a = 0; a < ant; a++) begin
      norm += real'(re_of(bundle_cols[b][0][a])) ** 2 / 4194304.0;
      inner += real'(re_of(bundle_cols[b][0][a]) * re_of(re_data[index][a])) / 4194304.0;
    end
    radius = real'(ALPHA_Q14[2]) / 16384.0 * (2.0 ** (-c));
    step   = inner / norm;
    if (step > radius) step = radius;
    peak = real'(re_of(re_data[index][ant-1])) / 2048.0 -
        real'(re_of(bundle_cols[b][0][ant-1])) / 2048.0 * step;
    if (peak <= 16.0) begin
      fail($sformatf("RE %0d: first step leaves only %0.2f on antenna %0d", index, peak, ant - 1));
    end

    for (int u = 0; u < 2; u++) begin
      symbol = real'(re_of(z[u])) / 2048.0 / kappa;
      error  = symbol - target;
      if (error > HeadroomTolerance || error < -HeadroomTolerance || im_of(z[u]) != 0) begin
        fail($sformatf(
             "RE %0d: layer %0d detected as %s, %0.4f in unit power, expected %0.4f",
             index,
             u,
             cplx_text(
                 z[u]
             ),
             symbol,
             target
             ));
      end
    end
    if (index == 0) begin
      $display("lane %s: first step leaves %0.2f on antenna %0d, z %s %s", test_name, peak,
               ant - 1, cplx_text(z[0]), cplx_text(z[1]));
    end
  endfunction

  // Replays the model's passes of an operand clamp RE and checks that G drops below the Q8.15
  // range before its saturation and that S' - G rises above it before the operand's saturation
  function automatic void check_clamp_reached(int index);
    job_t job_value;
    int b;
    layer_vec_t s;
    res_vec_t t;
    layer_vec_t v;
    layer_entry_t entry;
    longint tree[2];
    longint symbol;
    longint grad;
    longint operand;
    longint lowest_grad;
    longint highest_operand;
    job_value = jobs[re_job[index]];
    b = re_bundle[index];
    s = active_symbols(re_tx[index], job_value);
    t = '0;
    v = '0;
    lowest_grad = 0;
    highest_operand = 0;
    for (int k = 0; k < job_iterations(job_value); k++) begin
      for (int u = 0; u < job_layers(job_value); u++) begin
        entry = bundle_table[b][u];
        inner_product(bundle_cols[b][u], t, job_antennas(job_value), tree[0], tree[1]);
        for (int c = 0; c < 2; c++) begin
          grad = round_shift(tree[c], job_b(job_value) + 1);
          symbol = (c == 0) ? re_of(s[u]) : im_of(s[u]);
          operand = sat(round_shift(symbol, int'(entry.s_shift) - 4), GRAD_W) - sat(grad, GRAD_W);
          if (grad < lowest_grad) lowest_grad = grad;
          if (operand > highest_operand) highest_operand = operand;
        end
        iteration_pass(bundle_cols[b][u], u, entry, job_value, s, t, v);
      end
    end
    checks++;
    if (lowest_grad >= GradMin || highest_operand <= GradMax) begin
      fail($sformatf(
           "RE %0d: G reaches only %0.2f and S' - G only %0.2f, both must pass 256",
           index,
           real'(lowest_grad) / 32768.0,
           real'(highest_operand) / 32768.0
           ));
    end
    if (index == re_count - 1 || trace) begin
      $display("lane %s: RE %0d, lowest G %0.2f, highest S' - G %0.2f, s_shift %0d", test_name,
               index, real'(lowest_grad) / 32768.0, real'(highest_operand) / 32768.0,
               entry.s_shift);
    end
  endfunction

  function automatic string entry_text(layer_entry_t entry);
    longint radius;
    radius = longint'($signed(entry.box_radius));
    return $sformatf(
        "{zero %0d d %0d>>%0d p %0d a %0d rho %0d*2^%0d w %0d*2^%0d s %0d rsv %0h}",
        entry.zero,
        entry.d_mant,
        entry.d_shift,
        entry.gain,
        radius,
        entry.rho_mant,
        signed_exp(
            entry.rho_exp
        ),
        entry.w_mant,
        signed_exp(
            entry.w_exp
        ),
        entry.s_shift,
        entry.reserved
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Output sampling (handshakes complete at this edge)
  // ---------------------------------------------------------------------------

  // The lane registers the abort on the way in, so in the first cycle of an abort it may still
  // offer a result or write-back of an aborted slot. The reorder buffer and the channel buffer
  // take such a transfer and drop it, and so does this model. From the next cycle on nothing of
  // an aborted slot may be offered.
  always @(posedge clk) begin
    if (rst_n) begin
      if (result_valid && result_ready) begin
        credits++;
        if (abort.slots[result.slot]) begin
          results_dropped++;
        end else begin
          check_result(result);
        end
      end
      if (table_wr_valid && table_wr_ready && !abort.slots[table_wr.slot]) check_table(table_wr);
      if (result_drop) begin
        credits++;
        results_dropped++;
      end
      if (result_valid && abort_lane.slots[result.slot]) fail("result of an aborted slot offered");
      if (table_wr_valid && abort_lane.slots[table_wr.slot]) begin
        fail("table write-back of an aborted slot offered");
      end
      if (result_drop && !abort.active && !abort_lane.active) begin
        fail("result dropped outside an abort");
      end
      if (fill.valid && fill.lane == LaneId && slot_reloaded[fill.slot]) begin
        if (cycle - slot_loaded_at[fill.slot] < fill_after_load) begin
          fill_after_load = cycle - slot_loaded_at[fill.slot];
        end
      end
      idle_sampled = abort_idle;
    end
    abort_lane = abort;
  end

  // ---------------------------------------------------------------------------
  // Sequencer, fill bus and rx queue model, one decision per cycle
  // ---------------------------------------------------------------------------

  function automatic int span_of(int b);
    return (job_layers(jobs[bundle_job[b]]) > QUARTER_COLS) ? 2 : 1;
  endfunction

  function automatic int resident_quarter(int b);
    for (int q = 0; q < NUM_QUARTERS; q++) begin
      if (quarter_base[q] == q && quarter_bundle[q] == b) return q;
    end
    return -1;
  endfunction

  function automatic bit quarter_evictable(int q);
    int base;
    base = quarter_base[q];
    if (base < 0) return 1'b1;
    return quarter_users[base] == 0 && quarter_state[base] == QuarterReady
        && cycle >= quarter_free_at[base];
  endfunction

  function automatic void evict(int q);
    int base;
    int span;
    base = quarter_base[q];
    if (base < 0) return;
    span = span_of(quarter_bundle[base]);
    for (int i = base; i < base + span; i++) begin
      quarter_base[i]   = -1;
      quarter_bundle[i] = -1;
      quarter_state[i]  = QuarterEmpty;
      quarter_users[i]  = 0;
    end
  endfunction

  // Give bundle b a quarter (or pair) and queue its fill; -1 if none is free now
  function automatic int allocate(int b);
    int span;
    int candidates[$];
    int pick;
    bit ok;
    span = span_of(b);
    if (bundle_pre_here[b] && !bundle_has_table[b] && pre_bundle >= 0) return -1;
    for (int q = 0; q < NUM_QUARTERS; q += span) begin
      ok = 1'b1;
      for (int i = q; i < q + span; i++) if (!quarter_evictable(i)) ok = 1'b0;
      if (ok) candidates.push_back(q);
    end
    if (candidates.size() == 0) return -1;
    pick = candidates[rng.range(0, candidates.size()-1)];
    for (int i = pick; i < pick + span; i++) evict(i);
    for (int i = pick; i < pick + span; i++) begin
      quarter_base[i]   = pick;
      quarter_bundle[i] = b;
      quarter_state[i]  = QuarterFill;
      quarter_users[i]  = 0;
    end
    fill_bundle_q.push_back(b);
    fill_quarter_q.push_back(pick);
    fill_table_q.push_back(bundle_has_table[b]);
    if (!bundle_has_table[b]) begin
      pre_bundle = b;
      pre_quarter = pick;
      pre_next = 0;
    end
    return pick;
  endfunction

  function automatic pass_t idle_pass(int phase);
    pass_t value;
    value = idle_noise ? pass_t'(rng.next()) : '0;
    value.kind = PASS_NONE;
    value.first = 1'b0;
    value.ctx = CTX_W'(phase);
    return value;
  endfunction

  function automatic pass_t context_pass(int phase);
    pass_t value;
    job_t job_value;
    int index;
    int total;
    int layers;
    bit downlink;
    index = ctx_re[phase];
    job_value = jobs[re_job[index]];
    layers = job_layers(job_value);
    downlink = job_value.mode == MODE_DOWNLINK;
    total = layers * job_iterations(job_value) + (downlink ? 1 : 0);
    value = '0;
    value.ctx = CTX_W'(phase);
    value.slot = SLOT_W'(re_job[index] % NUM_SLOTS);
    value.quarter = QUARTER_W'(ctx_quarter[phase]);
    value.seq = SEQ_W'(ctx_seq[phase]);
    if (ctx_state[phase] == CtxDone) begin
      value.kind = PASS_EMIT;
      value.layer = '0;
      value.iteration = '0;
      emit_passes++;
    end else begin
      if (downlink && ctx_pass[phase] == total - 1) begin
        value.kind = PASS_NORM;
      end else begin
        value.kind = PASS_ITER;
        value.layer = LAYER_W'(ctx_pass[phase] % layers);
        value.iteration = ITER_W'(ctx_pass[phase] / layers);
      end
      value.first = ctx_pass[phase] == 0;
      value.last  = ctx_pass[phase] == total - 1;
      ctx_pass[phase]++;
    end
    if (value.last || value.kind == PASS_EMIT) begin
      if (credits > 0) begin
        credits--;
        value.emit = 1'b1;
        ctx_state[phase] = CtxFree;
        quarter_users[ctx_quarter[phase]]--;
        quarter_free_at[ctx_quarter[phase]] = cycle + longint'(refill_delay);
      end else begin
        ctx_state[phase] = CtxDone;
      end
    end
    return value;
  endfunction

  // Abort of every job in flight, as the dispatcher does it: contexts and preprocessing stop
  // issuing, queued REs and fills are dropped, and no quarter is reused before the lane is idle.
  function automatic void abort_begin();
    int busy;
    busy = 0;
    for (int c = 0; c < NUM_CTX; c++) if (ctx_state[c] != CtxFree) busy++;
    abort = '0;
    abort.active = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) abort.slots[s] = job[s].valid;
    for (int j = 0; j < job_count; j++) begin
      job_aborted[j] = job_loaded[j] == 1 && job_res_left[j] > 0;
      if (job_aborted[j]) res_skipped += job_res_left[j];
    end
    for (int seq = 0; seq < 256; seq++) begin
      if (exp_valid[seq] && job_aborted[re_job[exp_re[seq]]]) exp_valid[seq] = 1'b0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_state[c] != CtxFree && job_aborted[re_job[ctx_re[c]]]) ctx_state[c] = CtxFree;
    end
    rx_drops_left = rxq_re.size();
    rxq_re.delete();
    rxq_cycle.delete();
    rxq_seq.delete();
    pre_bundle = -1;
    while (fill_bundle_q.size() > ((fill_active >= 0) ? 1 : 0)) begin
      void'(fill_bundle_q.pop_back());
      void'(fill_quarter_q.pop_back());
      void'(fill_table_q.pop_back());
    end
    while (next_re < re_count && job_aborted[re_job[next_re]]) next_re++;
    abort_running = 1'b1;
    abort_first_checked = 1'b0;
    abort_cycle = cycle;
    result_ready_chance = abort_result_ready;
    table_ready_chance = abort_table_ready;
    $display("lane %s: abort at cycle %0d with %0d contexts busy, %0d REs queued, %0d credits",
             test_name, cycle, busy, rx_drops_left, credits);
  endfunction

  function automatic void abort_end();
    for (int q = 0; q < NUM_QUARTERS; q++) begin
      if (quarter_base[q] == q && job_aborted[bundle_job[quarter_bundle[q]]]) evict(q);
    end
    for (int j = 0; j < job_count; j++) begin
      if (job_aborted[j]) begin
        job_res_left[j] = 0;
        job[j%NUM_SLOTS].valid = 1'b0;
      end
    end
    abort = '0;
    abort_running = 1'b0;
    abort_finished = 1'b1;
    result_ready_chance = 0.8;
    table_ready_chance = 0.6;
  endfunction

  function automatic void abort_control();
    if (!abort_running && !abort_finished) begin
      int busy;
      bit go;
      busy = 0;
      for (int c = 0; c < NUM_CTX; c++) if (ctx_state[c] != CtxFree) busy++;
      case (abort_trigger)
        AbortBusy: go = busy >= NUM_CTX - 2 && rxq_re.size() >= 2;
        AbortTable: go = table_wr_valid;
        AbortFifoFull: go = credits == 0 && result_valid && busy >= 4;
        AbortPre: go = pre_cut_held() && cycle >= pre_held_at + PreSettleCycles;
        default: go = 1'b0;
      endcase
      if (go) abort_begin();
    end else if (abort_running) begin
      if (!abort_first_checked) begin
        abort_first_checked = 1'b1;
        if (idle_sampled) fail("lane idle in the first cycle of an abort with passes in flight");
      end else if (idle_sampled && rx_drops_left == 0 && fill_bundle_q.size() == 0) begin
        if (cycle - abort_cycle > AbortDrainLimit) begin
          fail($sformatf("abort drain took %0d cycles", cycle - abort_cycle));
        end
        if (credits != FifoDepth) fail($sformatf("%0d result credits after the abort", credits));
        if (abort_trigger == AbortFifoFull && results_dropped == 0) begin
          fail("no result dropped from a full result FIFO");
        end
        if (abort_pass_emit && results_dropped == 0) begin
          fail("the result of the emitting pass that met the abort was not dropped");
        end
        $display("lane %s: idle %0d cycles after the abort, %0d results dropped", test_name,
                 cycle - abort_cycle, results_dropped);
        abort_end();
      end else if (cycle - abort_cycle > 4 * AbortDrainLimit) begin
        fail("lane never idle after the abort");
        abort_end();
      end
    end
  endfunction

  // The first job's first bundle stops after abort_pre_passes PRE passes and waits for the abort
  function automatic bit pre_cut_held();
    return abort_trigger == AbortPre && !abort_running && !abort_finished && pre_bundle >= 0 &&
        bundle_job[pre_bundle] == 0 && pre_next == abort_pre_passes;
  endfunction

  // Fill bus, with gaps and rows for other lanes
  function automatic void drive_fill();
    int b;
    int q;
    int rows;
    fill_t row;
    row = fill_t'({rng.column(), rng.column()});
    row.valid = 1'b0;
    if (fill_active < 0 && fill_bundle_q.size() > 0) begin
      fill_active = 0;
      fill_row = 0;
    end
    if (fill_active >= 0 && !rng.chance(fill_gap_chance)) begin
      b = fill_bundle_q[0];
      q = fill_quarter_q[0];
      rows = job_layers(jobs[bundle_job[b]]);
      row.valid = 1'b1;
      row.lane = LaneId;
      row.quarter = QUARTER_W'(q);
      row.bundle = BUNDLE_W'(b);
      row.slot = SLOT_W'(bundle_job[b] % NUM_SLOTS);
      row.bundle_exp = exp_t'(bundle_eh[b]);
      row.norm_shift = NSHIFT_W'(bundle_n[b]);
      if (fill_row < rows) begin
        row.row  = ROW_W'(fill_row);
        row.data = bundle_cols[b][fill_row];
        row.last = !fill_table_q[0] && fill_row == rows - 1;
      end else begin
        row.row  = ROW_W'(TABLE_ROW);
        row.data = column_t'(bundle_table[b]);
        row.last = 1'b1;
      end
      fill_row++;
      if (row.last) begin
        quarter_state[q] = fill_table_q[0] ? QuarterReady : QuarterPre;
        void'(fill_bundle_q.pop_front());
        void'(fill_quarter_q.pop_front());
        void'(fill_table_q.pop_front());
        fill_active = -1;
      end
    end else if (rng.chance(foreign_chance)) begin
      row.valid = 1'b1;
      row.lane  = LaneId ^ LANE_W'(rng.range(1, 7));
    end
    fill = row;
    if (trace && row.valid && row.lane == LaneId) begin
      $display("trace %0d: fill bundle %0d quarter %0d row %0d last %0d", cycle, row.bundle,
               row.quarter, row.row, row.last);
    end
  endfunction

  // Rx queue pushes, with a fill ahead of a bundle's first RE
  function automatic void drive_push();
    int b;
    int q;
    rx_push = 1'b0;
    rx_data = rx_vector(rng.column());
    if (next_re < re_count && job_loaded[re_job[next_re]] == 1 && rxq_re.size() < RxDepth
        && !abort.active && rng.chance(
            push_chance
        )) begin
      b = re_bundle[next_re];
      q = resident_quarter(b);
      if (q < 0) q = allocate(b);
      if (q >= 0) begin
        rx_active_at = cycle;
        rx_push = 1'b1;
        rx_data = rx_vector(re_data[next_re]);
        rxq_re.push_back(next_re);
        rxq_cycle.push_back(cycle);
        rxq_seq.push_back(next_seq);
        if (trace)
          $display(
              "trace %0d: push RE %0d seq %0d bundle %0d quarter %0d",
              cycle,
              next_re,
              next_seq,
              b,
              q
          );
        quarter_users[q]++;
        next_seq = (next_seq + 1) % 256;
        next_re++;
      end
    end
  endfunction

  task automatic drive_cycle();
    int phase;
    int busy;
    pass_t next_pass;
    phase = int'(cycle % 64'(NUM_CTX));
    abort_control();

    // Pass of the context that owns this phase
    next_pass = idle_pass(phase);
    if (ctx_state[phase] != CtxFree) begin
      next_pass = context_pass(phase);
    end else if (rxq_re.size() > 0 && rxq_cycle[0] < cycle && quarter_state[resident_quarter(
            re_bundle[rxq_re[0]]
        )] == QuarterReady) begin
      ctx_state[phase] = CtxBusy;
      ctx_re[phase] = rxq_re.pop_front();
      void'(rxq_cycle.pop_front());
      ctx_seq[phase] = rxq_seq.pop_front();
      ctx_pass[phase] = 0;
      ctx_quarter[phase] = resident_quarter(re_bundle[ctx_re[phase]]);
      expect_result(ctx_seq[phase], ctx_re[phase]);
      next_pass = context_pass(phase);
    end else if (pre_bundle >= 0 && quarter_state[pre_quarter] == QuarterPre &&
                 !pre_cut_held()) begin
      next_pass = '0;
      next_pass.kind = PASS_PRE;
      next_pass.ctx = CTX_W'(phase);
      next_pass.slot = SLOT_W'(bundle_job[pre_bundle] % NUM_SLOTS);
      next_pass.quarter = QUARTER_W'(pre_quarter);
      next_pass.layer = LAYER_W'(pre_next);
      next_pass.last = pre_next == job_layers(jobs[bundle_job[pre_bundle]]) - 1;
      pre_passes++;
      if (next_pass.last) quarter_state[pre_quarter] = QuarterPreWait;
      pre_next++;
      pre_held_at = cycle;
    end else if (rx_drops_left > 0) begin
      // The rx queue head of an aborted RE leaves with a PASS_NONE that has first set
      next_pass.first = 1'b1;
      rx_drops_left--;
    end
    pass = next_pass;

    // An abort that meets an emitting pass of its slot on the way into the lane, as a pass that
    // the dispatcher decided in the cycle before the abort does. The rx queue has been empty for
    // three cycles and the result FIFO is empty, so only the passes in flight keep the lane from
    // being idle.
    if (next_pass.first) rx_active_at = cycle;
    if (abort_trigger == AbortPassEntry && !abort_running && !abort_finished &&
        next_pass.kind inside {PASS_ITER, PASS_NORM, PASS_EMIT} && next_pass.emit &&
        rxq_re.size() == 0 && cycle >= rx_active_at + 3 && credits == FifoDepth - 1 &&
        pre_bundle < 0) begin
      busy = 0;
      for (int c = 0; c < NUM_CTX; c++) if (ctx_state[c] != CtxFree) busy++;
      if (busy >= 4) begin
        abort_pass_emit = 1'b1;
        abort_begin();
      end
    end

    if (trace && next_pass.kind != PASS_NONE) begin
      $display(
          "trace %0d: pass %s ctx %0d slot %0d quarter %0d layer %0d iteration %0d first %0d last %0d emit %0d seq %0d",
          cycle, next_pass.kind.name(), next_pass.ctx, next_pass.slot, next_pass.quarter,
          next_pass.layer, next_pass.iteration, next_pass.first, next_pass.last, next_pass.emit,
          next_pass.seq);
    end

    busy = 0;
    for (int c = 0; c < NUM_CTX; c++) if (ctx_state[c] != CtxFree) busy++;
    if (busy > most_busy) most_busy = busy;
    if (next_pass.kind != PASS_NONE) busy_run++;
    else busy_run = 0;
    if (busy_run > longest_busy_run) longest_busy_run = busy_run;

    // With eager_fill a bundle's fill can start in the cycle its first RE is pushed, so the first
    // row can reach the lane one cycle after its job was loaded
    if (eager_fill) begin
      drive_push();
      drive_fill();
    end else begin
      drive_fill();
      drive_push();
    end

    // Job slots: a slot takes its next job once the job before has retired
    for (int j = 0; j < job_count; j++) begin
      if (job_loaded[j] == 0 && (j < NUM_SLOTS || job_res_left[j-NUM_SLOTS] == 0)) begin
        if (j >= NUM_SLOTS && job[j%NUM_SLOTS].valid) begin
          job[j%NUM_SLOTS].valid = 1'b0;
        end else begin
          job[j%NUM_SLOTS] = jobs[j];
          job_loaded[j] = 1;
          slot_loaded_at[j%NUM_SLOTS] = cycle + 1;
          slot_reloaded[j%NUM_SLOTS] = j >= NUM_SLOTS;
        end
      end
    end

    result_ready   = rng.chance(result_ready_chance);
    table_wr_ready = rng.chance(table_ready_chance);
    cycle++;
  endtask

  // ---------------------------------------------------------------------------
  // Test configurations
  // ---------------------------------------------------------------------------

  function automatic job_spec_t base_spec();
    /* verilator no_inline_task */
    job_spec_t spec;
    spec.mode = MODE_MMSE;
    spec.layers = 8;
    spec.iterations = 3;
    spec.antennas = ANT_64;
    spec.bundles = 2;
    spec.res_per_bundle = 6;
    spec.interleave = 0;
    spec.e_ref = 0;
    spec.e_y_spread = 0;
    spec.snr_db = 20.0;
    spec.channel_scale = 1.0;
    spec.channel = ChanRayleigh;
    spec.pre_fraction = 0.5;
    spec.out_symbols = 0;
    spec.exponents = ExpNone;
    return spec;
  endfunction

  function automatic ant_e random_antennas();
    case (rng.range(
        0, 2
    ))
      0: return ANT_16;
      1: return ANT_32;
      default: return ANT_64;
    endcase
  endfunction

  function automatic job_spec_t random_spec(mode_e mode);
    job_spec_t spec;
    spec = base_spec();
    spec.mode = mode;
    spec.layers = rng.range(1, 16);
    spec.iterations = rng.range(1, 4);
    spec.antennas = random_antennas();
    spec.bundles = rng.range(1, 4);
    spec.res_per_bundle = rng.range(1, 12);
    spec.interleave = rng.chance(0.5);
    spec.e_ref = rng.range(-1, 3);
    spec.e_y_spread = rng.range(0, 2);
    spec.snr_db = real'(rng.range(0, 35));
    spec.channel_scale = 0.25 + 1.5 * rng.uniform();
    spec.pre_fraction = rng.uniform();
    spec.out_symbols = rng.chance(0.3);
    return spec;
  endfunction

  // Known seeds, one per named test
  function automatic longint unsigned seed_of(string name);
    longint unsigned hash;
    hash = 64'hcbf2_9ce4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ longint'(name[i])) * 64'h0000_0100_0000_01b3;
    end
    return hash;
  endfunction

  function automatic bit configure(string name);
    job_spec_t spec;
    rng.seed(seed_of(name));
    job_count = 1;
    result_ready_chance = 0.8;
    table_ready_chance = 0.6;
    fill_gap_chance = 0.1;
    foreign_chance = 0.2;
    push_chance = 0.9;
    want_full_run = 0;
    idle_noise = 0;
    refill_delay = LOOP_STAGES;
    abort_trigger = AbortNone;
    abort_pass_emit = 1'b0;
    abort_pre_passes = 0;
    eager_fill = 1'b0;
    abort_result_ready = 0.8;
    abort_table_ready = 0.6;
    spec = base_spec();
    case (name)
      "layers_1": begin
        spec.layers = 1;
        spec.iterations = 3;
        spec.bundles = 4;
        spec.res_per_bundle = 8;
        spec.interleave = 1;
        specs[0] = spec;
        spec.iterations = 1;
        spec.bundles = 2;
        specs[1] = spec;
        job_count = 2;
      end
      "layers_16": begin
        spec.layers = 16;
        spec.iterations = 2;
        spec.bundles = 3;
        spec.res_per_bundle = 12;
        specs[0] = spec;
      end
      "antennas_16", "antennas_32", "antennas_64": begin
        spec.antennas = (name == "antennas_16") ? ANT_16 : (name == "antennas_32") ? ANT_32 : ANT_64;
        spec.layers = 6;
        spec.bundles = 4;
        spec.res_per_bundle = 10;
        spec.interleave = 1;
        specs[0] = spec;
      end
      "iterations": begin
        for (int k = 1; k <= MAX_ITER; k++) begin
          spec.iterations = k;
          spec.layers = rng.range(2, 10);
          spec.bundles = 2;
          spec.res_per_bundle = 6;
          specs[k-1] = spec;
        end
        job_count = MAX_ITER;
      end
      "full_load": begin
        spec.layers = 8;
        spec.iterations = 3;
        spec.bundles = 4;
        spec.res_per_bundle = 24;
        spec.interleave = 1;
        specs[0] = spec;
        result_ready_chance = 1.0;
        fill_gap_chance = 0.0;
        push_chance = 1.0;
        want_full_run = 1;
      end
      "bundles_two": begin
        spec.layers = 12;
        spec.iterations = 2;
        spec.bundles = 2;
        spec.res_per_bundle = 16;
        spec.interleave = 1;
        specs[0] = spec;
      end
      "bundles_four": begin
        spec.layers = 5;
        spec.iterations = 3;
        spec.bundles = 4;
        spec.res_per_bundle = 16;
        spec.interleave = 1;
        specs[0] = spec;
      end
      "fill_while_read": begin
        spec.layers = 7;
        spec.iterations = 2;
        spec.bundles = 24;
        spec.res_per_bundle = 3;
        spec.pre_fraction = 0.3;
        specs[0] = spec;
        fill_gap_chance = 0.3;
        foreign_chance = 0.5;
      end
      "recip_corners": begin
        spec.layers = 16;
        spec.iterations = 1;
        spec.bundles = 4;
        spec.res_per_bundle = 2;
        spec.channel = ChanRecipCorner;
        spec.pre_fraction = 1.0;
        spec.snr_db = 150.0;
        specs[0] = spec;
        spec.antennas = ANT_16;
        specs[1] = spec;
        job_count = 2;
      end
      "box_recip_corners": begin
        spec.mode = MODE_BOX;
        spec.layers = 16;
        spec.iterations = 2;
        spec.bundles = 4;
        spec.res_per_bundle = 2;
        spec.channel = ChanRecipCorner;
        spec.pre_fraction = 1.0;
        specs[0] = spec;
        spec.antennas = ANT_32;
        specs[1] = spec;
        job_count = 2;
      end
      "zero_columns": begin
        spec.layers = 8;
        spec.bundles = 2;
        spec.channel = ChanZero;
        spec.pre_fraction = 1.0;
        specs[0] = spec;
      end
      "full_scale": begin
        spec.layers = 4;
        spec.bundles = 2;
        spec.channel = ChanFullScale;
        spec.pre_fraction = 1.0;
        specs[0] = spec;
      end
      "backpressure": begin
        spec.layers = 2;
        spec.iterations = 1;
        spec.bundles = 4;
        spec.res_per_bundle = 20;
        spec.interleave = 1;
        specs[0] = spec;
        result_ready_chance = 0.15;
      end
      "refill_after_emit": begin
        spec.layers = 2;
        spec.iterations = 1;
        spec.bundles = 16;
        spec.res_per_bundle = 2;
        specs[0] = spec;
        refill_delay = 0;
        fill_gap_chance = 0.0;
      end
      "idle_fields": begin
        spec.layers = 3;
        spec.bundles = 3;
        spec.res_per_bundle = 6;
        specs[0] = spec;
        idle_noise = 1;
      end
      // Every abort case runs two jobs that are aborted and then two more that must come out
      // exact, in the same slots and quarters
      "abort_passes": begin
        spec.layers = 6;
        spec.iterations = 3;
        spec.bundles = 4;
        spec.res_per_bundle = 12;
        spec.interleave = 1;
        specs[0] = spec;
        specs[1] = random_spec(MODE_DOWNLINK);
        specs[2] = random_spec(MODE_MMSE);
        specs[3] = random_spec(MODE_BOX);
        job_count = 4;
        push_chance = 1.0;
        abort_trigger = AbortBusy;
      end
      "abort_table": begin
        spec.layers = 12;
        spec.bundles = 3;
        spec.pre_fraction = 0.7;
        specs[0] = spec;
        specs[1] = random_spec(MODE_BOX);
        specs[2] = spec;
        specs[3] = random_spec(MODE_MMSE);
        job_count = 4;
        table_ready_chance = 0.0;
        abort_trigger = AbortTable;
      end
      "abort_result_full": begin
        spec.layers = 2;
        spec.iterations = 1;
        spec.bundles = 4;
        spec.res_per_bundle = 10;
        spec.interleave = 1;
        specs[0] = spec;
        specs[1] = random_spec(MODE_MMSE);
        specs[2] = random_spec(MODE_DOWNLINK);
        specs[3] = spec;
        job_count = 4;
        result_ready_chance = 0.0;
        abort_result_ready = 0.0;
        abort_trigger = AbortFifoFull;
      end
      "abort_pass_entry": begin
        spec.layers = 4;
        spec.iterations = 2;
        spec.bundles = 3;
        spec.res_per_bundle = 10;
        spec.interleave = 1;
        specs[0] = spec;
        specs[1] = random_spec(MODE_DOWNLINK);
        specs[2] = random_spec(MODE_BOX);
        specs[3] = spec;
        job_count = 4;
        push_chance = 1.0;
        abort_trigger = AbortPassEntry;
      end
      // Abort after three of the eight PRE passes of a bundle that starts with a zero and a weak
      // column, then clean bundles of other jobs preprocessed on the same lane
      "abort_pre", "abort_pre_downlink": begin
        spec.mode = name == "abort_pre" ? MODE_MMSE : MODE_DOWNLINK;
        spec.layers = 8;
        spec.bundles = 1;
        spec.res_per_bundle = 4;
        spec.channel = ChanCut;
        spec.pre_fraction = 1.0;
        specs[0] = spec;
        specs[1] = random_spec(name == "abort_pre" ? MODE_BOX : MODE_DOWNLINK);
        spec = base_spec();
        spec.mode = name == "abort_pre" ? MODE_MMSE : MODE_DOWNLINK;
        spec.layers = name == "abort_pre" ? 6 : 2;
        spec.bundles = 2;
        spec.res_per_bundle = 4;
        spec.pre_fraction = 1.0;
        specs[2] = spec;
        specs[3] = random_spec(name == "abort_pre" ? MODE_BOX : MODE_MMSE);
        specs[3].pre_fraction = 1.0;
        job_count = 4;
        push_chance = 1.0;
        abort_trigger = AbortPre;
        abort_pre_passes = 3;
      end
      // A slot reloaded with a job of other parameters, whose first fill row reaches the lane
      // one cycle after the new parameters, the least that the lane allows
      "slot_reuse": begin
        spec.layers = 12;
        spec.bundles = 3;
        spec.res_per_bundle = 8;
        specs[0] = spec;
        spec.layers = 2;
        spec.bundles = 1;
        spec.res_per_bundle = 2;
        specs[1] = spec;
        specs[2] = random_spec(MODE_DOWNLINK);
        specs[2].layers = 3;
        specs[2].pre_fraction = 0.0;
        specs[3] = random_spec(MODE_BOX);
        specs[3].layers = 9;
        specs[3].pre_fraction = 0.0;
        job_count = 4;
        push_chance = 1.0;
        fill_gap_chance = 0.0;
        refill_delay = 1;
        eager_fill = 1'b1;
      end
      "two_jobs": begin
        specs[0]  = random_spec(MODE_MMSE);
        specs[1]  = random_spec(MODE_MMSE);
        specs[2]  = random_spec(MODE_MMSE);
        specs[3]  = random_spec(MODE_MMSE);
        job_count = 4;
      end
      "random_a", "random_b", "random_c", "random_d": begin
        for (int j = 0; j < 3; j++) specs[j] = random_spec(MODE_MMSE);
        job_count = 3;
        result_ready_chance = 0.3 + 0.7 * rng.uniform();
        fill_gap_chance = 0.3 * rng.uniform();
      end
      "box": begin
        spec.mode = MODE_BOX;
        spec.layers = 8;
        spec.bundles = 3;
        spec.res_per_bundle = 8;
        spec.snr_db = 10.0;
        specs[0] = spec;
        specs[1] = random_spec(MODE_BOX);
        job_count = 2;
      end
      "box_zero_column": begin
        spec.mode = MODE_BOX;
        spec.layers = 8;
        spec.bundles = 2;
        spec.channel = ChanZero;
        spec.pre_fraction = 1.0;
        specs[0] = spec;
      end
      "downlink": begin
        spec.mode = MODE_DOWNLINK;
        spec.layers = 8;
        spec.bundles = 3;
        spec.res_per_bundle = 8;
        specs[0] = spec;
        specs[1] = random_spec(MODE_DOWNLINK);
        job_count = 2;
      end
      "downlink_clamp": begin
        spec.mode = MODE_DOWNLINK;
        spec.layers = 16;
        spec.iterations = 3;
        spec.antennas = ANT_64;
        spec.bundles = 2;
        spec.res_per_bundle = 4;
        spec.channel = ChanClamp;
        specs[0] = spec;
      end
      "downlink_saturation": begin
        spec.mode = MODE_DOWNLINK;
        spec.layers = 16;
        spec.iterations = 3;
        spec.antennas = ANT_64;
        spec.bundles = 2;
        spec.res_per_bundle = 4;
        spec.channel = ChanSaturate;
        specs[0] = spec;
      end
      "residual_headroom": begin
        spec.mode = MODE_BOX;
        spec.layers = 2;
        spec.iterations = 8;
        spec.antennas = ANT_64;
        spec.bundles = 1;
        spec.res_per_bundle = 6;
        spec.e_ref = HeadroomEref;
        spec.channel = ChanHeadroom;
        spec.pre_fraction = 1.0;
        specs[0] = spec;
      end
      "exponent_extremes": begin
        spec.layers = 6;
        spec.bundles = 3;
        spec.res_per_bundle = 3;
        spec.interleave = 1;
        spec.exponents = ExpHighC;
        specs[0] = spec;
        spec.exponents = ExpLowC;
        spec.out_symbols = 1;
        specs[1] = spec;
        spec.mode = MODE_BOX;
        spec.out_symbols = 0;
        spec.exponents = ExpHighC;
        specs[2] = spec;
        spec.exponents = ExpLowC;
        specs[3] = spec;
        spec.mode = MODE_MMSE;
        spec.bundles = 4;
        spec.exponents = ExpRegular;
        spec.snr_db = 20.0;
        specs[4] = spec;
        spec.snr_db = 17.0;
        specs[5] = spec;
        spec.mode = MODE_DOWNLINK;
        spec.layers = 5;
        specs[6] = spec;
        job_count = 7;
      end
      "mixed_modes": begin
        specs[0]  = random_spec(MODE_MMSE);
        specs[1]  = random_spec(MODE_DOWNLINK);
        specs[2]  = random_spec(MODE_BOX);
        specs[3]  = random_spec(MODE_MMSE);
        job_count = 4;
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Model plausibility (no lane): detected symbols against the sent ones
  // ---------------------------------------------------------------------------

  task automatic run_model_sanity();
    job_spec_t spec;
    layer_vec_t z;
    layer_vec_t x;
    int saturations;
    int wrong;
    int total;
    real err;
    real worst;
    res_vec_t t;
    int isqrt_mant;
    int isqrt_exp;
    bit zero;
    real corr;
    real power_a;
    real power_b;
    real rx_i;
    real rx_q;
    job_spec_t down;
    rng.seed(seed_of("model_sanity"));
    spec = base_spec();
    spec.snr_db = 30.0;
    spec.iterations = 4;
    spec.out_symbols = 1;
    spec.bundles = 4;
    spec.res_per_bundle = 5;
    specs[0] = spec;
    spec.mode = MODE_BOX;
    specs[1] = spec;
    down = base_spec();
    down.mode = MODE_DOWNLINK;
    down.iterations = 4;
    down.bundles = 2;
    down.res_per_bundle = 4;
    specs[2] = down;
    job_count = 3;
    build_stimulus();
    wrong = 0;
    total = 0;
    worst = 0.0;
    for (int index = 0; index < re_count; index++) begin
      job_t job_value;
      demap_vec_t params;
      int b;
      job_value = jobs[re_job[index]];
      b = re_bundle[index];
      if (job_value.mode == MODE_DOWNLINK) begin
        precode_downlink(bundle_cols[b], bundle_table[b], re_tx[index], job_value, t, isqrt_mant,
                         isqrt_exp, zero);

        // H^H t must point along s
        corr = 0.0;
        power_a = 0.0;
        power_b = 0.0;
        for (int u = 0; u < job_layers(job_value); u++) begin
          rx_i = 0.0;
          rx_q = 0.0;
          for (int a = 0; a < job_antennas(job_value); a++) begin
            rx_i += real'(re_of(
                bundle_cols[b][u][a]
            ) * res_re(
                t[a]
            ) + im_of(
                bundle_cols[b][u][a]
            ) * res_im(
                t[a]
            ));
            rx_q += real'(re_of(
                bundle_cols[b][u][a]
            ) * res_im(
                t[a]
            ) - im_of(
                bundle_cols[b][u][a]
            ) * res_re(
                t[a]
            ));
          end
          corr += rx_i * real'(re_of(re_tx[index][u])) + rx_q * real'(im_of(re_tx[index][u]));
          power_a += rx_i * rx_i + rx_q * rx_q;
          power_b += real'(re_of(re_tx[index][u]) ** 2 + im_of(re_tx[index][u]) ** 2);
        end
        corr = corr / $sqrt(power_a * power_b);
        total++;
        if (corr < 0.95) begin
          wrong++;
          fail($sformatf(
               "model: downlink RE %0d, H^H t against s correlates only %0.3f", index, corr));
        end
        continue;
      end
      if (job_value.mode == MODE_BOX) begin
        for (int u = 0; u < job_layers(job_value); u++) begin
          err = real'($signed(bundle_table[b][u].box_radius)) *
              (2.0 ** (bundle_c(job_value, bundle_eh[b], bundle_n[b]) - 11)) /
              (real'(ALPHA_Q14[job_mod(job_value, u)]) / 16384.0);
          if (err < 0.99 || err > 1.01) begin
            fail($sformatf("model: box radius of bundle %0d layer %0d is %0.3f alpha", b, u, err));
          end
        end
      end
      detect_uplink(bundle_cols[b], bundle_table[b], re_data[index], job_value, z);
      for (int u = 0; u < MAX_LAYERS; u++) params[u] = demap_param_of(bundle_table[b][u]);
      symbols_re(z, params, job_value, x, saturations);
      for (int u = 0; u < job_layers(job_value); u++) begin
        err = real'(re_of(x[u]) - re_of(re_tx[index][u])) ** 2 +
            real'(im_of(x[u]) - im_of(re_tx[index][u])) ** 2;
        err = $sqrt(err) / 2048.0;
        if (err > worst) worst = err;
        total++;
        if (err > 0.25) wrong++;
      end
    end
    $display("lane %s: %0d checks, worst symbol error %0.3f, %0d over 0.25", test_name, total,
             worst, wrong);
    if (wrong > total / 50) fail($sformatf("model: %0d of %0d symbols off", wrong, total));
    checks += total;
  endtask

  // ---------------------------------------------------------------------------
  // Runner
  // ---------------------------------------------------------------------------

  task automatic reset_state();
    for (int c = 0; c < NUM_CTX; c++) ctx_state[c] = CtxFree;
    for (int q = 0; q < NUM_QUARTERS; q++) begin
      quarter_bundle[q] = -1;
      quarter_base[q] = -1;
      quarter_state[q] = QuarterEmpty;
      quarter_users[q] = 0;
      quarter_free_at[q] = 0;
    end
    for (int s = 0; s < 256; s++) exp_valid[s] = 1'b0;
    for (int j = 0; j < MaxJobs; j++) job_loaded[j] = 0;
    rxq_re.delete();
    rxq_cycle.delete();
    rxq_seq.delete();
    fill_bundle_q.delete();
    fill_quarter_q.delete();
    fill_table_q.delete();
    fill_active = -1;
    pre_bundle = -1;
    pre_quarter = 0;
    next_re = 0;
    next_seq = rng.range(0, 255);
    credits = FifoDepth;
    results_seen = 0;
    busy_run = 0;
    longest_busy_run = 0;
    most_busy = 0;
    emit_passes = 0;
    pre_passes = 0;
    table_writes = 0;
    job = '0;
    abort = '0;
    abort_running = 1'b0;
    abort_finished = 1'b0;
    res_skipped = 0;
    rx_drops_left = 0;
    results_dropped = 0;
    for (int j = 0; j < MaxJobs; j++) job_aborted[j] = 1'b0;
    abort_lane = '0;
    rx_active_at = 0;
    pre_held_at = 0;
    fill_after_load = 64'hffff_ffff;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_loaded_at[s] = 0;
      slot_reloaded[s]  = 1'b0;
    end
  endtask

  task automatic run_lane_test(longint unsigned watchdog);
    longint unsigned start;
    longint unsigned last_progress;
    int last_seen;
    bit done;
    int invariant_before;
    invariant_before = int'(invariant_failures);
    saturated_res = 0;
    saturated_parts = 0;
    saturated_outputs = 0;
    build_stimulus();
    if (abort_trigger == AbortPre) check_cut_stimulus();
    reset_state();

    // Reset with idle inputs
    @(negedge clk);
    rst_n = 1'b0;
    pass = idle_pass(0);
    fill = '0;
    rx_push = 1'b0;
    result_ready = 1'b0;
    table_wr_ready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    start = 0;
    last_progress = 0;
    last_seen = 0;
    done = 0;
    while (!done) begin
      @(negedge clk);
      drive_cycle();
      if (results_seen != last_seen) begin
        last_seen = results_seen;
        last_progress = cycle;
      end
      done = next_re == re_count && results_seen + res_skipped == re_count && pre_bundle < 0
             && fill_bundle_q.size() == 0;
      if (cycle - last_progress > watchdog || cycle > MaxCycles) begin
        fail($sformatf(
             "watchdog: %0d of %0d results after %0d cycles, %0d queued, credits %0d",
             results_seen,
             re_count,
             cycle,
             rxq_re.size(),
             credits
             ));
        done = 1;
      end
    end

    // Drain: the lane must stay quiet
    repeat (DrainCycles) begin
      @(negedge clk);
      drive_cycle();
      if (result_valid) fail("result offered after the last one");
      if (table_wr_valid) fail("table write-back offered with no preprocessing");
    end
    for (int s = 0; s < 256; s++) if (exp_valid[s]) fail($sformatf("seq %0d never returned", s));
    if (int'(invariant_failures) != invariant_before) begin
      fail($sformatf(
           "model residual invariant failed %0d times", int'(invariant_failures) - invariant_before
           ));
    end
    if (saturated_res != 0) begin
      $display("lane %s: t saturated in %0d REs, %0d components, %0d REs with output saturations",
               test_name, saturated_res, saturated_parts, saturated_outputs);
    end
    if (specs[0].channel == ChanRecipCorner) begin
      $display("lane %s: %0d norms at a power of two, %0d at the top table entry", test_name,
               corner_pow2, corner_top);
      if (corner_pow2 < 4 || corner_top < 4) fail("too few reciprocal corner inputs");
    end
    if (specs[0].exponents != ExpNone) begin
      $display("lane %s: %0d clamped exponents, %0d box radii at 0 or full scale", test_name,
               exp_clamps, radius_edges);
      if (exp_clamps < 8 || radius_edges < 8) fail("too few exponent corners");
    end
    if (abort_trigger != AbortNone && !abort_finished) fail("the abort never started or ended");
    if (eager_fill && fill_after_load != 1) begin
      fail($sformatf(
           "first fill row %0d cycles after its slot was reloaded, expected 1", fill_after_load));
    end
    if (want_full_run) begin
      if (most_busy != NUM_CTX || longest_busy_run < 4 * 8 * 3 * NUM_CTX) begin
        fail($sformatf(
             "lane not fully loaded: %0d contexts busy at most, longest run %0d cycles",
             most_busy,
             longest_busy_run
             ));
      end
    end
    $display(
        "lane %s: %0d REs, %0d cycles, %0d pre passes, %0d table rows, %0d emit passes, %0d busy at most",
        test_name, re_count, cycle - start, pre_passes, table_writes, emit_passes, most_busy);
  endtask

  // The model check needs as many antennas as layers and never drives the lane, and four antennas
  // cannot push G past 256, so a reduced build leaves both out
  function automatic bit runs_here(string name);
    return (name != "model_sanity" && name != "downlink_clamp") || Antennas == int'(MAX_ANT);
  endfunction

  function automatic longint unsigned watchdog_of();
    int longest;
    longest = 0;
    for (int j = 0; j < job_count; j++) begin
      if (specs[j].layers * specs[j].iterations > longest) begin
        longest = specs[j].layers * specs[j].iterations;
      end
    end
    return 64'(4000) + 64'(64 * int'(NUM_CTX)) * 64'(longest + 1);
  endfunction

  string all_tests[$] = '{
      "model_sanity",
      "layers_1",
      "layers_16",
      "antennas_16",
      "antennas_32",
      "antennas_64",
      "iterations",
      "full_load",
      "bundles_two",
      "bundles_four",
      "fill_while_read",
      "recip_corners",
      "zero_columns",
      "full_scale",
      "backpressure",
      "two_jobs",
      "random_a",
      "random_b",
      "random_c",
      "random_d",
      "box",
      "box_zero_column",
      "box_recip_corners",
      "downlink",
      "downlink_clamp",
      "downlink_saturation",
      "mixed_modes",
      "exponent_extremes",
      "refill_after_emit",
      "idle_fields",
      "residual_headroom",
      "abort_passes",
      "abort_table",
      "abort_result_full",
      "abort_pass_entry",
      "abort_pre",
      "abort_pre_downlink",
      "slot_reuse"
  };

  initial begin
    string selected;
    string run_list[$];
    int passed;
    int failed;
    rst_n = 1'b0;
    pass = '0;
    fill = '0;
    rx_push = 1'b0;
    rx_data = '0;
    job = '0;
    result_ready = 1'b0;
    table_wr_ready = 1'b0;
    cycle = 0;
    trace = $test$plusargs("trace");
    passed = 0;
    failed = 0;
    if ($test$plusargs("list")) begin
      foreach (all_tests[i]) if (runs_here(all_tests[i])) $display("test %s", all_tests[i]);
    end else if ($value$plusargs("test=%s", selected) && selected != "all") begin
      run_list.push_back(selected);
    end else begin
      foreach (all_tests[i]) if (runs_here(all_tests[i])) run_list.push_back(all_tests[i]);
    end
    foreach (run_list[i]) begin
      test_name = run_list[i];
      failures = 0;
      checks = 0;
      reports = 0;
      if (!runs_here(test_name)) begin
        fail("not run at a reduced build");
      end else if (test_name == "model_sanity") begin
        run_model_sanity();
      end else if (!configure(test_name)) begin
        fail("unknown test");
      end else begin
        run_lane_test(watchdog_of());
      end
      if (failures == 0 && checks > 0) begin
        passed++;
        $display("lane %s: PASS (%0d checks)", test_name, checks);
      end else begin
        failed++;
        $display("lane %s: FAIL (%0d failures, %0d checks)", test_name, failures, checks);
      end
    end
    if (run_list.size() != 0) begin
      $display("lane: %0d passed, %0d failed", passed, failed);
      if (failed != 0) begin
        $display("FAIL");
        $fatal(1, "lane: %0d tests failed", failed);
      end else begin
        $display("PASS");
      end
    end
    $finish;
  end

endmodule
