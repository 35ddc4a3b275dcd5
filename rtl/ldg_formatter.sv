// Output formatter of both streams. Demapper halves are joined into an RE, packed towards
// byte 0 and queued as one entry per RE, which leaves as one or two 512-bit beats.
// Precoder halves are queued as one entry per 1,024-bit beat. The queues return credits to
// the router, so nothing upstream ever stalls. After the last beat of a job has been taken
// we offer its job_done record. A job's last beat enters an output buffer only while no
// other job end is pending anywhere, so the records leave in job order.
// REs of an aborted slot are dropped at the queue heads and in the output buffers, an open
// packet of an aborted job is closed by an empty beat with TUSER.aborted, and each aborted job
// then gets its done with the count of REs that left whole, oldest job first.
module ldg_formatter
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT,
    parameter int unsigned LLR_DEPTH = 32,
    parameter int unsigned PRE_DEPTH = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  job_slots_t                  job_i,
    input  logic        [NUM_SLOTS-1:0] abort_slots_i,
    input  logic                        drained_i,
    output logic                        abort_idle_o,
    // Demapper halves
    input  logic                        llr_valid_i,
    input  logic        [   SLOT_W-1:0] llr_slot_i,
    input  logic                        llr_half_i,
    input  logic                        llr_last_half_i,
    input  logic                        llr_first_i,
    input  logic                        llr_last_symbol_i,
    input  logic                        llr_last_job_i,
    input  logic        [ NARROW_W-1:0] llr_data_i,
    output logic                        llr_credit_o,
    // Precoder halves
    input  logic                        pre_valid_i,
    input  logic        [   SLOT_W-1:0] pre_slot_i,
    input  logic                        pre_half_i,
    input  logic                        pre_first_i,
    input  logic                        pre_last_symbol_i,
    input  logic                        pre_last_job_i,
    input  logic        [   WIDE_W-1:0] pre_data_i,
    output logic                        pre_credit_o,
    // Streams
    output narrow_out_t                 llr_o,
    input  logic                        llr_tready_i,
    output wide_out_t                   pre_o,
    input  logic                        pre_tready_i,
    output logic        [          1:0] llr_re_gone_o,
    output logic        [          1:0] pre_re_gone_o,
    // Job end
    output job_done_t                   done_o,
    output logic                        done_valid_o,
    input  logic                        done_ready_i
);

  localparam int unsigned UnitW = 16;  // two LLR bytes, the smallest step of a layer
  localparam int unsigned Units = 2 * NARROW_W / UnitW;
  localparam int unsigned LayerUnits = Units / MAX_LAYERS;
  localparam int unsigned ShiftW = $clog2(Units);
  localparam int unsigned BeatBytes = NARROW_W / 8;
  localparam int unsigned ByteCountW = $clog2(2 * BeatBytes + 1);

  if (CFG.max_layers > MAX_LAYERS) begin : gen_layer_check
    $error("ldg_formatter: more layers than an RE entry holds");
  end

  // ---------------------------------------------------------------------------
  // LLR and symbol stream
  // ---------------------------------------------------------------------------

  // Per-slot layout: unit count of each layer and its distance from the fixed position
  typedef struct packed {
    logic [MAX_LAYERS-1:0][2:0] unit_count;
    logic [MAX_LAYERS-1:0][ShiftW-1:0] gap;
    logic [ShiftW:0] total;
  } layout_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    logic symbols;
    logic first;
    logic last_symbol;
    logic last_job;
    logic [ByteCountW-1:0] bytes;
  } llr_meta_t;

  typedef struct packed {
    llr_meta_t meta;
    logic [2*NARROW_W-1:0] data;
  } llr_entry_t;

  typedef struct packed {
    logic [NARROW_W-1:0] tdata;
    logic [BeatBytes-1:0] tkeep;
    out_user_t tuser;
    logic tlast;
    logic re_end;
    logic re_first;
    logic job_end;
    logic [SLOT_W-1:0] slot;
  } llr_beat_t;

  // Units of one layer, and their sum within its block of four layers
  typedef struct packed {
    logic [MAX_LAYERS-1:0][2:0]   unit_count;
    logic [MAX_LAYERS-1:0][3:0]   block_prefix;
    logic [MAX_LAYERS/4-1:0][4:0] block_total;
  } layout_part_t;

  function automatic layout_part_t layout_part_of(logic [LAYER_CNT_W-1:0] layers, logic symbols,
                                                  logic [MAX_LAYERS-1:0][1:0] modulation);
    layout_part_t part;
    logic [4:0] placed;
    placed = '0;
    for (int unsigned u = 0; u < MAX_LAYERS; u++) begin
      if (u % 4 == 0) begin
        placed = '0;
      end
      if (LAYER_CNT_W'(u) >= layers) begin
        part.unit_count[u] = 3'd0;
      end else if (symbols) begin
        part.unit_count[u] = 3'(LayerUnits);
      end else begin
        part.unit_count[u] = 3'(modulation[u]) + 3'd1;
      end
      part.block_prefix[u] = placed[3:0];
      placed = placed + 5'(part.unit_count[u]);
      part.block_total[u/4] = placed;
    end
    return part;
  endfunction

  function automatic layout_t layout_of(layout_part_t part);
    layout_t layout;
    logic [ShiftW:0] base;
    base = '0;
    for (int unsigned u = 0; u < MAX_LAYERS; u++) begin
      layout.unit_count[u] = part.unit_count[u];
      layout.gap[u] = ShiftW'((ShiftW + 1)'(LayerUnits * u) - base -
                              (ShiftW + 1)'(part.block_prefix[u]));
      if (u % 4 == 3) begin
        base = base + (ShiftW + 1)'(part.block_total[u/4]);
      end
    end
    layout.total = base;
    return layout;
  endfunction

  function automatic logic [BeatBytes-1:0] keep_of(logic [ByteCountW-1:0] bytes);
    logic [BeatBytes-1:0] keep;
    for (int unsigned k = 0; k < BeatBytes; k++) begin
      keep[k] = ByteCountW'(k) < bytes;
    end
    return keep;
  endfunction

  // Layouts follow the job slots over two stages of short adder chains. They are stable
  // long before the slot's first RE reaches the formatter.
  layout_part_t layout_part_q[NUM_SLOTS];
  layout_t layout_q[NUM_SLOTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        layout_part_q[s] <= '0;
        layout_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        layout_part_q[s] <= layout_part_of(
            job_i[s].layers, job_i[s].out_symbols, job_i[s].modulation
        );
        layout_q[s] <= layout_of(layout_part_q[s]);
      end
    end
  end

  // Join halves
  logic [NARROW_W-1:0] low_half_q;
  logic [1:0][NARROW_W-1:0] joined;
  logic [Units-1:0][UnitW-1:0] pack_unit;
  logic [Units-1:0] pack_keep;
  logic [Units-1:0][ShiftW-1:0] pack_shift;
  logic pack_valid;
  llr_meta_t pack_meta;
  layout_t llr_layout;

  always_ff @(posedge clk_i) begin
    if (llr_valid_i && !llr_last_half_i) begin
      low_half_q <= llr_data_i;
    end
  end

  assign llr_layout = layout_q[llr_slot_i];
  assign joined = llr_half_i ? {llr_data_i, low_half_q} : {{NARROW_W{1'b0}}, llr_data_i};
  assign pack_valid = llr_valid_i && llr_last_half_i;
  assign pack_meta = '{
          slot: llr_slot_i,
          tag: job_i[llr_slot_i].tag,
          symbols: job_i[llr_slot_i].out_symbols,
          first: llr_first_i,
          last_symbol: llr_last_symbol_i,
          last_job: llr_last_job_i,
          bytes: {llr_layout.total, 1'b0}
      };

  always_comb begin
    for (int unsigned p = 0; p < Units; p++) begin
      pack_unit[p]  = joined[p/(Units/2)][(p%(Units/2))*UnitW+:UnitW];
      pack_keep[p]  = 3'(p % LayerUnits) < llr_layout.unit_count[p/LayerUnits];
      pack_shift[p] = llr_layout.gap[p/LayerUnits];
    end
  end

  // Pack
  logic packed_valid;
  llr_meta_t packed_meta;
  logic [Units-1:0][UnitW-1:0] packed_unit;

  ldg_formatter_pack #(
      .UNITS (Units),
      .UNIT_W(UnitW),
      .meta_t(llr_meta_t)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pack_valid),
      .in_meta_i  (pack_meta),
      .in_unit_i  (pack_unit),
      .in_keep_i  (pack_keep),
      .in_shift_i (pack_shift),
      .out_valid_o(packed_valid),
      .out_meta_o (packed_meta),
      .out_unit_o (packed_unit)
  );

  // RE queue
  llr_entry_t llr_entry;
  llr_entry_t llr_head;
  logic llr_head_valid;
  logic llr_pop;

  assign llr_entry = '{meta: packed_meta, data: packed_unit};

  ldg_formatter_fifo #(
      .data_t(llr_entry_t),
      .DEPTH (LLR_DEPTH)
  ) u_llr_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (packed_valid),
      .push_data_i (llr_entry),
      .head_o      (llr_head),
      .head_valid_o(llr_head_valid),
      .pop_i       (llr_pop),
      .credit_o    (llr_credit_o)
  );

  // Split an RE into beats
  logic llr_beat_q;
  logic llr_two_beats;
  logic llr_re_end;
  llr_beat_t llr_beat;
  logic llr_push;
  logic llr_skid_ready;
  logic end_busy;
  logic llr_head_aborted;

  assign llr_two_beats = llr_head.meta.bytes > ByteCountW'(BeatBytes);
  assign llr_re_end = !llr_two_beats || llr_beat_q;
  assign llr_beat = '{
          tdata: llr_beat_q ? llr_head.data[2*NARROW_W-1:NARROW_W] : llr_head.data[NARROW_W-1:0],
          tkeep:
          keep_of
          (
              llr_beat_q ? llr_head.meta.bytes - ByteCountW'(BeatBytes) : llr_head.meta.bytes
          ),
          tuser: '{
              symbols: llr_head.meta.symbols,
              aborted: 1'b0,
              tag: llr_head.meta.tag,
              sof: llr_head.meta.first && !llr_beat_q
          },
          tlast: llr_re_end && llr_head.meta.last_symbol,
          re_end: llr_re_end,
          re_first: llr_head.meta.first,
          job_end: llr_re_end && llr_head.meta.last_job,
          slot: llr_head.meta.slot
      };
  assign llr_head_aborted = llr_head_valid && abort_slots_i[llr_head.meta.slot];
  assign llr_push = llr_head_valid && !llr_head_aborted && llr_skid_ready &&
      !(llr_beat.job_end && end_busy);
  assign llr_pop = (llr_push && llr_re_end) || llr_head_aborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_beat_q <= 1'b0;
    end else if (llr_head_aborted) begin
      llr_beat_q <= 1'b0;
    end else if (llr_push) begin
      llr_beat_q <= !llr_re_end;
    end
  end

  // Output buffer and port. The port takes the stream fields and the head the bookkeeping ones.
  /* verilator lint_off UNUSEDSIGNAL */
  llr_beat_t llr_out;
  llr_beat_t llr_port;
  /* verilator lint_on UNUSEDSIGNAL */
  logic llr_out_valid;
  logic llr_port_valid;
  logic llr_fire;
  logic llr_drop;
  logic llr_close_fire;
  logic llr_open_q;
  logic [SLOT_W-1:0] llr_open_slot_q;
  logic [TAG_W-1:0] llr_open_tag_q;
  logic llr_open_symbols_q;
  logic llr_close_needed;
  llr_beat_t llr_close_beat;

  assign llr_close_needed = llr_open_q && abort_slots_i[llr_open_slot_q];
  assign llr_close_beat = '{
          tdata: '0,
          tkeep: '0,
          tuser: '{symbols: llr_open_symbols_q, aborted: 1'b1, tag: llr_open_tag_q, sof: 1'b0},
          tlast: 1'b1,
          re_end: 1'b0,
          re_first: 1'b0,
          job_end: 1'b0,
          slot: llr_open_slot_q
      };

  ldg_formatter_skid #(
      .data_t(llr_beat_t)
  ) u_llr_skid (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_data_i     (llr_beat),
      .in_valid_i    (llr_push),
      .in_ready_o    (llr_skid_ready),
      .head_o        (llr_out),
      .head_valid_o  (llr_out_valid),
      .head_aborted_i(abort_slots_i[llr_out.slot]),
      .close_i       (llr_close_needed),
      .close_data_i  (llr_close_beat),
      .out_data_o    (llr_port),
      .out_valid_o   (llr_port_valid),
      .out_ready_i   (llr_tready_i),
      .fire_o        (llr_fire),
      .drop_o        (llr_drop),
      .close_fire_o  (llr_close_fire)
  );

  assign llr_o = '{
          tdata: llr_port.tdata,
          tkeep: llr_port.tkeep,
          tuser: llr_port.tuser,
          tlast: llr_port.tlast,
          tvalid: llr_port_valid
      };

  // An RE is gone when its last beat leaves or is dropped, or when its queue entry is dropped
  assign llr_re_gone_o = 2'((llr_fire || llr_drop) && llr_out.re_end) + 2'(llr_head_aborted);

  // Packet open on the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_open_q         <= 1'b0;
      llr_open_slot_q    <= '0;
      llr_open_tag_q     <= '0;
      llr_open_symbols_q <= 1'b0;
    end else if (llr_fire) begin
      llr_open_q         <= !llr_out.tlast;
      llr_open_slot_q    <= llr_out.slot;
      llr_open_tag_q     <= llr_out.tuser.tag;
      llr_open_symbols_q <= llr_out.tuser.symbols;
    end else if (llr_close_fire) begin
      llr_open_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Precoded stream
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    logic half;
    logic first;
    logic last_symbol;
    logic last_job;
    logic [WIDE_W-1:0] data;
  } pre_entry_t;

  typedef struct packed {
    logic [WIDE_W-1:0] tdata;
    out_user_t tuser;
    logic tlast;
    logic re_end;
    logic re_first;
    logic job_end;
    logic [SLOT_W-1:0] slot;
  } pre_beat_t;

  // Beat queue
  pre_entry_t pre_entry;
  pre_entry_t pre_head;
  logic pre_head_valid;
  logic pre_pop;

  assign pre_entry = '{
          slot: pre_slot_i,
          tag: job_i[pre_slot_i].tag,
          half: pre_half_i,
          first: pre_first_i,
          last_symbol: pre_last_symbol_i,
          last_job: pre_last_job_i,
          data: pre_data_i
      };

  ldg_formatter_fifo #(
      .data_t(pre_entry_t),
      .DEPTH (PRE_DEPTH)
  ) u_pre_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (pre_valid_i),
      .push_data_i (pre_entry),
      .head_o      (pre_head),
      .head_valid_o(pre_head_valid),
      .pop_i       (pre_pop),
      .credit_o    (pre_credit_o)
  );

  // Beats
  pre_beat_t pre_beat;
  logic pre_skid_ready;
  logic pre_head_aborted;
  logic pre_push;

  assign pre_beat = '{
          tdata: pre_head.data,
          tuser: '{
              symbols: 1'b0,
              aborted: 1'b0,
              tag: pre_head.tag,
              sof: pre_head.first && !pre_head.half
          },
          tlast: pre_head.half && pre_head.last_symbol,
          re_end: pre_head.half,
          re_first: pre_head.first,
          job_end: pre_head.half && pre_head.last_job,
          slot: pre_head.slot
      };
  assign pre_head_aborted = pre_head_valid && abort_slots_i[pre_head.slot];
  assign pre_push = pre_head_valid && !pre_head_aborted && pre_skid_ready &&
      !(pre_beat.job_end && end_busy);
  assign pre_pop = pre_push || pre_head_aborted;

  // Output buffer and port. The port takes the stream fields and the head the bookkeeping ones.
  /* verilator lint_off UNUSEDSIGNAL */
  pre_beat_t pre_out;
  pre_beat_t pre_port;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pre_out_valid;
  logic pre_port_valid;
  logic pre_fire;
  logic pre_drop;
  logic pre_close_fire;
  logic pre_open_q;
  logic [SLOT_W-1:0] pre_open_slot_q;
  logic [TAG_W-1:0] pre_open_tag_q;
  logic pre_open_symbols_q;
  logic pre_close_needed;
  pre_beat_t pre_close_beat;

  assign pre_close_needed = pre_open_q && abort_slots_i[pre_open_slot_q];
  assign pre_close_beat = '{
          tdata: '0,
          tuser: '{symbols: pre_open_symbols_q, aborted: 1'b1, tag: pre_open_tag_q, sof: 1'b0},
          tlast: 1'b1,
          re_end: 1'b0,
          re_first: 1'b0,
          job_end: 1'b0,
          slot: pre_open_slot_q
      };

  ldg_formatter_skid #(
      .data_t(pre_beat_t)
  ) u_pre_skid (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_data_i     (pre_beat),
      .in_valid_i    (pre_push),
      .in_ready_o    (pre_skid_ready),
      .head_o        (pre_out),
      .head_valid_o  (pre_out_valid),
      .head_aborted_i(abort_slots_i[pre_out.slot]),
      .close_i       (pre_close_needed),
      .close_data_i  (pre_close_beat),
      .out_data_o    (pre_port),
      .out_valid_o   (pre_port_valid),
      .out_ready_i   (pre_tready_i),
      .fire_o        (pre_fire),
      .drop_o        (pre_drop),
      .close_fire_o  (pre_close_fire)
  );

  assign pre_o = '{
          tdata: pre_port.tdata,
          tuser: pre_port.tuser,
          tlast: pre_port.tlast,
          tvalid: pre_port_valid
      };
  assign pre_re_gone_o = 2'((pre_fire || pre_drop) && pre_out.re_end) +
      2'(pre_head_aborted && pre_head.half);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_open_q         <= 1'b0;
      pre_open_slot_q    <= '0;
      pre_open_tag_q     <= '0;
      pre_open_symbols_q <= 1'b0;
    end else if (pre_fire) begin
      pre_open_q         <= !pre_out.tlast;
      pre_open_slot_q    <= pre_out.slot;
      pre_open_tag_q     <= pre_out.tuser.tag;
      pre_open_symbols_q <= pre_out.tuser.symbols;
    end else if (pre_close_fire) begin
      pre_open_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // RE counts and job end
  // ---------------------------------------------------------------------------

  logic [RE_COUNT_W-1:0] slot_count_q[NUM_SLOTS];
  logic [RE_COUNT_W-1:0] llr_count;
  logic [RE_COUNT_W-1:0] pre_count;
  logic llr_end_pending_q;
  logic pre_end_pending_q;
  logic llr_job_end;
  logic pre_job_end;

  assign llr_count = (llr_out.re_first ? '0 : slot_count_q[llr_out.slot]) + 1'b1;
  assign pre_count = (pre_out.re_first ? '0 : slot_count_q[pre_out.slot]) + 1'b1;
  assign llr_job_end = llr_fire && llr_out.job_end;
  assign pre_job_end = pre_fire && pre_out.job_end;
  assign end_busy = done_valid_o || llr_end_pending_q || pre_end_pending_q;

  // REs of each job whose beats have all left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        slot_count_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (!job_i[s].valid) begin
          slot_count_q[s] <= '0;
        end else if (llr_fire && llr_out.re_end && llr_out.slot == SLOT_W'(s)) begin
          slot_count_q[s] <= llr_count;
        end else if (pre_fire && pre_out.re_end && pre_out.slot == SLOT_W'(s)) begin
          slot_count_q[s] <= pre_count;
        end
      end
    end
  end

  // Aborted jobs are reported once nothing of theirs is left anywhere, oldest first. Jobs take
  // the slots in turn and finish in order, so the oldest job is in the slot after the last done.
  logic [SLOT_W-1:0] oldest_slot_q;
  logic [NUM_SLOTS-1:0] done_owed;
  logic quiet;
  logic abort_done;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      done_owed[s] = abort_slots_i[s] && job_i[s].valid;
    end
  end

  assign quiet = drained_i && !llr_out_valid && !pre_out_valid && !llr_close_needed &&
      !pre_close_needed && !llr_end_pending_q && !pre_end_pending_q;
  assign abort_done = quiet && done_owed[oldest_slot_q] && !done_valid_o;
  assign abort_idle_o = quiet && done_owed == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_end_pending_q <= 1'b0;
      pre_end_pending_q <= 1'b0;
      done_valid_o <= 1'b0;
      done_o <= '0;
      oldest_slot_q <= '0;
    end else begin
      if (llr_push && llr_beat.job_end) begin
        llr_end_pending_q <= 1'b1;
      end else if (llr_job_end || (llr_drop && llr_out.job_end)) begin
        llr_end_pending_q <= 1'b0;
      end
      if (pre_push && pre_beat.job_end) begin
        pre_end_pending_q <= 1'b1;
      end else if (pre_job_end || (pre_drop && pre_out.job_end)) begin
        pre_end_pending_q <= 1'b0;
      end
      if (done_valid_o && done_ready_i) begin
        oldest_slot_q <= oldest_slot_q + SLOT_W'(1);
      end
      if (llr_job_end) begin
        done_valid_o <= 1'b1;
        done_o <= '{
            slot: llr_out.slot,
            aborted: abort_slots_i[llr_out.slot],
            re_count: llr_count
        };
      end else if (pre_job_end) begin
        done_valid_o <= 1'b1;
        done_o <= '{
            slot: pre_out.slot,
            aborted: abort_slots_i[pre_out.slot],
            re_count: pre_count
        };
      end else if (abort_done) begin
        done_valid_o <= 1'b1;
        done_o <= '{slot: oldest_slot_q, aborted: 1'b1, re_count: slot_count_q[oldest_slot_q]};
      end else if (done_ready_i) begin
        done_valid_o <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // Checked one edge into reset, because a simulation that starts in reset with random state
  // has not applied it before the first edge
  assert property (@(posedge clk_i) !rst_ni |=> !llr_o.tvalid && !pre_o.tvalid && !done_valid_o)
  else $error("ldg_formatter: output valid in reset or in the first cycle after it");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_o.tvalid && !llr_tready_i |=> llr_o.tvalid && $stable(
      llr_o
  ))
  else $error("ldg_formatter: LLR beat changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre_o.tvalid && !pre_tready_i |=> pre_o.tvalid && $stable(
      pre_o
  ))
  else $error("ldg_formatter: precoded beat changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("ldg_formatter: job_done changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_o.tvalid && !llr_o.tuser.aborted |->
                   llr_o.tkeep[0] && ((llr_o.tkeep + 1'b1) & llr_o.tkeep) == '0)
  else $error("ldg_formatter: TKEEP not contiguous from byte 0");

  for (genvar k = 0; k < BeatBytes; k++) begin : gen_unused_byte_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     llr_o.tvalid && !llr_o.tkeep[k] |-> llr_o.tdata[8*k+:8] == '0)
    else $error("ldg_formatter: unused byte %0d not zero", k);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_head_valid |-> llr_head.meta.bytes != '0)
  else $error("ldg_formatter: RE without bytes");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(llr_job_end && pre_job_end))
  else $error("ldg_formatter: two jobs ended in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_job_end || pre_job_end |-> !done_valid_o)
  else $error("ldg_formatter: job end while the previous job_done is pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_job_end |-> llr_count == job_i[llr_out.slot].re_count)
  else $error("ldg_formatter: LLR job ended with a wrong RE count");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre_job_end |-> pre_count == job_i[pre_out.slot].re_count)
  else $error("ldg_formatter: precoded job ended with a wrong RE count");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_valid_i && llr_last_half_i |-> layout_q[llr_slot_i].total != '0)
  else $error("ldg_formatter: RE for a slot without layout");

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> done_o.slot == oldest_slot_q)
  else $error("ldg_formatter: job_done out of job order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && done_o.aborted |-> abort_slots_i[done_o.slot] &&
                   done_o.re_count <= job_i[done_o.slot].re_count)
  else $error("ldg_formatter: aborted job_done for a slot that is not aborted, or too many REs");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_o.tvalid && llr_o.tuser.aborted |-> llr_o.tlast && !llr_o.tuser.sof &&
                   llr_o.tkeep == '0 && llr_o.tdata == '0)
  else $error("ldg_formatter: LLR closing beat not empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre_o.tvalid && pre_o.tuser.aborted |-> pre_o.tlast && !pre_o.tuser.sof &&
                   pre_o.tdata == '0)
  else $error("ldg_formatter: precoded closing beat not empty");

  // One closing beat per stream and abort, and nothing of an aborted slot after it
  logic llr_closed_q;
  logic pre_closed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_closed_q <= 1'b0;
      pre_closed_q <= 1'b0;
    end else begin
      llr_closed_q <= abort_slots_i != '0 && (llr_closed_q || llr_close_fire);
      pre_closed_q <= abort_slots_i != '0 && (pre_closed_q || pre_close_fire);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) llr_close_fire |-> !llr_closed_q)
  else $error("ldg_formatter: second LLR closing beat in one abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pre_close_fire |-> !pre_closed_q)
  else $error("ldg_formatter: second precoded closing beat in one abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_fire && llr_closed_q |-> !abort_slots_i[llr_out.slot])
  else $error("ldg_formatter: LLR beat of an aborted slot after its closing beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre_fire && pre_closed_q |-> !abort_slots_i[pre_out.slot])
  else $error("ldg_formatter: precoded beat of an aborted slot after its closing beat");
`endif

endmodule
