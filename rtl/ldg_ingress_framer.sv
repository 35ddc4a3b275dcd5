// Framing of one input stream: job start and tag checks, TLAST checks, padding and dropping.
// A beat that does not complete an item waits in the hold register, where a start-of-job
// beat is classified against the current and the next job of the stream. A start beat that
// falls inside a started job ends it, and the beat is classified once the rest of the job has
// been padded. An item leaves while its last beat is still on the stream, and that beat is
// taken with the item, so out_ready_i goes straight to in_ready_o. Beats of aborted jobs and
// of tags cancelled on this stream are dropped uncounted as they arrive, with or without sof
// and with or without a current job. Only a start beat inside a running job is taken first,
// to end that job, and an item offered before its last beat's tag was cancelled still takes
// that beat. Framing errors are counted in the cycle the beat that causes them is taken, so an
// early TLAST counts the item it cuts and every item it pads at once. The input timeout ends a
// job whose stream stays idle in the same way as a start beat of another job, without the tag
// error.
module ldg_ingress_framer
  import ldg_pkg::*;
#(
    parameter  int unsigned DATA_W    = WIDE_W,
    parameter  bit          TWO_BEATS = 1'b1,
    parameter  int unsigned ITEM_W    = SUBC_W,
    parameter  int unsigned GROUP_W   = SYM_W,
    localparam int unsigned OutW      = TWO_BEATS ? 2 * DATA_W : DATA_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Stream
    input  logic [DATA_W-1:0] in_data_i,
    input  logic              in_sof_i,
    input  logic [ TAG_W-1:0] in_tag_i,
    input  logic              in_last_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic              in_drop_i,
    input  logic              in_cancelled_i,
    input  logic              aborting_i,
    output logic              in_taken_o,

    // Current and next job of this stream
    input logic                job_valid_i,
    input logic [   TAG_W-1:0] job_tag_i,
    input logic [  ITEM_W-1:0] job_last_item_i,
    input logic [ GROUP_W-1:0] job_last_group_i,
    input logic                next_valid_i,
    input logic [   TAG_W-1:0] next_tag_i,
    input logic [2**TAG_W-1:0] cancelled_i,
    input logic [2**TAG_W-1:0] aborted_i,

    // Items, beat 0 in the low half
    output logic [   OutW-1:0] out_data_o,
    output logic [ ITEM_W-1:0] out_item_o,
    output logic [GROUP_W-1:0] out_group_o,
    output logic               out_last_of_group_o,
    output logic               out_valid_o,
    input  logic               out_ready_i,

    // Start beat taken into the hold register, and a held start beat taken as the current
    // job's first beat
    output logic start_beat_o,
    output logic first_beat_o,

    // Events of the current job
    output logic            job_end_o,
    output logic            started_o,
    output logic            tag_error_o,
    output logic [ITEM_W:0] framing_errors_o,

    // Item on out_data_o to be counted in the input statistics, once per item: as it leaves,
    // or in the cycle after the beat was taken for a wide item cut on its first beat. The
    // second case comes from a register, count_held_o.
    output logic count_item_o,
    output logic count_held_o,

    // INPUT_TIMEOUT, and the cycle in which the timeout ends the current job's input
    input  logic [INPUT_TIMEOUT_W-1:0] timeout_i,
    output logic                       timeout_o,

    // No item in assembly and no held beat of an aborted job
    output logic idle_o
);

  typedef enum logic [1:0] {
    SYNC_HUNT,
    SYNC_STEP,
    SYNC_DROP
  } sync_e;

  typedef enum logic [1:0] {
    HOLD_EMPTY,
    HOLD_RAW,
    HOLD_BEAT0,
    HOLD_ITEM
  } hold_e;

  typedef enum logic [1:0] {
    PAD_NONE,
    PAD_GROUP,
    PAD_JOB
  } pad_e;

  sync_e               sync_q;
  sync_e               sync_d;
  hold_e               hold_q;
  hold_e               hold_d;
  pad_e                pad_q;
  pad_e                pad_d;
  logic                started_q;
  logic                started_d;
  logic                open_q;
  logic                drop_odd_q;
  logic                drop_odd_d;
  logic  [ ITEM_W-1:0] item_q;
  logic  [ ITEM_W-1:0] item_d;
  logic  [GROUP_W-1:0] group_q;
  logic  [GROUP_W-1:0] group_d;
  logic  [ DATA_W-1:0] hold_data_q;
  logic  [  TAG_W-1:0] hold_tag_q;
  logic                hold_last_q;
  logic                hold_load;

  // Position in the job
  logic                last_of_group;
  logic                last_of_job;

  assign last_of_group = item_q == job_last_item_i;
  assign last_of_job   = last_of_group && group_q == job_last_group_i;

  // Items of the group after the current one, and with it
  logic [ITEM_W:0] items_after;
  logic [ITEM_W:0] items_from;

  assign items_after = (ITEM_W + 1)'(job_last_item_i - item_q);
  assign items_from  = items_after + (ITEM_W + 1)'(1);

  // Stream side
  logic port_item;
  logic take_free;
  logic drop_q;
  logic drop;
  logic cancel_q;
  logic cancel_start_q;
  logic start_cancelled;
  logic running_d;
  logic offered_q;
  logic skip;
  logic port_beat;
  logic cancelled_beat;
  logic in_fire;
  logic discard;
  logic expired_q;
  logic ending_q;
  logic ending_d;
  logic timeout_on;
  logic timing_out;
  logic job_ready;

  if (TWO_BEATS) begin : gen_port_two
    assign port_item = hold_q == HOLD_BEAT0 && !hold_last_q;
  end else begin : gen_port_one
    assign port_item = sync_q == SYNC_STEP && hold_q == HOLD_EMPTY && pad_q == PAD_NONE;
  end

  // A job's input is taken only once its descriptor has been accepted, so nothing is taken
  // while the stream has no current job.
  assign take_free = open_q && job_valid_i && hold_q == HOLD_EMPTY && pad_q == PAD_NONE;

  // Drops are decided from a registered match, so that TREADY does not depend on TUSER.
  // A beat that is not taken stays unchanged on the stream, so the match still holds while the
  // abort runs. The engine cancels an aborted job's tag before the abort ends, so a match made
  // in the last cycle of the abort is left to the cancelled match.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= open_q && in_valid_i && in_drop_i && !in_ready_o;
    end
  end

  assign drop = drop_q && aborting_i;

  // The cancelled look-up includes this cycle's cancel and uncancel, and a waiting beat that
  // matches is dropped in the next cycle. A beat that reaches the port in the cycle the engine
  // uncancels its tag is therefore the new job's, and one that was there before is dropped.
  // A beat whose item is already offered is never matched, because the item must not be
  // withdrawn. A start beat inside a running job must end that job, so it is only marked, and
  // the mark stays while it waits. Once taken it ends the job and is discarded, even if its
  // tag was uncancelled in the meantime.
  assign start_cancelled = in_sof_i && (in_cancelled_i || cancel_start_q);
  assign running_d = started_d && pad_d != PAD_JOB;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_q       <= 1'b0;
      cancel_start_q <= 1'b0;
    end else begin
      cancel_q <= open_q && in_valid_i && !in_ready_o && !offered_q &&
          (in_sof_i ? !running_d && start_cancelled : in_cancelled_i);
      cancel_start_q <= open_q && in_valid_i && !in_ready_o && start_cancelled;
    end
  end

  assign skip = drop || cancel_q;
  assign port_beat = in_valid_i && !skip;

  // From the cycle after the idle count reaches INPUT_TIMEOUT nothing more is taken for the job,
  // and an item in assembly waits only for the sink to take it cut short.
  assign timing_out = (expired_q && timeout_on) || ending_q;

  // Ready for a beat of the current job. TREADY raised only to drop a beat of an aborted job or
  // a cancelled tag is left out, so that the idle count does not run while the block stalls.
  assign job_ready = !timing_out && (port_item && job_valid_i ? out_ready_i : take_free);

  always_comb begin
    if (skip) begin
      in_ready_o = 1'b1;
    end else if (timing_out) begin
      in_ready_o = 1'b0;
    end else if (port_item && job_valid_i) begin
      in_ready_o = out_ready_i;
    end else begin
      in_ready_o = take_free;
    end
  end

  assign in_fire = in_valid_i && in_ready_o && !skip;

  // A cancelled beat that arrives fresh is discarded wherever it is taken. Where it would
  // complete an item, it holds the item back and is still taken with out_ready_i, so the tag
  // look-up reaches out_valid_o but never in_ready_o. If the sink is not ready, the beat waits
  // and the registered match drops it in the next cycle.
  // The look-up counts only until the item is first offered. A descriptor rejected while the
  // offered item waits for the sink can cancel the tag of its last beat, and the item is then
  // still taken whole with that beat, since the sink may already have planned for it.
  assign cancelled_beat = !in_sof_i && in_cancelled_i && !offered_q;
  assign discard = in_fire && (cancelled_beat || start_cancelled);
  assign in_taken_o = in_fire && !discard;

  // Item side
  logic item_real;
  logic item_cut;
  logic item_tlast;
  logic out_fire;

  always_comb begin
    out_valid_o = 1'b0;
    out_data_o  = '0;
    item_real   = 1'b0;
    item_cut    = 1'b0;
    item_tlast  = 1'b0;

    // A wide item's first beat is on the low half whenever nothing is padded, also while a
    // start beat is held, because a start beat cut by its own TLAST is counted from there.
    if (TWO_BEATS && pad_q == PAD_NONE) out_data_o[DATA_W-1:0] = hold_data_q;

    if (pad_q != PAD_NONE) begin
      out_valid_o = 1'b1;
    end else if (TWO_BEATS && hold_q == HOLD_BEAT0) begin
      out_valid_o = hold_last_q || timing_out || (port_beat && !cancelled_beat);
      item_real   = 1'b1;
      item_cut    = hold_last_q || timing_out || in_sof_i;
      item_tlast  = hold_last_q || in_last_i;
      if (!item_cut) out_data_o[OutW-1-:DATA_W] = in_data_i;
    end else if (!TWO_BEATS && hold_q == HOLD_ITEM) begin
      out_valid_o = 1'b1;
      item_real = 1'b1;
      item_tlast = hold_last_q;
      out_data_o[DATA_W-1:0] = hold_data_q;
    end else if (!TWO_BEATS && port_item) begin
      out_valid_o = port_beat && !in_sof_i && !cancelled_beat && !timing_out;
      item_real = 1'b1;
      item_tlast = in_last_i;
      out_data_o[DATA_W-1:0] = in_data_i;
    end

    // An aborted job stops in the cycle its abort is seen
    if (!job_valid_i) out_valid_o = 1'b0;
  end

  assign out_fire = out_valid_o && out_ready_i;
  assign out_item_o = item_q;
  assign out_group_o = group_q;
  assign out_last_of_group_o = last_of_group;

  // Item completed from the port, offered and not yet taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= port_item && out_valid_o && !out_ready_i && !timing_out;
    end
  end

  // Start-of-job beat in the hold register
  logic hold_cancelled;
  logic hold_aborted;
  logic classify;
  logic hold_counted_q;
  logic hold_counted;

  assign hold_cancelled = cancelled_i[hold_tag_q];
  assign hold_aborted = aborted_i[hold_tag_q];
  assign classify = hold_q == HOLD_RAW && pad_q == PAD_NONE;

  // A held start beat of a job not yet accepted is kept over an abort
  assign idle_o = !started_q && sync_q == SYNC_HUNT && pad_q == PAD_NONE &&
      (hold_q == HOLD_EMPTY || (hold_q == HOLD_RAW && !hold_aborted));

  // Framing errors of a beat, by where it falls. A beat that completes an item counts the
  // items its TLAST pads, or the job's missing last TLAST. The first beat of a wide item
  // counts, with TLAST, the item it cuts and the items padded after it. A job's start beat is
  // an item's first beat and counts as such.
  logic [ITEM_W:0] port_end_errors;
  logic [ITEM_W:0] port_begin_errors;
  logic [ITEM_W:0] port_start_errors;
  logic [ITEM_W:0] held_start_errors;

  assign port_end_errors   = in_last_i ? items_after : (ITEM_W + 1)'(last_of_job);
  assign port_begin_errors = in_last_i ? items_from : '0;

  if (TWO_BEATS) begin : gen_start_two
    assign port_start_errors = port_begin_errors;
    assign held_start_errors = hold_last_q ? items_from : '0;
  end else begin : gen_start_one
    assign port_start_errors = port_end_errors;
    assign held_start_errors = hold_last_q ? items_after : (ITEM_W + 1)'(last_of_job);
  end

  // Wide item cut on its first beat, counted in the next cycle from the hold register
  logic cut_taken_q;
  logic cut_taken;

  // Framing decisions
  always_comb begin
    sync_d           = sync_q;
    hold_d           = hold_q;
    pad_d            = pad_q;
    started_d        = started_q;
    drop_odd_d       = drop_odd_q;
    item_d           = item_q;
    group_d          = group_q;
    hold_load        = 1'b0;
    hold_counted     = 1'b0;
    cut_taken        = 1'b0;
    first_beat_o     = 1'b0;
    job_end_o        = 1'b0;
    started_o        = 1'b0;
    tag_error_o      = 1'b0;
    framing_errors_o = '0;

    // Item out
    if (out_fire) begin
      if (last_of_group) begin
        item_d  = '0;
        group_d = group_q + GROUP_W'(1);
      end else begin
        item_d = item_q + ITEM_W'(1);
      end
      if (item_real) begin
        hold_d = HOLD_EMPTY;
        // A held item was counted when its beat was taken
        if (port_item) begin
          framing_errors_o = TWO_BEATS && (in_sof_i || timing_out) ? (ITEM_W + 1)'(1) :
              port_end_errors;
        end
        if (in_fire && in_sof_i) begin
          // A start beat inside the item ends the job, so the rest of it is padded and the
          // beat waits for the next job, unless its tag is cancelled.
          if (!start_cancelled) begin
            hold_d    = HOLD_RAW;
            hold_load = 1'b1;
          end
          sync_d = SYNC_HUNT;
          pad_d = PAD_JOB;
          tag_error_o = 1'b1;
        end else if (timing_out) begin
          // The same for the timeout, with no beat to hold
          sync_d = SYNC_HUNT;
          pad_d  = PAD_JOB;
        end else if (last_of_group) begin
          if (!item_tlast && !last_of_job) begin
            sync_d = SYNC_DROP;
            drop_odd_d = 1'b0;
          end else begin
            sync_d = SYNC_STEP;
          end
        end else if (item_tlast) begin
          pad_d = PAD_GROUP;
        end
      end else if (last_of_group && pad_q == PAD_GROUP) begin
        pad_d  = PAD_NONE;
        sync_d = SYNC_STEP;
      end
      if (last_of_job) begin
        item_d    = '0;
        group_d   = '0;
        pad_d     = PAD_NONE;
        sync_d    = SYNC_HUNT;
        job_end_o = 1'b1;
        started_d = 1'b0;
      end
    end else if (in_fire && !port_item) begin
      // Beat taken into a free hold register, or dropped
      if (in_sof_i) begin
        if (!start_cancelled) begin
          hold_d    = HOLD_RAW;
          hold_load = 1'b1;
        end
        if (started_q) begin
          sync_d      = SYNC_HUNT;
          pad_d       = PAD_JOB;
          tag_error_o = 1'b1;
        end else if (!start_cancelled && in_tag_i == job_tag_i) begin
          started_o        = 1'b1;
          hold_counted     = 1'b1;
          cut_taken        = TWO_BEATS && in_last_i;
          framing_errors_o = port_start_errors;
        end
      end else if (TWO_BEATS && sync_q == SYNC_STEP && !discard) begin
        hold_d = HOLD_BEAT0;
        hold_load = 1'b1;
        cut_taken = in_last_i;
        framing_errors_o = port_begin_errors;
      end else if (sync_q == SYNC_DROP && !discard) begin
        framing_errors_o = (ITEM_W + 1)'(!TWO_BEATS || !drop_odd_q);
        drop_odd_d = !drop_odd_q;
        if (in_last_i) sync_d = SYNC_STEP;
      end
    end else if (in_fire && in_sof_i) begin
      // Start beat where a one-beat item was due
      if (!start_cancelled) begin
        hold_d    = HOLD_RAW;
        hold_load = 1'b1;
      end
      sync_d      = SYNC_HUNT;
      pad_d       = PAD_JOB;
      tag_error_o = 1'b1;
    end

    // Classify a held start-of-job beat once the stream has a job. No job is started here,
    // because a start beat inside a started job is held only until the job has been padded and
    // has ended. A start beat taken for the current job was counted as it was taken, one cycle
    // earlier. A held beat whose tag is cancelled meanwhile is dropped at once, also while the
    // job it ended is padded.
    if (hold_q == HOLD_RAW && hold_cancelled) begin
      hold_d = HOLD_EMPTY;
    end else if (classify && job_valid_i) begin
      if (hold_tag_q == job_tag_i) begin
        started_d    = 1'b1;
        started_o    = 1'b1;
        first_beat_o = 1'b1;
        sync_d    = SYNC_STEP;
        hold_d    = TWO_BEATS ? HOLD_BEAT0 : HOLD_ITEM;
        if (!hold_counted_q) begin
          cut_taken        = TWO_BEATS && hold_last_q;
          framing_errors_o = held_start_errors;
        end
      end else if (next_valid_i && hold_tag_q == next_tag_i) begin
        // The next job has begun, so we complete the current one with zeros.
        pad_d       = PAD_JOB;
        sync_d      = SYNC_HUNT;
        tag_error_o = 1'b1;
        started_d   = 1'b1;
        started_o   = 1'b1;
      end else begin
        hold_d      = HOLD_EMPTY;
        sync_d      = SYNC_HUNT;
        tag_error_o = 1'b1;
      end
    end

    // Input timeout. The job ends as if a start beat of another job had arrived, but without a
    // tag error. An item in assembly was cut above, once the sink takes it. A held start beat
    // that the classification takes as the next job's ends the job itself, and wins.
    ending_d  = 1'b0;
    timeout_o = 1'b0;
    if (timing_out && job_valid_i && !aborting_i) begin
      if (TWO_BEATS && hold_q == HOLD_BEAT0) begin
        ending_d  = !out_fire;
        timeout_o = expired_q;
      end else if (pad_d != PAD_JOB) begin
        sync_d    = SYNC_HUNT;
        pad_d     = PAD_JOB;
        started_d = 1'b1;
        started_o = 1'b1;
        timeout_o = 1'b1;
      end
    end

    // A job withdrawn in mid-stream is abandoned
    if (!job_valid_i && (started_q || sync_q != SYNC_HUNT || pad_q != PAD_NONE ||
                         hold_q == HOLD_BEAT0 || hold_q == HOLD_ITEM)) begin
      sync_d    = SYNC_HUNT;
      pad_d     = PAD_NONE;
      started_d = 1'b0;
      item_d    = '0;
      group_d   = '0;
      if (hold_q == HOLD_BEAT0 || hold_q == HOLD_ITEM) hold_d = HOLD_EMPTY;
      job_end_o        = 1'b0;
      started_o        = 1'b0;
      tag_error_o      = 1'b0;
      framing_errors_o = '0;
    end
  end

  assign start_beat_o = hold_load && in_sof_i;

  // Idle count of the input timeout. It holds the idle cycles plus one, so that it is compared
  // with INPUT_TIMEOUT straight from the register. A beat counts for the job only as its first
  // beat or as data, and every other beat taken is dropped. A start beat that ends a started
  // job restarts the count as the job change that follows it.
  logic                       job_beat;
  logic                       start_end;
  logic                       idle;
  logic                       restart;
  logic                       expired_d;
  logic [INPUT_TIMEOUT_W-1:0] idle_count_q;

  localparam logic [INPUT_TIMEOUT_W-1:0] CountOne = 1;

  assign timeout_on = timeout_i != '0;
  assign job_beat = started_o || (in_taken_o && !in_sof_i && sync_q == SYNC_STEP);
  assign start_end = in_fire && in_sof_i && started_q;
  assign restart = !timeout_on || !job_valid_i || aborting_i || timing_out || job_beat ||
      start_end || job_end_o;
  assign idle = job_ready && !restart;
  assign expired_d = idle && idle_count_q >= timeout_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q <= CountOne;
      expired_q    <= 1'b0;
      ending_q     <= 1'b0;
    end else begin
      expired_q <= expired_d;
      ending_q  <= ending_d;
      if (restart) begin
        idle_count_q <= CountOne;
      end else if (idle) begin
        idle_count_q <= idle_count_q + CountOne;
      end
    end
  end

  // Statistics of the item data. An item cut on its first beat was counted from the hold
  // register already, so it is not counted again when it leaves.
  logic held_cut;

  assign held_cut = TWO_BEATS && hold_q == HOLD_BEAT0 && hold_last_q;
  assign count_held_o = cut_taken_q;
  assign count_item_o = cut_taken_q || (out_fire && !held_cut);

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q         <= SYNC_HUNT;
      hold_q         <= HOLD_EMPTY;
      pad_q          <= PAD_NONE;
      started_q      <= 1'b0;
      open_q         <= 1'b0;
      drop_odd_q     <= 1'b0;
      item_q         <= '0;
      group_q        <= '0;
      hold_tag_q     <= '0;
      hold_last_q    <= 1'b0;
      hold_counted_q <= 1'b0;
      cut_taken_q    <= 1'b0;
    end else begin
      sync_q      <= sync_d;
      hold_q      <= hold_d;
      pad_q       <= pad_d;
      started_q   <= started_d;
      open_q      <= 1'b1;
      drop_odd_q  <= drop_odd_d;
      item_q      <= item_d;
      group_q     <= group_d;
      cut_taken_q <= cut_taken;
      if (hold_load) begin
        hold_tag_q     <= in_tag_i;
        hold_last_q    <= in_last_i;
        hold_counted_q <= hold_counted;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) hold_data_q <= in_data_i;
  end

`ifndef SYNTHESIS
  // Assertions
  // Checked one edge into reset, because a simulation that starts in reset with random state
  // has not applied it before the first edge
  assert property (@(posedge clk_i) !rst_ni |=> !in_ready_o)
  else $error("ldg_ingress_framer: ready in reset or in the first cycle after it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {in_valid_i, out_ready_i, job_valid_i}
  ))
  else $error("ldg_ingress_framer: unknown handshake or job input");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      {in_data_i, in_sof_i, in_tag_i, in_last_i}
  ))
  else $error("ldg_ingress_framer: stream beat changed before it was taken");

  // An abort withdraws the item
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> !job_valid_i || out_valid_o && $stable(
      {out_data_o, out_item_o, out_group_o}
  ))
  else $error("ldg_ingress_framer: item changed before it was taken");

  // A beat is taken at the port for the current job, or dropped after it waited a cycle with
  // an aborted job's or a cancelled tag
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_ready_o && !job_valid_i |-> $past(
      in_valid_i && !in_ready_o && (in_drop_i || in_cancelled_i || cancel_start_q)
  ))
  else $error("ldg_ingress_framer: beat taken with no current job and nothing to drop it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_q |-> in_valid_i)
  else $error("ldg_ingress_framer: beat to drop withdrawn before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_q || cancel_start_q |-> in_valid_i)
  else $error("ldg_ingress_framer: cancelled beat withdrawn before it was dropped");

  // A waiting beat of a cancelled tag is dropped in the next cycle, unless it is a start beat
  // that must end the running job or the last beat of an item offered before the cancel
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q && in_valid_i && !in_ready_o && !offered_q &&
      (in_sof_i ? start_cancelled && !running_d : in_cancelled_i) |=> in_ready_o && !in_fire)
  else $error("ldg_ingress_framer: waiting beat of a cancelled tag not dropped");

  // A start beat seen with its tag cancelled is never held, so it is the first beat of no job
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_load && in_sof_i |-> !start_cancelled)
  else $error("ldg_ingress_framer: start beat of a cancelled tag held");

  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_counted |-> !start_cancelled)
  else $error("ldg_ingress_framer: start beat of a cancelled tag taken as a first beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni) first_beat_o |-> !hold_cancelled)
  else $error("ldg_ingress_framer: held start beat of a cancelled tag taken as a first beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_q == HOLD_RAW && hold_cancelled |=> hold_q == HOLD_EMPTY)
  else $error("ldg_ingress_framer: held start beat of a cancelled tag kept");

  // Two jobs in flight never share a tag, so the tag of a job still taking input is never
  // cancelled on its stream
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && started_q && pad_q == PAD_NONE && !timing_out |-> !cancelled_i[job_tag_i])
  else $error("ldg_ingress_framer: running job's own tag cancelled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !job_valid_i |=> idle_o || hold_q == HOLD_RAW)
  else $error("ldg_ingress_framer: item state kept without a current job");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_q == HOLD_BEAT0 || hold_q == HOLD_ITEM |-> started_q)
  else $error("ldg_ingress_framer: item held for a job that has not started");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pad_q != PAD_NONE |-> hold_q == HOLD_EMPTY || hold_q == HOLD_RAW)
  else $error("ldg_ingress_framer: padding while an item is held");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pad_q != PAD_NONE |-> !in_fire)
  else $error("ldg_ingress_framer: beat taken while the job is padded");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i |-> item_q <= job_last_item_i && group_q <= job_last_group_i)
  else $error("ldg_ingress_framer: position beyond the job");

  // A started job is either taking items or padded to its end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q && pad_q == PAD_NONE |-> sync_q != SYNC_HUNT)
  else $error("ldg_ingress_framer: started job hunting for a start beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni) classify |-> !started_q)
  else $error("ldg_ingress_framer: start beat classified inside a started job");

  // A job's start beat is counted at its first item
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !started_q |-> item_q == '0 && group_q == '0)
  else $error("ldg_ingress_framer: position kept outside a started job");

  // A start beat counted as it was taken is classified as the first beat of that job
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      classify && hold_counted_q && job_valid_i |-> hold_tag_q == job_tag_i)
  else $error("ldg_ingress_framer: start beat counted for a job other than its own");

  // An item cut on its first beat is in the hold register when it is counted
  if (TWO_BEATS) begin : gen_cut_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cut_taken_q |-> pad_q == PAD_NONE && hold_last_q &&
        (hold_q == HOLD_BEAT0 || hold_q == HOLD_RAW))
    else $error("ldg_ingress_framer: cut item counted without its first beat held");
  end else begin : gen_cut_checks_one
    assert property (@(posedge clk_i) disable iff (!rst_ni) !cut_taken_q)
    else $error("ldg_ingress_framer: one-beat item counted as cut");
  end

  // A started job counts a tag error only for the start beat that ends it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q && tag_error_o |-> in_fire && in_sof_i && (pad_d == PAD_JOB || job_end_o))
  else $error("ldg_ingress_framer: tag error of a started job without a start beat ending it");

  // An item completed from the port leaves together with the beat that completes it, unless
  // the timeout cuts it
  if (TWO_BEATS) begin : gen_two_beat_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o && out_ready_i && hold_q == HOLD_BEAT0 && !hold_last_q && !timing_out |->
        in_valid_i && in_ready_o)
    else $error("ldg_ingress_framer: item left without taking its last beat");
  end

  // A beat taken where it completes an item either leaves with the item or is discarded
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_fire && port_item && !in_sof_i |-> out_fire != discard)
  else $error("ldg_ingress_framer: beat taken at the end of an item neither sent nor discarded");

  // Only an abort withdraws an offered item, whatever the tag look-up of its last beat does
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o || aborting_i)
  else $error("ldg_ingress_framer: offered item withdrawn outside an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      offered_q |-> port_item && in_valid_i && !cancel_q)
  else $error("ldg_ingress_framer: last beat of an offered item lost or discarded");

  // Input timeout
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_o |-> timeout_on && job_valid_i)
  else $error("ldg_ingress_framer: input timeout with INPUT_TIMEOUT zero or without a job");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aborting_i |-> !timeout_o && !expired_d)
  else $error("ldg_ingress_framer: idle count or input timeout during an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni) timing_out |-> !in_fire)
  else $error("ldg_ingress_framer: beat taken after the input timeout");

  // The count reaches the limit only where the stream was ready for the job with nothing held
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      expired_q |-> pad_q == PAD_NONE && hold_q != HOLD_ITEM &&
      !(hold_q == HOLD_BEAT0 && hold_last_q))
  else $error("ldg_ingress_framer: idle count reached the limit while the stream stalled");

  // Only a wide item in assembly waits for the sink after the timeout
  if (TWO_BEATS) begin : gen_ending_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ending_q |-> hold_q == HOLD_BEAT0 && !hold_last_q && (out_valid_o || !job_valid_i))
    else $error("ldg_ingress_framer: item cut by the timeout not offered");
  end else begin : gen_ending_checks_one
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ending_q)
    else $error("ldg_ingress_framer: one-beat item waiting after the timeout");
  end

  // The timeout counts no tag error of its own
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_o && tag_error_o |-> classify)
  else $error("ldg_ingress_framer: tag error counted for the input timeout");

  // A timeout ends the job: it pads the rest of it, or cuts the item in assembly
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timeout_o |-> pad_d == PAD_JOB || job_end_o || ending_d)
  else $error("ldg_ingress_framer: input timeout that leaves the job running");
`endif

endmodule
