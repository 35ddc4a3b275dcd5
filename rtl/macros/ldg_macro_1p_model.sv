// Behavioural model of a one-port fakeram macro
module ldg_macro_1p_model #(
    parameter  int unsigned BITS   = 256,
    parameter  int unsigned WORDS  = 256,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem_q[WORDS];

  // The platform's own model reads the old word on a write and drives X while the macro is
  // disabled. We keep both, so a caller that relies on held read data fails in simulation.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk) !$isunknown(ce_in))
  else $error("ldg_macro_1p_model: ce_in unknown");

  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("ldg_macro_1p_model: we_in or addr_in unknown with ce_in");
`endif

endmodule
