// One-port synchronous RAM wrapper.
// An array of up to 4,096 bits is built from registers. A larger one is tiled from ASAP7
// fakeram macros (256 bits wide, 64 or 256 words deep): the address's upper bits pick a row of
// macros and a register of the row read last steers the read data. The same tiling is simulated
// with the macro models, so every test runs the mapped array.
module ldg_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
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

  if (WIDTH * DEPTH <= MaxRegBits) begin : gen_regs
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end else if (Rows > MaxMacroRows) begin : gen_no_mapping
    $error("ldg_ram_1p: no macro mapping for this WIDTH and DEPTH");
  end else begin : gen_macros
    typedef logic [Cols*MacroWidth-1:0] line_t;

    logic  [      RowW-1:0] row;
    logic  [MacroAddrW-1:0] macro_addr;
    logic  [      RowW-1:0] read_row_q;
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

    for (genvar r = 0; r < Rows; r++) begin : gen_row_macros
      for (genvar c = 0; c < Cols; c++) begin : gen_col_macros
        logic macro_ce;

        assign macro_ce = req_i && row == RowW'(r);

        if (MacroDepth == 64) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_line[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_line[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_line[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_line[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Read row select
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_o = WIDTH'(rdata_line[read_row_q]);
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) !$isunknown(req_i))
  else $error("ldg_ram_1p: req_i unknown");

  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("ldg_ram_1p: unknown we_i or addr_i with req_i");

  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < DEPTH)
  else $error("ldg_ram_1p: address beyond DEPTH");
`endif

endmodule
