// AXI4 memory with random latency, subordinate ordering rules, error injection and protocol checks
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
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned READ_BEATS = DESC_BYTES / 8;
  localparam int unsigned WRITE_BEATS = RECORD_BYTES / 8;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam logic [3:0] READ_CACHE = 4'b0011;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned MAX_BURST_BEATS = 256;

  // AWREADY rules
  localparam int AW_FREE = 0;
  localparam int AW_AFTER_WVALID = 1;
  localparam int AW_AFTER_WLAST = 2;
  localparam int AW_RANDOM = 3;

  // Channels with a withheld ready or valid
  localparam int CH_AR = 0;
  localparam int CH_R = 1;
  localparam int CH_AW = 2;
  localparam int CH_W = 3;
  localparam int CH_B = 4;
  localparam int NUM_CHANNELS = 5;

  logic [AXI_DATA_W-1:0] memory[logic [AXI_ADDR_W-1:0]];

  // Settings
  int unsigned latency_max = 4;
  int unsigned ar_gap = 30;
  int unsigned r_gap = 30;
  int unsigned aw_gap = 30;
  int unsigned w_gap = 30;
  int unsigned b_gap = 0;
  int unsigned gap_length = 1;
  int aw_rule = AW_FREE;
  bit w_ahead = 1'b0;
  bit decerr = 1'b0;
  logic [AXI_ADDR_W-1:0] read_error_addr = '1;
  int read_error_beat = -1;
  int write_error_burst = -1;

  // Logs and findings
  logic [AXI_ADDR_W-1:0] write_addr[$];
  logic [WRITE_BEATS*AXI_DATA_W-1:0] write_data[$];
  logic [1:0] write_resp[$];
  logic [AXI_ADDR_W-1:0] reads[$];
  int write_bursts;
  int early_write_beats;
  int late_addresses;
  int protocol_errors = 0;
  string protocol_messages[$];

  int unsigned state = 32'h2468_ace1;
  int unsigned hold[NUM_CHANNELS];

  initial begin
    write_bursts = 0;
    early_write_beats = 0;
    late_addresses = 0;
  end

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

  // Channel state changes in order within one edge, and only some fields of a burst are read.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  // A channel withheld once stays withheld for up to gap_length cycles. A gap of zero draws
  // nothing, so that the B channel and unused knobs leave the random sequence of older cases alone.
  function automatic bit withheld(int channel, int unsigned percent);
    if (hold[channel] > 0) begin
      hold[channel]--;
      return 1'b1;
    end
    if (percent == 0) return 1'b0;
    if (next_random() % 100 < 100 - percent) return 1'b0;
    if (gap_length > 1) hold[channel] = next_random() % gap_length;
    return 1'b1;
  endfunction

  function automatic logic [1:0] error_resp();
    return decerr ? RESP_DECERR : RESP_SLVERR;
  endfunction

  function automatic void write_word(logic [AXI_ADDR_W-1:0] addr, logic [AXI_DATA_W-1:0] data);
    memory[addr>>3] = data;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_word(logic [AXI_ADDR_W-1:0] addr);
    if (memory.exists(addr >> 3)) return memory[addr>>3];
    return '0;
  endfunction

  // Findings are printed as they happen as well, because a design assertion or the watchdog may
  // end the run before the testbench reports them
  function automatic void complain(string message);
    protocol_errors++;
    protocol_messages.push_back(message);
    $display("AXI4 protocol [%0t]: %s", $time, message);
  endfunction

  function automatic bit crosses_page(axi_ax_t burst);
    int unsigned first;
    int unsigned bytes;
    first = int'(burst.addr[11:0]);
    bytes = (int'(burst.len) + 1) << burst.size;
    return first + bytes > PAGE_BYTES;
  endfunction

  // Read channel state
  bit read_open;
  axi_ax_t read_burst;
  int read_beat;
  int read_wait;

  // Write burst state. W beats are kept until both the address and WLAST have been taken, because
  // a subordinate that takes data first does not know where it goes.
  bit aw_offered;
  bit write_open;
  bit write_data_done;
  bit wvalid_seen;
  bit rule_chosen;
  int burst_rule;
  axi_ax_t write_burst;
  int write_wait;
  logic [AXI_DATA_W-1:0] beat_data[$];
  logic [AXI_DATA_W/8-1:0] beat_strb[$];
  bit beat_last[$];
  logic [1:0] entry_resp;

  // Manager channels held without a handshake at the last edge
  bit ar_held;
  bit aw_held;
  bit w_held;
  axi_ax_t ar_before;
  axi_ax_t aw_before;
  axi_w_t w_before;

  function automatic bit takes_w_ahead();
    return w_ahead || burst_rule == AW_AFTER_WLAST;
  endfunction

  function automatic bit aw_allowed();
    case (burst_rule)
      AW_AFTER_WVALID: return wvalid_seen;
      AW_AFTER_WLAST: return write_data_done && !write_open;
      default: return 1'b1;
    endcase
  endfunction

  // Both halves of a burst are in: store the data, check the beat count and schedule B
  function automatic void finish_write();
    logic [AXI_DATA_W-1:0] merged;
    logic [AXI_ADDR_W-1:0] addr;
    logic [WRITE_BEATS*AXI_DATA_W-1:0] entry_data;
    entry_data = '0;
    if (beat_data.size() != int'(write_burst.len) + 1) begin
      complain($sformatf(
               "write burst at %h of %0d beats carried %0d",
               write_burst.addr,
               int'(write_burst.len) + 1,
               beat_data.size()
               ));
    end
    foreach (beat_data[beat]) begin
      if (beat_last[beat] != (beat == int'(write_burst.len))) begin
        complain($sformatf("WLAST %0d on beat %0d", beat_last[beat], beat));
      end
      addr   = write_burst.addr + 64'(8 * beat);
      merged = read_word(addr);
      for (int lane = 0; lane < AXI_DATA_W / 8; lane++) begin
        if (beat_strb[beat][lane]) merged[8*lane+:8] = beat_data[beat][8*lane+:8];
      end
      write_word(addr, merged);
      if (beat < WRITE_BEATS) entry_data[AXI_DATA_W*beat+:AXI_DATA_W] = merged;
    end
    write_wait = int'(next_random() % (latency_max + 1));
    write_addr.push_back(write_burst.addr);
    write_data.push_back(entry_data);
    write_resp.push_back(entry_resp);
  endfunction

  function automatic void clear_write();
    aw_offered = 1'b0;
    write_open = 1'b0;
    write_data_done = 1'b0;
    wvalid_seen = 1'b0;
    rule_chosen = 1'b0;
    beat_data.delete();
    beat_strb.delete();
    beat_last.delete();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      read_open = 1'b0;
      clear_write();
      ar_held = 1'b0;
      aw_held = 1'b0;
      w_held  = 1'b0;
      foreach (hold[channel]) hold[channel] = 0;
    end else begin
      // Manager holds VALID and the payload until the handshake
      if (ar_held && !(req_i.ar_valid && req_i.ar == ar_before)) begin
        complain("AR withdrawn or changed before ARREADY");
      end
      if (aw_held && !(req_i.aw_valid && req_i.aw == aw_before)) begin
        complain("AW withdrawn or changed before AWREADY");
      end
      if (w_held && !(req_i.w_valid && req_i.w == w_before)) begin
        complain("W withdrawn or changed before WREADY");
      end
      ar_held = req_i.ar_valid && !rsp_o.ar_ready;
      aw_held = req_i.aw_valid && !rsp_o.aw_ready;
      w_held = req_i.w_valid && !rsp_o.w_ready;
      ar_before = req_i.ar;
      aw_before = req_i.aw;
      w_before = req_i.w;

      // R handshake
      if (rsp_o.r_valid && req_i.r_ready) begin
        rsp_o.r_valid <= 1'b0;
        if (rsp_o.r_last) read_open = 1'b0;
        else read_beat++;
      end

      // AR
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        if (read_open) complain("second read burst while one is outstanding");
        if (req_i.ar.len != 8'(READ_BEATS - 1) || req_i.ar.size != SIZE_8_BYTES ||
            req_i.ar.burst != BURST_INCR || req_i.ar.id != '0 || req_i.ar.cache != READ_CACHE ||
            req_i.ar.addr[5:0] != '0) begin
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
        if (crosses_page(req_i.ar))
          complain($sformatf("read burst at %h crosses 4 KB", req_i.ar.addr));
        read_open  = 1'b1;
        read_burst = req_i.ar;
        read_beat  = 0;
        read_wait  = int'(next_random() % (latency_max + 1));
        reads.push_back(req_i.ar.addr);
      end
      rsp_o.ar_ready <= !withheld(CH_AR, ar_gap);

      // R beats
      if (read_open && (!rsp_o.r_valid || req_i.r_ready)) begin
        if (read_wait > 0) begin
          read_wait--;
        end else if (!withheld(CH_R, r_gap)) begin
          rsp_o.r_valid <= 1'b1;
          rsp_o.r_id <= read_burst.id;
          rsp_o.r_data <= read_word(read_burst.addr + 64'(8 * read_beat));
          rsp_o.r_last <= read_beat == int'(read_burst.len);
          rsp_o.r_resp <= (read_burst.addr == read_error_addr &&
                           (read_error_beat < 0 || read_beat == read_error_beat)) ?
              error_resp() : RESP_OKAY;
        end
      end

      // B handshake
      if (rsp_o.b_valid && req_i.b_ready) begin
        rsp_o.b_valid <= 1'b0;
        clear_write();
      end

      // AWREADY rule of the next burst
      if (!rule_chosen) begin
        burst_rule  = (aw_rule == AW_RANDOM) ? int'(next_random() % 3) : aw_rule;
        rule_chosen = 1'b1;
      end

      // The first W beat is offered with the address
      if (req_i.aw_valid && !aw_offered) begin
        if (!req_i.w_valid && beat_data.size() == 0) complain("AWVALID without the first W beat");
        aw_offered = 1'b1;
      end
      if (req_i.w_valid && !aw_offered) complain("WVALID before AWVALID");
      if (req_i.w_valid) wvalid_seen = 1'b1;

      // AW
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        if (write_open) complain("second write burst while one is outstanding");
        if (req_i.aw.len != 8'(WRITE_BEATS - 1) || req_i.aw.size != SIZE_8_BYTES ||
            req_i.aw.burst != BURST_INCR || req_i.aw.id != '0 || req_i.aw.addr[6:0] != '0) begin
          complain($sformatf(
                   "record write burst addr %h len %0d size %0d burst %0d id %0d",
                   req_i.aw.addr,
                   req_i.aw.len,
                   req_i.aw.size,
                   req_i.aw.burst,
                   req_i.aw.id
                   ));
        end
        if (crosses_page(req_i.aw))
          complain($sformatf("write burst at %h crosses 4 KB", req_i.aw.addr));
        write_open  = 1'b1;
        write_burst = req_i.aw;
        entry_resp  = (write_bursts == write_error_burst) ? error_resp() : RESP_OKAY;
        write_bursts++;
        if (write_data_done) begin
          late_addresses++;
          finish_write();
        end
      end
      rsp_o.aw_ready <= !withheld(CH_AW, aw_gap) && aw_allowed();

      // W, taken once the address is known or ahead of it
      if (req_i.w_valid && rsp_o.w_ready) begin
        if (write_data_done) begin
          complain("write data without an open burst");
        end else begin
          if (!write_open) begin
            if (!takes_w_ahead()) complain("W beat taken ahead of its address");
            early_write_beats++;
          end
          if (req_i.w.strb != '1) complain($sformatf("partial write strobe %b", req_i.w.strb));
          beat_data.push_back(req_i.w.data);
          beat_strb.push_back(req_i.w.strb);
          beat_last.push_back(req_i.w.last);
          if (req_i.w.last || (write_open && beat_data.size() > int'(write_burst.len)) ||
              beat_data.size() == MAX_BURST_BEATS) begin
            write_data_done = 1'b1;
            if (write_open) finish_write();
          end
        end
      end
      if ((write_open || takes_w_ahead()) && !write_data_done) begin
        rsp_o.w_ready <= !withheld(CH_W, w_gap);
      end else begin
        rsp_o.w_ready <= 1'b0;
      end

      // B
      if (write_open && write_data_done && !rsp_o.b_valid) begin
        if (write_wait > 0) begin
          write_wait--;
        end else if (!withheld(CH_B, b_gap)) begin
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
