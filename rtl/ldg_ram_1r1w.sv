// One-read one-write synchronous RAM wrapper.
// An array of up to 4,096 bits is built from registers. A larger one is tiled from ASAP7
// fakeregfile macros (32x46, 64x64 or 128x64 by depth): each address's upper bits pick a row of
// macros and a register of the row read last steers the read data. With READ_LATENCY = 2 the
// request is registered once more at the macros, in one copy per GROUP_MACROS macros of a row
// (the last copy takes the rest), so no flop drives more than a few macro pins of one kind. The request's enables are reset, and
// the same tiling is simulated with the macro models, so every test runs the mapped array.
module ldg_ram_1r1w #(
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned DEPTH        = 64,
    parameter  int unsigned READ_LATENCY = 1,
    parameter  int unsigned GROUP_MACROS = 4,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    // Read only at READ_LATENCY = 2
    // verilator lint_off UNUSEDSIGNAL
    input  logic              rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  // Read data is valid READ_LATENCY cycles after rd_en_i, for that cycle only. A read and a
  // write of the same address in one cycle return the old word, and a read issued in any later
  // cycle returns the new one. Callers may rely on this and on nothing else. The request stage
  // delays both ports alike, and the fakeregfile macros read before they write, so the tiling
  // keeps the promise at either latency.

  localparam int unsigned MaxRegBits = 4096;
  localparam int unsigned MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned MaxMacroRows = 4;
  localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  // The last group also takes the macros left over. A copy that drives a lone macro has so little
  // load that it misses hold before the clock tree, at pins that are not write data.
  localparam int unsigned Groups = (Cols < GROUP_MACROS) ? 1 : Cols / GROUP_MACROS;

  if (READ_LATENCY < 1 || READ_LATENCY > 2 || GROUP_MACROS < 1) begin : gen_param_check
    $error("ldg_ram_1r1w: READ_LATENCY must be 1 or 2 and GROUP_MACROS at least 1");
  end

  if (WIDTH * DEPTH <= MaxRegBits) begin : gen_regs
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [WIDTH-1:0] wr_data;

    // Request stage
    if (READ_LATENCY == 2) begin : gen_request
      logic rd_en_q;
      logic [ADDR_W-1:0] rd_addr_q;
      logic wr_en_q;
      logic [ADDR_W-1:0] wr_addr_q;
      logic [WIDTH-1:0] wr_data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_en_q <= 1'b0;
          wr_en_q <= 1'b0;
        end else begin
          rd_en_q <= rd_en_i;
          wr_en_q <= wr_en_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_addr_q <= rd_addr_i;
        end
        if (wr_en_i) begin
          wr_addr_q <= wr_addr_i;
          wr_data_q <= wr_data_i;
        end
      end

      assign rd_en   = rd_en_q;
      assign rd_addr = rd_addr_q;
      assign wr_en   = wr_en_q;
      assign wr_addr = wr_addr_q;
      assign wr_data = wr_data_q;
    end else begin : gen_direct
      assign rd_en   = rd_en_i;
      assign rd_addr = rd_addr_i;
      assign wr_en   = wr_en_i;
      assign wr_addr = wr_addr_i;
      assign wr_data = wr_data_i;
    end

    always_ff @(posedge clk_i) begin
      if (rd_en) begin
        rd_data_o <= mem_q[rd_addr];
      end
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end
  end else if (Rows > MaxMacroRows) begin : gen_no_mapping
    $error("ldg_ram_1r1w: no macro mapping for this WIDTH and DEPTH");
  end else begin : gen_macros
    typedef logic [Cols*MacroWidth-1:0] line_t;

    logic  [      RowW-1:0] rd_row;
    logic  [      RowW-1:0] wr_row;
    logic  [MacroAddrW-1:0] rd_macro_addr;
    logic  [MacroAddrW-1:0] wr_macro_addr;
    logic                   read_go;
    logic  [      RowW-1:0] read_row;
    logic  [      RowW-1:0] read_row_q;
    line_t                  rd_line       [Rows];

    // Address split
    if (ADDR_W > MacroAddrW) begin : gen_rows
      assign rd_row = rd_addr_i[ADDR_W-1:MacroAddrW];
      assign wr_row = wr_addr_i[ADDR_W-1:MacroAddrW];
      assign rd_macro_addr = rd_addr_i[MacroAddrW-1:0];
      assign wr_macro_addr = wr_addr_i[MacroAddrW-1:0];
    end else if (ADDR_W == MacroAddrW) begin : gen_full_row
      assign rd_row = '0;
      assign wr_row = '0;
      assign rd_macro_addr = rd_addr_i;
      assign wr_macro_addr = wr_addr_i;
    end else begin : gen_short_row
      assign rd_row = '0;
      assign wr_row = '0;
      assign rd_macro_addr = MacroAddrW'(rd_addr_i);
      assign wr_macro_addr = MacroAddrW'(wr_addr_i);
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row_macros
      logic rd_hit;
      logic wr_hit;

      assign rd_hit = rd_en_i && rd_row == RowW'(r);
      assign wr_hit = wr_en_i && wr_row == RowW'(r);

      for (genvar g = 0; g < Groups; g++) begin : gen_group
        localparam int unsigned First = g * GROUP_MACROS;
        localparam int unsigned Count = (g == Groups - 1) ? Cols - First : GROUP_MACROS;
        localparam int unsigned Bits =
            (WIDTH - First * MacroWidth < Count * MacroWidth) ?
            WIDTH - First * MacroWidth : Count * MacroWidth;

        logic macro_ren;
        logic macro_wen;
        logic [MacroAddrW-1:0] macro_raddr;
        logic [MacroAddrW-1:0] macro_waddr;
        logic [Count*MacroWidth-1:0] macro_wdata;

        // Request copy of this group
        if (READ_LATENCY == 2) begin : gen_request
          logic ren_q;
          logic wen_q;
          logic [MacroAddrW-1:0] raddr_q;
          logic [MacroAddrW-1:0] waddr_q;
          logic [Bits-1:0] wdata_q;

          // Copies of one row see the same request, and synthesis would merge them into one
          // flop that drives every macro of the row. We keep each copy as its own cell to
          // avoid that.
          (* keep *)
          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              ren_q <= 1'b0;
              wen_q <= 1'b0;
            end else begin
              ren_q <= rd_hit;
              wen_q <= wr_hit;
            end
          end

          // The write data loads in every cycle, because an enable on it would give the write
          // request a load on each of the word's bits. wen_q alone decides the write.
          (* keep *)
          always_ff @(posedge clk_i) begin
            if (rd_hit) begin
              raddr_q <= rd_macro_addr;
            end
            if (wr_hit) begin
              waddr_q <= wr_macro_addr;
            end
            wdata_q <= wr_data_i[First*MacroWidth+:Bits];
          end

          assign macro_ren   = ren_q;
          assign macro_wen   = wen_q;
          assign macro_raddr = raddr_q;
          assign macro_waddr = waddr_q;
          always_comb begin
            macro_wdata = '0;
            macro_wdata[Bits-1:0] = wdata_q;
          end
        end else begin : gen_direct
          assign macro_ren   = rd_hit;
          assign macro_wen   = wr_hit;
          assign macro_raddr = rd_macro_addr;
          assign macro_waddr = wr_macro_addr;
          always_comb begin
            macro_wdata = '0;
            macro_wdata[Bits-1:0] = wr_data_i[First*MacroWidth+:Bits];
          end
        end

        for (genvar c = 0; c < Count; c++) begin : gen_col_macros
          localparam int unsigned Col = First + c;

          if (MacroDepth == 32) begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (macro_ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd_line[r][Col*MacroWidth+:MacroWidth]),
                .wen_in   (macro_wen),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
                .wmask_in ('1)
            );
          end else if (MacroDepth == 64) begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (macro_ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd_line[r][Col*MacroWidth+:MacroWidth]),
                .wen_in   (macro_wen),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
                .wmask_in ('1)
            );
          end else begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (macro_ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd_line[r][Col*MacroWidth+:MacroWidth]),
                .wen_in   (macro_wen),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
                .wmask_in ('1)
            );
          end
        end
      end
    end

    // Read row select, delayed with the read
    if (READ_LATENCY == 2) begin : gen_row_request
      logic read_q;
      logic [RowW-1:0] row_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_q <= 1'b0;
        end else begin
          read_q <= rd_en_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          row_q <= rd_row;
        end
      end

      assign read_go  = read_q;
      assign read_row = row_q;
    end else begin : gen_row_direct
      assign read_go  = rd_en_i;
      assign read_row = rd_row;
    end

    always_ff @(posedge clk_i) begin
      if (read_go) begin
        read_row_q <= read_row;
      end
    end

    assign rd_data_o = WIDTH'(rd_line[read_row_q]);
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) !$isunknown({rd_en_i, wr_en_i}))
  else $error("ldg_ram_1r1w: enable unknown");

  assert property (@(posedge clk_i) rd_en_i |-> !$isunknown(rd_addr_i) && 32'(rd_addr_i) < DEPTH)
  else $error("ldg_ram_1r1w: read address unknown or beyond DEPTH");

  assert property (@(posedge clk_i) wr_en_i |-> !$isunknown(wr_addr_i) && 32'(wr_addr_i) < DEPTH)
  else $error("ldg_ram_1r1w: write address unknown or beyond DEPTH");
`endif

endmodule
