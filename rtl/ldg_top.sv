// Ladoga-MIMO top level.
// The job engine loads checked jobs into two slots that every unit reads. Received vectors and
// layer symbols pass the ingress to the dispatcher, which runs them on the lanes, and channel
// columns go through the channel buffer into the lanes' column stores. Results return in order
// through the reorder buffer to the output side. Every port ready and valid is held low until
// the reset has passed the synchronizer.
module ldg_top #(
    parameter ldg_pkg::ldg_cfg_t CFG = ldg_pkg::LDG_CFG_DEFAULT,
    parameter type apb_req_t = ldg_pkg::apb_req_t,
    parameter type apb_rsp_t = ldg_pkg::apb_rsp_t,
    parameter type axi_req_t = ldg_pkg::axi_req_t,
    parameter type axi_rsp_t = ldg_pkg::axi_rsp_t,
    parameter type wide_in_t = ldg_pkg::wide_in_t,
    parameter type narrow_in_t = ldg_pkg::narrow_in_t,
    parameter type narrow_out_t = ldg_pkg::narrow_out_t,
    parameter type wide_out_t = ldg_pkg::wide_out_t
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  apb_req_t    apb_req_i,
    output apb_rsp_t    apb_rsp_o,
    output axi_req_t    axi_req_o,
    input  axi_rsp_t    axi_rsp_i,
    input  wide_in_t    rx_i,
    output logic        rx_tready_o,
    input  wide_in_t    chan_i,
    output logic        chan_tready_o,
    input  narrow_in_t  sym_i,
    output logic        sym_tready_o,
    output narrow_out_t llr_o,
    input  logic        llr_tready_i,
    output wide_out_t   pre_o,
    input  logic        pre_tready_i,
    output logic        irq_o
);

  import ldg_pkg::*;

  // Reset synchronizer. rst_n resets the units; port_en is the same signal from a register of
  // its own, which feeds only the port gating below.
  logic rst_n;
  logic port_en;

  ldg_reset_sync #(
      .STAGES(2)
  ) u_reset_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rst_no (rst_n),
      .ready_o(port_en)
  );

  // Port gating. While the synchronized reset is low every port ready and valid is held low,
  // which covers rst_ni and the two edges after it rises. Inside, the units are in reset then,
  // so nothing is taken from an input either. The register file answers every access in its
  // access phase once out of reset (its PREADY is its reset), so PREADY is the port enable.
  apb_rsp_t apb_rsp;
  axi_req_t axi_req;
  logic rx_tready;
  logic chan_tready;
  logic sym_tready;
  narrow_out_t llr;
  wide_out_t pre;

  always_comb begin
    apb_rsp_o          = apb_rsp;
    apb_rsp_o.pready   = port_en;
    axi_req_o          = axi_req;
    axi_req_o.aw_valid = axi_req.aw_valid && port_en;
    axi_req_o.w_valid  = axi_req.w_valid && port_en;
    axi_req_o.b_ready  = axi_req.b_ready && port_en;
    axi_req_o.ar_valid = axi_req.ar_valid && port_en;
    axi_req_o.r_ready  = axi_req.r_ready && port_en;
    llr_o              = llr;
    llr_o.tvalid       = llr.tvalid && port_en;
    pre_o              = pre;
    pre_o.tvalid       = pre.tvalid && port_en;
  end

  assign rx_tready_o   = rx_tready && port_en;
  assign chan_tready_o = chan_tready && port_en;
  assign sym_tready_o  = sym_tready && port_en;

  // Start beats taken by the ingress and the first beat of each job, for the cycle count of
  // each job's record
  logic [2:0] start_beat;
  logic [2:0] first_beat;
  logic [2:0][SLOT_W-1:0] first_slot;

  // Abort broadcast and the units' idle reports
  abort_t abort;
  logic abort_idle;
  logic ingress_idle;
  logic chan_buf_idle;
  logic dispatch_idle;
  logic [CFG.num_lanes-1:0] lane_idle;
  logic reorder_idle;
  logic out_idle;
  logic lanes_idle;

  assign lanes_idle = dispatch_idle && &lane_idle;
  assign abort_idle = ingress_idle && chan_buf_idle && lanes_idle && reorder_idle && out_idle;

  // Job engine
  job_slots_t job;
  job_done_t done;
  logic done_valid;
  logic done_ready;
  ingress_stats_t [NUM_SLOTS-1:0] ingress_stats;
  logic [NUM_SLOTS-1:0] ingress_pending;
  output_stats_t [NUM_SLOTS-1:0] output_stats;
  logic [15:0] zero_columns[NUM_SLOTS];
  logic cancel_valid;
  logic [TAG_W-1:0] cancel_tag;
  logic uncancel_valid;
  logic [TAG_W-1:0] uncancel_tag;
  logic [INPUT_TIMEOUT_W-1:0] input_timeout;
  logic input_timeout_event;

  // The split is checked against each descriptor inside the engine, and no other unit reads it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BUNDLE_W-1:0] split;
  /* verilator lint_on UNUSEDSIGNAL */

  ldg_job_engine #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_job_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp_i),
      .irq_o            (irq_o),
      .job_o            (job),
      .abort_o          (abort),
      .abort_idle_i     (abort_idle),
      .done_i           (done),
      .done_valid_i     (done_valid),
      .done_ready_o     (done_ready),
      .ingress_stats_i  (ingress_stats),
      .ingress_pending_i(ingress_pending),
      .output_stats_i   (output_stats),
      .zero_columns_i   (zero_columns),
      .start_beat_i     (start_beat),
      .first_beat_i     (first_beat),
      .first_slot_i     (first_slot),
      .cancel_valid_o   (cancel_valid),
      .cancel_tag_o     (cancel_tag),
      .uncancel_valid_o (uncancel_valid),
      .uncancel_tag_o   (uncancel_tag),
      .split_o          (split),
      .input_timeout_o  (input_timeout),
      .input_timeout_i  (input_timeout_event)
  );

  // Ingress
  re_t re;
  logic re_valid;
  logic re_ready;
  column_write_t column;
  logic column_valid;
  logic column_ready;

  ldg_ingress #(
      .CFG        (CFG),
      .wide_in_t  (wide_in_t),
      .narrow_in_t(narrow_in_t)
  ) u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_i           (job),
      .abort_i         (abort),
      .abort_idle_o    (ingress_idle),
      .rx_i            (rx_i),
      .rx_tready_o     (rx_tready),
      .chan_i          (chan_i),
      .chan_tready_o   (chan_tready),
      .sym_i           (sym_i),
      .sym_tready_o    (sym_tready),
      .re_o            (re),
      .re_valid_o      (re_valid),
      .re_ready_i      (re_ready),
      .col_o           (column),
      .col_valid_o     (column_valid),
      .col_ready_i     (column_ready),
      .cancel_valid_i  (cancel_valid),
      .cancel_tag_i    (cancel_tag),
      .uncancel_valid_i(uncancel_valid),
      .uncancel_tag_i  (uncancel_tag),
      .stats_o         (ingress_stats),
      .stats_pending_o (ingress_pending),
      .start_beat_o    (start_beat),
      .first_beat_o    (first_beat),
      .first_slot_o    (first_slot),
      .input_timeout_i (input_timeout),
      .timeout_o       (input_timeout_event)
  );

  // Channel buffer
  fill_req_t fill_req;
  logic fill_req_valid;
  logic fill_req_ready;
  fill_t fill[CFG.num_lanes];
  fill_note_t fill_note;
  table_write_t table_wr[CFG.num_lanes];
  logic table_wr_valid[CFG.num_lanes];
  logic table_wr_ready[CFG.num_lanes];
  bundle_event_t written;
  logic written_valid;
  logic written_ready;
  bundle_event_t bundle_ready;
  logic bundle_ready_valid;
  bundle_event_t close;
  logic close_valid;

  ldg_chan_buf #(
      .CFG(CFG)
  ) u_chan_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .job_i             (job),
      .abort_i           (abort),
      .abort_lanes_idle_i(lanes_idle),
      .abort_idle_o      (chan_buf_idle),
      .col_i             (column),
      .col_valid_i       (column_valid),
      .col_ready_o       (column_ready),
      .fill_req_i        (fill_req),
      .fill_req_valid_i  (fill_req_valid),
      .fill_req_ready_o  (fill_req_ready),
      .fill_o            (fill),
      .fill_note_o       (fill_note),
      .table_wr_i        (table_wr),
      .table_wr_valid_i  (table_wr_valid),
      .table_wr_ready_o  (table_wr_ready),
      .written_o         (written),
      .written_valid_o   (written_valid),
      .written_ready_i   (written_ready),
      .ready_o           (bundle_ready),
      .ready_valid_o     (bundle_ready_valid),
      .close_i           (close),
      .close_valid_i     (close_valid),
      .zero_columns_o    (zero_columns)
  );

  // Dispatcher
  pass_t pass[CFG.num_lanes];
  logic rx_push[CFG.num_lanes];
  cplx_t [CFG.max_antennas-1:0] rx_data;
  logic result_pop[CFG.num_lanes];
  reorder_meta_t meta;
  logic meta_valid;
  logic [1:0] credit;

  ldg_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_i           (job),
      .abort_i         (abort),
      .abort_idle_o    (dispatch_idle),
      .re_i            (re),
      .re_valid_i      (re_valid),
      .re_ready_o      (re_ready),
      .pass_o          (pass),
      .rx_push_o       (rx_push),
      .rx_data_o       (rx_data),
      .res_pop_i       (result_pop),
      .fill_req_o      (fill_req),
      .fill_req_valid_o(fill_req_valid),
      .fill_req_ready_i(fill_req_ready),
      .fill_i          (fill_note),
      .written_i       (written),
      .written_valid_i (written_valid),
      .written_ready_o (written_ready),
      .ready_i         (bundle_ready),
      .ready_valid_i   (bundle_ready_valid),
      .close_o         (close),
      .close_valid_o   (close_valid),
      .meta_o          (meta),
      .meta_valid_o    (meta_valid),
      .credit_i        (credit)
  );

  // Lanes
  result_t result[CFG.num_lanes];
  logic result_valid[CFG.num_lanes];
  logic result_ready[CFG.num_lanes];
  logic result_drop[CFG.num_lanes];

  for (genvar lane = 0; lane < CFG.num_lanes; lane++) begin : gen_lanes
    ldg_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .lane_id_i       (LANE_W'(lane)),
        .job_i           (job),
        .abort_i         (abort),
        .abort_idle_o    (lane_idle[lane]),
        .pass_i          (pass[lane]),
        .rx_push_i       (rx_push[lane]),
        .rx_data_i       (rx_data),
        .fill_i          (fill[lane]),
        .table_wr_valid_o(table_wr_valid[lane]),
        .table_wr_ready_i(table_wr_ready[lane]),
        .table_wr_o      (table_wr[lane]),
        .result_valid_o  (result_valid[lane]),
        .result_ready_i  (result_ready[lane]),
        .result_o        (result[lane]),
        .result_drop_o   (result_drop[lane])
    );

    // A result dropped for an abort also returns its FIFO credit
    assign result_pop[lane] = (result_valid[lane] && result_ready[lane]) || result_drop[lane];
  end

  // Reorder buffer
  release_t release_data;
  logic release_valid;
  logic release_ready;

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
      .rel_o       (release_data),
      .rel_valid_o (release_valid),
      .rel_ready_i (release_ready),
      .credit_o    (credit)
  );

  // Output side
  ldg_out #(
      .CFG(CFG)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .job_i       (job),
      .abort_i     (abort),
      .abort_idle_o(out_idle),
      .rel_i       (release_data),
      .rel_valid_i (release_valid),
      .rel_ready_o (release_ready),
      .llr_o       (llr),
      .llr_tready_i(llr_tready_i),
      .pre_o       (pre),
      .pre_tready_i(pre_tready_i),
      .done_o      (done),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready),
      .stats_o     (output_stats)
  );

`ifndef SYNTHESIS
  // Assertions

  // Rising edges since the port reset rose, counted apart from the synchronizer. Every port
  // ready and valid is low in reset and at the first two edges after it.
  logic [1:0] edges_out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_out_of_reset_q <= '0;
    end else if (edges_out_of_reset_q < 2'd2) begin
      edges_out_of_reset_q <= edges_out_of_reset_q + 2'd1;
    end
  end

  assert property (@(posedge clk_i) edges_out_of_reset_q < 2'd2 |-> !apb_rsp_o.pready &&
      !rx_tready_o && !chan_tready_o && !sym_tready_o && !llr_o.tvalid && !pre_o.tvalid)
  else $error("ldg_top: port ready or valid in reset or in the two edges after it");

  assert property (@(posedge clk_i) edges_out_of_reset_q < 2'd2 |-> !axi_req_o.aw_valid &&
      !axi_req_o.w_valid && !axi_req_o.b_ready && !axi_req_o.ar_valid && !axi_req_o.r_ready)
  else $error("ldg_top: AXI4 valid or ready in reset or in the two edges after it");

  assert property (@(posedge clk_i) apb_rsp.pready == port_en)
  else $error("ldg_top: register file PREADY differs from the port enable");

  assert property (@(posedge clk_i) disable iff (!rst_n) done_valid && !done.aborted |-> done_ready)
  else $error("ldg_top: job done not taken");

  // An aborted job's done waits at most for the ingress's two-stage saturation count
  assert property (@(posedge clk_i) disable iff (!rst_n)
      done_valid && !done_ready ##1 done_valid && !done_ready |=> done_ready)
  else $error("ldg_top: aborted job done held more than two cycles");

  // Abort drain inside the block, without the output streams and the AXI4 bursts
  logic inner_idle;
  logic inner_done_q;
  int unsigned drain_cycles_q;

  assign inner_idle = ingress_idle && chan_buf_idle && lanes_idle && reorder_idle;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      inner_done_q   <= 1'b0;
      drain_cycles_q <= 0;
    end else if (!abort.active) begin
      inner_done_q   <= 1'b0;
      drain_cycles_q <= 0;
    end else begin
      inner_done_q   <= inner_done_q || inner_idle;
      drain_cycles_q <= drain_cycles_q + 1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_n)
      abort.active && drain_cycles_q >= ABORT_DRAIN_CYCLES |-> inner_done_q)
  else $error("ldg_top: abort drain inside the block took more than ABORT_DRAIN_CYCLES");

  // After ABORT_DONE the dispatcher, the lanes and the reorder buffer hold nothing
  logic [CFG.num_lanes-1:0] lane_empty;

  for (genvar lane = 0; lane < CFG.num_lanes; lane++) begin : gen_lane_empty
    assign lane_empty[lane] = u_dispatch.gen_lane[lane].u_ctx_seq.seq_empty &&
        u_dispatch.gen_lane[lane].u_quarters.quarters_empty && lane_idle[lane] &&
        !result_valid[lane];
  end

  assert property (@(posedge clk_i) disable iff (!rst_n) $fell(
      abort.active
  ) |-> u_dispatch.u_admit.admit_empty && u_dispatch.u_fillq.fillq_empty)
  else $error("ldg_top: reorder credit or dispatcher request left after the abort");

  assert property (@(posedge clk_i) disable iff (!rst_n) $fell(abort.active) |-> &lane_empty)
  else $error("ldg_top: context, queued RE, busy quarter or lane result left after the abort");

  assert property (@(posedge clk_i) disable iff (!rst_n) $fell(
      abort.active
  ) |-> u_reorder.reorder_empty)
  else $error("ldg_top: reorder entry left after the abort");
`endif

endmodule
