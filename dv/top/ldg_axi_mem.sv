// AXI4 memory with random latency, error injection and protocol checks
module ldg_axi_mem #(
    parameter int unsigned SALT = 3
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  ldg_pkg::axi_req_t req_i,
    output ldg_pkg::axi_rsp_t rsp_o
);
  import ldg_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned WRITE_BEATS = RECORD_BYTES / 8;


  logic [AXI_DATA_W-1:0] memory[logic [AXI_ADDR_W-1:0]];

  // Settings
  int unsigned latency_max = 4;
  int unsigned ready_percent = 70;
  logic [AXI_ADDR_W-1:0] read_error_addr = '1;
  int write_error_burst = -1;

  // Logs and findings
  logic [AXI_ADDR_W-1:0] write_addr[$];
  logic [WRITE_BEATS*AXI_DATA_W-1:0] write_data[$];
  logic [1:0] write_resp[$];
  logic [AXI_ADDR_W-1:0] reads[$];
  int write_bursts;
  int protocol_errors = 0;
  string protocol_messages[$];

  int unsigned state = 32'h2468_ace1;

  initial write_bursts = 0;

  function automatic void seed(int unsigned value);
    state = (value * 32'd3266489917) ^ (SALT * 32'd40503) ^ 32'hc2b2_ae35;
    if (state == 0) state = 1;
  endfunction

  function automatic int unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic void write_word(logic [AXI_ADDR_W-1:0] addr, logic [AXI_DATA_W-1:0] data);
    memory[addr>>3] = data;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_word(logic [AXI_ADDR_W-1:0] addr);
    if (memory.exists(addr >> 3)) return memory[addr>>3];
    return '0;
  endfunction

  function automatic void complain(string message);
    protocol_errors++;
    protocol_messages.push_back(message);
  endfunction

  // Channel state changes in order within one edge, and only some fields of a burst are read.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  // Read channel state
  bit read_open;
  axi_ax_t read_burst;
  int read_beat;
  int read_wait;

  // Write channel state
  bit write_open;
  bit write_data_done;
  axi_ax_t write_burst;
  int write_beat;
  int write_wait;
  logic [AXI_ADDR_W-1:0] entry_addr;
  logic [WRITE_BEATS*AXI_DATA_W-1:0] entry_data;
  logic [1:0] entry_resp;

  always @(posedge clk_i or negedge rst_ni) begin
    logic [AXI_DATA_W-1:0] merged;
    if (!rst_ni) begin
      rsp_o <= '0;
      read_open = 1'b0;
      write_open = 1'b0;
      write_data_done = 1'b0;
    end else begin
      // R handshake
      if (rsp_o.r_valid && req_i.r_ready) begin
        rsp_o.r_valid <= 1'b0;
        if (rsp_o.r_last) read_open = 1'b0;
        else read_beat++;
      end

      // AR
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        if (read_open) complain("second read burst while one is outstanding");
        if (req_i.ar.len != 8'd7 || req_i.ar.size != 3'd3 || req_i.ar.burst != 2'b01 ||
            req_i.ar.id != '0 || req_i.ar.cache != 4'b0011 || req_i.ar.addr[5:0] != '0) begin
          complain($sformatf(
                   "descriptor read burst addr %h len %0d size %0d burst %0d id %0d cache %b",
                   req_i.ar.addr,
                   req_i.ar.len,
                   req_i.ar.size,
                   req_i.ar.burst,
                   req_i.ar.id,
                   req_i.ar.cache
                   ));
        end
        read_open  = 1'b1;
        read_burst = req_i.ar;
        read_beat  = 0;
        read_wait  = int'(next_random() % (latency_max + 1));
        reads.push_back(req_i.ar.addr);
      end
      rsp_o.ar_ready <= next_random() % 100 < ready_percent;

      // R beats
      if (read_open && (!rsp_o.r_valid || req_i.r_ready)) begin
        if (read_wait > 0) begin
          read_wait--;
        end else if (next_random() % 100 < ready_percent) begin
          rsp_o.r_valid <= 1'b1;
          rsp_o.r_id <= read_burst.id;
          rsp_o.r_data <= read_word(read_burst.addr + 64'(8 * read_beat));
          rsp_o.r_last <= read_beat == int'(read_burst.len);
          rsp_o.r_resp <= (read_burst.addr == read_error_addr) ? RESP_SLVERR : RESP_OKAY;
        end
      end

      // B handshake
      if (rsp_o.b_valid && req_i.b_ready) begin
        rsp_o.b_valid <= 1'b0;
        write_open = 1'b0;
        write_data_done = 1'b0;
      end

      // AW
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        if (write_open) complain("second write burst while one is outstanding");
        if (req_i.aw.len != 8'(WRITE_BEATS - 1) || req_i.aw.size != 3'd3 ||
            req_i.aw.burst != 2'b01 || req_i.aw.id != '0 || req_i.aw.addr[6:0] != '0) begin
          complain($sformatf(
                   "record write burst addr %h len %0d size %0d burst %0d id %0d",
                   req_i.aw.addr,
                   req_i.aw.len,
                   req_i.aw.size,
                   req_i.aw.burst,
                   req_i.aw.id
                   ));
        end
        write_open = 1'b1;
        write_data_done = 1'b0;
        write_burst = req_i.aw;
        write_beat = 0;
        entry_addr = req_i.aw.addr;
        entry_data = '0;
        entry_resp = (write_bursts == write_error_burst) ? RESP_SLVERR : RESP_OKAY;
        write_bursts++;
      end
      rsp_o.aw_ready <= next_random() % 100 < ready_percent;

      // W, taken once the address is known
      if (req_i.w_valid && rsp_o.w_ready) begin
        if (!write_open || write_data_done) begin
          complain("write data without an open burst");
        end else begin
          if (req_i.w.strb != '1) complain($sformatf("partial write strobe %b", req_i.w.strb));
          if (req_i.w.last != (write_beat == int'(write_burst.len))) begin
            complain($sformatf("WLAST %0d on beat %0d", req_i.w.last, write_beat));
          end
          merged = read_word(write_burst.addr + 64'(8 * write_beat));
          for (int lane = 0; lane < AXI_DATA_W / 8; lane++) begin
            if (req_i.w.strb[lane]) merged[8*lane+:8] = req_i.w.data[8*lane+:8];
          end
          write_word(write_burst.addr + 64'(8 * write_beat), merged);
          if (write_beat < WRITE_BEATS) entry_data[AXI_DATA_W*write_beat+:AXI_DATA_W] = merged;
          write_beat++;
          if (req_i.w.last || write_beat > int'(write_burst.len)) begin
            write_data_done = 1'b1;
            write_wait = int'(next_random() % (latency_max + 1));
            write_addr.push_back(entry_addr);
            write_data.push_back(entry_data);
            write_resp.push_back(entry_resp);
          end
        end
      end
      rsp_o.w_ready <= write_open && !write_data_done && next_random() % 100 < ready_percent;

      // B
      if (write_data_done && !rsp_o.b_valid) begin
        if (write_wait > 0) begin
          write_wait--;
        end else begin
          rsp_o.b_valid <= 1'b1;
          rsp_o.b_id <= write_burst.id;
          rsp_o.b_resp <= entry_resp;
        end
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
