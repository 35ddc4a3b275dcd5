// One-read one-write RAM for the ordering proof. Only bit 0 of a word is kept, because the
// marker is the only data bit the proof follows, and every other bit reads as free data.
module ldg_ram_1r1w #(
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned DEPTH        = 64,
    parameter  int unsigned READ_LATENCY = 1,
    parameter  int unsigned GROUP_MACROS = 4,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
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
  logic             read_go;
  logic             read_bit;

  // The product's request stage delays a write as much as a read, so here a write lands in
  // bit_q at once and only the read data waits. bit_q then holds the word the next read returns.
  if (READ_LATENCY == 2) begin : gen_request
    logic read_q;
    logic bit_read_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= rd_en_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        bit_read_q <= bit_q[rd_addr_i];
      end
    end

    assign read_go  = read_q;
    assign read_bit = bit_read_q;
  end else begin : gen_direct
    assign read_go  = rd_en_i;
    assign read_bit = bit_q[rd_addr_i];
  end

  always_ff @(posedge clk_i) begin
    if (read_go) begin
      rd_data_o <= {free_data[WIDTH-1:1], read_bit};
    end
    if (wr_en_i) begin
      bit_q[wr_addr_i] <= wr_data_i[0];
    end
  end

endmodule
