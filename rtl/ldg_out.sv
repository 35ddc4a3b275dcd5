// Output side: released results in sequence order go to the demapper (uplink, one or two
// halves of eight layers) or to the precoder output (downlink, two halves of 32 antennas),
// and the formatter turns them into stream beats. The router holds a credit for every
// formatter queue entry, so the datapaths never stall, and it starts a job on one stream
// only after every beat of the other stream has left, which keeps the global job order.
// On an abort we stop issuing the aborted slots' results, let what is inside drain into the
// formatter, which drops it, and report idle once nothing of an aborted job is left.
module ldg_out
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  job_slots_t                    job_i,
    input  abort_t                        abort_i,
    output logic                          abort_idle_o,
    input  release_t                      rel_i,
    input  logic                          rel_valid_i,
    output logic                          rel_ready_o,
    output narrow_out_t                   llr_o,
    input  logic                          llr_tready_i,
    output wide_out_t                     pre_o,
    input  logic                          pre_tready_i,
    output job_done_t                     done_o,
    output logic                          done_valid_o,
    input  logic                          done_ready_i,
    output output_stats_t [NUM_SLOTS-1:0] stats_o
);

  localparam int unsigned HalfLayers = MAX_LAYERS / 2;
  localparam int unsigned HalfAnt = MAX_ANT / 2;
  localparam int unsigned LlrDepth = 32;  // RE entries, covers the credit loop of about 16 cycles
  localparam int unsigned PreDepth = 16;  // beat entries, covers a loop of about 8 cycles
  localparam int unsigned CreditW = 6;
  localparam int unsigned PendingW = 8;
  localparam int unsigned AntPerCopy = 2;
  localparam int unsigned DownCopies = HalfAnt / AntPerCopy;

  // ---------------------------------------------------------------------------
  // Router
  // ---------------------------------------------------------------------------

  layer_vec_t rel_z;
  demap_param_t [MAX_LAYERS-1:0] rel_demap;
  down_payload_t rel_down_payload;
  logic rel_downlink;
  logic rel_two_halves;
  logic half_q;
  logic last_half;
  logic up_ok;
  logic down_ok;
  logic issue;
  logic [CreditW-1:0] llr_credits_q;
  logic [CreditW-1:0] pre_credits_q;
  logic [PendingW-1:0] llr_pending_q;
  logic [PendingW-1:0] pre_pending_q;
  logic llr_credit;
  logic pre_credit;
  logic [1:0] llr_re_gone;
  logic [1:0] pre_re_gone;
  logic take_llr_credit;
  logic take_pre_credits;
  logic [SLOT_W-1:0] route_slot;
  logic held_aborted;
  logic rel_ok;
  logic re_issue;

  // Uplink payload fields, in up_payload_t order from bit 0
  assign rel_z = rel_i.payload[$bits(layer_vec_t)-1:0];
  assign rel_demap = rel_i.payload[$bits(layer_vec_t)+:$bits(rel_demap)];
  assign rel_down_payload = down_payload_t'(rel_i.payload);

  // The second half of an RE whose slot is aborted after its first half is issued without a
  // release, so the datapaths see whole REs and the credits stay exact. The formatter drops it.
  logic [SLOT_W-1:0] issue_slot_q;

  // The demapper looks up each layer's job parameters with its own copy of the slot
  logic [HalfLayers-1:0][SLOT_W-1:0] issue_slot_copy_q;

  for (genvar c = 0; c < HalfLayers; c++) begin : gen_slot_copy
    always_ff @(posedge clk_i) begin
      if (rel_ok) begin
        issue_slot_copy_q[c] <= rel_i.slot;
      end
    end
  end

  assign held_aborted = half_q && abort_i.slots[issue_slot_q];
  assign route_slot = held_aborted ? issue_slot_q : rel_i.slot;
  assign rel_downlink = job_i[route_slot].mode == MODE_DOWNLINK;
  assign rel_two_halves = rel_downlink || job_i[route_slot].layers > LAYER_CNT_W'(HalfLayers);
  assign last_half = !rel_two_halves || half_q;

  // An uplink RE takes one queue entry, a downlink RE one entry per half. Both entries of a
  // downlink RE are taken with its first half, so its halves always pass back to back.
  assign up_ok = pre_pending_q == '0 && (half_q || llr_credits_q != '0);
  assign down_ok = llr_pending_q == '0 && (half_q || pre_credits_q >= CreditW'(2));
  assign rel_ok = rel_valid_i && !held_aborted && !abort_i.slots[rel_i.slot] &&
      (rel_downlink ? down_ok : up_ok);
  assign issue = rel_ok || held_aborted;
  assign rel_ready_o = rel_ok && last_half;
  assign re_issue = issue && last_half;
  assign take_llr_credit = issue && !rel_downlink && !half_q;
  assign take_pre_credits = issue && rel_downlink && !half_q;

  // Half select of the issue registers, one copy per layer of the uplink word (81 pins) and per
  // two antennas of the downlink word (80 pins)
  logic [HalfLayers-1:0] half_up_copy_q;
  logic [DownCopies-1:0] half_down_copy_q;

  for (genvar c = 0; c < HalfLayers; c++) begin : gen_half_up_copy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        half_up_copy_q[c] <= 1'b0;
      end else if (issue) begin
        half_up_copy_q[c] <= !last_half;
      end
    end
  end

  for (genvar c = 0; c < DownCopies; c++) begin : gen_half_down_copy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        half_down_copy_q[c] <= 1'b0;
      end else if (issue) begin
        half_down_copy_q[c] <= !last_half;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
      llr_credits_q <= CreditW'(LlrDepth);
      pre_credits_q <= CreditW'(PreDepth);
      llr_pending_q <= '0;
      pre_pending_q <= '0;
    end else begin
      if (issue) begin
        half_q <= !last_half;
      end
      llr_credits_q <= llr_credits_q - CreditW'(take_llr_credit) + CreditW'(llr_credit);
      pre_credits_q <= pre_credits_q - (take_pre_credits ? CreditW'(2) : '0) + CreditW'(pre_credit);
      llr_pending_q <= llr_pending_q + PendingW'(re_issue && !rel_downlink) -
          PendingW'(llr_re_gone);
      pre_pending_q <= pre_pending_q + PendingW'(re_issue && rel_downlink) - PendingW'(pre_re_gone);
    end
  end

  // Issue registers
  logic demap_valid_q;
  logic precode_valid_q;
  logic issue_half_q;
  logic issue_last_half_q;
  logic issue_first_q;
  logic issue_last_symbol_q;
  logic issue_last_job_q;
  cplx_t [HalfLayers-1:0] issue_z_q;
  demap_param_t [HalfLayers-1:0] issue_param_q;
  cplx_res_t [HalfAnt-1:0] issue_t_q;
  logic [RECIP_MANT_W-1:0] issue_isqrt_mant_q;
  logic [RECIP_EXP_W-1:0] issue_isqrt_exp_q;
  logic issue_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demap_valid_q   <= 1'b0;
      precode_valid_q <= 1'b0;
    end else begin
      demap_valid_q   <= issue && !rel_downlink;
      precode_valid_q <= issue && rel_downlink;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      issue_half_q      <= half_q;
      issue_last_half_q <= last_half;
    end
    if (rel_ok) begin
      issue_slot_q        <= rel_i.slot;
      issue_first_q       <= rel_i.first_of_job;
      issue_last_symbol_q <= rel_i.last_of_symbol;
      issue_last_job_q    <= rel_i.last_of_job;
    end
    for (int unsigned l = 0; l < HalfLayers; l++) begin
      if (issue && !rel_downlink) begin
        issue_z_q[l]     <= half_up_copy_q[l] ? rel_z[HalfLayers+l] : rel_z[l];
        issue_param_q[l] <= half_up_copy_q[l] ? rel_demap[HalfLayers+l] : rel_demap[l];
      end
    end
    for (int unsigned a = 0; a < HalfAnt; a++) begin
      if (issue && rel_downlink) begin
        issue_t_q[a] <= half_down_copy_q[a/AntPerCopy] ? rel_down_payload.t[HalfAnt+a] :
            rel_down_payload.t[a];
      end
    end
    if (issue && rel_downlink) begin
      issue_isqrt_mant_q <= rel_down_payload.isqrt_mant;
      issue_isqrt_exp_q <= rel_down_payload.isqrt_exp;
      issue_zero_q <= rel_down_payload.zero;
    end
  end

  // ---------------------------------------------------------------------------
  // Datapaths and formatter
  // ---------------------------------------------------------------------------

  logic demap_valid;
  logic [SLOT_W-1:0] demap_slot;
  logic [1:0][SLOT_W-1:0] demap_slot_copy;
  logic [2*NARROW_W/128-1:0] demap_half;
  logic demap_last_half;
  logic demap_first;
  logic demap_last_symbol;
  logic demap_last_job;
  logic [NARROW_W-1:0] demap_data;
  logic [NUM_SLOTS-1:0][15:0] demap_sat;
  logic [NUM_SLOTS-1:0][MAX_LAYERS-1:0][31:0] demap_sinr;

  ldg_demap #(
      .CFG(CFG)
  ) u_demap (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_i            (job_i),
      .abort_slots_i    (abort_i.slots),
      .in_valid_i       (demap_valid_q),
      .in_slot_i        (issue_slot_q),
      .in_slot_copy_i   (issue_slot_copy_q),
      .in_half_i        (issue_half_q),
      .in_last_half_i   (issue_last_half_q),
      .in_first_i       (issue_first_q),
      .in_last_symbol_i (issue_last_symbol_q),
      .in_last_job_i    (issue_last_job_q),
      .in_z_i           (issue_z_q),
      .in_param_i       (issue_param_q),
      .out_valid_o      (demap_valid),
      .out_slot_o       (demap_slot),
      .out_slot_copy_o  (demap_slot_copy),
      .out_half_copy_o  (demap_half),
      .out_last_half_o  (demap_last_half),
      .out_first_o      (demap_first),
      .out_last_symbol_o(demap_last_symbol),
      .out_last_job_o   (demap_last_job),
      .out_data_o       (demap_data),
      .sat_count_o      (demap_sat),
      .sinr_mean_o      (demap_sinr)
  );

  logic precode_valid;
  logic [SLOT_W-1:0] precode_slot;
  logic precode_half;
  logic precode_first;
  logic precode_last_symbol;
  logic precode_last_job;
  logic [WIDE_W-1:0] precode_data;
  logic [NUM_SLOTS-1:0][15:0] precode_sat;

  ldg_precode_out #(
      .CFG(CFG)
  ) u_precode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_i            (job_i),
      .abort_slots_i    (abort_i.slots),
      .in_valid_i       (precode_valid_q),
      .in_slot_i        (issue_slot_q),
      .in_half_i        (issue_half_q),
      .in_first_i       (issue_first_q),
      .in_last_symbol_i (issue_last_symbol_q),
      .in_last_job_i    (issue_last_job_q),
      .in_t_i           (issue_t_q),
      .in_isqrt_mant_i  (issue_isqrt_mant_q),
      .in_isqrt_exp_i   (issue_isqrt_exp_q),
      .in_zero_i        (issue_zero_q),
      .out_valid_o      (precode_valid),
      .out_slot_o       (precode_slot),
      .out_half_o       (precode_half),
      .out_first_o      (precode_first),
      .out_last_symbol_o(precode_last_symbol),
      .out_last_job_o   (precode_last_job),
      .out_data_o       (precode_data),
      .sat_count_o      (precode_sat)
  );

  logic drained;
  logic formatter_abort_idle;

  assign drained = llr_pending_q == '0 && pre_pending_q == '0 && !half_q;

  ldg_formatter #(
      .CFG      (CFG),
      .LLR_DEPTH(LlrDepth),
      .PRE_DEPTH(PreDepth)
  ) u_formatter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_i            (job_i),
      .abort_slots_i    (abort_i.slots),
      .drained_i        (drained),
      .abort_idle_o     (formatter_abort_idle),
      .llr_valid_i      (demap_valid),
      .llr_slot_i       (demap_slot),
      .llr_slot_copy_i  (demap_slot_copy),
      .llr_half_copy_i  (demap_half),
      .llr_last_half_i  (demap_last_half),
      .llr_first_i      (demap_first),
      .llr_last_symbol_i(demap_last_symbol),
      .llr_last_job_i   (demap_last_job),
      .llr_data_i       (demap_data),
      .llr_credit_o     (llr_credit),
      .pre_valid_i      (precode_valid),
      .pre_slot_i       (precode_slot),
      .pre_half_i       (precode_half),
      .pre_first_i      (precode_first),
      .pre_last_symbol_i(precode_last_symbol),
      .pre_last_job_i   (precode_last_job),
      .pre_data_i       (precode_data),
      .pre_credit_o     (pre_credit),
      .llr_o            (llr_o),
      .llr_tready_i     (llr_tready_i),
      .pre_o            (pre_o),
      .pre_tready_i     (pre_tready_i),
      .llr_re_gone_o    (llr_re_gone),
      .pre_re_gone_o    (pre_re_gone),
      .done_o           (done_o),
      .done_valid_o     (done_valid_o),
      .done_ready_i     (done_ready_i)
  );

  assign abort_idle_o = drained && formatter_abort_idle;

  // Statistics of the job in each slot
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (job_i[s].mode == MODE_DOWNLINK) begin
        stats_o[s].output_saturations = precode_sat[s];
        stats_o[s].sinr_mean = '0;
      end else begin
        stats_o[s].output_saturations = demap_sat[s];
        stats_o[s].sinr_mean = demap_sinr[s];
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_valid_i |-> job_i[rel_i.slot].valid)
  else $error("ldg_out: release for an empty job slot");

  // The reorder buffer withdraws a release of a slot that is aborted meanwhile
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rel_valid_i && !rel_ready_o |=> (rel_valid_i && $stable(
      rel_i
  )) || abort_i.slots[$past(
      rel_i.slot
  )])
  else $error("ldg_out: release changed while stalled");

  // Halves as the datapaths receive them. A half issued while its slot is aborted must be the
  // second half of an RE whose first half came in the cycle before and was issued outside the
  // abort, because no other result of an aborted job may reach the streams.
  logic entry;
  logic [NUM_SLOTS-1:0] entry_aborted_q;
  logic owed_q;
  logic owed_clean_q;
  logic [SLOT_W-1:0] owed_slot_q;

  assign entry = demap_valid_q || precode_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_aborted_q <= '0;
      owed_q <= 1'b0;
      owed_clean_q <= 1'b0;
      owed_slot_q <= '0;
    end else begin
      entry_aborted_q <= abort_i.slots;
      owed_q <= entry && !issue_last_half_q;
      if (entry) begin
        owed_clean_q <= !entry_aborted_q[issue_slot_q];
        owed_slot_q  <= issue_slot_q;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   entry && entry_aborted_q[issue_slot_q] |->
                   owed_q && owed_clean_q && owed_slot_q == issue_slot_q && issue_last_half_q)
  else $error("ldg_out: half of an aborted slot issued that no RE in flight owed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   half_up_copy_q == {HalfLayers{half_q}} && half_down_copy_q == {DownCopies{half_q}})
  else $error("ldg_out: copies of the half select disagree");

  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i.slots != '0 |-> abort_i.active)
  else $error("ldg_out: aborted slots outside an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_pending_q == '0 || pre_pending_q == '0)
  else $error("ldg_out: both streams hold REs at once");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_credits_q <= CreditW'(LlrDepth) && pre_credits_q <= CreditW'(PreDepth))
  else $error("ldg_out: more credits than queue entries");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   PendingW'(llr_re_gone) <= llr_pending_q && PendingW'(pre_re_gone) <= pre_pending_q)
  else $error("ldg_out: RE left a stream that held none");
`endif

endmodule
