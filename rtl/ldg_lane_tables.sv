// Fill row register and layer tables of the lane.
// A fill row for this lane is either a column row, which goes on to the column store, or the
// table row, which loads the quarter's layer table and metadata. A pass reads its layer's entry
// as it enters the loop and gets the update fields at the tree stage. The post-path writes the
// entries of a preprocessed bundle, whose table then goes back to the buffer, one at a time.
module ldg_lane_tables
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t    CFG         = LDG_CFG_DEFAULT,
    parameter int unsigned ENTRY_DELAY = 7
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic         [          LANE_W-1:0]               lane_id_i,
    input  job_slots_t                                        job_i,
    input  logic         [       NUM_SLOTS-1:0]               abort_slots_i,
    input  fill_t                                             fill_i,
    output logic                                              fill_column_next_o,
    output logic                                              fill_valid_o,
    output logic         [          SLOT_W-1:0]               fill_slot_o,
    output logic                                              fill_column_o,
    output logic         [      COL_ADDR_W-1:0]               fill_address_o,
    output cplx_t        [CFG.max_antennas-1:0]               fill_data_o,
    output logic         [    NUM_QUARTERS-1:0]               fill_quarters_o,
    output logic                                              fill_last_o,
    output exp_t         [    NUM_QUARTERS-1:0]               quarter_exp_o,
    output logic         [    NUM_QUARTERS-1:0][NSHIFT_W-1:0] quarter_shift_o,
    input  logic         [      COL_ADDR_W-1:0]               entry_address_i,
    output logic         [         DMANT_W-1:0]               entry_d_mant_o,
    output logic         [        DSHIFT_W-1:0]               entry_d_shift_o,
    output logic         [          GAIN_W-1:0]               entry_gain_o,
    output sample_t                                           entry_radius_o,
    output logic         [        SSHIFT_W-1:0]               entry_s_shift_o,
    output layer_entry_t [      STORE_COLS-1:0]               table_o,
    input  logic                                              post_valid_i,
    input  logic         [      COL_ADDR_W-1:0]               post_index_i,
    input  layer_entry_t                                      post_entry_i,
    input  logic                                              post_done_i,
    input  logic         [       QUARTER_W-1:0]               post_quarter_i,
    input  logic         [        SSHIFT_W-1:0]               post_s_shift_i,
    input  logic         [     LAYER_CNT_W-1:0]               post_zero_count_i,
    output logic                                              table_wr_valid_o,
    input  logic                                              table_wr_ready_i,
    output table_write_t                                      table_wr_o,
    output logic                                              table_pending_o,
    output logic         [       QUARTER_W-1:0]               table_quarter_o
);

  localparam int unsigned NumAnt = CFG.max_antennas;

  typedef struct packed {
    logic [BUNDLE_W-1:0] bundle;
    logic [SLOT_W-1:0] slot;
    exp_t bundle_exp;
    logic [NSHIFT_W-1:0] norm_shift;
  } quarter_meta_t;

  typedef struct packed {
    logic [SSHIFT_W-1:0] s_shift;
    sample_t box_radius;
    logic [GAIN_W-1:0] gain;
    logic [DSHIFT_W-1:0] d_shift;
    logic [DMANT_W-1:0] d_mant;
  } update_entry_t;

  // Fill row register
  // The job parameters come from the lane's input register, so they are already there when a
  // fill row arrives (the lane asserts this).
  logic fill_hit_q;
  logic fill_wide_q;
  fill_row_t fill_q;
  logic fill_hit_in;
  logic fill_wide_in;
  fill_row_t fill_in;

  assign fill_hit_in  = fill_i.valid && fill_i.lane == lane_id_i;
  assign fill_wide_in = job_i[fill_i.slot].layers > LAYER_CNT_W'(QUARTER_COLS);

  always_comb begin
    fill_in.quarter    = fill_i.quarter;
    fill_in.row        = fill_i.row;
    fill_in.bundle     = fill_i.bundle;
    fill_in.slot       = fill_i.slot;
    fill_in.bundle_exp = fill_i.bundle_exp;
    fill_in.norm_shift = fill_i.norm_shift;
    fill_in.last       = fill_i.last;
    fill_in.data       = fill_i.data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_hit_q <= 1'b0;
    end else begin
      fill_hit_q <= fill_hit_in;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_q      <= fill_in;
    fill_wide_q <= fill_wide_in;
  end

  // Layer-table writes of a fill, one flag per entry so that each drives one entry's 128 bits.
  // The eight flags of a quarter are equal and are kept apart in synthesis by their name.
  logic [STORE_COLS-1:0] table_fill_copy_q;
  logic [STORE_COLS-1:0] table_upper_copy_q;

  for (genvar e = 0; e < STORE_COLS; e++) begin : gen_table_fill
    localparam logic [QUARTER_W-1:0] EntryQuarter = QUARTER_W'(e / QUARTER_COLS);

    logic base_hit;
    logic upper_hit;

    assign base_hit  = fill_i.quarter == EntryQuarter;
    assign upper_hit = fill_wide_in && fill_i.quarter + QUARTER_W'(1) == EntryQuarter;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_fill_copy_q[e] <= 1'b0;
      end else begin
        table_fill_copy_q[e] <= fill_hit_in && fill_i.row == ROW_W'(TABLE_ROW) &&
            (base_hit || upper_hit);
      end
    end

    always_ff @(posedge clk_i) begin
      table_upper_copy_q[e] <= !base_hit;
    end
  end

  // Column rows
  // The column store registers its own write enables from fill_column_next_o, one copy per
  // slice, so that signal is a cycle ahead of the address and data.
  logic fill_column;
  layer_table_t fill_entries;
  logic [COL_ADDR_W-1:0] fill_address;

  assign fill_column = fill_hit_q && fill_q.row < ROW_W'(TABLE_ROW);
  assign fill_entries = layer_table_t'(fill_q.data);
  assign fill_address = {fill_q.quarter, 3'b000} + COL_ADDR_W'(fill_q.row[LAYER_W-1:0]);

  assign fill_column_next_o = fill_hit_in && fill_i.row < ROW_W'(TABLE_ROW);
  assign fill_address_o = fill_address;
  assign fill_data_o = fill_q.data[NumAnt-1:0];

  // Fill state for the abort and the lane's checks
  assign fill_valid_o = fill_hit_q;
  assign fill_slot_o = fill_q.slot;
  assign fill_column_o = fill_column;
  assign fill_last_o = fill_q.last;

  always_comb begin
    fill_quarters_o = '0;
    fill_quarters_o[fill_q.quarter] = 1'b1;
    if (fill_wide_q) begin
      fill_quarters_o[fill_q.quarter+QUARTER_W'(1)] = 1'b1;
    end
  end

  // Quarter metadata
  quarter_meta_t [NUM_QUARTERS-1:0] meta_q;
  quarter_meta_t fill_meta;

  always_comb begin
    fill_meta.bundle     = fill_q.bundle;
    fill_meta.slot       = fill_q.slot;
    fill_meta.bundle_exp = fill_q.bundle_exp;
    fill_meta.norm_shift = fill_q.norm_shift;
  end

  always_ff @(posedge clk_i) begin
    if (fill_hit_q) begin
      meta_q[fill_q.quarter] <= fill_meta;
      if (fill_wide_q) begin
        meta_q[fill_q.quarter+QUARTER_W'(1)] <= fill_meta;
      end
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUARTERS; q++) begin
      quarter_exp_o[q]   = meta_q[q].bundle_exp;
      quarter_shift_o[q] = meta_q[q].norm_shift;
    end
  end

  // Layer tables, one per quarter
  // A pass reads everything it needs from its quarter as it enters the loop, so the quarter
  // can be refilled from the cycle after the last pass of its last RE.
  // The entry is read through a one-hot select, so that a tag bit drives the decoder only.
  layer_entry_t [STORE_COLS-1:0] table_q;
  logic [STORE_COLS-1:0] entry_select;
  layer_entry_t entry_read;
  update_entry_t entry_start;
  update_entry_t entry_tree;

  always_comb begin
    entry_select = '0;
    entry_select[entry_address_i] = 1'b1;
    entry_read = '0;
    for (int unsigned e = 0; e < STORE_COLS; e++) begin
      entry_read |= table_q[e] & {$bits(layer_entry_t) {entry_select[e]}};
    end
    entry_start.d_mant     = entry_read.d_mant;
    entry_start.d_shift    = entry_read.d_shift;
    entry_start.gain       = entry_read.gain;
    entry_start.box_radius = entry_read.box_radius;
    entry_start.s_shift    = entry_read.s_shift;
  end

  ldg_lane_delay #(
      .data_t(update_entry_t),
      .DEPTH (ENTRY_DELAY)
  ) u_entry_delay (
      .clk_i (clk_i),
      .data_i(entry_start),
      .data_o(entry_tree)
  );

  assign entry_d_mant_o  = entry_tree.d_mant;
  assign entry_d_shift_o = entry_tree.d_shift;
  assign entry_gain_o    = entry_tree.gain;
  assign entry_radius_o  = entry_tree.box_radius;
  assign entry_s_shift_o = entry_tree.s_shift;
  assign table_o         = table_q;

  // Layer-table writes: fill rows, post-path entries, then the bundle's s_shift
  logic [LAYER_CNT_W-1:0] post_layers;

  assign post_layers = job_i[meta_q[post_quarter_i].slot].layers;

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < STORE_COLS; e++) begin
      if (table_fill_copy_q[e]) begin
        if (table_upper_copy_q[e]) begin
          table_q[e] <= fill_entries[QUARTER_COLS+e%QUARTER_COLS];
        end else begin
          table_q[e] <= fill_entries[e%QUARTER_COLS];
        end
      end
      if (post_valid_i && COL_ADDR_W'(e) == post_index_i) begin
        table_q[e] <= post_entry_i;
      end
      if (post_done_i) begin
        if (QUARTER_W'(e / QUARTER_COLS) == post_quarter_i
            && LAYER_CNT_W'(e % QUARTER_COLS) < post_layers) begin
          table_q[e].s_shift <= post_s_shift_i;
        end else if (QUARTER_W'(e / QUARTER_COLS) == post_quarter_i + QUARTER_W'(1)
            && LAYER_CNT_W'(QUARTER_COLS + e % QUARTER_COLS) < post_layers) begin
          table_q[e].s_shift <= post_s_shift_i;
        end
      end
    end
  end

  // Table write-back of a preprocessed bundle, one outstanding. The write-back of an aborted
  // slot is withdrawn, because the buffer frees the bundle anyway. Each layer of the row reads
  // its entry through a registered one-hot quarter select, which also blanks the layers beyond
  // the bundle's count.
  logic table_pending_q;
  logic [QUARTER_W-1:0] table_quarter_q;
  logic [LAYER_CNT_W-1:0] table_zero_q;
  logic [MAX_LAYERS-1:0][NUM_QUARTERS-1:0] table_select_q;
  logic table_aborted;

  assign table_aborted = abort_slots_i[meta_q[table_quarter_q].slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_pending_q <= 1'b0;
      table_quarter_q <= '0;
      table_zero_q    <= '0;
      table_select_q  <= '0;
    end else if (post_done_i) begin
      table_pending_q <= !abort_slots_i[meta_q[post_quarter_i].slot];
      table_quarter_q <= post_quarter_i;
      table_zero_q    <= post_zero_count_i;
      for (int unsigned u = 0; u < MAX_LAYERS; u++) begin
        for (int unsigned q = 0; q < NUM_QUARTERS; q++) begin
          table_select_q[u][q] <= LAYER_CNT_W'(u) < post_layers &&
              QUARTER_W'(q) == post_quarter_i + QUARTER_W'(u / QUARTER_COLS);
        end
      end
    end else if (table_wr_ready_i || table_aborted) begin
      table_pending_q <= 1'b0;
    end
  end

  always_comb begin
    table_wr_o.bundle       = meta_q[table_quarter_q].bundle;
    table_wr_o.slot         = meta_q[table_quarter_q].slot;
    table_wr_o.zero_columns = 16'(table_zero_q);
    for (int unsigned u = 0; u < MAX_LAYERS; u++) begin
      table_wr_o.table_row[u] = '0;
      for (int unsigned q = 0; q < NUM_QUARTERS; q++) begin
        table_wr_o.table_row[u] |= table_q[q*QUARTER_COLS+u%QUARTER_COLS] &
            {$bits(layer_entry_t) {table_select_q[u][q]}};
      end
    end
  end

  assign table_wr_valid_o = table_pending_q && !table_aborted;
  assign table_pending_o  = table_pending_q;
  assign table_quarter_o  = table_quarter_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) post_done_i |-> !table_pending_q)
  else $error("ldg_lane_tables: second table write-back while one is outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_wr_valid_o && !table_wr_ready_i |=> table_aborted ||
      (table_wr_valid_o && $stable(
      table_wr_o
  )))
  else $error("ldg_lane_tables: table write-back changed while waiting for ready");

  for (genvar q = 0; q < NUM_QUARTERS; q++) begin : gen_table_fill_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        table_fill_copy_q[q*QUARTER_COLS+:QUARTER_COLS] inside {'0, '1} &&
        table_upper_copy_q[q*QUARTER_COLS+:QUARTER_COLS] inside {'0, '1})
    else $error("ldg_lane_tables: copies of quarter %0d's table fill flags disagree", q);
  end
`endif

endmodule
