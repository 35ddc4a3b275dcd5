// Column, symbol and z stores of the lane loop.
// A pass reads its column as it enters the loop, and the column is delayed to the residual update.
// The symbol store holds each downlink context's layer symbols, written from the rx queue head on
// the first pass of an RE. The z store holds each context's z (or v) row, into which the
// coordinate update writes its layer.
module ldg_lane_stores
  import ldg_pkg::*;
#(
    parameter  ldg_cfg_t    CFG          = LDG_CFG_DEFAULT,
    parameter  int unsigned COLUMN_DELAY = 11,
    parameter  int unsigned Z_DELAY      = 3,
    localparam int unsigned ANTENNAS     = CFG.max_antennas,
    localparam int unsigned SYMBOL_WORDS = (ANTENNAS < MAX_LAYERS) ? ANTENNAS : MAX_LAYERS
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          column_read_i,
    input  logic       [  COL_ADDR_W-1:0] column_address_i,
    input  logic                          fill_column_next_i,
    input  logic       [  COL_ADDR_W-1:0] fill_address_i,
    input  cplx_t      [    ANTENNAS-1:0] fill_data_i,
    output cplx_t      [    ANTENNAS-1:0] column_o,
    output cplx_t      [    ANTENNAS-1:0] column_delta_o,
    input  logic                          symbol_write_i,
    input  logic       [       CTX_W-1:0] symbol_write_context_i,
    input  cplx_t      [SYMBOL_WORDS-1:0] symbol_data_i,
    input  logic                          symbol_read_i,
    input  logic       [       CTX_W-1:0] symbol_context_i,
    input  logic       [     LAYER_W-1:0] symbol_layer_i,
    output cplx_t                         symbol_o,
    input  logic                          z_read_i,
    input  logic       [       CTX_W-1:0] z_context_i,
    output layer_vec_t                    z_row_o,
    input  logic                          z_write_i,
    input  logic       [       CTX_W-1:0] z_write_context_i,
    input  logic       [     LAYER_W-1:0] z_write_layer_i,
    input  cplx_t                         z_new_i,
    output layer_vec_t                    z_row_new_o
);

  localparam int unsigned LayerVecW = $bits(layer_vec_t);

  // The column store is split by bit slices of about three 46-bit register files, so that each
  // slice has its own write-enable copy. A slice stays above the 4,096 bits that the RAM wrapper
  // builds from flops, which keeps the macro count of the undivided store.
  localparam int unsigned ColumnW = column_bits(ANTENNAS);
  localparam int unsigned StoreMacroW = 46;
  localparam int unsigned SliceMacros = 3;
  localparam int unsigned MinSliceW = 4096 / STORE_COLS + 1;
  localparam int unsigned StoreMacros = (ColumnW + StoreMacroW - 1) / StoreMacroW;
  localparam int unsigned SlicesByMacros = (StoreMacros + SliceMacros - 1) / SliceMacros;
  localparam int unsigned SlicesByBits = ColumnW / MinSliceW;
  localparam int unsigned ColumnSlices = (SlicesByBits < 1) ? 1 :
      (SlicesByMacros < SlicesByBits) ? SlicesByMacros : SlicesByBits;

  typedef cplx_t [ANTENNAS-1:0] lane_column_t;

  // Column-store write enables, one copy per slice
  logic [ColumnSlices-1:0] fill_column_copy_q;

  for (genvar k = 0; k < ColumnSlices; k++) begin : gen_fill_column_copy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_column_copy_q[k] <= 1'b0;
      end else begin
        fill_column_copy_q[k] <= fill_column_next_i;
      end
    end
  end

  // Column store. A column row fills antennas 0..ANTENNAS-1 from the low bits of the row.
  logic [ColumnW-1:0] column_read_bits;
  logic [ColumnW-1:0] column_write;

  assign column_o     = lane_column_t'(column_read_bits);
  assign column_write = fill_data_i;

  for (genvar k = 0; k < ColumnSlices; k++) begin : gen_column_slice
    localparam int unsigned BaseW = ColumnW / ColumnSlices;
    localparam int unsigned Extra = ColumnW % ColumnSlices;
    localparam int unsigned SliceW = BaseW + ((k < Extra) ? 1 : 0);
    localparam int unsigned SliceLsb = k * BaseW + ((k < Extra) ? k : Extra);

    ldg_ram_1r1w #(
        .WIDTH(SliceW),
        .DEPTH(STORE_COLS)
    ) u_column_store (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (column_read_i),
        .rd_addr_i(column_address_i),
        .rd_data_o(column_read_bits[SliceLsb+:SliceW]),
        .wr_en_i  (fill_column_copy_q[k]),
        .wr_addr_i(fill_address_i),
        .wr_data_i(column_write[SliceLsb+:SliceW])
    );
  end

  // The column travels with the pass
  ldg_lane_delay #(
      .data_t(lane_column_t),
      .DEPTH (COLUMN_DELAY)
  ) u_column_delay (
      .clk_i (clk_i),
      .data_i(column_o),
      .data_o(column_delta_o)
  );

  // Layer symbols of the downlink contexts, and the pass's symbol through a one-hot select
  cplx_t [SYMBOL_WORDS-1:0] symbols;
  logic  [SYMBOL_WORDS-1:0] symbol_select_q;

  ldg_ram_1r1w #(
      .WIDTH(column_bits(SYMBOL_WORDS)),
      .DEPTH(NUM_CTX)
  ) u_symbol_store (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (symbol_read_i),
      .rd_addr_i(symbol_context_i),
      .rd_data_o(symbols),
      .wr_en_i  (symbol_write_i),
      .wr_addr_i(symbol_write_context_i),
      .wr_data_i(symbol_data_i)
  );

  always_ff @(posedge clk_i) begin
    for (int unsigned u = 0; u < SYMBOL_WORDS; u++) begin
      symbol_select_q[u] <= symbol_layer_i == LAYER_W'(u);
    end
  end

  always_comb begin
    symbol_o = '0;
    for (int unsigned u = 0; u < SYMBOL_WORDS; u++) begin
      symbol_o |= symbols[u] & {$bits(cplx_t) {symbol_select_q[u]}};
    end
  end

  // z (or v) store, one row of all layers per context
  layer_vec_t z_row_delta;

  ldg_ram_1r1w #(
      .WIDTH(LayerVecW),
      .DEPTH(NUM_CTX)
  ) u_z_store (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (z_read_i),
      .rd_addr_i(z_context_i),
      .rd_data_o(z_row_o),
      .wr_en_i  (z_write_i),
      .wr_addr_i(z_write_context_i),
      .wr_data_i(z_row_new_o)
  );

  ldg_lane_delay #(
      .data_t(layer_vec_t),
      .DEPTH (Z_DELAY)
  ) u_z_delay (
      .clk_i (clk_i),
      .data_i(z_row_o),
      .data_o(z_row_delta)
  );

  always_comb begin
    for (int unsigned u = 0; u < MAX_LAYERS; u++) begin
      z_row_new_o[u] = z_row_delta[u];
      if (z_write_i && z_write_layer_i == LAYER_W'(u)) begin
        z_row_new_o[u] = z_new_i;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_column_copy_q == {ColumnSlices{fill_column_copy_q[0]}})
  else $error("ldg_lane_stores: copies of the column-store write enable disagree");
`endif

endmodule
