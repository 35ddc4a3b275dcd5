// Ordering proof: no RE is lost, duplicated or reordered between admission and release.
// The dispatcher, both lanes' pass tags, rx queues and result paths, and the reorder buffer are
// the product's. One RE, chosen freely, carries a marker bit in its data, and we check that it
// is released exactly once and exactly after the REs admitted before it.
module ldg_formal_order
  import ldg_pkg::*;
(
    input logic clk_i,

    // Job slots
    input logic [NUM_SLOTS-1:0] job_load_i,
    input logic [NUM_SLOTS-1:0] job_clear_i,
    input job_t                 job_new_i  [NUM_SLOTS],

    // REs
    input logic re_valid_i,
    input logic re_marker_i,

    // Channel buffer side
    input logic          fill_ready_i,
    input logic          fill_go_i,
    input bundle_event_t written_i,
    input logic          written_valid_i,
    input bundle_event_t ready_i,
    input logic          ready_valid_i,

    // Output side
    input logic rel_ready_i,

    // Abort: its start, the slots it names, and its end once every unit is idle
    input logic                 abort_go_i,
    input logic [NUM_SLOTS-1:0] abort_slots_i,
    input logic                 abort_end_i
);

  // The abort runs and the progress run are separate proofs of this harness. Without
  // LDG_FORMAL_ABORT the abort is tied off, as in the unbounded proof. LDG_FORMAL_DRAIN checks
  // the drain claims in place of the ordering claims, which are far cheaper for the solver and
  // so reach a greater depth on their own.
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
`ifdef LDG_FORMAL_PROGRESS
  localparam bit Progress = 1'b1;
`else
  localparam bit Progress = 1'b0;
`endif

  localparam ldg_cfg_t CFG = LDG_CFG_FORMAL;
  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned Depth = CFG.reorder_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned IdxW = $clog2(Depth);

  // Reset in the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  job_slots_t job;
  re_t re;
  logic re_ready;
  pass_t pass[NumLanes];
  logic rx_push[NumLanes];
  column_t rx_data;
  logic res_pop[NumLanes];
  fill_req_t fill_req;
  logic fill_req_valid;
  logic fill_req_ready;
  fill_note_t fill;
  logic written_ready;
  bundle_event_t close_event;
  logic close_valid;
  reorder_meta_t meta;
  logic meta_valid;
  logic [1:0] credit;
  logic dispatch_idle;
  logic reorder_idle;
  result_t result[NumLanes];
  logic result_valid[NumLanes];
  logic result_ready[NumLanes];
  release_t rel;
  logic rel_valid;
  abort_t abort;
  logic [NumLanes-1:0] lane_idle;
  logic units_idle;
  fill_t lane_fill;

  always_comb begin
    re = '0;
    re.data[0].i[0] = re_marker_i;
  end

  ldg_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_i           (job),
      .abort_i         (abort),
      .abort_idle_o    (dispatch_idle),
      .re_i            (re),
      .re_valid_i      (re_valid_i),
      .re_ready_o      (re_ready),
      .pass_o          (pass),
      .rx_push_o       (rx_push),
      .rx_data_o       (rx_data),
      .res_pop_i       (res_pop),
      .fill_req_o      (fill_req),
      .fill_req_valid_o(fill_req_valid),
      .fill_req_ready_i(fill_req_ready),
      .fill_i          (fill),
      .written_i       (written_i),
      .written_valid_i (written_valid_i),
      .written_ready_o (written_ready),
      .ready_i         (ready_i),
      .ready_valid_i   (ready_valid_i),
      .close_o         (close_event),
      .close_valid_o   (close_valid),
      .meta_o          (meta),
      .meta_valid_o    (meta_valid),
      .credit_i        (credit)
  );

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    ldg_formal_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .lane_id_i     (LANE_W'(l)),
        .job_i         (job),
        .abort_i       (abort),
        .abort_idle_o  (lane_idle[l]),
        .pass_i        (pass[l]),
        .rx_push_i     (rx_push[l]),
        .rx_data_i     (rx_data),
        .fill_i        (lane_fill),
        .result_valid_o(result_valid[l]),
        .result_ready_i(result_ready[l]),
        .result_o      (result[l])
    );

    assign res_pop[l] = result_valid[l] && result_ready[l];
  end

  ldg_reorder #(
      .CFG(CFG)
  ) u_reorder (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .abort_i     (abort),
      .abort_idle_o(reorder_idle),
      .res_i       (result),
      .res_valid_i (result_valid),
      .res_ready_o (result_ready),
      .meta_i      (meta),
      .meta_valid_i(meta_valid),
      .rel_o       (rel),
      .rel_valid_o (rel_valid),
      .rel_ready_i (rel_ready_i),
      .credit_o    (credit)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  logic commit;
  logic rel_fire;

  assign commit   = re_valid_i && re_ready;
  assign rel_fire = rel_valid && rel_ready_i;

  // Abort as the job engine drives it. It names every slot whose job is in flight (a job whose
  // REs have all been admitted and released may be left out, as when its done meets the abort
  // write), no job is loaded until it ends, and it ends only once every unit reports idle and
  // the aborted jobs have left their slots.
  abort_t abort_q;
  logic abort_start;
  logic abort_finish;
  logic [NUM_SLOTS-1:0] job_valid;
  logic [NUM_SLOTS-1:0] spent_q;
  logic [NUM_SLOTS-1:0][CountW-1:0] slot_open_q;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) job_valid[s] = job[s].valid;
  end

  assign units_idle = dispatch_idle && reorder_idle && &lane_idle;
  assign abort_start = AbortFree && rst_n && !abort_q.active && abort_go_i;
  assign abort_finish = abort_q.active && abort_end_i && units_idle &&
      (abort_q.slots & job_valid) == '0;
  assign abort = AbortFree ? abort_q : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      abort_q <= '0;
    end else if (abort_start) begin
      abort_q.active <= 1'b1;
      abort_q.slots  <= abort_slots_i;
    end else if (abort_finish) begin
      abort_q <= '0;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (abort_start && !job[s].valid) assume (!abort_slots_i[s]);
      if (abort_start && job[s].valid && !(spent_q[s] && slot_open_q[s] == '0)) begin
        assume (abort_slots_i[s]);
      end
    end
  end

  // Jobs: legal parameters, stable while valid, cleared only once every RE of the job has
  // been admitted and released, or at any time while the job is being aborted

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (!rst_n) begin
        job[s] <= '0;
        job[s].layers <= LAYER_CNT_W'(1);
        job[s].iterations <= ITER_CNT_W'(1);
        spent_q[s] <= 1'b0;
        slot_open_q[s] <= '0;
      end else begin
        if (!job[s].valid && job_load_i[s] && !abort.active && !abort_start) begin
          job[s] <= job_new_i[s];
          job[s].valid <= 1'b1;
          spent_q[s] <= 1'b0;
        end else if (job[s].valid && job_clear_i[s] &&
                     ((spent_q[s] && slot_open_q[s] == '0) || abort.slots[s])) begin
          job[s].valid <= 1'b0;
        end
        if (meta_valid && meta.slot == SLOT_W'(s) && meta.last_of_job) spent_q[s] <= 1'b1;
        slot_open_q[s] <= slot_open_q[s] +
            CountW'(meta_valid && meta.slot == SLOT_W'(s) && !abort.slots[s]) -
            CountW'(rel_fire && rel.slot == SLOT_W'(s));
        if (abort_start && abort_slots_i[s]) slot_open_q[s] <= '0;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      assume (job_new_i[s].mode inside {MODE_MMSE, MODE_BOX, MODE_DOWNLINK});
      assume (job_new_i[s].layers >= 1 && job_new_i[s].layers <= 16);
      assume (job_new_i[s].iterations >= 1 && job_new_i[s].iterations <= 8);
      assume (job_new_i[s].bundle_size >= 1 && job_new_i[s].bundle_size <= 12);
      assume (job_new_i[s].symbols >= 1 && job_new_i[s].symbols <= 16);
      assume (job_new_i[s].bundle_count >= 1);
      assume (32'(job_new_i[s].first_bundle) + 32'(job_new_i[s].bundle_count) <= CFG.num_bundles);
    end
  end

  // Job parameters one cycle back, as the lanes hold them from the second cycle after reset
  logic settled_q = 1'b0;
  job_slots_t job_last_q;

  always_ff @(posedge clk_i) begin
    settled_q  <= rst_n;
    job_last_q <= job;
  end

  // Written events wait for the dispatcher, and every event names a bundle of the buffer. The
  // buffer withdraws and withholds the events of aborted slots.
  bundle_event_t written_last_q;
  logic written_wait_q;

  always_ff @(posedge clk_i) begin
    written_last_q <= written_i;
    written_wait_q <= rst_n && written_valid_i && !written_ready;
  end

  always_comb begin
    if (written_wait_q && !abort.slots[written_last_q.slot]) begin
      assume (written_valid_i && written_i == written_last_q);
    end
    assume (32'(written_i.bundle) < CFG.num_bundles);
    assume (32'(ready_i.bundle) < CFG.num_bundles);
    assume (!(written_valid_i && abort.slots[written_i.slot]));
    assume (!(ready_valid_i && abort.slots[ready_i.slot]));
    // With the abort free and in the progress run, events name a job that has not taken its
    // last RE. Every bundle of a job is READY before its REs are admitted, so the buffer sends
    // no later event. A unit then holds nothing of a slot that an abort leaves out, and no
    // preprocessing of a slot with no job blocks admission.
    if ((AbortFree || Progress) && written_valid_i) begin
      assume (job[written_i.slot].valid && !spent_q[written_i.slot]);
    end
    if ((AbortFree || Progress) && ready_valid_i) begin
      assume (job[ready_i.slot].valid && !spent_q[ready_i.slot]);
    end
  end

  // Fills: each accepted request sends its last row at some later cycle. The buffer drops the
  // fills of aborted slots.
  logic fill_pending_q;
  fill_req_t fill_held_q;

  assign fill_req_ready = fill_ready_i && !fill_pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      fill_pending_q <= 1'b0;
      fill_held_q <= '0;
    end else if (fill_req_valid && fill_req_ready) begin
      fill_pending_q <= !abort.slots[fill_req.slot];
      fill_held_q <= fill_req;
    end else if (fill_go_i || abort.slots[fill_held_q.slot]) begin
      fill_pending_q <= 1'b0;
    end
  end

  always_comb begin
    fill = '0;
    fill.valid = fill_pending_q && fill_go_i && !abort.slots[fill_held_q.slot];
    fill.last = 1'b1;
    fill.lane = fill_held_q.lane;
    fill.quarter = fill_held_q.quarter;
    fill.bundle = fill_held_q.bundle;
    fill.slot = fill_held_q.slot;
  end

  // The lanes see the same fill as its layer-table row
  always_comb begin
    lane_fill = '0;
    lane_fill.valid = fill.valid;
    lane_fill.lane = fill.lane;
    lane_fill.quarter = fill.quarter;
    lane_fill.row = ROW_W'(TABLE_ROW);
    lane_fill.bundle = fill.bundle;
    lane_fill.slot = fill.slot;
    lane_fill.last = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Scoreboard of the marked RE
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    WATCH_BEFORE,
    WATCH_INSIDE,
    WATCH_AFTER
  } watch_e;

  watch_e watch_q;
  logic [CountW-1:0] open_q;  // REs admitted and not yet released
  logic [CountW-1:0] ahead_q;  // REs admitted before the marked one and not yet released
  logic marker_out;

  assign marker_out = rel.payload[0];

  // Only one RE carries the marker
  always_comb begin
    if (commit && watch_q != WATCH_BEFORE) assume (!re_marker_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      watch_q <= WATCH_BEFORE;
      open_q  <= '0;
      ahead_q <= '0;
    end else begin
      open_q <= open_q + CountW'(commit) - CountW'(rel_fire);
      if (rel_fire && watch_q == WATCH_INSIDE) begin
        if (ahead_q == '0) watch_q <= WATCH_AFTER;
        else ahead_q <= ahead_q - CountW'(1);
      end
      if (commit && re_marker_i) begin
        watch_q <= WATCH_INSIDE;
        ahead_q <= open_q - CountW'(rel_fire);
      end
      // Every RE in flight at an abort belongs to an aborted slot and is dropped, the marked
      // one too, which must then never come out
      if (abort_start) begin
        open_q <= '0;
        if (watch_q == WATCH_INSIDE || (commit && re_marker_i)) watch_q <= WATCH_AFTER;
      end
    end
  end

  always_comb begin
    if (rst_n && !Drain && rel_fire) begin
      // The marked RE comes out exactly when every RE admitted before it has come out
      assert (marker_out == (watch_q == WATCH_INSIDE && ahead_q == '0));
    end
    // Never more in flight than the reorder buffer holds
    if (rst_n && !Drain) assert (32'(open_q) <= Depth);
  end

  // ---------------------------------------------------------------------------
  // Abort: nothing is admitted or released while it runs, and once every unit is idle each
  // credit is home and the reorder buffer's head has caught up with the next sequence number
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n && abort.active && !Drain) begin
      assert (!commit);
      assert (!rel_fire);
      assert (!(rel_valid && abort.slots[rel.slot]));
    end
    if (rst_n && abort.active && Drain) begin
      if (units_idle) begin
        assert (32'(u_dispatch.u_admit.credit_cnt_q) == Depth);
        assert (credit == '0);
        assert (u_reorder.head_q == u_dispatch.u_admit.next_seq_q[IdxW-1:0]);
        assert (u_reorder.admitted_q == '0 && u_reorder.written_q == '0);
        assert (u_reorder.out_cnt_q == '0);
        assert (!u_reorder.issue_valid_q && !u_reorder.read_valid_q);
      end
    end
  end

  // Every unit is idle within DrainBound cycles of the abort's first cycle. Each aborted context
  // retires in its phase within one loop turn, a pass already in the tags leaves them in 12
  // cycles and its result leaves the FIFO right after, and the reorder buffer skips two entries
  // a cycle, so one loop turn and a few cycles for the registered idle flags are enough.
  localparam int unsigned DrainBound = LOOP_STAGES + 4;

  logic [7:0] abort_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || !abort.active) abort_age_q <= '0;
    else if (abort_age_q != '1) abort_age_q <= abort_age_q + 8'd1;
  end

  always_comb begin
    if (rst_n && abort.active && Drain && 32'(abort_age_q) >= DrainBound) assert (units_idle);
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the proof inductive. Each one is proved like the property. They
  // describe the design without an abort and are checked in the unbounded proof only.
  // An RE is known by its sequence number. Between admission and the write into the reorder
  // buffer it sits in exactly one place: a context sequencer's queue, a context, the pass
  // register, a stage of the pass tags (its emitting pass) or a result FIFO. Every copy of the
  // marker bit on the way equals mark(seq).
  // ---------------------------------------------------------------------------

  localparam int unsigned NumCtx = CFG.num_contexts;
  localparam int unsigned PassCntW = $clog2(MAX_LAYERS * MAX_ITER + 2);
  localparam int unsigned Stages = 13;
  localparam int unsigned Places = 2 + NumCtx + 1 + Stages + 2;

  logic check_invariants;

  assign check_invariants = rst_n && !AbortFree;

  // The progress run adds invariants on the job slots of the REs in flight
  logic check_progress;

  assign check_progress = rst_n && Progress && settled_q;


  logic [IdxW-1:0] watch_seq_q;

  always_ff @(posedge clk_i) begin
    if (commit && re_marker_i) watch_seq_q <= u_dispatch.u_admit.next_seq_q[IdxW-1:0];
  end

  function automatic logic mark(logic [SEQ_W-1:0] seq);
    return watch_q == WATCH_INSIDE && seq[IdxW-1:0] == watch_seq_q;
  endfunction

  function automatic logic emitting(pass_t pass);
    return pass.emit && pass.kind inside {PASS_ITER, PASS_NORM, PASS_EMIT};
  endfunction

  function automatic logic context_pass(pass_t pass);
    return pass.kind inside {PASS_ITER, PASS_NORM, PASS_EMIT};
  endfunction

  // Release side of the reorder buffer
  logic [IdxW-1:0] head;
  logic [IdxW-1:0] release_seq;  // sequence number of the next release
  logic [CountW-1:0] unread;  // admitted REs not yet read from the reorder buffer
  logic [Depth-1:0] window;  // admitted and not yet read
  logic [Depth-1:0] bank_bit;
  // The reorder buffer's copies of its head pointer and its groups of 128 word bits
  localparam int unsigned HeadCopies = 4 + SLOT_W + 3;
  localparam int unsigned WordGroups = (PAYLOAD_W + 127) / 128;

  logic [1:0] out_count;
  logic [1:0] in_flight;  // entries read and not yet in the output buffer
  logic [IdxW-1:0] read_seq;  // sequence number in the read stage
  logic [IdxW-1:0] issue_seq;  // sequence number in the issue stage

  assign head = u_reorder.head_q;
  assign out_count = u_reorder.out_cnt_q;
  assign in_flight = 2'(u_reorder.issue_valid_q) + 2'(u_reorder.read_valid_q);
  assign release_seq = head - IdxW'(out_count) - IdxW'(in_flight);
  assign unread = open_q - CountW'(out_count) - CountW'(in_flight);
  assign read_seq = release_seq + IdxW'(out_count);
  assign issue_seq = read_seq + IdxW'(u_reorder.read_valid_q);

  // Output buffer entry that holds the j-th release
  function automatic logic [1:0] out_entry(int unsigned j);
    return 2'((32'(u_reorder.out_rd_q) + j) % 3);
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      logic [IdxW-1:0] distance;
      distance  = IdxW'(i) - head;
      window[i] = CountW'(distance) < unread;
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : gen_bank_bit
    if (i % 2 == 0) begin : gen_even
      assign bank_bit[i] = u_reorder.gen_ram[0].u_ram.bit_q[i/2];
    end else begin : gen_odd
      assign bank_bit[i] = u_reorder.gen_ram[1].u_ram.bit_q[i/2];
    end
  end

  // Places of each lane. Stage 0 is the sequencer's pass register, stage 1 the lane's input
  // register and stage k + 1 tag stage k.
  logic [NumLanes-1:0][Places-1:0] place_valid;
  logic [NumLanes-1:0][Places-1:0][IdxW-1:0] place_seq;
  logic [NumLanes-1:0][Places-1:0][SLOT_W-1:0] place_slot;
  logic [Depth-1:0][5:0] copies;

  for (genvar l = 0; l < NumLanes; l++) begin : gen_places
    pass_t stage[Stages+1];
    logic [1:0] queue_count;
    logic queue_read;
    logic [1:0] fifo_count;
    logic fifo_read;
    logic [1:0] rx_count;
    logic rx_read;
    logic push_in;
    logic first_out;
    logic first_in;
    logic [4:0] emits;
    logic [2:0] waiting;
    logic [3:0][IdxW-1:0] waiting_seq;

    assign queue_count = u_dispatch.gen_lane[l].u_ctx_seq.queue_cnt_q;
    assign queue_read = u_dispatch.gen_lane[l].u_ctx_seq.queue_rd_q;
    assign fifo_count = gen_lane[l].u_lane.u_result.u_result_fifo.u_ptr.count_q;
    assign fifo_read = gen_lane[l].u_lane.u_result.u_result_fifo.u_ptr.read_ptr_q;
    assign rx_count = gen_lane[l].u_lane.u_rx_queue.u_ptr.count_q;
    assign rx_read = gen_lane[l].u_lane.u_rx_queue.u_ptr.read_ptr_q;
    assign push_in = gen_lane[l].u_lane.rx_push_q;
    assign first_out = stage[0].kind == PASS_ITER && stage[0].first;
    assign first_in = stage[1].kind == PASS_ITER && stage[1].first;

    always_comb begin
      stage[0] = pass[l];
      stage[1] = gen_lane[l].u_lane.pass_q;
      for (int unsigned k = 1; k < Stages; k++) begin
        stage[k+1] = gen_lane[l].u_lane.u_tags.stage_q[k];
      end
    end

    always_comb begin
      place_valid[l] = '0;
      place_seq[l]   = '0;
      place_slot[l]  = '0;
      for (int unsigned j = 0; j < 2; j++) begin
        place_valid[l][j] = 2'(j) < queue_count;
        place_seq[l][j] = u_dispatch.gen_lane[l].u_ctx_seq.queue_q[1'(j)^queue_read].seq[IdxW-1:0];
        place_slot[l][j] = u_dispatch.gen_lane[l].u_ctx_seq.queue_q[1'(j)^queue_read].slot;
      end
      for (int unsigned c = 0; c < NumCtx; c++) begin
        place_valid[l][2+c] = u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].state != 2'd0;
        place_seq[l][2+c]   = u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].seq[IdxW-1:0];
        place_slot[l][2+c]  = u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].slot;
      end
      for (int unsigned k = 0; k <= Stages; k++) begin
        place_valid[l][2+NumCtx+k] = emitting(stage[k]);
        place_seq[l][2+NumCtx+k]   = stage[k].seq[IdxW-1:0];
        place_slot[l][2+NumCtx+k]  = stage[k].slot;
      end
      for (int unsigned j = 0; j < 2; j++) begin
        place_valid[l][2+NumCtx+Stages+1+j] = 2'(j) < fifo_count;
        place_seq[l][2+NumCtx+Stages+1+j] =
            gen_lane[l].u_lane.u_result.u_result_fifo.entry_q[1'(j) ^ fifo_read].seq[IdxW-1:0];
        place_slot[l][2+NumCtx+Stages+1+j] =
            gen_lane[l].u_lane.u_result.u_result_fifo.entry_q[1'(j) ^ fifo_read].slot;
      end
    end

    always_comb begin
      emits = 5'(fifo_count);
      for (int unsigned k = 0; k <= Stages; k++) emits += 5'(emitting(stage[k]));
    end

    // REs whose vector is in the rx queue or on its way there, oldest first: the first pass in
    // the input register, the first pass in the pass register, then the sequencer's queue
    always_comb begin
      waiting = '0;
      waiting_seq = '0;
      if (first_in) begin
        waiting_seq[waiting[1:0]] = stage[1].seq[IdxW-1:0];
        waiting += 3'd1;
      end
      if (first_out) begin
        waiting_seq[waiting[1:0]] = stage[0].seq[IdxW-1:0];
        waiting += 3'd1;
      end
      for (int unsigned j = 0; j < 2; j++) begin
        if (2'(j) < queue_count) begin
          waiting_seq[waiting[1:0]] = place_seq[l][j];
          waiting += 3'd1;
        end
      end
    end

    always_comb begin
      if (check_invariants) begin
        // Pointers and counts
        assert (queue_count <= 2'd2);
        assert (u_dispatch.gen_lane[l].u_ctx_seq.queue_wr_q == (queue_read ^ queue_count[0]));
        assert (fifo_count <= 2'd2);
        assert (gen_lane[l].u_lane.u_result.u_result_fifo.u_ptr.write_ptr_q ==
                (fifo_read ^ fifo_count[0]));
        assert (rx_count <= 2'd2);
        assert (gen_lane[l].u_lane.u_rx_queue.u_ptr.write_ptr_q == (rx_read ^ rx_count[0]));
        assert (32'(rx_count) + 32'(push_in) + 32'(rx_push[l]) == 32'(waiting));
        assert (rx_count >= 2'(first_in));
        if (rx_push[l]) assert (queue_count != '0);
        if (push_in) assert (32'(queue_count) + 32'(first_out) >= 1 + 32'(rx_push[l]));
        assert (32'(u_dispatch.gen_lane[l].u_ctx_seq.credit_q) + 32'(emits) == 2);
        assert (gen_lane[l].u_lane.abort_q == '0);

        // Context passes run a whole number of loop turns behind their phase
        for (int unsigned k = 0; k <= Stages; k++) begin
          if (context_pass(stage[k])) begin
            assert (stage[k].ctx == u_dispatch.phase_q - CTX_W'(1) - CTX_W'(k));
            assert (32'(stage[k].ctx) < NumCtx);
          end
          if (stage[k].first) assert (stage[k].kind == PASS_ITER);
        end
        for (int unsigned k = 0; k <= 2; k++) begin
          if (stage[k].first) begin
            assert (u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[stage[k].ctx[1:0]].seq[IdxW-1:0] ==
                    stage[k].seq[IdxW-1:0]);
            assert (u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[stage[k].ctx[1:0]].state ==
                    (!stage[k].last ? 2'd1 : stage[k].emit ? 2'd0 : 2'd2));
          end
        end
        // A context is rewritten only in its next phase, after its pass has left the tags
        for (int unsigned k = 0; k <= Stages; k++) begin
          if (emitting(stage[k])) begin
            assert (u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[stage[k].ctx[1:0]].state == 2'd0);
          end
        end

        // Marker copies on the way into the lane
        for (int unsigned i = 0; i < 4; i++) begin
          if (32'(i) < 32'(rx_count)) begin
            assert (gen_lane[l].u_lane.u_rx_queue.u_ram.bit_q[rx_read^1'(i)] ==
                    mark(waiting_seq[i]));
          end else if (push_in && 32'(i) == 32'(rx_count)) begin
            assert (gen_lane[l].u_lane.rx_data_q[0].i[0] == mark(waiting_seq[i]));
          end else if (rx_push[l] && 32'(i) + 1 == 32'(waiting)) begin
            assert (rx_data[0].i[0] == mark(waiting_seq[i]));
          end
        end
        if (stage[2].kind == PASS_ITER && stage[2].first) begin
          assert (gen_lane[l].u_lane.u_rx_queue.u_ram.rd_data_o[0] == mark(stage[2].seq));
        end

        // Marker of each context, once its first pass has stored it
        for (int unsigned c = 0; c < NumCtx; c++) begin
          if (u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].state != 2'd0 &&
              !(stage[0].first && stage[0].ctx == CTX_W'(c)) &&
              !(stage[1].first && stage[1].ctx == CTX_W'(c)) &&
              !(stage[2].first && stage[2].ctx == CTX_W'(c))) begin
            assert (gen_lane[l].u_lane.marker_q[c] ==
                    mark(u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].seq));
          end
        end
        for (int unsigned k = 0; k <= Stages; k++) begin
          if (emitting(stage[k]) && !(stage[k].first && k <= 2)) begin
            assert (gen_lane[l].u_lane.marker_q[stage[k].ctx] == mark(stage[k].seq));
          end
        end
        for (int unsigned j = 0; j < 2; j++) begin
          if (2'(j) < fifo_count) begin
            result_t entry;
            entry = gen_lane[l].u_lane.u_result.u_result_fifo.entry_q[1'(j)^fifo_read];
            assert (entry.payload[0] == mark(entry.seq));
          end
        end

        // The lane's copy of the job parameters
        if (settled_q) begin
          for (int unsigned t = 0; t < NUM_SLOTS; t++) begin
            assert (gen_lane[l].u_lane.job_q[t].layers == job_last_q[t].layers);
            assert (gen_lane[l].u_lane.job_q[t].mode == job_last_q[t].mode);
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      copies[i] = '0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        for (int unsigned p = 0; p < Places; p++) begin
          copies[i] += 6'(place_valid[l][p] && place_seq[l][p] == IdxW'(i));
        end
      end
    end
  end

  always_comb begin
    if (check_invariants) begin
      for (int unsigned t = 0; t < NUM_SLOTS; t++) begin
        assert (job[t].layers >= 1 && job[t].layers <= 16);
        assert (job[t].iterations >= 1 && job[t].iterations <= 8);
        assert (job[t].mode inside {MODE_MMSE, MODE_BOX, MODE_DOWNLINK});
      end

      // Credits and the window of sequence numbers
      assert (32'(open_q) + 32'(u_dispatch.u_admit.credit_cnt_q) + 32'(credit) == Depth);
      assert (32'(u_dispatch.u_admit.next_seq_q) < Depth);
      assert (u_dispatch.u_admit.next_seq_q[IdxW-1:0] - release_seq == IdxW'(open_q));
      if (meta_valid) begin
        assert (meta.seq[IdxW-1:0] == u_dispatch.u_admit.next_seq_q[IdxW-1:0] - IdxW'(1));
        assert (open_q != '0);
      end
      assert (32'(out_count) + 32'(in_flight) <= 3);
      assert (32'(out_count) + 32'(in_flight) <= 32'(open_q));
      assert (32'(u_reorder.out_rd_q) < 3);
      assert (u_reorder.out_wr_q == out_entry(32'(out_count)));
      assert (credit <= 2'd1);

      // Copies of the steering registers
      assert (u_reorder.head_copy_q == {HeadCopies{head}});
      assert (u_reorder.read_bank_copy_q == {WordGroups{u_reorder.read_bank_q}});
      for (int unsigned k = 0; k < 3; k++) begin
        assert (u_reorder.out_read_copy_q[k] == {WordGroups{u_reorder.out_rd_q == 2'(k)}});
        assert (u_reorder.out_write_copy_q[k] ==
                {WordGroups{u_reorder.read_valid_q && u_reorder.out_wr_q == 2'(k)}});
      end
      for (int unsigned b = 0; b < 2; b++) begin
        assert (u_reorder.grant_copy_q[b] == {WordGroups{u_reorder.grant_q[b]}});
      end

      // The marked RE
      if (watch_q == WATCH_INSIDE) begin
        assert (ahead_q < open_q);
        assert (IdxW'(ahead_q) == watch_seq_q - release_seq);
      end

      // Reorder entries: admitted, written, read and buffered
      for (int unsigned i = 0; i < Depth; i++) begin
        assert (u_reorder.admitted_q[i] ==
                (window[i] && !(meta_valid && meta.seq[IdxW-1:0] == IdxW'(i))));
        if (u_reorder.written_q[i]) assert (window[i] && bank_bit[i] == mark(SEQ_W'(i)));
        assert (32'(copies[i]) == 32'(window[i] && !u_reorder.written_q[i]));
      end
      assert (u_reorder.gen_ram[0].u_ram.gen_request.read_q ==
              (u_reorder.issue_valid_q && !u_reorder.issue_bank_q));
      assert (u_reorder.gen_ram[1].u_ram.gen_request.read_q ==
              (u_reorder.issue_valid_q && u_reorder.issue_bank_q));
      if (u_reorder.issue_valid_q) begin
        assert (u_reorder.issue_bank_q == issue_seq[0]);
        if (u_reorder.issue_bank_q) begin
          assert (u_reorder.gen_ram[1].u_ram.gen_request.bit_read_q == mark(SEQ_W'(issue_seq)));
        end else begin
          assert (u_reorder.gen_ram[0].u_ram.gen_request.bit_read_q == mark(SEQ_W'(issue_seq)));
        end
      end
      if (u_reorder.read_valid_q) begin
        assert (u_reorder.read_bank_q == read_seq[0]);
        if (u_reorder.read_bank_q) begin
          assert (u_reorder.gen_ram[1].u_ram.rd_data_o[0] == mark(SEQ_W'(read_seq)));
        end else begin
          assert (u_reorder.gen_ram[0].u_ram.rd_data_o[0] == mark(SEQ_W'(read_seq)));
        end
      end
      for (int unsigned j = 0; j < 3; j++) begin
        if (2'(j) < out_count) begin
          assert (u_reorder.gen_word[0].word_q[out_entry(j)][0] ==
                  mark(SEQ_W'(release_seq + IdxW'(j))));
        end
      end
    end
  end

  // Job slots of the REs in flight. An open RE (admitted and not yet released) keeps its job
  // loaded, because the slot counts it until its release, and every copy of the RE carries the
  // slot that the reorder buffer holds for it.
  logic [Depth-1:0][SLOT_W-1:0] entry_slot;
  logic [NUM_SLOTS-1:0][CountW-1:0] slot_count;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      entry_slot[i] = (meta_valid && meta.seq[IdxW-1:0] == IdxW'(i)) ? meta.slot :
          u_reorder.side_q[i].slot;
    end
    for (int unsigned t = 0; t < NUM_SLOTS; t++) begin
      slot_count[t] = '0;
      for (int unsigned j = 0; j < Depth; j++) begin
        if (32'(j) + 32'(meta_valid) < 32'(open_q) &&
            u_reorder.side_q[release_seq+IdxW'(j)].slot == SLOT_W'(t)) begin
          slot_count[t] += CountW'(1);
        end
      end
    end
  end

  always_comb begin
    // The first cycle after reset, before the copies have settled
    if (rst_n && Progress && !settled_q) begin
      assert (open_q == '0 && !meta_valid && !u_dispatch.u_admit.plan_ready_q);
      assert (u_dispatch.job_valid_q == '0 && u_dispatch.job_ok_q == '0);
      for (int unsigned t = 0; t < NUM_SLOTS; t++) begin
        assert (!job[t].valid && !spent_q[t] && !u_dispatch.u_admit.slot_spent_q[t]);
      end
    end
    if (check_progress) begin
      for (int unsigned t = 0; t < NUM_SLOTS; t++) begin
        // The dispatcher's copies of the job parameters
        assert (u_dispatch.job_valid_q[t] == job_last_q[t].valid);
        assert (job_last_q[t].layers >= 1 && job_last_q[t].layers <= 16);
        assert (job_last_q[t].iterations >= 1 && job_last_q[t].iterations <= 8);
        assert (u_dispatch.layers_m1_q[t] == LAYER_W'(job_last_q[t].layers - LAYER_CNT_W'(1)));
        assert (u_dispatch.iters_m1_q[t] == ITER_W'(job_last_q[t].iterations - ITER_CNT_W'(1)));
        assert (u_dispatch.downlink_q[t] == (job_last_q[t].mode == MODE_DOWNLINK));
        assert (u_dispatch.passes_q[t] ==
                PassCntW'(job_last_q[t].layers) * PassCntW'(job_last_q[t].iterations) +
                PassCntW'(job_last_q[t].mode == MODE_DOWNLINK));
        if (job[t].valid && job_last_q[t].valid) begin
          assert (job[t].layers == job_last_q[t].layers);
          assert (job[t].iterations == job_last_q[t].iterations);
          assert (job[t].mode == job_last_q[t].mode);
        end

        // The harness's view of a spent job against admission's
        if (job[t].valid) begin
          assert (spent_q[t] == (u_dispatch.u_admit.slot_spent_q[t] &&
                                 !(meta_valid && meta.slot == SLOT_W'(t) && meta.last_of_job)));
        end
        if (u_dispatch.job_ok_q[t] && !u_dispatch.u_admit.slot_spent_q[t]) begin
          assert (job[t].valid && job_last_q[t].valid);
        end

        assert (slot_open_q[t] == slot_count[t]);
      end
      if (u_dispatch.u_admit.plan_ready_q) begin
        assert (job[u_dispatch.u_admit.slot_q].valid);
        assert (job_last_q[u_dispatch.u_admit.slot_q].valid);
        assert (!u_dispatch.u_admit.slot_spent_q[u_dispatch.u_admit.slot_q]);
      end
      if (meta_valid) begin
        assert (!spent_q[meta.slot]);
        if (meta.last_of_job) assert (u_dispatch.u_admit.slot_spent_q[meta.slot]);
      end

      // Every open RE's job is loaded
      for (int unsigned j = 0; j < Depth; j++) begin
        if (32'(j) < 32'(open_q)) begin
          assert (job[entry_slot[release_seq+IdxW'(j)]].valid);
          assert (job_last_q[entry_slot[release_seq+IdxW'(j)]].valid);
        end
      end

      // Slots in the output buffer and in every place of the lanes
      for (int unsigned j = 0; j < 3; j++) begin
        if (2'(j) < out_count) begin
          assert (u_reorder.out_side_q[out_entry(j)].slot ==
                  u_reorder.side_q[release_seq+IdxW'(j)].slot);
        end
      end
      if (u_reorder.read_valid_q) begin
        assert (u_reorder.read_side_q.slot == u_reorder.side_q[read_seq].slot);
      end
      if (u_reorder.issue_valid_q) begin
        assert (u_reorder.issue_side_q.slot == u_reorder.side_q[issue_seq].slot);
      end
      for (int unsigned l = 0; l < NumLanes; l++) begin
        for (int unsigned p = 0; p < Places; p++) begin
          if (place_valid[l][p]) assert (place_slot[l][p] == entry_slot[place_seq[l][p]]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Progress. The environment stalls a release at most StallLimit cycles at a time, and takes
  // every fill request and sends its last row within FillLimit cycles each. The claims are
  // bounds on the stages of an RE's way through, and they are proved together with the
  // ordering invariants above.
  // ---------------------------------------------------------------------------

  localparam int unsigned StallLimit = 4;
  localparam int unsigned FillLimit = 8;

  logic [3:0] stall_q;
  logic [3:0] fill_wait_q;
  logic [3:0] fill_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      stall_q <= '0;
      fill_wait_q <= '0;
      fill_age_q <= '0;
    end else begin
      stall_q <= (rel_valid && !rel_ready_i) ? stall_q + 4'd1 : '0;
      fill_wait_q <= (fill_req_valid && !fill_req_ready) ? fill_wait_q + 4'd1 : '0;
      fill_age_q <= (fill_pending_q && !fill_go_i) ? fill_age_q + 4'd1 : '0;
    end
  end

  always_comb begin
    if (rst_n && Progress) begin
      if (rel_valid && 32'(stall_q) >= StallLimit) assume (rel_ready_i);
      if (fill_req_valid && 32'(fill_wait_q) >= FillLimit) assume (fill_ready_i);
      if (fill_pending_q && 32'(fill_age_q) >= FillLimit) assume (fill_go_i);
    end
  end

  localparam int unsigned AgeW = 12;

  // Loop. A context with an RE issues one pass per loop turn, so its final pass leaves the
  // sequencer at most LOOP_STAGES x (passes - 1) cycles after its first. busy_age_q counts the
  // cycles a context has been BUSY, which starts with its first pass on the pass register.
  logic [NumLanes-1:0][NumCtx-1:0] second_turn;

  for (genvar l = 0; l < NumLanes; l++) begin : gen_loop_bound
    for (genvar c = 0; c < NumCtx; c++) begin : gen_context
      logic [AgeW-1:0] busy_age_q;
      logic busy;
      logic [SLOT_W-1:0] slot;
      logic [PassCntW-1:0] layers;
      logic [PassCntW-1:0] iterations;
      logic [PassCntW-1:0] done;
      logic [CTX_W-1:0] distance;

      assign busy = u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].state == 2'd1;
      assign slot = u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].slot;
      assign layers = PassCntW'(u_dispatch.layers_m1_q[slot]) + PassCntW'(1);
      assign iterations = PassCntW'(u_dispatch.iters_m1_q[slot]) + PassCntW'(1);
      assign done = u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].norm ? layers * iterations :
          PassCntW'(u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].iteration) * layers +
          PassCntW'(u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].layer);
      assign distance = CTX_W'(c) - u_dispatch.phase_q;

      always_ff @(posedge clk_i) begin
        if (!rst_n || !busy) busy_age_q <= '0;
        else busy_age_q <= busy_age_q + AgeW'(1);
      end

      assign second_turn[l][c] = busy && 32'(busy_age_q) == LOOP_STAGES;

      always_comb begin
        if (check_progress && busy) begin
          // The claim
          assert (32'(busy_age_q) < LOOP_STAGES * (32'(u_dispatch.passes_q[slot]) - 1));

          // The job stays loaded, the position and the passes left agree, and one loop turn
          // per pass has gone by
          assert (job[slot].valid && job_last_q[slot].valid);
          assert (u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].layer <= u_dispatch.layers_m1_q[slot]);
          assert (u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].iteration <=
                  u_dispatch.iters_m1_q[slot]);
          if (u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].norm) begin
            assert (u_dispatch.downlink_q[slot]);
            assert (u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].layer ==
                    u_dispatch.layers_m1_q[slot]);
            assert (u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].iteration ==
                    u_dispatch.iters_m1_q[slot]);
          end
          assert (u_dispatch.gen_lane[l].u_ctx_seq.ctx_q[c].left ==
                  u_dispatch.passes_q[slot] - done);
          assert (32'(busy_age_q) + 32'(distance) == LOOP_STAGES * 32'(done) - 1);
        end
      end
    end
  end

  // Result FIFO. The head of a lane's result FIFO is taken within two cycles, because a bank
  // that refuses it grants the other lane, which it then masks for a cycle.
  localparam int unsigned HeadWait = 2;

  logic [NumLanes-1:0][3:0] head_wait;

  for (genvar l = 0; l < NumLanes; l++) begin : gen_head_bound
    logic [3:0] head_wait_q;

    assign head_wait[l] = head_wait_q;

    always_ff @(posedge clk_i) begin
      if (!rst_n || !result_valid[l] || result_ready[l]) head_wait_q <= '0;
      else if (head_wait_q != '1) head_wait_q <= head_wait_q + 4'd1;
    end

    logic taken;
    logic [NumLanes-1:0] bank_grant;

    assign taken = u_reorder.lane_taken[l];
    assign bank_grant = result[l].seq[0] ? u_reorder.grant_q[1] : u_reorder.grant_q[0];

    always_comb begin
      if (rst_n && Progress && result_valid[l]) begin
        assert (32'(head_wait_q) <= HeadWait);
        if (head_wait_q == 4'd1) assert (taken || (bank_grant != '0 && !bank_grant[l]));
        if (head_wait_q >= 4'd2) assert (taken);
      end
    end
  end

  // Result. The marked RE's result is written into the reorder buffer within ResultBound cycles
  // of its emitting pass on the pass register: 14 cycles to the result FIFO, at most one older
  // result ahead of it and HeadWait cycles for each.
  localparam int unsigned ResultBound = 14 + 2 * (HeadWait + 1);

  logic [AgeW-1:0] result_age_q;
  logic [NumLanes-1:0][Stages:0] result_stage;
  logic [NumLanes-1:0][1:0] result_entry;
  logic result_wait;

  always_comb begin
    result_wait = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned k = 0; k <= Stages; k++) begin
        result_stage[l][k] = watch_q == WATCH_INSIDE && place_valid[l][2+NumCtx+k] &&
            place_seq[l][2+NumCtx+k] == watch_seq_q;
      end
      for (int unsigned j = 0; j < 2; j++) begin
        result_entry[l][j] = watch_q == WATCH_INSIDE && place_valid[l][2+NumCtx+Stages+1+j] &&
            place_seq[l][2+NumCtx+Stages+1+j] == watch_seq_q;
      end
      if (result_stage[l] != '0 || result_entry[l] != '0) result_wait = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n || !result_wait) result_age_q <= '0;
    else if (result_age_q != '1) result_age_q <= result_age_q + AgeW'(1);
  end

  always_comb begin
    if (rst_n && Progress && result_wait) begin
      assert (32'(result_age_q) < ResultBound);
      if (check_invariants) begin
        for (int unsigned l = 0; l < NumLanes; l++) begin
          for (int unsigned k = 0; k <= Stages; k++) begin
            if (result_stage[l][k]) assert (32'(result_age_q) == k);
          end
          if (result_entry[l][0]) begin
            assert (32'(result_age_q) <= Stages + 1 + HeadWait + 1 + 32'(head_wait[l]));
          end
          if (result_entry[l][1]) begin
            assert (32'(result_age_q) <= Stages + 1 + 32'(head_wait[l]));
          end
        end
      end
    end
  end

  // Release. Once the marked RE is the oldest in flight and its result is in the reorder
  // buffer, it leaves within LastBound cycles: the issue, the RAM's two-cycle read, and the
  // longest stall at the output buffer. The RAM registers its request by the macros, which
  // adds one cycle to the bound.
  localparam int unsigned LastBound = 3 + StallLimit;

  logic [AgeW-1:0] last_age_q;
  logic last_ready;

  assign last_ready = watch_q == WATCH_INSIDE && ahead_q == '0 &&
      (u_reorder.written_q[watch_seq_q] || !window[watch_seq_q]);

  always_ff @(posedge clk_i) begin
    if (!rst_n || !last_ready) last_age_q <= '0;
    else if (last_age_q != '1) last_age_q <= last_age_q + AgeW'(1);
  end

  always_comb begin
    if (rst_n && Progress && last_ready) begin
      assert (32'(last_age_q) <= LastBound);
      if (check_invariants) begin
        if (window[watch_seq_q]) begin
          assert (last_age_q == '0);
        end else if (out_count == '0 && u_reorder.read_valid_q) begin
          assert (last_age_q <= AgeW'(2));
        end else if (out_count == '0) begin
          assert (last_age_q <= AgeW'(1));
        end else begin
          assert (32'(last_age_q) <= 3 + 32'(stall_q));
        end
        assert (32'(stall_q) <= StallLimit);
      end
    end
  end

  // The marked RE comes out behind an RE admitted before it
  logic behind_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) behind_q <= 1'b0;
    else if (commit && re_marker_i) behind_q <= open_q != '0;
  end

  always_comb begin
    if (rst_n && !AbortFree) cover (rel_fire && marker_out && behind_q);
  end

  // The progress run reaches a second pass of a context, a result FIFO head that waits, an emit
  // retry that again finds no credit, and the release of the marked RE after its result was
  // written behind an older one
  logic second_pass;
  logic head_waits;
  logic retry_again;
  logic last_behind_q;

  always_comb begin
    second_pass = second_turn != '0;
    head_waits  = 1'b0;
    retry_again = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (head_wait[l] != '0 && result_valid[l]) head_waits = 1'b1;
      if (pass[l].kind == PASS_EMIT && !pass[l].emit) retry_again = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) last_behind_q <= 1'b0;
    else if (last_ready && behind_q) last_behind_q <= 1'b1;
  end

  always_comb begin
    if (rst_n && Progress) begin
      cover (second_pass);
      cover (head_waits);
      cover (retry_again);
      cover (rel_fire && marker_out && last_behind_q);
    end
  end

  // An abort drops REs in flight and ends, and an RE admitted after it is released
  logic dropped_q;
  logic abort_done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
      abort_done_q <= 1'b0;
    end else begin
      if (abort_start && open_q != '0) dropped_q <= 1'b1;
      if (abort_finish && dropped_q) abort_done_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && AbortFree) begin
      cover (abort_start && open_q != '0);
      cover (abort_finish && dropped_q);
      cover (rel_fire && abort_done_q);
    end
  end

endmodule
