// Input streams of the block, assembled into REs for the dispatcher and columns for the
// channel buffer. Received vectors (uplink jobs) and layer symbols (downlink jobs) share the
// RE output and take the jobs in slot order, while channel columns follow their own slot
// pointer. Each stream has its own framer for job starts, tags, TLAST and the input timeout.
// Here we align the received vectors, zero inactive antennas and layers, and keep the
// statistics of each slot.
// On an abort both pointers step past the aborted jobs, as if their input had ended. Each
// stream keeps its own set of cancelled tags: an abort or a rejection cancels a tag on all
// three, and the input timeout cancels the ended job's tag on its own stream. The framers drop
// every beat of an aborted job's tag or of a tag cancelled on their stream as it arrives.
module ldg_ingress
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT,
    parameter type wide_in_t = ldg_pkg::wide_in_t,
    parameter type narrow_in_t = ldg_pkg::narrow_in_t
) (
    input logic clk_i,
    input logic rst_ni,

    input job_slots_t job_i,
    input abort_t     abort_i,

    input  wide_in_t   rx_i,
    output logic       rx_tready_o,
    input  wide_in_t   chan_i,
    output logic       chan_tready_o,
    input  narrow_in_t sym_i,
    output logic       sym_tready_o,

    output re_t  re_o,
    output logic re_valid_o,
    input  logic re_ready_i,

    output column_write_t col_o,
    output logic          col_valid_o,
    input  logic          col_ready_i,

    input logic             cancel_valid_i,
    input logic [TAG_W-1:0] cancel_tag_i,
    input logic             uncancel_valid_i,
    input logic [TAG_W-1:0] uncancel_tag_i,

    output ingress_stats_t [NUM_SLOTS-1:0] stats_o,
    output logic           [NUM_SLOTS-1:0] stats_pending_o,

    output logic [2:0]             start_beat_o,
    output logic [2:0]             first_beat_o,
    output logic [2:0][SLOT_W-1:0] first_slot_o,

    input  logic [INPUT_TIMEOUT_W-1:0] input_timeout_i,
    output logic                       timeout_o,

    output logic abort_idle_o
);

  localparam int unsigned SatCountW = $clog2(2 * MAX_ANT + 1);

  if (CFG.max_antennas > MAX_ANT || CFG.max_layers != MAX_LAYERS) begin : gen_size_check
    $error("ldg_ingress: built for at most MAX_ANT antennas and for MAX_LAYERS layers");
  end

  // Streams, in the order of start_beat_o
  localparam int unsigned NumStreams = 3;
  localparam int unsigned RxStream = 0;
  localparam int unsigned ChanStream = 1;
  localparam int unsigned SymStream = 2;

  // Cancelled tags per stream, updated below the framers
  logic [NumStreams-1:0][2**TAG_W-1:0] cancelled_q;
  logic [NumStreams-1:0][2**TAG_W-1:0] cancelled_d;

  // Tags of aborted jobs. A slot keeps its tag while its abort bit is set, because no job is
  // loaded during an abort.
  logic [2**TAG_W-1:0] aborted_tags;

  always_comb begin
    aborted_tags = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (abort_i.slots[s]) aborted_tags[job_i[s].tag] = 1'b1;
    end
  end

  logic [NumStreams-1:0][2**TAG_W-1:0] dropped_tags;

  always_comb begin
    for (int unsigned st = 0; st < NumStreams; st++) begin
      dropped_tags[st] = cancelled_q[st] | aborted_tags;
    end
  end

  // Beats on the streams that carry an aborted job's tag or a cancelled one
  logic rx_drop;
  logic sym_drop;
  logic chan_drop;
  logic rx_cancelled;
  logic sym_cancelled;
  logic chan_cancelled;

  // The framers gate an item's valid with these look-ups. Each one selects from its stream's
  // cancelled_q and adds this cycle's cancel and uncancel by a compare beside the select, so a
  // register output is on every data input of the 256-way select. A tag cancelled by the
  // timeout is seen from the next cycle, when the stream cannot take a beat yet.
  assign rx_cancelled = (cancelled_q[RxStream][rx_i.tuser.tag] ||
                         (cancel_valid_i && cancel_tag_i == rx_i.tuser.tag)) &&
      !(uncancel_valid_i && uncancel_tag_i == rx_i.tuser.tag);
  assign sym_cancelled = (cancelled_q[SymStream][sym_i.tuser.tag] ||
                          (cancel_valid_i && cancel_tag_i == sym_i.tuser.tag)) &&
      !(uncancel_valid_i && uncancel_tag_i == sym_i.tuser.tag);
  assign chan_cancelled = (cancelled_q[ChanStream][chan_i.tuser.tag] ||
                           (cancel_valid_i && cancel_tag_i == chan_i.tuser.tag)) &&
      !(uncancel_valid_i && uncancel_tag_i == chan_i.tuser.tag);

  always_comb begin
    rx_drop   = 1'b0;
    sym_drop  = 1'b0;
    chan_drop = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (abort_i.slots[s]) begin
        if (rx_i.tuser.tag == job_i[s].tag) rx_drop = 1'b1;
        if (sym_i.tuser.tag == job_i[s].tag) sym_drop = 1'b1;
        if (chan_i.tuser.tag == job_i[s].tag) chan_drop = 1'b1;
      end
    end
  end

  // Job pointers
  logic [SLOT_W-1:0] re_slot_q;
  logic [NUM_SLOTS-1:0] re_done_q;
  logic [SLOT_W-1:0] chan_slot_q;
  logic [NUM_SLOTS-1:0] chan_done_q;

  // Current and next job of each pointer
  logic re_job_valid;
  logic re_downlink;
  logic [TAG_W-1:0] re_tag;
  logic [LAYER_CNT_W-1:0] re_layers;
  ant_e re_antennas;
  logic [4:0] re_symbols;
  logic [SUBC_W-1:0] re_subcarriers;
  exp_t re_e_ref;
  logic re_next_valid;
  logic re_next_downlink;
  logic [TAG_W-1:0] re_next_tag;
  logic chan_job_valid;
  logic [TAG_W-1:0] chan_tag;
  logic [LAYER_CNT_W-1:0] chan_layers;
  ant_e chan_antennas;
  logic [BUNDLE_W-1:0] chan_first_bundle;
  logic [BUNDLE_CNT_W-1:0] chan_bundle_count;
  logic chan_next_valid;
  logic [TAG_W-1:0] chan_next_tag;

  assign re_job_valid = job_i[re_slot_q].valid && !re_done_q[re_slot_q] &&
      !abort_i.slots[re_slot_q];
  assign re_downlink = job_i[re_slot_q].mode == MODE_DOWNLINK;
  assign re_tag = job_i[re_slot_q].tag;
  assign re_layers = job_i[re_slot_q].layers;
  assign re_antennas = job_i[re_slot_q].antennas;
  assign re_symbols = job_i[re_slot_q].symbols;
  assign re_subcarriers = job_i[re_slot_q].subcarriers;
  assign re_e_ref = job_i[re_slot_q].e_ref;
  assign re_next_valid = job_i[~re_slot_q].valid && !re_done_q[~re_slot_q] &&
      !abort_i.slots[~re_slot_q];
  assign re_next_downlink = job_i[~re_slot_q].mode == MODE_DOWNLINK;
  assign re_next_tag = job_i[~re_slot_q].tag;
  assign chan_job_valid = job_i[chan_slot_q].valid && !chan_done_q[chan_slot_q] &&
      !abort_i.slots[chan_slot_q];
  assign chan_tag = job_i[chan_slot_q].tag;
  assign chan_layers = job_i[chan_slot_q].layers;
  assign chan_antennas = job_i[chan_slot_q].antennas;
  assign chan_first_bundle = job_i[chan_slot_q].first_bundle;
  assign chan_bundle_count = job_i[chan_slot_q].bundle_count;
  assign chan_next_valid = job_i[~chan_slot_q].valid && !chan_done_q[~chan_slot_q] &&
      !abort_i.slots[~chan_slot_q];
  assign chan_next_tag = job_i[~chan_slot_q].tag;

  // Last item and group of each job
  logic [SUBC_W-1:0] re_last_item;
  logic [SYM_W-1:0] re_last_group;
  logic [LAYER_W-1:0] chan_last_item;
  logic [BUNDLE_W-1:0] chan_last_group;

  assign re_last_item = re_subcarriers - SUBC_W'(1);
  assign re_last_group = SYM_W'(re_symbols - 5'd1);
  assign chan_last_item = LAYER_W'(chan_layers - LAYER_CNT_W'(1));
  assign chan_last_group = BUNDLE_W'(chan_bundle_count - BUNDLE_CNT_W'(1));

  // Exponent of the last beat taken into the framing. While an item waits for its last beat,
  // no other beat is taken, so this is the exponent of the item's first beat. Dropped beats of
  // aborted jobs and cancelled tags leave it alone, because a held start beat may be waiting
  // for its job.
  logic rx_taken;
  logic chan_taken;
  exp_t rx_exp_q;
  exp_t chan_exp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_exp_q   <= '0;
      chan_exp_q <= '0;
    end else begin
      if (rx_taken) rx_exp_q <= rx_i.tuser.exponent;
      if (chan_taken) chan_exp_q <= chan_i.tuser.exponent;
    end
  end

  // Received vectors
  logic [2*WIDE_W-1:0] rx_data;
  logic [SUBC_W-1:0] rx_item;
  logic [SYM_W-1:0] rx_group;
  logic rx_last_of_group;
  logic rx_valid;
  logic rx_start_beat;
  logic rx_first_beat;
  logic rx_job_end;
  logic rx_started;
  logic rx_tag_error;
  logic [SUBC_W:0] rx_framing_errors;
  logic rx_count_item;
  logic rx_count_held;
  logic rx_timeout;
  logic rx_idle;

  ldg_ingress_framer #(
      .DATA_W   (WIDE_W),
      .TWO_BEATS(1'b1),
      .ITEM_W   (SUBC_W),
      .GROUP_W  (SYM_W)
  ) u_rx_framer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_data_i          (rx_i.tdata),
      .in_sof_i           (rx_i.tuser.sof),
      .in_tag_i           (rx_i.tuser.tag),
      .in_last_i          (rx_i.tlast),
      .in_valid_i         (rx_i.tvalid),
      .in_ready_o         (rx_tready_o),
      .in_drop_i          (rx_drop),
      .in_cancelled_i     (rx_cancelled),
      .aborting_i         (abort_i.active),
      .in_taken_o         (rx_taken),
      .job_valid_i        (re_job_valid && !re_downlink),
      .job_tag_i          (re_tag),
      .job_last_item_i    (re_last_item),
      .job_last_group_i   (re_last_group),
      .next_valid_i       (re_next_valid && !re_next_downlink),
      .next_tag_i         (re_next_tag),
      .cancelled_i        (dropped_tags[RxStream]),
      .aborted_i          (aborted_tags),
      .out_data_o         (rx_data),
      .out_item_o         (rx_item),
      .out_group_o        (rx_group),
      .out_last_of_group_o(rx_last_of_group),
      .out_valid_o        (rx_valid),
      .out_ready_i        (re_ready_i),
      .start_beat_o       (rx_start_beat),
      .first_beat_o       (rx_first_beat),
      .job_end_o          (rx_job_end),
      .started_o          (rx_started),
      .tag_error_o        (rx_tag_error),
      .framing_errors_o   (rx_framing_errors),
      .count_item_o       (rx_count_item),
      .count_held_o       (rx_count_held),
      .timeout_i          (input_timeout_i),
      .timeout_o          (rx_timeout),
      .idle_o             (rx_idle)
  );

  // Beat 1 reaches re_o through the alignment alone, because it may only leave the stream
  // when the dispatcher takes the RE. The dispatcher registers the RE.
  column_t rx_aligned;
  logic [2*MAX_ANT-1:0] rx_sat;

  ldg_ingress_align u_align (
      .data_i    (column_t'(rx_data)),
      .exp_i     (rx_exp_q),
      .ref_i     (re_e_ref),
      .antennas_i(re_antennas),
      .data_o    (rx_aligned),
      .sat_o     (rx_sat)
  );

  // Layer symbols
  logic sym_taken;
  logic [NARROW_W-1:0] sym_data;
  logic [SUBC_W-1:0] sym_item;
  logic [SYM_W-1:0] sym_group;
  logic sym_last_of_group;
  logic sym_valid;
  logic sym_start_beat;
  logic sym_first_beat;
  logic sym_job_end;
  logic sym_started;
  logic sym_tag_error;
  logic [SUBC_W:0] sym_framing_errors;
  logic sym_timeout;
  logic sym_idle;

  // Layer symbols and channel columns have no input statistics of their data
  // verilator lint_off UNUSEDSIGNAL
  logic sym_count_item;
  logic sym_count_held;
  logic chan_count_item;
  logic chan_count_held;
  // verilator lint_on UNUSEDSIGNAL

  ldg_ingress_framer #(
      .DATA_W   (NARROW_W),
      .TWO_BEATS(1'b0),
      .ITEM_W   (SUBC_W),
      .GROUP_W  (SYM_W)
  ) u_sym_framer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_data_i          (sym_i.tdata),
      .in_sof_i           (sym_i.tuser.sof),
      .in_tag_i           (sym_i.tuser.tag),
      .in_last_i          (sym_i.tlast),
      .in_valid_i         (sym_i.tvalid),
      .in_ready_o         (sym_tready_o),
      .in_drop_i          (sym_drop),
      .in_cancelled_i     (sym_cancelled),
      .aborting_i         (abort_i.active),
      .in_taken_o         (sym_taken),
      .job_valid_i        (re_job_valid && re_downlink),
      .job_tag_i          (re_tag),
      .job_last_item_i    (re_last_item),
      .job_last_group_i   (re_last_group),
      .next_valid_i       (re_next_valid && re_next_downlink),
      .next_tag_i         (re_next_tag),
      .cancelled_i        (dropped_tags[SymStream]),
      .aborted_i          (aborted_tags),
      .out_data_o         (sym_data),
      .out_item_o         (sym_item),
      .out_group_o        (sym_group),
      .out_last_of_group_o(sym_last_of_group),
      .out_valid_o        (sym_valid),
      .out_ready_i        (re_ready_i),
      .start_beat_o       (sym_start_beat),
      .first_beat_o       (sym_first_beat),
      .job_end_o          (sym_job_end),
      .started_o          (sym_started),
      .tag_error_o        (sym_tag_error),
      .framing_errors_o   (sym_framing_errors),
      .count_item_o       (sym_count_item),
      .count_held_o       (sym_count_held),
      .timeout_i          (input_timeout_i),
      .timeout_o          (sym_timeout),
      .idle_o             (sym_idle)
  );

  layer_vec_t sym_masked;

  always_comb begin
    sym_masked = layer_vec_t'(sym_data);
    for (int unsigned u = 0; u < MAX_LAYERS; u++) begin
      if (LAYER_CNT_W'(u) >= re_layers) sym_masked[u] = '0;
    end
  end

  // RE out
  always_comb begin
    re_o.slot = re_slot_q;
    if (re_downlink) begin
      re_o.symbol         = sym_group;
      re_o.subcarrier     = sym_item;
      re_o.last_of_symbol = sym_last_of_group;
      re_o.data           = column_t'(sym_masked);
    end else begin
      re_o.symbol         = rx_group;
      re_o.subcarrier     = rx_item;
      re_o.last_of_symbol = rx_last_of_group;
      re_o.data           = rx_aligned;
    end
    re_o.first_of_job = re_o.symbol == '0 && re_o.subcarrier == '0;
    re_o.last_of_job  = re_o.last_of_symbol && re_o.symbol == re_last_group;
  end

  assign re_valid_o = rx_valid || sym_valid;

  // Channel columns
  logic [2*WIDE_W-1:0] chan_data;
  exp_t bundle_exp_q;
  logic [LAYER_W-1:0] chan_item;
  logic [BUNDLE_W-1:0] chan_group;
  logic chan_last_of_group;
  logic chan_start_beat;
  logic chan_first_beat;
  logic chan_job_end;
  logic chan_started;
  logic chan_tag_error;
  logic [LAYER_W:0] chan_framing_errors;
  logic chan_timeout;
  logic chan_idle;

  ldg_ingress_framer #(
      .DATA_W   (WIDE_W),
      .TWO_BEATS(1'b1),
      .ITEM_W   (LAYER_W),
      .GROUP_W  (BUNDLE_W)
  ) u_chan_framer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_data_i          (chan_i.tdata),
      .in_sof_i           (chan_i.tuser.sof),
      .in_tag_i           (chan_i.tuser.tag),
      .in_last_i          (chan_i.tlast),
      .in_valid_i         (chan_i.tvalid),
      .in_ready_o         (chan_tready_o),
      .in_drop_i          (chan_drop),
      .in_cancelled_i     (chan_cancelled),
      .aborting_i         (abort_i.active),
      .in_taken_o         (chan_taken),
      .job_valid_i        (chan_job_valid),
      .job_tag_i          (chan_tag),
      .job_last_item_i    (chan_last_item),
      .job_last_group_i   (chan_last_group),
      .next_valid_i       (chan_next_valid),
      .next_tag_i         (chan_next_tag),
      .cancelled_i        (dropped_tags[ChanStream]),
      .aborted_i          (aborted_tags),
      .out_data_o         (chan_data),
      .out_item_o         (chan_item),
      .out_group_o        (chan_group),
      .out_last_of_group_o(chan_last_of_group),
      .out_valid_o        (col_valid_o),
      .out_ready_i        (col_ready_i),
      .start_beat_o       (chan_start_beat),
      .first_beat_o       (chan_first_beat),
      .job_end_o          (chan_job_end),
      .started_o          (chan_started),
      .tag_error_o        (chan_tag_error),
      .framing_errors_o   (chan_framing_errors),
      .count_item_o       (chan_count_item),
      .count_held_o       (chan_count_held),
      .timeout_i          (input_timeout_i),
      .timeout_o          (chan_timeout),
      .idle_o             (chan_idle)
  );

  logic [ANT_W-1:0] chan_active;

  assign chan_active = ANT_W'(antennas_of(chan_antennas));

  always_comb begin
    col_o.slot = chan_slot_q;
    col_o.bundle = chan_first_bundle + chan_group;
    col_o.column = chan_item;
    col_o.last_of_bundle = chan_last_of_group;
    col_o.bundle_exp = chan_item == '0 ? chan_exp_q : bundle_exp_q;
    col_o.data = column_t'(chan_data);
    for (int unsigned a = 0; a < MAX_ANT; a++) begin
      if (ANT_W'(a) >= chan_active) col_o.data[a] = '0;
    end
  end

  // Bundle exponent from the first column of the bundle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bundle_exp_q <= '0;
    end else if (col_valid_o && col_ready_i && chan_item == '0) begin
      bundle_exp_q <= chan_exp_q;
    end
  end

  // Cancelled tags. The timeout cancels the tag of the job whose input it ends.
  logic [NumStreams-1:0] stream_timeout;
  logic [NumStreams-1:0][TAG_W-1:0] stream_tag;

  assign stream_timeout = {sym_timeout, chan_timeout, rx_timeout};
  assign stream_tag = {re_tag, chan_tag, re_tag};

  always_comb begin
    cancelled_d = cancelled_q;
    for (int unsigned st = 0; st < NumStreams; st++) begin
      if (stream_timeout[st]) cancelled_d[st][stream_tag[st]] = 1'b1;
      if (cancel_valid_i) cancelled_d[st][cancel_tag_i] = 1'b1;
      if (uncancel_valid_i) cancelled_d[st][uncancel_tag_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancelled_q <= '0;
    end else begin
      cancelled_q <= cancelled_d;
    end
  end

  // Slot order. An aborted job that a pointer still expects is passed over, one per cycle, so
  // that after the abort each pointer names the slot of the next job to be loaded. The done
  // bits of aborted slots stay set until the abort ends, because their valid bits fall during
  // the abort.
  logic re_skip;
  logic chan_skip;

  assign re_skip   = abort_i.slots[re_slot_q] && !re_done_q[re_slot_q];
  assign chan_skip = abort_i.slots[chan_slot_q] && !chan_done_q[chan_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      re_slot_q   <= '0;
      re_done_q   <= '0;
      chan_slot_q <= '0;
      chan_done_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (!job_i[s].valid && !abort_i.slots[s]) re_done_q[s] <= 1'b0;
        if (!job_i[s].valid && !abort_i.slots[s]) chan_done_q[s] <= 1'b0;
      end
      if (rx_job_end || sym_job_end || re_skip) begin
        re_done_q[re_slot_q] <= 1'b1;
        re_slot_q <= ~re_slot_q;
      end
      if (chan_job_end || chan_skip) begin
        chan_done_q[chan_slot_q] <= 1'b1;
        chan_slot_q <= ~chan_slot_q;
      end
    end
  end

  // Input saturation count, two cycles behind the RE, or three behind the beat for a vector
  // cut by TLAST on its first beat
  logic [2*MAX_ANT-1:0] sat_flags_q;
  logic [SLOT_W-1:0] sat_flags_slot_q;
  logic sat_flags_valid_q;
  logic [SatCountW-1:0] sat_count_q;
  logic [SLOT_W-1:0] sat_count_slot_q;
  logic sat_count_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_flags_valid_q <= 1'b0;
      sat_count_valid_q <= 1'b0;
    end else begin
      sat_flags_valid_q <= rx_count_item;
      sat_count_valid_q <= sat_flags_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_count_item) begin
      sat_flags_q <= rx_sat;
      sat_flags_slot_q <= re_slot_q;
    end
    if (sat_flags_valid_q) begin
      sat_count_q <= SatCountW'($countones(sat_flags_q));
      sat_count_slot_q <= sat_flags_slot_q;
    end
  end

  // Statistics per slot
  function automatic logic [15:0] add_sat16(logic [15:0] count, logic [15:0] increment);
    logic [16:0] sum;
    sum = {1'b0, count} + 17'(increment);
    return sum[16] ? 16'hffff : sum[15:0];
  endfunction

  ingress_stats_t [NUM_SLOTS-1:0] stats_q;
  logic [NUM_SLOTS-1:0] started;
  logic [NUM_SLOTS-1:0] timed_out;
  logic [NUM_SLOTS-1:0][1:0] tag_errors;
  logic [NUM_SLOTS-1:0][SUBC_W+1:0] framing_errors;
  logic [NUM_SLOTS-1:0][32:0] saturations;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      logic re_here;
      logic chan_here;
      re_here = re_slot_q == SLOT_W'(s);
      chan_here = chan_slot_q == SLOT_W'(s);
      started[s] = (re_here && (rx_started || sym_started)) || (chan_here && chan_started);
      timed_out[s] = (re_here && (rx_timeout || sym_timeout)) || (chan_here && chan_timeout);
      tag_errors[s] = 2'(re_here && (rx_tag_error || sym_tag_error)) +
          2'(chan_here && chan_tag_error);
      // Only the stream of the current RE job's mode counts, so the two are ORed
      framing_errors[s] = '0;
      if (re_here) framing_errors[s] = (SUBC_W + 2)'(rx_framing_errors | sym_framing_errors);
      if (chan_here) framing_errors[s] += (SUBC_W + 2)'(chan_framing_errors);
      saturations[s] = {1'b0, stats_q[s].input_saturations};
      if (sat_count_valid_q && sat_count_slot_q == SLOT_W'(s)) begin
        saturations[s] += 33'(sat_count_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (!job_i[s].valid) begin
          stats_q[s] <= '0;
        end else begin
          if (started[s]) stats_q[s].started <= 1'b1;
          if (timed_out[s]) stats_q[s].timed_out <= 1'b1;
          stats_q[s].tag_errors <= add_sat16(stats_q[s].tag_errors, 16'(tag_errors[s]));
          stats_q[s].framing_errors <= add_sat16(stats_q[s].framing_errors, 16'(framing_errors[s]));
          stats_q[s].input_saturations <= saturations[s][32] ? '1 : saturations[s][31:0];
        end
      end
    end
  end

  assign stats_o = stats_q;

  assign timeout_o = rx_timeout || sym_timeout || chan_timeout;

  // Start beats and first beats for the job engine's cycle count, in the order received
  // vectors, channel columns, layer symbols
  assign start_beat_o = {sym_start_beat, chan_start_beat, rx_start_beat};
  assign first_beat_o = {sym_first_beat, chan_first_beat, rx_first_beat};
  assign first_slot_o = {re_slot_q, chan_slot_q, re_slot_q};

  // A slot's statistics are final only once no saturation count of its REs is on its way. The
  // engine waits for this before it takes an aborted job's statistics, because the output side
  // can report such a job within two cycles of its last RE. A vector cut on its first beat is
  // counted after its beat is taken whether or not it leaves, so it is pending from then.
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      stats_pending_o[s] = (rx_count_held && re_slot_q == SLOT_W'(s)) ||
          (sat_flags_valid_q && sat_flags_slot_q == SLOT_W'(s)) ||
          (sat_count_valid_q && sat_count_slot_q == SLOT_W'(s));
    end
  end

  // Nothing of an aborted job left: no pointer to step, no item in assembly or held beat of
  // an aborted tag, no saturation count on its way
  assign abort_idle_o = !re_skip && !chan_skip && rx_idle && sym_idle && chan_idle &&
      (stats_pending_o & abort_i.slots) == '0;

`ifndef SYNTHESIS
  // Assertions
  // Checked one edge into reset, because a simulation that starts in reset with random state
  // has not applied it before the first edge
  assert property (@(posedge clk_i) !rst_ni |=> !rx_tready_o && !chan_tready_o && !sym_tready_o)
  else $error("ldg_ingress: stream ready in reset or in the first cycle after it");

  // An abort withdraws an offered RE or column, and only an abort does
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      re_valid_o && !re_ready_i |=> abort_i.slots != '0 || re_valid_o && $stable(
      re_o
  ))
  else $error("ldg_ingress: RE changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_valid_o && !col_ready_i |=> abort_i.slots != '0 || col_valid_o && $stable(
      col_o
  ))
  else $error("ldg_ingress: column changed before it was taken");

  // Abort
  logic abort_active_q;
  logic [NUM_SLOTS-1:0] abort_slots_q;
  logic abort_idle_q;
  logic [NUM_SLOTS-1:0] pointers_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_active_q  <= 1'b0;
      abort_slots_q   <= '0;
      abort_idle_q    <= 1'b1;
      pointers_done_q <= '0;
    end else begin
      abort_active_q  <= abort_i.active;
      abort_slots_q   <= abort_i.slots;
      abort_idle_q    <= abort_idle_o;
      pointers_done_q <= re_done_q & chan_done_q;
    end
  end

  // Slots whose job was aborted, from the abort until the next job is loaded into the slot. An
  // aborted job offers no RE or column, neither during the abort nor after it.
  logic [NUM_SLOTS-1:0] slot_aborted;

  ldg_aborted_slots u_aborted_slots (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .job_i    (job_i),
      .abort_i  (abort_i),
      .aborted_o(slot_aborted)
  );

  logic [NUM_SLOTS-1:0] job_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) job_valid_q[s] <= job_i[s].valid;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(re_valid_o && (abort_i.slots[re_o.slot] || slot_aborted[re_o.slot])) &&
      !(col_valid_o && (abort_i.slots[col_o.slot] || slot_aborted[col_o.slot])))
  else $error("ldg_ingress: RE or column of an aborted job offered");

  // Jobs as the engine loads them, into slots 0, 1, 0, 1 in descriptor order, with the REs and
  // columns that the dispatcher and the channel buffer have not taken yet. Each stream offers
  // the older job until all its items are taken, and the RE comes from the stream of its mode.
  localparam int unsigned ColCountW = LAYER_CNT_W + BUNDLE_CNT_W;

  logic [SLOT_W-1:0] newest_slot_q;
  logic [SLOT_W-1:0] newest_slot;
  logic [NUM_SLOTS-1:0][RE_COUNT_W-1:0] re_left_q;
  logic [NUM_SLOTS-1:0][RE_COUNT_W-1:0] re_left;
  logic [NUM_SLOTS-1:0][ColCountW-1:0] col_left_q;
  logic [NUM_SLOTS-1:0][ColCountW-1:0] col_left;
  logic [SLOT_W-1:0] re_oldest;
  logic [SLOT_W-1:0] col_oldest;

  always_comb begin
    newest_slot = newest_slot_q;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      re_left[s]  = re_left_q[s];
      col_left[s] = col_left_q[s];
      if (job_i[s].valid && !job_valid_q[s]) begin
        newest_slot = SLOT_W'(s);
        re_left[s]  = job_i[s].re_count;
        col_left[s] = ColCountW'(job_i[s].layers) * ColCountW'(job_i[s].bundle_count);
      end
      if (!job_i[s].valid || abort_i.slots[s]) begin
        re_left[s]  = '0;
        col_left[s] = '0;
      end
    end
    re_oldest  = re_left[~newest_slot] != '0 ? ~newest_slot : newest_slot;
    col_oldest = col_left[~newest_slot] != '0 ? ~newest_slot : newest_slot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_slot_q <= '1;
      re_left_q     <= '0;
      col_left_q    <= '0;
    end else begin
      newest_slot_q <= newest_slot;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        re_left_q[s]  <= re_left[s];
        col_left_q[s] <= col_left[s];
        if (re_valid_o && re_ready_i && re_o.slot == SLOT_W'(s) && re_left[s] != '0) begin
          re_left_q[s] <= re_left[s] - 1;
        end
        if (col_valid_o && col_ready_i && col_o.slot == SLOT_W'(s) && col_left[s] != '0) begin
          col_left_q[s] <= col_left[s] - ColCountW'(1);
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      re_valid_o |-> re_o.slot == re_oldest && re_left[re_oldest] != '0)
  else $error("ldg_ingress: RE offered for a job other than the oldest with REs left");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      re_valid_o |-> {rx_valid, sym_valid} == (job_i[re_oldest].mode == MODE_DOWNLINK ? 2'b01 :
      2'b10))
  else $error("ldg_ingress: RE offered on both streams or on the stream of the other mode");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_valid_o |-> col_o.slot == col_oldest && col_left[col_oldest] != '0)
  else $error("ldg_ingress: column offered for a job other than the oldest with columns left");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (abort_i.active || abort_i.slots == '0) &&
      (!abort_active_q || !abort_i.active || abort_i.slots == abort_slots_q))
  else $error("ldg_ingress: aborted slots outside an abort or changed during one");

  // At the end of an abort every pointer has passed the aborted jobs
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_active_q && !abort_i.active |-> abort_idle_q &&
      (pointers_done_q & abort_slots_q) == abort_slots_q && !re_job_valid && !chan_job_valid)
  else $error("ldg_ingress: abort ended with a pointer on an aborted job or state left");

  // Every job in flight is aborted, so no beat is counted until the abort ends
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_i.slots != '0 |-> started == '0 && tag_errors == '0 && framing_errors == '0)
  else $error("ldg_ingress: beat counted during an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i.active |-> !timeout_o)
  else $error("ldg_ingress: input ended by the timeout during an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_o |-> input_timeout_i != '0)
  else $error("ldg_ingress: input timeout with INPUT_TIMEOUT zero");

  // A timeout ends the input of the job that each pointer names
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!rx_timeout || (re_job_valid && !re_downlink)) && (!sym_timeout || (re_job_valid &&
      re_downlink)) && (!chan_timeout || chan_job_valid))
  else $error("ldg_ingress: input timeout on a stream without a current job");

  // Beats of aborted jobs never reach the framing
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rx_taken && rx_drop) && !(sym_taken && sym_drop) && !(chan_taken && chan_drop))
  else $error("ldg_ingress: beat of an aborted job taken into the framing");

  // Nor do beats of tags cancelled on their stream, here looked up in the next-state vector,
  // with or without sof. The one exception is the last beat of an item that was offered before
  // its tag was cancelled, which leaves with the item. A start beat whose tag was cancelled in
  // any cycle it waited is not taken either.
  logic [NumStreams-1:0] seen_cancelled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_cancelled_q <= '0;
    end else begin
      seen_cancelled_q[RxStream] <= rx_i.tvalid && !rx_tready_o &&
          (seen_cancelled_q[RxStream] || cancelled_d[RxStream][rx_i.tuser.tag]);
      seen_cancelled_q[ChanStream] <= chan_i.tvalid && !chan_tready_o &&
          (seen_cancelled_q[ChanStream] || cancelled_d[ChanStream][chan_i.tuser.tag]);
      seen_cancelled_q[SymStream] <= sym_i.tvalid && !sym_tready_o &&
          (seen_cancelled_q[SymStream] || cancelled_d[SymStream][sym_i.tuser.tag]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_taken && cancelled_d[RxStream][rx_i.tuser.tag] |->
      !rx_i.tuser.sof && rx_valid && re_ready_i && $past(
      rx_valid && !re_ready_i
  ))
  else $error("ldg_ingress: received-vector beat of a cancelled tag taken into the framing");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_taken && cancelled_d[SymStream][sym_i.tuser.tag] |->
      !sym_i.tuser.sof && sym_valid && re_ready_i && $past(
      sym_valid && !re_ready_i
  ))
  else $error("ldg_ingress: layer-symbol beat of a cancelled tag taken into the framing");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_taken && cancelled_d[ChanStream][chan_i.tuser.tag] |->
      !chan_i.tuser.sof && col_valid_o && col_ready_i && $past(
      col_valid_o && !col_ready_i
  ))
  else $error("ldg_ingress: channel beat of a cancelled tag taken into the framing");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rx_taken && rx_i.tuser.sof && seen_cancelled_q[RxStream]) &&
      !(chan_taken && chan_i.tuser.sof && seen_cancelled_q[ChanStream]) &&
      !(sym_taken && sym_i.tuser.sof && seen_cancelled_q[SymStream]))
  else $error("ldg_ingress: start beat taken after its tag was cancelled while it waited");

  // The timeout cancels the ended job's tag on its own stream, and that job is in flight, so
  // its tag is not uncancelled in the same cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(uncancel_valid_i && (((rx_timeout || sym_timeout) && uncancel_tag_i == re_tag) ||
      (chan_timeout && uncancel_tag_i == chan_tag))))
  else $error("ldg_ingress: tag timed out and accepted in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_timeout |=> cancelled_q[RxStream][$past(
      re_tag
  )])
  else $error("ldg_ingress: received-vector timeout left its tag uncancelled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_timeout |=> cancelled_q[SymStream][$past(
      re_tag
  )])
  else $error("ldg_ingress: layer-symbol timeout left its tag uncancelled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_timeout |=> cancelled_q[ChanStream][$past(
      chan_tag
  )])
  else $error("ldg_ingress: channel timeout left its tag uncancelled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rx_job_end && sym_job_end))
  else $error("ldg_ingress: two RE jobs ended together");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(cancel_valid_i && uncancel_valid_i && cancel_tag_i == uncancel_tag_i))
  else $error("ldg_ingress: tag cancelled and accepted in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_valid_o |-> 32'(col_o.bundle) < CFG.num_bundles)
  else $error("ldg_ingress: column for a bundle beyond the buffer");
`endif

endmodule
