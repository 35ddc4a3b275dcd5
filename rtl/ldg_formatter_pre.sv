// Precoded stream of the output formatter. Precoder halves are queued as one entry per 1,024-bit
// beat, and the queue returns credits to the router. Entries of an aborted slot are dropped at
// the queue head and in the output buffer, and an open packet of an aborted job is closed by an
// empty beat with TUSER.aborted.
module ldg_formatter_pre
  import ldg_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Only the tag is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_slots_t                 job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [NUM_SLOTS-1:0] abort_slots_i,
    // Precoder halves
    input  logic                       pre_valid_i,
    input  logic       [   SLOT_W-1:0] pre_slot_i,
    input  logic                       pre_half_i,
    input  logic                       pre_first_i,
    input  logic                       pre_last_symbol_i,
    input  logic                       pre_last_job_i,
    input  logic       [   WIDE_W-1:0] pre_data_i,
    output logic                       pre_credit_o,
    // Stream
    output wide_out_t                  pre_o,
    input  logic                       pre_tready_i,
    output logic       [          1:0] pre_re_gone_o,
    // Job end
    input  logic                       end_busy_i,
    output logic                       pre_end_push_o,
    output logic                       pre_out_valid_o,
    output logic       [   SLOT_W-1:0] pre_out_slot_o,
    output logic                       pre_out_re_first_o,
    output logic                       pre_out_re_end_o,
    output logic                       pre_out_job_end_o,
    output logic                       pre_fire_o,
    output logic                       pre_drop_o,
    output logic                       pre_close_needed_o
);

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
      .DEPTH (DEPTH)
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
      !(pre_beat.job_end && end_busy_i);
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

  // Output buffer head for the job end
  assign pre_end_push_o = pre_push && pre_beat.job_end;
  assign pre_out_valid_o = pre_out_valid;
  assign pre_out_slot_o = pre_out.slot;
  assign pre_out_re_first_o = pre_out.re_first;
  assign pre_out_re_end_o = pre_out.re_end;
  assign pre_out_job_end_o = pre_out.job_end;
  assign pre_fire_o = pre_fire;
  assign pre_drop_o = pre_drop;
  assign pre_close_needed_o = pre_close_needed;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre_o.tvalid && !pre_tready_i |=> pre_o.tvalid && $stable(
      pre_o
  ))
  else $error("ldg_formatter_pre: precoded beat changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre_o.tvalid && pre_o.tuser.aborted |-> pre_o.tlast && !pre_o.tuser.sof &&
                   pre_o.tdata == '0)
  else $error("ldg_formatter_pre: precoded closing beat not empty");

  // One closing beat per abort, and nothing of an aborted slot after it
  logic pre_closed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_closed_q <= 1'b0;
    end else begin
      pre_closed_q <= abort_slots_i != '0 && (pre_closed_q || pre_close_fire);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) pre_close_fire |-> !pre_closed_q)
  else $error("ldg_formatter_pre: second precoded closing beat in one abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre_fire && pre_closed_q |-> !abort_slots_i[pre_out.slot])
  else $error("ldg_formatter_pre: precoded beat of an aborted slot after its closing beat");
`endif

endmodule
