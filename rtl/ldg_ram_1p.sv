// One-port synchronous RAM wrapper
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

`ifndef LDG_SYNTH_MACROS
  // Simulation and small-array model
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
`else
  // A macro flow supplies its own mapping in this branch.
  $error("ldg_ram_1p: no macro mapping for this WIDTH and DEPTH");
`endif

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
