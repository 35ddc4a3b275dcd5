// One-read one-write synchronous RAM wrapper.
// An array of up to 4,096 bits is built from registers. A larger one is tiled from ASAP7
// fakeregfile macros (32x46, 64x64 or 128x64 by depth): each address's upper bits pick a row of
// macros and a register of the row read last steers the read data. The same tiling is simulated
// with the macro models, so every test runs the mapped array.
module ldg_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  // A read and a write of the same address in one cycle return the old word. Callers may
  // rely on this and on nothing else. The fakeregfile macros read before they write, and a
  // same-address pair always lands in one macro, so the tiling keeps the promise.

  localparam int unsigned MaxRegBits = 4096;
  localparam int unsigned MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned MaxMacroRows = 4;
  localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  if (WIDTH * DEPTH <= MaxRegBits) begin : gen_regs
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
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
    logic  [      RowW-1:0] read_row_q;
    line_t                  wr_line;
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
    assign wr_line = line_t'(wr_data_i);

    for (genvar r = 0; r < Rows; r++) begin : gen_row_macros
      for (genvar c = 0; c < Cols; c++) begin : gen_col_macros
        logic macro_ren;
        logic macro_wen;

        assign macro_ren = rd_en_i && rd_row == RowW'(r);
        assign macro_wen = wr_en_i && wr_row == RowW'(r);

        if (MacroDepth == 32) begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (macro_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_line[r][c*MacroWidth+:MacroWidth]),
              .wen_in   (macro_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_line[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end else if (MacroDepth == 64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (macro_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_line[r][c*MacroWidth+:MacroWidth]),
              .wen_in   (macro_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_line[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end else begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (macro_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_line[r][c*MacroWidth+:MacroWidth]),
              .wen_in   (macro_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_line[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end
      end
    end

    // Read row select
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        read_row_q <= rd_row;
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
