// One-read one-write RAM wrapper testbench: random reads and writes against a model, at both
// read latencies, in register and macro form, and a reset with a write in the request stage

module tb_ldg_ram_1r1w;

  // Register array, one row of 41 macros in groups of four, two rows of two macros, and one row
  // of 45 macros
  localparam int NumRams = 7;
  localparam int Widths[NumRams] = '{32, 32, 2585, 2585, 100, 100, 2048};
  localparam int Depths[NumRams] = '{64, 64, 128, 128, 256, 256, 32};
  localparam int Latencies[NumRams] = '{1, 2, 1, 2, 1, 2, 2};
  localparam int Cycles = 6000;
  localparam logic [63:0] Seed = 64'h0bde_7a11_3c5e_9101;

  logic clk;
  logic rst_n;
  logic running;
  logic reset_write;
  logic reset_read;
  int passed[NumRams];
  int failed[NumRams];
  int same_address[NumRams];
  int probes[NumRams];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  for (genvar k = 0; k < NumRams; k++) begin : gen_ram
    localparam int Width = Widths[k];
    localparam int Depth = Depths[k];
    localparam int Latency = Latencies[k];
    localparam int AddrW = $clog2(Depth);

    typedef struct {
      bit valid;
      bit known;
      bit probe;
      int address;
      logic [Width-1:0] data;
    } read_t;

    logic rd_en;
    logic [AddrW-1:0] rd_addr;
    logic [Width-1:0] rd_data;
    logic wr_en;
    logic [AddrW-1:0] wr_addr;
    logic [Width-1:0] wr_data;

    ldg_ram_1r1w #(
        .WIDTH       (Width),
        .DEPTH       (Depth),
        .READ_LATENCY(Latency)
    ) dut (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data)
    );

    // Fixed-seed generator of this instance
    logic [63:0] rng_state;

    function automatic int unsigned next_random();
      rng_state = rng_state ^ (rng_state << 13);
      rng_state = rng_state ^ (rng_state >> 7);
      rng_state = rng_state ^ (rng_state << 17);
      return rng_state[40:9];
    endfunction

    // Model
    logic [Width-1:0] model[Depth];
    bit written[Depth];
    read_t reads[Latency];
    logic [Width-1:0] rd_seen;
    bit drop_write;
    bit probe_sent;

    always_ff @(posedge clk) rd_seen <= rd_data;

    // Half a cycle after each edge: check the read issued Latency edges before it, log the
    // request it took, and drive the next one. Every fifth cycle reads and writes one address.
    // A reset that follows a write clears the request stage, so at latency 2 that write is lost.
    initial begin
      rng_state = Seed + 64'(k);
      rd_en = 1'b0;
      wr_en = 1'b0;
      rd_addr = '0;
      wr_addr = '0;
      wr_data = '0;
      passed[k] = 0;
      failed[k] = 0;
      same_address[k] = 0;
      probes[k] = 0;
      drop_write = 1'b0;
      probe_sent = 1'b0;
      foreach (written[i]) written[i] = 1'b0;
      foreach (reads[i]) reads[i].valid = 1'b0;
      forever begin
        @(negedge clk);
        if (reads[Latency-1].valid && reads[Latency-1].known) begin
          if (rd_seen === reads[Latency-1].data) begin
            passed[k]++;
            if (reads[Latency-1].probe) probes[k]++;
          end else begin
            failed[k]++;
            if (failed[k] <= 10) begin
              $display("ram-1r1w: %0d x %0d, latency %0d: address %0d read %h, expected %h", Width,
                       Depth, Latency, reads[Latency-1].address, rd_seen, reads[Latency-1].data);
            end
          end
        end
        for (int stage = Latency - 1; stage > 0; stage--) reads[stage] = reads[stage-1];
        reads[0].valid = rd_en;
        reads[0].known = written[rd_addr];
        reads[0].probe = probe_sent;
        probe_sent = 1'b0;
        reads[0].address = int'(rd_addr);
        reads[0].data = model[rd_addr];
        if (rd_en && wr_en && rd_addr == wr_addr && written[rd_addr]) same_address[k]++;
        if (wr_en && drop_write) begin
          drop_write = 1'b0;
        end else if (wr_en) begin
          model[wr_addr]   = wr_data;
          written[wr_addr] = 1'b1;
        end

        rd_en = 1'b0;
        wr_en = 1'b0;
        if (running) begin
          rd_en   = next_random() % 100 < 60;
          wr_en   = next_random() % 100 < 60;
          rd_addr = AddrW'(next_random() % Depth);
          wr_addr = (next_random() % 5 == 0) ? rd_addr : AddrW'(next_random() % Depth);
          for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
            wr_data[bit_index+:32] = next_random();
          end
        end

        // Reset check at address 0
        if (reset_write) begin
          wr_en = 1'b1;
          wr_addr = '0;
          wr_data = ~model[0];
          drop_write = Latency == 2;
        end
        if (reset_read) begin
          rd_en = 1'b1;
          rd_addr = '0;
          probe_sent = 1'b1;
        end
      end
    end
  end

  initial begin
    int total_passed;
    int total_failed;
    running = 1'b0;
    reset_write = 1'b0;
    reset_read = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.5 rst_n = 1'b1;
    @(posedge clk);
    running = 1'b1;
    repeat (Cycles) @(posedge clk);
    @(negedge clk);
    running = 1'b0;
    repeat (4) @(posedge clk);

    // A write taken into the request stage, then a reset before it reaches the array
    reset_write = 1'b1;
    @(posedge clk);
    reset_write = 1'b0;
    #0.5 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.5 rst_n = 1'b1;
    @(posedge clk);
    reset_read = 1'b1;
    @(posedge clk);
    reset_read = 1'b0;
    repeat (4) @(posedge clk);
    total_passed = 0;
    total_failed = 0;
    for (int k = 0; k < NumRams; k++) begin
      $display("ram-1r1w: %0d x %0d, latency %0d: %0d reads checked, %0d wrong, %0d old words",
               Widths[k], Depths[k], Latencies[k], passed[k], failed[k], same_address[k]);
      total_passed += passed[k];
      total_failed += failed[k];
      if (passed[k] == 0 || same_address[k] == 0) begin
        $display("ram-1r1w: ram %0d checked no read or no same-address pair", k);
        total_failed++;
      end
      if (probes[k] != 1) begin
        $display("ram-1r1w: ram %0d: read after the reset not checked", k);
        total_failed++;
      end
    end
    $display("ram-1r1w: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed == 0 && total_passed > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "ram-1r1w: test failed");
    end
  end

endmodule
