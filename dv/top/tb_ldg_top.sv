// Top-level testbench of ldg_top, checked beat by beat against ldg_model_pkg
module tb_ldg_top;
  import ldg_pkg::*;
  import ldg_arith_pkg::*;
  import ldg_model_pkg::*;

`ifdef TB_GATES
  // Smallest whole block, which takes descriptors with B = 16 in bundles 0..31
  localparam ldg_cfg_t CFG = LDG_CFG_GATES;
`else
  localparam ldg_cfg_t CFG = LDG_CFG_DEFAULT;
`endif
  localparam logic [AXI_ADDR_W-1:0] DESC_BASE = 64'h0000_0001_0000_1000;
  localparam logic [AXI_ADDR_W-1:0] CPL_BASE = 64'h0000_0002_0000_0800;
  localparam int SPLIT_RESET = CFG.num_bundles / 2;
  localparam int MAX_REPORTS = 20;
  localparam int NUM_OUT_STREAMS = 2;
  // JOB_DONE follows a record's write response within this many cycles, and an APB read or write
  // of IRQ_STATUS may act up to two cycles either side of its access edge
  localparam longint JOB_DONE_CYCLES = 4;
  localparam longint APB_SLACK = 2;

  // Testbench code reads only the fields of the wide package structs that it checks, and the
  // case reader fills some variables through $fscanf, which lint does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */

  // One run between resets or aborts, as read from the case file
  class epoch_data;
    string kind;
    int trigger;
    // Port or register event that starts the epoch, its arguments and a delay in cycles
    string at_event = "out";
    int at_args[3];
    int at_delay = 0;
    int reset_after = -1;
    int desc_index[$];
    desc_t descs[$];
    in_beat_t beats[NUM_STREAMS][$];
    // Last beats of the previous epoch's streams that are still waiting at the ports when this
    // epoch starts, such as a first beat held over an abort and the beats behind it
    int carry[NUM_STREAMS] = '{0, 0, 0};
    // The carried beats, taken from the end of the previous epoch's model once its abort is done
    in_beat_t waiting[NUM_STREAMS][$];
    // Cycles from the epoch's start for which the LLR sink is held
    int llr_hold = 0;
    // Input timeouts the case expects, as beat positions of the epoch, and idle gaps before
    // beats. A gap is counted from the handshake of the beat before (reference -1) or from the
    // last beat of the epoch's n-th descriptor read (reference n).
    int timeouts[NUM_STREAMS][$];
    int pause_position[NUM_STREAMS][$];
    int pause_cycles[NUM_STREAMS][$];
    int pause_ref[NUM_STREAMS][$];
    // INPUT_TIMEOUT writes, each placed as a gap is and made in the order of the case file
    int write_stream[$];
    int write_position[$];
    int write_cycles[$];
    int write_ref[$];
    int write_value[$];
    // Beats of an aborted, rejected or timed-out job that reach the port while their tag is
    // cancelled, as runs of beat positions of the epoch, placed before the acceptance of any
    // later job with the same tag
    int ended_position[NUM_STREAMS][$];
    int ended_count[NUM_STREAMS][$];
    epoch_data previous;
  endclass

  // ---------------------------------------------------------------------------
  // Clock, reset and the block
  // ---------------------------------------------------------------------------

  logic   clk_i;
  logic   rst_ni;
  longint cycle;

  // Reset falls before the first clock edge, so it is applied asynchronously
  initial begin
    clk_i  = 1'b0;
    rst_ni = 1'b1;
    cycle  = 0;
    #0.5 rst_ni = 1'b0;
  end

  always #1.5 clk_i = ~clk_i;
  always @(posedge clk_i) cycle <= cycle + 1;

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  wide_in_t rx;
  wide_in_t chan;
  narrow_in_t sym;
  logic rx_tready;
  logic chan_tready;
  logic sym_tready;
  narrow_out_t llr;
  logic llr_tready;
  wide_out_t pre;
  logic pre_tready;
  logic irq;

  ldg_top #(
      .CFG(CFG)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .rx_i         (rx),
      .rx_tready_o  (rx_tready),
      .chan_i       (chan),
      .chan_tready_o(chan_tready),
      .sym_i        (sym),
      .sym_tready_o (sym_tready),
      .llr_o        (llr),
      .llr_tready_i (llr_tready),
      .pre_o        (pre),
      .pre_tready_i (pre_tready),
      .irq_o        (irq)
  );

  // Peers
  ldg_axis_source #(
      .stream_t(wide_in_t),
      .DATA_W  (WIDE_W),
      .SALT    (1)
  ) u_rx_source (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .stream_o(rx),
      .tready_i(rx_tready)
  );

  ldg_axis_source #(
      .stream_t(wide_in_t),
      .DATA_W  (WIDE_W),
      .SALT    (2)
  ) u_chan_source (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .stream_o(chan),
      .tready_i(chan_tready)
  );

  ldg_axis_source #(
      .stream_t(narrow_in_t),
      .DATA_W  (NARROW_W),
      .SALT    (3)
  ) u_sym_source (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .stream_o(sym),
      .tready_i(sym_tready)
  );

  ldg_axis_sink #(
      .SALT(4)
  ) u_llr_sink (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tready_o(llr_tready)
  );

  ldg_axis_sink #(
      .SALT(5)
  ) u_pre_sink (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tready_o(pre_tready)
  );

  ldg_apb_bfm u_apb (
      .clk_i(clk_i),
      .req_o(apb_req),
      .rsp_i(apb_rsp)
  );

  ldg_axi_mem #(
      .SALT(6)
  ) u_mem (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // ---------------------------------------------------------------------------
  // Case, knobs and failures
  // ---------------------------------------------------------------------------

  string case_name = "";
  int knobs[string];
  epoch_data epochs[$];
  bit have_bit_order = 1'b0;
  bit_order_table_t bit_order;
  int errors = 0;

  function automatic int knob(string name, int default_value);
    if (knobs.exists(name)) return knobs[name];
    return default_value;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR [cycle %0d] %s", cycle, message);
    $fflush();
    if (errors == MAX_REPORTS + 1) $display("further errors not shown");
  endfunction

  task automatic load_case(string path);
    int fd;
    int rc;
    string word;
    string name;
    string rest;
    int value;
    int index;
    int reference;
    int written;
    logic [8*DESC_BYTES-1:0] desc_bits;
    logic [31:0] words[8];
    int job;
    int sof;
    int tag;
    int exponent;
    int last;
    logic [WIDE_W-1:0] data;
    int stream;
    in_beat_t beat;
    epoch_data epoch;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open case file %s", path);
    epoch = null;
    forever begin
      rc = $fscanf(fd, "%s", word);
      if (rc != 1) $fatal(1, "case file %s ends without its end line", path);
      if (word == "end") break;
      case (word)
        "#": begin
          rc = $fgets(rest, fd);
          if (case_name == "") rc = $sscanf(rest, "%s", case_name);
        end
        "knob": begin
          rc = $fscanf(fd, "%s %d", name, value);
          if (rc != 2) $fatal(1, "bad knob line in %s", path);
          knobs[name] = value;
        end
        "bitorder": begin
          for (int w = 0; w < 8; w++) begin
            rc = $fscanf(fd, "%h", words[w]);
            if (rc != 1) $fatal(1, "bad bitorder line in %s", path);
          end
          for (int modulation = 0; modulation < 4; modulation++) begin
            for (int o = 0; o < 8; o++) begin
              bit_order[modulation][o] = bit_order_t'(words[2*modulation+o/4][8*(o%4)+:8]);
            end
          end
          have_bit_order = 1'b1;
        end
        "epoch": begin
          epoch = new();
          rc = $fscanf(fd, "%s %d", epoch.kind, epoch.trigger);
          if (rc != 2) $fatal(1, "bad epoch line in %s", path);
          epoch.at_args[0] = epoch.trigger;
          if (epochs.size() > 0) epoch.previous = epochs[epochs.size()-1];
          epochs.push_back(epoch);
        end
        // Event that starts the epoch instead of an output beat count: out, job_out, in,
        // cycle, record, desc, rx_stall, idle or beat, three arguments and a delay in cycles
        "at": begin
          rc = $fscanf(
              fd,
              "%s %d %d %d %d",
              name,
              epoch.at_args[0],
              epoch.at_args[1],
              epoch.at_args[2],
              epoch.at_delay
          );
          if (rc != 5 || epoch == null) $fatal(1, "bad at line in %s", path);
          if (!(name inside {"out", "job_out", "in", "cycle", "record", "desc", "rx_stall", "idle",
                             "beat"}))
            $fatal(1, "unknown event '%s' in %s", name, path);
          epoch.at_event = name;
        end
        "carry": begin
          rc = $fscanf(fd, "%s %d", name, value);
          if (rc != 2 || epoch == null || epochs.size() < 2)
            $fatal(1, "bad carry line in %s", path);
          stream = (name == "rx") ? STREAM_RX : (name == "chan") ? STREAM_CHAN : STREAM_SYM;
          epoch.carry[stream] = value;
        end
        "timeout": begin
          rc = $fscanf(fd, "%s %d", name, value);
          if (rc != 2 || epoch == null) $fatal(1, "bad timeout line in %s", path);
          stream = (name == "rx") ? STREAM_RX : (name == "chan") ? STREAM_CHAN : STREAM_SYM;
          epoch.timeouts[stream].push_back(value);
        end
        "pause": begin
          rc = $fscanf(fd, "%s %d %d %d", name, index, value, job);
          if (rc != 4 || epoch == null) $fatal(1, "bad pause line in %s", path);
          stream = (name == "rx") ? STREAM_RX : (name == "chan") ? STREAM_CHAN : STREAM_SYM;
          if (epoch.pause_position[stream].size() > 0 &&
              index <= epoch.pause_position[stream][epoch.pause_position[stream].size()-1])
            $fatal(1, "pauses of a stream out of order in %s", path);
          epoch.pause_position[stream].push_back(index);
          epoch.pause_cycles[stream].push_back(value);
          epoch.pause_ref[stream].push_back(job);
        end
        "ended": begin
          rc = $fscanf(fd, "%s %d %d", name, index, value);
          if (rc != 3 || epoch == null || value < 1) $fatal(1, "bad ended line in %s", path);
          stream = (name == "rx") ? STREAM_RX : (name == "chan") ? STREAM_CHAN : STREAM_SYM;
          epoch.ended_position[stream].push_back(index);
          epoch.ended_count[stream].push_back(value);
        end
        "timeout_write": begin
          rc = $fscanf(fd, "%s %d %d %d %d", name, index, value, reference, written);
          if (rc != 5 || epoch == null) $fatal(1, "bad timeout_write line in %s", path);
          stream = (name == "rx") ? STREAM_RX : (name == "chan") ? STREAM_CHAN : STREAM_SYM;
          epoch.write_stream.push_back(stream);
          epoch.write_position.push_back(index);
          epoch.write_cycles.push_back(value);
          epoch.write_ref.push_back(reference);
          epoch.write_value.push_back(written);
        end
        "reset_after": begin
          rc = $fscanf(fd, "%d", epoch.reset_after);
          if (rc != 1 || epoch == null) $fatal(1, "bad reset_after line in %s", path);
        end
        "llr_hold": begin
          rc = $fscanf(fd, "%d", value);
          if (rc != 1 || epoch == null) $fatal(1, "bad llr_hold line in %s", path);
          epoch.llr_hold = value;
        end
        "desc": begin
          rc = $fscanf(fd, "%d %h", index, desc_bits);
          if (rc != 2 || epoch == null) $fatal(1, "bad desc line in %s", path);
          epoch.desc_index.push_back(index);
          epoch.descs.push_back(desc_t'(desc_bits));
        end
        "rx", "chan", "sym": begin
          stream = (word == "rx") ? STREAM_RX : (word == "chan") ? STREAM_CHAN : STREAM_SYM;
          rc = $fscanf(fd, "%d %d %d %d %d %h", job, sof, tag, exponent, last, data);
          if (rc != 6 || epoch == null) $fatal(1, "bad %s beat in %s", word, path);
          beat.data = data;
          beat.user.sof = 1'(sof);
          beat.user.tag = TAG_W'(tag);
          beat.user.exponent = exp_t'(exponent);
          beat.last = 1'(last);
          epoch.beats[stream].push_back(beat);
        end
        default: $fatal(1, "unparsed word '%s' in %s", word, path);
      endcase
    end
    $fclose(fd);
    if (epochs.size() == 0) $fatal(1, "case file %s has no epoch", path);
    foreach (epochs[e]) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (epochs[e].carry[s] > 0 && (epochs[e].previous == null ||
            epochs[e].carry[s] > epochs[e].previous.beats[s].size()))
          $fatal(1, "epoch %0d of %s carries more beats than the epoch before sent", e, path);
        // A reset flushes the sources, so only an abort leaves beats waiting
        if (epochs[e].carry[s] > 0 && epochs[e].kind != "abort")
          $fatal(1, "epoch %0d of %s carries beats without following an abort", e, path);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Downlink residual invariant on the components that have not saturated
  // ---------------------------------------------------------------------------

  // The model counts a miss of the residual invariant in any component of t. A saturated
  // component no longer holds H v (arithmetic specification, Ranges), so the model's downlink
  // passes are replayed one at a time from its own items, and a component leaves the check for
  // the rest of its RE where the model's t differs from the unsaturated sum.
  class replayed_model extends ldg_model;
    // Misses over every component and over the unsaturated ones, counted as the model counts
    int all_misses = 0;
    int kept_misses = 0;
    int saturated_res = 0;
    int saturated_parts = 0;
    int saturated_outputs = 0;
    string problems[$];

    function void replay_downlink();
      job_t job;
      int layers;
      int re;
      int n;
      int zero_count;
      int isqrt_mant;
      int isqrt_exp;
      int sat_count;
      bit zero;
      column_t raw[MAX_LAYERS];
      column_t cols[MAX_LAYERS];
      layer_table_t tab;
      layer_vec_t s;
      res_vec_t t;
      layer_vec_t v;
      res_mask_t saturated;
      column_t x;
      column_t x_model[int];
      foreach (pre[p]) begin
        if (pre[p].re_last && p > 0) begin
          x_model[pre[p].job*65536+pre[p].re] = column_t'({pre[p].data, pre[p-1].data});
        end
      end
      foreach (jobs[j]) begin
        if (!is_accepted(j) || jobs[j].job.mode != MODE_DOWNLINK) continue;
        job = jobs[j].job;
        layers = int'(job.layers);
        for (int b = 0; b < int'(job.bundle_count); b++) begin
          for (int u = 0; u < MAX_LAYERS; u++) begin
            raw[u] = (u < layers) ? column_t'(chan_item(j, b * layers + u).data) : '0;
          end
          n = norm_shift(bundle_max(raw, layers, job_antennas(job)));
          for (int u = 0; u < MAX_LAYERS; u++) begin
            cols[u] = (u < layers) ? normalize_column(raw[u], n, job_antennas(job)) : '0;
          end
          preprocess_bundle(cols, job, chan_item(j, b * layers).exponent, n, tab, zero_count);
          for (int symbol = 0; symbol < int'(job.symbols); symbol++) begin
            for (int c = b * int'(job.bundle_size); c < (b + 1) * int'(job.bundle_size); c++) begin
              re = symbol * int'(job.subcarriers) + c;
              s  = layer_vec_t'(items[STREAM_SYM][item_base[STREAM_SYM][j]+re].data[NARROW_W-1:0]);
              replay_re(cols, tab, active_symbols(s, job), job, jobs[j].index, re, t, v, saturated);
              if (saturated != '0) begin
                saturated_res++;
                saturated_parts += $countones(saturated);
              end

              // The replay must reach the model's own output
              isqrt(2 * vector_norm(t, job_antennas(job)), isqrt_mant, isqrt_exp, zero);
              precoder_output(t, isqrt_mant, isqrt_exp, zero, job, x, sat_count);
              if (saturated != '0 && sat_count != 0) saturated_outputs++;
              if (!x_model.exists(j * 65536 + re) || x_model[j*65536+re] != x) begin
                problems.push_back($sformatf(
                                   "job %0d RE %0d: replayed precoder output differs from the model",
                                   jobs[j].index,
                                   re
                                   ));
              end
            end
          end
        end
      end
    endfunction

    function void replay_re(column_t cols[MAX_LAYERS], layer_table_t tab, layer_vec_t s, job_t job,
                            int index, int re, output res_vec_t t, output layer_vec_t v,
                            output res_mask_t saturated);
      res_vec_t t_before;
      layer_vec_t v_before;
      longint held_bad;
      longint sum_bad;
      int bad;
      int passes;
      t = '0;
      v = '0;
      saturated = '0;
      passes = 0;
      for (int k = 0; k < job_iterations(job); k++) begin
        for (int u = 0; u < job_layers(job); u++) begin
          t_before = t;
          v_before = v;
          iteration_pass(cols[u], u, tab[u], job, s, t, v);
          passes++;

          // Saturated components
          bad = mark_saturated(cols[u], u, t_before, v_before, t, v, job, saturated, held_bad,
                               sum_bad);
          if (bad >= 0) begin
            problems.push_back($sformatf(
                               "job %0d RE %0d pass %0d: model t[%0d] is %0d, the residual update gives %0d",
                               index,
                               re,
                               passes,
                               bad,
                               held_bad,
                               sum_bad
                               ));
          end

          if (!residual_within_bound(residual_error(cols, t, '0, v, job), passes)) all_misses++;
          if (!residual_within_bound(downlink_miss(cols, t, v, job, saturated), passes)) begin
            kept_misses++;
          end
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard state of the running epoch
  // ---------------------------------------------------------------------------

  replayed_model model;
  int llr_next = 0;
  int pre_next = 0;
  int rec_next = 0;
  bit aborting = 1'b0;
  longint abort_cycle = -1;
  bit abort_done = 1'b0;
  bit epoch_live = 1'b0;
  int source_base[NUM_STREAMS];

  // Downlink replays of every epoch
  int saturated_misses = 0;
  int saturated_res_total = 0;
  int saturated_parts_total = 0;
  int saturated_outputs_total = 0;
  longint downlink_output_saturations = 0;

  longint first_in[$];
  longint first_in_stream[$][NUM_STREAMS];
  longint last_out[$];
  longint re_in_cycle[int];
  longint last_progress;
  int outputs_seen = 0;
  int records_written = 0;
  int cpl_size = 64;
  int cpl_cons = 0;
  int desc_size = 16;
  int desc_prod = 0;
  int posted = 0;
  int posted_slots[$];

  // ERRORs expected from error records, one per record in record order. read_cycle is the last
  // beat of a rejected descriptor's read, or -1 when the record's write error is what halts the
  // ring. A rejection read again keeps the record number of its first record in rejection. An
  // ERROR that may have been raised just before a W1C write that cleared it is kept as
  // maybe_cleared until a later read tells. raised_errors keeps every one since reset for
  // ERROR_INFO, and moved_rejection is the last rejection software moved DESC_CONS past.
  typedef struct packed {
    int code;
    int index;
    bit rejected;
    longint read_cycle;
    int record;
    int rejection;
    bit maybe_cleared;
  } expected_error_t;
  expected_error_t pending_errors[$];
  expected_error_t raised_errors[$];
  int moved_rejection;
  bit cancelled_carry[256];

  // The last rejected descriptor's record, which a read of that descriptor after the record
  // repeats, and the software's last RESTART. Reads from repeat_read_limit on came after the
  // software moved DESC_CONS past the descriptor, so they are of a new descriptor in its ring
  // slot. rejection_repeats counts the repeated reads.
  bit repeat_armed;
  record_t repeat_record;
  int repeat_rejection;
  logic [AXI_ADDR_W-1:0] repeat_address;
  int repeat_read_mark;
  int repeat_read_limit;
  longint repeat_read_done;
  int rejection_repeats;
  longint restart_edge;

  // Descriptor reads by the cycle of their last beat since reset, and the first read of the
  // running epoch. Jobs of the epoch from first_deferred on had their descriptor read discarded
  // or not made by the abort, so they run in the next epoch.
  longint read_done[$];
  localparam longint DescCheckCycles = 3;
  int read_base = 0;
  int first_deferred = 1 << 30;
  int deferred_posted = 0;

  // Abort of the running epoch, seen at the ports. abort_edge is the cycle of the edge that ends
  // the first ABORT write's access phase.
  longint abort_edge;
  longint abort_done_cycle = -1;
  int records_before_abort = 0;
  int early_posted = 0;
  int abort_writes;
  bit offered_at_abort[NUM_OUT_STREAMS];
  int beats_after_abort[NUM_OUT_STREAMS];
  int closing_beats[NUM_OUT_STREAMS];
  int open_job[NUM_OUT_STREAMS];
  longint abort_wait_cycles;
  longint final_out_cycle[$];
  int res_out[$];
  int beats_out[$];
  bit closed_job[$];
  longint record_cycle[$];
  longint closed_cycle[$];

  // Source id of the beat waiting at each input port at the abort's edge, or -1
  int in_waiting_at_abort[NUM_STREAMS];

  // Abort placed against one input beat (event beat). The beat waits at its source until it is
  // released so that, taken at once, it is taken abort_beat_offset cycles from the abort's edge.
  int abort_beat_stream;
  int abort_beat_id;
  int abort_beat_offset;
  longint beat_release_cycle;

  // Records of aborted jobs, checked once the abort has ended, because a record written in the
  // cycle of the job's last beat must see that beat counted
  record_t aborted_records[$];
  int aborted_record_jobs[$];
  bit re_at_abort_edge;

  // Status-0 records of jobs complete at the abort that are still unwritten at ABORT_DONE, with
  // each job's first input and last output cycles. Record writes from number late_boundary on
  // belong to the next epoch.
  record_t late_records[$];
  longint late_first_in[$];
  longint late_last_out[$];
  string late_inputs[$];
  int write_addresses;
  int late_boundary;
  int write_error_halts;

  // Trigger of the next epoch
  epoch_data watched;
  longint trigger_cycle;
  int records_in_epoch;
  int reads_in_epoch;
  int rx_stall_run;
  int in_count[$][NUM_STREAMS];
  bit llr_hold_done = 1'b0;

  // Burst state on the AXI4 port
  bit read_open;
  bit ar_valid_before;
  int longest_rx_stall;
  bit write_open;

  // Per-RE latency, from the last input beat to the last output beat
  longint latencies[$];

  // Performance figures
  longint first_rx_cycle = -1;
  longint last_llr_cycle = -1;
  longint worst_latency = 0;
  int worst_latency_re = -1;

  longint last_chan_in[int];

  // Record write responses since reset and the last W1C clear of IRQ_STATUS.JOB_DONE, as edge
  // numbers, and the first dropped start-of-job beat of each tag in the epoch
  longint record_done_edges[$];
  longint job_done_clear_edge;
  longint dropped_sof_cycle[int];

  // Output beats as they left the block, for the accuracy reports
  int out_dump_fd = 0;

  // +input_log prints every input beat taken, descriptor read and record write
  bit input_log = 1'b0;

  // IRQ_STATUS.INPUT_TIMEOUT seen set in any read, because the W1C write of a handler clears it,
  // and whether a record with flag bit 5 has been written, after which every read must find the
  // bit set or have found it before
  bit timeout_irq_seen = 1'b0;
  bit timeout_record_seen = 1'b0;

  // Idle gaps placed by the case in the running epoch's streams, the next one of each stream
  epoch_data pause_epoch;
  int pause_next[NUM_STREAMS];
  longint pause_epoch_start;
  int timeout_write_next;

  function automatic int re_key(int job, int re);
    return (job << 16) | re;
  endfunction

  // Cycle in which each input beat was accepted, by source id, for beats carried into the next
  // epoch, and the id of each model job's last channel beat
  longint taken_cycle[NUM_STREAMS][int];
  int chan_last_id[int];
  bit channel_gate_live;
  bit channel_gate_hold;

  // Inputs: first accepted beat of every job and last beat of every RE
  function automatic void note_input(int stream, int id, longint when);
    int position;
    beat_use_t use_entry;
    last_progress = cycle;
    if (!epoch_live || model == null) return;
    position = id - source_base[stream];
    if (position < 0 || position >= model.uses[stream].size()) return;
    if (stream == STREAM_RX && first_rx_cycle < 0) first_rx_cycle = when;
    use_entry = model.uses[stream][position];
    if (use_entry.job < 0) begin
      if (model.beats[stream][position].user.sof && !dropped_sof_cycle.exists(
              int'(model.beats[stream][position].user.tag)
          ))
        dropped_sof_cycle[int'(model.beats[stream][position].user.tag)] = when;
      return;
    end
    in_count[use_entry.job][stream]++;
    if (watched != null && watched.at_event == "in" && trigger_cycle < 0 &&
        watched.at_args[0] == stream && watched.at_args[1] == model.jobs[use_entry.job].index &&
        watched.at_args[2] == in_count[use_entry.job][stream]) begin
      trigger_cycle = when;
    end
    if (first_in[use_entry.job] < 0) first_in[use_entry.job] = when;
    if (first_in_stream[use_entry.job][stream] < 0) first_in_stream[use_entry.job][stream] = when;
    if (stream == STREAM_CHAN) last_chan_in[use_entry.job] = when;
    if (stream != STREAM_CHAN && use_entry.item_last) begin
      re_in_cycle[re_key(use_entry.job, use_entry.item)] = when;
    end
  endfunction

  function automatic void take_input(int stream, int id);
    int position;
    taken_cycle[stream][id] = cycle;
    note_input(stream, id, cycle);
    if (!input_log || model == null) return;
    position = id - source_base[stream];
    if (position >= 0 && position < model.beats[stream].size()) begin
      $display("input %0d: stream %0d beat %0d sof %0d tag %0d last %0d, model job %0d item %0d",
               cycle, stream, position, model.beats[stream][position].user.sof,
               model.beats[stream][position].user.tag, model.beats[stream][position].last,
               model.uses[stream][position].job, model.uses[stream][position].item);
    end else begin
      $display("input %0d: stream %0d beat before the epoch (id %0d)", cycle, stream, id);
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (rx.tvalid && rx_tready) take_input(STREAM_RX, u_rx_source.current_id);
      if (chan.tvalid && chan_tready) take_input(STREAM_CHAN, u_chan_source.current_id);
      if (sym.tvalid && sym_tready) take_input(STREAM_SYM, u_sym_source.current_id);
    end
  end

  function automatic string out_beat_text(out_beat_t beat);
    int   subcarriers;
    job_t job;
    job = model.jobs[beat.job].job;
    subcarriers = int'(job.subcarriers);
    return $sformatf(
        "job %0d symbol %0d subcarrier %0d", job.index, beat.re / subcarriers, beat.re % subcarriers
    );
  endfunction

  function automatic bit after_abort();
    return abort_edge >= 0 && cycle > abort_edge;
  endfunction

  // A job is complete when its last output beat was accepted no later than the abort's edge
  function automatic bit stopped_by_abort(int j);
    return abort_edge >= 0 && model.is_accepted(j) && j < first_deferred &&
        !(final_out_cycle[j] >= 0 && final_out_cycle[j] <= abort_edge);
  endfunction

  // The beat that closes a packet cut short by the abort
  function automatic void check_closing_beat(
      bit wide, logic [WIDE_W-1:0] data, logic [NARROW_W/8-1:0] keep, out_user_t user, logic last);
    int    j;
    int    stream;
    string stream_name;
    stream = int'(wide);
    stream_name = wide ? "precoded" : "LLR";
    if (!after_abort()) begin
      fail($sformatf("%s beat with TUSER.aborted set and no abort written", stream_name));
      return;
    end
    closing_beats[stream]++;
    if (closing_beats[stream] > 1) fail($sformatf("second closing %s beat", stream_name));
    j = open_job[stream];
    if (j < 0) begin
      fail($sformatf("closing %s beat, tag %0d, with no packet open", stream_name, user.tag));
      return;
    end
    if (!last) fail($sformatf("closing %s beat without TLAST", stream_name));
    if (user.sof) fail($sformatf("closing %s beat with TUSER.sof set", stream_name));
    if (user.tag != model.jobs[j].job.tag) begin
      fail($sformatf(
           "closing %s beat tag %0d, expected %0d", stream_name, user.tag, model.jobs[j].job.tag));
    end
    if (user.symbols != model.jobs[j].job.out_symbols) begin
      fail($sformatf(
           "closing %s beat TUSER.symbols %0d, expected %0d",
           stream_name,
           user.symbols,
           model.jobs[j].job.out_symbols
           ));
    end
    if ((wide ? data : WIDE_W'(data[NARROW_W-1:0])) != '0)
      fail($sformatf("closing %s beat with TDATA not zero", stream_name));
    if (!wide && keep != '0) fail($sformatf("closing LLR beat with TKEEP %h", keep));
    if (record_cycle[j] >= 0 && record_cycle[j] < cycle) begin
      fail($sformatf("closing %s beat after the record of job %0d", stream_name, model.jobs[j].index
           ));
    end
    closed_job[j] = 1'b1;
    closed_cycle[j] = cycle;
    open_job[stream] = -1;
  endfunction

  // Outputs: every beat against the model
  function automatic void check_output(bit wide, logic [WIDE_W-1:0] data,
                                       logic [NARROW_W/8-1:0] keep, out_user_t user, logic last);
    out_beat_t expected;
    int width;
    int first_byte;
    string where;
    string stream_name;
    longint latency;
    last_progress = cycle;
    stream_name   = wide ? "precoded" : "LLR";
    outputs_seen++;
    if (model == null || !epoch_live) begin
      fail($sformatf("%s beat before any job", stream_name));
      return;
    end

    // A beat that closes a packet cut by an abort ends the aborted job on its stream
    if (user.aborted) begin
      check_closing_beat(wide, data, keep, user, last);
      if (wide) pre_next = model.pre.size();
      else llr_next = model.llr.size();
      return;
    end
    if (wide ? pre_next >= model.pre.size() : llr_next >= model.llr.size()) begin
      fail($sformatf(
           "unexpected %s beat, tag %0d sof %0d last %0d", stream_name, user.tag, user.sof, last));
      return;
    end
    if (wide) begin
      expected = model.pre[pre_next];
      pre_next++;
    end else begin
      expected = model.llr[llr_next];
      llr_next++;
    end
    where = out_beat_text(expected);
    width = wide ? WIDE_W : NARROW_W;

    // After the abort only the beat offered at its edge may still leave
    if (after_abort()) begin
      if (closed_job[expected.job] ||
          (record_cycle[expected.job] >= 0 && record_cycle[expected.job] < cycle)) begin
        fail($sformatf("%s beat of %s after its closing beat or record", stream_name, where));
      end else if (beats_after_abort[int'(wide)] > 0 || !offered_at_abort[int'(wide)]) begin
        fail($sformatf("%s beat of aborted %s first offered after the abort", stream_name, where));
      end
      beats_after_abort[int'(wide)]++;
    end
    if (!wide) data[WIDE_W-1:NARROW_W] = '0;
    if (data != expected.data) begin
      first_byte = -1;
      for (int b = 0; b < width / 8 && first_byte < 0; b++) begin
        if (data[8*b+:8] != expected.data[8*b+:8]) first_byte = b;
      end
      fail($sformatf(
           "%s data, %s: first differing byte %0d, expected %h seen %h",
           stream_name,
           where,
           first_byte,
           expected.data[8*first_byte+:8],
           data[8*first_byte+:8]
           ));
    end
    if (!wide && keep != expected.keep) begin
      fail($sformatf("%s TKEEP, %s: expected %h seen %h", stream_name, where, expected.keep, keep));
    end
    if (user != expected.user) begin
      fail($sformatf("%s TUSER, %s: expected %h seen %h", stream_name, where, expected.user, user));
    end
    if (last != expected.last) begin
      fail($sformatf("%s TLAST, %s: expected %0d seen %0d", stream_name, where, expected.last, last
           ));
    end

    if (out_dump_fd != 0) begin
      if (wide) begin
        $fdisplay(out_dump_fd, "pre seen %0d %0d %h", model.jobs[expected.job].job.index,
                  expected.re, data);
      end else begin
        $fdisplay(out_dump_fd, "llr seen %0d %0d %h %h", model.jobs[expected.job].job.index,
                  expected.re, keep, data[NARROW_W-1:0]);
      end
    end

    last_out[expected.job] = cycle;
    open_job[int'(wide)]   = last ? -1 : expected.job;
    beats_out[expected.job]++;
    if (expected.re_last) res_out[expected.job]++;
    if (expected.re_last && expected.re == int'(model.jobs[expected.job].job.re_count) - 1) begin
      final_out_cycle[expected.job] = cycle;
    end
    if (watched != null && watched.at_event == "job_out" && trigger_cycle < 0 &&
        watched.at_args[0] == model.jobs[expected.job].index &&
        watched.at_args[1] == beats_out[expected.job]) begin
      trigger_cycle = cycle;
    end
    if (!wide) last_llr_cycle = cycle;
    if (expected.re_last && re_in_cycle.exists(re_key(expected.job, expected.re))) begin
      latency = cycle - re_in_cycle[re_key(expected.job, expected.re)];
      latencies.push_back(latency);
      if (knob("latency_report", 0) != 0) begin
        $display("latency %s: %0d cycles", where, latency);
      end
      if (latency > worst_latency) begin
        worst_latency = latency;
        worst_latency_re = expected.re;
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (llr.tvalid && llr_tready)
        check_output(1'b0, WIDE_W'(llr.tdata), llr.tkeep, llr.tuser, llr.tlast);
      if (pre.tvalid && pre_tready) check_output(1'b1, pre.tdata, '0, pre.tuser, pre.tlast);
    end
  end

  function automatic void check_count(string field, longint seen, longint low, longint high,
                                      int index);
    if (low == high && seen != low) begin
      fail($sformatf("  aborted job %0d: %s %0d, expected %0d", index, field, seen, low));
    end else if (seen < low || seen > high) begin
      fail($sformatf("  aborted job %0d: %s %0d outside [%0d, %0d]", index, field, seen, low, high
           ));
    end
  endfunction

  function automatic bit taken_by_edge(int stream, int id);
    return taken_cycle[stream].exists(id) && taken_cycle[stream][id] <= abort_edge;
  endfunction

  // Beats of each stream of the epoch taken by the abort's edge, and whether the next one was on
  // offer at that edge
  function automatic void taken_by_abort(output int taken[NUM_STREAMS],
                                         output bit offered[NUM_STREAMS]);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      taken[s] = 0;
      while (taken[s] < model.beats[s].size() && taken_by_edge(s, source_base[s] + taken[s])) begin
        taken[s]++;
      end
      offered[s] = in_waiting_at_abort[s] >= 0 && in_waiting_at_abort[s] == source_base[s] + taken[s];
    end
  endfunction

  // Record of a job stopped by the abort. Its input counts are those of the model's stream
  // classification run on exactly the beats taken by the abort's edge (taken_low), and its output
  // counts lie within the model's bounds for the REs that left. The input counts are a range only
  // where the interface specification leaves them open (taken_high): a start beat on offer but
  // not taken at the edge may or may not have ended the job it falls in already, with its tag
  // error, the framing error and saturations of an item it cuts, and a wide item of which only
  // one beat was dropped after a missing TLAST may or may not have been counted.
  function automatic void check_aborted_record(record_t seen, int j, ldg_model taken_low,
                                               ldg_model taken_high);
    record_t low;
    record_t high;
    int index;
    index = model.jobs[j].index;
    model.abort_bounds(j, res_out[j], taken_low.input_counts(j), taken_high.input_counts(j), low,
                       high);
    foreach (re_in_cycle[key]) begin
      if ((key >> 16) == j && re_in_cycle[key] == abort_edge) re_at_abort_edge = 1'b1;
    end
    $display(
        "aborted job %0d: %0d REs left, framing %0d (%0d..%0d), tag %0d (%0d..%0d), input saturations %0d (%0d..%0d)",
        index, res_out[j], seen.framing_errors, low.framing_errors, high.framing_errors,
        seen.tag_errors, low.tag_errors, high.tag_errors, seen.input_saturations,
        low.input_saturations, high.input_saturations);
    if (seen.index != low.index || seen.tag != low.tag || seen.status != STATUS_ABORTED) begin
      fail($sformatf(
           "record index %0d tag %0d status %0d, expected aborted job %0d (tag %0d, status 3)",
           seen.index,
           seen.tag,
           seen.status,
           low.index,
           low.tag
           ));
    end
    if (seen.re_count != res_out[j]) begin
      fail($sformatf(
           "  aborted job %0d: re_count %0d, %0d REs left whole", index, seen.re_count, res_out[j]
           ));
    end
    if (seen.cycles != 0) fail($sformatf("  aborted job %0d: cycles %0d", index, seen.cycles));
    if (seen.error_code != 0)
      fail($sformatf("  aborted job %0d: error_code %0d", index, seen.error_code));
    check_count("input_saturations", longint'(seen.input_saturations),
                longint'(low.input_saturations), longint'(high.input_saturations), index);
    check_count("output_saturations", longint'(seen.output_saturations),
                longint'(low.output_saturations), longint'(high.output_saturations), index);
    check_count("zero_columns", longint'(seen.zero_columns), longint'(low.zero_columns),
                longint'(high.zero_columns), index);
    check_count("framing_errors", longint'(seen.framing_errors), longint'(low.framing_errors),
                longint'(high.framing_errors), index);
    check_count("tag_errors", longint'(seen.tag_errors), longint'(low.tag_errors),
                longint'(high.tag_errors), index);
    for (int u = 0; u < MAX_LAYERS; u++) begin
      check_count($sformatf("sinr_mean[%0d]", u), longint'(seen.sinr_mean[u]),
                  longint'(low.sinr_mean[u]), longint'(high.sinr_mean[u]), index);
    end
    if (seen.flags[FLAG_FRAMING] != (seen.framing_errors != 0) ||
        seen.flags[FLAG_TAG] != (seen.tag_errors != 0) ||
        seen.flags[FLAG_INPUT_SAT] != (seen.input_saturations != 0) ||
        seen.flags[FLAG_OUTPUT_SAT] != (seen.output_saturations != 0) ||
        seen.flags[FLAG_ZERO_COLUMN] != (seen.zero_columns != 0) ||
        seen.flags[FLAG_INPUT_TIMEOUT] != low.flags[FLAG_INPUT_TIMEOUT] ||
        (seen.flags & ~high.flags) != 0) begin
      fail($sformatf(
           "  aborted job %0d: flags %b do not match its counts (at most %b)",
           index,
           seen.flags,
           high.flags
           ));
    end
    if (seen.reserved_2 != 0 || seen.reserved_8 != 0 || seen.reserved_32 != 0)
      fail($sformatf("  aborted job %0d: reserved bytes not zero", index));
    if (closed_job[j] && closed_cycle[j] > record_cycle[j])
      fail($sformatf("  aborted job %0d: record written before its closing beat", index));
  endfunction

  // The held beat of an abort placed against a beat lies on the side of the abort's edge that the
  // case names, or the case missed its corner. At offset zero a beat must be taken at the edge,
  // or for a start beat, which may wait, be on offer there.
  function automatic void check_abort_beat();
    int position;
    longint taken;
    bit on_port;
    bit start;
    bit placed;
    if (abort_beat_id < 0) return;
    position = abort_beat_id - source_base[abort_beat_stream];
    taken = taken_cycle[abort_beat_stream].exists(abort_beat_id) ?
        taken_cycle[abort_beat_stream][abort_beat_id] : -1;
    on_port = in_waiting_at_abort[abort_beat_stream] == abort_beat_id;
    start = position >= 0 && position < model.beats[abort_beat_stream].size() &&
        model.beats[abort_beat_stream][position].user.sof;
    if (abort_beat_offset < 0) placed = taken >= 0 && taken < abort_edge;
    else if (abort_beat_offset == 0) placed = taken == abort_edge || (start && on_port);
    else placed = !on_port && !(taken >= 0 && taken <= abort_edge);
    $display("abort at cycle %0d against stream %0d beat %0d (offset %0d): %s%s", abort_edge,
             abort_beat_stream, position, abort_beat_offset,
             taken < 0 ? "not taken" : $sformatf("taken at cycle %0d", taken),
             on_port ? ", on offer at the edge" : "");
    if (!placed) begin
      fail($sformatf(
           "stream %0d beat %0d is not on the side of the abort's edge that the case needs (offset %0d)",
           abort_beat_stream,
           position,
           abort_beat_offset
           ));
    end
    abort_beat_id = -1;
  endfunction

  function automatic void check_aborted_records();
    int taken[NUM_STREAMS];
    bit offered[NUM_STREAMS];
    ldg_model taken_low;
    ldg_model taken_high;
    re_at_abort_edge = 1'b0;
    check_abort_beat();
    if (aborted_records.size() > 0) begin
      taken_by_abort(taken, offered);
      $display("abort: %0d rx, %0d channel and %0d symbol beats of the epoch taken by its edge, %s",
               taken[STREAM_RX], taken[STREAM_CHAN], taken[STREAM_SYM],
               $sformatf("next beat on offer %0d/%0d/%0d", offered[STREAM_RX],
                         offered[STREAM_CHAN], offered[STREAM_SYM]));
      taken_low  = model.cut_short(taken, offered, 1'b0);
      taken_high = model.cut_short(taken, offered, 1'b1);
    end
    foreach (aborted_records[n]) begin
      check_aborted_record(aborted_records[n], aborted_record_jobs[n], taken_low, taken_high);
    end
    if (knob("expect_re_at_abort", 0) != 0 && !re_at_abort_edge) begin
      fail("no RE of an aborted job was taken at the abort's edge, as the case requires");
    end
    aborted_records.delete();
    aborted_record_jobs.delete();
  endfunction

  // The case needs a start-of-job beat with the job's tag dropped before the job's own first beat,
  // and that first beat on the stream it names, ahead of the other streams
  function automatic void check_dropped_first(int j);
    int tag;
    int stream;
    tag = int'(model.jobs[j].job.tag);
    stream = knob("first_stream", -1);
    if (!dropped_sof_cycle.exists(tag) || dropped_sof_cycle[tag] >= first_in[j]) begin
      fail($sformatf(
           "job %0d: no start-of-job beat with its tag dropped before its first beat (cycle %0d)",
           model.jobs[j].index,
           first_in[j]
           ));
      return;
    end
    $display("job %0d: start-of-job beat with its tag dropped at cycle %0d, first beat at %0d",
             model.jobs[j].index, dropped_sof_cycle[tag], first_in[j]);
    if (stream < 0) return;
    foreach (first_in_stream[j][other]) begin
      if (other == stream ? first_in_stream[j][other] != first_in[j] :
          first_in_stream[j][other] >= 0 && first_in_stream[j][other] <= first_in[j]) begin
        fail($sformatf(
             "job %0d: first beat not on stream %0d alone (rx %0d, chan %0d, sym %0d)",
             model.jobs[j].index,
             stream,
             first_in_stream[j][STREAM_RX],
             first_in_stream[j][STREAM_CHAN],
             first_in_stream[j][STREAM_SYM]
             ));
      end
    end
  endfunction

  // Record of a job that ran to its end against the model, and cycles against the ports
  function automatic void check_complete_record(record_t seen, record_t expected, longint first,
                                                longint last, string inputs);
    record_t seen_masked;
    seen_masked = seen;
    seen_masked.cycles = expected.cycles;
    if (seen_masked != expected) begin
      fail($sformatf("record of job %0d differs", expected.index));
      if (seen.index != expected.index)
        fail($sformatf("  index %0d, expected %0d", seen.index, expected.index));
      if (seen.tag != expected.tag)
        fail($sformatf("  tag %0d, expected %0d", seen.tag, expected.tag));
      if (seen.status != expected.status)
        fail($sformatf("  status %0d, expected %0d", seen.status, expected.status));
      if (seen.flags != expected.flags)
        fail($sformatf("  flags %b, expected %b", seen.flags, expected.flags));
      if (seen.error_code != expected.error_code)
        fail($sformatf("  error_code %0d, expected %0d", seen.error_code, expected.error_code));
      if (seen.re_count != expected.re_count)
        fail($sformatf("  re_count %0d, expected %0d", seen.re_count, expected.re_count));
      if (seen.input_saturations != expected.input_saturations)
        fail($sformatf(
             "  input_saturations %0d, expected %0d",
             seen.input_saturations,
             expected.input_saturations
             ));
      if (seen.output_saturations != expected.output_saturations)
        fail($sformatf(
             "  output_saturations %0d, expected %0d",
             seen.output_saturations,
             expected.output_saturations
             ));
      if (seen.zero_columns != expected.zero_columns)
        fail($sformatf("  zero_columns %0d, expected %0d", seen.zero_columns, expected.zero_columns
             ));
      if (seen.framing_errors != expected.framing_errors)
        fail($sformatf(
             "  framing_errors %0d, expected %0d", seen.framing_errors, expected.framing_errors));
      if (seen.tag_errors != expected.tag_errors)
        fail($sformatf("  tag_errors %0d, expected %0d", seen.tag_errors, expected.tag_errors));
      for (int u = 0; u < MAX_LAYERS; u++) begin
        if (seen.sinr_mean[u] != expected.sinr_mean[u]) begin
          fail($sformatf(
               "  sinr_mean[%0d] %h, expected %h", u, seen.sinr_mean[u], expected.sinr_mean[u]));
        end
      end
      if (seen.reserved_2 != 0 || seen.reserved_8 != 0 || seen.reserved_32 != 0)
        fail("  reserved bytes not zero");
    end

    // Cycles from the first accepted input beat to the last output beat
    if (expected.status != STATUS_OK) return;
    if (first < 0 || last < 0) begin
      if (seen.cycles != 0 && expected.re_count != 0 && first >= 0) begin
        fail($sformatf("job %0d: record cycles %0d without output", expected.index, seen.cycles));
      end
    end else if (longint'(seen.cycles) != last - first) begin
      fail($sformatf(
           "job %0d: record cycles %0d, measured %0d (%s, last out %0d)",
           expected.index,
           seen.cycles,
           last - first,
           inputs,
           last
           ));
    end
  endfunction

  function automatic string first_inputs(int j);
    return $sformatf("first rx %0d, chan %0d, sym %0d", first_in_stream[j][STREAM_RX],
                     first_in_stream[j][STREAM_CHAN], first_in_stream[j][STREAM_SYM]);
  endfunction

  // Called from the record check, so the error belongs to the record just counted
  function automatic void expect_error(int code, int index, bit rejected, longint read_cycle = -1,
                                       int rejection = -1);
    expected_error_t error;
    error.code = code;
    error.index = index;
    error.rejected = rejected;
    error.read_cycle = read_cycle;
    error.record = records_written - 1;
    error.rejection = rejection >= 0 ? rejection : records_written - 1;
    error.maybe_cleared = 1'b0;
    pending_errors.push_back(error);
    raised_errors.push_back(error);
  endfunction

  function automatic longint response_edge(int record);
    return record < record_done_edges.size() ? record_done_edges[record] : -1;
  endfunction

  // ERROR rises with JOB_DONE within four cycles of the record's write response, so a read at
  // a given edge shows it for certain once JOB_DONE would be, and may show it from the response
  // on. A W1C write clears it under the same bounds.
  function automatic bit error_settled(expected_error_t error, longint at);
    longint done;
    done = response_edge(error.record);
    return done >= 0 && done + JOB_DONE_CYCLES + APB_SLACK <= at;
  endfunction

  function automatic bit error_possible(expected_error_t error, longint at);
    longint done;
    done = response_edge(error.record);
    return done >= 0 && done < at;
  endfunction

  // A read of IRQ_STATUS that clears no ERROR. A set bit needs a record that may have raised it.
  // A clear bit is wrong for a settled error that no W1C write can have cleared, and tells that
  // a settled one left open by an earlier W1C write was cleared by it.
  function automatic void note_error_bit(bit set, longint at);
    expected_error_t kept[$];
    bit possible;
    possible = 1'b0;
    foreach (pending_errors[n]) if (error_possible(pending_errors[n], at)) possible = 1'b1;
    if (set) begin
      if (!possible) fail($sformatf("IRQ_STATUS.ERROR set at cycle %0d with no error record", at));
      return;
    end
    foreach (pending_errors[n]) begin
      if (!error_settled(pending_errors[n], at)) begin
        kept.push_back(pending_errors[n]);
      end else if (!pending_errors[n].maybe_cleared) begin
        fail($sformatf(
             "IRQ_STATUS.ERROR clear at cycle %0d after the error record of descriptor %0d at %0d",
             at,
             pending_errors[n].index,
             response_edge(pending_errors[n].record)
             ));
      end
    end
    pending_errors = kept;
  endfunction

  // ERROR_INFO holds the last error raised by the edge of its read
  function automatic void check_error_info(logic [31:0] info, longint at);
    int first;
    int last;
    bit found;
    first = 0;
    last  = -1;
    foreach (raised_errors[n]) begin
      if (error_settled(raised_errors[n], at)) first = n;
      if (error_possible(raised_errors[n], at)) last = n;
    end
    found = 1'b0;
    for (int n = first; n <= last; n++) begin
      if (info[7:0] == 8'(raised_errors[n].code) && info[31:16] == 16'(raised_errors[n].index))
        found = 1'b1;
    end
    if (!found && last >= 0) begin
      fail($sformatf(
           "ERROR_INFO %h, expected code %0d index %0d",
           info,
           raised_errors[last].code,
           raised_errors[last].index
           ));
    end
  endfunction

  // Records counted by JOBS_DONE or CPL_PROD at a read lie between the settled responses and
  // every response before its edge
  function automatic void check_record_count(logic [31:0] value, longint at, int modulus,
                                             string name);
    int low;
    int high;
    bit found;
    low  = 0;
    high = 0;
    foreach (record_done_edges[n]) begin
      if (record_done_edges[n] + JOB_DONE_CYCLES + APB_SLACK <= at) low++;
      if (record_done_edges[n] < at) high++;
    end
    found = 1'b0;
    for (int n = low; n <= high; n++) if (value == unsigned'(n % modulus)) found = 1'b1;
    if (!found) fail($sformatf("%s reads %0d, %0d to %0d records written", name, value, low, high));
  endfunction

  // Cycle of the last beat of the latest read at an address, or -1
  function automatic longint last_read_done(logic [AXI_ADDR_W-1:0] address);
    for (int n = u_mem.reads.size() - 1; n >= 0; n--) begin
      if (u_mem.reads[n] == address) return n < read_done.size() ? read_done[n] : -1;
    end
    return -1;
  endfunction

  function automatic bit read_between(logic [AXI_ADDR_W-1:0] address, int mark, int limit);
    for (int n = mark; n < u_mem.reads.size() && n < limit; n++)
      if (u_mem.reads[n] == address) return 1'b1;
    return 1'b0;
  endfunction

  // A rejected descriptor read again after its record is rejected again. This happens when a
  // RESTART (for an earlier record's write error) came while the record waited and left
  // DESC_CONS on the descriptor.
  function automatic bit check_repeated_rejection(record_t seen, logic [1:0] entry_resp);
    bit again;
    again = repeat_armed && read_between(repeat_address, repeat_read_mark, repeat_read_limit);
    repeat_armed = 1'b0;
    if (!again) return 1'b0;
    $display("cycle %0d: descriptor %0d read again after its record and rejected again", cycle,
             repeat_record.index);
    if (restart_edge < repeat_read_done) begin
      fail($sformatf("descriptor %0d read again after its record without a RESTART",
                     repeat_record.index));
    end
    rejection_repeats++;
    if (entry_resp != 2'b00)
      expect_error(int'(ERR_AXI_WRITE), int'(repeat_record.index), 1'b1, -1, repeat_rejection);
    else
      expect_error(int'(repeat_record.error_code), int'(repeat_record.index), 1'b1,
                   last_read_done(repeat_address), repeat_rejection);
    check_complete_record(seen, repeat_record, -1, -1, "");
    arm_repeat(repeat_record, repeat_rejection);
    return 1'b1;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] desc_address(int index);
    return DESC_BASE + 64'(DESC_BYTES) * 64'(index % desc_size);
  endfunction

  // A write error response close to a RESTART may halt the ring again just after it
  function automatic bit halt_since(longint at);
    foreach (pending_errors[n]) begin
      if (response_edge(pending_errors[n].record) >= at - JOB_DONE_CYCLES - APB_SLACK)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void arm_repeat(record_t rejected_record, int rejection);
    repeat_armed = 1'b1;
    repeat_record = rejected_record;
    repeat_rejection = rejection;
    repeat_address = desc_address(int'(rejected_record.index));
    repeat_read_mark = u_mem.reads.size();
    repeat_read_done = last_read_done(repeat_address);

    // Once software has moved DESC_CONS past the descriptor, later reads of its ring slot are
    // of new descriptors
    repeat_read_limit = rejection == moved_rejection ? repeat_read_mark : 1 << 30;
  endfunction

  // A second record of a rejected descriptor, which the model does not hold, is owed once the
  // descriptor is read again after its first record, and already once a RESTART came after its
  // check with DESC_CONS left on it, because the block then reads it again
  function automatic bit repeat_due();
    if (!repeat_armed) return 1'b0;
    if (read_between(repeat_address, repeat_read_mark, repeat_read_limit)) return 1'b1;
    return repeat_read_limit == 1 << 30 && repeat_read_done >= 0 &&
        restart_edge > repeat_read_done + DescCheckCycles;
  endfunction

  function automatic void moved_past(int index);
    if (repeat_armed && int'(repeat_record.index) == index) repeat_read_limit = u_mem.reads.size();
  endfunction

  // Completion records in descriptor order, the first ones of an epoch possibly still those of
  // the epoch before its abort
  function automatic void check_record(logic [AXI_ADDR_W-1:0] entry_addr,
                                       logic [8*RECORD_BYTES-1:0] entry_data,
                                       logic [1:0] entry_resp);
    record_t seen;
    record_t expected;
    int j;
    int slot;
    bit rejected;
    logic [AXI_ADDR_W-1:0] address;
    last_progress = cycle;
    seen = record_t'(entry_data);
    if (input_log) begin
      $display("input %0d: record index %0d status %0d flags %b re_count %0d framing %0d tag %0d",
               cycle, seen.index, seen.status, seen.flags, seen.re_count, seen.framing_errors,
               seen.tag_errors);
    end
    slot = records_written % cpl_size;
    address = CPL_BASE + 64'(RECORD_BYTES) * 64'(slot);
    records_written++;
    if (entry_addr != address) begin
      fail($sformatf(
           "record %0d written at %h, expected %h", records_written - 1, entry_addr, address));
    end

    if (entry_resp != 2'b00) write_error_halts++;
    if (late_records.size() > 0) begin
      if (entry_resp != 2'b00) expect_error(int'(ERR_AXI_WRITE), int'(seen.index), 1'b0);
      check_complete_record(seen, late_records.pop_front(), late_first_in.pop_front(),
                            late_last_out.pop_front(), late_inputs.pop_front());
      return;
    end

    if (check_repeated_rejection(seen, entry_resp)) return;
    if (model == null || rec_next >= model.records.size()) begin
      if (entry_resp != 2'b00) expect_error(int'(ERR_AXI_WRITE), int'(seen.index), 1'b0);
      fail($sformatf("unexpected record, index %0d status %0d", seen.index, seen.status));
      return;
    end
    expected = model.records[rec_next];
    j = model.record_job[rec_next];
    rec_next++;
    if (expected.flags[FLAG_INPUT_TIMEOUT]) timeout_record_seen = 1'b1;

    // A rejected descriptor's record whose write fails raises one error, that of the write
    rejected = expected.status == STATUS_MALFORMED || expected.status == STATUS_AXI_ERROR;
    if (rejected) arm_repeat(expected, records_written - 1);
    if (entry_resp != 2'b00)
      expect_error(int'(ERR_AXI_WRITE), rejected ? int'(expected.index) : int'(seen.index),
                   rejected);
    else if (rejected)
      expect_error(int'(expected.error_code), int'(expected.index), 1'b1, repeat_read_done);

    record_cycle[j] = cycle;
    if (stopped_by_abort(j)) begin
      aborted_records.push_back(seen);
      aborted_record_jobs.push_back(j);
      return;
    end

    if (expected.status == STATUS_OK && first_in[j] >= 0 && last_out[j] >= 0 &&
        knob("dropped_first_job", -1) == int'(expected.index))
      check_dropped_first(j);
    check_complete_record(seen, expected, first_in[j], last_out[j], first_inputs(j));
  endfunction

  // Port events of the abort and of the triggers
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        write_open = 1'b1;
        if (write_addresses >= late_boundary) records_in_epoch++;
        write_addresses++;
        if (watched != null && watched.at_event == "record" && trigger_cycle < 0 &&
            watched.at_args[0] == records_in_epoch)
          trigger_cycle = cycle;
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        write_open = 1'b0;
        record_done_edges.push_back(cycle);
      end
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        read_open = 1'b1;
        reads_in_epoch++;
        if (input_log) $display("input %0d: descriptor read at %h", cycle, axi_req.ar.addr);
        if (watched != null && watched.at_event == "desc" && trigger_cycle < 0 &&
            watched.at_args[0] == reads_in_epoch)
          trigger_cycle = cycle;
      end
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r_last) begin
        read_open = 1'b0;
        read_done.push_back(cycle);
      end
      rx_stall_run = (rx.tvalid && !rx_tready) ? rx_stall_run + 1 : 0;
      if (rx_stall_run > longest_rx_stall) longest_rx_stall = rx_stall_run;
      if (watched != null && watched.at_event == "rx_stall" && trigger_cycle < 0 &&
          rx_stall_run == watched.at_args[0])
        trigger_cycle = cycle;

      // A read already requested completes, but no new fetch starts while the abort runs
      if (axi_req.ar_valid && !ar_valid_before && after_abort() && cycle > abort_edge + 1 &&
          abort_done_cycle < 0 && !irq)
        fail("descriptor read requested during the abort");
      ar_valid_before = axi_req.ar_valid && !axi_rsp.ar_ready;

      // Time the abort may spend waiting on the output streams and the memory
      if (after_abort() && abort_done_cycle < 0) begin
        if ((llr.tvalid && !llr_tready) || (pre.tvalid && !pre_tready) || axi_req.ar_valid ||
            axi_req.aw_valid || axi_req.w_valid || read_open || write_open)
          abort_wait_cycles++;
      end

      if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
          apb_req.paddr == REG_CTRL && apb_req.pwdata[CTRL_ABORT]) begin
        abort_writes++;
        if (abort_edge < 0) begin
          abort_edge = cycle;
          offered_at_abort[0] = llr.tvalid && !llr_tready;
          offered_at_abort[1] = pre.tvalid && !pre_tready;
          in_waiting_at_abort[STREAM_RX] = (rx.tvalid && !rx_tready) ? u_rx_source.current_id : -1;
          in_waiting_at_abort[STREAM_CHAN] =
              (chan.tvalid && !chan_tready) ? u_chan_source.current_id : -1;
          in_waiting_at_abort[STREAM_SYM] =
              (sym.tvalid && !sym_tready) ? u_sym_source.current_id : -1;
        end
      end
    end else begin
      read_open = 1'b0;
      read_done.delete();
      write_open = 1'b0;
      ar_valid_before = 1'b0;
      rx_stall_run = 0;
      record_done_edges.delete();
      job_done_clear_edge = cycle;
    end
  end

  // Release of a beat held for an abort placed against it
  always @(negedge clk_i) begin
    if (beat_release_cycle >= 0 && cycle >= beat_release_cycle) begin
      set_stop(abort_beat_stream, -1);
      beat_release_cycle = -1;
    end
  end

  always @(posedge clk_i) begin
    while (u_mem.write_addr.size() > 0) begin
      check_record(u_mem.write_addr.pop_front(), u_mem.write_data.pop_front(),
                   u_mem.write_resp.pop_front());
    end
  end

  // Watchdog
  always @(posedge clk_i) begin
    if (model != null && cycle - last_progress > longint'(knob("watchdog", 20000))) begin
      fail($sformatf(
           "watchdog: no progress for %0d cycles; %0d/%0d LLR beats, %0d/%0d precoded beats, %0d/%0d records",
           knob(
               "watchdog", 20000
           ),
           llr_next,
           model.llr.size(),
           pre_next,
           model.pre.size(),
           rec_next,
           model.records.size()
           ));
      finish_test();
    end
    if (cycle > longint'(knob("max_cycles", 4000000))) begin
      fail("cycle limit reached");
      finish_test();
    end
  end

  // Progress on the AXI4 port counts for the watchdog
  always @(posedge clk_i) begin
    if ((axi_req.ar_valid && axi_rsp.ar_ready) || (axi_rsp.r_valid && axi_req.r_ready) ||
        (axi_req.aw_valid && axi_rsp.aw_ready) || (axi_req.w_valid && axi_rsp.w_ready) ||
        (axi_rsp.b_valid && axi_req.b_ready)) begin
      last_progress = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Port assertions
  // ---------------------------------------------------------------------------

  int unsigned edges_after_reset;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) edges_after_reset <= 0;
    else if (edges_after_reset < 7) edges_after_reset <= edges_after_reset + 1;
  end

  function automatic void assertion_failed(string name);
    fail($sformatf("assertion %s", name));
  endfunction

  logic quiet_ports;
  assign quiet_ports = !(rx_tready || chan_tready || sym_tready || llr.tvalid || pre.tvalid ||
                         axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid ||
                         axi_req.b_ready || axi_req.r_ready || apb_rsp.pready);

  // Ready and valid outputs stay low in reset and up to the second edge after it. The first edge
  // after time zero is skipped because random initial state reaches the ports until a clock
  // edge has applied the reset.
  a_quiet_in_reset :
  assert property (@(posedge clk_i) edges_after_reset < 2 && cycle > 0 |-> quiet_ports)
  else assertion_failed("ready or valid output high in reset or in the two edges after");

  a_pready_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   edges_after_reset >= 2 && apb_req.psel && apb_req.penable |-> apb_rsp.pready)
  else
    assertion_failed($sformatf(
                     "PREADY low in an access phase at rising edge %0d after reset",
                     $sampled(
                         edges_after_reset
                     ) + 1
                     ));

  a_llr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr.tvalid && !llr_tready |=> llr.tvalid && $stable(
      llr
  ))
  else assertion_failed("LLR beat changed or withdrawn before TREADY");

  a_pre_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre.tvalid && !pre_tready |=> pre.tvalid && $stable(
      pre
  ))
  else assertion_failed("precoded beat changed or withdrawn before TREADY");

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req.ar_valid && !axi_rsp.ar_ready |=> axi_req.ar_valid &&
                   $stable(
      axi_req.ar
  ))
  else assertion_failed("AR changed or withdrawn before ARREADY");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req.aw_valid && !axi_rsp.aw_ready |=> axi_req.aw_valid &&
                   $stable(
      axi_req.aw
  ))
  else assertion_failed("AW changed or withdrawn before AWREADY");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req.w_valid && !axi_rsp.w_ready |=> axi_req.w_valid &&
                   $stable(
      axi_req.w
  ))
  else assertion_failed("W changed or withdrawn before WREADY");

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------

  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    logic error;
    u_apb.write(addr, data, error);
    if (error) fail($sformatf("PSLVERR on write to %h", addr));
  endtask

  task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    logic error;
    u_apb.read(addr, data, error);
    if (error) fail($sformatf("PSLVERR on read of %h", addr));
  endtask

  task automatic reg_expect(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, string name);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected) fail($sformatf("%s reads %h, expected %h", name, data, expected));
  endtask

  function automatic logic [31:0] bit_order_word(bit_order_table_t table_value, int w);
    logic [31:0] word;
    for (int o = 0; o < 4; o++) word[8*o+:8] = table_value[w/2][4*(w%2)+o];
    return word;
  endfunction

  task automatic write_bit_order();
    for (int w = 0; w < 8; w++) reg_write(REG_BIT_ORDER + 12'(4 * w), bit_order_word(bit_order, w));
  endtask

  // Sizes whose low byte is 1 respond with PSLVERR and leave DESC_SIZE as it was
  task automatic refused_desc_sizes(logic [31:0] kept);
    logic [31:0] sizes[4] = '{32'd257, 32'd1, 32'd513, 32'd65281};
    logic error;
    foreach (sizes[n]) begin
      u_apb.write(REG_DESC_SIZE, sizes[n], error);
      if (!error) fail($sformatf("DESC_SIZE write of %0d without PSLVERR", sizes[n]));
      reg_expect(REG_DESC_SIZE, kept,
                 $sformatf("DESC_SIZE after a refused write of %0d", sizes[n]));
    end
  endtask

  // Reset values, then the rings and the job settings
  task automatic program_block();
    logic [31:0] data;
    logic error;
    logic [31:0] config_value;
    bit_order_table_t canonical;

    canonical = reset_bit_order();
    config_value = {
      11'(CFG.num_bundles),
      5'(CFG.max_layers),
      7'(CFG.max_antennas),
      5'(CFG.num_contexts),
      4'(CFG.num_lanes)
    };
    reg_expect(REG_ID, 32'h4C44_0100, "ID");
    reg_expect(REG_CONFIG, config_value, "CONFIG");
    reg_expect(REG_STATUS, 32'd0, "STATUS after reset");
    reg_expect(REG_SPLIT, SPLIT_RESET, "SPLIT after reset");
    reg_expect(REG_DESC_CONS, 32'd0, "DESC_CONS after reset");
    reg_expect(REG_CPL_PROD, 32'd0, "CPL_PROD after reset");
    reg_expect(REG_JOBS_DONE, 32'd0, "JOBS_DONE after reset");
    for (int w = 0; w < 8; w++) begin
      reg_expect(REG_BIT_ORDER + 12'(4 * w), bit_order_word(canonical, w), "BIT_ORDER after reset");
    end
    u_apb.read(12'h050, data, error);
    if (!error || data != 0)
      fail($sformatf("unlisted offset 0x050 reads %h, PSLVERR %0d", data, error));
    reg_expect(REG_INPUT_TIMEOUT, 32'd0, "INPUT_TIMEOUT after reset");
    reg_write(REG_INPUT_TIMEOUT, 32'hFFFF_FFFF);
    reg_expect(REG_INPUT_TIMEOUT, 32'hFFFF_FFFF, "INPUT_TIMEOUT after its write");
    reg_write(REG_INPUT_TIMEOUT, knob("input_timeout", 0));
    reg_expect(REG_INPUT_TIMEOUT, knob("input_timeout", 0), "INPUT_TIMEOUT after its write");

    reg_write(REG_DESC_BASE_LO, DESC_BASE[31:0] | 32'h3f);
    reg_expect(REG_DESC_BASE_LO, DESC_BASE[31:0], "DESC_BASE_LO low bits");
    reg_write(REG_DESC_BASE_HI, DESC_BASE[63:32]);
    if (knob("desc_size_refused", 0) != 0) refused_desc_sizes(32'd0);
    reg_write(REG_DESC_SIZE, desc_size);
    reg_expect(REG_DESC_SIZE, desc_size, "DESC_SIZE after its write");
    if (knob("desc_size_refused", 0) != 0) refused_desc_sizes(desc_size);
    if (knob("desc_start", 0) != 0) begin
      reg_write(REG_DESC_CONS, knob("desc_start", 0));
      reg_write(REG_DESC_PROD, knob("desc_start", 0));
      reg_expect(REG_DESC_CONS, knob("desc_start", 0), "DESC_CONS after its write");
    end
    reg_write(REG_CPL_BASE_LO, CPL_BASE[31:0] | 32'h7f);
    reg_expect(REG_CPL_BASE_LO, CPL_BASE[31:0], "CPL_BASE_LO low bits");
    reg_write(REG_CPL_BASE_HI, CPL_BASE[63:32]);
    reg_write(REG_CPL_SIZE, cpl_size);
    if (knob("split", SPLIT_RESET) != SPLIT_RESET) begin
      reg_write(REG_SPLIT, knob("split", SPLIT_RESET));
      reg_expect(REG_SPLIT, knob("split", SPLIT_RESET), "SPLIT after its write");
    end
    if (have_bit_order && knob("bit_order_from", 0) == 0) write_bit_order();
    reg_write(REG_IRQ_ENABLE, knob("irq_poll", 0) != 0 ? 32'h0 : 32'h7);
    reg_write(REG_CTRL, 1 << CTRL_ENABLE);
  endtask

  // Reset with every peer
  task automatic assert_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    epoch_live = 1'b0;
    u_rx_source.flush();
    u_chan_source.flush();
    u_sym_source.flush();
    beat_release_cycle = -1;
    abort_beat_id = -1;
    u_mem.reads.delete();
    u_mem.write_addr.delete();
    u_mem.write_data.delete();
    u_mem.write_resp.delete();
    records_written = 0;
    write_addresses = 0;
    late_boundary = 0;
    write_error_halts = 0;
    desc_prod = knob("desc_start", 0);
    cpl_cons = 0;
    pause_epoch = null;
    pending_errors.delete();
    raised_errors.delete();
    moved_rejection = -1;
    repeat_armed = 1'b0;
    rejection_repeats = 0;
    restart_edge = -1;

    // A reset may come before the records that followed an abort, and they are then never written
    if (late_records.size() > 0) begin
      $display("reset with %0d status-0 records of the aborted epoch unwritten", late_records.size());
    end
    late_records.delete();
    late_first_in.delete();
    late_last_out.delete();
    late_inputs.delete();
  endtask

  // Release, optionally with an APB access in the first cycle after
  task automatic release_reset(bit first_cycle);
    logic error;
    logic [31:0] data;
    repeat (8) @(negedge clk_i);
    rst_ni = 1'b1;
    if (first_cycle) begin
      u_apb.write(REG_IRQ_ENABLE, 32'h5, error, 1'b1);
      if (error) fail("PSLVERR on the write in the first cycle after reset");
      u_apb.read(REG_IRQ_ENABLE, data, error);
      if (data != 32'h5)
        fail($sformatf("write in the first cycle after reset lost, IRQ_ENABLE %h", data));
    end else begin
      repeat (3) @(negedge clk_i);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Software: descriptors, interrupts, completion ring
  // ---------------------------------------------------------------------------

  // A table written between two acceptances applies from the second job on
  bit bit_order_pending = 1'b0;

  // In epoch late_desc_epoch (the first unless the case says otherwise), descriptors from
  // position late_desc on are posted only once beat late_desc_beat of stream late_desc_stream
  // has been offered for late_desc_delay cycles, so that the beat waits for a descriptor that is
  // not yet accepted, or an ended job's beats reach the port before its tag is taken back
  bit late_released = 1'b1;
  longint late_offered = -1;

  function automatic bit source_offered(int stream, int id);
    case (stream)
      STREAM_RX: return u_rx_source.offered(id);
      STREAM_CHAN: return u_chan_source.offered(id);
      default: return u_sym_source.offered(id);
    endcase
  endfunction

  function automatic int source_pushed(int stream);
    case (stream)
      STREAM_RX: return u_rx_source.pushed;
      STREAM_CHAN: return u_chan_source.pushed;
      default: return u_sym_source.pushed;
    endcase
  endfunction

  function automatic void set_stop(int stream, int id);
    case (stream)
      STREAM_RX: u_rx_source.stop_id = id;
      STREAM_CHAN: u_chan_source.stop_id = id;
      default: u_sym_source.stop_id = id;
    endcase
  endfunction

  function automatic bit source_at_stop(int stream);
    case (stream)
      STREAM_RX: return u_rx_source.at_stop();
      STREAM_CHAN: return u_chan_source.at_stop();
      default: return u_sym_source.at_stop();
    endcase
  endfunction

  task automatic post_descriptors(epoch_data epoch);
    logic [31:0] consumer;
    int slot;
    int count;
    int limit;
    count = 0;
    if (posted >= epoch.descs.size()) return;
    reg_read(REG_DESC_CONS, consumer);
    if (bit_order_pending && posted == knob(
            "bit_order_from", 0
        ) && int'(consumer[15:0]) == (knob("desc_start", 0) + posted) % desc_size) begin
      write_bit_order();
      bit_order_pending = 1'b0;
    end
    limit = bit_order_pending ? knob("bit_order_from", 0) : epoch.descs.size();
    if (!late_released && knob("late_desc", -1) < limit) limit = knob("late_desc", -1);
    while (posted < limit &&
           (desc_prod - int'(consumer[15:0]) + desc_size) % desc_size < desc_size - 1) begin
      slot = epoch.desc_index[posted];
      if (slot != desc_prod) begin
        $fatal(1, "descriptor index %0d does not follow ring position %0d",
               epoch.desc_index[posted], desc_prod);
      end
      for (int w = 0; w < DESC_BYTES / 8; w++) begin
        u_mem.write_word(DESC_BASE + 64'(DESC_BYTES * slot + 8 * w), epoch.descs[posted][64*w+:64]);
      end
      posted_slots.push_back(slot);
      desc_prod = (desc_prod + 1) % desc_size;
      posted++;
      count++;
    end
    if (count > 0) reg_write(REG_DESC_PROD, desc_prod);
  endtask

  // IRQ_STATUS.JOB_DONE read at the given edge against the record write responses: set once a
  // response has settled since the last clear, and never set without one
  function automatic void check_job_done(logic [31:0] status, longint read_edge);
    longint settled;
    int recent;
    settled = -1;
    recent  = 0;
    foreach (record_done_edges[n]) begin
      if (record_done_edges[n] > job_done_clear_edge + APB_SLACK &&
          record_done_edges[n] + JOB_DONE_CYCLES + APB_SLACK <= read_edge)
        settled = record_done_edges[n];
      if (record_done_edges[n] + JOB_DONE_CYCLES + APB_SLACK >= job_done_clear_edge &&
          record_done_edges[n] <= read_edge)
        recent++;
    end
    if (settled >= 0 && !status[IRQ_JOB_DONE]) begin
      fail($sformatf(
           "IRQ_STATUS %h at cycle %0d: JOB_DONE clear after a record's write response at cycle %0d",
           status,
           read_edge,
           settled
           ));
    end
    if (status[IRQ_JOB_DONE] && recent == 0) begin
      fail($sformatf(
           "IRQ_STATUS %h: JOB_DONE set with no record written since its clear at cycle %0d",
           status,
           job_done_clear_edge
           ));
    end
  endfunction

  task automatic service_irq(bit polled);
    logic [31:0] status;
    logic [31:0] again;
    logic [31:0] info;
    logic [31:0] block_status;
    logic [31:0] producer;
    logic [31:0] consumer;
    longint read_edge;
    longint clear_edge;
    expected_error_t taken[$];
    expected_error_t kept[$];
    expected_error_t latest;
    bit possible;
    bit have_rejected;
    bit all_restarted;
    bit any_restarted;
    longint halt_from;
    reg_read(REG_IRQ_STATUS, status);
    read_edge = cycle - 1;
    check_job_done(status, read_edge);
    note_timeout_irq(status);
    if (!status[IRQ_ERROR]) note_error_bit(1'b0, read_edge);
    if (status[IRQ_W-1:0] == 0) begin
      if (!polled) fail("irq_o high with no enabled IRQ_STATUS bit");
      return;
    end
    reg_write(REG_IRQ_STATUS, status);
    clear_edge = cycle - 1;
    if (status[IRQ_JOB_DONE]) job_done_clear_edge = clear_edge;

    if (status[IRQ_JOB_DONE] && knob("cpl_hold", 0) == 0) begin
      reg_read(REG_CPL_PROD, producer);
      reg_write(REG_CPL_CONS, producer);
      cpl_cons = int'(producer[15:0]);
    end

    if (status[IRQ_ERROR]) begin
      // One ERROR bit stands for every error raised before the W1C write. Those that may have
      // been raised just before it stay pending as maybe cleared, and are taken here as well.
      possible = 1'b0;
      foreach (pending_errors[n]) begin
        if (error_possible(pending_errors[n], read_edge)) possible = 1'b1;
        if (error_settled(pending_errors[n], clear_edge)) begin
          taken.push_back(pending_errors[n]);
        end else if (error_possible(pending_errors[n], clear_edge)) begin
          pending_errors[n].maybe_cleared = 1'b1;
          taken.push_back(pending_errors[n]);
          kept.push_back(pending_errors[n]);
        end else begin
          kept.push_back(pending_errors[n]);
        end
      end
      pending_errors = kept;

      reg_read(REG_ERROR_INFO, info);
      if (!possible) fail($sformatf("unexpected ERROR interrupt, ERROR_INFO %h", info));
      check_error_info(info, cycle - 1);
      reg_read(REG_STATUS, block_status);
      $display("cycle %0d: IRQ_STATUS %h, ERROR_INFO %h, STATUS %h, %0d records written", cycle,
               status, info, block_status, record_done_edges.size());
      if (taken.size() > 1) begin
        $display("cycle %0d: %0d error records taken by one ERROR read", cycle, taken.size());
      end

      // An error record raises ERROR in the cycle it raises JOB_DONE. If that cycle falls
      // between a read of IRQ_STATUS and the W1C write of the JOB_DONE it showed, the write
      // clears JOB_DONE alone.
      if (!status[IRQ_JOB_DONE] && record_done_edges.size() > 0 &&
          record_done_edges[record_done_edges.size()-1] > job_done_clear_edge + APB_SLACK) begin
        fail($sformatf("IRQ_STATUS %h: ERROR for an error record without JOB_DONE", status));
      end

      // A RESTART written for a write error while a rejected descriptor's record waited has
      // already cleared the halt of that rejection. DESC_CONS was left on the descriptor, so
      // the block reads it again and rejects it again, and we wait for that second record.
      // The same holds for a write error whose halt came before an earlier RESTART.
      have_rejected = 1'b0;
      all_restarted = 1'b1;
      any_restarted = 1'b0;
      foreach (taken[n]) begin
        halt_from = taken[n].read_cycle >= 0 ? taken[n].read_cycle : response_edge(taken[n].record);
        if (restart_edge >= halt_from) any_restarted = 1'b1;
        else all_restarted = 1'b0;
        if (taken[n].rejected && !have_rejected && taken[n].read_cycle >= 0 &&
            taken[n].rejection != moved_rejection &&
            last_read_done(desc_address(taken[n].index)) > taken[n].read_cycle) begin
          $display("cycle %0d: descriptor %0d read again before STATUS was read for its record",
                   cycle, taken[n].index);
        end
        if (taken[n].rejected) begin
          have_rejected = 1'b1;
          latest = taken[n];
        end
      end
      if (!block_status[STATUS_HALTED]) begin
        if (taken.size() > 0 && !all_restarted) fail("ERROR interrupt without STATUS.HALTED");
        $display("cycle %0d: ring already restarted, waiting for the next error record", cycle);
      end else begin
        // With the ring halted, the W1C write leaves both bits clear and the counts on the records
        if (knob("irq_recheck", 0) != 0 && !any_restarted) begin
          reg_read(REG_IRQ_STATUS, again);
          check_job_done(again, cycle - 1);
          note_error_bit(again[IRQ_ERROR], cycle - 1);
          reg_read(REG_JOBS_DONE, producer);
          check_record_count(producer, cycle - 1, 1 << 30, "JOBS_DONE while halted");
          reg_read(REG_CPL_PROD, producer);
          check_record_count(producer, cycle - 1, cpl_size, "CPL_PROD while halted");
          reg_read(REG_STATUS, block_status);
          if (!block_status[STATUS_HALTED]) fail("STATUS.HALTED cleared by the W1C write");
        end

        // The ring halts on a rejected descriptor, and DESC_CONS stays on it until software
        // moves it, however often the descriptor is read again
        if (have_rejected && latest.rejection != moved_rejection) begin
          reg_read(REG_DESC_CONS, consumer);
          if (int'(consumer[15:0]) != latest.index % desc_size) begin
            fail($sformatf(
                 "DESC_CONS %0d while halted on descriptor %0d", consumer[15:0], latest.index));
          end
          reg_write(REG_DESC_CONS, (latest.index + 1) % desc_size);
          moved_past(latest.index);
          moved_rejection = latest.rejection;
        end
        reg_write(REG_CTRL, (1 << CTRL_ENABLE) | (1 << CTRL_RESTART));
        restart_edge = cycle - 1;
        reg_read(REG_STATUS, block_status);
        if (block_status[STATUS_HALTED] && !halt_since(restart_edge)) begin
          fail("STATUS.HALTED stays set after RESTART");
        end
        if (knob("irq_recheck", 0) != 0 && !any_restarted) begin
          reg_read(REG_IRQ_STATUS, again);
          note_error_bit(again[IRQ_ERROR], cycle - 1);
        end
      end
    end

    if (status[IRQ_ABORT_DONE]) begin
      if (!aborting) fail("ABORT_DONE without an abort");
      abort_done = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Epochs
  // ---------------------------------------------------------------------------

  function automatic bit epoch_complete();
    return rec_next == model.records.size() && llr_next == model.llr.size() &&
        pre_next == model.pre.size();
  endfunction

  // A case that cuts a job by a start beat names the job and what the beat must leave in the
  // model's records (one tag error on the cut job, one framing error where an item was cut, and
  // the tag errors of the job that waits next), or the stimulus missed its corner
  int case_records_found = 0;

  function automatic void check_case_record(record_t expected, string role, int tag_errors,
                                            int framing);
    if (expected.status != STATUS_OK || int'(expected.tag_errors) != tag_errors ||
        expected.flags[FLAG_TAG] != (tag_errors != 0) ||
        int'(expected.framing_errors) != framing ||
        expected.flags[FLAG_FRAMING] != (framing != 0)) begin
      fail($sformatf(
           "model: %s job %0d status %0d, tag_errors %0d, framing_errors %0d, flags %b, expected %0d tag and %0d framing errors",
           role,
           expected.index,
           expected.status,
           expected.tag_errors,
           expected.framing_errors,
           expected.flags,
           tag_errors,
           framing
           ));
    end
  endfunction

  function automatic void check_case_records();
    int index;
    foreach (model.records[n]) begin
      index = int'(model.records[n].index);
      if (index == knob("cut_job", -1)) begin
        check_case_record(model.records[n], "cut", 1, knob("cut_framing", 0));
        case_records_found++;
      end
      if (index == knob("next_job", -1)) begin
        check_case_record(model.records[n], "next", knob("next_tag_errors", 0), 0);
        case_records_found++;
      end
    end
  endfunction

  // Beats carried over an abort start with the held first beat, and with the case's knob at
  // least one beat behind it has a tag that the abort cancelled
  function automatic void check_carried(epoch_data epoch);
    int cancelled_behind;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (epoch.carry[s] == 0) continue;
      if (!model.beats[s][0].user.sof) begin
        fail($sformatf("first beat carried on stream %0d has no start-of-job flag", s));
      end
      cancelled_behind = 0;
      foreach (model.beats[s][position]) begin
        if (!model.beats[s][position].user.sof &&
            model.cancelled[model.beats[s][position].user.tag])
          cancelled_behind++;
      end
      $display(
          "stream %0d: %0d beats carried over the abort, %0d of a cancelled tag behind the first",
          s, epoch.carry[s], cancelled_behind);
      if (knob("cancelled_behind_held", 0) != 0 && cancelled_behind == 0) begin
        fail($sformatf("stream %0d: no beat of a cancelled tag follows the held first beat", s));
      end
    end
  endfunction

  // The epoch's job that takes back the tag of beats marked as ended: its first accepted job with
  // that tag after the tag was cancelled by an abort, a rejection or the input timeout, or -1
  function automatic int tag_taker(int tag);
    bit ended;
    int position;
    ended = cancelled_carry[tag];
    foreach (model.jobs[j]) begin
      if (int'(model.jobs[j].job.tag) != tag) continue;
      position = model.record_position(j);
      if (!model.is_accepted(j) ||
          (position >= 0 && model.records[position].flags[FLAG_INPUT_TIMEOUT])) begin
        ended = 1'b1;
      end else if (ended) begin
        return j;
      end
    end
    return -1;
  endfunction

  // A beat marked as ended must carry a tag that is cancelled when it arrives, or the case
  // would hide a beat that the block has to take
  function automatic void check_ended_tags();
    int tag;
    bit known;
    int position;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      foreach (model.ended[s][p]) begin
        if (!model.ended[s][p]) continue;
        tag = int'(model.beats[s][p].user.tag);
        known = cancelled_carry[tag];
        foreach (model.jobs[j]) begin
          if (int'(model.jobs[j].job.tag) != tag) continue;
          position = model.record_position(j);
          if (!model.is_accepted(j) ||
              (position >= 0 && model.records[position].flags[FLAG_INPUT_TIMEOUT]))
            known = 1'b1;
        end
        if (!known) begin
          fail($sformatf("stream %0d beat %0d marked as ended, tag %0d not cancelled", s, p, tag));
        end
      end
    end
  endfunction

  // Every beat marked as ended is dropped as it arrives, so it must have left its port before
  // the descriptor read of the job that takes its tag back ended
  function automatic void check_ended_dropped();
    int tag;
    int taker;
    int id;
    longint read_end;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      foreach (model.ended[s][p]) begin
        if (!model.ended[s][p]) continue;
        tag = int'(model.beats[s][p].user.tag);
        taker = tag_taker(tag);
        if (taker < 0) continue;
        if (read_base + taker >= read_done.size()) begin
          fail($sformatf("no descriptor read for job %0d, which takes back tag %0d",
                         model.jobs[taker].index, tag));
          continue;
        end
        read_end = read_done[read_base+taker];
        id = source_base[s] + p;
        if (!taken_cycle[s].exists(id) || taken_cycle[s][id] >= read_end) begin
          fail($sformatf(
               "stream %0d beat %0d (tag %0d) of an ended job %s, after the read of descriptor %0d ended at cycle %0d",
               s,
               p,
               tag,
               taken_cycle[s].exists(id) ? $sformatf("taken at cycle %0d", taken_cycle[s][id]) :
               "never taken",
               model.jobs[taker].index,
               read_end
               ));
        end
      end
    end
  endfunction

  function automatic void build_model(epoch_data epoch);
    record_t counts;
    model = new();
    model.split = knob("split", SPLIT_RESET);
    model.num_bundles = CFG.num_bundles;
    model.max_antennas = CFG.max_antennas;
    model.cancelled = cancelled_carry;
    foreach (epochs[e]) begin
      if (epochs[e] == epoch && e + 1 < epochs.size()) model.open_end = is_abort(epochs[e+1]);
    end
    foreach (epoch.descs[n]) begin
      model.bit_order = (have_bit_order && n >= knob("bit_order_from", 0)) ? bit_order :
          reset_bit_order();
      model.add_descriptor(epoch.desc_index[n], epoch.descs[n], epoch.desc_index[n] == knob(
                           "read_error_index", -1));
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (epoch.waiting[s].size() != epoch.carry[s]) begin
        fail($sformatf("stream %0d: %0d beats carried, %0d known", s, epoch.carry[s],
                       epoch.waiting[s].size()));
      end
      foreach (epoch.waiting[s][n]) model.add_beat(s, epoch.waiting[s][n]);
      foreach (epoch.beats[s][n]) model.add_beat(s, epoch.beats[s][n]);
      model.timeouts[s].delete();
      foreach (epoch.timeouts[s][n]) begin
        model.timeouts[s].push_back(epoch.carry[s] + epoch.timeouts[s][n]);
      end
      foreach (epoch.ended_position[s][n]) begin
        for (int p = 0; p < epoch.ended_count[s][n]; p++) begin
          if (epoch.carry[s] + epoch.ended_position[s][n] + p >= model.beats[s].size())
            $fatal(1, "ended beats past the end of stream %0d", s);
          model.ended[s][epoch.carry[s]+epoch.ended_position[s][n]+p] = 1'b1;
        end
      end
    end
    model.run();
    foreach (model.unused_timeouts[n]) fail($sformatf("model: %s", model.unused_timeouts[n]));
    foreach (model.unmarked_ended[n]) fail($sformatf("model: %s", model.unmarked_ended[n]));
    check_ended_tags();
    check_case_records();
    check_carried(epoch);

    // The input counts that aborted records are checked against must give the full records
    foreach (model.records[n]) begin
      if (!model.is_accepted(model.record_job[n])) continue;
      counts = model.input_counts(model.record_job[n]);
      if (counts.framing_errors != model.records[n].framing_errors ||
          counts.tag_errors != model.records[n].tag_errors ||
          counts.input_saturations != model.records[n].input_saturations ||
          counts.flags[FLAG_TAG] != model.records[n].flags[FLAG_TAG] ||
          counts.flags[FLAG_INPUT_TIMEOUT] != model.records[n].flags[FLAG_INPUT_TIMEOUT]) begin
        fail($sformatf("model: input counts of job %0d differ from its record",
                       model.records[n].index));
      end
    end

    model.replay_downlink();
    foreach (model.problems[n]) fail($sformatf("model replay: %s", model.problems[n]));
    saturated_misses += model.all_misses - model.kept_misses;
    saturated_res_total += model.saturated_res;
    saturated_parts_total += model.saturated_parts;
    saturated_outputs_total += model.saturated_outputs;
    foreach (model.records[n]) begin
      if (model.jobs[model.record_job[n]].job.mode == MODE_DOWNLINK) begin
        downlink_output_saturations += longint'(model.records[n].output_saturations);
      end
    end
    llr_next = 0;
    pre_next = 0;
    rec_next = 0;
    channel_gate_live = 1'b0;
    channel_gate_hold = 1'b0;
    first_in.delete();
    first_in_stream.delete();
    last_out.delete();
    final_out_cycle.delete();
    res_out.delete();
    beats_out.delete();
    closed_job.delete();
    record_cycle.delete();
    closed_cycle.delete();
    aborted_records.delete();
    aborted_record_jobs.delete();
    in_count.delete();
    dropped_sof_cycle.delete();
    foreach (model.jobs[j]) begin
      first_in.push_back(-1);
      first_in_stream.push_back('{-1, -1, -1});
      last_out.push_back(-1);
      final_out_cycle.push_back(-1);
      res_out.push_back(0);
      beats_out.push_back(0);
      closed_job.push_back(1'b0);
      record_cycle.push_back(-1);
      closed_cycle.push_back(-1);
      in_count.push_back('{0, 0, 0});
    end
    re_in_cycle.delete();
    abort_edge = -1;
    in_waiting_at_abort = '{-1, -1, -1};
    abort_done_cycle = -1;
    abort_writes = 0;
    abort_wait_cycles = 0;
    for (int stream = 0; stream < NUM_OUT_STREAMS; stream++) begin
      offered_at_abort[stream] = 1'b0;
      beats_after_abort[stream] = 0;
      closing_beats[stream] = 0;
      open_job[stream] = -1;
    end
    records_in_epoch = 0;
    reads_in_epoch = 0;
    trigger_cycle = -1;
    first_deferred = 1 << 30;
  endfunction

  // Expected outputs of an epoch, for the accuracy reports
  function automatic void dump_model(int fd, int e);
    foreach (model.llr[n]) begin
      $fdisplay(fd, "llr %0d %0d %0d %h %h", e, model.jobs[model.llr[n].job].index,
                model.llr[n].re, model.llr[n].keep, model.llr[n].data[NARROW_W-1:0]);
    end
    foreach (model.pre[n]) begin
      $fdisplay(fd, "pre %0d %0d %0d %h", e, model.jobs[model.pre[n].job].index, model.pre[n].re,
                model.pre[n].data);
    end
    foreach (model.records[n]) $fdisplay(fd, "record %0d %h", e, model.records[n]);
  endfunction

  task automatic push_beats(epoch_data epoch);
    int id;
    source_base[STREAM_RX]   = u_rx_source.pushed - epoch.carry[STREAM_RX];
    source_base[STREAM_CHAN] = u_chan_source.pushed - epoch.carry[STREAM_CHAN];
    source_base[STREAM_SYM]  = u_sym_source.pushed - epoch.carry[STREAM_SYM];

    // Carried beats that the block took before this epoch's model existed
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int n = 0; n < epoch.carry[s]; n++) begin
        id = source_base[s] + n;
        if (taken_cycle[s].exists(id)) note_input(s, id, taken_cycle[s][id]);
      end
    end
    foreach (epoch.beats[STREAM_RX][n]) begin
      id = u_rx_source.push(
          epoch.beats[STREAM_RX][n].data,
          epoch.beats[STREAM_RX][n].user,
          epoch.beats[STREAM_RX][n].last
      );
    end
    foreach (epoch.beats[STREAM_CHAN][n]) begin
      id = u_chan_source.push(
          epoch.beats[STREAM_CHAN][n].data,
          epoch.beats[STREAM_CHAN][n].user,
          epoch.beats[STREAM_CHAN][n].last
      );
    end
    chan_last_id.delete();
    foreach (model.uses[STREAM_CHAN][n]) begin
      if (model.uses[STREAM_CHAN][n].job >= 0)
        chan_last_id[model.uses[STREAM_CHAN][n].job] = source_base[STREAM_CHAN] + n;
    end
    channel_gate_live = knob("rx_after_job_chan", 0) != 0;
    foreach (epoch.beats[STREAM_SYM][n]) begin
      id = u_sym_source.push(
          NARROW_W'(epoch.beats[STREAM_SYM][n].data),
          epoch.beats[STREAM_SYM][n].user,
          epoch.beats[STREAM_SYM][n].last
      );
    end
    pause_epoch = epoch;
    pause_epoch_start = cycle;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      pause_next[s] = 0;
      arm_pause(s);
    end
    timeout_write_next = 0;
  endtask

  // The epoch's next INPUT_TIMEOUT write, once its time from its reference has passed. It is
  // made from the epoch's loop, so an access of the loop in progress can delay it a few cycles.
  task automatic write_timeout_due(epoch_data epoch);
    int stream;
    int id;
    longint from;
    if (pause_epoch != epoch || !rst_ni || timeout_write_next >= epoch.write_value.size()) return;
    stream = epoch.write_stream[timeout_write_next];
    id = source_base[stream] + epoch.carry[stream] + epoch.write_position[timeout_write_next];
    from = gap_start(stream, id, epoch.write_ref[timeout_write_next]);
    if (from < 0 || cycle < from + longint'(epoch.write_cycles[timeout_write_next])) return;
    $display(
        "INPUT_TIMEOUT written to %0d at cycle %0d, %0d cycles from cycle %0d (stream %0d beat %0d)",
        epoch.write_value[timeout_write_next], cycle, cycle - from, from, stream,
        epoch.write_position[timeout_write_next]);
    reg_write(REG_INPUT_TIMEOUT, epoch.write_value[timeout_write_next]);
    timeout_write_next++;
  endtask

  // The beat after a gap waits at its source until the gap has passed, counted from its
  // reference, and is then offered at the next rising edge
  function automatic int pause_id(int stream);
    return source_base[stream] + pause_epoch.carry[stream] +
        pause_epoch.pause_position[stream][pause_next[stream]];
  endfunction

  function automatic void arm_pause(int stream);
    int id;
    id = -1;
    if (pause_epoch != null && pause_next[stream] < pause_epoch.pause_position[stream].size())
      id = pause_id(stream);
    case (stream)
      STREAM_RX: u_rx_source.pause_id = id;
      STREAM_CHAN: u_chan_source.pause_id = id;
      default: u_sym_source.pause_id = id;
    endcase
  endfunction

  // Cycle from which a gap before the beat with this source id is counted, or -1 while its
  // reference has not come
  function automatic longint gap_start(int stream, int id, int reference);
    if (reference >= 0) begin
      if (read_done.size() > read_base + reference) return read_done[read_base+reference];
    end else if (id == source_base[stream]) begin
      return pause_epoch_start;
    end else if (taken_cycle[stream].exists(id - 1)) begin
      return taken_cycle[stream][id-1];
    end
    return -1;
  endfunction

  always @(negedge clk_i) begin
    int id;
    int reference;
    longint from;
    if (pause_epoch != null && rst_ni) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (pause_next[s] >= pause_epoch.pause_position[s].size()) continue;
        id = pause_id(s);
        reference = pause_epoch.pause_ref[s][pause_next[s]];
        from = gap_start(s, id, reference);
        if (from >= 0 && cycle >= from + longint'(pause_epoch.pause_cycles[s][pause_next[s]])) begin
          $display("stream %0d: beat %0d held %0d cycles from cycle %0d, released at %0d", s,
                   id - source_base[s], pause_epoch.pause_cycles[s][pause_next[s]], from, cycle);
          pause_next[s]++;
          arm_pause(s);
        end
      end
    end
  end

  function automatic void hold_sources(bit rx_hold, bit chan_hold);
    u_rx_source.hold   = rx_hold;
    u_sym_source.hold  = rx_hold;
    u_chan_source.hold = chan_hold;
  endfunction

  // With rx_after_job_chan, a job's received vectors or layer symbols are offered only once the
  // block has taken the job's last channel beat. Each job waits for its own channel alone,
  // because a later job's channel can wait for the vectors of the job before it.
  function automatic bit waits_for_channel(int stream);
    int position;
    int job;
    if (stream == STREAM_RX) begin
      if (u_rx_source.queue.size() == 0) return 1'b0;
      position = u_rx_source.queue[0].id - source_base[stream];
    end else begin
      if (u_sym_source.queue.size() == 0) return 1'b0;
      position = u_sym_source.queue[0].id - source_base[stream];
    end
    if (position < 0 || position >= model.uses[stream].size()) return 1'b0;
    if (!model.beats[stream][position].user.sof) return 1'b0;
    job = model.uses[stream][position].job;
    return job >= 0 && chan_last_id.exists(job) &&
        !taken_cycle[STREAM_CHAN].exists(chan_last_id[job]);
  endfunction

  // The gate is applied on every falling edge, also while the epoch's loop waits in an APB
  // access, because a start beat may reach the head of its source in any cycle
  always @(negedge clk_i) begin
    if (channel_gate_live && model != null) begin
      u_rx_source.hold  = channel_gate_hold || waits_for_channel(STREAM_RX);
      u_sym_source.hold = channel_gate_hold || waits_for_channel(STREAM_SYM);
    end
  end

  function automatic bit is_abort(epoch_data epoch);
    return epoch != null && (epoch.kind == "abort" || epoch.kind == "abort_reset");
  endfunction

  // Streams and descriptors of an epoch that follows an abort, without a reset. With now set,
  // the descriptors are posted by an access whose setup phase is in the current cycle.
  task automatic start_after_abort(epoch_data epoch, bit now);
    logic error;
    build_model(epoch);
    $display("model: %0d LLR beats, %0d precoded beats, %0d records", model.llr.size(),
             model.pre.size(), model.records.size());
    epoch_live = 1'b1;
    hold_sources(knob("rx_after_job_chan", 0) != 0, 1'b0);
    push_beats(epoch);
    posted = deferred_posted + early_posted;
    if (now) begin
      while (posted < epoch.descs.size()) begin
        if (epoch.desc_index[posted] != desc_prod) $fatal(1, "descriptor index off the ring");
        for (int w = 0; w < DESC_BYTES / 8; w++) begin
          u_mem.write_word(DESC_BASE + 64'(DESC_BYTES * desc_prod + 8 * w),
                           epoch.descs[posted][64*w+:64]);
        end
        posted_slots.push_back(desc_prod);
        desc_prod = (desc_prod + 1) % desc_size;
        posted++;
      end
      u_apb.write(REG_DESC_PROD, desc_prod, error, 1'b1);
      if (error) fail("PSLVERR on the DESC_PROD write in the first cycle after ABORT_DONE");
    end
  endtask

  // The next epoch's first descriptor, posted ahead so that its fetch can meet the abort
  task automatic post_early(epoch_data epoch);
    if (epoch.desc_index[0] != desc_prod) $fatal(1, "descriptor index off the ring");
    for (int w = 0; w < DESC_BYTES / 8; w++) begin
      u_mem.write_word(DESC_BASE + 64'(DESC_BYTES * desc_prod + 8 * w), epoch.descs[0][64*w+:64]);
    end
    posted_slots.push_back(desc_prod);
    desc_prod = (desc_prod + 1) % desc_size;
    early_posted = 1;
    reg_write(REG_DESC_PROD, desc_prod);
  endtask

  // ABORT with ENABLE kept set. IRQ_ENABLE holds only ABORT_DONE while the abort runs, so irq_o
  // rises in the cycle that ABORT_DONE is set.
  task automatic start_abort(int e);
    logic [31:0] status;
    int id;
    aborting = 1'b1;
    records_before_abort = records_written;
    reg_write(REG_CTRL, (1 << CTRL_ENABLE) | (1 << CTRL_ABORT));
    $display(
        "abort written at cycle %0d (trigger at %0d), %0d output beats into epoch %0d; offered LLR %0d precoded %0d",
        abort_edge, trigger_cycle, outputs_seen, e, offered_at_abort[0], offered_at_abort[1]);

    // Beats carried over the abort must include the held first beat, offered by the abort's edge
    if (e + 1 < epochs.size()) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (epochs[e+1].carry[s] == 0) continue;
        if (!source_offered(s, source_pushed(s) - epochs[e+1].carry[s])) begin
          fail($sformatf("stream %0d: the held first beat was not offered by the abort", s));
        end else begin
          id = source_pushed(s) - epochs[e+1].carry[s];
          $display("stream %0d: held first beat offered before the abort, %s", s,
                   taken_cycle[s].exists(id) ? $sformatf("taken at %0d", taken_cycle[s][id])
                   : "not taken");
        end
      end
    end
    reg_read(REG_STATUS, status);
    if (!status[STATUS_ABORTING] && !irq) fail("STATUS.ABORTING clear after the ABORT write");
  endtask

  // Abort against the held beat, which is released so that, taken at once, it is taken
  // abort_beat_offset cycles from the abort's edge. That edge comes two cycles after the falling
  // edge on which the ABORT write starts, and a released beat is put on the port at the next
  // rising edge.
  task automatic abort_at_beat(int e);
    longint start;
    if (abort_beat_offset < -1) begin
      set_stop(abort_beat_stream, -1);
      start = cycle - 1 - longint'(abort_beat_offset);
      while (cycle < start) @(negedge clk_i);
    end else if (abort_beat_offset == -1) begin
      set_stop(abort_beat_stream, -1);
    end else begin
      beat_release_cycle = cycle + 1 + longint'(abort_beat_offset);
    end
    start_abort(e);
  endtask

  function automatic bit written_between(logic [31:0] value, int low, int high, int modulo);
    for (int n = low; n <= high; n++) if (value == n % modulo) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit record_checked(int j);
    for (int n = 0; n < rec_next; n++) if (model.record_job[n] == j) return 1'b1;
    return 1'b0;
  endfunction

  // Jobs whose descriptor read was never made, or ended with its last beat in the abort write's
  // cycle or in the three cycles before it (the descriptor is checked in those three cycles), are
  // not aborted. They move to the front of the next epoch with their beats, which still wait at
  // the sources.
  function automatic void defer_unread(epoch_data epoch, epoch_data next);
    int accepted;
    int discarded;
    int deferred;
    int position;
    int count;
    discarded = 0;

    // A rejected descriptor halts the ring, which this count does not follow
    foreach (model.jobs[j]) if (!model.is_accepted(j)) return;
    accepted = 0;
    for (int n = read_base; n < read_done.size(); n++) begin
      if (read_done[n] < abort_edge - DescCheckCycles) accepted++;
      else if (read_done[n] <= abort_done_cycle) discarded++;
    end
    if (accepted >= model.jobs.size()) return;
    deferred = accepted;
    first_deferred = deferred;
    $display("abort: %0d of %0d descriptors accepted, %0d read discarded, job %0d on in the next epoch",
             deferred, model.jobs.size(), discarded, model.jobs[deferred].index);
    for (int j = deferred; j < model.jobs.size(); j++) begin
      if (record_checked(j)) begin
        fail($sformatf("record of job %0d, whose descriptor read ended after the abort",
                       model.jobs[j].index));
      end
    end
    if (discarded > 1) fail($sformatf("%0d descriptor reads ended during the abort", discarded));

    // Discarded read made again, descriptors already in the ring
    if (discarded > 0) begin
      position = posted_slots.size() - early_posted - (posted - deferred);
      if (position >= 0 && position < posted_slots.size())
        posted_slots.insert(position, posted_slots[position]);
    end
    if (next == null || next.kind != "abort") return;
    deferred_posted = posted > deferred ? posted - deferred : 0;
    for (int n = epoch.descs.size() - 1; n >= deferred; n--) begin
      next.descs.push_front(epoch.descs[n]);
      next.desc_index.push_front(epoch.desc_index[n]);
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      position = model.beats[s].size();
      foreach (model.uses[s][p]) begin
        if (model.uses[s][p].job >= deferred) begin
          position = p;
          break;
        end
      end
      count = model.beats[s].size() - position;
      if (count > next.carry[s]) next.carry[s] = count;
    end
  endfunction

  // A record of the abort may still wait for room in a full completion ring at ABORT_DONE.
  // Software drains the ring only now, and the waiting records must then come in descriptor order
  // with the contents they had at the abort.
  task automatic drain_full_ring();
    int last;
    last = -1;
    for (int n = rec_next; n < model.records.size(); n++) begin
      if (model.record_job[n] >= first_deferred) continue;
      if (model.records[n].status != STATUS_OK || stopped_by_abort(model.record_job[n])) last = n;
    end
    if (last < 0 || (records_written + 1) % cpl_size != cpl_cons) return;
    $display("ABORT_DONE with the completion ring full and records %0d to %0d of the epoch waiting",
             rec_next, last);
    for (int n = 0; n < knob("watchdog", 20000) && rec_next <= last; n++) begin
      if ((records_written + 1) % cpl_size == cpl_cons && !write_open) begin
        cpl_cons = records_written % cpl_size;
        reg_write(REG_CPL_CONS, cpl_cons);
      end
      @(negedge clk_i);
    end
    while (write_open) @(negedge clk_i);
    if (rec_next <= last) begin
      fail("records of the abort not written after the completion ring was drained");
    end
    check_aborted_records();
  endtask

  // Register checks once irq_o shows ABORT_DONE, and the start of the next epoch
  task automatic finish_abort(int e, epoch_data next);
    logic [31:0] status;
    logic [31:0] irq_status;
    logic [31:0] consumer;
    longint took;
    bit now;
    int job;
    int written_at_done;
    int refetched;
    int consumer_expected;
    logic [31:0] count;
    abort_done_cycle = cycle;
    defer_unread(epochs[e], next);
    if (knob("expect_deferred", 0) != 0 && first_deferred >= model.jobs.size())
      fail("every descriptor of the epoch was accepted before the abort, the case needs one read discarded");
    if (next != null && next.kind == "abort") begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        next.waiting[s].delete();
        for (int n = model.beats[s].size() - next.carry[s]; n < model.beats[s].size(); n++) begin
          next.waiting[s].push_back(model.beats[s][n]);
        end
      end
    end
    written_at_done = records_written;
    took = abort_done_cycle - abort_edge;
    $display(
        "ABORT_DONE at cycle %0d, %0d cycles after the write, %0d of them waiting on streams or memory",
        cycle, took, abort_wait_cycles);
    // Four cycles allow for the testbench noticing irq_o behind an APB access of its own
    if (took > longint'(ABORT_DRAIN_CYCLES) + abort_wait_cycles + 4) begin
      fail($sformatf(
           "abort took %0d cycles, over %0d plus %0d cycles of output backpressure or open bursts",
           took,
           ABORT_DRAIN_CYCLES,
           abort_wait_cycles
           ));
    end
    check_aborted_records();
    drain_full_ring();
    for (int j = 0; j < knob("complete_before_abort", 0) && j < model.jobs.size(); j++) begin
      if (stopped_by_abort(j)) begin
        fail($sformatf(
             "job %0d was still running at the abort, the case needs it complete",
             model.jobs[j].index
             ));
      end
    end

    // Records still to come must be those of jobs complete at the abort's edge. Every aborted
    // job's record and every rejected descriptor's record comes before ABORT_DONE.
    for (int n = rec_next; n < model.records.size(); n++) begin
      job = model.record_job[n];
      if (job >= first_deferred) continue;
      if (model.records[n].status != STATUS_OK || stopped_by_abort(job)) begin
        fail($sformatf(
             "ABORT_DONE before the record of job %0d (%s)",
             model.records[n].index,
             model.records[n].status != STATUS_OK ? "rejected descriptor" : "aborted"
             ));
      end else begin
        $display("job %0d complete at the abort, its record follows ABORT_DONE",
                 model.records[n].index);
        if (knob("dropped_first_job", -1) == int'(model.records[n].index) &&
            first_in[job] >= 0 && last_out[job] >= 0)
          check_dropped_first(job);
        late_records.push_back(model.records[n]);
        late_first_in.push_back(first_in[job]);
        late_last_out.push_back(last_out[job]);
        late_inputs.push_back(first_inputs(job));
      end
    end
    rec_next = model.records.size();
    late_boundary = records_written + late_records.size();
    for (int stream = 0; stream < NUM_OUT_STREAMS; stream++) begin
      if (open_job[stream] >= 0) begin
        fail($sformatf(
             "ABORT_DONE with a %s packet of job %0d left open",
             stream == 0 ? "LLR" : "precoded",
             model.jobs[open_job[stream]].index
             ));
      end
    end
    for (int tag = 0; tag < 256; tag++) cancelled_carry[tag] = model.cancelled[tag];
    foreach (model.jobs[j]) if (stopped_by_abort(j)) cancelled_carry[model.jobs[j].job.tag] = 1'b1;
    read_base = 0;
    while (read_base < read_done.size() && read_done[read_base] <= abort_done_cycle) read_base++;

    // Registers, and with the case's knob the next jobs in the first cycle after ABORT_DONE
    now = knob("abort_first_cycle", 0) != 0 && next != null && next.kind == "abort";
    if (now) begin
      $display("descriptors and beats of epoch %0d in the first cycle after ABORT_DONE", e + 1);
      start_after_abort(next, 1'b1);
    end
    reg_read(REG_STATUS, status);
    if (status[STATUS_ABORTING]) fail("STATUS.ABORTING still set with ABORT_DONE");
    reg_read(REG_IRQ_STATUS, irq_status);
    check_job_done(irq_status, cycle - 1);
    note_timeout_irq(irq_status);
    if (!irq_status[IRQ_ABORT_DONE]) fail("irq_o high without IRQ_STATUS.ABORT_DONE");
    if (written_at_done > records_before_abort && !irq_status[IRQ_JOB_DONE]) begin
      fail("records written during the abort without IRQ_STATUS.JOB_DONE");
    end
    if (!now) begin
      // A record that follows ABORT_DONE may be counted by the time of the read
      reg_read(REG_JOBS_DONE, count);
      if (!written_between(count, written_at_done, records_written, 1 << 30)) begin
        fail($sformatf(
             "JOBS_DONE after the abort reads %0d, %0d to %0d records written",
             count,
             written_at_done,
             records_written
             ));
      end
      reg_read(REG_CPL_PROD, count);
      if (!written_between(count, written_at_done, records_written, cpl_size)) begin
        fail($sformatf(
             "CPL_PROD after the abort reads %0d, %0d to %0d records written",
             count,
             written_at_done,
             records_written
             ));
      end
      // A fetch that met the abort was discarded and is made again. With an error record
      // written, the ring stays halted on the rejected descriptor until software restarts it.
      // The refetch may already have been accepted by the time of the read.
      reg_read(REG_DESC_CONS, consumer);
      consumer_expected = first_deferred < model.jobs.size() ?
          epochs[e].desc_index[first_deferred] : (desc_prod - early_posted + desc_size) % desc_size;
      refetched = read_done.size() - read_base;
      if (pending_errors.size() > 0) begin
        if (!status[STATUS_HALTED]) fail("STATUS.HALTED cleared by the abort");
      end else if (!written_between(32'(consumer[15:0]), consumer_expected,
                                    consumer_expected + refetched, desc_size)) begin
        fail($sformatf(
             "DESC_CONS %0d after the abort, expected %0d with %0d fetches since",
             consumer[15:0],
             consumer_expected,
             refetched
             ));
      end
      if (early_posted != 0 && first_deferred >= model.jobs.size())
        posted_slots.push_back(posted_slots[posted_slots.size()-1]);
    end
    reg_write(REG_IRQ_STATUS, 1 << IRQ_ABORT_DONE);
    reg_write(REG_IRQ_ENABLE, knob("irq_poll", 0) != 0 ? 32'h0 : 32'h7);
    abort_done = 1'b1;
  endtask

  task automatic release_late(epoch_data epoch);
    int stream;
    int id;
    stream = knob("late_desc_stream", 0);
    id = source_base[stream] + knob("late_desc_beat", 0);
    if (late_offered < 0 && source_offered(stream, id)) late_offered = cycle;
    if (late_offered < 0 || cycle < late_offered + longint'(knob("late_desc_delay", 0))) return;
    late_released = 1'b1;
    $display(
        "descriptors from position %0d posted at cycle %0d, beat %0d of stream %0d offered at %0d, %s",
        knob("late_desc", -1), cycle, knob("late_desc_beat", 0), stream, late_offered,
        taken_cycle[stream].exists(id) ? $sformatf("taken at %0d", taken_cycle[stream][id])
        : "not taken");
    post_descriptors(epoch);
  endtask

  // Runs epoch e until its outputs and records are complete or the next epoch's trigger
  task automatic run_epoch(int e);
    epoch_data epoch;
    epoch_data next;
    bit after_reset;
    bit first_cycle;
    bit pushed_early;
    bit started;
    longint release_cycle;
    longint next_cons_update;
    longint epoch_start;
    longint status_poll;
    longint next_poll;
    longint hold_end;
    logic [31:0] status;
    bit stop;
    bit fired;
    bit stream_hold;

    epoch = epochs[e];
    next = (e + 1 < epochs.size()) ? epochs[e+1] : null;
    after_reset = epoch.kind != "abort";
    started = epoch.kind == "abort" && knob("abort_first_cycle", 0) != 0;
    first_cycle = knob("first_cycle", 0) != 0;
    pushed_early = 1'b0;
    $display("epoch %0d (%s): %0d descriptors, %0d/%0d/%0d rx/chan/sym beats", e, epoch.kind,
             epoch.descs.size(), epoch.beats[STREAM_RX].size(), epoch.beats[STREAM_CHAN].size(),
             epoch.beats[STREAM_SYM].size());

    if (after_reset) begin
      assert_reset();
      read_base = 0;
      deferred_posted = 0;
      for (int tag = 0; tag < 256; tag++) cancelled_carry[tag] = 1'b0;
    end
    if (!started) begin
      build_model(epoch);
      $display("model: %0d LLR beats, %0d precoded beats, %0d records", model.llr.size(),
               model.pre.size(), model.records.size());
    end

    bit_order_pending = have_bit_order && knob("bit_order_from", 0) > 0;
    late_released = !(e == knob("late_desc_epoch", 0) && knob("late_desc", -1) >= 0);
    late_offered = -1;
    if (after_reset) begin
      posted = 0;
      posted_slots.delete();
      if (first_cycle) begin
        push_beats(epoch);
        pushed_early = 1'b1;
        hold_sources(knob("rx_after_job_chan", 0) != 0, 1'b0);
        epoch_live = 1'b1;
      end
      release_reset(first_cycle);
      program_block();
    end else if (started) begin
      pushed_early = 1'b1;
    end else begin
      posted = deferred_posted + early_posted;
    end
    early_posted = 0;
    deferred_posted = 0;
    aborting = 1'b0;
    abort_done = 1'b0;
    epoch_live = 1'b1;
    outputs_seen = 0;
    watched = next;
    trigger_cycle = -1;
    fired = 1'b0;

    // Only ABORT_DONE raises irq_o up to the next abort's end
    if (is_abort(next)) reg_write(REG_IRQ_ENABLE, 1 << IRQ_ABORT_DONE);

    // Streams, held back where the case asks
    if (!pushed_early) begin
      hold_sources(knob("rx_after_chan", 0) != 0 || knob("rx_after_job_chan", 0) != 0 || knob(
                   "stream_delay", 0) != 0, knob("stream_delay", 0) != 0);
      channel_gate_hold = knob("stream_delay", 0) != 0;
      push_beats(epoch);
    end

    // An abort placed against a beat holds that beat back at its source
    if (next != null && next.at_event == "beat") begin
      abort_beat_stream = next.at_args[0];
      abort_beat_id = source_base[abort_beat_stream] + next.at_args[1];
      abort_beat_offset = next.at_args[2];
      set_stop(abort_beat_stream, abort_beat_id);
    end
    post_descriptors(epoch);
    release_cycle = cycle + longint'(knob("stream_delay", 0));
    next_cons_update = cycle + longint'(knob("cpl_hold", 0));
    last_progress = cycle;
    epoch_start = cycle;
    status_poll = cycle;
    next_poll = (cycle + 63) / 64 * 64;
    hold_end = epoch_start + longint'(epoch.llr_hold);
    if (e > 0) begin
      llr_hold_done   = 1'b0;
      u_llr_sink.hold = epoch.llr_hold > 0;
    end
    if (next != null && next.at_event == "cycle") trigger_cycle = cycle;

    stop = 1'b0;
    while (!stop) begin
      @(negedge clk_i);

      // LLR sink held from the start, up to a time or up to a while after the abort. Later
      // epochs hold it for their own time.
      if (e > 0 && epoch.llr_hold > 0 && !llr_hold_done) begin
        u_llr_sink.hold = cycle < hold_end;
        llr_hold_done   = !u_llr_sink.hold;
      end
      if (e == 0 && !llr_hold_done) begin
        if (knob("llr_hold", 0) > 0) begin
          u_llr_sink.hold = cycle < epoch_start + longint'(knob("llr_hold", 0));
          llr_hold_done   = !u_llr_sink.hold;
        end else if (knob("llr_hold_abort", -1) >= 0) begin
          u_llr_sink.hold =
              !(abort_edge >= 0 && cycle >= abort_edge + longint'(knob("llr_hold_abort", -1)));
          llr_hold_done = !u_llr_sink.hold;
        end
      end

      stream_hold = !pushed_early && knob("stream_delay", 0) != 0 && cycle < release_cycle;
      channel_gate_hold = stream_hold;
      if (channel_gate_live) begin
        u_chan_source.hold = stream_hold;
      end else if (!pushed_early) begin
        hold_sources(stream_hold || (knob("rx_after_chan", 0) != 0 && !u_chan_source.idle()),
                     stream_hold);
      end
      if (!late_released) release_late(epoch);
      write_timeout_due(epoch);
      if (posted < epoch.descs.size() && cycle % 64 == 0) post_descriptors(epoch);
      if (is_abort(
              next
          ) && knob(
              "desc_early", -1
          ) >= 0 && early_posted == 0 && !aborting && outputs_seen >= knob(
              "desc_early", -1
          ))
        post_early(next);
      if (aborting) begin
        if (irq && !abort_done) finish_abort(e, next);
      end else if (knob("irq_poll", 0) != 0) begin
        if (irq) fail("irq_o high with every IRQ_ENABLE bit clear");

        // A poll whose tick went to a descriptor post or another access is made late, not
        // skipped, because posts repeat on every tick while the descriptor ring is full
        if (cycle >= next_poll) begin
          next_poll = (cycle / 64 + 1) * 64;
          service_irq(1'b1);
        end
      end else if (irq) begin
        service_irq(1'b0);
      end
      if (knob("cpl_hold", 0) != 0 && cycle >= next_cons_update &&
          !(knob("cpl_until_abort", 0) != 0 && is_abort(next))) begin
        reg_write(REG_CPL_CONS, records_written % cpl_size);
        cpl_cons = records_written % cpl_size;
        next_cons_update = cycle + longint'(knob("cpl_hold", 0));
      end

      // While the abort runs, ABORTING and ABORT_DONE change in the same cycle
      if (aborting && !abort_done && knob(
              "abort_first_cycle", 0
          ) == 0 && cycle >= status_poll + 32) begin
        status_poll = cycle;
        reg_read(REG_STATUS, status);
        if (!status[STATUS_ABORTING] && !irq) begin
          fail("STATUS.ABORTING clear while IRQ_STATUS.ABORT_DONE is not set");
        end
      end

      // The next epoch's trigger
      if (next != null && !fired) begin
        if (next.at_event == "out" && outputs_seen >= next.at_args[0] && trigger_cycle < 0) begin
          trigger_cycle = cycle;
        end
        if (next.at_event == "idle" && epoch_complete() && trigger_cycle < 0) begin
          trigger_cycle = cycle;
        end
        if (next.at_event == "beat" && trigger_cycle < 0 && source_at_stop(next.at_args[0])) begin
          trigger_cycle = cycle;
        end
        if (trigger_cycle >= 0 && cycle >= trigger_cycle + longint'(next.at_delay)) begin
          fired = 1'b1;
          if (next.kind == "reset") begin
            // A timeout shortly before the reset has no record, so IRQ_STATUS is read first
            if (knob("irq_read_before_reset", 0) != 0) begin
              reg_read(REG_IRQ_STATUS, status);
              note_timeout_irq(status);
              $display("IRQ_STATUS %h before the reset", status);
            end
            $display("reset at cycle %0d after %0d output beats", cycle, outputs_seen);
            stop = 1'b1;
          end else if (next.at_event == "beat") begin
            abort_at_beat(e);
          end else begin
            start_abort(e);
          end
        end
      end

      // Second ABORT write while the first runs
      if (aborting && !abort_done && abort_writes == 1 && knob(
              "abort_again", 0
          ) > 0 && cycle >= abort_edge + longint'(knob(
              "abort_again", 0
          ))) begin
        reg_write(REG_CTRL, (1 << CTRL_ENABLE) | (1 << CTRL_ABORT));
        $display("abort written again at cycle %0d", cycle);
      end

      // Reset in the middle of the abort's drain
      if (aborting && !abort_done && next.kind == "abort_reset" && abort_edge >= 0 &&
          cycle >= abort_edge + longint'(next.reset_after)) begin
        $display("reset at cycle %0d, %0d cycles into the abort", cycle, cycle - abort_edge);
        check_aborted_records();
        stop = 1'b1;
      end

      if (aborting && abort_done) stop = 1'b1;
      if (!aborting && epoch_complete() && !repeat_due() && (next == null || next.kind == "start"))
        stop = 1'b1;
      if (!aborting && !fired && epoch_complete() && next != null && next.kind != "start" &&
          !(next.at_event inside {"idle", "cycle"})) begin
        fail($sformatf("epoch %0d completed before its %s trigger", e, next.kind));
        stop = 1'b1;
      end
    end
    if (!aborting && epoch_complete()) check_ended_dropped();
    watched = null;
  endtask

  function automatic void note_timeout_irq(logic [31:0] status);
    if (status[IRQ_INPUT_TIMEOUT]) timeout_irq_seen = 1'b1;
    if (timeout_record_seen && !timeout_irq_seen) begin
      fail("IRQ_STATUS.INPUT_TIMEOUT clear after the record of a job ended by the timeout");
      timeout_record_seen = 1'b0;
    end
  endfunction

  // IRQ_STATUS.INPUT_TIMEOUT is set once a case's timeout has ended an input, and never without
  task automatic check_timeout_irq();
    logic [31:0] status;
    bit expected;
    reg_read(REG_IRQ_STATUS, status);
    note_timeout_irq(status);
    note_error_bit(status[IRQ_ERROR], cycle - 1);
    expected = 1'b0;
    foreach (epochs[e]) begin
      for (int s = 0; s < NUM_STREAMS; s++) if (epochs[e].timeouts[s].size() > 0) expected = 1'b1;
    end
    if (timeout_irq_seen != expected) begin
      fail($sformatf("IRQ_STATUS.INPUT_TIMEOUT %s", expected ?
                     "never set, the case ends an input by the timeout" :
                     "set with no input timeout in the case"));
    end
  endtask

  // Drain, final register and port checks
  task automatic final_checks();
    logic [31:0] data;
    int named;
    int fetch;
    int repeats;
    int needed;
    repeat (300) @(negedge clk_i);

    // A slow memory can hold the last record's write response past the drain, and JOBS_DONE and
    // CPL_PROD count a record only from its response
    for (int n = 0; n < knob("watchdog", 20000) && (write_open || read_open); n++) @(negedge clk_i);
    if (write_open || read_open) fail("AXI4 burst still open at the end");
    repeat (8) @(negedge clk_i);
    if (knob("irq_poll", 0) != 0) service_irq(1'b1);
    while (irq) begin
      service_irq(1'b0);
      @(negedge clk_i);
    end
    if (!epoch_complete()) fail("outputs or records missing at the end");
    if (repeat_due()) begin
      fail($sformatf("no second record for rejected descriptor %0d left under DESC_CONS",
                     repeat_record.index));
    end
    check_timeout_irq();
    if (late_records.size() > 0) begin
      fail($sformatf("%0d status-0 records of complete jobs never written after an abort",
                     late_records.size()));
    end
    named = (knob("cut_job", -1) >= 0 ? 1 : 0) + (knob("next_job", -1) >= 0 ? 1 : 0);
    if (case_records_found != named) begin
      fail($sformatf(
           "model: %0d of the %0d records named by the case found", case_records_found, named));
    end
    if (pending_errors.size() != 0) begin
      fail($sformatf("%0d error records without an ERROR interrupt", pending_errors.size()));
    end
    reg_expect(REG_JOBS_DONE, records_written, "JOBS_DONE");
    reg_expect(REG_CPL_PROD, records_written % cpl_size, "CPL_PROD");
    reg_read(REG_STATUS, data);
    if (data[STATUS_BUSY] || data[STATUS_HALTED] || data[STATUS_ABORTING]) begin
      fail($sformatf("STATUS %h at the end", data));
    end

    // A fetch that the halt of a failed record write meets is discarded and made again
    // (interface specification, Concurrent requests), so each error response allows one repeat
    // of the read before it. Each repeated rejection adds one more.
    fetch = 0;
    repeats = 0;
    foreach (u_mem.reads[n]) begin
      if (fetch < posted_slots.size() &&
          u_mem.reads[n] == DESC_BASE + 64'(DESC_BYTES * posted_slots[fetch])) begin
        fetch++;
      end else if (n > 0 && repeats < write_error_halts + rejection_repeats &&
                   u_mem.reads[n] == u_mem.reads[n-1]) begin
        repeats++;
        $display("fetch %0d at %h made again after a record write error or a rejection", n,
                 u_mem.reads[n]);
      end else begin
        if (fetch < posted_slots.size()) begin
          fail($sformatf(
               "fetch %0d at %h, expected ring slot %0d", n, u_mem.reads[n], posted_slots[fetch]));
        end
        break;
      end
    end
    if (u_mem.reads.size() != posted_slots.size() + repeats) begin
      fail($sformatf(
           "%0d descriptor fetches for %0d descriptors", u_mem.reads.size(), posted_slots.size()));
    end
    foreach (u_mem.protocol_messages[n]) fail($sformatf("AXI4: %s", u_mem.protocol_messages[n]));
    $display(
        "AXI4: %0d write bursts, %0d W beats taken ahead of their address, %0d addresses after WLAST",
        u_mem.write_bursts, u_mem.early_write_beats, u_mem.late_addresses);
    needed = knob("axi_min_early_beats", 0);
    if (u_mem.early_write_beats < needed) begin
      fail($sformatf(
           "%0d W beats taken ahead of their address, the case needs %0d",
           u_mem.early_write_beats,
           needed
           ));
    end
    needed = knob("axi_min_late_addresses", 0);
    if (u_mem.late_addresses < needed) begin
      fail($sformatf(
           "%0d addresses taken after WLAST, the case needs %0d", u_mem.late_addresses, needed));
    end
    check_invariant();
  endtask

  // Misses in saturated components of t are left out. A case on a channel meant to saturate t
  // names the REs and output saturations it needs, so that it cannot pass without them.
  function automatic void check_invariant();
    int misses;
    misses = int'(invariant_failures) - saturated_misses;
    if (saturated_res_total != 0) begin
      $display(
          "model: t saturated in %0d REs, %0d components, %0d REs with output saturations, %0d output saturations in downlink records, %0d invariant misses in saturated components only",
          saturated_res_total, saturated_parts_total, saturated_outputs_total,
          downlink_output_saturations, saturated_misses);
    end
    if (misses != 0) begin
      fail($sformatf(
           "model residual invariant failed %0d of %0d times outside saturated components of t",
           misses,
           invariant_checks
           ));
    end
    if (saturated_res_total < knob("min_saturated_res", 0)) begin
      fail($sformatf(
           "t saturated in %0d REs, the case needs %0d",
           saturated_res_total,
           knob(
               "min_saturated_res", 0
           )
           ));
    end
    if (downlink_output_saturations < longint'(knob("min_output_saturations", 0))) begin
      fail($sformatf(
           "%0d output saturations in downlink records, the case needs %0d",
           downlink_output_saturations,
           knob(
               "min_output_saturations", 0
           )
           ));
    end
  endfunction

  task automatic report_performance();
    longint cycles;
    real throughput;
    int re_total;
    re_total = 0;
    foreach (model.jobs[j]) re_total += int'(model.jobs[j].job.re_count);
    cycles = last_llr_cycle - first_rx_cycle + 1;
    throughput = real'(model.llr.size() > 0 ? re_total : 0) / real'(cycles);
    $display(
        "perf %s: %0d REs, %0d cycles from first rx beat to last LLR beat, %.4f RE/cycle (target 0.31)",
        case_name, re_total, cycles, throughput);
    $display(
        "perf %s: worst latency %0d cycles from last input beat to last LLR beat (RE %0d, target 640)",
        case_name, worst_latency, worst_latency_re);
    foreach (model.jobs[j]) begin
      $display(
          "perf %s: job %0d: %0d REs, first rx beat %0d, last output beat %0d, channel beats %0d to %0d",
          case_name, model.jobs[j].job.index, model.jobs[j].job.re_count,
          first_in_stream[j][STREAM_RX], last_out[j], first_in_stream[j][STREAM_CHAN],
          last_chan_in.exists(j) ? last_chan_in[j] : -1);
    end
    if (knob("perf_check", 0) != 0) begin
      if (throughput < 0.31) fail($sformatf("throughput %.4f below 0.31", throughput));
      if (worst_latency > 640) fail($sformatf("latency %0d above 640", worst_latency));
    end
  endtask

  task automatic report_latency();
    longint sorted[$];
    longint total;
    total  = 0;
    sorted = latencies;
    sorted.sort();
    foreach (sorted[n]) total += sorted[n];
    if (sorted.size() == 0) begin
      fail("no RE latency measured");
      return;
    end
    $display("latency %s: %0d REs, min %0d, median %0d, mean %0d, max %0d cycles", case_name,
             sorted.size(), sorted[0], sorted[sorted.size()/2], total / longint'(sorted.size()),
             sorted[sorted.size()-1]);
    $display("latency %s: received vectors refused for up to %0d cycles in a row", case_name,
             longest_rx_stall);

    // Backpressure must have reached the ingress, or the result path never filled
    if (longest_rx_stall < knob("expect_rx_stall", 0)) begin
      fail($sformatf(
           "received vectors refused for at most %0d cycles in a row, expected %0d",
           longest_rx_stall,
           knob(
               "expect_rx_stall", 0
           )
           ));
    end
  endtask

  task automatic finish_test();
    if (out_dump_fd != 0) $fclose(out_dump_fd);
    if (errors == 0) begin
      $display("PASS %s", case_name);
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", case_name, errors);
      $display("FAIL");
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    string path;
    string dump_path;
    int dump_fd;
    int unsigned seed;
    int error_slot;
    abort_edge = -1;
    abort_writes = 0;
    abort_wait_cycles = 0;
    abort_beat_stream = 0;
    abort_beat_id = -1;
    abort_beat_offset = 0;
    beat_release_cycle = -1;
    trigger_cycle = -1;
    records_in_epoch = 0;
    reads_in_epoch = 0;
    write_addresses = 0;
    late_boundary = 0;
    write_error_halts = 0;
    repeat_armed = 1'b0;
    rejection_repeats = 0;
    restart_edge = -1;
    moved_rejection = -1;
    channel_gate_live = 1'b0;
    channel_gate_hold = 1'b0;
    rx_stall_run = 0;
    read_open = 1'b0;
    write_open = 1'b0;
    ar_valid_before = 1'b0;
    longest_rx_stall = 0;
    if (!$value$plusargs("case=%s", path)) $fatal(1, "no +case=<file>");
    input_log = $test$plusargs("input_log");
    if ($value$plusargs("out_dump=%s", dump_path)) begin
      out_dump_fd = $fopen(dump_path, "w");
      if (out_dump_fd == 0) $fatal(1, "cannot write %s", dump_path);
    end
    load_case(path);
    $display("case %s from %s", case_name, path);

    // Model only: write the expected outputs and stop
    if ($value$plusargs("model_dump=%s", dump_path)) begin
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) $fatal(1, "cannot write %s", dump_path);
      foreach (epochs[e]) begin
        build_model(epochs[e]);
        dump_model(dump_fd, e);
      end
      $fclose(dump_fd);
      check_invariant();
      finish_test();
    end

    seed = knob("seed", 1);
    u_rx_source.seed(seed);
    u_chan_source.seed(seed);
    u_sym_source.seed(seed);
    u_llr_sink.seed(seed);
    u_pre_sink.seed(seed);
    u_mem.seed(seed);
    u_rx_source.gap_percent = knob("rx_gap", 0);
    u_chan_source.gap_percent = knob("chan_gap", 0);
    u_sym_source.gap_percent = knob("sym_gap", 0);
    u_llr_sink.stall_percent = knob("llr_bp", 0);
    u_pre_sink.stall_percent = knob("pre_bp", 0);
    u_mem.latency_max = knob("axi_latency", 4);
    u_mem.write_error_burst = knob("write_error_record", -1);
    u_mem.ar_gap = knob("axi_ar_gap", 30);
    u_mem.r_gap = knob("axi_r_gap", 30);
    u_mem.aw_gap = knob("axi_aw_gap", 30);
    u_mem.w_gap = knob("axi_w_gap", 30);
    u_mem.b_gap = knob("axi_b_gap", 0);
    u_mem.gap_length = knob("axi_gap_length", 1);
    u_mem.aw_rule = knob("axi_aw_rule", 0);
    u_mem.w_ahead = knob("axi_w_ahead", 0) != 0;
    u_mem.decerr = knob("axi_decerr", 0) != 0;
    u_mem.read_error_beat = knob("axi_read_error_beat", -1);
    desc_size = knob("desc_size", 16);
    cpl_size = knob("cpl_size", 64);
    if (knob("read_error_index", -1) >= 0) begin
      error_slot = knob("read_error_index", -1) % desc_size;
      u_mem.read_error_addr = DESC_BASE + 64'(DESC_BYTES) * 64'(error_slot);
    end

    for (int e = 0; e < epochs.size(); e++) run_epoch(e);
    final_checks();
    if (knob("perf", 0) != 0) report_performance();
    if (knob("latency_report", 0) != 0) report_latency();
    finish_test();
  end

  /* verilator lint_on BLKSEQ */
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
