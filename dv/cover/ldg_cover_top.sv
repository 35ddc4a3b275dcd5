// Test-plan cover points of the top level, bound into every ldg_top
module ldg_cover_top
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT
) (
    // A monitor reads a few fields of each bus
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          clk_i,
    input logic          rst_n,
    input apb_req_t      apb_req_i,
    input apb_rsp_t      apb_rsp_o,
    input axi_req_t      axi_req_o,
    input axi_rsp_t      axi_rsp_i,
    input wide_in_t      rx_i,
    input logic          rx_tready_o,
    input narrow_out_t   llr_o,
    input logic          llr_tready_i,
    input wide_out_t     pre_o,
    input logic          pre_tready_i,
    input job_slots_t    job,
    input table_write_t  table_wr      [CFG.num_lanes],
    input logic          table_wr_valid[CFG.num_lanes],
    input logic          table_wr_ready[CFG.num_lanes],
    input pass_t         pass          [CFG.num_lanes],
    input column_write_t column,
    input logic          column_valid,
    input logic          column_ready,
    input bundle_event_t close,
    input logic          close_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NumBundles = CFG.num_bundles;
  localparam int unsigned SamplesPerBeat = WIDE_W / SAMPLE_W;
  localparam int unsigned RecentW = $clog2(LOOP_STAGES + 1);

  // Lint sees each sample argument declared twice and the covergroup members unused
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  // Job parameters, sampled once per job as it enters its slot
  covergroup cg_job with function sample (
      mode_e mode_value,
      logic [LAYER_CNT_W-1:0] layers_value,
      logic [ITER_CNT_W-1:0] iterations_value,
      ant_e antennas_value,
      logic [3:0] bundle_size_value
  );
    option.per_instance = 0;
    mode: coverpoint mode_value {
      bins mmse = {MODE_MMSE};
      bins box = {MODE_BOX};
      bins downlink = {MODE_DOWNLINK};
    }
    layers: coverpoint layers_value {
      bins one = {1};
      bins sixteen = {16};
    }
    iterations: coverpoint iterations_value {
      bins one = {1};
      bins eight = {8};
    }
    antennas: coverpoint antennas_value {
      bins ant16 = {ANT_16};
      bins ant32 = {ANT_32};
      bins ant64 = {ANT_64};
    }
    bundle_size: coverpoint bundle_size_value {
      bins one = {1};
      bins twelve = {12};
    }
  endgroup

  // Modulation of every active layer of an uplink job
  covergroup cg_modulation with function sample (mod_e modulation_value);
    option.per_instance = 0;
    modulation: coverpoint modulation_value {
      bins qpsk = {MOD_QPSK};
      bins qam16 = {MOD_QAM16};
      bins qam64 = {MOD_QAM64};
      bins qam256 = {MOD_QAM256};
    }
  endgroup

  // Status of every completion record
  covergroup cg_status with function sample (logic [7:0] status_value);
    option.per_instance = 0;
    status: coverpoint status_value {
      bins ok = {STATUS_OK};
      bins malformed = {STATUS_MALFORMED};
      bins axi_error = {STATUS_AXI_ERROR};
      bins aborted = {STATUS_ABORTED};
    }
  endgroup

  // Error codes, from records of status 1 or 2 and from reads of ERROR_INFO
  covergroup cg_error with function sample (logic [7:0] code_value);
    option.per_instance = 0;
    code: coverpoint code_value {
      bins mode = {ERR_MODE};
      bins layers = {ERR_LAYERS};
      bins iterations = {ERR_ITERATIONS};
      bins antennas = {ERR_ANTENNAS};
      bins bundle_size = {ERR_BUNDLE_SIZE};
      bins symbols = {ERR_SYMBOLS};
      bins bundle_range = {ERR_BUNDLE_RANGE};
      bins regularizer = {ERR_REGULARIZER};
      bins output_format = {ERR_OUTPUT};
      bins axi_read = {ERR_AXI_READ};
      bins axi_write = {ERR_AXI_WRITE};
    }
  endgroup

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  cg_job job_cover = new();
  cg_modulation modulation_cover = new();
  cg_status status_cover = new();
  cg_error error_cover = new();

  // Job loads
  logic [NUM_SLOTS-1:0] job_valid_q;
  logic [NUM_SLOTS-1:0][TAG_W-1:0] job_tag_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= '0;
      job_tag_q   <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        job_valid_q[s] <= job[s].valid;
        job_tag_q[s]   <= job[s].tag;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (job[s].valid && (!job_valid_q[s] || job[s].tag != job_tag_q[s])) begin
          job_cover.sample(job[s].mode, job[s].layers, job[s].iterations, job[s].antennas,
                           job[s].bundle_size);
          if (job[s].mode != MODE_DOWNLINK) begin
            for (int unsigned u = 0; u < MAX_LAYERS; u++) begin
              if (u < 32'(job[s].layers)) modulation_cover.sample(mod_e'(job[s].modulation[u]));
            end
          end
        end
      end
    end
  end

  // Completion records leave as one write burst each, status in byte 5, code in byte 7
  logic w_fire;
  logic w_first_q;
  logic record_first;
  logic [7:0] record_status;
  logic [7:0] record_code;

  assign w_fire        = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign record_first  = w_fire && w_first_q;
  assign record_status = axi_req_o.w.data[47:40];
  assign record_code   = axi_req_o.w.data[63:56];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      w_first_q <= 1'b1;
    end else if (w_fire) begin
      w_first_q <= axi_req_o.w.last;
    end
  end

  // ERROR_INFO reads
  logic error_info_read;

  assign error_info_read = apb_req_i.psel && apb_req_i.penable && !apb_req_i.pwrite &&
      apb_rsp_o.pready && apb_req_i.paddr == REG_ERROR_INFO && apb_rsp_o.prdata[7:0] != 8'(ERR_NONE);

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      if (record_first) begin
        status_cover.sample(record_status);
        if (record_status == STATUS_MALFORMED || record_status == STATUS_AXI_ERROR) begin
          error_cover.sample(record_code);
        end
      end
      if (error_info_read) error_cover.sample(apb_rsp_o.prdata[7:0]);
    end
  end

  // Lane activity per job slot over the last loop length
  logic [NUM_SLOTS-1:0] pass_now;
  logic [NUM_SLOTS-1:0][RecentW-1:0] recent_q;
  logic [NUM_SLOTS-1:0] slot_active;

  always_comb begin
    pass_now = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (pass[l].kind != PASS_NONE) pass_now[pass[l].slot] = 1'b1;
    end
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      slot_active[s] = pass_now[s] || recent_q[s] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      recent_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (pass_now[s]) recent_q[s] <= RecentW'(LOOP_STAGES);
        else if (recent_q[s] != '0) recent_q[s] <= recent_q[s] - 1'b1;
      end
    end
  end

  // Abort written on APB while lane contexts hold REs, then closed by an aborted record
  logic abort_write;
  logic abort_in_flight_q;

  assign abort_write = apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite &&
      apb_rsp_o.pready && apb_req_i.paddr == REG_CTRL && apb_req_i.pwdata[CTRL_ABORT];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      abort_in_flight_q <= 1'b0;
    end else if (abort_write && slot_active != '0) begin
      abort_in_flight_q <= 1'b1;
    end else if (record_first && record_status == STATUS_ABORTED) begin
      abort_in_flight_q <= 1'b0;
    end
  end

  // Zero column flagged in a box-mode bundle
  logic zero_column_box;

  always_comb begin
    zero_column_box = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (table_wr_valid[l] && table_wr_ready[l] && table_wr[l].zero_columns != '0 &&
          job[table_wr[l].slot].mode == MODE_BOX) begin
        zero_column_box = 1'b1;
      end
    end
  end

  // Full-scale received beat whose block exponent differs from the previous symbol's
  logic rx_fire;
  logic rx_full_scale;
  exp_t rx_exp_q;
  logic rx_exp_valid_q;

  assign rx_fire = rx_i.tvalid && rx_tready_o;

  always_comb begin
    rx_full_scale = 1'b0;
    for (int unsigned i = 0; i < SamplesPerBeat; i++) begin
      if (rx_i.tdata[i*SAMPLE_W+:SAMPLE_W] == 16'h7fff ||
          rx_i.tdata[i*SAMPLE_W+:SAMPLE_W] == 16'h8000) begin
        rx_full_scale = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rx_exp_q       <= '0;
      rx_exp_valid_q <= 1'b0;
    end else if (rx_fire) begin
      rx_exp_q       <= rx_i.tuser.exponent;
      rx_exp_valid_q <= 1'b1;
    end
  end

  // Bundle written again by a later job once its last reader has closed it
  logic [NumBundles-1:0] closed_q;
  logic [TAG_W-1:0] closed_tag_q[NumBundles];
  logic [SLOT_W-1:0] closed_slot_q[NumBundles];
  logic refill_behind;

  always_comb begin
    refill_behind = 1'b0;
    if (column_valid && column_ready && closed_q[column.bundle]) begin
      refill_behind = job[column.slot].tag != closed_tag_q[column.bundle] &&
          job[closed_slot_q[column.bundle]].valid &&
          job[closed_slot_q[column.bundle]].tag == closed_tag_q[column.bundle];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= '0;
      for (int unsigned b = 0; b < NumBundles; b++) begin
        closed_tag_q[b]  <= '0;
        closed_slot_q[b] <= '0;
      end
    end else begin
      if (column_valid && column_ready) closed_q[column.bundle] <= 1'b0;
      if (close_valid) begin
        closed_q[close.bundle]      <= 1'b1;
        closed_tag_q[close.bundle]  <= job[close.slot].tag;
        closed_slot_q[close.bundle] <= close.slot;
      end
    end
  end

  // Cover points
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_n);

  mode_change_no_drain :
  cover property (slot_active[0] && slot_active[1] && job[0].valid && job[1].valid &&
                  job[0].mode != job[1].mode);

  abort_with_contexts_in_flight :
  cover property (abort_in_flight_q && record_first && record_status == STATUS_ABORTED);

  box_zero_column :
  cover property (zero_column_box);

  full_scale_exponent_change :
  cover property (rx_fire && !rx_i.tuser.sof && rx_exp_valid_q && rx_full_scale &&
                  rx_i.tuser.exponent != rx_exp_q);

  bundle_refilled_behind_readers :
  cover property (refill_behind);

  llr_backpressure :
  cover property (llr_o.tvalid && !llr_tready_i);

  precoded_backpressure :
  cover property (pre_o.tvalid && !pre_tready_i);

  axi_aw_backpressure :
  cover property (axi_req_o.aw_valid && !axi_rsp_i.aw_ready);

  axi_w_backpressure :
  cover property (axi_req_o.w_valid && !axi_rsp_i.w_ready);

  axi_ar_backpressure :
  cover property (axi_req_o.ar_valid && !axi_rsp_i.ar_ready);

endmodule

bind ldg_top ldg_cover_top #(.CFG(CFG)) u_cover (.*);
