// Output formatter of both streams. Each stream queues its halves and returns credits to the
// router, so nothing upstream ever stalls. After the last beat of a job has been taken we offer
// its job_done record. A job's last beat enters an output buffer only while no other job end is
// pending anywhere, so the records leave in job order. Once an abort has emptied both streams,
// each aborted job gets its done with the count of REs that left whole, oldest job first.
module ldg_formatter
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT,
    parameter int unsigned LLR_DEPTH = 32,
    parameter int unsigned PRE_DEPTH = 16,
    localparam int unsigned HalfCopies = 2 * NARROW_W / 128
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  job_slots_t                               job_i,
    input  logic        [ NUM_SLOTS-1:0]             abort_slots_i,
    input  logic                                     drained_i,
    output logic                                     abort_idle_o,
    // Demapper halves
    input  logic                                     llr_valid_i,
    input  logic        [    SLOT_W-1:0]             llr_slot_i,
    input  logic        [           1:0][SLOT_W-1:0] llr_slot_copy_i,
    input  logic        [HalfCopies-1:0]             llr_half_copy_i,
    input  logic                                     llr_last_half_i,
    input  logic                                     llr_first_i,
    input  logic                                     llr_last_symbol_i,
    input  logic                                     llr_last_job_i,
    input  logic        [  NARROW_W-1:0]             llr_data_i,
    output logic                                     llr_credit_o,
    // Precoder halves
    input  logic                                     pre_valid_i,
    input  logic        [    SLOT_W-1:0]             pre_slot_i,
    input  logic                                     pre_half_i,
    input  logic                                     pre_first_i,
    input  logic                                     pre_last_symbol_i,
    input  logic                                     pre_last_job_i,
    input  logic        [    WIDE_W-1:0]             pre_data_i,
    output logic                                     pre_credit_o,
    // Streams
    output narrow_out_t                              llr_o,
    input  logic                                     llr_tready_i,
    output wide_out_t                                pre_o,
    input  logic                                     pre_tready_i,
    output logic        [           1:0]             llr_re_gone_o,
    output logic        [           1:0]             pre_re_gone_o,
    // Job end
    output job_done_t                                done_o,
    output logic                                     done_valid_o,
    input  logic                                     done_ready_i
);

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------

  logic end_busy;
  logic llr_end_push;
  logic llr_out_valid;
  logic [SLOT_W-1:0] llr_out_slot;
  logic llr_out_re_first;
  logic llr_out_re_end;
  logic llr_out_job_end;
  logic llr_fire;
  logic llr_drop;
  logic llr_close_needed;

  ldg_formatter_llr #(
      .CFG  (CFG),
      .DEPTH(LLR_DEPTH)
  ) u_llr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_i             (job_i),
      .abort_slots_i     (abort_slots_i),
      .llr_valid_i       (llr_valid_i),
      .llr_slot_i        (llr_slot_i),
      .llr_slot_copy_i   (llr_slot_copy_i),
      .llr_half_copy_i   (llr_half_copy_i),
      .llr_last_half_i   (llr_last_half_i),
      .llr_first_i       (llr_first_i),
      .llr_last_symbol_i (llr_last_symbol_i),
      .llr_last_job_i    (llr_last_job_i),
      .llr_data_i        (llr_data_i),
      .llr_credit_o      (llr_credit_o),
      .llr_o             (llr_o),
      .llr_tready_i      (llr_tready_i),
      .llr_re_gone_o     (llr_re_gone_o),
      .end_busy_i        (end_busy),
      .llr_end_push_o    (llr_end_push),
      .llr_out_valid_o   (llr_out_valid),
      .llr_out_slot_o    (llr_out_slot),
      .llr_out_re_first_o(llr_out_re_first),
      .llr_out_re_end_o  (llr_out_re_end),
      .llr_out_job_end_o (llr_out_job_end),
      .llr_fire_o        (llr_fire),
      .llr_drop_o        (llr_drop),
      .llr_close_needed_o(llr_close_needed)
  );

  logic pre_end_push;
  logic pre_out_valid;
  logic [SLOT_W-1:0] pre_out_slot;
  logic pre_out_re_first;
  logic pre_out_re_end;
  logic pre_out_job_end;
  logic pre_fire;
  logic pre_drop;
  logic pre_close_needed;

  ldg_formatter_pre #(
      .DEPTH(PRE_DEPTH)
  ) u_pre (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_i             (job_i),
      .abort_slots_i     (abort_slots_i),
      .pre_valid_i       (pre_valid_i),
      .pre_slot_i        (pre_slot_i),
      .pre_half_i        (pre_half_i),
      .pre_first_i       (pre_first_i),
      .pre_last_symbol_i (pre_last_symbol_i),
      .pre_last_job_i    (pre_last_job_i),
      .pre_data_i        (pre_data_i),
      .pre_credit_o      (pre_credit_o),
      .pre_o             (pre_o),
      .pre_tready_i      (pre_tready_i),
      .pre_re_gone_o     (pre_re_gone_o),
      .end_busy_i        (end_busy),
      .pre_end_push_o    (pre_end_push),
      .pre_out_valid_o   (pre_out_valid),
      .pre_out_slot_o    (pre_out_slot),
      .pre_out_re_first_o(pre_out_re_first),
      .pre_out_re_end_o  (pre_out_re_end),
      .pre_out_job_end_o (pre_out_job_end),
      .pre_fire_o        (pre_fire),
      .pre_drop_o        (pre_drop),
      .pre_close_needed_o(pre_close_needed)
  );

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

  assign llr_count = (llr_out_re_first ? '0 : slot_count_q[llr_out_slot]) + 1'b1;
  assign pre_count = (pre_out_re_first ? '0 : slot_count_q[pre_out_slot]) + 1'b1;
  assign llr_job_end = llr_fire && llr_out_job_end;
  assign pre_job_end = pre_fire && pre_out_job_end;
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
        end else if (llr_fire && llr_out_re_end && llr_out_slot == SLOT_W'(s)) begin
          slot_count_q[s] <= llr_count;
        end else if (pre_fire && pre_out_re_end && pre_out_slot == SLOT_W'(s)) begin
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
      if (llr_end_push) begin
        llr_end_pending_q <= 1'b1;
      end else if (llr_job_end || (llr_drop && llr_out_job_end)) begin
        llr_end_pending_q <= 1'b0;
      end
      if (pre_end_push) begin
        pre_end_pending_q <= 1'b1;
      end else if (pre_job_end || (pre_drop && pre_out_job_end)) begin
        pre_end_pending_q <= 1'b0;
      end
      if (done_valid_o && done_ready_i) begin
        oldest_slot_q <= oldest_slot_q + SLOT_W'(1);
      end
      if (llr_job_end) begin
        done_valid_o <= 1'b1;
        done_o <= '{
            slot: llr_out_slot,
            aborted: abort_slots_i[llr_out_slot],
            re_count: llr_count
        };
      end else if (pre_job_end) begin
        done_valid_o <= 1'b1;
        done_o <= '{
            slot: pre_out_slot,
            aborted: abort_slots_i[pre_out_slot],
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
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("ldg_formatter: job_done changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(llr_job_end && pre_job_end))
  else $error("ldg_formatter: two jobs ended in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_job_end || pre_job_end |-> !done_valid_o)
  else $error("ldg_formatter: job end while the previous job_done is pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_job_end |-> llr_count == job_i[llr_out_slot].re_count)
  else $error("ldg_formatter: LLR job ended with a wrong RE count");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre_job_end |-> pre_count == job_i[pre_out_slot].re_count)
  else $error("ldg_formatter: precoded job ended with a wrong RE count");

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> done_o.slot == oldest_slot_q)
  else $error("ldg_formatter: job_done out of job order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && done_o.aborted |-> abort_slots_i[done_o.slot] &&
                   done_o.re_count <= job_i[done_o.slot].re_count)
  else $error("ldg_formatter: aborted job_done for a slot that is not aborted, or too many REs");
`endif

endmodule
