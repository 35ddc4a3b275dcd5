// One-read one-write synchronous RAM wrapper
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
  // rely on this and on nothing else, so a macro mapping must keep the old-data behavior.

`ifndef LDG_SYNTH_MACROS
  // Simulation and small-array model
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= mem_q[rd_addr_i];
    end
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end
`else
  // A macro flow supplies its own mapping in this branch.
  $error("ldg_ram_1r1w: no macro mapping for this WIDTH and DEPTH");
`endif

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
