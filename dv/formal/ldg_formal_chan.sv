// Channel-buffer proof: no entry is overwritten while its job still reads it.
// The channel buffer is the product's. The ingress, the dispatcher and the lanes are replaced by
// their contracts, written as assumptions below. One job, one bundle and one row are chosen
// freely, and only that entry's column (or layer-table row) carries a marker bit. Every fill of
// that entry that reaches the lanes must carry the marker exactly when it belongs to that job.
module ldg_formal_chan
  import ldg_pkg::*;
#(
    localparam ldg_cfg_t CFG = LDG_CFG_FORMAL
) (
    input logic clk_i,

    // Watched entry, taken in reset
    input logic [$clog2(CFG.num_bundles)-1:0] watch_bundle_i,
    input logic [ROW_W-1:0] watch_row_i,

    // Job slots
    input logic [NUM_SLOTS-1:0] job_load_i,
    input logic [NUM_SLOTS-1:0] job_clear_i,
    input logic [NUM_SLOTS-1:0] job_watch_i,
    input job_t                 job_new_i  [NUM_SLOTS],

    // Channel stream: a new bundle starts with these, its columns then follow in order
    input logic                col_valid_i,
    input logic [BUNDLE_W-1:0] col_bundle_i,
    input logic [  SLOT_W-1:0] col_slot_i,

    // Dispatcher
    input fill_req_t     fill_req_i,
    input logic          fill_req_valid_i,
    input logic          written_ready_i,
    input bundle_event_t close_i,
    input logic          close_valid_i,

    // Lanes
    input bundle_event_t table_i      [CFG.num_lanes],
    input logic          table_valid_i[CFG.num_lanes],

    // Abort: its start and slots, the dispatcher and lanes going idle, the ingress giving up a
    // half-sent bundle, and the end
    input logic                 abort_go_i,
    input logic [NUM_SLOTS-1:0] abort_slots_i,
    input logic                 lanes_idle_i,
    input logic                 col_abandon_i,
    input logic                 abort_end_i
);

  // Without LDG_FORMAL_ABORT the abort is tied off, as in the unbounded proof. LDG_FORMAL_DRAIN
  // checks the drain claim in place of the watched-entry claim, which is the harder one for the
  // solver once the abort is free.
`ifdef LDG_FORMAL_ABORT
  localparam bit AbortFree = 1'b1;
`else
  localparam bit AbortFree = 1'b0;
`endif
`ifdef LDG_FORMAL_DRAIN
  localparam bit Drain = 1'b1;
`else
  localparam bit Drain = 1'b0;
`endif

  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NB = CFG.num_bundles;
  localparam int unsigned IdxW = $clog2(NB);
  localparam int unsigned CountW = 4;
  localparam sample_t Marker = 16'sh7fff;
  // Read latency of the buffer's RAM. The invariants below read its request stage, which does
  // not exist at any other latency.
  localparam int unsigned RamLatency = 2;

  // Reset in the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Watched entry
  logic [ IdxW-1:0] watch_bundle;
  logic [ROW_W-1:0] watch_row;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      watch_bundle <= watch_bundle_i;
      watch_row <= watch_row_i;
    end
  end

  always_comb begin
    if (rst_n) assume (32'(watch_row) <= TABLE_ROW);
  end

  // The buffer's array keeps only the watched row
  logic [31:0] watch_addr;

  assign watch_addr = 32'(watch_bundle) * CFG.bundle_rows + 32'(watch_row);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  job_slots_t job;
  column_write_t col;
  logic col_ready;
  logic fill_req_ready;
  fill_t fill[NumLanes];
  fill_note_t fill_note;
  table_write_t table_wr[NumLanes];
  logic table_ready[NumLanes];
  bundle_event_t written;
  logic written_valid;
  bundle_event_t ready_event;
  logic ready_valid;
  logic [15:0] zero_columns[NUM_SLOTS];
  logic chan_idle;
  abort_t abort;
  abort_t abort_q;
  logic abort_start;
  logic abort_finish;
  logic lanes_idle;

  ldg_chan_buf #(
      .CFG(CFG)
  ) u_chan_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .job_i             (job),
      .abort_i           (abort),
      .abort_lanes_idle_i(lanes_idle),
      .col_i             (col),
      .col_valid_i       (col_valid_i),
      .col_ready_o       (col_ready),
      .fill_req_i        (fill_req_i),
      .fill_req_valid_i  (fill_req_valid_i),
      .fill_req_ready_o  (fill_req_ready),
      .fill_o            (fill),
      .fill_note_o       (fill_note),
      .table_wr_i        (table_wr),
      .table_wr_valid_i  (table_valid_i),
      .table_wr_ready_o  (table_ready),
      .written_o         (written),
      .written_valid_o   (written_valid),
      .written_ready_i   (written_ready_i),
      .ready_o           (ready_event),
      .ready_valid_o     (ready_valid),
      .close_i           (close_i),
      .close_valid_i     (close_valid_i),
      .zero_columns_o    (zero_columns),
      .abort_idle_o      (chan_idle)
  );

  // ---------------------------------------------------------------------------
  // Jobs and the watched job
  // ---------------------------------------------------------------------------

  logic watch_live_q;
  logic watch_used_q;
  logic [SLOT_W-1:0] watch_slot_q;
  logic [NUM_SLOTS-1:0] job_clear;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      job <= '0;
      watch_live_q <= 1'b0;
      watch_used_q <= 1'b0;
      watch_slot_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (!job[s].valid && job_load_i[s] && !abort.active && !abort_start) begin
          job[s] <= job_new_i[s];
          job[s].valid <= 1'b1;
          if (job_watch_i[s] && !watch_used_q) begin
            watch_live_q <= 1'b1;
            watch_used_q <= 1'b1;
            watch_slot_q <= SLOT_W'(s);
          end
        end else if (job_clear[s]) begin
          job[s].valid <= 1'b0;
          if (watch_slot_q == SLOT_W'(s)) watch_live_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      assume (job_new_i[s].layers >= 1 && job_new_i[s].layers <= 16);
      assume (job_new_i[s].antennas inside {ANT_16, ANT_32, ANT_64});
    end
    // Only one job slot takes the watch in a cycle
    assume (!(job_watch_i[0] && job_watch_i[1]));
  end

  // ---------------------------------------------------------------------------
  // Ingress: the columns of one bundle at a time, 0 to U - 1, each bundle once per job
  // ---------------------------------------------------------------------------

  logic col_active_q;
  logic [BUNDLE_W-1:0] col_bundle_q;
  logic [SLOT_W-1:0] col_slot_q;
  logic [LAYER_W-1:0] col_next_q;
  logic [NUM_SLOTS-1:0][NB-1:0] col_done_q;
  logic col_fire;
  logic col_wait_q;
  logic [BUNDLE_W-1:0] col_bundle_last_q;
  logic [SLOT_W-1:0] col_slot_last_q;
  logic col_marker;

  assign col_fire = col_valid_i && col_ready;

  always_comb begin
    col = '0;
    col.slot = col_active_q ? col_slot_q : col_slot_i;
    col.bundle = col_active_q ? col_bundle_q : col_bundle_i;
    col.column = col_active_q ? col_next_q : '0;
    col.last_of_bundle = col.column == LAYER_W'(job[col.slot].layers - LAYER_CNT_W'(1));
    col_marker = watch_live_q && col.slot == watch_slot_q &&
        col.bundle[IdxW-1:0] == watch_bundle && ROW_W'(col.column) == watch_row;
    // A marker of 0x7FFF stays nonzero under every normalization shift, and zero stays zero
    col.data[1].i = col_marker ? Marker : '0;
  end

  always_ff @(posedge clk_i) begin
    col_wait_q <= rst_n && col_valid_i && !col_ready;
    col_bundle_last_q <= col_bundle_i;
    col_slot_last_q <= col_slot_i;
    if (!rst_n) begin
      col_active_q <= 1'b0;
      col_bundle_q <= '0;
      col_slot_q   <= '0;
      col_next_q   <= '0;
      col_done_q   <= '0;
    end else begin
      if (col_fire) begin
        col_active_q <= !col.last_of_bundle;
        col_bundle_q <= col.bundle;
        col_slot_q   <= col.slot;
        col_next_q   <= col.column + LAYER_W'(1);
        if (col.column == '0) col_done_q[col.slot][col.bundle[IdxW-1:0]] <= 1'b1;
      end else if (col_abandon_i && abort.slots[col_slot_q]) begin
        col_active_q <= 1'b0;
      end
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (job_clear[s]) col_done_q[s] <= '0;
      end
    end
  end

  // The ingress may withdraw or give up a column of an aborted slot, and may still start a
  // bundle of one
  logic [SLOT_W-1:0] col_wait_slot;

  assign col_wait_slot = col_active_q ? col_slot_q : col_slot_last_q;

  always_comb begin
    if (col_wait_q && !abort.slots[col_wait_slot]) begin
      assume (col_valid_i);
      assume (col_active_q || (col_bundle_i == col_bundle_last_q && col_slot_i == col_slot_last_q));
    end
    if (col_valid_i && !col_active_q) begin
      assume (32'(col_bundle_i) < NB);
      if (!abort.slots[col_slot_i]) begin
        assume (job[col_slot_i].valid);
        assume (!col_done_q[col_slot_i][col_bundle_i[IdxW-1:0]]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // What the dispatcher and the lanes have seen of each bundle
  // ---------------------------------------------------------------------------

  logic [NB-1:0] seen_written_q;  // written event taken, not yet closed
  logic [NB-1:0] seen_ready_q;
  logic [NB-1:0] seen_table_q;
  logic [SLOT_W-1:0] seen_slot_q[NB];
  logic [NUM_SLOTS-1:0][CountW-1:0] open_q;  // bundles started and not yet closed
  logic [NUM_SLOTS-1:0][CountW-1:0] fills_q;  // fills accepted whose last row has not come
  logic fill_fire;
  logic [NumLanes-1:0] table_fire;

  assign fill_fire = fill_req_valid_i && fill_req_ready;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) table_fire[l] = table_valid_i[l] && table_ready[l];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      seen_written_q <= '0;
      seen_ready_q <= '0;
      seen_table_q <= '0;
      open_q <= '0;
      fills_q <= '0;
      for (int unsigned b = 0; b < NB; b++) seen_slot_q[b] <= '0;
    end else begin
      if (written_valid && written_ready_i) begin
        seen_written_q[written.bundle[IdxW-1:0]] <= 1'b1;
        seen_ready_q[written.bundle[IdxW-1:0]] <= 1'b0;
        seen_table_q[written.bundle[IdxW-1:0]] <= 1'b0;
        seen_slot_q[written.bundle[IdxW-1:0]] <= written.slot;
      end
      if (ready_valid) seen_ready_q[ready_event.bundle[IdxW-1:0]] <= 1'b1;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (table_fire[l]) seen_table_q[table_i[l].bundle[IdxW-1:0]] <= 1'b1;
      end
      if (close_valid_i) seen_written_q[close_i.bundle[IdxW-1:0]] <= 1'b0;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        open_q[s] <= open_q[s] + CountW'(col_fire && col.column == '0 && col.slot == SLOT_W'(s)) -
            CountW'(close_valid_i && close_i.slot == SLOT_W'(s));
        fills_q[s] <= fills_q[s] + CountW'(fill_fire && fill_req_i.slot == SLOT_W'(s)) -
            CountW'(fill_note.valid && fill_note.last && fill_note.slot == SLOT_W'(s));
      end
      // The dispatcher forgets the aborted jobs' bundles by the end of the abort
      if (abort_finish) begin
        for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
          if (abort.slots[s]) begin
            open_q[s]  <= '0;
            fills_q[s] <= '0;
          end
        end
        for (int unsigned b = 0; b < NB; b++) begin
          if (abort.slots[seen_slot_q[b]]) seen_written_q[b] <= 1'b0;
        end
      end
    end
  end

  // A job leaves its slot once its channel stream is done, every bundle it wrote is closed and
  // its fills have been sent, or at any time while it is being aborted
  logic [NUM_SLOTS-1:0] slot_quiet;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      slot_quiet[s] = open_q[s] == '0 && fills_q[s] == '0 &&
          !(col_active_q && col_slot_q == SLOT_W'(s)) && !(col_valid_i && col.slot == SLOT_W'(s));
      job_clear[s] = job[s].valid && job_clear_i[s] && (slot_quiet[s] || abort.slots[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Abort as the job engine drives it. It names every slot whose job is in flight (a quiet job
  // may be left out, as when its done meets the abort write), no job is loaded until it ends,
  // and during it nothing arrives for a slot that is not aborted. Once the dispatcher and the
  // lanes report idle, no fill request, close or table write-back arrives either. The abort
  // ends once the buffer is idle, the ingress has stopped and the aborted jobs have left.
  // ---------------------------------------------------------------------------

  logic lanes_idle_q;
  logic [NUM_SLOTS-1:0] job_valid;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) job_valid[s] = job[s].valid;
  end

  assign abort_start = AbortFree && rst_n && !abort_q.active && abort_go_i;
  assign abort_finish = abort_q.active && abort_end_i && chan_idle && lanes_idle &&
      (abort_q.slots & job_valid) == '0 && !(col_active_q && abort_q.slots[col_slot_q]) &&
      !(col_valid_i && abort_q.slots[col.slot]);
  assign abort = AbortFree ? abort_q : '0;
  assign lanes_idle = !abort.active || lanes_idle_q || lanes_idle_i;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      abort_q <= '0;
    end else if (abort_start) begin
      abort_q.active <= 1'b1;
      abort_q.slots  <= abort_slots_i;
    end else if (abort_finish) begin
      abort_q <= '0;
    end
    lanes_idle_q <= rst_n && abort.active && !abort_finish && lanes_idle;
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (abort_start && !job[s].valid) assume (!abort_slots_i[s]);
      if (abort_start && job[s].valid && !slot_quiet[s]) assume (abort_slots_i[s]);
    end
    if (abort.active) begin
      if (col_valid_i) assume (abort.slots[col.slot]);
      if (fill_req_valid_i) assume (abort.slots[fill_req_i.slot] && !lanes_idle);
      if (close_valid_i) assume (abort.slots[close_i.slot] && !lanes_idle);
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (table_valid_i[l]) assume (abort.slots[table_i[l].slot] && !lanes_idle);
      end
    end
  end

  // Fill requests and closes follow the dispatcher's rules
  fill_req_t fill_req_last_q;
  logic fill_wait_q;

  always_ff @(posedge clk_i) begin
    fill_req_last_q <= fill_req_i;
    fill_wait_q <= rst_n && fill_req_valid_i && !fill_req_ready;
  end

  always_comb begin
    if (fill_wait_q && !abort.slots[fill_req_last_q.slot]) begin
      assume (fill_req_valid_i && fill_req_i == fill_req_last_q);
    end
    if (fill_req_valid_i) begin
      assume (32'(fill_req_i.bundle) < NB);
      assume (32'(fill_req_i.lane) < NumLanes);
      assume (seen_written_q[fill_req_i.bundle[IdxW-1:0]]);
      assume (seen_slot_q[fill_req_i.bundle[IdxW-1:0]] == fill_req_i.slot);
      assume (!fill_req_i.with_table || seen_ready_q[fill_req_i.bundle[IdxW-1:0]]);
    end
    if (close_valid_i) begin
      assume (32'(close_i.bundle) < NB);
      assume (seen_written_q[close_i.bundle[IdxW-1:0]]);
      assume (seen_ready_q[close_i.bundle[IdxW-1:0]]);
      assume (seen_slot_q[close_i.bundle[IdxW-1:0]] == close_i.slot);
      assume (!(fill_req_valid_i && fill_req_i.bundle == close_i.bundle));
    end
  end

  // Layer-table write-backs: one per written bundle, held until taken
  bundle_event_t table_last_q[NumLanes];
  logic [NumLanes-1:0] table_wait_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      table_last_q[l] <= table_i[l];
      table_wait_q[l] <= rst_n && table_valid_i[l] && !table_ready[l];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      table_wr[l] = '0;
      table_wr[l].bundle = table_i[l].bundle;
      table_wr[l].slot = table_i[l].slot;
      if (watch_live_q && table_i[l].slot == watch_slot_q &&
          table_i[l].bundle[IdxW-1:0] == watch_bundle && 32'(watch_row) == TABLE_ROW) begin
        table_wr[l].table_row[0][47:32] = Marker;
      end
      if (table_wait_q[l] && !abort.slots[table_last_q[l].slot]) begin
        assume (table_valid_i[l] && table_i[l] == table_last_q[l]);
      end
      if (table_valid_i[l]) begin
        assume (32'(table_i[l].bundle) < NB);
        assume (seen_written_q[table_i[l].bundle[IdxW-1:0]]);
        assume (seen_slot_q[table_i[l].bundle[IdxW-1:0]] == table_i[l].slot);
        assume (!seen_table_q[table_i[l].bundle[IdxW-1:0]]);
      end
    end
    assume (!(table_valid_i[0] && table_valid_i[1] && table_i[0].bundle == table_i[1].bundle));
  end

  // ---------------------------------------------------------------------------
  // Every fill row carries exactly the data its own job wrote into that entry
  // ---------------------------------------------------------------------------

  logic [NumLanes-1:0] fill_marker;
  logic [NumLanes-1:0] fill_expected;
  logic [NumLanes-1:0] fill_watched;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      fill_marker[l] = fill[l].data[1].i != '0;
      fill_watched[l] = fill[l].valid && fill[l].bundle[IdxW-1:0] == watch_bundle &&
          fill[l].row == watch_row;
      fill_expected[l] = watch_live_q && fill[l].slot == watch_slot_q;
      if (rst_n && !Drain && fill_watched[l]) assert (fill_marker[l] == fill_expected[l]);
    end
  end

  // ---------------------------------------------------------------------------
  // Abort: nothing of an aborted slot leaves the buffer, the buffer reports idle only once no
  // bundle of an aborted slot is taken, and it is idle within ChanDrain cycles of the lanes and
  // the ingress going quiet
  // ---------------------------------------------------------------------------

  localparam int unsigned ChanDrain = 8;
  localparam logic [1:0] BundleFree = 2'd0;

  logic env_quiet;
  logic [3:0] quiet_age_q;

  assign env_quiet = lanes_idle && !(col_active_q && abort.slots[col_slot_q]) &&
      !(col_valid_i && abort.slots[col.slot]);

  always_ff @(posedge clk_i) begin
    if (!rst_n || !abort.active || !env_quiet) quiet_age_q <= '0;
    else if (quiet_age_q != '1) quiet_age_q <= quiet_age_q + 4'd1;
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        assert (!(fill[l].valid && abort.slots[fill[l].slot]));
      end
      assert (!(fill_note.valid && abort.slots[fill_note.slot]));
      assert (!(written_valid && abort.slots[written.slot]));
      assert (!(ready_valid && abort.slots[ready_event.slot]));
      if (abort.active && chan_idle) begin
        for (int unsigned b = 0; b < NB; b++) begin
          assert (!(2'(u_chan_buf.u_state.state_q[b]) != BundleFree &&
                    abort.slots[u_chan_buf.u_state.slot_q[b]]));
        end
      end
      if (Drain && abort.active && env_quiet && 32'(quiet_age_q) >= ChanDrain) begin
        assert (chan_idle);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the proof inductive. Each one is proved like the property.
  // ---------------------------------------------------------------------------

  localparam logic [1:0] StateFree = 2'd0;
  localparam logic [1:0] StateFilling = 2'd1;
  localparam logic [1:0] StateWritten = 2'd2;
  localparam logic [1:0] StateReady = 2'd3;

  logic [1:0] state[NB];
  logic [SLOT_W-1:0] owner[NB];
  logic [NB-1:0] closed;
  logic [NB-1:0] queued;  // a written event of the bundle waits in the buffer's queue
  logic [NB-1:0] in_use;  // written or ready for its slot
  logic [NB-1:0][2:0] fills_of;
  logic [NUM_SLOTS-1:0][CountW-1:0] fills_of_slot;
  logic [NUM_SLOTS-1:0][CountW-1:0] open_of_slot;
  logic [LAYER_CNT_W-1:0] watch_layers;
  logic [LAYER_CNT_W-1:0] watch_done;  // columns of the watched bundle already written
  logic watch_marker;
  logic read_marker;
  logic read_watched;
  logic wcol_first;
  logic [IdxW-1:0] wcol_bundle;

  assign wcol_first  = u_chan_buf.wcol_q.column == '0;
  assign wcol_bundle = u_chan_buf.wcol_q.bundle[IdxW-1:0];

  logic [3:0] queue_live;  // entries of the written queue in use

  always_comb begin
    for (int unsigned e = 0; e < 4; e++) begin
      logic [1:0] offset;
      offset = 2'(e) - u_chan_buf.written_rd_q;
      queue_live[e] = 3'(offset) < u_chan_buf.written_count_q;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      state[b]  = 2'(u_chan_buf.u_state.state_q[b]);
      owner[b]  = u_chan_buf.u_state.slot_q[b];
      closed[b] = u_chan_buf.u_state.closed_q[b];
      in_use[b] = state[b] == StateWritten || state[b] == StateReady;
      queued[b] = 1'b0;
      for (int unsigned e = 0; e < 4; e++) begin
        if (queue_live[e] && u_chan_buf.written_fifo_q[e].bundle == BUNDLE_W'(b)) begin
          queued[b] = 1'b1;
        end
      end
      fills_of[b] = 3'(u_chan_buf.next_valid_q && u_chan_buf.next_q.req.bundle == BUNDLE_W'(b)) +
          3'(u_chan_buf.cur_valid_q && u_chan_buf.cur_q.req.bundle == BUNDLE_W'(b));
      for (int unsigned k = 0; k < RamLatency; k++) begin
        fills_of[b] += 3'(u_chan_buf.read_stage_valid_q[k] && u_chan_buf.read_stage_q[k].last &&
                          u_chan_buf.read_stage_q[k].req.bundle == BUNDLE_W'(b));
      end
    end
    for (int unsigned t = 0; t < NUM_SLOTS; t++) begin
      fills_of_slot[t] =
          CountW'(u_chan_buf.next_valid_q && u_chan_buf.next_q.req.slot == SLOT_W'(t)) +
          CountW'(u_chan_buf.cur_valid_q && u_chan_buf.cur_q.req.slot == SLOT_W'(t)) +
          CountW'(u_chan_buf.note_q.valid && u_chan_buf.note_q.last &&
                  u_chan_buf.note_q.slot == SLOT_W'(t));
      for (int unsigned k = 0; k < RamLatency; k++) begin
        fills_of_slot[t] += CountW'(u_chan_buf.read_stage_valid_q[k] &&
                                    u_chan_buf.read_stage_q[k].last &&
                                    u_chan_buf.read_stage_q[k].req.slot == SLOT_W'(t));
      end
      open_of_slot[t] = CountW'(u_chan_buf.wcol_valid_q && wcol_first &&
                                u_chan_buf.wcol_q.slot == SLOT_W'(t));
      for (int unsigned b = 0; b < NB; b++) begin
        open_of_slot[t] += CountW'(state[b] != StateFree && owner[b] == SLOT_W'(t) && !closed[b]);
      end
    end
  end

  // What the watched entry holds, or will hold once a write in the RAM's request stage lands:
  // the marker exactly when its bundle's job is the watched one
  logic stage_req;
  logic stage_we;
  logic stage_hit;
  logic stage_marker;
  logic watch_word_marker;

  assign stage_req = u_chan_buf.u_ram.gen_request_stage.stage_req_q;
  assign stage_we = u_chan_buf.u_ram.gen_request_stage.stage_we_q;
  assign stage_hit = u_chan_buf.u_ram.gen_request_stage.stage_hit_q;
  assign stage_marker = u_chan_buf.u_ram.gen_request_stage.stage_wdata_q[47:32] != '0;
  assign watch_word_marker = u_chan_buf.u_ram.word_q[47:32] != '0;
  assign watch_marker = (stage_req && stage_we && stage_hit) ? stage_marker : watch_word_marker;

  // The write issued in the last cycle, which waits in the RAM's request stage
  logic write_flight_q;
  logic write_flight_hit_q;
  logic [SLOT_W-1:0] write_flight_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      write_flight_q <= 1'b0;
      write_flight_hit_q <= 1'b0;
      write_flight_slot_q <= '0;
    end else begin
      write_flight_q <= u_chan_buf.tw_go || u_chan_buf.wcol_go;
      write_flight_hit_q <= 32'(u_chan_buf.ram_addr) == watch_addr;
      write_flight_slot_q <= u_chan_buf.tw_go ? u_chan_buf.tw_q.slot : u_chan_buf.wcol_q.slot;
    end
  end
  assign watch_layers = job[owner[watch_bundle]].layers;

  always_comb begin
    watch_done = '0;
    if (u_chan_buf.finish_q && u_chan_buf.finish_bundle_q[IdxW-1:0] == watch_bundle) begin
      watch_done = watch_layers;
    end else if (u_chan_buf.wcol_valid_q && wcol_bundle == watch_bundle && !wcol_first) begin
      watch_done = LAYER_CNT_W'(u_chan_buf.wcol_q.column);
    end else if (col_active_q && col_bundle_q[IdxW-1:0] == watch_bundle) begin
      watch_done = LAYER_CNT_W'(col_next_q);
    end
  end

  assign read_watched = u_chan_buf.read_valid &&
      u_chan_buf.read_q.req.bundle[IdxW-1:0] == watch_bundle &&
      (u_chan_buf.read_q.table_row ? 32'(watch_row) == TABLE_ROW :
       ROW_W'(u_chan_buf.read_q.column) == watch_row);

  // Row reads in the RAM's request stage
  logic stage_read_watched;

  assign stage_read_watched = u_chan_buf.read_stage_valid_q[0] &&
      u_chan_buf.read_stage_q[0].req.bundle[IdxW-1:0] == watch_bundle &&
      (u_chan_buf.read_stage_q[0].table_row ? 32'(watch_row) == TABLE_ROW :
       ROW_W'(u_chan_buf.read_stage_q[0].column) == watch_row);
  assign read_marker = u_chan_buf.u_ram.rdata_o[47:32] != '0;

  // These describe the design without an abort and are checked in the unbounded proof only
  logic check_invariants;

  assign check_invariants = rst_n && !AbortFree;

  always_comb begin
    if (check_invariants) begin
      // Jobs and the watch
      for (int unsigned t = 0; t < NUM_SLOTS; t++) begin
        if (job[t].valid) assert (job[t].layers >= 1 && job[t].layers <= 16);
      end
      if (watch_live_q) assert (watch_used_q && job[watch_slot_q].valid);
      assert (32'(watch_row) <= TABLE_ROW);

      // Bundle states against what the dispatcher has seen
      for (int unsigned b = 0; b < NB; b++) begin
        assert (32'(u_chan_buf.u_state.pending_q[b]) == 32'(fills_of[b]));
        if (fills_of[b] != '0) assert (in_use[b]);
        if (seen_written_q[b]) begin
          assert (in_use[b] && owner[b] == seen_slot_q[b] && !closed[b] && !queued[b]);
        end
        if (closed[b]) assert (state[b] == StateReady && !seen_written_q[b]);
        if (state[b] == StateReady) assert (seen_written_q[b] || closed[b]);
        if (state[b] == StateWritten) assert (seen_written_q[b] != queued[b]);
        if (queued[b]) assert (state[b] == StateWritten);
        if (in_use[b]) assert (job[owner[b]].valid);
        if (state[b] == StateFilling) begin
          assert (job[owner[b]].valid);
          assert ((col_active_q && col_bundle_q[IdxW-1:0] == IdxW'(b) && col_slot_q == owner[b]) ||
                  (u_chan_buf.wcol_valid_q && wcol_bundle == IdxW'(b) && !wcol_first &&
                   u_chan_buf.wcol_q.last_of_bundle && u_chan_buf.wcol_q.slot == owner[b]) ||
                  (u_chan_buf.finish_q && u_chan_buf.finish_bundle_q[IdxW-1:0] == IdxW'(b) &&
                   u_chan_buf.finish_slot_q == owner[b]));
        end
        if (seen_written_q[b] && seen_table_q[b] &&
            !(u_chan_buf.tw_valid_q && u_chan_buf.tw_q.bundle == BUNDLE_W'(b))) begin
          assert (state[b] == StateReady);
        end
        if (seen_ready_q[b] && seen_written_q[b])
          assert (state[b] == StateReady && seen_table_q[b]);
        if (seen_written_q[b] && !seen_table_q[b]) assert (state[b] == StateWritten);
      end
      for (int unsigned e = 0; e < 4; e++) begin
        if (queue_live[e]) begin
          assert (32'(u_chan_buf.written_fifo_q[e].bundle) < NB);
          assert (owner[u_chan_buf.written_fifo_q[e].bundle[IdxW-1:0]] ==
                  u_chan_buf.written_fifo_q[e].slot);
        end
        for (int unsigned f = 0; f < 4; f++) begin
          if (e < f && queue_live[e] && queue_live[f]) begin
            assert (u_chan_buf.written_fifo_q[e].bundle != u_chan_buf.written_fifo_q[f].bundle);
          end
        end
      end
      assert (u_chan_buf.written_count_q <= 3'd4);
      assert (u_chan_buf.written_wr_q - u_chan_buf.written_rd_q == 2'(u_chan_buf.written_count_q));
      if (u_chan_buf.finish_q) begin
        assert (32'(u_chan_buf.finish_bundle_q) < NB);
        assert (state[u_chan_buf.finish_bundle_q[IdxW-1:0]] == StateFilling);
        assert (!queued[u_chan_buf.finish_bundle_q[IdxW-1:0]]);
      end

      // Table write-back in the buffer
      if (u_chan_buf.tw_valid_q) begin
        assert (32'(u_chan_buf.tw_q.bundle) < NB);
        assert (seen_written_q[u_chan_buf.tw_q.bundle[IdxW-1:0]] &&
                seen_table_q[u_chan_buf.tw_q.bundle[IdxW-1:0]] &&
                !seen_ready_q[u_chan_buf.tw_q.bundle[IdxW-1:0]]);
        assert (state[u_chan_buf.tw_q.bundle[IdxW-1:0]] == StateWritten);
        assert (owner[u_chan_buf.tw_q.bundle[IdxW-1:0]] == u_chan_buf.tw_q.slot);
      end
      if (u_chan_buf.ready_valid_q) begin
        assert (32'(u_chan_buf.ready_o.bundle) < NB);
        assert (!seen_ready_q[u_chan_buf.ready_o.bundle[IdxW-1:0]]);
        assert (seen_written_q[u_chan_buf.ready_o.bundle[IdxW-1:0]]);
        assert (seen_slot_q[u_chan_buf.ready_o.bundle[IdxW-1:0]] == u_chan_buf.ready_o.slot);
      end

      // Fills in the buffer
      if (u_chan_buf.next_valid_q) begin
        assert (u_chan_buf.cur_valid_q);
        assert (32'(u_chan_buf.next_q.req.bundle) < NB);
        assert (32'(u_chan_buf.next_q.req.lane) < NumLanes);
        assert (owner[u_chan_buf.next_q.req.bundle[IdxW-1:0]] == u_chan_buf.next_q.req.slot);
        assert (32'(u_chan_buf.next_q.base) == 32'(u_chan_buf.next_q.req.bundle) * CFG.bundle_rows);
        assert (u_chan_buf.next_q.last_column ==
                LAYER_W'(job[u_chan_buf.next_q.req.slot].layers - LAYER_CNT_W'(1)));
        if (u_chan_buf.next_q.req.with_table) begin
          assert (state[u_chan_buf.next_q.req.bundle[IdxW-1:0]] == StateReady);
        end
      end
      if (u_chan_buf.cur_valid_q) begin
        assert (32'(u_chan_buf.cur_q.req.bundle) < NB);
        assert (32'(u_chan_buf.cur_q.req.lane) < NumLanes);
        assert (owner[u_chan_buf.cur_q.req.bundle[IdxW-1:0]] == u_chan_buf.cur_q.req.slot);
        assert (32'(u_chan_buf.cur_q.base) == 32'(u_chan_buf.cur_q.req.bundle) * CFG.bundle_rows);
        assert (u_chan_buf.cur_q.last_column ==
                LAYER_W'(job[u_chan_buf.cur_q.req.slot].layers - LAYER_CNT_W'(1)));
        assert (u_chan_buf.cur_column_q <= u_chan_buf.cur_q.last_column);
        if (u_chan_buf.cur_table_q) begin
          assert (u_chan_buf.cur_q.req.with_table);
          assert (u_chan_buf.cur_column_q == u_chan_buf.cur_q.last_column);
        end
        if (u_chan_buf.cur_q.req.with_table) begin
          assert (state[u_chan_buf.cur_q.req.bundle[IdxW-1:0]] == StateReady);
        end
      end
      for (int unsigned k = 0; k < RamLatency; k++) begin
        if (u_chan_buf.read_stage_valid_q[k]) begin
          assert (32'(u_chan_buf.read_stage_q[k].req.bundle) < NB);
          assert (32'(u_chan_buf.read_stage_q[k].req.lane) < NumLanes);
          assert (job[u_chan_buf.read_stage_q[k].req.slot].valid);
          assert (in_use[u_chan_buf.read_stage_q[k].req.bundle[IdxW-1:0]]);
          assert (owner[u_chan_buf.read_stage_q[k].req.bundle[IdxW-1:0]] ==
                  u_chan_buf.read_stage_q[k].req.slot);
          assert (u_chan_buf.read_stage_q[k].table_row ||
                  32'(u_chan_buf.read_stage_q[k].column) <
                  32'(job[u_chan_buf.read_stage_q[k].req.slot].layers));
          if (u_chan_buf.read_stage_q[k].table_row) begin
            assert (state[u_chan_buf.read_stage_q[k].req.bundle[IdxW-1:0]] == StateReady);
          end
        end
      end
      if (read_watched) begin
        assert (read_marker == (watch_live_q && u_chan_buf.read_q.req.slot == watch_slot_q));
      end

      // The RAM's request stage holds the row read of the first read stage or the write
      // issued in the last cycle, never both
      assert (!(u_chan_buf.read_stage_valid_q[0] && write_flight_q));
      assert (stage_req == (u_chan_buf.read_stage_valid_q[0] || write_flight_q));
      if (stage_req) assert (stage_we == write_flight_q);
      if (u_chan_buf.read_stage_valid_q[0]) assert (stage_hit == stage_read_watched);
      if (stage_read_watched) begin
        assert (watch_word_marker == (watch_live_q &&
                u_chan_buf.read_stage_q[0].req.slot == watch_slot_q));
      end
      if (write_flight_q) begin
        assert (stage_hit == write_flight_hit_q);
        assert (job[write_flight_slot_q].valid);
        if (write_flight_hit_q) begin
          assert (stage_marker == (watch_live_q && write_flight_slot_q == watch_slot_q));
        end
      end

      // The write data select has one copy of the table register's valid per antenna group
      assert (u_chan_buf.tw_select_copy_q == (u_chan_buf.tw_valid_q ? '1 : '0));

      // Fill rows in the lanes' output registers and the dispatcher's note
      assert (u_chan_buf.note_q.valid == (u_chan_buf.fill_valid_q != '0));
      assert ((u_chan_buf.fill_valid_q & (u_chan_buf.fill_valid_q - 1'b1)) == '0);
      if (u_chan_buf.note_q.valid) begin
        assert (job[u_chan_buf.note_q.slot].valid);
        assert (32'(u_chan_buf.note_q.lane) < NumLanes);
      end
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (u_chan_buf.fill_valid_q[l]) begin
          assert (u_chan_buf.note_q.lane == LANE_W'(l));
          assert (u_chan_buf.note_q.slot == u_chan_buf.fill_q[l].slot);
          assert (u_chan_buf.note_q.bundle == u_chan_buf.fill_q[l].bundle);
          assert (u_chan_buf.note_q.last == u_chan_buf.fill_q[l].last);
        end
      end
      for (int unsigned t = 0; t < NUM_SLOTS; t++) begin
        assert (fills_q[t] == fills_of_slot[t]);
        assert (open_q[t] == open_of_slot[t]);
      end

      // Column writer against the channel stream
      if (u_chan_buf.wcol_valid_q) begin
        assert (32'(u_chan_buf.wcol_q.bundle) < NB);
        assert (job[u_chan_buf.wcol_q.slot].valid);
        assert (32'(u_chan_buf.wcol_q.column) < 32'(job[u_chan_buf.wcol_q.slot].layers));
        assert (u_chan_buf.wcol_q.last_of_bundle == (u_chan_buf.wcol_q.column ==
                LAYER_W'(job[u_chan_buf.wcol_q.slot].layers - LAYER_CNT_W'(1))));
        if (!wcol_first) begin
          assert (state[wcol_bundle] == StateFilling);
          assert (owner[wcol_bundle] == u_chan_buf.wcol_q.slot);
        end
      end
      if (col_active_q) begin
        assert (32'(col_bundle_q) < NB);
        assert (job[col_slot_q].valid);
        assert (col_next_q != '0 && 32'(col_next_q) < 32'(job[col_slot_q].layers));
        if (u_chan_buf.wcol_valid_q) begin
          assert (u_chan_buf.wcol_q.bundle == col_bundle_q);
          assert (u_chan_buf.wcol_q.slot == col_slot_q);
          assert (u_chan_buf.wcol_q.column + LAYER_W'(1) == col_next_q);
        end else begin
          assert (state[col_bundle_q[IdxW-1:0]] == StateFilling &&
                  owner[col_bundle_q[IdxW-1:0]] == col_slot_q);
        end
      end else if (u_chan_buf.wcol_valid_q) begin
        assert (u_chan_buf.wcol_q.last_of_bundle);
      end

      // The watched entry and the column data on its way to it
      if (u_chan_buf.wcol_valid_q) begin
        assert ((u_chan_buf.wcol_q.data[1].i != '0) == (watch_live_q &&
                u_chan_buf.wcol_q.slot == watch_slot_q && wcol_bundle == watch_bundle &&
                ROW_W'(u_chan_buf.wcol_q.column) == watch_row));
      end
      if (u_chan_buf.tw_valid_q) begin
        assert ((u_chan_buf.tw_q.table_row[0][47:32] != '0) == (watch_live_q &&
                u_chan_buf.tw_q.slot == watch_slot_q &&
                u_chan_buf.tw_q.bundle[IdxW-1:0] == watch_bundle && 32'(watch_row) == TABLE_ROW));
      end
      if (in_use[watch_bundle] && 32'(watch_row) < 32'(watch_layers)) begin
        assert (watch_marker == (watch_live_q && owner[watch_bundle] == watch_slot_q));
      end
      if (state[watch_bundle] == StateReady && 32'(watch_row) == TABLE_ROW) begin
        assert (watch_marker == (watch_live_q && owner[watch_bundle] == watch_slot_q));
      end
      if (state[watch_bundle] == StateFilling && 32'(watch_row) < 32'(watch_done)) begin
        assert (watch_marker == (watch_live_q && owner[watch_bundle] == watch_slot_q));
      end
    end
  end

  // The watched job reads its entry, and a later job reads the same entry again
  logic watch_read_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) watch_read_q <= 1'b0;
    else if ((fill_watched & fill_expected) != '0) watch_read_q <= 1'b1;
  end

  always_comb begin
    if (rst_n && !AbortFree) begin
      cover ((fill_watched & fill_expected) != '0);
      cover ((fill_watched & ~fill_expected) != '0 && watch_read_q);
    end
  end

  // An abort frees a bundle its job had taken, after the abort a bundle is filled again, and a
  // later job reads the watched entry after the watched job was aborted
  logic freed_q;
  logic abort_done_q;
  logic watch_aborted_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      freed_q <= 1'b0;
      abort_done_q <= 1'b0;
      watch_aborted_q <= 1'b0;
    end else begin
      if (abort_start && watch_live_q && abort_slots_i[watch_slot_q]) watch_aborted_q <= 1'b1;
      if ((u_chan_buf.release_slots & u_chan_buf.slot_busy) != '0) freed_q <= 1'b1;
      if (abort_finish && freed_q) abort_done_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && AbortFree) begin
      cover (abort_finish && freed_q);
      cover (fill_note.valid && abort_done_q);
      cover ((fill_watched & ~fill_expected) != '0 && watch_aborted_q && !watch_live_q);
    end
  end

endmodule
