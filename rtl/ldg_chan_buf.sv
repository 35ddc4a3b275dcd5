// Channel buffer: bundles of up to 16 columns and one layer-table row in one-port SRAM.
// The writer takes columns from the ingress into bundles that are FREE and derives the
// normalization shift from the bundle's largest magnitude. Fills read one row per cycle in
// request order, and each row is normalized on its way into its lane's own output register.
// Lanes write the layer table back, which makes the bundle READY, and a closed bundle is
// released once its fills have been sent. Fills have the port first, then layer-table writes,
// then column writes. On an abort we drop everything of the aborted slots that reaches or
// sits in the buffer, and free their bundles once the lanes and the dispatcher hold nothing
// of them.
module ldg_chan_buf
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    input job_slots_t job_i,
    input abort_t     abort_i,
    input logic       abort_lanes_idle_i,

    input  column_write_t col_i,
    input  logic          col_valid_i,
    output logic          col_ready_o,

    input  fill_req_t  fill_req_i,
    input  logic       fill_req_valid_i,
    output logic       fill_req_ready_o,
    output fill_t      fill_o          [CFG.num_lanes],
    output fill_note_t fill_note_o,

    input  table_write_t table_wr_i      [CFG.num_lanes],
    input  logic         table_wr_valid_i[CFG.num_lanes],
    output logic         table_wr_ready_o[CFG.num_lanes],

    output bundle_event_t written_o,
    output logic          written_valid_o,
    input  logic          written_ready_i,

    output bundle_event_t ready_o,
    output logic          ready_valid_o,

    input bundle_event_t close_i,
    input logic          close_valid_i,

    output logic [15:0] zero_columns_o[NUM_SLOTS],

    output logic abort_idle_o
);

  localparam int unsigned NB = CFG.num_bundles;
  localparam int unsigned NumAnt = CFG.max_antennas;
  localparam int unsigned NL = CFG.num_lanes;
  localparam int unsigned Rows = CFG.bundle_rows;
  localparam int unsigned Depth = NB * Rows;
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned IdxW = (NB > 1) ? $clog2(NB) : 1;
  localparam int unsigned LaneIdxW = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned WrittenDepth = 4;
  localparam int unsigned WrittenPtrW = $clog2(WrittenDepth);
  localparam int unsigned MagW = SAMPLE_W;
  localparam int unsigned RamLatency = 2;
  // A bundle's fills in the waiting and current slots and one ending in each read stage
  localparam int unsigned MaxPending = 2 + RamLatency;
  // Antennas per copy of the normalizer controls and of the lanes' fill enables (128 data bits)
  localparam int unsigned GroupAntennas = 4;
  localparam int unsigned RowGroups = MAX_ANT / GroupAntennas;
  localparam int unsigned NormGroups = NumAnt / GroupAntennas;
  localparam int unsigned FillGroups = RowGroups + 1;
  localparam int unsigned NextStage = RamLatency - 2;

  if (Rows != TABLE_ROW + 1) begin : gen_rows_check
    $error("ldg_chan_buf: a bundle holds MAX_LAYERS columns and the layer-table row");
  end
  if (!(NumAnt inside {4, 8, 16, 32, 64})) begin : gen_antenna_check
    $error("ldg_chan_buf: max_antennas must be 4, 8, 16, 32 or 64");
  end
  if (RamLatency < 2) begin : gen_latency_check
    $error("ldg_chan_buf: the read-stage copies load from the stage before the last");
  end

  // Antennas 0..n-1 of a column
  typedef cplx_t [NumAnt-1:0] ant_vec_t;

  // A column as the writer holds it
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [BUNDLE_W-1:0] bundle;
    logic [LAYER_W-1:0] column;
    logic last_of_bundle;
    exp_t bundle_exp;
    ant_vec_t data;
  } column_entry_t;

  // Bundle state
  logic                          start;
  logic          [     IdxW-1:0] start_bundle;
  logic                          finish_q;
  logic          [     IdxW-1:0] finish_bundle_q;
  logic          [   SLOT_W-1:0] finish_slot_q;
  logic signed   [ NSHIFT_W-1:0] finish_shift;
  logic                          table_done;
  logic          [     IdxW-1:0] table_bundle;
  logic                          fill_start;
  logic          [     IdxW-1:0] fill_start_bundle;
  logic                          fill_end;
  logic          [     IdxW-1:0] fill_end_bundle;
  logic          [       NB-1:0] bundle_free;
  logic          [       NB-1:0] bundle_filling;
  logic          [       NB-1:0] bundle_written;
  logic          [       NB-1:0] bundle_ready;
  logic          [   SLOT_W-1:0] bundle_slot       [NB];
  exp_t                          bundle_exp        [NB];
  logic signed   [ NSHIFT_W-1:0] bundle_shift      [NB];
  logic          [NUM_SLOTS-1:0] slot_busy;
  logic          [NUM_SLOTS-1:0] release_slots;
  logic                          close_keep;

  // Column register
  column_entry_t                 wcol_q;
  logic                          wcol_valid_q;
  logic                          wcol_drop;
  logic          [     IdxW-1:0] wcol_bundle;
  logic                          wcol_first;
  logic                          wcol_target_ok;
  logic                          wcol_room;
  logic                          wcol_go;
  logic          [     MagW-1:0] wcol_mag;
  logic          [     MagW-1:0] mag_q;

  ldg_chan_state #(
      .CFG        (CFG),
      .MAX_PENDING(MaxPending)
  ) u_state (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start),
      .start_bundle_i     (start_bundle),
      .start_slot_i       (wcol_q.slot),
      .start_exp_i        (wcol_q.bundle_exp),
      .finish_i           (finish_q),
      .finish_bundle_i    (finish_bundle_q),
      .finish_shift_i     (finish_shift),
      .table_i            (table_done),
      .table_bundle_i     (table_bundle),
      .fill_start_i       (fill_start),
      .fill_start_bundle_i(fill_start_bundle),
      .fill_start_slot_i  (fill_req_i.slot),
      .fill_end_i         (fill_end),
      .fill_end_bundle_i  (fill_end_bundle),
      .close_i            (close_keep),
      .close_bundle_i     (close_i.bundle[IdxW-1:0]),
      .close_slot_i       (close_i.slot),
      .release_slots_i    (release_slots),
      .free_o             (bundle_free),
      .filling_o          (bundle_filling),
      .written_o          (bundle_written),
      .ready_o            (bundle_ready),
      .slot_o             (bundle_slot),
      .exp_o              (bundle_exp),
      .shift_o            (bundle_shift),
      .slot_busy_o        (slot_busy)
  );

  // Inputs are refused in reset and in the first cycle after it
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill requests, one in service and one waiting
  // ---------------------------------------------------------------------------

  typedef struct packed {
    fill_req_t req;
    logic [AddrW-1:0] base;
    logic [LAYER_W-1:0] last_column;
    ant_e antennas;
    exp_t bundle_exp;
    logic signed [NSHIFT_W-1:0] norm_shift;
  } fill_entry_t;

  fill_entry_t fill_new;
  fill_entry_t cur_q;
  fill_entry_t next_q;
  logic cur_valid_q;
  logic next_valid_q;
  logic [LAYER_W-1:0] cur_column_q;
  logic cur_table_q;
  logic fill_accept;
  logic fill_keep;
  logic cur_free;
  logic read_go;
  logic read_last;
  logic [AddrW-1:0] read_addr;

  // A request of an aborted slot is taken and dropped
  assign fill_req_ready_o = open_q && (!next_valid_q || abort_i.slots[fill_req_i.slot]);
  assign fill_accept = fill_req_valid_i && fill_req_ready_o;
  assign fill_keep = fill_accept && !abort_i.slots[fill_req_i.slot];
  assign fill_start = fill_keep;
  assign fill_start_bundle = fill_req_i.bundle[IdxW-1:0];

  always_comb begin
    fill_new.req = fill_req_i;
    fill_new.base = AddrW'(fill_start_bundle) * AddrW'(Rows);
    fill_new.last_column = LAYER_W'(job_i[fill_req_i.slot].layers - LAYER_CNT_W'(1));
    fill_new.antennas = job_i[fill_req_i.slot].antennas;
    fill_new.bundle_exp = bundle_exp[fill_start_bundle];
    fill_new.norm_shift = bundle_shift[fill_start_bundle];
  end

  // A fill of an aborted slot stops before its next row
  assign read_go   = cur_valid_q && !abort_i.slots[cur_q.req.slot];
  assign cur_free  = !read_go || read_last;
  assign read_last = cur_table_q || (cur_column_q == cur_q.last_column && !cur_q.req.with_table);
  assign read_addr = cur_q.base + AddrW'(cur_table_q ? ROW_W'(TABLE_ROW) : ROW_W'(cur_column_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
      cur_column_q <= '0;
      cur_table_q  <= 1'b0;
    end else begin
      if (cur_free) begin
        cur_column_q <= '0;
        cur_table_q  <= 1'b0;
        if (next_valid_q) begin
          cur_valid_q  <= 1'b1;
          next_valid_q <= fill_keep;
        end else begin
          cur_valid_q <= fill_keep;
        end
      end else begin
        if (cur_column_q == cur_q.last_column) begin
          cur_table_q <= 1'b1;
        end else begin
          cur_column_q <= cur_column_q + LAYER_W'(1);
        end
        if (fill_keep) next_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_free) begin
      if (next_valid_q) begin
        cur_q <= next_q;
        if (fill_keep) next_q <= fill_new;
      end else if (fill_keep) begin
        cur_q <= fill_new;
      end
    end else if (fill_keep) begin
      next_q <= fill_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Layer-table write-back, one lane at a time in round-robin order
  // ---------------------------------------------------------------------------

  table_write_t tw_q;
  logic tw_valid_q;
  logic [RowGroups-1:0] tw_select_copy_q;
  logic tw_drop;
  logic tw_go;
  logic [LaneIdxW-1:0] rr_q;
  logic [NL-1:0] tw_grant;
  logic [LaneIdxW-1:0] tw_grant_lane;
  logic tw_any;

  always_comb begin
    tw_grant = '0;
    tw_grant_lane = '0;
    tw_any = 1'b0;
    for (int unsigned step = 0; step < NL; step++) begin
      int unsigned lane;
      lane = 32'(rr_q) + step;
      if (lane >= NL) lane -= NL;
      if (!tw_any && table_wr_valid_i[lane]) begin
        tw_any = 1'b1;
        tw_grant[lane] = 1'b1;
        tw_grant_lane = LaneIdxW'(lane);
      end
    end
  end

  for (genvar l = 0; l < NL; l++) begin : gen_table_ready
    assign table_wr_ready_o[l] = open_q && !tw_valid_q && tw_grant[l];
  end

  // The row of an aborted slot is discarded, never written
  assign tw_drop = tw_valid_q && abort_i.slots[tw_q.slot];
  assign tw_go = tw_valid_q && !tw_drop && !read_go;
  assign table_done = tw_go;
  assign table_bundle = tw_q.bundle[IdxW-1:0];

  // tw_select_copy_q holds tw_valid_q once per antenna group and selects the SRAM write data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_valid_q <= 1'b0;
      tw_select_copy_q <= '0;
      rr_q <= '0;
    end else begin
      if (tw_go || tw_drop) begin
        tw_valid_q <= 1'b0;
        tw_select_copy_q <= '0;
      end
      if (open_q && !tw_valid_q && tw_any) begin
        tw_valid_q <= 1'b1;
        tw_select_copy_q <= '1;
        rr_q <= (32'(tw_grant_lane) == NL - 1) ? '0 : tw_grant_lane + LaneIdxW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_q && !tw_valid_q && tw_any) tw_q <= table_wr_i[tw_grant_lane];
  end

  // ---------------------------------------------------------------------------
  // Column writer
  // ---------------------------------------------------------------------------

  function automatic logic [BUNDLE_W-1:0] bundle_number(logic [IdxW-1:0] index);
    logic [BUNDLE_W-1:0] number;
    number = '0;
    number[IdxW-1:0] = index;
    return number;
  endfunction

  // Written events wait in a small queue for the dispatcher
  bundle_event_t written_fifo_q[WrittenDepth];
  logic [WrittenPtrW-1:0] written_rd_q;
  logic [WrittenPtrW-1:0] written_wr_q;
  logic [WrittenPtrW:0] written_count_q;
  logic written_push;
  logic written_head_drop;
  logic written_pop;

  assign col_ready_o = open_q && !wcol_valid_q;
  assign wcol_bundle = wcol_q.bundle[IdxW-1:0];
  assign wcol_first = wcol_q.column == '0;
  assign wcol_target_ok = !wcol_first || bundle_free[wcol_bundle];
  assign wcol_room = !wcol_q.last_of_bundle || 32'(written_count_q) + 32'(finish_q) < WrittenDepth;
  // A column of an aborted slot is discarded, and its bundle is left FILLING until released
  assign wcol_drop = wcol_valid_q && abort_i.slots[wcol_q.slot];
  // A column waits while a layer table is held, also in the cycle that drops an aborted one,
  // so that the write data select needs no term of the port arbitration
  assign wcol_go = wcol_valid_q && !wcol_drop && wcol_target_ok && wcol_room && !read_go &&
      !tw_valid_q;
  assign start = wcol_go && wcol_first;
  assign start_bundle = wcol_bundle;

  // The shift needs only the leading one of the largest magnitude, which is also the
  // leading one of the OR of all magnitudes, so we OR instead of comparing.
  logic [ANT_W-1:0] wcol_active;

  assign wcol_active = ANT_W'(antennas_of(job_i[wcol_q.slot].antennas));

  always_comb begin
    wcol_mag = '0;
    for (int unsigned a = 0; a < NumAnt; a++) begin
      if (ANT_W'(a) < wcol_active) begin
        wcol_mag |= magnitude(wcol_q.data[a].i) | magnitude(wcol_q.data[a].q);
      end
    end
  end

  function automatic logic [MagW-1:0] magnitude(sample_t value);
    return value[SAMPLE_W-1] ? MagW'(-value) : MagW'(value);
  endfunction

  // n = 12 - lead(m_max), or 0 for an all-zero bundle
  always_comb begin
    finish_shift = '0;
    for (int unsigned bit_index = 0; bit_index < MagW; bit_index++) begin
      if (mag_q[bit_index]) finish_shift = NSHIFT_W'(12 - int'(bit_index));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wcol_valid_q <= 1'b0;
      finish_q <= 1'b0;
      finish_bundle_q <= '0;
      finish_slot_q <= '0;
      mag_q <= '0;
    end else begin
      finish_q <= 1'b0;
      if (col_valid_i && col_ready_o) wcol_valid_q <= 1'b1;
      if (wcol_drop) wcol_valid_q <= 1'b0;
      if (wcol_go) begin
        wcol_valid_q <= 1'b0;
        mag_q <= (wcol_first ? '0 : mag_q) | wcol_mag;
        if (wcol_q.last_of_bundle) begin
          finish_q <= 1'b1;
          finish_bundle_q <= wcol_bundle;
          finish_slot_q <= wcol_q.slot;
        end
      end
    end
  end

  // Antennas from n upwards are dropped here, so a column row holds zero above them
  always_ff @(posedge clk_i) begin
    if (col_valid_i && col_ready_o) begin
      wcol_q.slot <= col_i.slot;
      wcol_q.bundle <= col_i.bundle;
      wcol_q.column <= col_i.column;
      wcol_q.last_of_bundle <= col_i.last_of_bundle;
      wcol_q.bundle_exp <= col_i.bundle_exp;
      wcol_q.data <= col_i.data[NumAnt-1:0];
    end
  end

  // Events of aborted slots are not queued, and a queued one leaves without being offered
  assign written_push = finish_q && !abort_i.slots[finish_slot_q];
  assign written_head_drop = written_count_q != '0 && abort_i.slots[written_o.slot];
  assign written_pop = (written_valid_o && written_ready_i) || written_head_drop;
  assign written_valid_o = written_count_q != '0 && !written_head_drop;
  assign written_o = written_fifo_q[written_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_rd_q <= '0;
      written_wr_q <= '0;
      written_count_q <= '0;
    end else begin
      if (written_push) written_wr_q <= written_wr_q + WrittenPtrW'(1);
      if (written_pop) written_rd_q <= written_rd_q + WrittenPtrW'(1);
      if (written_push && !written_pop) written_count_q <= written_count_q + 1'b1;
      if (written_pop && !written_push) written_count_q <= written_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (written_push) begin
      written_fifo_q[written_wr_q].bundle <= bundle_number(finish_bundle_q);
      written_fifo_q[written_wr_q].slot   <= finish_slot_q;
    end
  end

  // ---------------------------------------------------------------------------
  // SRAM port
  // ---------------------------------------------------------------------------

  // The RAM registers every request once more by its macros, and requests keep their order
  // there. A state change made as a request is issued (FILLING, READY, and FREE after the last
  // fill end) therefore only admits requests that reach the macros behind that one.
  logic ram_req;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  column_t ram_wdata;
  column_t ram_rdata;

  column_t table_word;
  column_t column_word;

  assign table_word  = column_t'(tw_q.table_row);
  assign column_word = column_t'(wcol_q.data);

  always_comb begin
    ram_req = read_go || tw_go || wcol_go;
    ram_we  = !read_go;
    for (int unsigned g = 0; g < RowGroups; g++) begin
      ram_wdata[g*GroupAntennas+:GroupAntennas] = tw_select_copy_q[g] ?
          table_word[g*GroupAntennas+:GroupAntennas] : column_word[g*GroupAntennas+:GroupAntennas];
    end
    if (read_go) begin
      ram_addr = read_addr;
    end else if (tw_go) begin
      ram_addr = AddrW'(table_bundle) * AddrW'(Rows) + AddrW'(TABLE_ROW);
    end else begin
      ram_addr = AddrW'(wcol_bundle) * AddrW'(Rows) + AddrW'(wcol_q.column);
    end
  end

  ldg_ram_1p #(
      .WIDTH       (COLUMN_W),
      .DEPTH       (Depth),
      .READ_LATENCY(RamLatency)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Fill output: the row leaving the RAM, normalized and registered per lane
  // ---------------------------------------------------------------------------

  typedef struct packed {
    fill_req_t req;
    logic table_row;
    logic [LAYER_W-1:0] column;
    logic last;
    ant_e antennas;
    exp_t bundle_exp;
    logic signed [NSHIFT_W-1:0] norm_shift;
  } read_meta_t;

  // Stage k holds the row requested k + 1 cycles ago, so the data of the last stage's row
  // leaves the RAM in this cycle. A row of an aborted slot is dropped at the next stage.
  read_meta_t [RamLatency-1:0] read_stage_q;
  logic [RamLatency-1:0] read_stage_valid_q;
  read_meta_t read_q;
  logic read_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_stage_valid_q <= '0;
    end else begin
      read_stage_valid_q[0] <= read_go;
      for (int unsigned k = 1; k < RamLatency; k++) begin
        read_stage_valid_q[k] <= read_stage_valid_q[k-1] &&
            !abort_i.slots[read_stage_q[k-1].req.slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_go) begin
      read_stage_q[0].req <= cur_q.req;
      read_stage_q[0].table_row <= cur_table_q;
      read_stage_q[0].column <= cur_column_q;
      read_stage_q[0].last <= read_last;
      read_stage_q[0].antennas <= cur_q.antennas;
      read_stage_q[0].bundle_exp <= cur_q.bundle_exp;
      read_stage_q[0].norm_shift <= cur_q.norm_shift;
    end
    for (int unsigned k = 1; k < RamLatency; k++) begin
      if (read_stage_valid_q[k-1]) read_stage_q[k] <= read_stage_q[k-1];
    end
  end

  assign read_q = read_stage_q[RamLatency-1];
  assign read_valid = read_stage_valid_q[RamLatency-1];

  // Normalizer controls of the last stage, one copy per antenna group. They load in every cycle
  // from the stage before, because they are read only with a valid row.
  logic read_next_kept;
  logic [LANE_W-1:0] read_next_lane;
  logic [RowGroups-1:0] read_table_copy_q;
  logic [NormGroups-1:0] read_active_copy_q;
  logic [NormGroups-1:0][3:0] read_left_copy_q;

  assign read_next_kept = read_stage_valid_q[NextStage] &&
      !abort_i.slots[read_stage_q[NextStage].req.slot];
  assign read_next_lane = read_stage_q[NextStage].req.lane;

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < RowGroups; g++) begin
      read_table_copy_q[g] <= read_stage_q[NextStage].table_row;
    end
    for (int unsigned g = 0; g < NormGroups; g++) begin
      read_active_copy_q[g] <= g * GroupAntennas < antennas_of(read_stage_q[NextStage].antennas);
      read_left_copy_q[g]   <= 4'(read_stage_q[NextStage].norm_shift + NSHIFT_W'(3));
    end
  end

  // H' = round_shift(H, -n) for n in -3..12, as a left shift by n + 3 rounded at bit 3
  function automatic sample_t normalize(sample_t value, logic [3:0] left);
    logic signed [31:0] wide;
    wide = 32'(value) <<< left;
    wide = wide + 4;
    return wide[SAMPLE_W+2:3];
  endfunction

  // A group is either wholly active or not, because 16, 32 and 64 are multiples of its size
  column_t fill_data;

  for (genvar a = 0; a < MAX_ANT; a++) begin : gen_fill_data
    localparam int unsigned Group = a / GroupAntennas;

    if (a < NumAnt) begin : gen_antenna
      cplx_t normalized;

      assign normalized.i = normalize(ram_rdata[a].i, read_left_copy_q[Group]);
      assign normalized.q = normalize(ram_rdata[a].q, read_left_copy_q[Group]);
      assign fill_data[a] = read_table_copy_q[Group] ? ram_rdata[a] :
          read_active_copy_q[Group] ? normalized : '0;
    end else begin : gen_unused
      assign fill_data[a] = read_table_copy_q[Group] ? ram_rdata[a] : '0;
    end
  end

  logic read_kept;

  assign read_kept = read_valid && !abort_i.slots[read_q.req.slot];
  assign fill_end = read_kept && read_q.last;
  assign fill_end_bundle = read_q.req.bundle[IdxW-1:0];

  // Every lane has its own output register, loaded only with its own rows, so no flop drives
  // the fill inputs of more than one lane. Each lane's register loads through one enable copy
  // per antenna group and one for the control fields.
  fill_row_t fill_row;
  logic [NL-1:0] fill_here;
  logic [NL-1:0] fill_valid_q;
  fill_row_t [NL-1:0] fill_q;
  logic [NL-1:0][FillGroups-1:0] fill_load_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_load_copy_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NL; l++) begin
        for (int unsigned g = 0; g < FillGroups; g++) begin
          fill_load_copy_q[l][g] <= read_next_kept && read_next_lane == LANE_W'(l);
        end
      end
    end
  end

  always_comb begin
    fill_row.quarter = read_q.req.quarter;
    fill_row.row = read_q.table_row ? ROW_W'(TABLE_ROW) : ROW_W'(read_q.column);
    fill_row.bundle = read_q.req.bundle;
    fill_row.slot = read_q.req.slot;
    fill_row.bundle_exp = read_q.bundle_exp;
    fill_row.norm_shift = read_q.norm_shift;
    fill_row.last = read_q.last;
    fill_row.data = fill_data;
    for (int unsigned l = 0; l < NL; l++) begin
      fill_here[l] = read_valid && read_q.req.lane == LANE_W'(l);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= '0;
    end else begin
      fill_valid_q <= fill_here & {NL{read_kept}};
    end
  end

  for (genvar l = 0; l < NL; l++) begin : gen_fill_out
    always_ff @(posedge clk_i) begin
      if (fill_load_copy_q[l][RowGroups]) begin
        fill_q[l].quarter <= fill_row.quarter;
        fill_q[l].row <= fill_row.row;
        fill_q[l].bundle <= fill_row.bundle;
        fill_q[l].slot <= fill_row.slot;
        fill_q[l].bundle_exp <= fill_row.bundle_exp;
        fill_q[l].norm_shift <= fill_row.norm_shift;
        fill_q[l].last <= fill_row.last;
      end
      for (int unsigned g = 0; g < RowGroups; g++) begin
        if (fill_load_copy_q[l][g]) begin
          fill_q[l].data[g*GroupAntennas+:GroupAntennas] <=
              fill_row.data[g*GroupAntennas+:GroupAntennas];
        end
      end
    end

    always_comb begin
      fill_o[l].valid = fill_valid_q[l] && !abort_i.slots[fill_q[l].slot];
      fill_o[l].lane = LANE_W'(l);
      fill_o[l].quarter = fill_q[l].quarter;
      fill_o[l].row = fill_q[l].row;
      fill_o[l].bundle = fill_q[l].bundle;
      fill_o[l].slot = fill_q[l].slot;
      fill_o[l].bundle_exp = fill_q[l].bundle_exp;
      fill_o[l].norm_shift = fill_q[l].norm_shift;
      fill_o[l].last = fill_q[l].last;
      fill_o[l].data = fill_q[l].data;
    end
  end

  // The dispatcher's copy of the control fields, in step with the lanes' rows
  fill_note_t note_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      note_q <= '0;
    end else begin
      note_q.valid <= read_kept;
      if (read_valid) begin
        note_q.lane <= read_q.req.lane;
        note_q.quarter <= read_q.req.quarter;
        note_q.bundle <= read_q.req.bundle;
        note_q.slot <= read_q.req.slot;
        note_q.last <= read_q.last;
      end
    end
  end

  always_comb begin
    fill_note_o = note_q;
    fill_note_o.valid = note_q.valid && !abort_i.slots[note_q.slot];
  end

  // ---------------------------------------------------------------------------
  // READY event and zero-column counts
  // ---------------------------------------------------------------------------

  logic ready_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_valid_q <= 1'b0;
      ready_o <= '0;
    end else begin
      ready_valid_q <= tw_go;
      if (tw_go) begin
        ready_o.bundle <= tw_q.bundle;
        ready_o.slot   <= tw_q.slot;
      end
    end
  end

  assign ready_valid_o = ready_valid_q && !abort_i.slots[ready_o.slot];

  logic [15:0] zero_columns_q[NUM_SLOTS];
  logic [16:0] zero_sum[NUM_SLOTS];

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      zero_sum[s] = {1'b0, zero_columns_q[s]};
      if (tw_go && tw_q.slot == SLOT_W'(s)) zero_sum[s] += {1'b0, tw_q.zero_columns};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) zero_columns_q[s] <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (!job_i[s].valid) begin
          zero_columns_q[s] <= '0;
        end else begin
          zero_columns_q[s] <= zero_sum[s][16] ? '1 : zero_sum[s][15:0];
        end
      end
    end
  end

  assign zero_columns_o = zero_columns_q;

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------

  // A close of an aborted slot is ignored, because its bundles are freed by the abort
  assign close_keep = close_valid_i && !abort_i.slots[close_i.slot];

  // Fills and writes of aborted slots still in the buffer. Fills stop within a cycle, and a
  // row already requested is dropped at its next stage, so it reaches neither the lanes nor the
  // dispatcher. A write already passed to the RAM is not recalled. It lands in a bundle of the
  // aborted slot, which no fill reads before the bundle is released and written again.
  logic fill_aborted;
  logic write_aborted;
  logic [WrittenDepth-1:0] written_aborted;

  always_comb begin
    fill_aborted = (cur_valid_q && abort_i.slots[cur_q.req.slot]) ||
        (next_valid_q && abort_i.slots[next_q.req.slot]) ||
        (note_q.valid && abort_i.slots[note_q.slot]);
    for (int unsigned k = 0; k < RamLatency; k++) begin
      fill_aborted |= read_stage_valid_q[k] && abort_i.slots[read_stage_q[k].req.slot];
    end
  end
  assign write_aborted = wcol_drop || tw_drop || (finish_q && abort_i.slots[finish_slot_q]) ||
      (ready_valid_q && abort_i.slots[ready_o.slot]);

  always_comb begin
    for (int unsigned e = 0; e < WrittenDepth; e++) begin
      logic [WrittenPtrW-1:0] offset;
      offset = WrittenPtrW'(e) - written_rd_q;
      written_aborted[e] = (WrittenPtrW + 1)'(offset) < written_count_q &&
          abort_i.slots[written_fifo_q[e].slot];
    end
  end

  // Bundles of aborted slots are freed once no fill or table write-back of them can still
  // arrive from the lanes or the dispatcher and none is in progress here
  assign release_slots = (abort_lanes_idle_i && !fill_aborted && !write_aborted) ?
      abort_i.slots : '0;

  assign abort_idle_o = (slot_busy & abort_i.slots) == '0 && !fill_aborted && !write_aborted &&
      written_aborted == '0;

`ifndef SYNTHESIS
  // Assertions
  logic [NL-1:0] fill_out_valid;
  logic [NL-1:0] fill_note_match;

  always_comb begin
    for (int unsigned l = 0; l < NL; l++) begin
      fill_out_valid[l] = fill_o[l].valid;
      fill_note_match[l] = !fill_o[l].valid || (fill_note_o.valid &&
          fill_note_o.lane == LANE_W'(l) && fill_note_o.quarter == fill_o[l].quarter &&
          fill_note_o.bundle == fill_o[l].bundle && fill_note_o.slot == fill_o[l].slot &&
          fill_note_o.last == fill_o[l].last);
    end
  end

  // Checked one edge into reset, because a simulation that starts in reset with random state
  // has not applied it before the first edge
  assert property (@(posedge clk_i) !rst_ni |=> !col_ready_o && !fill_req_ready_o &&
      !written_valid_o && !ready_valid_o && fill_out_valid == '0 && !fill_note_o.valid)
  else $error("ldg_chan_buf: ready or valid in reset or in the first cycle after it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {col_valid_i, fill_req_valid_i, written_ready_i, close_valid_i}
  ))
  else $error("ldg_chan_buf: unknown handshake input");

  // An abort may withdraw anything offered on these handshakes, because every job in flight
  // is aborted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_valid_i && !col_ready_o |=> abort_i.slots != '0 || col_valid_i && $stable(
      col_i
  ))
  else $error("ldg_chan_buf: column changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_req_valid_i && !fill_req_ready_o |=> abort_i.slots != '0 || fill_req_valid_i && $stable(
      fill_req_i
  ))
  else $error("ldg_chan_buf: fill request changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      written_valid_o && !written_ready_i |=> abort_i.slots != '0 || written_valid_o && $stable(
      written_o
  ))
  else $error("ldg_chan_buf: written event changed before it was taken");

  // The offered table is kept in a register here. Verilator sampled a wire copy of the port
  // late and reported a table as changed while it was held.
  for (genvar l = 0; l < NL; l++) begin : gen_table_checks
    table_write_t table_last_q;
    logic table_wait_q;

    always_ff @(posedge clk_i) begin
      table_last_q <= table_wr_i[l];
      table_wait_q <= rst_ni && table_wr_valid_i[l] && !table_wr_ready_o[l];
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        table_wait_q |-> abort_i.slots[table_last_q.slot] ||
        table_wr_valid_i[l] && table_wr_i[l] == table_last_q)
    else $error("ldg_chan_buf: layer table of lane %0d changed before it was taken", l);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_valid_i && !abort_i.slots[col_i.slot] |-> 32'(col_i.bundle) < NB &&
      job_i[col_i.slot].valid && col_i.column <= LAYER_W'(job_i[col_i.slot].layers -
      LAYER_CNT_W'(1)))
  else $error("ldg_chan_buf: column outside the buffer or its job");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wcol_go && !wcol_first |-> bundle_filling[wcol_bundle] &&
      bundle_slot[wcol_bundle] == wcol_q.slot)
  else $error("ldg_chan_buf: column write to a bundle that is not FILLING for its slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tw_go |-> bundle_written[table_bundle] && bundle_slot[table_bundle] == tw_q.slot)
  else $error("ldg_chan_buf: layer table for a bundle that is not WRITTEN for its slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_req_valid_i && !abort_i.slots[fill_req_i.slot] |-> 32'(fill_req_i.bundle) < NB &&
      32'(fill_req_i.lane) < NL && job_i[fill_req_i.slot].valid)
  else $error("ldg_chan_buf: fill request outside the buffer or without a job");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_keep && fill_req_i.with_table |-> bundle_ready[fill_start_bundle])
  else $error("ldg_chan_buf: fill with the layer table of a bundle that is not READY");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_go |-> (bundle_written[cur_q.req.bundle[IdxW-1:0]] ||
      bundle_ready[cur_q.req.bundle[IdxW-1:0]]) &&
      bundle_slot[cur_q.req.bundle[IdxW-1:0]] == cur_q.req.slot)
  else $error("ldg_chan_buf: fill reads a bundle that is not written for its slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_valid_i |-> 32'(close_i.bundle) < NB)
  else $error("ldg_chan_buf: close of a bundle beyond the buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      written_push |-> written_count_q < (WrittenPtrW + 1)'(WrittenDepth) || written_pop)
  else $error("ldg_chan_buf: written queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({read_go, tw_go, wcol_go}))
  else $error("ldg_chan_buf: two accesses to the SRAM port in one cycle");

  // Fill rows leave one lane at a time, with the dispatcher's note of the same row
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      fill_out_valid
  ) && fill_note_o.valid == (fill_out_valid != '0) && fill_note_match == '1)
  else $error("ldg_chan_buf: fill rows of two lanes, or a fill note that differs from the row");

  // Copies of the read stage, the lanes' fill enables and the write data select
  logic [NormGroups-1:0] read_active_expected;

  always_comb begin
    for (int unsigned g = 0; g < NormGroups; g++) begin
      read_active_expected[g] = g * GroupAntennas < antennas_of(read_q.antennas);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid |-> read_table_copy_q == {RowGroups{read_q.table_row}} &&
      read_left_copy_q == {NormGroups{4'(read_q.norm_shift + NSHIFT_W'(3))}} &&
      read_active_copy_q == read_active_expected)
  else $error("ldg_chan_buf: copies of the read stage's normalizer controls disagree");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tw_select_copy_q == {RowGroups{tw_valid_q}})
  else $error("ldg_chan_buf: copies of the layer-table write select disagree");

  for (genvar l = 0; l < NL; l++) begin : gen_fill_load_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_load_copy_q[l] == {FillGroups{fill_here[l]}})
    else $error("ldg_chan_buf: copies of lane %0d's fill enable disagree", l);
  end

  // Requests at the macros. Every one finds the state that was set when it was issued: a row
  // read finds its bundle still WRITTEN or READY for its slot, a layer-table write finds the
  // bundle READY and a column write finds it FILLING.
  typedef struct packed {
    logic valid;
    logic write;
    logic table_row;
    logic [IdxW-1:0] bundle;
    logic [SLOT_W-1:0] slot;
    logic [AddrW-1:0] addr;
  } port_request_t;

  port_request_t port_issue;
  port_request_t port_at_macros;

  always_comb begin
    port_issue.valid = ram_req;
    port_issue.write = ram_we;
    port_issue.table_row = read_go ? cur_table_q : tw_go;
    port_issue.bundle = read_go ? cur_q.req.bundle[IdxW-1:0] : tw_go ? table_bundle : wcol_bundle;
    port_issue.slot = read_go ? cur_q.req.slot : tw_go ? tw_q.slot : wcol_q.slot;
    port_issue.addr = ram_addr;
  end

  if (RamLatency == 1) begin : gen_port_direct
    assign port_at_macros = port_issue;
  end else begin : gen_port_flight
    port_request_t flight_q[RamLatency-1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned k = 0; k < RamLatency - 1; k++) flight_q[k] <= '0;
      end else begin
        flight_q[0] <= port_issue;
        for (int unsigned k = 1; k < RamLatency - 1; k++) flight_q[k] <= flight_q[k-1];
      end
    end

    assign port_at_macros = flight_q[RamLatency-2];
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_at_macros.valid && !port_at_macros.write |->
      (bundle_written[port_at_macros.bundle] || bundle_ready[port_at_macros.bundle]) &&
      bundle_slot[port_at_macros.bundle] == port_at_macros.slot)
  else $error("ldg_chan_buf: row read at the macros for a bundle no longer written");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_at_macros.valid && port_at_macros.write |->
      (port_at_macros.table_row ? bundle_ready[port_at_macros.bundle] :
       bundle_filling[port_at_macros.bundle]) &&
      bundle_slot[port_at_macros.bundle] == port_at_macros.slot)
  else $error("ldg_chan_buf: write at the macros for a bundle in the wrong state");

  // Rows in the read pipeline keep their bundle from being freed
  logic [RamLatency-1:0] read_stage_unowned;

  always_comb begin
    for (int unsigned k = 0; k < RamLatency; k++) begin
      read_stage_unowned[k] = read_stage_valid_q[k] &&
          !((bundle_written[read_stage_q[k].req.bundle[IdxW-1:0]] ||
             bundle_ready[read_stage_q[k].req.bundle[IdxW-1:0]]) &&
            bundle_slot[read_stage_q[k].req.bundle[IdxW-1:0]] == read_stage_q[k].req.slot);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_stage_unowned == '0)
  else $error("ldg_chan_buf: row in the read pipeline for a bundle no longer written");

  // Abort
  logic abort_active_q;
  logic [NUM_SLOTS-1:0] abort_slots_q;
  logic abort_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_active_q <= 1'b0;
      abort_slots_q  <= '0;
      abort_idle_q   <= 1'b1;
    end else begin
      abort_active_q <= abort_i.active;
      abort_slots_q  <= abort_i.slots;
      abort_idle_q   <= abort_idle_o;
    end
  end

  // At the end of an abort every bundle of the aborted slots is FREE
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_active_q && !abort_i.active |-> abort_idle_q && (slot_busy & abort_slots_q) == '0)
  else $error("ldg_chan_buf: abort ended with a bundle of an aborted slot not FREE");

  // Idle within ChanDrain cycles once the lanes are idle and no column of an aborted slot
  // arrives
  localparam int unsigned ChanDrain = 8;

  logic abort_quiet;
  int unsigned abort_quiet_q;

  assign abort_quiet = abort_i.active && abort_lanes_idle_i &&
      !(col_valid_i && abort_i.slots[col_i.slot]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_quiet_q <= 0;
    end else begin
      abort_quiet_q <= abort_quiet ? abort_quiet_q + 1 : 0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_quiet && abort_quiet_q >= ChanDrain |-> abort_idle_o)
  else
    $error("ldg_chan_buf: not idle %0d cycles after the lanes and the ingress stopped", ChanDrain);

  // Channel ownership at the macros. A job is known by its slot and by how many jobs have left
  // that slot before it. Every row keeps the job that wrote it last, and a fill may read only
  // rows of its own job.
  logic [NUM_SLOTS-1:0] owner_valid_q;
  logic [NUM_SLOTS-1:0][31:0] owner_generation_q;
  logic [Depth-1:0] owner_written_q;
  logic [SLOT_W-1:0] owner_slot_q[Depth];
  logic [31:0] owner_row_generation_q[Depth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= '0;
      owner_generation_q <= '0;
      owner_written_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        owner_valid_q[s] <= job_i[s].valid;
        if (owner_valid_q[s] && !job_i[s].valid) begin
          owner_generation_q[s] <= owner_generation_q[s] + 1;
        end
      end
      if (port_at_macros.valid && port_at_macros.write) begin
        owner_written_q[port_at_macros.addr] <= 1'b1;
        owner_slot_q[port_at_macros.addr] <= port_at_macros.slot;
        owner_row_generation_q[port_at_macros.addr] <= owner_generation_q[port_at_macros.slot];
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_at_macros.valid && !port_at_macros.write |->
      owner_written_q[port_at_macros.addr] &&
      owner_slot_q[port_at_macros.addr] == port_at_macros.slot &&
      owner_row_generation_q[port_at_macros.addr] == owner_generation_q[port_at_macros.slot])
  else
    $error(
        "ldg_chan_buf: fill of slot %0d reads row %0d, which another job wrote",
        port_at_macros.slot,
        port_at_macros.addr
    );

  // Aborted jobs, known by slot and generation. The record is kept after the job has left, so
  // a row or event of an aborted job that turns up after the abort is still caught.
  logic [NUM_SLOTS-1:0] aborted_valid_q;
  logic [NUM_SLOTS-1:0][31:0] aborted_generation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_valid_q <= '0;
      aborted_generation_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (abort_i.active && abort_i.slots[s] && job_i[s].valid) begin
          aborted_valid_q[s] <= 1'b1;
          aborted_generation_q[s] <= owner_generation_q[s];
        end
      end
    end
  end

  function automatic logic job_aborted(logic [SLOT_W-1:0] slot, logic [31:0] generation);
    return (aborted_valid_q[slot] && aborted_generation_q[slot] == generation) ||
        (abort_i.active && abort_i.slots[slot] && owner_generation_q[slot] == generation);
  endfunction

  // The abort stops every SRAM request of a job in the cycle that names it. A request at the
  // macros was issued a cycle earlier, when its job was the slot's current one.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_at_macros.valid |-> !(aborted_valid_q[port_at_macros.slot] &&
      aborted_generation_q[port_at_macros.slot] == owner_generation_q[port_at_macros.slot]))
  else
    $error("ldg_chan_buf: SRAM request of slot %0d after the abort named it", port_at_macros.slot);

  // Fill rows and the note, judged by the job that wrote the row at the macros. The row read
  // at the macros leaves the RAM a cycle later and the lanes' registers the cycle after.
  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    logic [31:0] generation;
  } row_writer_t;

  row_writer_t row_writer_q[2];
  logic [AddrW-1:0] written_row;
  logic [AddrW-1:0] ready_row;

  assign written_row = AddrW'(written_o.bundle[IdxW-1:0]) * AddrW'(Rows);
  assign ready_row   = AddrW'(ready_o.bundle[IdxW-1:0]) * AddrW'(Rows);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_writer_q[0] <= '0;
      row_writer_q[1] <= '0;
    end else begin
      row_writer_q[0].valid <= port_at_macros.valid && !port_at_macros.write;
      row_writer_q[0].slot <= owner_slot_q[port_at_macros.addr];
      row_writer_q[0].generation <= owner_row_generation_q[port_at_macros.addr];
      row_writer_q[1] <= row_writer_q[0];
    end
  end

  logic row_aborted;
  logic written_aborted_job;
  logic ready_aborted_job;

  assign row_aborted = job_aborted(row_writer_q[1].slot, row_writer_q[1].generation);
  assign written_aborted_job = job_aborted(
      owner_slot_q[written_row], owner_row_generation_q[written_row]
  );
  assign ready_aborted_job = job_aborted(
      owner_slot_q[ready_row], owner_row_generation_q[ready_row]
  );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_out_valid != '0 || fill_note_o.valid |-> row_writer_q[1].valid && !row_aborted)
  else $error("ldg_chan_buf: fill row of a job that the abort named");

  // Bundle events, judged by the job that wrote the bundle's first column row
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      written_valid_o |-> owner_written_q[written_row] && !written_aborted_job)
  else $error("ldg_chan_buf: written event of a job that the abort named");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_valid_o |-> owner_written_q[ready_row] && !ready_aborted_job)
  else $error("ldg_chan_buf: ready event of a job that the abort named");

  // A bundle that an aborted job still holds in the second cycle of the abort is freed only
  // after the lanes have reported idle. Bundles closed and drained before the abort may still
  // go FREE in its first cycle, so the record is taken one cycle later.
  logic [1:0] abort_age_q;
  logic [NB-1:0] abort_held_q;
  logic abort_lanes_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_age_q <= '0;
      abort_held_q <= '0;
      abort_lanes_seen_q <= 1'b0;
    end else if (!abort_i.active) begin
      abort_age_q <= '0;
      abort_held_q <= '0;
      abort_lanes_seen_q <= 1'b0;
    end else begin
      if (abort_age_q != 2'd2) abort_age_q <= abort_age_q + 2'd1;
      if (abort_age_q == 2'd1) begin
        for (int unsigned b = 0; b < NB; b++) begin
          abort_held_q[b] <= !bundle_free[b] && abort_i.slots[bundle_slot[b]];
        end
      end
      if (abort_lanes_idle_i) abort_lanes_seen_q <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_i.active && abort_age_q == 2'd2 && (abort_held_q & bundle_free) != '0 |->
      abort_lanes_seen_q)
  else $error("ldg_chan_buf: bundle of an aborted job freed before the lanes were idle");
`endif

endmodule
