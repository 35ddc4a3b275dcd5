// One-read one-write RAM for the ordering proof. Only bit 0 of a word is kept, because the
// marker is the only data bit the proof follows, and every other bit reads as free data.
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

  // free_data is left undriven, so it is free in every cycle
  logic [WIDTH-1:0] free_data;
  logic             bit_q     [DEPTH];

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= {free_data[WIDTH-1:1], bit_q[rd_addr_i]};
    end
    if (wr_en_i) begin
      bit_q[wr_addr_i] <= wr_data_i[0];
    end
  end

endmodule
