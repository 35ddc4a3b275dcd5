// Testbench of ldg_ingress: alignment, RE and column assembly, framing, tags, statistics, abort
// and the input timeout

module tb_ldg_ingress;
  import ldg_pkg::*;

  localparam logic [31:0] Seed = 32'h696e_6772;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned HalfAnt = WIDE_W / 32;

  logic clk;
  logic rst_n;
  job_slots_t job_slots;
  wide_in_t rx;
  logic rx_tready;
  wide_in_t chan;
  logic chan_tready;
  narrow_in_t sym;
  logic sym_tready;
  re_t re;
  logic re_valid;
  logic re_ready;
  column_write_t col;
  logic col_valid;
  logic col_ready;
  logic cancel_valid;
  logic [TAG_W-1:0] cancel_tag;
  logic uncancel_valid;
  logic [TAG_W-1:0] uncancel_tag;
  ingress_stats_t [NUM_SLOTS-1:0] stats;
  logic [NUM_SLOTS-1:0] stats_pending;
  abort_t abort;
  logic abort_idle;
  logic [INPUT_TIMEOUT_W-1:0] input_timeout;
  logic timeout;
  logic [2:0] start_beat;
  logic [2:0] first_beat;
  logic [2:0][SLOT_W-1:0] first_slot;

  ldg_ingress dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_i           (job_slots),
      .abort_i         (abort),
      .rx_i            (rx),
      .rx_tready_o     (rx_tready),
      .chan_i          (chan),
      .chan_tready_o   (chan_tready),
      .sym_i           (sym),
      .sym_tready_o    (sym_tready),
      .re_o            (re),
      .re_valid_o      (re_valid),
      .re_ready_i      (re_ready),
      .col_o           (col),
      .col_valid_o     (col_valid),
      .col_ready_i     (col_ready),
      .cancel_valid_i  (cancel_valid),
      .cancel_tag_i    (cancel_tag),
      .uncancel_valid_i(uncancel_valid),
      .uncancel_tag_i  (uncancel_tag),
      .stats_o         (stats),
      .stats_pending_o (stats_pending),
      .start_beat_o    (start_beat),
      .first_beat_o    (first_beat),
      .first_slot_o    (first_slot),
      .input_timeout_i (input_timeout),
      .timeout_o       (timeout),
      .abort_idle_o    (abort_idle)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model and stimulus, in a class so that the simulator compiles each
  // function once rather than at every call
  // ---------------------------------------------------------------------------

  // The class belongs to this testbench alone, and its helpers take whole job records and
  // plain integers of which they read a part.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class stimulus;
    logic [31:0] rng;
    wide_in_t rx_beats[$];
    // Saturations that a received-vector beat adds to its slot when it is taken, -1 for none
    int rx_credit_slot[$];
    int rx_credit_sats[$];
    wide_in_t chan_beats[$];
    narrow_in_t sym_beats[$];
    // Beats that the ingress drops, which leave the input timeout's idle count running
    bit rx_dropped[$];
    bit chan_dropped[$];
    bit sym_dropped[$];
    re_t expected_res[$];
    int expected_sats[$];
    column_write_t expected_cols[$];
    // Columns of a bundle that the ingress pads whole, whose exponent the specification leaves
    // open
    bit cols_any_exp[$];
    int res_left[NUM_SLOTS];
    int cols_left[NUM_SLOTS];
    int sat_taken[NUM_SLOTS];

    function new(logic [31:0] seed);
      rng = seed;
      res_left = '{default: 0};
      cols_left = '{default: 0};
      sat_taken = '{default: 0};
    endfunction

    function logic [31:0] next_random();
      rng = rng ^ (rng << 13);
      rng = rng ^ (rng >> 17);
      rng = rng ^ (rng << 5);
      return rng;
    endfunction

    // Mostly random samples, with full-scale values and small ones mixed in
    function sample_t random_sample();
      logic [31:0] pick;
      pick = next_random();
      case (pick[2:0])
        3'd0: return sample_t'(32767);
        3'd1: return sample_t'(-32768);
        3'd2: return sample_t'(int'(pick[31:29]) - 4);
        default: return sample_t'(pick[31:16]);
      endcase
    endfunction

    function column_t random_vector();
      column_t vector;
      for (int a = 0; a < MAX_ANT; a++) begin
        vector[a].i = random_sample();
        vector[a].q = random_sample();
      end
      return vector;
    endfunction

    function exp_t random_exponent(exp_t center);
      int value;
      value = int'(center) + int'(next_random() % 41) - 20;
      if (value > 127) value = 127;
      if (value < -128) value = -128;
      return exp_t'(value);
    endfunction

    // round_shift(Y, -k), then saturation to 16 bits
    static function void align(input sample_t value, input int shift, output sample_t result,
                               output bit saturated);
      longint wide;
      if (shift > 40) begin
        wide = value == 0 ? 0 : (value > 0 ? 64'sd1 <<< 40 : -(64'sd1 <<< 40));
      end else if (shift >= 0) begin
        wide = longint'(value) * (64'sd1 <<< shift);
      end else if (shift >= -40) begin
        wide = (longint'(value) + (64'sd1 <<< (-shift - 1))) >>> -shift;
      end else begin
        wide = 0;
      end
      saturated = wide > 32767 || wide < -32768;
      if (wide > 32767) result = sample_t'(32767);
      else if (wide < -32768) result = sample_t'(-32768);
      else result = sample_t'(wide);
    endfunction

    // Expected items
    function int expect_rx(job_t job, int slot, int symbol, int subcarrier, column_t raw,
                           exp_t exponent);
      re_t item;
      int  saturations;
      saturations = 0;
      item.slot = SLOT_W'(slot);
      item.symbol = SYM_W'(symbol);
      item.subcarrier = SUBC_W'(subcarrier);
      item.first_of_job = symbol == 0 && subcarrier == 0;
      item.last_of_symbol = subcarrier == int'(job.subcarriers) - 1;
      item.last_of_job = item.last_of_symbol && symbol == int'(job.symbols) - 1;
      for (int a = 0; a < MAX_ANT; a++) begin
        if (a < antennas_of(job.antennas)) begin
          bit sat_i;
          bit sat_q;
          align(raw[a].i, int'(exponent) - int'(job.e_ref), item.data[a].i, sat_i);
          align(raw[a].q, int'(exponent) - int'(job.e_ref), item.data[a].q, sat_q);
          saturations += int'(sat_i) + int'(sat_q);
        end else begin
          item.data[a] = '0;
        end
      end
      expected_res.push_back(item);
      expected_sats.push_back(saturations);
      res_left[slot]++;
      return saturations;
    endfunction

    function void expect_zero_re(job_t job, int slot, int symbol, int subcarrier);
      void'(expect_rx(job, slot, symbol, subcarrier, '0, '0));
    endfunction

    function void expect_zero_res(job_t job, int slot, int symbol, int subcarrier);
      for (int s = symbol; s < int'(job.symbols); s++) begin
        for (int c = s == symbol ? subcarrier : 0; c < int'(job.subcarriers); c++) begin
          expect_zero_re(job, slot, s, c);
        end
      end
    endfunction

    function void expect_sym(job_t job, int slot, int symbol, int subcarrier, layer_vec_t raw);
      re_t item;
      item.slot = SLOT_W'(slot);
      item.symbol = SYM_W'(symbol);
      item.subcarrier = SUBC_W'(subcarrier);
      item.first_of_job = symbol == 0 && subcarrier == 0;
      item.last_of_symbol = subcarrier == int'(job.subcarriers) - 1;
      item.last_of_job = item.last_of_symbol && symbol == int'(job.symbols) - 1;
      item.data = '0;
      for (int u = 0; u < int'(job.layers); u++) item.data[u] = raw[u];
      expected_res.push_back(item);
      expected_sats.push_back(0);
      res_left[slot]++;
    endfunction

    function void expect_col(job_t job, int slot, int bundle, int column, column_t raw,
                             exp_t exponent);
      column_write_t item;
      item.slot = SLOT_W'(slot);
      item.bundle = BUNDLE_W'(int'(job.first_bundle) + bundle);
      item.column = LAYER_W'(column);
      item.last_of_bundle = column == int'(job.layers) - 1;
      item.bundle_exp = exponent;
      item.data = '0;
      for (int a = 0; a < antennas_of(job.antennas); a++) item.data[a] = raw[a];
      expected_cols.push_back(item);
      cols_any_exp.push_back(1'b0);
      cols_left[slot]++;
    endfunction

    function void expect_padded_col(job_t job, int slot, int bundle, int column);
      expect_col(job, slot, bundle, column, '0, '0);
      cols_any_exp[cols_any_exp.size()-1] = 1'b1;
    endfunction

    // The last beat pushed on a stream (received vectors, channel, layer symbols) is dropped
    function void mark_dropped(int stream);
      case (stream)
        0: rx_dropped[rx_dropped.size()-1] = 1'b1;
        1: chan_dropped[chan_dropped.size()-1] = 1'b1;
        default: sym_dropped[sym_dropped.size()-1] = 1'b1;
      endcase
    endfunction

    // Stream beats
    function void push_rx(logic [WIDE_W-1:0] data, bit sof, int tag, exp_t exponent, bit last);
      wide_in_t beat;
      beat.tdata = data;
      beat.tuser.sof = sof;
      beat.tuser.tag = TAG_W'(tag);
      beat.tuser.exponent = exponent;
      beat.tlast = last;
      beat.tvalid = 1'b1;
      rx_beats.push_back(beat);
      rx_dropped.push_back(1'b0);
      rx_credit_slot.push_back(-1);
      rx_credit_sats.push_back(0);
    endfunction

    function void push_chan(logic [WIDE_W-1:0] data, bit sof, int tag, exp_t exponent, bit last);
      wide_in_t beat;
      beat.tdata = data;
      beat.tuser.sof = sof;
      beat.tuser.tag = TAG_W'(tag);
      beat.tuser.exponent = exponent;
      beat.tlast = last;
      beat.tvalid = 1'b1;
      chan_beats.push_back(beat);
      chan_dropped.push_back(1'b0);
    endfunction

    function void push_sym(logic [NARROW_W-1:0] data, bit sof, int tag, bit last);
      narrow_in_t beat;
      beat.tdata = data;
      beat.tuser.sof = sof;
      beat.tuser.tag = TAG_W'(tag);
      beat.tuser.exponent = exp_t'(next_random());
      beat.tlast = last;
      beat.tvalid = 1'b1;
      sym_beats.push_back(beat);
      sym_dropped.push_back(1'b0);
    endfunction

    // One received vector as two beats, with its expected RE; returns the saturations
    function int rx_vector(job_t job, int slot, int symbol, int subcarrier, bit sof, bit last);
      column_t raw;
      exp_t exponent;
      raw = random_vector();
      exponent = random_exponent(job.e_ref);
      push_rx(raw[HalfAnt-1:0], sof, int'(job.tag), exponent, 1'b0);
      push_rx(raw[MAX_ANT-1:HalfAnt], 1'b0, int'(job.tag), exp_t'(next_random()), last);
      return expect_rx(job, slot, symbol, subcarrier, raw, exponent);
    endfunction

    // First beat of an RE whose second beat never comes, with its RE completed with zeros
    function int rx_cut(job_t job, int slot, int symbol, int subcarrier, bit sof);
      column_t raw;
      exp_t exponent;
      raw = random_vector();
      exponent = random_exponent(job.e_ref);
      push_rx(raw[HalfAnt-1:0], sof, int'(job.tag), exponent, 1'b0);
      raw[MAX_ANT-1:HalfAnt] = '0;
      return expect_rx(job, slot, symbol, subcarrier, raw, exponent);
    endfunction

    // First beat of an RE with TLAST set, which cuts the RE and completes it with zeros. Its
    // saturations count when the beat is taken, whether or not the RE is.
    function int rx_tlast_cut(job_t job, int slot, int symbol, int subcarrier, bit sof);
      column_t raw;
      exp_t exponent;
      int saturations;
      raw = random_vector();
      exponent = random_exponent(job.e_ref);
      push_rx(raw[HalfAnt-1:0], sof, int'(job.tag), exponent, 1'b1);
      raw[MAX_ANT-1:HalfAnt] = '0;
      saturations = expect_rx(job, slot, symbol, subcarrier, raw, exponent);
      expected_sats[expected_sats.size()-1] = 0;
      rx_credit_slot[rx_credit_slot.size()-1] = slot;
      rx_credit_sats[rx_credit_sats.size()-1] = saturations;
      return saturations;
    endfunction

    // Whole jobs without errors
    function int clean_uplink(job_t job, int slot);
      int saturations;
      saturations = 0;
      for (int s = 0; s < int'(job.symbols); s++) begin
        for (int c = 0; c < int'(job.subcarriers); c++) begin
          saturations +=
              rx_vector(job, slot, s, c, s == 0 && c == 0, c == int'(job.subcarriers) - 1);
        end
      end
      return saturations;
    endfunction

    function void clean_downlink(job_t job, int slot);
      for (int s = 0; s < int'(job.symbols); s++) begin
        for (int c = 0; c < int'(job.subcarriers); c++) begin
          layer_vec_t raw;
          raw = layer_vec_t'(random_vector());
          push_sym(raw, s == 0 && c == 0, int'(job.tag), c == int'(job.subcarriers) - 1);
          expect_sym(job, slot, s, c, raw);
        end
      end
    endfunction

    function void channel_column(job_t job, int slot, int bundle, int column, exp_t bundle_exp,
                                 bit sof, bit last);
      column_t raw;
      raw = random_vector();
      push_chan(raw[HalfAnt-1:0], sof, int'(job.tag),
                column == 0 ? bundle_exp : exp_t'(next_random()), 1'b0);
      push_chan(raw[MAX_ANT-1:HalfAnt], 1'b0, int'(job.tag), exp_t'(next_random()), last);
      expect_col(job, slot, bundle, column, raw, bundle_exp);
    endfunction

    function void channel_cut(job_t job, int slot, int bundle, int column, exp_t bundle_exp);
      column_t raw;
      raw = random_vector();
      push_chan(raw[HalfAnt-1:0], 1'b0, int'(job.tag),
                column == 0 ? bundle_exp : exp_t'(next_random()), 1'b0);
      raw[MAX_ANT-1:HalfAnt] = '0;
      expect_col(job, slot, bundle, column, raw, bundle_exp);
    endfunction

    function void clean_channel(job_t job, int slot);
      for (int j = 0; j < int'(job.bundle_count); j++) begin
        exp_t bundle_exp;
        bundle_exp = exp_t'(next_random());
        for (int u = 0; u < int'(job.layers); u++) begin
          channel_column(job, slot, j, u, bundle_exp, j == 0 && u == 0, u == int'(job.layers) - 1);
        end
      end
    endfunction

    static function job_t make_job(int tag, mode_e mode, int layers, ant_e antennas,
                                   int bundle_size, int bundle_count, int symbols, int first_bundle,
                                   int e_ref);
      job_t value;
      value = '0;
      value.valid = 1'b1;
      value.tag = TAG_W'(tag);
      value.index = 16'(tag);
      value.mode = mode;
      value.layers = LAYER_CNT_W'(layers);
      value.iterations = ITER_CNT_W'(1);
      value.antennas = antennas;
      value.bundle_size = 4'(bundle_size);
      value.symbols = 5'(symbols);
      value.first_bundle = BUNDLE_W'(first_bundle);
      value.bundle_count = BUNDLE_CNT_W'(bundle_count);
      value.subcarriers = SUBC_W'(bundle_size * bundle_count);
      value.re_count = symbols * bundle_size * bundle_count;
      value.e_ref = exp_t'(e_ref);
      return value;
    endfunction

    // Stream and checker side
    function wide_in_t pop_rx();
      return rx_beats.pop_front();
    endfunction

    function bit pop_rx_dropped();
      return rx_dropped.pop_front();
    endfunction

    function bit pop_chan_dropped();
      return chan_dropped.pop_front();
    endfunction

    function bit pop_sym_dropped();
      return sym_dropped.pop_front();
    endfunction

    function int pop_rx_credit_slot();
      return rx_credit_slot.pop_front();
    endfunction

    function int pop_rx_credit_sats();
      return rx_credit_sats.pop_front();
    endfunction

    function void credit(int slot, int saturations);
      sat_taken[slot] += saturations;
    endfunction

    function wide_in_t pop_chan();
      return chan_beats.pop_front();
    endfunction

    function narrow_in_t pop_sym();
      return sym_beats.pop_front();
    endfunction

    function bit take_re(output re_t item);
      if (expected_res.size() == 0) return 1'b0;
      item = expected_res.pop_front();
      res_left[item.slot]--;
      sat_taken[item.slot] += expected_sats.pop_front();
      return 1'b1;
    endfunction

    function bit take_col(output column_write_t item, input exp_t seen_exp);
      if (expected_cols.size() == 0) return 1'b0;
      item = expected_cols.pop_front();
      if (cols_any_exp.pop_front()) item.bundle_exp = seen_exp;
      cols_left[item.slot]--;
      return 1'b1;
    endfunction

    function void flush();
      rx_beats.delete();
      rx_dropped.delete();
      rx_credit_slot.delete();
      rx_credit_sats.delete();
      chan_beats.delete();
      chan_dropped.delete();
      sym_beats.delete();
      sym_dropped.delete();
      expected_res.delete();
      expected_sats.delete();
      expected_cols.delete();
      cols_any_exp.delete();
      res_left  = '{default: 0};
      cols_left = '{default: 0};
    endfunction

    // Items of aborted slots are never taken
    function void forget(logic [NUM_SLOTS-1:0] slots);
      re_t kept_res[$];
      int kept_sats[$];
      column_write_t kept_cols[$];
      bit kept_any_exp[$];
      foreach (expected_res[i]) begin
        if (!slots[expected_res[i].slot]) begin
          kept_res.push_back(expected_res[i]);
          kept_sats.push_back(expected_sats[i]);
        end
      end
      foreach (expected_cols[i]) begin
        if (!slots[expected_cols[i].slot]) begin
          kept_cols.push_back(expected_cols[i]);
          kept_any_exp.push_back(cols_any_exp[i]);
        end
      end
      expected_res  = kept_res;
      expected_sats = kept_sats;
      expected_cols = kept_cols;
      cols_any_exp  = kept_any_exp;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slots[s]) begin
          res_left[s]  = 0;
          cols_left[s] = 0;
        end
      end
    endfunction

    // Beats of a job that is not expected: a start beat and a few more
    function void stray_rx(int tag, int count);
      for (int b = 0; b < count; b++) begin
        push_rx({32{next_random()}}, b == 0, tag, '0, b == count - 1);
      end
    endfunction

    function void stray_chan(int tag, int count);
      for (int b = 0; b < count; b++) begin
        push_chan({32{next_random()}}, b == 0, tag, '0, b == count - 1);
      end
    endfunction

    function void stray_sym(int tag, int count);
      for (int b = 0; b < count; b++) begin
        push_sym({16{next_random()}}, b == 0, tag, b == count - 1);
      end
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  stimulus stim = new(Seed);


  // ---------------------------------------------------------------------------
  // Sources, sinks and checks
  // ---------------------------------------------------------------------------

  longint unsigned cycle;
  // Saturation credit of the received-vector beat on offer
  int rx_offer_slot;
  // Beat on offer to be dropped, per stream
  bit offer_dropped[3];
  int rx_offer_sats;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned ready_percent = 70;
  int unsigned gap_percent = 25;
  int full_rate_slot = -1;
  int full_rate_beats;
  int full_rate_first;
  int full_rate_last;
  longint first_take_cycle;
  longint started_cycle;
  int watch_slot;

  // Start beats and first beats reported for the job engine, per stream (received vectors,
  // channel, layer symbols). A first beat names the slot of the job and refers to the last
  // start beat of its stream, which has not been named before.
  int start_count[3];
  int first_count[3];
  int first_slot_seen[3];
  longint start_cycle[3];
  longint first_start_cycle[3];
  bit start_open[3];

  task automatic fail(input string message);
    failed++;
    if (failed <= 30) $display("ingress: cycle %0d: %s", cycle, message);
  endtask

  task automatic check(input bit condition, input string message);
    if (condition) passed++;
    else fail(message);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Sources hold a beat until it is taken, with random gaps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx.tvalid <= 1'b0;
    end else if (!rx.tvalid || rx_tready) begin
      if (stim.rx_beats.size() != 0 && stim.next_random() % 100 >= gap_percent) begin
        rx <= stim.pop_rx();
        offer_dropped[0] <= stim.pop_rx_dropped();
        rx_offer_slot <= stim.pop_rx_credit_slot();
        rx_offer_sats <= stim.pop_rx_credit_sats();
      end else begin
        rx.tvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan.tvalid <= 1'b0;
    end else if (!chan.tvalid || chan_tready) begin
      if (stim.chan_beats.size() != 0 && stim.next_random() % 100 >= gap_percent) begin
        chan <= stim.pop_chan();
        offer_dropped[1] <= stim.pop_chan_dropped();
      end else begin
        chan.tvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym.tvalid <= 1'b0;
    end else if (!sym.tvalid || sym_tready) begin
      if (stim.sym_beats.size() != 0 && stim.next_random() % 100 >= gap_percent) begin
        sym <= stim.pop_sym();
        offer_dropped[2] <= stim.pop_sym_dropped();
      end else begin
        sym.tvalid <= 1'b0;
      end
    end
  end

  // Sinks with random backpressure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_ready  <= 1'b0;
      col_ready <= 1'b0;
    end else begin
      re_ready  <= stim.next_random() % 100 < ready_percent;
      col_ready <= stim.next_random() % 100 < ready_percent;
    end
  end

  task automatic check_re();
    re_t want;
    if (!stim.take_re(want)) begin
      fail($sformatf("RE symbol %0d subcarrier %0d with none expected", re.symbol, re.subcarrier));
    end else if (re !== want) begin
      fail($sformatf(
           "RE slot %0d/%0d symbol %0d/%0d subcarrier %0d/%0d flags %b/%b data %0s/%0s",
           re.slot,
           want.slot,
           re.symbol,
           want.symbol,
           re.subcarrier,
           want.subcarrier,
           {
             re.first_of_job, re.last_of_symbol, re.last_of_job
           },
           {
             want.first_of_job, want.last_of_symbol, want.last_of_job
           },
           re.data[HalfAnt-1:0] === want.data[HalfAnt-1:0] ? "same" : "differs",
           re.data[MAX_ANT-1:HalfAnt] === want.data[MAX_ANT-1:HalfAnt] ? "same" : "differs"
           ));
    end else begin
      passed++;
    end
  endtask

  task automatic check_col();
    column_write_t want;
    if (!stim.take_col(want, col.bundle_exp)) begin
      fail($sformatf("column of bundle %0d with none expected", col.bundle));
    end else if (col !== want) begin
      fail($sformatf(
           "column slot %0d/%0d bundle %0d/%0d column %0d/%0d last %0d/%0d exp %0d/%0d data %0s",
           col.slot,
           want.slot,
           col.bundle,
           want.bundle,
           col.column,
           want.column,
           col.last_of_bundle,
           want.last_of_bundle,
           col.bundle_exp,
           want.bundle_exp,
           col.data === want.data ? "same" : "differs"
           ));
    end else begin
      passed++;
    end
  endtask

  // Tags cancelled on each stream (received vectors, channel, layer symbols), as the tasks
  // below drive the cancel and uncancel ports and as the cases see input timeouts. A cancel
  // counts from the cycle it is driven, and an uncancel from the cycle after, so that a beat
  // dropped at either side of the boundary is allowed.
  bit model_cancelled[3][2**TAG_W];
  logic [2:0][TAG_W-1:0] port_tag;

  assign port_tag = {sym.tuser.tag, chan.tuser.tag, rx.tuser.tag};

  task automatic timed_out_on(input logic [1:0] stream, input logic [TAG_W-1:0] tag);
    model_cancelled[stream][tag] = 1'b1;
  endtask

  // A beat is taken only for a loaded job, dropped during an abort for an aborted job, or
  // dropped as a beat of a tag cancelled on its stream
  function automatic bit beat_allowed(logic [1:0] stream, logic [TAG_W-1:0] tag);
    if (model_cancelled[stream][tag]) return 1'b1;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (job_slots[slot].valid && !abort.slots[slot]) return 1'b1;
      if (abort.slots[slot] && job_slots[slot].tag == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n && (rx_tready || chan_tready || sym_tready)) fail("stream ready in reset");
    if (rst_n && rx.tvalid && rx_tready && !beat_allowed(0, rx.tuser.tag)) begin
      fail($sformatf("received-vector beat of tag %0d taken with no job for it", rx.tuser.tag));
    end
    if (rst_n && chan.tvalid && chan_tready && !beat_allowed(1, chan.tuser.tag)) begin
      fail($sformatf("channel beat of tag %0d taken with no job for it", chan.tuser.tag));
    end
    if (rst_n && sym.tvalid && sym_tready && !beat_allowed(2, sym.tuser.tag)) begin
      fail($sformatf("layer-symbol beat of tag %0d taken with no job for it", sym.tuser.tag));
    end
    if (rst_n && re_valid && re_ready) check_re();
    if (rst_n && rx.tvalid && rx_tready && rx_offer_slot >= 0 && !abort.slots[rx_offer_slot]) begin
      stim.credit(rx_offer_slot, rx_offer_sats);
    end
    if (rst_n && col_valid && col_ready) check_col();
    if (rst_n && re_valid && abort.slots[re.slot]) fail("RE of an aborted job offered");
    if (rst_n && col_valid && abort.slots[col.slot]) fail("column of an aborted job offered");
  end

  // Input timeout. Each stream's idle count runs in every cycle in which TREADY is high and no
  // beat is taken for the job, that is TVALID is low or the beat is one that the case marks as
  // dropped. It restarts at a beat taken for the job, and holds while TREADY is low. The job's
  // input ends in the cycle after the count reaches INPUT_TIMEOUT, unless an abort is seen in
  // that cycle, and the count then restarts. The stream's job changes only at a beat taken, at
  // the timeout or at an abort in the cases that set INPUT_TIMEOUT, so the model needs no job
  // pointer. Nor do those cases send a beat that is dropped with TREADY raised for it alone.
  int idle_count[3];
  bit idle_reached[3];
  int timeouts_seen;
  longint timeout_cycle;
  logic [2:0] port_ready;
  logic [2:0] port_valid;

  assign port_ready = {sym_tready, chan_tready, rx_tready};
  assign port_valid = {sym.tvalid, chan.tvalid, rx.tvalid};

  always @(posedge clk) begin
    bit expected;
    expected = 1'b0;
    for (int stream = 0; stream < 3; stream++) begin
      if (!rst_n || abort.active || input_timeout == '0) begin
        idle_count[stream]   <= 0;
        idle_reached[stream] <= 1'b0;
      end else if (idle_reached[stream]) begin
        expected = 1'b1;
        idle_count[stream]   <= 0;
        idle_reached[stream] <= 1'b0;
      end else if (port_valid[stream] && port_ready[stream] && !offer_dropped[stream]) begin
        idle_count[stream] <= 0;
      end else if (port_ready[stream]) begin
        idle_count[stream]   <= idle_count[stream] + 1;
        idle_reached[stream] <= longint'(idle_count[stream]) + 1 >= longint'(input_timeout);
      end
    end
    if (rst_n && timeout !== expected) begin
      fail($sformatf("timeout %0b, expected %0b (idle counts %p)", timeout, expected, idle_count));
    end
    if (rst_n && timeout) begin
      timeouts_seen <= timeouts_seen + 1;
      timeout_cycle <= longint'(cycle);
    end
  end

  // A beat of a tag cancelled on its stream never waits at the port for a job. With no job
  // loaded it is dropped in the cycle after it arrives.
  int cancelled_wait[3];

  always @(posedge clk) begin
    for (int stream = 0; stream < 3; stream++) begin
      if (rst_n && port_valid[stream] && !port_ready[stream] &&
          model_cancelled[stream][port_tag[stream]] &&
          !job_slots[0].valid && !job_slots[1].valid) begin
        cancelled_wait[stream] <= cancelled_wait[stream] + 1;
        if (cancelled_wait[stream] == 1) begin
          fail($sformatf("stream %0d: beat of cancelled tag %0d waits with no job loaded", stream,
                         port_tag[stream]));
        end
      end else begin
        cancelled_wait[stream] <= 0;
      end
    end
  end

  // A slot's saturation count covers every RE taken so far whenever none of its counts is pending
  always @(negedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (rst_n && job_slots[slot].valid && !stats_pending[slot] &&
          int'(stats[slot].input_saturations) != stim.sat_taken[slot]) begin
        fail($sformatf(
             "slot %0d: saturations %0d with no count pending, %0d taken",
             slot,
             stats[slot].input_saturations,
             stim.sat_taken[slot]
             ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job slots, as the job engine drives them
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Jobs take the slots in turn, as the job engine loads them
  int next_slot = 0;

  task automatic load(input job_t value, output int slot);
    slot = next_slot;
    next_slot = 1 - next_slot;
    while (job_slots[slot].valid) @(posedge clk);
    @(negedge clk);
    job_slots[slot] = value;
    stim.sat_taken[slot] = 0;
  endtask

  // Wait for every item of the slot's job, compare its statistics, free the slot
  task automatic finish(input int slot, input int saturations, input int framing, input int tags,
                        input bit timed_out = 1'b0);
    int waited;
    waited = 0;
    while ((stim.res_left[slot] != 0 || stim.cols_left[slot] != 0) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(stim.res_left[slot] == 0 && stim.cols_left[slot] == 0, $sformatf(
          "job of tag %0d: %0d REs and %0d columns missing",
          job_slots[slot].tag,
          stim.res_left[slot],
          stim.cols_left[slot]
          ));
    wait_cycles(4);
    check(stats[slot].started, $sformatf("job of tag %0d not started", job_slots[slot].tag));
    check(int'(stats[slot].input_saturations) == saturations, $sformatf(
          "job of tag %0d: %0d input saturations, expected %0d",
          job_slots[slot].tag,
          stats[slot].input_saturations,
          saturations
          ));
    check(int'(stats[slot].framing_errors) == framing, $sformatf(
          "job of tag %0d: %0d framing errors, expected %0d",
          job_slots[slot].tag,
          stats[slot].framing_errors,
          framing
          ));
    check(int'(stats[slot].tag_errors) == tags, $sformatf(
          "job of tag %0d: %0d tag errors, expected %0d",
          job_slots[slot].tag,
          stats[slot].tag_errors,
          tags
          ));
    check(stats[slot].timed_out == timed_out, $sformatf(
          "job of tag %0d: timed out %0d, expected %0d",
          job_slots[slot].tag,
          stats[slot].timed_out,
          timed_out
          ));
    @(negedge clk);
    job_slots[slot].valid = 1'b0;
    @(negedge clk);
    check(stats[slot] == '0, "statistics of a free slot not cleared");
  endtask

  task automatic cancel(input logic [TAG_W-1:0] tag);
    @(negedge clk);
    cancel_valid = 1'b1;
    cancel_tag   = tag;
    for (int stream = 0; stream < 3; stream++) model_cancelled[stream][tag] = 1'b1;
    @(negedge clk);
    cancel_valid = 1'b0;
  endtask

  // Abort as the job engine runs it: the slots' bits rise together, and each aborted job's
  // valid bit later falls with its tag cancelled in the same cycle. ABORT_DONE is raised in a
  // cycle in which the ingress reports idle, and the slots' bits fall at the edge that ends it.
  // With offered_rx set, that cycle is one in which a received-vector beat is offered and not
  // taken, and no beat queued behind it is offered afterwards.
  task automatic abort_start(input logic [NUM_SLOTS-1:0] slots, input bit busy);
    @(negedge clk);
    abort.active = 1'b1;
    abort.slots  = slots;
    stim.forget(slots);
    #0.5;
    check(abort_idle == !busy, $sformatf(
          "abort idle %0d in the first cycle of the abort", abort_idle));
  endtask

  task automatic abort_end(input logic [NUM_SLOTS-1:0] slots, input bit offered_rx = 1'b0);
    int waited;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slots[s]) begin
        @(negedge clk);
        job_slots[s].valid = 1'b0;
        cancel_valid = 1'b1;
        cancel_tag = job_slots[s].tag;
        for (int stream = 0; stream < 3; stream++) model_cancelled[stream][job_slots[s].tag] = 1'b1;
        @(negedge clk);
        cancel_valid = 1'b0;
      end
    end
    waited = 0;
    @(negedge clk);
    while (!(abort_idle && (!offered_rx || (rx.tvalid && !rx_tready))) && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(abort_idle, "ingress not idle after the aborted jobs left");
    if (offered_rx) begin
      check(rx.tvalid && !rx_tready, "no received-vector beat waiting at the end of the abort");
      stim.rx_beats.delete();
      stim.rx_dropped.delete();
      stim.rx_credit_slot.delete();
      stim.rx_credit_sats.delete();
    end
    @(negedge clk);
    abort = '0;
  endtask

  // Every beat queued at the sources taken
  task automatic wait_drained();
    int waited;
    waited = 0;
    while ((stim.rx_beats.size() != 0 || stim.chan_beats.size() != 0 ||
            stim.sym_beats.size() != 0 || rx.tvalid || chan.tvalid || sym.tvalid) &&
           waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 3000, "beats left at the sources");
  endtask

  task automatic wait_items(input int slot);
    int waited;
    waited = 0;
    while ((stim.res_left[slot] != 0 || stim.cols_left[slot] != 0) && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 3000, $sformatf("items of slot %0d missing before the abort", slot));
  endtask

  // Abort placed against the next beat taken on a stream (received vectors, channel, layer
  // symbols) that has TLAST set, or with start set the next start beat. The beat is taken
  // `lead` cycles ahead of the abort's edge, the last edge before the slots' bits are seen.
  logic [2:0] last_taken;
  logic [2:0] start_taken;

  assign last_taken = {
    sym.tvalid && sym_tready && sym.tlast,
    chan.tvalid && chan_tready && chan.tlast,
    rx.tvalid && rx_tready && rx.tlast
  };
  assign start_taken = {
    sym.tvalid && sym_tready && sym.tuser.sof,
    chan.tvalid && chan_tready && chan.tuser.sof,
    rx.tvalid && rx_tready && rx.tuser.sof
  };

  task automatic abort_at_beat(input int stream, input bit start, input int lead,
                               input logic [NUM_SLOTS-1:0] slots);
    int waited;
    waited = 0;
    @(negedge clk);
    while (!(start ? start_taken[stream] : last_taken[stream]) && waited < 3000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 3000, $sformatf("stream %0d: marked beat never taken", stream));
    repeat (lead) @(negedge clk);
    abort_start(slots, 1'b1);
  endtask

  // Statistics of an aborted job: what was counted before the abort, saturations of the REs
  // taken
  task automatic check_aborted(input int slot, input bit started, input int framing, input int tags,
                               input bit timed_out = 1'b0);
    wait_cycles(4);
    check(
        stats[slot].started == started && int'(stats[slot].framing_errors) == framing &&
          int'(stats[slot].tag_errors) == tags &&
          int'(stats[slot].input_saturations) == stim.sat_taken[slot] &&
          stats[slot].timed_out == timed_out,
        $sformatf(
        "aborted job of tag %0d: started %0d framing %0d tags %0d saturations %0d/%0d timeout %0d",
        job_slots[slot].tag,
        stats[slot].started,
        stats[slot].framing_errors,
        stats[slot].tag_errors,
        stats[slot].input_saturations,
        stim.sat_taken[slot],
        stats[slot].timed_out
        ));
  endtask

  task automatic uncancel(input logic [TAG_W-1:0] tag);
    @(negedge clk);
    uncancel_valid = 1'b1;
    uncancel_tag   = tag;
    @(negedge clk);
    uncancel_valid = 1'b0;
    for (int stream = 0; stream < 3; stream++) model_cancelled[stream][tag] = 1'b0;
  endtask

  // Load as the job engine accepts a descriptor: the job shows in its slot in the cycle after
  // the acceptance, together with the uncancel of its tag
  task automatic load_accepted(input job_t value, output int slot);
    load(value, slot);
    uncancel_valid = 1'b1;
    uncancel_tag   = value.tag;
    @(negedge clk);
    uncancel_valid = 1'b0;
    for (int stream = 0; stream < 3; stream++) model_cancelled[stream][value.tag] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Start beats inside a job and beats of cancelled tags
  // ---------------------------------------------------------------------------

  localparam string StreamCases[35] = '{
      "late_next_cut_rx",
      "late_next_reused_tag_rx",
      "late_next_sym",
      "late_next_cut_chan",
      "other_cut_rx",
      "other_between_rx",
      "other_cut_last_rx",
      "cancelled_cut_last_rx",
      "other_between_sym",
      "other_cut_chan",
      "aborted_behind_held_rx",
      "aborted_behind_held_sym",
      "rejected_behind_held_chan",
      "cancelled_inside_job_rx",
      "cancelled_completes_rx",
      "cancelled_completes_chan",
      "cancelled_completes_sym",
      "cancelled_while_offered_rx",
      "cancelled_while_offered_chan",
      "cancelled_while_offered_sym",
      "abort_tlast_second_beat_rx",
      "abort_tlast_first_beat_rx",
      "abort_tlast_stalled_rx",
      "abort_tlast_start_beat_rx",
      "abort_tlast_chan",
      "abort_tlast_sym",
      "abort_start_tlast_sym",
      "abort_start_no_tlast_sym",
      "start_tlast_rx",
      "start_no_tlast_sym",
      "cancelled_start_no_job",
      "held_start_rejected_no_job",
      "cancel_boundary_rx",
      "cancelled_start_in_job_rx",
      "cancelled_start_waits_sym"
  };

  localparam string TimeoutCases[11] = '{
      "timeout_lost_start_rx",
      "timeout_sym",
      "timeout_lost_start_chan",
      "timeout_gaps",
      "timeout_stall_rx",
      "timeout_off",
      "timeout_cut_rx",
      "timeout_cut_stalled_rx",
      "timeout_cut_chan",
      "timeout_abort",
      "timeout_late_first_rx"
  };

  string only_case;

  // Error counts of the record stop at 65,535. The cases that drive them there check the count
  // on each side of the limit, and run in their own simulations because of their length.
  localparam int unsigned CountMax = 65535;
  localparam int unsigned CountSteps[3] = '{CountMax - 1, CountMax, CountMax + 6};

  function automatic int saturated_count(input int count);
    return count > int'(CountMax) ? int'(CountMax) : count;
  endfunction

  task automatic check_count(input int slot, input string what, input int seen, input int want);
    check(seen == want, $sformatf("slot %0d: %0d %s, expected %0d", slot, seen, what, want));
  endtask

  // Every beat queued at the sources taken, for queues of any length
  task automatic wait_sources(input int limit);
    int waited;
    waited = 0;
    while ((stim.rx_beats.size() != 0 || stim.chan_beats.size() != 0 ||
            stim.sym_beats.size() != 0 || rx.tvalid || chan.tvalid || sym.tvalid) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, "beats left at the sources");
  endtask

  // Input timeout: the model's idle count of a stream reaching a value in the cycle ahead, with
  // every beat queued on the stream taken
  task automatic wait_idle(input int stream, input int count);
    int waited;
    int queued;
    waited = 0;
    @(negedge clk);
    forever begin
      queued = stream == 0 ? stim.rx_beats.size() :
          stream == 1 ? stim.chan_beats.size() : stim.sym_beats.size();
      if (waited >= 20000) break;
      if (queued == 0 && !port_valid[stream] && idle_count[stream] == count) break;
      @(negedge clk);
      waited++;
    end
    check(waited < 20000, $sformatf("stream %0d: idle count never reached %0d", stream, count));
  endtask

  task automatic wait_timeouts(input int count);
    int waited;
    waited = 0;
    while (timeouts_seen < count && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 20000, $sformatf("%0d input timeouts, expected %0d", timeouts_seen, count));
  endtask

  task automatic wait_columns(input int slot);
    int waited;
    waited = 0;
    while (stim.cols_left[slot] != 0 && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 3000, $sformatf("columns of slot %0d missing", slot));
  endtask

  // Set-up of a directed timeout case: INPUT_TIMEOUT, no source gaps, a sink that is always
  // ready, and the timeouts seen so far
  task automatic start_timeout_case(input int value, output int base);
    input_timeout = value;
    gap_percent   = 0;
    ready_percent = 100;
    base          = timeouts_seen;
  endtask

  // Two jobs loaded, each with its channel sent clean
  task automatic load_with_channels(input job_t first, input job_t second, output int slot_a,
                                    output int slot_b);
    load(first, slot_a);
    load(second, slot_b);
    stim.clean_channel(first, slot_a);
    stim.clean_channel(second, slot_b);
  endtask

  task automatic end_timeout_case();
    @(negedge clk);
    input_timeout = '0;
    gap_percent   = 25;
    ready_percent = 70;
  endtask

  task automatic run_case(input string name);
    job_t first;
    job_t second;
    int slot_a;
    int slot_b;
    int saturations;
    int saturations_second;
    column_t raw_next;
    exp_t exponent_next;
    exp_t bundle_exp;
    layer_vec_t symbols;
    layer_vec_t symbols_next;
    column_t raw;
    exp_t exponent;
    bit kept;
    job_t third;
    int slot_c;
    int saturations_third;
    int dropped;
    int seen;
    bit last;
    int timeouts_base;
    longint set_cycle;
    longint held_cycle;

    $display("ingress: case %s", name);
    case (name)
      // The next job's first beat cuts the last RE before the next descriptor is accepted. The
      // job ends with the cut RE and one tag error, and the beat waits for its own job.
      "late_next_cut_rx": begin
        first = stimulus::make_job(100, MODE_MMSE, 2, ANT_64, 3, 1, 1, 0, 0);
        load(first, slot_a);
        clear_start_counts();
        stim.clean_channel(first, slot_a);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        saturations += stim.rx_vector(first, slot_a, 0, 1, 1'b0, 1'b0);
        saturations += stim.rx_cut(first, slot_a, 0, 2, 1'b0);
        raw_next = stim.random_vector();
        exponent_next = stim.random_exponent('0);
        stim.push_rx(raw_next[HalfAnt-1:0], 1'b1, 101, exponent_next, 1'b0);
        finish(slot_a, saturations, 1, 1);
        second = stimulus::make_job(101, MODE_MMSE, 2, ANT_64, 1, 1, 1, 4, 0);
        load_accepted(second, slot_b);
        stim.push_rx(raw_next[MAX_ANT-1:HalfAnt], 1'b0, 101, '0, 1'b1);
        saturations = stim.expect_rx(second, slot_b, 0, 0, raw_next, exponent_next);
        stim.clean_channel(second, slot_b);
        finish(slot_b, saturations, 0, 0);
        check(start_count[0] == 2 && first_count[0] == 2 && first_slot_seen[0] == slot_b, $sformatf(
              "held start beat: %0d start beats, %0d first beats, last in slot %0d",
              start_count[0],
              first_count[0],
              first_slot_seen[0]
              ));
      end

      // As above in place of the last RE's first beat, with the next job's tag still cancelled
      // from an earlier descriptor. The start beat ends the job with one tag error and is then
      // dropped instead of held, and the beat after it is dropped as it arrives although no job
      // is loaded. Job 103, whose acceptance uncancels the tag, takes only the input sent after
      // that acceptance.
      "late_next_reused_tag_rx": begin
        cancel(8'd103);
        first = stimulus::make_job(102, MODE_MMSE, 2, ANT_32, 2, 1, 1, 8, 0);
        load(first, slot_a);
        clear_start_counts();
        stim.clean_channel(first, slot_a);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        stim.push_rx({32{stim.next_random()}}, 1'b1, 103, stim.random_exponent('0), 1'b0);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 103, '0, 1'b1);
        stim.expect_zero_re(first, slot_a, 0, 1);
        finish(slot_a, saturations, 0, 1);
        wait_cycles(10);
        check(!rx.tvalid && stim.rx_beats.size() == 0 && start_count[0] == 1 &&
                  first_count[0] == 1, $sformatf(
              "beats of a cancelled tag left at the port or held: %0d start beats, %0d first beats",
              start_count[0],
              first_count[0]
              ));
        second = stimulus::make_job(103, MODE_MMSE, 2, ANT_64, 1, 1, 1, 12, 0);
        load_accepted(second, slot_b);
        saturations = stim.clean_uplink(second, slot_b);
        stim.clean_channel(second, slot_b);
        finish(slot_b, saturations, 0, 0);
      end

      // Layer symbols: the next job's first beat in place of the last item, before its
      // descriptor is accepted
      "late_next_sym": begin
        first = stimulus::make_job(120, MODE_DOWNLINK, 4, ANT_32, 3, 1, 1, 16, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        for (int c = 0; c < 2; c++) begin
          symbols = layer_vec_t'(stim.random_vector());
          stim.push_sym(symbols, c == 0, 120, 1'b0);
          stim.expect_sym(first, slot_a, 0, c, symbols);
        end
        symbols_next = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols_next, 1'b1, 121, 1'b0);
        stim.expect_sym(first, slot_a, 0, 2, '0);
        finish(slot_a, 0, 0, 1);
        second = stimulus::make_job(121, MODE_DOWNLINK, 2, ANT_32, 2, 1, 1, 20, 0);
        load_accepted(second, slot_b);
        stim.expect_sym(second, slot_b, 0, 0, symbols_next);
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b0, 121, 1'b1);
        stim.expect_sym(second, slot_b, 0, 1, symbols);
        stim.clean_channel(second, slot_b);
        finish(slot_b, 0, 0, 0);
      end

      // Channel: the next job's first beat cuts the last column before its descriptor is
      // accepted
      "late_next_cut_chan": begin
        first = stimulus::make_job(122, MODE_MMSE, 2, ANT_64, 1, 1, 1, 24, 0);
        load(first, slot_a);
        saturations = stim.clean_uplink(first, slot_a);
        bundle_exp  = stim.random_exponent('0);
        stim.channel_column(first, slot_a, 0, 0, bundle_exp, 1'b1, 1'b0);
        stim.channel_cut(first, slot_a, 0, 1, bundle_exp);
        raw_next = stim.random_vector();
        exponent_next = stim.random_exponent('0);
        stim.push_chan(raw_next[HalfAnt-1:0], 1'b1, 123, exponent_next, 1'b0);
        finish(slot_a, saturations, 1, 1);
        second = stimulus::make_job(123, MODE_MMSE, 1, ANT_64, 1, 1, 1, 28, 0);
        load_accepted(second, slot_b);
        stim.push_chan(raw_next[MAX_ANT-1:HalfAnt], 1'b0, 123, '0, 1'b1);
        stim.expect_col(second, slot_b, 0, 0, raw_next, exponent_next);
        saturations = stim.clean_uplink(second, slot_b);
        finish(slot_b, saturations, 0, 0);
      end

      // A start beat of neither job cuts RE 1 of six with the next job accepted. The job ends
      // there with one framing error and one tag error, and the beat is then dropped as a wrong
      // first beat of the next job.
      "other_cut_rx": begin
        first  = stimulus::make_job(110, MODE_MMSE, 2, ANT_64, 3, 1, 2, 32, 0);
        second = stimulus::make_job(111, MODE_MMSE, 2, ANT_32, 2, 1, 1, 36, 0);
        load(first, slot_a);
        load(second, slot_b);
        stim.clean_channel(first, slot_a);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        saturations += stim.rx_cut(first, slot_a, 0, 1, 1'b0);
        stim.stray_rx(115, 2);
        stim.expect_zero_res(first, slot_a, 0, 2);
        saturations_second = stim.clean_uplink(second, slot_b);
        stim.clean_channel(second, slot_b);
        finish(slot_a, saturations, 1, 1);
        finish(slot_b, saturations_second, 0, 1);
      end

      // The same start beat between REs, in place of RE 2 of four
      "other_between_rx": begin
        first  = stimulus::make_job(112, MODE_MMSE, 2, ANT_64, 4, 1, 1, 40, 0);
        second = stimulus::make_job(113, MODE_MMSE, 2, ANT_64, 2, 1, 1, 44, 0);
        load(first, slot_a);
        load(second, slot_b);
        stim.clean_channel(first, slot_a);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        saturations += stim.rx_vector(first, slot_a, 0, 1, 1'b0, 1'b0);
        stim.stray_rx(116, 1);
        stim.expect_zero_res(first, slot_a, 0, 2);
        saturations_second = stim.clean_uplink(second, slot_b);
        stim.clean_channel(second, slot_b);
        finish(slot_a, saturations, 0, 1);
        finish(slot_b, saturations_second, 0, 1);
      end

      // The same start beat cutting the last RE
      "other_cut_last_rx": begin
        first  = stimulus::make_job(114, MODE_MMSE, 2, ANT_64, 2, 1, 1, 48, 0);
        second = stimulus::make_job(117, MODE_MMSE, 2, ANT_64, 2, 1, 1, 52, 0);
        load(first, slot_a);
        load(second, slot_b);
        stim.clean_channel(first, slot_a);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        saturations += stim.rx_cut(first, slot_a, 0, 1, 1'b0);
        stim.stray_rx(115, 2);
        saturations_second = stim.clean_uplink(second, slot_b);
        stim.clean_channel(second, slot_b);
        finish(slot_a, saturations, 1, 1);
        finish(slot_b, saturations_second, 0, 1);
      end

      // A start beat of a cancelled tag cutting the last RE still ends the job with one tag
      // error, and the next job counts nothing for it
      "cancelled_cut_last_rx": begin
        cancel(8'd118);
        first  = stimulus::make_job(119, MODE_MMSE, 2, ANT_64, 2, 1, 1, 56, 0);
        second = stimulus::make_job(124, MODE_MMSE, 2, ANT_64, 2, 1, 1, 60, 0);
        load(first, slot_a);
        load(second, slot_b);
        stim.clean_channel(first, slot_a);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        saturations += stim.rx_cut(first, slot_a, 0, 1, 1'b0);
        stim.stray_rx(118, 2);
        saturations_second = stim.clean_uplink(second, slot_b);
        stim.clean_channel(second, slot_b);
        finish(slot_a, saturations, 1, 1);
        finish(slot_b, saturations_second, 0, 0);
      end

      // Layer symbols: a start beat of neither job in place of item 2 of four
      "other_between_sym": begin
        first  = stimulus::make_job(125, MODE_DOWNLINK, 5, ANT_32, 4, 1, 1, 64, 0);
        second = stimulus::make_job(126, MODE_DOWNLINK, 3, ANT_32, 2, 1, 2, 68, 0);
        load(first, slot_a);
        load(second, slot_b);
        stim.clean_channel(first, slot_a);
        for (int c = 0; c < 2; c++) begin
          symbols = layer_vec_t'(stim.random_vector());
          stim.push_sym(symbols, c == 0, 125, 1'b0);
          stim.expect_sym(first, slot_a, 0, c, symbols);
        end
        stim.stray_sym(127, 2);
        stim.expect_sym(first, slot_a, 0, 2, '0);
        stim.expect_sym(first, slot_a, 0, 3, '0);
        stim.clean_downlink(second, slot_b);
        stim.clean_channel(second, slot_b);
        finish(slot_a, 0, 0, 1);
        finish(slot_b, 0, 0, 1);
      end

      // Channel: a start beat of neither job cuts column 1 of three
      "other_cut_chan": begin
        first  = stimulus::make_job(128, MODE_MMSE, 3, ANT_64, 1, 1, 1, 72, 0);
        second = stimulus::make_job(129, MODE_MMSE, 2, ANT_32, 1, 2, 1, 76, 0);
        load(first, slot_a);
        load(second, slot_b);
        saturations = stim.clean_uplink(first, slot_a);
        bundle_exp  = stim.random_exponent('0);
        stim.channel_column(first, slot_a, 0, 0, bundle_exp, 1'b1, 1'b0);
        stim.channel_cut(first, slot_a, 0, 1, bundle_exp);
        stim.stray_chan(139, 2);
        stim.expect_col(first, slot_a, 0, 2, '0, bundle_exp);
        saturations_second = stim.clean_uplink(second, slot_b);
        stim.clean_channel(second, slot_b);
        finish(slot_a, saturations, 1, 1);
        finish(slot_b, saturations_second, 0, 1);
      end

      // Beats without sof of an aborted job, sent after the abort behind the held first beat of
      // a job not yet accepted, are dropped as they arrive although no job is loaded. The held
      // job's own second beat then waits for its job, which it completes once loaded. The beats
      // come without gaps, so each one after a drop arrives fresh at the port.
      "aborted_behind_held_rx": begin
        gap_percent = 0;
        first = stimulus::make_job(130, MODE_MMSE, 2, ANT_32, 2, 1, 1, 80, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        void'(stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0));
        void'(stim.rx_cut(first, slot_a, 0, 1, 1'b0));
        raw_next = stim.random_vector();
        exponent_next = stim.random_exponent('0);
        stim.push_rx(raw_next[HalfAnt-1:0], 1'b1, 131, exponent_next, 1'b0);
        wait_items(slot_a);
        wait_drained();
        wait_cycles(3);
        abort_start(2'(1 << slot_a), 1'b0);
        check_aborted(slot_a, 1'b1, 1, 1);
        abort_end(2'(1 << slot_a));
        for (int b = 0; b < 3; b++) begin
          stim.push_rx({32{stim.next_random()}}, 1'b0, 130, 8'sd5, b == 2);
        end
        stim.push_rx(raw_next[MAX_ANT-1:HalfAnt], 1'b0, 131, '0, 1'b1);
        wait_cycles(20);
        check(!rx_tready && rx.tvalid && rx.tuser.tag == 8'd131 && stim.rx_beats.size() == 0,
              "beats of the aborted job not dropped ahead of the held job's second beat");
        second = stimulus::make_job(131, MODE_MMSE, 2, ANT_64, 1, 1, 1, 84, 0);
        load_accepted(second, slot_b);
        saturations = stim.expect_rx(second, slot_b, 0, 0, raw_next, exponent_next);
        stim.clean_channel(second, slot_b);
        finish(slot_b, saturations, 0, 0);
        gap_percent = 25;
      end

      // The same on the layer symbols, behind a first beat held in place of the last item
      "aborted_behind_held_sym": begin
        gap_percent = 0;
        first = stimulus::make_job(132, MODE_DOWNLINK, 3, ANT_16, 3, 1, 1, 88, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        for (int c = 0; c < 2; c++) begin
          symbols = layer_vec_t'(stim.random_vector());
          stim.push_sym(symbols, c == 0, 132, 1'b0);
          stim.expect_sym(first, slot_a, 0, c, symbols);
        end
        symbols_next = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols_next, 1'b1, 133, 1'b0);
        stim.expect_sym(first, slot_a, 0, 2, '0);
        wait_items(slot_a);
        wait_drained();
        wait_cycles(3);
        abort_start(2'(1 << slot_a), 1'b0);
        check_aborted(slot_a, 1'b1, 0, 1);
        abort_end(2'(1 << slot_a));
        for (int b = 0; b < 3; b++) begin
          stim.push_sym(layer_vec_t'(stim.random_vector()), 1'b0, 132, b == 2);
        end
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b0, 133, 1'b1);
        second = stimulus::make_job(133, MODE_DOWNLINK, 3, ANT_16, 2, 1, 1, 92, 0);
        load_accepted(second, slot_b);
        stim.expect_sym(second, slot_b, 0, 0, symbols_next);
        stim.expect_sym(second, slot_b, 0, 1, symbols);
        stim.clean_channel(second, slot_b);
        finish(slot_b, 0, 0, 0);
        gap_percent = 25;
      end

      // Channel: beats without sof of a rejected descriptor's tag behind the held first beat of
      // a job not yet accepted are dropped as they arrive
      "rejected_behind_held_chan": begin
        gap_percent = 0;
        cancel(8'd136);
        first = stimulus::make_job(134, MODE_MMSE, 2, ANT_64, 1, 1, 1, 96, 0);
        load(first, slot_a);
        saturations = stim.clean_uplink(first, slot_a);
        bundle_exp  = stim.random_exponent('0);
        stim.channel_column(first, slot_a, 0, 0, bundle_exp, 1'b1, 1'b0);
        stim.channel_cut(first, slot_a, 0, 1, bundle_exp);
        raw_next = stim.random_vector();
        exponent_next = stim.random_exponent('0);
        stim.push_chan(raw_next[HalfAnt-1:0], 1'b1, 135, exponent_next, 1'b0);
        for (int b = 0; b < 2; b++) begin
          stim.push_chan({32{stim.next_random()}}, 1'b0, 136, 8'sd7, b == 1);
        end
        stim.push_chan(raw_next[MAX_ANT-1:HalfAnt], 1'b0, 135, '0, 1'b1);
        finish(slot_a, saturations, 1, 1);
        second = stimulus::make_job(135, MODE_MMSE, 1, ANT_64, 1, 1, 1, 100, 0);
        load_accepted(second, slot_b);
        stim.expect_col(second, slot_b, 0, 0, raw_next, exponent_next);
        saturations = stim.clean_uplink(second, slot_b);
        finish(slot_b, saturations, 0, 0);
        gap_percent = 25;
      end

      // Beats without sof of a cancelled tag inside a running job at full rate: between REs and
      // among the beats dropped after a missing TLAST, where the cancelled beat's TLAST does not
      // end the drop. None is data or counted.
      "cancelled_inside_job_rx": begin
        gap_percent   = 0;
        ready_percent = 100;
        cancel(8'd138);
        first = stimulus::make_job(137, MODE_MMSE, 2, ANT_64, 2, 1, 2, 104, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 138, '0, 1'b0);
        saturations += stim.rx_vector(first, slot_a, 0, 1, 1'b0, 1'b0);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 137, '0, 1'b0);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 138, '0, 1'b1);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 137, '0, 1'b1);
        saturations += stim.rx_vector(first, slot_a, 1, 0, 1'b0, 1'b0);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 138, '0, 1'b0);
        saturations += stim.rx_vector(first, slot_a, 1, 1, 1'b0, 1'b1);
        finish(slot_a, saturations, 1, 0);
        ready_percent = 70;
        gap_percent   = 25;
      end

      // At full rate a run of two beats without sof of a cancelled tag comes right after the
      // first beat of RE 1, where the first of them would complete the RE. Both are dropped,
      // and RE 1 is completed by its own second beat with the exponent of its first. RE 2 gets
      // one such beat while the sink is not ready, so that it waits at the port with no RE
      // offered and is then dropped, and RE 2 is offered once its own second beat arrives.
      "cancelled_completes_rx": begin
        gap_percent   = 0;
        ready_percent = 100;
        cancel(8'd141);
        first = stimulus::make_job(140, MODE_MMSE, 2, ANT_64, 3, 1, 1, 108, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        raw = stim.random_vector();
        exponent = stim.random_exponent('0);
        stim.push_rx(raw[HalfAnt-1:0], 1'b0, 140, exponent, 1'b0);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 141, exponent + 8'sd9, 1'b0);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 141, exponent - 8'sd9, 1'b1);
        stim.push_rx(raw[MAX_ANT-1:HalfAnt], 1'b0, 140, '0, 1'b0);
        saturations += stim.expect_rx(first, slot_a, 0, 1, raw, exponent);
        wait_items(slot_a);
        ready_percent = 0;
        raw = stim.random_vector();
        exponent = stim.random_exponent('0);
        stim.push_rx(raw[HalfAnt-1:0], 1'b0, 140, exponent, 1'b0);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 141, exponent + 8'sd9, 1'b0);
        stim.push_rx(raw[MAX_ANT-1:HalfAnt], 1'b0, 140, '0, 1'b1);
        saturations += stim.expect_rx(first, slot_a, 0, 2, raw, exponent);
        wait_cycles(12);
        check(
            stim.rx_beats.size() == 0 && rx.tvalid && rx.tuser.tag == 8'd140 && rx.tlast &&
                re_valid && re.subcarrier == 2,
            "RE 2 not offered with its own second beat while the sink is not ready");
        ready_percent = 100;
        finish(slot_a, saturations, 0, 0);
        ready_percent = 70;
        gap_percent   = 25;
      end

      // Channel: the cancelled beat comes right after the first beat of column 0 of bundle 1,
      // whose exponent is the bundle's
      "cancelled_completes_chan": begin
        gap_percent   = 0;
        ready_percent = 100;
        cancel(8'd143);
        first = stimulus::make_job(142, MODE_MMSE, 2, ANT_64, 1, 2, 1, 112, 0);
        load(first, slot_a);
        saturations = stim.clean_uplink(first, slot_a);
        bundle_exp  = stim.random_exponent('0);
        stim.channel_column(first, slot_a, 0, 0, bundle_exp, 1'b1, 1'b0);
        stim.channel_column(first, slot_a, 0, 1, bundle_exp, 1'b0, 1'b1);
        bundle_exp = stim.random_exponent('0);
        raw = stim.random_vector();
        stim.push_chan(raw[HalfAnt-1:0], 1'b0, 142, bundle_exp, 1'b0);
        stim.push_chan({32{stim.next_random()}}, 1'b0, 143, bundle_exp + 8'sd5, 1'b1);
        stim.push_chan(raw[MAX_ANT-1:HalfAnt], 1'b0, 142, '0, 1'b0);
        stim.expect_col(first, slot_a, 1, 0, raw, bundle_exp);
        stim.channel_column(first, slot_a, 1, 1, bundle_exp, 1'b0, 1'b1);
        finish(slot_a, saturations, 0, 0);
        ready_percent = 70;
        gap_percent   = 25;
      end

      // Layer symbols: the cancelled beat comes in place of item 2 of four, right after item 1
      // left from the port
      "cancelled_completes_sym": begin
        gap_percent   = 0;
        ready_percent = 100;
        cancel(8'd145);
        first = stimulus::make_job(144, MODE_DOWNLINK, 6, ANT_32, 4, 1, 1, 116, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        for (int c = 0; c < 4; c++) begin
          if (c == 2) stim.push_sym(layer_vec_t'(stim.random_vector()), 1'b0, 145, 1'b0);
          symbols = layer_vec_t'(stim.random_vector());
          stim.push_sym(symbols, c == 0, 144, c == 3);
          stim.expect_sym(first, slot_a, 0, c, symbols);
        end
        finish(slot_a, 0, 0, 0);
        ready_percent = 70;
        gap_percent   = 25;
      end

      // RE 0 is offered with the sink not ready, its second beat carrying another tag. That tag
      // is cancelled while the RE waits, as for a descriptor rejected in the meantime. The RE
      // stays offered unchanged and is then taken whole with that beat.
      "cancelled_while_offered_rx": begin
        gap_percent = 0;
        ready_percent = 0;
        first = stimulus::make_job(146, MODE_MMSE, 2, ANT_64, 2, 1, 1, 120, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        raw = stim.random_vector();
        exponent = stim.random_exponent('0);
        stim.push_rx(raw[HalfAnt-1:0], 1'b1, 146, exponent, 1'b0);
        stim.push_rx(raw[MAX_ANT-1:HalfAnt], 1'b0, 147, exponent + 8'sd3, 1'b0);
        saturations = stim.expect_rx(first, slot_a, 0, 0, raw, exponent);
        saturations += stim.rx_vector(first, slot_a, 0, 1, 1'b0, 1'b1);
        wait (rx.tvalid && rx.tuser.tag == 8'd147 && re_valid);
        wait_cycles(2);
        cancel(8'd147);
        kept = 1'b1;
        repeat (8) begin
          @(negedge clk);
          kept &= re_valid && re.subcarrier == 0 && rx.tvalid && rx.tuser.tag == 8'd147;
        end
        check(kept, "RE 0 withdrawn or its last beat dropped after the beat's tag was cancelled");
        ready_percent = 100;
        finish(slot_a, saturations, 0, 0);
        ready_percent = 70;
        gap_percent   = 25;
      end

      // Channel: the same on column 0, whose exponent is the bundle's
      "cancelled_while_offered_chan": begin
        gap_percent = 0;
        ready_percent = 0;
        first = stimulus::make_job(148, MODE_MMSE, 2, ANT_64, 1, 1, 1, 124, 0);
        load(first, slot_a);
        saturations = stim.clean_uplink(first, slot_a);
        bundle_exp = stim.random_exponent('0);
        raw = stim.random_vector();
        stim.push_chan(raw[HalfAnt-1:0], 1'b1, 148, bundle_exp, 1'b0);
        stim.push_chan(raw[MAX_ANT-1:HalfAnt], 1'b0, 149, bundle_exp - 8'sd3, 1'b0);
        stim.expect_col(first, slot_a, 0, 0, raw, bundle_exp);
        stim.channel_column(first, slot_a, 0, 1, bundle_exp, 1'b0, 1'b1);
        wait (chan.tvalid && chan.tuser.tag == 8'd149 && col_valid);
        wait_cycles(2);
        cancel(8'd149);
        kept = 1'b1;
        repeat (8) begin
          @(negedge clk);
          kept &= col_valid && col.column == 0 && chan.tvalid && chan.tuser.tag == 8'd149;
        end
        check(kept, "column 0 withdrawn or its last beat dropped after its tag was cancelled");
        ready_percent = 100;
        finish(slot_a, saturations, 0, 0);
        ready_percent = 70;
        gap_percent   = 25;
      end

      // Layer symbols: item 1 of three comes from the port with another tag once item 0 has
      // left, and that tag is cancelled while the item waits for the sink
      "cancelled_while_offered_sym": begin
        gap_percent = 0;
        ready_percent = 100;
        first = stimulus::make_job(150, MODE_DOWNLINK, 4, ANT_32, 3, 1, 1, 128, 0);
        load(first, slot_a);
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b1, 150, 1'b0);
        stim.expect_sym(first, slot_a, 0, 0, symbols);
        wait_items(slot_a);
        ready_percent = 0;
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b0, 151, 1'b0);
        stim.expect_sym(first, slot_a, 0, 1, symbols);
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b0, 150, 1'b1);
        stim.expect_sym(first, slot_a, 0, 2, symbols);
        stim.clean_channel(first, slot_a);
        wait (sym.tvalid && sym.tuser.tag == 8'd151 && re_valid);
        wait_cycles(2);
        cancel(8'd151);
        kept = 1'b1;
        repeat (8) begin
          @(negedge clk);
          kept &= re_valid && re.subcarrier == 1 && sym.tvalid && sym.tuser.tag == 8'd151;
        end
        check(kept, "item 1 withdrawn or its beat dropped after the beat's tag was cancelled");
        ready_percent = 100;
        finish(slot_a, 0, 0, 0);
        ready_percent = 70;
        gap_percent   = 25;
      end

      // Tags cancelled with no job loaded. Job 176 is aborted before any of its input arrives,
      // and the descriptor of tag 177 is rejected. Their input then arrives on all three streams
      // and every beat, start beats included, is dropped as it arrives and counted nowhere. Job
      // 178 counts no tag error for them, and job 176 again, with its input sent after its
      // acceptance, is taken.
      "cancelled_start_no_job": begin
        gap_percent = 0;
        first = stimulus::make_job(176, MODE_DOWNLINK, 2, ANT_16, 2, 1, 1, 184, 0);
        load(first, slot_a);
        wait_cycles(3);
        abort_start(2'(1 << slot_a), 1'b1);
        check_aborted(slot_a, 1'b0, 0, 0);
        abort_end(2'(1 << slot_a));
        cancel(8'd177);
        clear_start_counts();
        stim.stray_sym(176, 2);
        stim.stray_chan(176, 3);
        stim.stray_rx(176, 2);
        stim.stray_rx(177, 3);
        stim.stray_chan(177, 2);
        stim.stray_sym(177, 3);
        wait_sources(200);
        wait_cycles(4);
        check(stats[0] == '0 && stats[1] == '0 && start_count[0] == 0 && start_count[1] == 0 &&
                  start_count[2] == 0,
              "beats of cancelled tags counted or held with no job loaded");
        second = stimulus::make_job(178, MODE_MMSE, 2, ANT_32, 2, 1, 1, 188, 0);
        load(second, slot_b);
        saturations = stim.clean_uplink(second, slot_b);
        stim.clean_channel(second, slot_b);
        finish(slot_b, saturations, 0, 0);
        third = stimulus::make_job(176, MODE_DOWNLINK, 2, ANT_16, 2, 1, 1, 192, 0);
        load_accepted(third, slot_c);
        stim.clean_downlink(third, slot_c);
        stim.clean_channel(third, slot_c);
        finish(slot_c, 0, 0, 0);
        gap_percent = 25;
      end

      // The start beat of job 180, not yet accepted, cuts the last RE of job 179 and is held.
      // Job 179 ends and no job is loaded. Job 180's descriptor is then rejected, which drops
      // the held beat at once, so job 180 accepted later takes only its input sent after that.
      "held_start_rejected_no_job": begin
        first = stimulus::make_job(179, MODE_MMSE, 2, ANT_64, 2, 1, 1, 196, 0);
        load(first, slot_a);
        clear_start_counts();
        stim.clean_channel(first, slot_a);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        saturations += stim.rx_cut(first, slot_a, 0, 1, 1'b0);
        stim.push_rx({32{stim.next_random()}}, 1'b1, 180, stim.random_exponent('0), 1'b0);
        finish(slot_a, saturations, 1, 1);
        wait_cycles(4);
        check(start_count[0] == 2 && first_count[0] == 1 && !rx.tvalid,
              "start beat of job 180 not taken into the hold register");
        held_cycle = start_cycle[0];
        cancel(8'd180);
        wait_cycles(4);
        second = stimulus::make_job(180, MODE_MMSE, 2, ANT_32, 1, 2, 1, 200, 0);
        load_accepted(second, slot_b);
        saturations = stim.clean_uplink(second, slot_b);
        stim.clean_channel(second, slot_b);
        finish(slot_b, saturations, 0, 0);
        check(first_count[0] == 2 && first_start_cycle[0] != held_cycle, $sformatf(
              "job 180 started from the start beat held before its rejection (cycle %0d)",
              held_cycle
              ));
      end

      // The cycle in which the tag is uncancelled, with job 181 showing in its slot, is the
      // boundary. A start beat of the cancelled tag that reaches the port one cycle earlier is
      // dropped, in that cycle, and the job's own start beat right behind it is its first beat.
      // For job 182 the own start beat reaches the port in the uncancel cycle itself and is
      // taken.
      "cancel_boundary_rx": begin
        gap_percent = 0;
        ready_percent = 100;
        cancel(8'd181);
        cancel(8'd182);
        first = stimulus::make_job(181, MODE_MMSE, 2, ANT_32, 1, 1, 1, 204, 0);
        slot_a = next_slot;
        @(negedge clk);
        stim.push_rx({32{stim.next_random()}}, 1'b1, 181, stim.random_exponent('0), 1'b0);
        saturations = stim.clean_uplink(first, slot_a);
        @(negedge clk);
        check(rx.tvalid && !rx_tready && rx.tuser.sof && stim.rx_beats.size() == 2,
              "stale start beat not at the port one cycle ahead of the uncancel");
        load_accepted(first, slot_a);
        stim.clean_channel(first, slot_a);
        finish(slot_a, saturations, 0, 0);
        second = stimulus::make_job(182, MODE_MMSE, 2, ANT_32, 1, 1, 1, 208, 0);
        slot_b = next_slot;
        @(negedge clk);
        saturations = stim.clean_uplink(second, slot_b);
        load_accepted(second, slot_b);
        stim.clean_channel(second, slot_b);
        finish(slot_b, saturations, 0, 0);
        ready_percent = 70;
        gap_percent   = 25;
      end

      // A start beat of cancelled tag 184 cuts RE 1 of six of job 183, which ends with one
      // framing and one tag error, and the beat is dropped at once. The sink stalls, so job 183
      // is still being padded when job 184 is accepted, and job 184 takes only its own input.
      "cancelled_start_in_job_rx": begin
        cancel(8'd184);
        first = stimulus::make_job(183, MODE_MMSE, 2, ANT_64, 3, 1, 2, 212, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        saturations += stim.rx_cut(first, slot_a, 0, 1, 1'b0);
        stim.push_rx({32{stim.next_random()}}, 1'b1, 184, stim.random_exponent('0), 1'b0);
        stim.expect_zero_res(first, slot_a, 0, 2);
        wait (stim.rx_beats.size() == 0 && !rx.tvalid);
        ready_percent = 0;
        wait_cycles(2);
        check(stim.res_left[slot_a] > 0, "job 183 padded before job 184 was accepted");
        second = stimulus::make_job(184, MODE_MMSE, 2, ANT_32, 2, 1, 1, 216, 0);
        load_accepted(second, slot_b);
        saturations_second = stim.clean_uplink(second, slot_b);
        stim.clean_channel(second, slot_b);
        ready_percent = 70;
        finish(slot_a, saturations, 1, 1);
        finish(slot_b, saturations_second, 0, 0);
      end

      // Layer symbols: a start beat of cancelled tag 186 waits at the port in place of item 1 of
      // three of job 185 while the sink stalls, and job 186 is accepted meanwhile. The beat then
      // ends job 185 with one tag error and is dropped, because its tag was cancelled while it
      // waited, and job 186 takes only its own input.
      "cancelled_start_waits_sym": begin
        gap_percent = 0;
        cancel(8'd186);
        first = stimulus::make_job(185, MODE_DOWNLINK, 3, ANT_16, 3, 1, 1, 220, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b1, 185, 1'b0);
        stim.expect_sym(first, slot_a, 0, 0, symbols);
        wait_items(slot_a);
        ready_percent = 0;
        wait_cycles(2);
        stim.push_sym(layer_vec_t'(stim.random_vector()), 1'b1, 186, 1'b0);
        stim.expect_sym(first, slot_a, 0, 1, '0);
        stim.expect_sym(first, slot_a, 0, 2, '0);
        wait (sym.tvalid && sym.tuser.tag == 8'd186);
        wait_cycles(3);
        check(sym.tvalid && sym.tuser.tag == 8'd186 && !sym_tready,
              "start beat inside the job not waiting for the sink");
        second = stimulus::make_job(186, MODE_DOWNLINK, 2, ANT_16, 2, 1, 1, 224, 0);
        load_accepted(second, slot_b);
        wait_cycles(3);
        stim.clean_downlink(second, slot_b);
        stim.clean_channel(second, slot_b);
        ready_percent = 70;
        finish(slot_a, 0, 0, 1);
        finish(slot_b, 0, 0, 0);
        gap_percent = 25;
      end

      // An early TLAST counts the item it cuts and every item it pads in the cycle its beat is
      // taken, and a vector it cuts on the first beat adds its saturations then too. Each job
      // below is aborted at or shortly after that edge, before the padding is done. The items
      // that the abort leaves out are expected and then forgotten.

      // TLAST on the second beat of RE 1 of three, taken at the abort's edge: one RE padded
      "abort_tlast_second_beat_rx": begin
        gap_percent = 0;
        first = stimulus::make_job(160, MODE_MMSE, 2, ANT_64, 3, 1, 2, 132, 0);
        load(first, slot_a);
        void'(stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0));
        void'(stim.rx_vector(first, slot_a, 0, 1, 1'b0, 1'b1));
        stim.expect_zero_re(first, slot_a, 0, 2);
        abort_at_beat(0, 1'b0, 0, 2'(1 << slot_a));
        check_aborted(slot_a, 1'b1, 1, 0);
        abort_end(2'(1 << slot_a));
        gap_percent = 25;
      end

      // TLAST on the first beat of RE 1 of three, taken at the abort's edge: RE 1 cut and RE 2
      // padded, with the cut vector's saturations
      "abort_tlast_first_beat_rx": begin
        gap_percent = 0;
        first = stimulus::make_job(161, MODE_MMSE, 2, ANT_64, 3, 1, 2, 136, 0);
        load(first, slot_a);
        void'(stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0));
        void'(stim.rx_tlast_cut(first, slot_a, 0, 1, 1'b0));
        stim.expect_zero_re(first, slot_a, 0, 2);
        abort_at_beat(0, 1'b0, 0, 2'(1 << slot_a));
        check_aborted(slot_a, 1'b1, 2, 0);
        abort_end(2'(1 << slot_a));
        gap_percent = 25;
      end

      // The same with the sink stalled from RE 1 on and the abort three cycles after the TLAST:
      // the cut RE never leaves, and its count and saturations stand
      "abort_tlast_stalled_rx": begin
        gap_percent = 0;
        first = stimulus::make_job(162, MODE_MMSE, 2, ANT_32, 3, 1, 2, 140, 0);
        load(first, slot_a);
        void'(stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0));
        wait_items(slot_a);
        ready_percent = 0;
        wait_cycles(2);
        void'(stim.rx_tlast_cut(first, slot_a, 0, 1, 1'b0));
        stim.expect_zero_re(first, slot_a, 0, 2);
        abort_at_beat(0, 1'b0, 3, 2'(1 << slot_a));
        check_aborted(slot_a, 1'b1, 2, 0);
        check(stim.res_left[slot_a] == 0 && stim.expected_res.size() == 0,
              "REs left expected after the abort");
        ready_percent = 70;
        abort_end(2'(1 << slot_a));
        gap_percent = 25;
      end

      // The job's start beat with TLAST, taken at the abort's edge: RE 0 cut and two REs padded
      "abort_tlast_start_beat_rx": begin
        gap_percent = 0;
        first = stimulus::make_job(163, MODE_MMSE, 2, ANT_64, 3, 1, 1, 144, 0);
        load(first, slot_a);
        void'(stim.rx_tlast_cut(first, slot_a, 0, 0, 1'b1));
        stim.expect_zero_res(first, slot_a, 0, 1);
        abort_at_beat(0, 1'b1, 0, 2'(1 << slot_a));
        check_aborted(slot_a, 1'b1, 3, 0);
        abort_end(2'(1 << slot_a));
        gap_percent = 25;
      end

      // Channel: TLAST on the first beat of column 0 of bundle 1 of four columns, two cycles
      // ahead of the edge: the column cut and three padded
      "abort_tlast_chan": begin
        gap_percent = 0;
        ready_percent = 100;
        first = stimulus::make_job(164, MODE_MMSE, 4, ANT_64, 1, 2, 1, 148, 0);
        load(first, slot_a);
        bundle_exp = stim.random_exponent('0);
        for (int u = 0; u < 4; u++) begin
          stim.channel_column(first, slot_a, 0, u, bundle_exp, u == 0, u == 3);
        end
        wait_items(slot_a);
        bundle_exp = stim.random_exponent('0);
        raw = stim.random_vector();
        stim.push_chan(raw[HalfAnt-1:0], 1'b0, 164, bundle_exp, 1'b1);
        raw[MAX_ANT-1:HalfAnt] = '0;
        stim.expect_col(first, slot_a, 1, 0, raw, bundle_exp);
        for (int u = 1; u < 4; u++) stim.expect_col(first, slot_a, 1, u, '0, bundle_exp);
        abort_at_beat(1, 1'b0, 2, 2'(1 << slot_a));
        check_aborted(slot_a, 1'b1, 4, 0);
        abort_end(2'(1 << slot_a));
        ready_percent = 70;
        gap_percent   = 25;
      end

      // Layer symbols: TLAST on item 0 of symbol 1 of three items, taken at the edge
      "abort_tlast_sym": begin
        gap_percent = 0;
        first = stimulus::make_job(165, MODE_DOWNLINK, 4, ANT_32, 3, 1, 2, 152, 0);
        load(first, slot_a);
        for (int c = 0; c < 3; c++) begin
          symbols = layer_vec_t'(stim.random_vector());
          stim.push_sym(symbols, c == 0, 165, c == 2);
          stim.expect_sym(first, slot_a, 0, c, symbols);
        end
        wait_items(slot_a);
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b0, 165, 1'b1);
        stim.expect_sym(first, slot_a, 1, 0, symbols);
        stim.expect_sym(first, slot_a, 1, 1, '0);
        stim.expect_sym(first, slot_a, 1, 2, '0);
        abort_at_beat(2, 1'b0, 0, 2'(1 << slot_a));
        check_aborted(slot_a, 1'b1, 2, 0);
        abort_end(2'(1 << slot_a));
        gap_percent = 25;
      end

      // Layer symbols: the job's start beat with TLAST, held as its first item, taken at the edge
      "abort_start_tlast_sym": begin
        gap_percent = 0;
        first = stimulus::make_job(166, MODE_DOWNLINK, 4, ANT_32, 3, 1, 1, 156, 0);
        load(first, slot_a);
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b1, 166, 1'b1);
        stim.expect_sym(first, slot_a, 0, 0, symbols);
        stim.expect_sym(first, slot_a, 0, 1, '0);
        stim.expect_sym(first, slot_a, 0, 2, '0);
        abort_at_beat(2, 1'b1, 0, 2'(1 << slot_a));
        check_aborted(slot_a, 1'b1, 2, 0);
        abort_end(2'(1 << slot_a));
        gap_percent = 25;
      end

      // Layer symbols: the only item of a one-RE job, its TLAST missing, taken at the edge
      "abort_start_no_tlast_sym": begin
        gap_percent = 0;
        first = stimulus::make_job(167, MODE_DOWNLINK, 2, ANT_16, 1, 1, 1, 160, 0);
        load(first, slot_a);
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b1, 167, 1'b0);
        stim.expect_sym(first, slot_a, 0, 0, symbols);
        abort_at_beat(2, 1'b1, 0, 2'(1 << slot_a));
        check_aborted(slot_a, 1'b1, 1, 0);
        abort_end(2'(1 << slot_a));
        gap_percent = 25;
      end

      // Start beats with TLAST in jobs that run to their end count each error once. Job 171's
      // start beat cuts job 170 before job 171 is loaded, so it is counted when it is taken as
      // that job's first beat, and its vector's saturations then. Job 172's start beat is taken
      // as the first beat of the current job and counted as it is taken.
      "start_tlast_rx": begin
        first  = stimulus::make_job(170, MODE_MMSE, 2, ANT_64, 3, 1, 1, 164, 0);
        second = stimulus::make_job(171, MODE_MMSE, 2, ANT_64, 2, 1, 1, 168, 0);
        third  = stimulus::make_job(172, MODE_MMSE, 2, ANT_32, 2, 1, 2, 172, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        stim.expect_zero_res(first, slot_a, 0, 1);
        slot_b = next_slot;
        saturations_second = stim.rx_tlast_cut(second, slot_b, 0, 0, 1'b1);
        // The held beat's saturations count once its job is loaded, not as the beat is taken
        stim.rx_credit_slot[stim.rx_credit_slot.size()-1] = -1;
        stim.expect_zero_re(second, slot_b, 0, 1);
        finish(slot_a, saturations, 0, 1);
        load_accepted(second, slot_b);
        stim.credit(slot_b, saturations_second);
        stim.clean_channel(second, slot_b);
        finish(slot_b, saturations_second, 2, 0);
        load(third, slot_c);
        stim.clean_channel(third, slot_c);
        saturations_third = stim.rx_tlast_cut(third, slot_c, 0, 0, 1'b1);
        stim.expect_zero_re(third, slot_c, 0, 1);
        for (int c = 0; c < 2; c++) begin
          saturations_third += stim.rx_vector(third, slot_c, 1, c, 1'b0, c == 1);
        end
        finish(slot_c, saturations_third, 2, 0);
      end

      // Layer symbols: a one-RE job whose only beat has no TLAST counts one error, and a job
      // whose start beat has TLAST counts the items it pads
      "start_no_tlast_sym": begin
        first  = stimulus::make_job(173, MODE_DOWNLINK, 3, ANT_16, 1, 1, 1, 176, 0);
        second = stimulus::make_job(174, MODE_DOWNLINK, 3, ANT_16, 4, 1, 1, 180, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b1, 173, 1'b0);
        stim.expect_sym(first, slot_a, 0, 0, symbols);
        finish(slot_a, 0, 1, 0);
        load(second, slot_b);
        stim.clean_channel(second, slot_b);
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b1, 174, 1'b1);
        stim.expect_sym(second, slot_b, 0, 0, symbols);
        for (int c = 1; c < 4; c++) stim.expect_sym(second, slot_b, 0, c, '0);
        finish(slot_b, 0, 3, 0);
      end

      // Layer symbols: symbol 0 misses its TLAST and the beats after it are dropped, one
      // framing error each, until the count has passed its 16-bit limit
      "saturating_framing": begin
        first = stimulus::make_job(190, MODE_DOWNLINK, 2, ANT_16, 1, 1, 2, 190, 0);
        gap_percent = 0;
        ready_percent = 100;
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b1, 190, 1'b0);
        stim.expect_sym(first, slot_a, 0, 0, symbols);
        dropped = 0;
        foreach (CountSteps[i]) begin
          for (; dropped < CountSteps[i]; dropped++) begin
            last = i == $size(CountSteps) - 1 && dropped == CountSteps[i] - 1;
            stim.push_sym('0, 1'b0, 190, last);
          end
          wait_sources(80000);
          wait_cycles(4);
          seen = int'(stats[slot_a].framing_errors);
          check_count(slot_a, "framing errors", seen, saturated_count(dropped));
        end
        symbols = layer_vec_t'(stim.random_vector());
        stim.push_sym(symbols, 1'b0, 190, 1'b1);
        stim.expect_sym(first, slot_a, 1, 0, symbols);
        finish(slot_a, 0, saturated_count(dropped), 0);
      end

      // Start beats of a tag that no job has, on the received vectors and the channel at once,
      // while the job waits for its first beats. Each one is a tag error.
      "saturating_tags": begin
        first = stimulus::make_job(192, MODE_MMSE, 1, ANT_16, 1, 1, 1, 192, 0);
        gap_percent = 0;
        ready_percent = 100;
        load(first, slot_a);
        dropped = 0;
        foreach (CountSteps[i]) begin
          for (; dropped < CountSteps[i]; dropped++) begin
            if (dropped % 2 == 0) stim.stray_rx(193, 1);
            else stim.stray_chan(193, 1);
          end
          wait_sources(80000);
          wait_cycles(4);
          seen = int'(stats[slot_a].tag_errors);
          check_count(slot_a, "tag errors", seen, saturated_count(dropped));
        end
        saturations = stim.clean_uplink(first, slot_a);
        stim.clean_channel(first, slot_a);
        finish(slot_a, saturations, 0, saturated_count(dropped));
      end

      // Input timeout. Each case sets INPUT_TIMEOUT, sends its beats without gaps to an always
      // ready sink, and gives every gap that it means to test by the model's idle count.

      // Received vectors: job 200's start flag is lost, so its beats are dropped, and a start
      // beat of an unknown tag is dropped as a tag error. The timeout ends the job with zero
      // REs and no tag error of its own. A late beat of the job is then dropped uncounted, and
      // job 201 is taken.
      "timeout_lost_start_rx": begin
        start_timeout_case(32, timeouts_base);
        first  = stimulus::make_job(200, MODE_MMSE, 2, ANT_32, 2, 1, 2, 200, 0);
        second = stimulus::make_job(201, MODE_MMSE, 2, ANT_64, 2, 1, 1, 204, 0);
        load_with_channels(first, second, slot_a, slot_b);
        for (int b = 0; b < 8; b++) begin
          stim.push_rx({32{stim.next_random()}}, 1'b0, 200, '0, b % 4 == 3);
          stim.mark_dropped(0);
        end
        stim.stray_rx(250, 1);
        stim.mark_dropped(0);
        stim.expect_zero_res(first, slot_a, 0, 0);
        wait_timeouts(timeouts_base + 1);
        timed_out_on(0, 8'd200);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 200, '0, 1'b1);
        stim.mark_dropped(0);
        saturations_second = stim.clean_uplink(second, slot_b);
        finish(slot_a, 0, 0, 1, 1'b1);
        finish(slot_b, saturations_second, 0, 0);
        end_timeout_case();
      end

      // Layer symbols: job 202 stops after two of its four items and is completed with zeros.
      // Its tag is then cancelled on the layer symbols, so its late start beat is dropped
      // uncounted while job 203 waits. Job 203's own first beat is lost, so it ends by the
      // timeout too. Job 205 is taken after both.
      "timeout_sym": begin
        start_timeout_case(20, timeouts_base);
        first  = stimulus::make_job(202, MODE_DOWNLINK, 3, ANT_16, 4, 1, 1, 208, 0);
        second = stimulus::make_job(203, MODE_DOWNLINK, 2, ANT_16, 2, 1, 2, 212, 0);
        load_with_channels(first, second, slot_a, slot_b);
        for (int c = 0; c < 2; c++) begin
          symbols = layer_vec_t'(stim.random_vector());
          stim.push_sym(symbols, c == 0, 202, 1'b0);
          stim.expect_sym(first, slot_a, 0, c, symbols);
        end
        stim.expect_sym(first, slot_a, 0, 2, '0);
        stim.expect_sym(first, slot_a, 0, 3, '0);
        for (int s = 0; s < 2; s++) begin
          for (int c = 0; c < 2; c++) stim.expect_sym(second, slot_b, s, c, '0);
        end
        wait_timeouts(timeouts_base + 1);
        timed_out_on(2, 8'd202);
        stim.push_sym(layer_vec_t'(stim.random_vector()), 1'b1, 202, 1'b0);
        stim.mark_dropped(2);
        finish(slot_a, 0, 0, 0, 1'b1);
        wait_timeouts(timeouts_base + 2);
        timed_out_on(2, 8'd203);
        third = stimulus::make_job(205, MODE_DOWNLINK, 2, ANT_16, 1, 1, 1, 216, 0);
        load(third, slot_c);
        stim.clean_channel(third, slot_c);
        stim.clean_downlink(third, slot_c);
        finish(slot_b, 0, 0, 0, 1'b1);
        finish(slot_c, 0, 0, 0);
        end_timeout_case();
      end

      // Channel: job 206's start flag is lost and its columns are dropped. The timeout completes
      // it with zero columns, whose bundles received no exponent, and job 207 follows.
      "timeout_lost_start_chan": begin
        start_timeout_case(28, timeouts_base);
        first  = stimulus::make_job(206, MODE_MMSE, 2, ANT_64, 1, 2, 1, 220, 0);
        second = stimulus::make_job(207, MODE_MMSE, 3, ANT_64, 1, 1, 1, 224, 0);
        load(first, slot_a);
        load(second, slot_b);
        saturations = stim.clean_uplink(first, slot_a);
        saturations_second = stim.clean_uplink(second, slot_b);
        for (int b = 0; b < 8; b++) begin
          stim.push_chan({32{stim.next_random()}}, 1'b0, 206, 8'sd2, b % 4 == 3);
          stim.mark_dropped(1);
        end
        for (int j = 0; j < 2; j++) begin
          for (int u = 0; u < 2; u++) stim.expect_padded_col(first, slot_a, j, u);
        end
        wait_timeouts(timeouts_base + 1);
        timed_out_on(1, 8'd206);
        stim.clean_channel(second, slot_b);
        finish(slot_a, saturations, 0, 0, 1'b1);
        finish(slot_b, saturations_second, 0, 0);
        end_timeout_case();
      end

      // Gaps of INPUT_TIMEOUT - 1 idle cycles between items and between the two beats of an
      // item are never cut: on the channel of job 208, the received vectors of job 209 and the
      // layer symbols of job 210
      "timeout_gaps": begin
        start_timeout_case(24, timeouts_base);
        first = stimulus::make_job(208, MODE_MMSE, 2, ANT_64, 1, 2, 1, 228, 0);
        load(first, slot_a);
        saturations = stim.clean_uplink(first, slot_a);
        for (int j = 0; j < 2; j++) begin
          bundle_exp = stim.random_exponent('0);
          for (int u = 0; u < 2; u++) begin
            raw = stim.random_vector();
            if (j != 0 || u != 0) wait_idle(1, 22);
            stim.push_chan(raw[HalfAnt-1:0], j == 0 && u == 0, 208,
                           u == 0 ? bundle_exp : exp_t'(stim.next_random()), 1'b0);
            wait_idle(1, 22);
            stim.push_chan(raw[MAX_ANT-1:HalfAnt], 1'b0, 208, '0, u == 1);
            stim.expect_col(first, slot_a, j, u, raw, bundle_exp);
          end
        end
        finish(slot_a, saturations, 0, 0);
        second = stimulus::make_job(209, MODE_MMSE, 2, ANT_64, 3, 1, 1, 232, 0);
        load(second, slot_b);
        stim.clean_channel(second, slot_b);
        saturations = 0;
        for (int c = 0; c < 3; c++) begin
          raw = stim.random_vector();
          exponent = stim.random_exponent('0);
          if (c != 0) wait_idle(0, 22);
          stim.push_rx(raw[HalfAnt-1:0], c == 0, 209, exponent, 1'b0);
          wait_idle(0, 22);
          stim.push_rx(raw[MAX_ANT-1:HalfAnt], 1'b0, 209, '0, c == 2);
          saturations += stim.expect_rx(second, slot_b, 0, c, raw, exponent);
        end
        finish(slot_b, saturations, 0, 0);
        third = stimulus::make_job(210, MODE_DOWNLINK, 2, ANT_16, 2, 1, 2, 236, 0);
        load(third, slot_c);
        stim.clean_channel(third, slot_c);
        for (int s = 0; s < 2; s++) begin
          for (int c = 0; c < 2; c++) begin
            symbols = layer_vec_t'(stim.random_vector());
            if (s != 0 || c != 0) wait_idle(2, 22);
            stim.push_sym(symbols, s == 0 && c == 0, 210, c == 1);
            stim.expect_sym(third, slot_c, s, c, symbols);
          end
        end
        finish(slot_c, 0, 0, 0);
        check(timeouts_seen == timeouts_base, "gap shorter than INPUT_TIMEOUT cut");
        end_timeout_case();
      end

      // The count holds while TREADY is low: ten idle cycles, a long stall of the sink with the
      // first beat of RE 1 waiting for its second, then eight more idle cycles before the
      // second beat comes. The job is not cut.
      "timeout_stall_rx": begin
        start_timeout_case(20, timeouts_base);
        first = stimulus::make_job(211, MODE_MMSE, 2, ANT_64, 2, 1, 1, 240, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        wait_items(slot_a);
        raw = stim.random_vector();
        exponent = stim.random_exponent('0);
        stim.push_rx(raw[HalfAnt-1:0], 1'b0, 211, exponent, 1'b0);
        wait_idle(0, 10);
        ready_percent = 0;
        kept = 1'b1;
        wait_cycles(2);
        repeat (60) begin
          @(negedge clk);
          kept &= !rx_tready && idle_count[0] == 11;
        end
        check(kept, "received-vector stream ready or idle count running while the sink stalls");
        ready_percent = 100;
        wait_idle(0, 18);
        stim.push_rx(raw[MAX_ANT-1:HalfAnt], 1'b0, 211, '0, 1'b1);
        saturations += stim.expect_rx(first, slot_a, 0, 1, raw, exponent);
        finish(slot_a, saturations, 0, 0);
        check(timeouts_seen == timeouts_base, "idle count ran while TREADY was low");
        end_timeout_case();
      end

      // INPUT_TIMEOUT = 0: job 212 waits for its lost first beat and nothing ends it. Once
      // INPUT_TIMEOUT is written, the count starts from zero and ends the job, and job 213
      // follows.
      "timeout_off": begin
        start_timeout_case(0, timeouts_base);
        first  = stimulus::make_job(212, MODE_MMSE, 2, ANT_32, 2, 1, 2, 244, 0);
        second = stimulus::make_job(213, MODE_MMSE, 2, ANT_32, 1, 1, 1, 248, 0);
        load_with_channels(first, second, slot_a, slot_b);
        wait_cycles(3000);
        check(timeouts_seen == timeouts_base && rx_tready && !re_valid && !stats[slot_a].timed_out,
              "job ended with INPUT_TIMEOUT zero");
        stim.expect_zero_res(first, slot_a, 0, 0);
        @(negedge clk);
        input_timeout = 100;
        set_cycle = cycle;
        wait_timeouts(timeouts_base + 1);
        check(
            timeout_cycle == set_cycle + 100, $sformatf(
            "INPUT_TIMEOUT written in cycle %0d, input ended in cycle %0d", set_cycle, timeout_cycle
            ));
        saturations_second = stim.clean_uplink(second, slot_b);
        finish(slot_a, 0, 0, 0, 1'b1);
        finish(slot_b, saturations_second, 0, 0);
        end_timeout_case();
      end

      // The timeout after the first beat of RE 1 of six: RE 1 is completed with zeros and
      // counted once in framing_errors, and the rest of the job is padded with no tag error.
      // A late beat of the job is dropped uncounted before job 215.
      "timeout_cut_rx": begin
        start_timeout_case(16, timeouts_base);
        first  = stimulus::make_job(214, MODE_MMSE, 2, ANT_64, 3, 1, 2, 252, 0);
        second = stimulus::make_job(215, MODE_MMSE, 2, ANT_32, 2, 1, 1, 256, 0);
        load_with_channels(first, second, slot_a, slot_b);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        saturations += stim.rx_cut(first, slot_a, 0, 1, 1'b0);
        stim.expect_zero_res(first, slot_a, 0, 2);
        wait_timeouts(timeouts_base + 1);
        timed_out_on(0, 8'd214);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 214, '0, 1'b0);
        stim.mark_dropped(0);
        saturations_second = stim.clean_uplink(second, slot_b);
        finish(slot_a, saturations, 1, 0, 1'b1);
        finish(slot_b, saturations_second, 0, 0);
        end_timeout_case();
      end

      // As above with the sink not ready in the cycle the input ends. The cut RE stays offered,
      // and a beat of the job that arrives meanwhile is dropped, its tag being cancelled on the
      // received vectors, instead of completing it.
      "timeout_cut_stalled_rx": begin
        start_timeout_case(16, timeouts_base);
        first  = stimulus::make_job(216, MODE_MMSE, 2, ANT_64, 3, 1, 2, 260, 0);
        second = stimulus::make_job(217, MODE_MMSE, 2, ANT_32, 2, 1, 1, 264, 0);
        load_with_channels(first, second, slot_a, slot_b);
        saturations = stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
        saturations += stim.rx_cut(first, slot_a, 0, 1, 1'b0);
        stim.expect_zero_res(first, slot_a, 0, 2);
        wait_idle(0, 15);
        ready_percent = 0;
        wait_timeouts(timeouts_base + 1);
        timed_out_on(0, 8'd216);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 216, '0, 1'b1);
        stim.mark_dropped(0);
        kept = 1'b1;
        repeat (10) begin
          @(negedge clk);
          kept &= re_valid && re.subcarrier == 1;
        end
        check(kept && !rx.tvalid && stim.rx_beats.size() == 0,
              "RE cut by the timeout not offered, or a later beat of the job not dropped");
        ready_percent = 100;
        saturations_second = stim.clean_uplink(second, slot_b);
        finish(slot_a, saturations, 1, 0, 1'b1);
        finish(slot_b, saturations_second, 0, 0);
        end_timeout_case();
      end

      // Channel: the timeout after the first beat of column 1 of three in bundle 0. The column
      // is completed with zeros and counted once, column 2 is padded with the bundle's
      // exponent, and bundle 1 is padded whole.
      "timeout_cut_chan": begin
        start_timeout_case(16, timeouts_base);
        first  = stimulus::make_job(218, MODE_MMSE, 3, ANT_64, 1, 2, 1, 268, 0);
        second = stimulus::make_job(219, MODE_MMSE, 2, ANT_32, 1, 1, 1, 272, 0);
        load(first, slot_a);
        load(second, slot_b);
        saturations = stim.clean_uplink(first, slot_a);
        saturations_second = stim.clean_uplink(second, slot_b);
        bundle_exp = stim.random_exponent('0);
        stim.channel_column(first, slot_a, 0, 0, bundle_exp, 1'b1, 1'b0);
        stim.channel_cut(first, slot_a, 0, 1, bundle_exp);
        stim.expect_col(first, slot_a, 0, 2, '0, bundle_exp);
        for (int u = 0; u < 3; u++) stim.expect_padded_col(first, slot_a, 1, u);
        wait_timeouts(timeouts_base + 1);
        timed_out_on(1, 8'd218);
        stim.clean_channel(second, slot_b);
        finish(slot_a, saturations, 1, 0, 1'b1);
        finish(slot_b, saturations_second, 0, 0);
        end_timeout_case();
      end

      // Timeout and abort. Job 220's input ends by the timeout while its padding waits for the
      // sink, and the abort that follows keeps its timed_out. For job 221 the abort is seen in
      // the cycle the timeout would end the input, so the abort wins. The count of job 222's
      // received vectors starts from zero after the abort, and job 223 is taken.
      "timeout_abort": begin
        start_timeout_case(24, timeouts_base);
        first = stimulus::make_job(220, MODE_MMSE, 2, ANT_64, 4, 1, 2, 276, 0);
        load(first, slot_a);
        stim.clean_channel(first, slot_a);
        stim.expect_zero_res(first, slot_a, 0, 0);
        wait_columns(slot_a);
        ready_percent = 0;
        wait_timeouts(timeouts_base + 1);
        wait_cycles(3);
        abort_start(2'(1 << slot_a), 1'b1);
        check_aborted(slot_a, 1'b1, 0, 0, 1'b1);
        abort_end(2'(1 << slot_a));
        ready_percent = 100;
        second = stimulus::make_job(221, MODE_MMSE, 2, ANT_64, 2, 1, 1, 280, 0);
        load(second, slot_b);
        stim.clean_channel(second, slot_b);
        wait_columns(slot_b);
        wait_idle(0, 23);
        abort_start(2'(1 << slot_b), 1'b1);
        wait_cycles(3);
        check(timeouts_seen == timeouts_base + 1, "input ended by the timeout during an abort");
        check_aborted(slot_b, 1'b1, 0, 0, 1'b0);
        abort_end(2'(1 << slot_b));
        third = stimulus::make_job(222, MODE_MMSE, 2, ANT_64, 1, 1, 1, 200, 0);
        load(third, slot_c);
        stim.clean_channel(third, slot_c);
        stim.expect_zero_res(third, slot_c, 0, 0);
        wait_timeouts(timeouts_base + 2);
        finish(slot_c, 0, 0, 0, 1'b1);
        third = stimulus::make_job(223, MODE_MMSE, 2, ANT_64, 1, 1, 1, 204, 0);
        load(third, slot_c);
        stim.clean_channel(third, slot_c);
        saturations = stim.clean_uplink(third, slot_c);
        finish(slot_c, saturations, 0, 0);
        end_timeout_case();
      end

      // Received vectors: job 226's input ends by the timeout before its first beat while its
      // channel is still being sent. The tag is cancelled on the received vectors only, so the
      // last channel column, sent after the timeout, is still taken. The job's late start beat
      // and its second beat are dropped uncounted while job 227 waits for its first beat. Job
      // 226 accepted again, which clears the cancel, takes its input.
      "timeout_late_first_rx": begin
        start_timeout_case(24, timeouts_base);
        first = stimulus::make_job(226, MODE_MMSE, 2, ANT_64, 1, 2, 1, 232, 0);
        load(first, slot_a);
        stim.expect_zero_res(first, slot_a, 0, 0);
        bundle_exp = stim.random_exponent('0);
        stim.channel_column(first, slot_a, 0, 0, bundle_exp, 1'b1, 1'b0);
        stim.channel_column(first, slot_a, 0, 1, bundle_exp, 1'b0, 1'b1);
        wait_idle(1, 16);
        bundle_exp = stim.random_exponent('0);
        stim.channel_column(first, slot_a, 1, 0, bundle_exp, 1'b0, 1'b0);
        wait_timeouts(timeouts_base + 1);
        timed_out_on(0, 8'd226);
        stim.channel_column(first, slot_a, 1, 1, bundle_exp, 1'b0, 1'b1);
        wait_columns(slot_a);
        check(timeouts_seen == timeouts_base + 1, "channel of job 226 ended by the timeout");
        second = stimulus::make_job(227, MODE_MMSE, 2, ANT_32, 1, 1, 1, 236, 0);
        load(second, slot_b);
        stim.clean_channel(second, slot_b);
        wait_cycles(4);
        stim.push_rx({32{stim.next_random()}}, 1'b1, 226, stim.random_exponent('0), 1'b0);
        stim.mark_dropped(0);
        stim.push_rx({32{stim.next_random()}}, 1'b0, 226, '0, 1'b1);
        stim.mark_dropped(0);
        saturations_second = stim.clean_uplink(second, slot_b);
        finish(slot_a, 0, 0, 0, 1'b1);
        finish(slot_b, saturations_second, 0, 0);
        third = stimulus::make_job(226, MODE_MMSE, 2, ANT_64, 1, 1, 1, 240, 0);
        load_accepted(third, slot_c);
        saturations_third = stim.clean_uplink(third, slot_c);
        stim.clean_channel(third, slot_c);
        finish(slot_c, saturations_third, 0, 0);
        check(timeouts_seen == timeouts_base + 1, "input timeout after job 226's tag was cleared");
        end_timeout_case();
      end

      default: fail($sformatf("no case %s", name));
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    job_t first;
    job_t second;
    int slot_a;
    int slot_b;
    int saturations;
    int saturations_second;
    column_t raw;
    exp_t exponent;
    job_t third;
    int slot_c;
    column_t raw_next;
    exp_t exponent_next;
    longint held_start_cycle;

    rst_n = 1'b0;
    cycle = 0;
    timeouts_seen = 0;
    full_rate_beats = 0;
    full_rate_first = 0;
    full_rate_last = 0;
    first_take_cycle = 0;
    started_cycle = 0;
    watch_slot = 0;
    job_slots = '0;
    abort = '0;
    input_timeout = '0;
    cancel_valid = 1'b0;
    cancel_tag = '0;
    uncancel_valid = 1'b0;
    uncancel_tag = '0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;

    // One case of the stream rules alone
    if ($value$plusargs("case=%s", only_case)) begin
      run_case(only_case);
      report();
    end

    // A half-sent vector after reset is dropped
    stim.push_rx({32{32'h1234_5678}}, 1'b0, 10, '0, 1'b1);
    stim.push_chan({32{32'h1234_5678}}, 1'b0, 10, '0, 1'b0);

    // Uplink and downlink jobs in both slots, streams interleaved
    first  = stimulus::make_job(10, MODE_MMSE, 3, ANT_64, 2, 3, 2, 5, 2);
    second = stimulus::make_job(11, MODE_DOWNLINK, 5, ANT_32, 1, 2, 3, 200, 0);
    load(first, slot_a);
    load(second, slot_b);
    saturations = stim.clean_uplink(first, slot_a);
    stim.clean_channel(first, slot_a);
    stim.clean_downlink(second, slot_b);
    stim.clean_channel(second, slot_b);
    finish(slot_a, saturations, 0, 0);
    first = stimulus::make_job(12, MODE_BOX, 16, ANT_16, 3, 1, 2, 0, -100);
    load(first, slot_a);
    saturations = stim.clean_uplink(first, slot_a);
    stim.clean_channel(first, slot_a);
    finish(slot_b, 0, 0, 0);
    finish(slot_a, saturations, 0, 0);

    // Alignment corners: k = 255, 17, 16, 1 from e_ref = -128 and the negatives from 127
    for (int corner = 0; corner < 2; corner++) begin
      first = stimulus::make_job(13 + corner, MODE_MMSE, 1, ANT_64, 1, 1, 4, 0,
                                 corner == 0 ? -128 : 127);
      load(first, slot_a);
      stim.clean_channel(first, slot_a);
      saturations = 0;
      for (int s = 0; s < 4; s++) begin
        int shift;
        shift = s == 0 ? 255 : s == 1 ? 17 : s == 2 ? 16 : 1;
        if (corner == 1) shift = -shift;
        exponent = exp_t'(int'(first.e_ref) + shift);
        raw = stim.random_vector();
        stim.push_rx(raw[HalfAnt-1:0], s == 0, 13 + corner, exponent, 1'b0);
        stim.push_rx(raw[MAX_ANT-1:HalfAnt], 1'b0, 13 + corner, '0, 1'b1);
        saturations += stim.expect_rx(first, slot_a, s, 0, raw, exponent);
      end
      finish(slot_a, saturations, 0, 0);
      if (corner == 0) begin
        check(saturations > 300, $sformatf("left shifts saturate only %0d components", saturations
              ));
      end else begin
        check(saturations == 0, "right shifts saturate");
      end
    end

    // Early and late TLAST on the received vectors and the channel
    first  = stimulus::make_job(20, MODE_MMSE, 2, ANT_32, 1, 4, 4, 10, 0);
    second = stimulus::make_job(21, MODE_MMSE, 2, ANT_64, 2, 1, 1, 20, 0);
    load(first, slot_a);
    load(second, slot_b);
    saturations = 0;
    // Symbol 0 ends after RE 1
    saturations += stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0);
    saturations += stim.rx_vector(first, slot_a, 0, 1, 1'b0, 1'b1);
    stim.expect_zero_re(first, slot_a, 0, 2);
    stim.expect_zero_re(first, slot_a, 0, 3);
    // Symbol 1 ends on the first beat of RE 2
    saturations += stim.rx_vector(first, slot_a, 1, 0, 1'b0, 1'b0);
    saturations += stim.rx_vector(first, slot_a, 1, 1, 1'b0, 1'b0);
    saturations += stim.rx_tlast_cut(first, slot_a, 1, 2, 1'b0);
    stim.expect_zero_re(first, slot_a, 1, 3);
    // Symbol 2 has three beats too many
    for (int c = 0; c < 4; c++) saturations += stim.rx_vector(first, slot_a, 2, c, 1'b0, 1'b0);
    stim.push_rx('1, 1'b0, 20, '0, 1'b0);
    stim.push_rx('1, 1'b0, 20, '0, 1'b0);
    stim.push_rx('1, 1'b0, 20, '0, 1'b1);
    // Symbol 3 misses the job's last TLAST, and two stray beats follow
    for (int c = 0; c < 4; c++) saturations += stim.rx_vector(first, slot_a, 3, c, 1'b0, 1'b0);
    stim.push_rx('1, 1'b0, 20, '0, 1'b0);
    stim.push_rx('1, 1'b0, 20, '0, 1'b1);
    // Channel: bundle 0 ends after column 0, bundle 1 has a column too many, then two clean
    stim.channel_column(first, slot_a, 0, 0, 8'sd3, 1'b1, 1'b1);
    stim.expect_col(first, slot_a, 0, 1, '0, 8'sd3);
    stim.channel_column(first, slot_a, 1, 0, -8'sd7, 1'b0, 1'b0);
    stim.channel_column(first, slot_a, 1, 1, -8'sd7, 1'b0, 1'b0);
    stim.push_chan('1, 1'b0, 20, '0, 1'b0);
    stim.push_chan('1, 1'b0, 20, '0, 1'b1);
    stim.channel_column(first, slot_a, 2, 0, 8'sd9, 1'b0, 1'b0);
    stim.channel_column(first, slot_a, 2, 1, 8'sd9, 1'b0, 1'b1);
    stim.channel_column(first, slot_a, 3, 0, 8'sd0, 1'b0, 1'b0);
    stim.channel_column(first, slot_a, 3, 1, 8'sd0, 1'b0, 1'b1);
    // The next job is taken cleanly
    saturations_second = stim.clean_uplink(second, slot_b);
    stim.clean_channel(second, slot_b);
    finish(slot_a, saturations, 2 + 2 + 2 + 1 + 2, 0);
    finish(slot_b, saturations_second, 0, 0);

    // Wrong and cancelled tags ahead of the job; the channel's stray beats wait for the job
    cancel(8'd50);
    stim.stray_chan(98, 3);
    wait_cycles(30);
    check(stats[0] == '0 && stats[1] == '0, "statistics counted without a job");
    check(stim.chan_beats.size() == 2 && chan.tvalid, "stray beats taken without a job");
    first = stimulus::make_job(22, MODE_MMSE, 4, ANT_64, 1, 2, 2, 30, 5);
    load(first, slot_a);
    stim.stray_rx(50, 4);
    stim.stray_rx(99, 3);
    stim.stray_chan(50, 2);
    saturations = stim.clean_uplink(first, slot_a);
    stim.clean_channel(first, slot_a);
    finish(slot_a, saturations, 0, 2);
    uncancel(8'd50);
    first = stimulus::make_job(50, MODE_MMSE, 2, ANT_32, 2, 1, 1, 40, 1);
    load(first, slot_a);
    saturations = stim.clean_uplink(first, slot_a);
    stim.clean_channel(first, slot_a);
    finish(slot_a, saturations, 0, 0);

    // While job 51 waits for its first beat, a start beat of job 53 comes on the received
    // vectors. It is taken and dropped as a tag error of job 51, and is the first beat of no
    // job. Job 51's own start beats are its first beats.
    first = stimulus::make_job(51, MODE_MMSE, 2, ANT_32, 2, 1, 1, 44, 1);
    load(first, slot_a);
    clear_start_counts();
    stim.stray_rx(53, 2);
    wait_cycles(30);
    check(start_count[0] == 1 && first_count[0] == 0, $sformatf(
          "dropped start beat: %0d start beats and %0d first beats", start_count[0], first_count[0]
          ));
    saturations = stim.clean_uplink(first, slot_a);
    stim.clean_channel(first, slot_a);
    finish(slot_a, saturations, 0, 1);
    check(
        start_count[0] == 2 && start_count[1] == 1 && start_count[2] == 0 &&
          first_count[0] == 1 && first_count[1] == 1 && first_count[2] == 0 &&
          first_slot_seen[0] == slot_a && first_slot_seen[1] == slot_a,
        $sformatf(
        "job 51: start beats %p, first beats %p, slots %p",
        start_count,
        first_count,
        first_slot_seen
        ));

    // Missing start flag: the next job's first beat completes the job with zeros
    first  = stimulus::make_job(30, MODE_MMSE, 2, ANT_64, 3, 1, 2, 50, 0);
    second = stimulus::make_job(31, MODE_MMSE, 2, ANT_64, 2, 1, 1, 60, 0);
    load(first, slot_a);
    load(second, slot_b);
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 3; c++) begin
        raw = stim.random_vector();
        stim.push_rx(raw[HalfAnt-1:0], 1'b0, 30, '0, 1'b0);
        stim.push_rx(raw[MAX_ANT-1:HalfAnt], 1'b0, 30, '0, c == 2);
        stim.expect_zero_re(first, slot_a, s, c);
      end
    end
    stim.clean_channel(first, slot_a);
    saturations = stim.clean_uplink(second, slot_b);
    stim.clean_channel(second, slot_b);
    finish(slot_a, 0, 0, 1);
    finish(slot_b, saturations, 0, 0);

    // The next job starts in the middle of an RE: the RE is cut, the job padded
    first  = stimulus::make_job(32, MODE_BOX, 3, ANT_64, 3, 1, 2, 70, 0);
    second = stimulus::make_job(33, MODE_MMSE, 3, ANT_32, 1, 2, 1, 80, 0);
    load(first, slot_a);
    load(second, slot_b);
    saturations = 0;
    for (int c = 0; c < 3; c++) begin
      saturations += stim.rx_vector(first, slot_a, 0, c, c == 0, c == 2);
    end
    raw = stim.random_vector();
    exponent = stim.random_exponent('0);
    stim.push_rx(raw[HalfAnt-1:0], 1'b0, 32, exponent, 1'b0);
    raw[MAX_ANT-1:HalfAnt] = '0;
    saturations += stim.expect_rx(first, slot_a, 1, 0, raw, exponent);
    stim.expect_zero_re(first, slot_a, 1, 1);
    stim.expect_zero_re(first, slot_a, 1, 2);
    stim.clean_channel(first, slot_a);
    saturations_second = stim.clean_uplink(second, slot_b);
    stim.clean_channel(second, slot_b);
    finish(slot_a, saturations, 1, 1);
    finish(slot_b, saturations_second, 0, 0);

    // The next job's first beat in place of the last RE's second beat. No whole RE is left to
    // pad, and the job still counts the cut RE and one tag error.
    first  = stimulus::make_job(37, MODE_MMSE, 2, ANT_64, 2, 1, 2, 280, 0);
    second = stimulus::make_job(38, MODE_MMSE, 2, ANT_32, 2, 1, 1, 282, 0);
    load(first, slot_a);
    load(second, slot_b);
    saturations = 0;
    for (int r = 0; r < 3; r++) begin
      saturations += stim.rx_vector(first, slot_a, r / 2, r % 2, r == 0, r % 2 == 1);
    end
    raw = stim.random_vector();
    exponent = stim.random_exponent('0);
    stim.push_rx(raw[HalfAnt-1:0], 1'b0, 37, exponent, 1'b0);
    raw[MAX_ANT-1:HalfAnt] = '0;
    saturations += stim.expect_rx(first, slot_a, 1, 1, raw, exponent);
    stim.clean_channel(first, slot_a);
    saturations_second = stim.clean_uplink(second, slot_b);
    stim.clean_channel(second, slot_b);
    finish(slot_a, saturations, 1, 1);
    finish(slot_b, saturations_second, 0, 0);

    // The same on the channel, in place of the last column's second beat
    first  = stimulus::make_job(72, MODE_MMSE, 2, ANT_64, 1, 1, 1, 284, 0);
    second = stimulus::make_job(73, MODE_MMSE, 3, ANT_64, 1, 1, 1, 286, 0);
    load(first, slot_a);
    load(second, slot_b);
    saturations = stim.clean_uplink(first, slot_a);
    exponent = stim.random_exponent('0);
    stim.channel_column(first, slot_a, 0, 0, exponent, 1'b1, 1'b0);
    raw = stim.random_vector();
    stim.push_chan(raw[HalfAnt-1:0], 1'b0, 72, stim.random_exponent('0), 1'b0);
    raw[MAX_ANT-1:HalfAnt] = '0;
    stim.expect_col(first, slot_a, 0, 1, raw, exponent);
    saturations_second = stim.clean_uplink(second, slot_b);
    stim.clean_channel(second, slot_b);
    finish(slot_a, saturations, 1, 1);
    finish(slot_b, saturations_second, 0, 0);

    // Layer symbols: early TLAST, then the job's last TLAST missing
    first = stimulus::make_job(34, MODE_DOWNLINK, 7, ANT_64, 3, 1, 2, 90, 0);
    load(first, slot_a);
    stim.clean_channel(first, slot_a);
    for (int c = 0; c < 2; c++) begin
      layer_vec_t symbols;
      symbols = layer_vec_t'(stim.random_vector());
      stim.push_sym(symbols, c == 0, 34, c == 1);
      stim.expect_sym(first, slot_a, 0, c, symbols);
    end
    stim.expect_sym(first, slot_a, 0, 2, '0);
    for (int c = 0; c < 3; c++) begin
      layer_vec_t symbols;
      symbols = layer_vec_t'(stim.random_vector());
      stim.push_sym(symbols, 1'b0, 34, 1'b0);
      stim.expect_sym(first, slot_a, 1, c, symbols);
    end
    finish(slot_a, 0, 2, 0);

    // Input sent before its descriptor is taken only once the job is loaded, and the job
    // starts with its first beat
    first = stimulus::make_job(36, MODE_MMSE, 2, ANT_32, 2, 1, 2, 120, 3);
    slot_a = next_slot;
    watch_slot = slot_a;
    saturations = stim.clean_uplink(first, slot_a);
    stim.clean_channel(first, slot_a);
    wait_cycles(40);
    check(rx.tvalid && chan.tvalid && stim.rx_beats.size() == 7 && stim.chan_beats.size() == 3,
          "input taken before its job was loaded");
    first_take_cycle = -1;
    started_cycle = -1;
    load(first, slot_a);
    wait_cycles(20);
    check(first_take_cycle >= 0 && started_cycle >= 0 && started_cycle - first_take_cycle <= 1,
          $sformatf(
          "first beat taken in cycle %0d, job started in cycle %0d", first_take_cycle, started_cycle
          ));
    finish(slot_a, saturations, 0, 0);

    // Full rate: no gaps at the source and the sink always ready
    ready_percent = 100;
    gap_percent = 0;
    first = stimulus::make_job(35, MODE_MMSE, 1, ANT_64, 12, 2, 2, 0, 0);
    load(first, slot_a);
    full_rate_slot = slot_a;
    stim.clean_channel(first, slot_a);
    saturations = stim.clean_uplink(first, slot_a);
    finish(slot_a, saturations, 0, 0);
    check(full_rate_beats == 96 && full_rate_last - full_rate_first <= 97, $sformatf(
          "full-rate job took %0d beats in %0d cycles",
          full_rate_beats,
          full_rate_last - full_rate_first + 1
          ));
    ready_percent = 70;
    gap_percent = 25;

    // Reset in mid-traffic, with the stream peers reset too
    first = stimulus::make_job(40, MODE_MMSE, 2, ANT_64, 4, 2, 2, 100, 0);
    load(first, slot_a);
    void'(stim.clean_uplink(first, slot_a));
    stim.clean_channel(first, slot_a);
    wait_cycles(9);
    @(negedge clk);
    rst_n = 1'b0;
    job_slots = '0;
    next_slot = 0;
    model_cancelled = '{default: 1'b0};
    stim.flush();
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    stim.push_rx({32{32'h0bad_0bad}}, 1'b0, 41, '0, 1'b0);
    first = stimulus::make_job(41, MODE_MMSE, 2, ANT_64, 2, 2, 2, 110, 0);
    load(first, slot_a);
    saturations = stim.clean_uplink(first, slot_a);
    stim.clean_channel(first, slot_a);
    finish(slot_a, saturations, 0, 0);

    // First beat of a finished job after its slot is freed
    // The freed slot still holds the old job's tag and mode, so the beat must be dropped as a
    // tag error instead of completing the current job with zeros.
    second = stimulus::make_job(42, MODE_MMSE, 2, ANT_64, 2, 1, 2, 130, 0);
    load(second, slot_b);
    check(
        !job_slots[slot_a].valid && job_slots[slot_a].tag == 8'd41 &&
          job_slots[slot_a].mode != MODE_DOWNLINK,
        "freed slot does not hold the old uplink job");
    stim.stray_rx(41, 3);
    saturations = stim.clean_uplink(second, slot_b);
    stim.clean_channel(second, slot_b);
    finish(slot_b, saturations, 0, 1);

    // Abort with nothing in flight
    abort_start('0, 1'b0);
    wait_cycles(3);
    abort_end('0);

    // Abort of two jobs in flight, with a received vector and a column half assembled. The rest
    // of both jobs follows the abort and is dropped, and beats of the aborted tags that arrive
    // after the abort are dropped ahead of the next job without being counted.
    first  = stimulus::make_job(60, MODE_MMSE, 3, ANT_64, 2, 2, 2, 140, 1);
    second = stimulus::make_job(61, MODE_BOX, 2, ANT_32, 1, 3, 1, 150, 0);
    load(first, slot_a);
    load(second, slot_b);
    for (int c = 0; c < 3; c++) void'(stim.rx_vector(first, slot_a, 0, c, c == 0, 1'b0));
    raw = stim.random_vector();
    stim.push_rx(raw[HalfAnt-1:0], 1'b0, 60, stim.random_exponent(first.e_ref), 1'b0);
    for (int u = 0; u < 3; u++) stim.channel_column(first, slot_a, 0, u, 8'sd4, u == 0, u == 2);
    stim.push_chan(raw[HalfAnt-1:0], 1'b0, 60, 8'sd6, 1'b0);
    wait_items(slot_a);
    wait_drained();
    wait_cycles(2);
    abort_start(2'b11, 1'b1);
    stim.push_rx(raw[MAX_ANT-1:HalfAnt], 1'b0, 60, '0, 1'b1);
    for (int c = 0; c < 4; c++) void'(stim.rx_vector(first, slot_a, 1, c, 1'b0, c == 3));
    stim.push_chan(raw[MAX_ANT-1:HalfAnt], 1'b0, 60, '0, 1'b0);
    for (int u = 1; u < 3; u++) stim.channel_column(first, slot_a, 1, u, 8'sd6, 1'b0, u == 2);
    void'(stim.clean_uplink(second, slot_b));
    stim.clean_channel(second, slot_b);
    stim.forget(2'b11);
    wait_drained();
    check_aborted(slot_a, 1'b1, 0, 0);
    check(stats[slot_b] == '0,
          "statistics counted for an aborted job none of whose beats was taken");
    abort_end(2'b11);
    stim.stray_rx(60, 3);
    stim.stray_chan(61, 4);
    third = stimulus::make_job(62, MODE_MMSE, 2, ANT_64, 3, 1, 2, 160, 0);
    load(third, slot_c);
    saturations = stim.clean_uplink(third, slot_c);
    stim.clean_channel(third, slot_c);
    finish(slot_c, saturations, 0, 0);

    // Abort of one downlink job with a layer-symbol beat offered and not taken, the other slot
    // empty
    first = stimulus::make_job(63, MODE_DOWNLINK, 4, ANT_16, 2, 1, 2, 170, 0);
    load(first, slot_a);
    stim.clean_channel(first, slot_a);
    raw = stim.random_vector();
    stim.push_sym(layer_vec_t'(raw), 1'b1, 63, 1'b0);
    stim.expect_sym(first, slot_a, 0, 0, layer_vec_t'(raw));
    wait_items(slot_a);
    ready_percent = 0;
    stim.push_sym(layer_vec_t'(stim.random_vector()), 1'b0, 63, 1'b1);
    wait (stim.sym_beats.size() == 0 && sym.tvalid && re_valid);
    wait_cycles(3);
    abort_start(2'(1 << slot_a), 1'b1);
    wait_cycles(3);
    check(!sym.tvalid, "offered layer-symbol beat of an aborted job not dropped");
    ready_percent = 70;
    for (int c = 0; c < 2; c++) stim.push_sym(layer_vec_t'(stim.random_vector()), 1'b0, 63, c == 1);
    wait_drained();
    check_aborted(slot_a, 1'b1, 0, 0);
    abort_end(2'(1 << slot_a));
    third = stimulus::make_job(64, MODE_MMSE, 1, ANT_16, 4, 1, 1, 175, -2);
    load(third, slot_c);
    saturations = stim.clean_uplink(third, slot_c);
    stim.clean_channel(third, slot_c);
    finish(slot_c, saturations, 0, 0);

    // Abort while the next job's first beat is held and the current job is completed with
    // zeros: the held beat belongs to an aborted job and is dropped
    first  = stimulus::make_job(67, MODE_MMSE, 2, ANT_64, 2, 1, 1, 190, 0);
    second = stimulus::make_job(68, MODE_MMSE, 2, ANT_64, 1, 1, 1, 200, 0);
    load(first, slot_a);
    load(second, slot_b);
    stim.clean_channel(first, slot_a);
    wait_items(slot_a);
    ready_percent = 0;
    raw = stim.random_vector();
    stim.push_rx(raw[HalfAnt-1:0], 1'b0, 67, '0, 1'b0);
    stim.push_rx(raw[MAX_ANT-1:HalfAnt], 1'b0, 67, '0, 1'b0);
    stim.push_rx(raw[HalfAnt-1:0], 1'b1, 68, '0, 1'b0);
    wait (stim.rx_beats.size() == 0 && !rx.tvalid && re_valid);
    wait_cycles(3);
    abort_start(2'b11, 1'b1);
    ready_percent = 70;
    stim.push_rx(raw[MAX_ANT-1:HalfAnt], 1'b0, 68, '0, 1'b1);
    stim.clean_channel(second, slot_b);
    stim.forget(2'b11);
    wait_drained();
    check_aborted(slot_a, 1'b1, 0, 1);
    check(stats[slot_b] == '0, "statistics counted for the job whose held beat was dropped");
    abort_end(2'b11);
    third = stimulus::make_job(69, MODE_DOWNLINK, 2, ANT_32, 2, 2, 1, 205, 0);
    load(third, slot_c);
    stim.clean_downlink(third, slot_c);
    stim.clean_channel(third, slot_c);
    finish(slot_c, 0, 0, 0);

    // The first beat of a job not yet accepted, held when it cut the current job's last RE,
    // stays held over the abort of the current job, and the job is taken exactly once it is
    // loaded. The cut job counts the cut RE and one tag error. Beats of the aborted job dropped
    // meanwhile leave the held beat's exponent alone.
    first = stimulus::make_job(70, MODE_MMSE, 2, ANT_32, 2, 1, 1, 210, 0);
    load(first, slot_a);
    stim.clean_channel(first, slot_a);
    void'(stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0));
    raw = stim.random_vector();
    exponent = stim.random_exponent('0);
    stim.push_rx(raw[HalfAnt-1:0], 1'b0, 70, exponent, 1'b0);
    raw[MAX_ANT-1:HalfAnt] = '0;
    void'(stim.expect_rx(first, slot_a, 0, 1, raw, exponent));
    raw_next = stim.random_vector();
    exponent_next = stim.random_exponent('0);
    stim.push_rx(raw_next[HalfAnt-1:0], 1'b1, 71, exponent_next, 1'b0);
    wait_items(slot_a);
    wait_drained();
    wait_cycles(3);
    clear_start_counts();
    held_start_cycle = start_cycle[0];
    abort_start(2'(1 << slot_a), 1'b0);
    stim.stray_rx(70, 4);
    stim.stray_chan(70, 3);
    wait_drained();
    check_aborted(slot_a, 1'b1, 1, 1);
    abort_end(2'(1 << slot_a));
    wait_cycles(2);
    check(!rx_tready, "received-vector stream ready while a start beat is held");
    second = stimulus::make_job(71, MODE_MMSE, 2, ANT_64, 1, 1, 1, 220, 0);
    load(second, slot_b);
    check(slot_b != slot_a, "job after the abort not loaded into the next slot");
    stim.push_rx(raw_next[MAX_ANT-1:HalfAnt], 1'b0, 71, '0, 1'b1);
    saturations = stim.expect_rx(second, slot_b, 0, 0, raw_next, exponent_next);
    stim.clean_channel(second, slot_b);
    finish(slot_b, saturations, 0, 0);
    check(
        first_count[0] == 1 && first_slot_seen[0] == slot_b &&
          first_start_cycle[0] == held_start_cycle,
        $sformatf(
        "held start beat of cycle %0d: %0d first beats, slot %0d, start beat of cycle %0d",
        held_start_cycle,
        first_count[0],
        first_slot_seen[0],
        first_start_cycle[0]
        ));

    // Beats of an aborted job sent without a gap through the end of the abort. The beat offered
    // in the cycle the abort ends is dropped in the next cycle as a beat of a cancelled tag,
    // although no job is loaded, and is not counted.
    gap_percent = 0;
    first = stimulus::make_job(80, MODE_MMSE, 2, ANT_64, 2, 1, 2, 230, 0);
    load(first, slot_a);
    stim.clean_channel(first, slot_a);
    void'(stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0));
    wait_items(slot_a);
    wait_drained();
    abort_start(2'(1 << slot_a), 1'b1);
    for (int b = 0; b < 60; b++) begin
      stim.push_rx({32{stim.next_random()}}, 1'b0, 80, 8'sd9, b % 2 == 1);
    end
    check_aborted(slot_a, 1'b1, 0, 0);
    abort_end(2'(1 << slot_a), 1'b1);
    repeat (2) @(negedge clk);
    check(!rx.tvalid && stats[0] == '0 && stats[1] == '0,
          "beat of an aborted job left waiting or counted after the abort with no job loaded");
    second = stimulus::make_job(81, MODE_MMSE, 2, ANT_32, 2, 1, 1, 240, 1);
    load(second, slot_b);
    saturations = stim.clean_uplink(second, slot_b);
    stim.clean_channel(second, slot_b);
    finish(slot_b, saturations, 0, 0);
    gap_percent = 25;

    // As above, behind the held first beat of a job not yet accepted, with start beats of the
    // aborted job that carry another exponent. They are dropped as they arrive, start flag and
    // all, although no job is loaded, and the held beat keeps its exponent. Once its job is
    // loaded, the job takes the held beat and its own second beat.
    gap_percent = 0;
    first = stimulus::make_job(82, MODE_MMSE, 2, ANT_32, 2, 1, 1, 250, 0);
    load(first, slot_a);
    stim.clean_channel(first, slot_a);
    void'(stim.rx_vector(first, slot_a, 0, 0, 1'b1, 1'b0));
    raw = stim.random_vector();
    exponent = stim.random_exponent('0);
    stim.push_rx(raw[HalfAnt-1:0], 1'b0, 82, exponent, 1'b0);
    raw[MAX_ANT-1:HalfAnt] = '0;
    void'(stim.expect_rx(first, slot_a, 0, 1, raw, exponent));
    raw_next = stim.random_vector();
    exponent_next = -8'sd3;
    stim.push_rx(raw_next[HalfAnt-1:0], 1'b1, 83, exponent_next, 1'b0);
    wait_items(slot_a);
    wait_drained();
    wait_cycles(3);
    abort_start(2'(1 << slot_a), 1'b0);
    for (int b = 0; b < 60; b++) stim.push_rx({32{stim.next_random()}}, 1'b1, 82, 8'sd12, 1'b0);
    check_aborted(slot_a, 1'b1, 1, 1);
    abort_end(2'(1 << slot_a), 1'b1);
    repeat (2) @(negedge clk);
    check(!rx.tvalid && !rx_tready && stats[0] == '0 && stats[1] == '0,
          "start beat of an aborted job left waiting or counted after the abort with no job");
    second = stimulus::make_job(83, MODE_MMSE, 2, ANT_64, 1, 1, 1, 260, 0);
    load(second, slot_b);
    saturations = stim.expect_rx(second, slot_b, 0, 0, raw_next, exponent_next);
    stim.push_rx(raw_next[MAX_ANT-1:HalfAnt], 1'b0, 83, 8'sd12, 1'b1);
    stim.clean_channel(second, slot_b);
    finish(slot_b, saturations, 0, 0);
    gap_percent = 25;
    third = stimulus::make_job(84, MODE_MMSE, 1, ANT_16, 2, 1, 1, 270, 0);
    load(third, slot_c);
    saturations = stim.clean_uplink(third, slot_c);
    stim.clean_channel(third, slot_c);
    finish(slot_c, saturations, 0, 0);

    foreach (StreamCases[i]) run_case(StreamCases[i]);
    foreach (TimeoutCases[i]) run_case(TimeoutCases[i]);
    report();
  end

  task automatic report();
    wait_cycles(10);
    check(stim.expected_res.size() == 0 && stim.expected_cols.size() == 0, "items left over");
    check(stim.rx_beats.size() == 0 && stim.chan_beats.size() == 0 && stim.sym_beats.size() == 0,
          "beats never taken");
    $display("ingress: %0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "ingress: test failed");
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      start_open <= '{0, 0, 0};
    end else begin
      for (int stream = 0; stream < 3; stream++) begin
        if (first_beat[stream]) begin
          check(start_open[stream], $sformatf("stream %0d: first beat without a start beat", stream
                ));
          check(!start_beat[stream], $sformatf("stream %0d: start and first beat together", stream
                ));
          first_count[stream] <= first_count[stream] + 1;
          first_slot_seen[stream] <= int'(first_slot[stream]);
          first_start_cycle[stream] <= start_cycle[stream];
          start_open[stream] <= 1'b0;
        end
        if (start_beat[stream]) begin
          start_count[stream] <= start_count[stream] + 1;
          start_cycle[stream] <= longint'(cycle);
          start_open[stream]  <= 1'b1;
        end
      end
    end
  end

  task automatic clear_start_counts();
    @(negedge clk);
    start_count = '{0, 0, 0};
    first_count = '{0, 0, 0};
  endtask

  // First beat taken on any stream and the start of the watched job
  always @(posedge clk) begin
    if (rst_n && first_take_cycle < 0 &&
        ((rx.tvalid && rx_tready) || (chan.tvalid && chan_tready) || (sym.tvalid && sym_tready))) begin
      first_take_cycle <= longint'(cycle);
    end
    if (rst_n && started_cycle < 0 && stats[watch_slot].started) started_cycle <= longint'(cycle);
  end

  // Received-stream beats of the full-rate job, and the cycles of its first and last
  always @(posedge clk) begin
    if (rst_n && full_rate_slot >= 0 && job_slots[full_rate_slot].valid &&
        job_slots[full_rate_slot].tag == 8'd35 && rx.tvalid && rx_tready) begin
      if (full_rate_beats == 0) full_rate_first <= int'(cycle);
      full_rate_last  <= int'(cycle);
      full_rate_beats <= full_rate_beats + 1;
    end
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ingress: watchdog expired after %0d cycles", WatchdogCycles);
    $display("FAIL");
    $fatal(1, "ingress: watchdog");
  end

endmodule
