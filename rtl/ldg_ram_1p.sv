// One-port synchronous RAM wrapper.
// An array of up to 4,096 bits is built from registers. A larger one is tiled from ASAP7
// fakeram macros (256 bits wide, 64 or 256 words deep): the address's upper bits pick a row of
// macros and a one-hot register of the row read last steers the read data. The same tiling is
// simulated with the macro models, so every test runs the mapped array. Read data is valid only
// in the READ_LATENCY-th cycle after the request. At 2 the request is registered once more on its
// way to the array, however the array is built, and requests still reach the array in order.
module ldg_ram_1p #(
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned READ_LATENCY = 1,
    parameter  int unsigned GROUP_MACROS = 4,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    // Not read at READ_LATENCY = 1
    // verilator lint_off UNUSEDSIGNAL
    input  logic              rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned MaxRegBits = 4096;
  localparam int unsigned MacroWidth = 256;
  localparam int unsigned MacroDepth = (DEPTH <= 64) ? 64 : 256;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned MaxMacroRows = 32;
  localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned SelectW = 128;
  localparam int unsigned Selects = (WIDTH + SelectW - 1) / SelectW;

  if (READ_LATENCY != 1 && READ_LATENCY != 2) begin : gen_latency_check
    $error("ldg_ram_1p: READ_LATENCY must be 1 or 2");
  end
  if (GROUP_MACROS == 0) begin : gen_group_check
    $error("ldg_ram_1p: GROUP_MACROS must be at least 1");
  end

  if (WIDTH * DEPTH <= MaxRegBits) begin : gen_regs
    logic              array_req;
    logic              array_we;
    logic [ADDR_W-1:0] array_addr;
    logic [ WIDTH-1:0] array_wdata;
    logic [ WIDTH-1:0] mem_q       [DEPTH];

    if (READ_LATENCY == 2) begin : gen_request_stage
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          array_req <= 1'b0;
        end else begin
          array_req <= req_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (req_i) begin
          array_we   <= we_i;
          array_addr <= addr_i;
        end
        if (req_i && we_i) array_wdata <= wdata_i;
      end
    end else begin : gen_request_direct
      assign array_req   = req_i;
      assign array_we    = we_i;
      assign array_addr  = addr_i;
      assign array_wdata = wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (array_req) begin
        if (array_we) begin
          mem_q[array_addr] <= array_wdata;
        end else begin
          rdata_o <= mem_q[array_addr];
        end
      end
    end
  end else if (Rows > MaxMacroRows) begin : gen_no_mapping
    $error("ldg_ram_1p: no macro mapping for this WIDTH and DEPTH");
  end else begin : gen_macros
    typedef logic [Cols*MacroWidth-1:0] line_t;

    localparam int unsigned Groups = (Rows + GROUP_MACROS - 1) / GROUP_MACROS;

    logic  [      RowW-1:0] row;
    logic  [MacroAddrW-1:0] macro_addr;
    line_t                  wdata_line;
    line_t                  rdata_line [Rows];

    // Address split
    if (ADDR_W > MacroAddrW) begin : gen_rows
      assign row = addr_i[ADDR_W-1:MacroAddrW];
      assign macro_addr = addr_i[MacroAddrW-1:0];
    end else if (ADDR_W == MacroAddrW) begin : gen_full_row
      assign row = '0;
      assign macro_addr = addr_i;
    end else begin : gen_short_row
      assign row = '0;
      assign macro_addr = MacroAddrW'(addr_i);
    end
    assign wdata_line = line_t'(wdata_i);

    // A group is up to GROUP_MACROS macros of one macro column in consecutive rows. With the
    // request stage each group has its own copy of the request register, placed by its macros,
    // so no flop drives more than GROUP_MACROS pins of one kind. A copy loads only for a request
    // to its own rows, so the copies of different rows differ. The copies of one row in
    // different columns have the same inputs, and keep stops synthesis from merging them.
    for (genvar g = 0; g < Groups; g++) begin : gen_groups
      localparam int unsigned FirstRow = g * GROUP_MACROS;
      localparam int unsigned GroupRows = (Rows - FirstRow < GROUP_MACROS) ?
          Rows - FirstRow : GROUP_MACROS;

      logic [GroupRows-1:0] row_hit;
      logic                 group_hit;

      always_comb begin
        for (int unsigned r = 0; r < GroupRows; r++) begin
          row_hit[r] = req_i && row == RowW'(FirstRow + r);
        end
      end
      assign group_hit = row_hit != '0;

      for (genvar c = 0; c < Cols; c++) begin : gen_col_groups
        logic [ GroupRows-1:0] group_ce;
        logic                  group_we;
        logic [MacroAddrW-1:0] group_addr;
        logic [MacroWidth-1:0] group_wdata;

        if (READ_LATENCY == 2) begin : gen_request_stage
          (* keep *)
          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              group_ce <= '0;
            end else begin
              group_ce <= row_hit;
            end
          end

          (* keep *)
          always_ff @(posedge clk_i) begin
            if (group_hit) begin
              group_we   <= we_i;
              group_addr <= macro_addr;
            end
          end

          // The write data loads in every cycle, because an enable would put the request on
          // a pin of every bit of the word. The macros take it only with group_we.
          (* keep *)
          always_ff @(posedge clk_i) begin
            group_wdata <= wdata_line[c*MacroWidth+:MacroWidth];
          end
        end else begin : gen_request_direct
          assign group_ce    = row_hit;
          assign group_we    = we_i;
          assign group_addr  = macro_addr;
          assign group_wdata = wdata_line[c*MacroWidth+:MacroWidth];
        end

        for (genvar r = 0; r < GroupRows; r++) begin : gen_group_macros
          if (MacroDepth == 64) begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (group_ce[r]),
                .we_in  (group_we),
                .addr_in(group_addr),
                .wd_in  (group_wdata),
                .rd_out (rdata_line[FirstRow+r][c*MacroWidth+:MacroWidth])
            );
          end else begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (group_ce[r]),
                .we_in  (group_we),
                .addr_in(group_addr),
                .wd_in  (group_wdata),
                .rd_out (rdata_line[FirstRow+r][c*MacroWidth+:MacroWidth])
            );
          end
        end
      end
    end

    // Read row select, one-hot in one copy per 128 bits of the word. The copies load in
    // every cycle, because the read data is needed only in the cycle after the array was read.
    logic [RowW-1:0] select_row;
    logic [Selects-1:0][Rows-1:0] read_select_copy_q;

    if (READ_LATENCY == 2) begin : gen_read_row_stage
      logic [RowW-1:0] request_row_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) request_row_q <= row;
      end

      assign select_row = request_row_q;
    end else begin : gen_read_row_direct
      assign select_row = row;
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned k = 0; k < Selects; k++) begin
        for (int unsigned r = 0; r < Rows; r++) begin
          read_select_copy_q[k][r] <= select_row == RowW'(r);
        end
      end
    end

    for (genvar k = 0; k < Selects; k++) begin : gen_read_select
      localparam int unsigned Lsb = k * SelectW;
      localparam int unsigned Bits = (WIDTH - Lsb < SelectW) ? WIDTH - Lsb : SelectW;

      always_comb begin
        rdata_o[Lsb+:Bits] = '0;
        for (int unsigned r = 0; r < Rows; r++) begin
          rdata_o[Lsb+:Bits] |= rdata_line[r][Lsb+:Bits] & {Bits{read_select_copy_q[k][r]}};
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) !$isunknown(req_i))
  else $error("ldg_ram_1p: req_i unknown");

  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("ldg_ram_1p: unknown we_i or addr_i with req_i");

  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < DEPTH)
  else $error("ldg_ram_1p: address beyond DEPTH");

  if (WIDTH * DEPTH > MaxRegBits && Rows <= MaxMacroRows) begin : gen_select_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) gen_macros.read_select_copy_q ==
        {Selects{gen_macros.read_select_copy_q[0]}})
    else $error("ldg_ram_1p: copies of the read row select disagree");
  end
`endif

endmodule
