// Transaction-level reference model of ldg_top
package ldg_model_pkg;
  import ldg_pkg::*;
  import ldg_arith_pkg::*;

  // Model functions read only the fields of the wide package structs that they need.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int STREAM_RX = 0;
  localparam int STREAM_CHAN = 1;
  localparam int STREAM_SYM = 2;
  localparam int NUM_STREAMS = 3;

  // Input beat as a source sends it; narrow beats use the low 512 bits
  typedef struct {
    logic [WIDE_W-1:0] data;
    in_user_t user;
    logic last;
  } in_beat_t;

  // Expected output beat; LLR beats use the low 512 bits
  typedef struct {
    logic [WIDE_W-1:0] data;
    logic [NARROW_W/8-1:0] keep;
    out_user_t user;
    logic last;
    int job;
    int re;
    bit re_last;
  } out_beat_t;

  // What became of one input beat: job and item it was taken for, or -1 when dropped
  typedef struct {
    int job;
    int item;
    bit item_last;
  } beat_use_t;

  // One assembled input item (RE, column or symbol vector)
  typedef struct {
    logic [2*WIDE_W-1:0] data;
    int exponent;
  } item_t;

  typedef struct {
    int index;
    desc_t desc;
    bit read_error;
    err_e check;
    job_t job;
  } job_entry_t;

  // ---------------------------------------------------------------------------
  // Descriptor check and job parameters
  // ---------------------------------------------------------------------------

  function automatic err_e check_descriptor(desc_t desc, int unsigned split,
                                            int unsigned num_bundles, int unsigned max_antennas);
    int unsigned first;
    int unsigned last;
    bit downlink;
    first = int'(desc.first_bundle);
    last = first + int'(desc.bundle_count);
    downlink = desc.mode == 2'd2;
    if (desc.mode == 2'd3) return ERR_MODE;
    if (desc.layers < 1 || desc.layers > 16) return ERR_LAYERS;
    if (desc.iterations < 1 || desc.iterations > 8) return ERR_ITERATIONS;
    if (!(desc.antennas inside {8'd16, 8'd32, 8'd64})) return ERR_ANTENNAS;
    if (int'(desc.antennas) > max_antennas) return ERR_ANTENNAS;
    if (desc.bundle_size < 1 || desc.bundle_size > 12) return ERR_BUNDLE_SIZE;
    if (desc.symbols < 1 || desc.symbols > 16) return ERR_SYMBOLS;
    if (desc.bundle_count < 1 || desc.bundle_count > 288) return ERR_BUNDLE_RANGE;
    // SPLIT may be written above the build's bundle count, and the uplink part still ends there
    if (!downlink && (last > split || last > num_bundles)) return ERR_BUNDLE_RANGE;
    if (downlink && (first < split || last > num_bundles)) return ERR_BUNDLE_RANGE;
    if (desc.mode != 2'd1 && desc.reg_mant == 16'd0) return ERR_REGULARIZER;
    if (downlink && desc.out_symbols) return ERR_OUTPUT;
    return ERR_NONE;
  endfunction

  function automatic job_t job_of(desc_t desc, int index, bit_order_table_t bit_order);
    job_t job;
    job = '0;
    job.valid = 1'b1;
    job.tag = TAG_W'(index);
    job.index = 16'(index);
    job.mode = mode_e'(desc.mode);
    job.out_symbols = desc.out_symbols;
    job.layers = LAYER_CNT_W'(desc.layers);
    job.iterations = ITER_CNT_W'(desc.iterations);
    case (desc.antennas)
      8'd16:   job.antennas = ANT_16;
      8'd32:   job.antennas = ANT_32;
      default: job.antennas = ANT_64;
    endcase
    job.bundle_size = 4'(desc.bundle_size);
    job.symbols = 5'(desc.symbols);
    job.first_bundle = BUNDLE_W'(desc.first_bundle);
    job.bundle_count = BUNDLE_CNT_W'(desc.bundle_count);
    job.subcarriers = SUBC_W'(int'(desc.bundle_size) * int'(desc.bundle_count));
    job.re_count = int'(desc.symbols) * int'(desc.bundle_size) * int'(desc.bundle_count);
    job.e_ref = desc.e_ref;
    job.reg_mant = desc.reg_mant;
    job.reg_exp = desc.reg_exp;
    job.inv_reg_mant = desc.inv_reg_mant;
    job.inv_reg_exp = desc.inv_reg_exp;
    job.inv_re_count = desc.inv_re_count;
    for (int u = 0; u < MAX_LAYERS; u++) begin
      job.modulation[u] = desc.modulation[2*u+:2];
      job.llr_scale[u]  = desc.llr_scale[u];
    end
    job.amp_target = desc.amp_target;
    job.bit_order  = bit_order;
    return job;
  endfunction

  function automatic longint unsigned saturate_count(longint unsigned count, int width);
    longint unsigned top;
    top = (longint'(1) << width) - 1;
    return (count > top) ? top : count;
  endfunction

  // ---------------------------------------------------------------------------
  // Model of one run of the block between resets or aborts
  // ---------------------------------------------------------------------------

  /* verilator lint_off DECLFILENAME */
  class ldg_model;
    int unsigned split = 144;
    int unsigned num_bundles = 288;
    int unsigned max_antennas = 64;
    bit_order_table_t bit_order;
    bit cancelled[256];

    job_entry_t jobs[$];
    in_beat_t beats[NUM_STREAMS][$];

    // Results
    out_beat_t llr[$];
    out_beat_t pre[$];
    record_t records[$];
    int record_job[$];
    beat_use_t uses[NUM_STREAMS][$];
    int accepted[$];  // positions in jobs[] of accepted jobs

    // A run cut short by an abort: the beats each stream had taken by the abort's edge, or -1
    // for the whole stream, and whether the next beat was on offer at that edge. The upper run
    // takes the counts that the interface specification leaves open at their largest.
    int stream_end[NUM_STREAMS] = '{-1, -1, -1};
    bit end_offered[NUM_STREAMS] = '{1'b0, 1'b0, 1'b0};
    bit upper = 1'b0;

    // Input timeouts: the stream's current job loses its input at the timeout before the beat at
    // each position (a position may be the stream's length). The case places them where the job
    // takes no beat for longer than INPUT_TIMEOUT with TREADY high, whether the port is idle or
    // drops beats of a cancelled tag.
    int timeouts[NUM_STREAMS][$];
    string unused_timeouts[$];
    // The run is aborted, so a stream may end inside a job. The rest of that job is zero-filled
    // here, which only widens the bounds of its aborted record.
    bit open_end = 1'b0;
    protected bit cancelled_before[256];

    // Beats that reach their port while their tag is cancelled on that stream, marked by the
    // case, because the model has no time. Such a beat of an ended job is dropped uncounted even
    // when a later job of this run takes the tag back.
    bit ended[NUM_STREAMS][$];
    // Beats of a timed-out job's tag that come after the timeout, left unmarked by the case, where
    // the model would count or take them
    string unmarked_ended[$];

    // Per job ingress results
    protected item_t items[NUM_STREAMS][$];
    protected int item_base[NUM_STREAMS][$];
    protected int item_end[NUM_STREAMS][$];
    protected int framing_errors[$];
    protected int tag_errors[$];
    protected bit tag_flag[$];
    protected bit timed_out[$];

    // Statistics after each RE of a job in output order, for records cut short by an abort.
    // Entry prefix_base[j] + n holds the sums over the job's first n REs.
    protected int prefix_base[$];
    protected longint unsigned input_sat_prefix[$];
    protected longint unsigned output_sat_prefix[$];
    protected longint unsigned sinr_prefix[$][MAX_LAYERS];

    function new();
      bit_order = reset_bit_order();
      for (int tag = 0; tag < 256; tag++) cancelled[tag] = 1'b0;
    endfunction

    function void add_descriptor(int index, desc_t desc, bit read_error);
      job_entry_t entry;
      entry.index = index;
      entry.desc = desc;
      entry.read_error = read_error;
      entry.check = read_error ? ERR_AXI_READ :
          check_descriptor(desc, split, num_bundles, max_antennas);
      entry.job = job_of(desc, index, bit_order);
      jobs.push_back(entry);
    endfunction

    function void add_beat(int stream, in_beat_t beat);
      beats[stream].push_back(beat);
      ended[stream].push_back(1'b0);
    endfunction

    function void note_unmarked(int stream, int position);
      unmarked_ended.push_back($sformatf(
                               "stream %0d beat %0d has the tag of a job that the timeout ended and is not marked as ended",
                               stream,
                               position
                               ));
    endfunction

    function bit is_cancelled(int stream, int position);
      if (position < ended[stream].size() && ended[stream][position]) return 1'b1;
      return cancelled[beats[stream][position].user.tag];
    endfunction

    function bit is_accepted(int j);
      return jobs[j].check == ERR_NONE;
    endfunction

    function bit uses_stream(int j, int stream);
      if (stream == STREAM_CHAN) return 1'b1;
      if (stream == STREAM_RX) return jobs[j].job.mode != MODE_DOWNLINK;
      return jobs[j].job.mode == MODE_DOWNLINK;
    endfunction

    // Beats per item, items per packet and packets of a job on a stream
    function void framing_of(int j, int stream, output int item_beats, output int packet_items,
                             output int packets);
      job_t job;
      job = jobs[j].job;
      case (stream)
        STREAM_CHAN: begin
          item_beats = 2;
          packet_items = int'(job.layers);
          packets = int'(job.bundle_count);
        end
        STREAM_RX: begin
          item_beats = 2;
          packet_items = int'(job.subcarriers);
          packets = int'(job.symbols);
        end
        default: begin
          item_beats = 1;
          packet_items = int'(job.subcarriers);
          packets = int'(job.symbols);
        end
      endcase
    endfunction

    // Ingress framing of one stream: tag checks, TLAST padding and dropping. A run cut short by
    // an abort ends after the beats that the stream had taken (stream_end), and an item still
    // half assembled there is left out.
    function void take_stream(int stream);
      int order[$];
      int position;
      int limit;
      bit partial;
      bit on_offer;
      bit stopped;
      int item_beats;
      int packet_items;
      int packets;
      int j;
      int next_tag;
      bit found;
      int count;
      int k;
      int dropped;
      int rank;
      bit cut;
      bit run_open;
      bit timed;
      bit timed_tag[256];
      int pending[$];
      in_beat_t beat;
      beat_use_t use_entry;
      item_t item;
      item_t blank;

      blank.data = '0;
      blank.exponent = 0;
      foreach (accepted[n]) if (uses_stream(accepted[n], stream)) order.push_back(accepted[n]);
      uses[stream].delete();
      foreach (beats[stream][p]) begin
        use_entry.job = -1;
        use_entry.item = -1;
        use_entry.item_last = 1'b0;
        uses[stream].push_back(use_entry);
      end

      // With upper set, a start beat on offer but not yet taken where the run ends is looked at
      // as the beat that ends the job it falls in, and at nothing else
      partial = stream_end[stream] >= 0;
      limit = partial ? stream_end[stream] : beats[stream].size();
      on_offer = partial && upper && end_offered[stream] && limit < beats[stream].size() &&
          beats[stream][limit].user.sof;
      stopped = 1'b0;

      pending = timeouts[stream];
      pending.sort();
      position = 0;
      for (int tag = 0; tag < 256; tag++) timed_tag[tag] = 1'b0;
      foreach (order[n]) begin
        j = order[n];
        timed_tag[jobs[j].job.tag] = 1'b0;
        item_base[stream][j] = items[stream].size();
        framing_of(j, stream, item_beats, packet_items, packets);
        if (stopped && !partial) begin
          for (int i = 0; i < packets * packet_items; i++) items[stream].push_back(blank);
        end
        if (stopped) continue;
        // While a job waits for its first beat, only the next job in descriptor order can have
        // been accepted, so only its first beat completes the waiting job
        next_tag = -1;
        foreach (accepted[m]) if (accepted[m] == j) rank = m;
        if (rank + 1 < accepted.size() && uses_stream(accepted[rank+1], stream)) begin
          next_tag = int'(jobs[accepted[rank+1]].job.tag);
        end

        // Drop up to the job's first beat. A start beat held by the previous job's cut is the
        // first one looked at here.
        found = 1'b0;
        timed = 1'b0;
        forever begin
          if (pending.size() > 0 && pending[0] == position) begin
            void'(pending.pop_front());
            timed = 1'b1;
            break;
          end
          if (position >= limit) break;
          beat = beats[stream][position];

          // A beat of an ended job is dropped before any tag check
          if (position < ended[stream].size() && ended[stream][position]) begin
            position++;
            continue;
          end
          if (beat.user.sof && beat.user.tag == jobs[j].job.tag) begin
            found = 1'b1;
            break;
          end
          if (beat.user.sof && int'(beat.user.tag) == next_tag) break;

          // Only a dropped first beat of another job counts, unless that job was cancelled
          if (beat.user.sof && timed_tag[beat.user.tag]) note_unmarked(stream, position);
          if (beat.user.sof && !cancelled[beat.user.tag]) begin
            tag_errors[j]++;
            tag_flag[j] = 1'b1;
          end
          position++;
        end

        // The timeout ends a job that waits for its first beat with zero-filled items and no
        // tag error
        if (timed) begin
          timed_out[j] = 1'b1;
          timed_tag[jobs[j].job.tag] = 1'b1;
          for (int i = 0; i < packets * packet_items; i++) items[stream].push_back(blank);
          continue;
        end

        // A run cut short while the job waits leaves it waiting, unless the next job's first
        // beat is on offer in the upper run
        if (!found && partial && position >= limit) begin
          if (on_offer && int'(beats[stream][limit].user.tag) == next_tag) begin
            tag_flag[j] = 1'b1;
            tag_errors[j]++;
          end
          stopped = 1'b1;
          continue;
        end

        // A job completed with zero-filled items counts one tag error
        if (!found) begin
          tag_flag[j] = 1'b1;
          tag_errors[j]++;
          for (int i = 0; i < packets * packet_items; i++) items[stream].push_back(blank);
          continue;
        end

        // Packets of the job
        cut = 1'b0;
        for (int packet = 0; packet < packets && !cut && !stopped; packet++) begin
          k = 0;
          while (k < packet_items * item_beats) begin
            // The timeout ends the job as a start beat would, without the tag error
            if (pending.size() > 0 && pending[0] == position) begin
              void'(pending.pop_front());
              if (k % item_beats != 0) begin
                items[stream].push_back(item);
                framing_errors[j]++;
              end
              timed = 1'b1;
              cut = 1'b1;
              break;
            end
            if (position >= limit && !(on_offer && position == limit)) begin
              if (!partial && open_end) begin
                if (k % item_beats != 0) items[stream].push_back(item);
                while (items[stream].size() - item_base[stream][j] < packets * packet_items) begin
                  items[stream].push_back(blank);
                end
                stopped = 1'b1;
                break;
              end
              if (!partial) begin
                $error("model: stream %0d ends inside job %0d", stream, jobs[j].index);
                return;
              end
              stopped = 1'b1;
              break;
            end
            beat = beats[stream][position];

            // Any later start beat ends the job whatever its tag and is left for the next job's
            // wait. An item it cuts is padded.
            if (beat.user.sof && (packet != 0 || k != 0)) begin
              if (k % item_beats != 0) begin
                items[stream].push_back(item);
                framing_errors[j]++;
              end
              cut = 1'b1;
              break;
            end

            // A beat of a cancelled tag is never data
            if (is_cancelled(stream, position)) begin
              position++;
              continue;
            end
            if (timed_tag[beat.user.tag]) note_unmarked(stream, position);

            if (k % item_beats == 0) begin
              item = blank;
              if (stream == STREAM_RX || (stream == STREAM_CHAN && k == 0)) begin
                item.exponent = signed_exp(beat.user.exponent);
              end
            end
            item.data[(k%item_beats)*WIDE_W+:WIDE_W] = beat.data;
            uses[stream][position].job = j;
            uses[stream][position].item = items[stream].size() - item_base[stream][j];
            uses[stream][position].item_last = (k % item_beats == item_beats - 1) || beat.last;
            position++;

            // Early TLAST pads the item and the rest of the packet with zeros
            if (beat.last && k < packet_items * item_beats - 1) begin
              items[stream].push_back(item);
              count = packet_items - k / item_beats;
              framing_errors[j] += count - ((k % item_beats == item_beats - 1) ? 1 : 0);
              for (int i = k / item_beats + 1; i < packet_items; i++) begin
                items[stream].push_back(blank);
              end
              break;
            end
            if (k % item_beats == item_beats - 1) items[stream].push_back(item);

            // Missing TLAST on the job's last item counts once, and the beats after it are left
            // for the next job's wait, which drops them uncounted up to a first beat
            if (k == packet_items * item_beats - 1 && !beat.last && packet == packets - 1) begin
              framing_errors[j]++;
            end

            // Missing TLAST elsewhere drops beats up to the next TLAST or start beat. Beats of a
            // cancelled tag are dropped without being counted.
            if (k == packet_items * item_beats - 1 && !beat.last && packet < packets - 1) begin
              dropped = 0;
              run_open = 1'b1;
              while (position < limit || (on_offer && position == limit)) begin
                if (pending.size() > 0 && pending[0] == position) break;
                if (beats[stream][position].user.sof) begin
                  cut = 1'b1;
                  run_open = 1'b0;
                  break;
                end
                position++;
                if (is_cancelled(stream, position - 1)) continue;
                if (timed_tag[beats[stream][position-1].user.tag]) begin
                  note_unmarked(stream, position - 1);
                end
                dropped++;
                if (beats[stream][position-1].last) begin
                  run_open = 1'b0;
                  break;
                end
              end
              // A wide item of which only the first beat was dropped when the run is cut short
              // counts in the upper run only
              if (partial && run_open && !upper) framing_errors[j] += dropped / item_beats;
              else framing_errors[j] += (dropped + item_beats - 1) / item_beats;
            end
            k++;
          end
        end

        // A job cut by a start beat is completed with zeros and counts one tag error. In a run
        // cut short, a cut by the beat on offer ends the run, because no job has taken that beat.
        if (cut) begin
          if (timed) begin
            timed_out[j] = 1'b1;
            timed_tag[jobs[j].job.tag] = 1'b1;
          end else begin
            tag_flag[j] = 1'b1;
            tag_errors[j]++;
          end
          while (items[stream].size() - item_base[stream][j] < packets * packet_items) begin
            items[stream].push_back(blank);
          end
          if (partial && position >= limit) stopped = 1'b1;
        end
      end

      // A timeout that ends no job is a case placed wrongly
      if (!partial) begin
        foreach (pending[n]) begin
          unused_timeouts.push_back($sformatf(
                                    "timeout before beat %0d of stream %0d ends no job",
                                    pending[n],
                                    stream
                                    ));
        end
      end

      // Items of each job on the stream
      foreach (order[n]) begin
        item_end[stream][order[n]] = (n + 1 < order.size()) ? item_base[stream][order[n+1]] :
            items[stream].size();
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Output packing
    // ---------------------------------------------------------------------------

    function void emit_bytes(int j, int re, byte values[], bit packet_last, ref bit first_beat);
      out_beat_t beat;
      int beat_count;
      beat_count = (values.size() + 63) / 64;
      if (beat_count == 0) beat_count = 1;
      for (int n = 0; n < beat_count; n++) begin
        beat.data = '0;
        beat.keep = '0;
        for (int i = 0; i < 64; i++) begin
          if (64 * n + i < values.size()) begin
            beat.data[8*i+:8] = values[64*n+i];
            beat.keep[i] = 1'b1;
          end
        end
        beat.user = '0;
        beat.user.sof = first_beat;
        beat.user.tag = jobs[j].job.tag;
        beat.user.symbols = jobs[j].job.out_symbols;
        beat.last = packet_last && (n == beat_count - 1);
        beat.job = j;
        beat.re = re;
        beat.re_last = n == beat_count - 1;
        first_beat = 1'b0;
        llr.push_back(beat);
      end
    endfunction

    function void emit_precoded(int j, int re, column_t x, bit packet_last, ref bit first_beat);
      out_beat_t beat;
      logic [2*WIDE_W-1:0] bits;
      bits = x;
      for (int n = 0; n < 2; n++) begin
        beat.data = bits[n*WIDE_W+:WIDE_W];
        beat.keep = '0;
        beat.user = '0;
        beat.user.sof = first_beat;
        beat.user.tag = jobs[j].job.tag;
        beat.last = packet_last && n == 1;
        beat.job = j;
        beat.re = re;
        beat.re_last = n == 1;
        first_beat = 1'b0;
        pre.push_back(beat);
      end
    endfunction

    function item_t chan_item(int j, int i);
      return items[STREAM_CHAN][item_base[STREAM_CHAN][j]+i];
    endfunction

    // ---------------------------------------------------------------------------
    // One job from its assembled inputs
    // ---------------------------------------------------------------------------

    function void run_job(int j);
      job_t job;
      int layers;
      int antennas;
      int bundles;
      column_t raw[MAX_LAYERS];
      column_t normalized[];
      column_t bundle_cols[MAX_LAYERS];
      layer_table_t tables[];
      layer_table_t bundle_table;
      int e_h;
      int n;
      int zero_count;
      longint unsigned zero_total;
      longint unsigned input_sat;
      longint unsigned output_sat;
      longint unsigned sinr_acc[MAX_LAYERS];
      int sat_count;
      int bundle;
      int re;
      column_t y_a;
      layer_vec_t z;
      layer_vec_t symbols;
      layer_vec_t x_sym;
      demap_vec_t params;
      byte llrs[];
      byte packed_bytes[];
      res_vec_t t;
      int isqrt_mant;
      int isqrt_exp;
      bit zero;
      column_t x;
      bit first_beat;
      bit packet_last;
      item_t item;
      record_t rec;

      job = jobs[j].job;
      layers = int'(job.layers);
      antennas = antennas_of(job.antennas);
      bundles = int'(job.bundle_count);
      normalized = new[bundles * MAX_LAYERS];
      tables = new[bundles];
      zero_total = 0;
      input_sat = 0;
      output_sat = 0;
      for (int u = 0; u < MAX_LAYERS; u++) sinr_acc[u] = 0;
      prefix_base[j] = output_sat_prefix.size();
      push_prefix(input_sat, output_sat, sinr_acc);

      // Channel normalization and preprocessing per bundle
      for (int b = 0; b < bundles; b++) begin
        for (int u = 0; u < MAX_LAYERS; u++) begin
          raw[u] = (u < layers) ? column_t'(chan_item(j, b * layers + u).data) : '0;
        end
        e_h = chan_item(j, b * layers).exponent;
        n   = norm_shift(bundle_max(raw, layers, antennas));
        for (int u = 0; u < MAX_LAYERS; u++) begin
          bundle_cols[u] = (u < layers) ? normalize_column(raw[u], n, antennas) : '0;
          normalized[b*MAX_LAYERS+u] = bundle_cols[u];
        end
        preprocess_bundle(bundle_cols, job, e_h, n, bundle_table, zero_count);
        tables[b] = bundle_table;
        zero_total += longint'(zero_count);
      end

      // REs in stream order
      first_beat = 1'b1;
      for (int symbol = 0; symbol < int'(job.symbols); symbol++) begin
        for (int subcarrier = 0; subcarrier < int'(job.subcarriers); subcarrier++) begin
          re = symbol * int'(job.subcarriers) + subcarrier;
          bundle = subcarrier / int'(job.bundle_size);
          packet_last = subcarrier == int'(job.subcarriers) - 1;
          for (int u = 0; u < MAX_LAYERS; u++) bundle_cols[u] = normalized[bundle*MAX_LAYERS+u];
          bundle_table = tables[bundle];
          if (job.mode == MODE_DOWNLINK) begin
            symbols = layer_vec_t'(items[STREAM_SYM][item_base[STREAM_SYM][j]+re].data[NARROW_W-1:0]);
            precode_downlink(bundle_cols, bundle_table, symbols, job, t, isqrt_mant, isqrt_exp,
                             zero);
            precoder_output(t, isqrt_mant, isqrt_exp, zero, job, x, sat_count);
            output_sat += longint'(sat_count);
            emit_precoded(j, re, x, packet_last, first_beat);
          end else begin
            item = items[STREAM_RX][item_base[STREAM_RX][j]+re];
            align_rx(column_t'(item.data), item.exponent, job, y_a, sat_count);
            input_sat += longint'(sat_count);
            detect_uplink(bundle_cols, bundle_table, y_a, job, z);
            params = '0;
            for (int u = 0; u < layers; u++) params[u] = demap_param_of(bundle_table[u]);
            if (job.out_symbols) begin
              symbols_re(z, params, job, x_sym, sat_count);
              packed_bytes = new[8 * layers];
              for (int u = 0; u < layers; u++) begin
                packed_bytes[8*u+0] = x_sym[u].i[7:0];
                packed_bytes[8*u+1] = x_sym[u].i[15:8];
                packed_bytes[8*u+2] = x_sym[u].q[7:0];
                packed_bytes[8*u+3] = x_sym[u].q[15:8];
                packed_bytes[8*u+4] = params[u].rho_mant[7:0];
                packed_bytes[8*u+5] = params[u].rho_mant[15:8];
                packed_bytes[8*u+6] = params[u].rho_exp;
                packed_bytes[8*u+7] = {7'd0, params[u].zero};
              end
              emit_bytes(j, re, packed_bytes, packet_last, first_beat);
            end else begin
              demap_re(z, params, job, job.bit_order, llrs, sat_count);
              emit_bytes(j, re, llrs, packet_last, first_beat);
            end
            output_sat += longint'(sat_count);
            for (int u = 0; u < layers; u++) begin
              sinr_acc[u] = sinr_accumulate(sinr_acc[u], params[u], job.inv_re_count);
            end
          end
          push_prefix(input_sat, output_sat, sinr_acc);
        end
      end

      // Completion record
      rec = '0;
      rec.index = job.index;
      rec.tag = job.tag;
      rec.status = STATUS_OK;
      rec.re_count = job.re_count;
      rec.input_saturations = 32'(saturate_count(input_sat, 32));
      rec.output_saturations = 16'(saturate_count(output_sat, 16));
      rec.zero_columns = 16'(saturate_count(zero_total, 16));
      rec.framing_errors = 16'(saturate_count(longint'(framing_errors[j]), 16));
      rec.tag_errors = 16'(saturate_count(longint'(tag_errors[j]), 16));
      rec.flags[FLAG_FRAMING] = framing_errors[j] != 0;
      rec.flags[FLAG_TAG] = tag_flag[j];
      rec.flags[FLAG_INPUT_SAT] = input_sat != 0;
      rec.flags[FLAG_OUTPUT_SAT] = output_sat != 0;
      rec.flags[FLAG_ZERO_COLUMN] = zero_total != 0;
      rec.flags[FLAG_INPUT_TIMEOUT] = timed_out[j];
      if (job.mode != MODE_DOWNLINK) begin
        for (int u = 0; u < layers; u++) rec.sinr_mean[u] = sinr_mean(sinr_acc[u]);
      end
      records.push_back(rec);
      record_job.push_back(j);
    endfunction

    function void push_prefix(longint unsigned input_sat, longint unsigned output_sat,
                              longint unsigned sinr_acc[MAX_LAYERS]);
      input_sat_prefix.push_back(input_sat);
      output_sat_prefix.push_back(output_sat);
      sinr_prefix.push_back(sinr_acc);
    endfunction

    // Statistics of job j over its first n REs
    function record_t prefix_record(int j, int n, record_t base);
      record_t rec;
      int position;
      rec = base;
      position = prefix_base[j] + n;
      rec.input_saturations = 32'(saturate_count(input_sat_prefix[position], 32));
      rec.output_saturations = 16'(saturate_count(output_sat_prefix[position], 16));
      rec.sinr_mean = '0;
      if (jobs[j].job.mode != MODE_DOWNLINK) begin
        for (int u = 0; u < int'(jobs[j].job.layers); u++) begin
          rec.sinr_mean[u] = sinr_mean(sinr_prefix[position][u]);
        end
      end
      return rec;
    endfunction

    // Bounds of every count in the record of job j aborted after re_count complete REs. The
    // output side may have counted up to ABORT_OUTPUT_SLACK REs beyond re_count, and
    // preprocessing any of the job's zero columns. The input counts are those of the beats taken
    // by the abort's edge, from runs cut short there (taken_low and taken_high).
    function void abort_bounds(int j, int re_count, record_t taken_low, record_t taken_high,
                               output record_t low, output record_t high);
      record_t full;
      int total;
      int beyond;
      full   = records[record_position(j)];
      total  = int'(jobs[j].job.re_count);
      beyond = re_count + int'(ABORT_OUTPUT_SLACK);
      if (beyond > total) beyond = total;
      low = '0;
      low.index = full.index;
      low.tag = full.tag;
      low.status = STATUS_ABORTED;
      low.re_count = re_count;
      high = prefix_record(j, beyond, low);
      low = prefix_record(j, re_count, low);
      high.zero_columns = full.zero_columns;

      // Input counts
      low.input_saturations = taken_low.input_saturations;
      low.framing_errors = taken_low.framing_errors;
      low.tag_errors = taken_low.tag_errors;
      high.input_saturations = taken_high.input_saturations;
      high.framing_errors = taken_high.framing_errors;
      high.tag_errors = taken_high.tag_errors;
      high.flags = full.flags;
      high.flags[FLAG_FRAMING] = taken_high.flags[FLAG_FRAMING];
      high.flags[FLAG_TAG] = taken_high.flags[FLAG_TAG];
      high.flags[FLAG_INPUT_SAT] = taken_high.flags[FLAG_INPUT_SAT];
      high.flags[FLAG_INPUT_TIMEOUT] = taken_high.flags[FLAG_INPUT_TIMEOUT];
      low.flags[FLAG_INPUT_TIMEOUT] = taken_low.flags[FLAG_INPUT_TIMEOUT];
    endfunction

    function int record_position(int j);
      foreach (record_job[n]) if (record_job[n] == j) return n;
      return -1;
    endfunction

    // Accepted jobs, cancelled tags, and the items and ingress counts of every stream
    function void classify();
      int count;
      count = jobs.size();
      cancelled_before = cancelled;
      accepted = {};
      for (int s = 0; s < NUM_STREAMS; s++) begin
        items[s] = {};
        item_base[s] = {};
        item_end[s] = {};
        for (int j = 0; j < count; j++) begin
          item_base[s].push_back(0);
          item_end[s].push_back(0);
        end
      end
      framing_errors = {};
      tag_errors = {};
      tag_flag = {};
      timed_out = {};
      prefix_base = {};
      input_sat_prefix = {};
      output_sat_prefix = {};
      sinr_prefix = {};
      for (int j = 0; j < count; j++) begin
        prefix_base.push_back(0);
        framing_errors.push_back(0);
        tag_errors.push_back(0);
        tag_flag.push_back(1'b0);
        timed_out.push_back(1'b0);
      end

      // Rejected descriptors cancel their tags
      foreach (jobs[j]) begin
        if (is_accepted(j)) begin
          cancelled[jobs[j].job.tag] = 1'b0;
          accepted.push_back(j);
        end else begin
          cancelled[jobs[j].job.tag] = 1'b1;
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) take_stream(s);
    endfunction

    // Everything the block returns for the descriptors and beats given
    function void run();
      record_t rec;
      classify();
      foreach (jobs[j]) begin
        if (is_accepted(j)) begin
          run_job(j);
        end else begin
          rec = '0;
          rec.index = 16'(jobs[j].index);
          rec.tag = TAG_W'(jobs[j].index);
          rec.status = jobs[j].read_error ? STATUS_AXI_ERROR : STATUS_MALFORMED;
          rec.error_code = jobs[j].check;
          records.push_back(rec);
          record_job.push_back(j);
        end
      end
    endfunction

    // The same descriptors and beats classified as a run cut short by an abort, after the first
    // taken[s] beats of each stream. Only the ingress counts of the copy are meaningful.
    function ldg_model cut_short(int taken[NUM_STREAMS], bit offered[NUM_STREAMS],
                                 bit upper_counts);
      ldg_model part;
      part = new();
      part.split = split;
      part.num_bundles = num_bundles;
      part.max_antennas = max_antennas;
      part.bit_order = bit_order;
      part.cancelled = cancelled_before;
      part.jobs = jobs;
      part.beats = beats;
      part.ended = ended;
      part.timeouts = timeouts;
      part.open_end = open_end;
      part.stream_end = taken;
      part.end_offered = offered;
      part.upper = upper_counts;
      part.classify();
      return part;
    endfunction

    // Framing errors, tag errors and input saturations of job j from its assembled items, with
    // their flags. A received vector still half assembled is not an item, so it adds nothing.
    function record_t input_counts(int j);
      record_t rec;
      column_t aligned;
      int sat_count;
      longint unsigned saturations;
      rec = '0;
      saturations = 0;
      if (is_accepted(j) && uses_stream(j, STREAM_RX)) begin
        for (int i = item_base[STREAM_RX][j]; i < item_end[STREAM_RX][j]; i++) begin
          align_rx(column_t'(items[STREAM_RX][i].data), items[STREAM_RX][i].exponent, jobs[j].job,
                   aligned, sat_count);
          saturations += longint'(sat_count);
        end
      end
      rec.input_saturations = 32'(saturate_count(saturations, 32));
      rec.framing_errors = 16'(saturate_count(longint'(framing_errors[j]), 16));
      rec.tag_errors = 16'(saturate_count(longint'(tag_errors[j]), 16));
      rec.flags[FLAG_FRAMING] = framing_errors[j] != 0;
      rec.flags[FLAG_TAG] = tag_flag[j];
      rec.flags[FLAG_INPUT_SAT] = saturations != 0;
      rec.flags[FLAG_INPUT_TIMEOUT] = timed_out[j];
      return rec;
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
