// One-port RAM for the overwrite proof. The row that the harness watches is kept exactly, and a
// read of any other row returns free data, which covers every behaviour of the real array.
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

  // The watched row comes from the harness. free_data is left undriven, so it is free in every
  // cycle.
  logic [ADDR_W-1:0] watch_addr;
  logic [ WIDTH-1:0] free_data;

  assign watch_addr = ADDR_W'(ldg_formal_chan.watch_addr);
  logic [WIDTH-1:0] word_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        if (addr_i == watch_addr) word_q <= wdata_i;
      end else begin
        rdata_o <= (addr_i == watch_addr) ? word_q : free_data;
      end
    end
  end

endmodule
