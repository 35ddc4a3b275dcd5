// Behavioural model of a one-read one-write fakeregfile macro
module ldg_macro_1r1w_model #(
    parameter  int unsigned BITS   = 64,
    parameter  int unsigned WORDS  = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem_q[WORDS];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  // Read first: a read of the word written at the same edge returns the old word, as in the
  // platform's model. Read data is X while the read port is idle.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge rclk) !$isunknown(ren_in))
  else $error("ldg_macro_1r1w_model: ren_in unknown");

  assert property (@(posedge wclk) !$isunknown(wen_in))
  else $error("ldg_macro_1r1w_model: wen_in unknown");

  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("ldg_macro_1r1w_model: raddr_in unknown with ren_in");

  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in))
  else $error("ldg_macro_1r1w_model: waddr_in unknown with wen_in");
`endif

endmodule
