// LLR and symbol stream of the output formatter. Demapper halves are joined into an RE, packed
// towards byte 0 and queued as one entry per RE, which leaves as one or two 512-bit beats. The
// queue returns credits to the router. The output stage drops REs of an aborted slot and closes
// an open packet of an aborted job.
module ldg_formatter_llr
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT,
    parameter int unsigned DEPTH = 32,
    localparam int unsigned HalfCopies = 2 * NARROW_W / 128
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Only the layout fields and the tag are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_slots_t                               job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ NUM_SLOTS-1:0]             abort_slots_i,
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
    // Stream
    output narrow_out_t                              llr_o,
    input  logic                                     llr_tready_i,
    output logic        [           1:0]             llr_re_gone_o,
    // Job end
    input  logic                                     end_busy_i,
    output logic                                     llr_end_push_o,
    output logic                                     llr_out_valid_o,
    output logic        [    SLOT_W-1:0]             llr_out_slot_o,
    output logic                                     llr_out_re_first_o,
    output logic                                     llr_out_re_end_o,
    output logic                                     llr_out_job_end_o,
    output logic                                     llr_fire_o,
    output logic                                     llr_drop_o,
    output logic                                     llr_close_needed_o
);

  localparam int unsigned UnitW = 16;  // two LLR bytes, the smallest step of a layer
  localparam int unsigned Units = 2 * NARROW_W / UnitW;
  localparam int unsigned LayerUnits = Units / MAX_LAYERS;
  localparam int unsigned ShiftW = $clog2(Units);
  localparam int unsigned BeatBytes = NARROW_W / 8;
  localparam int unsigned ByteCountW = $clog2(2 * BeatBytes + 1);
  localparam int unsigned CopyW = 128;
  localparam int unsigned BeatCopies = NARROW_W / CopyW;

  if (CFG.max_layers > MAX_LAYERS) begin : gen_layer_check
    $error("ldg_formatter_llr: more layers than an RE entry holds");
  end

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

  // The second half always follows the first in the next cycle, so the low half is simply the
  // data of the cycle before, and its 512 registers need no write enable
  always_ff @(posedge clk_i) begin
    low_half_q <= llr_data_i;
  end

  // The slot copies split the layout and job lookups between them
  always_comb begin
    llr_layout = layout_q[llr_slot_copy_i[0]];
    llr_layout.gap = layout_q[llr_slot_copy_i[1]].gap;
  end

  for (genvar c = 0; c < HalfCopies; c++) begin : gen_join
    localparam int unsigned Low = (c % (HalfCopies / 2)) * 128;

    if (c < HalfCopies / 2) begin : gen_low
      assign joined[0][Low+:128] = llr_half_copy_i[c] ? low_half_q[Low+:128] : llr_data_i[Low+:128];
    end else begin : gen_high
      assign joined[1][Low+:128] = llr_half_copy_i[c] ? llr_data_i[Low+:128] : '0;
    end
  end
  assign pack_valid = llr_valid_i && llr_last_half_i;
  assign pack_meta = '{
          slot: llr_slot_i,
          tag: job_i[llr_slot_copy_i[0]].tag,
          symbols: job_i[llr_slot_copy_i[0]].out_symbols,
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
      .DEPTH (DEPTH)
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

  // Split an RE into beats. The beat select of TDATA has one copy per 128 bits.
  logic llr_beat_q;
  logic [BeatCopies-1:0] beat_copy_q;
  logic [NARROW_W-1:0] beat_data;
  logic llr_two_beats;
  logic llr_re_end;
  llr_beat_t llr_beat;
  logic llr_push;
  logic llr_head_aborted;

  assign llr_two_beats = llr_head.meta.bytes > ByteCountW'(BeatBytes);
  assign llr_re_end = !llr_two_beats || llr_beat_q;
  assign llr_beat = '{
          tdata: beat_data,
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

  for (genvar c = 0; c < BeatCopies; c++) begin : gen_beat_copy
    localparam int unsigned Low = c * CopyW;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_copy_q[c] <= 1'b0;
      end else if (llr_head_aborted) begin
        beat_copy_q[c] <= 1'b0;
      end else if (llr_push) begin
        beat_copy_q[c] <= !llr_re_end;
      end
    end

    assign beat_data[Low+:CopyW] = beat_copy_q[c] ? llr_head.data[NARROW_W+Low+:CopyW] :
        llr_head.data[Low+:CopyW];
  end

  // Output buffer and port
  /* verilator lint_off UNUSEDSIGNAL */
  llr_beat_t llr_port;
  /* verilator lint_on UNUSEDSIGNAL */
  logic llr_port_valid;

  ldg_formatter_output #(
      .beat_t(llr_beat_t)
  ) u_llr_output (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_slots_i (abort_slots_i),
      .end_busy_i    (end_busy_i),
      .head_beat_i   (llr_beat),
      .head_valid_i  (llr_head_valid),
      .head_last_i   (1'b1),
      .head_aborted_o(llr_head_aborted),
      .push_o        (llr_push),
      .port_o        (llr_port),
      .port_valid_o  (llr_port_valid),
      .port_ready_i  (llr_tready_i),
      .re_gone_o     (llr_re_gone_o),
      .end_push_o    (llr_end_push_o),
      .out_valid_o   (llr_out_valid_o),
      .out_slot_o    (llr_out_slot_o),
      .out_re_first_o(llr_out_re_first_o),
      .out_re_end_o  (llr_out_re_end_o),
      .out_job_end_o (llr_out_job_end_o),
      .fire_o        (llr_fire_o),
      .drop_o        (llr_drop_o),
      .close_needed_o(llr_close_needed_o)
  );

  assign llr_o = '{
          tdata: llr_port.tdata,
          tkeep: llr_port.tkeep,
          tuser: llr_port.tuser,
          tlast: llr_port.tlast,
          tvalid: llr_port_valid
      };

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_o.tvalid && !llr_tready_i |=> llr_o.tvalid && $stable(
      llr_o
  ))
  else $error("ldg_formatter_llr: LLR beat changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_o.tvalid && !llr_o.tuser.aborted |->
                   llr_o.tkeep[0] && ((llr_o.tkeep + 1'b1) & llr_o.tkeep) == '0)
  else $error("ldg_formatter_llr: TKEEP not contiguous from byte 0");

  for (genvar k = 0; k < BeatBytes; k++) begin : gen_unused_byte_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     llr_o.tvalid && !llr_o.tkeep[k] |-> llr_o.tdata[8*k+:8] == '0)
    else $error("ldg_formatter_llr: unused byte %0d not zero", k);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_copy_q == {BeatCopies{llr_beat_q}})
  else $error("ldg_formatter_llr: copies of the beat select disagree");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_head_valid |-> llr_head.meta.bytes != '0)
  else $error("ldg_formatter_llr: RE without bytes");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   llr_valid_i && llr_last_half_i |-> layout_q[llr_slot_i].total != '0)
  else $error("ldg_formatter_llr: RE for a slot without layout");
`endif

endmodule
