// Reorder buffer testbench: results out of order on every lane port, random backpressure

// The models keep whole records and index their arrays with int.
// verilator lint_off UNUSEDSIGNAL

module tb_ldg_reorder;
  import ldg_pkg::*;

`ifdef TB_SMALL
  localparam ldg_cfg_t CFG = LDG_CFG_FORMAL;
  localparam string Name = "reorder-small";
`elsif TB_ODD
  // Three lanes, so the round-robin pointer has to wrap short of a power of two
  localparam ldg_cfg_t CFG = '{
      num_lanes: 3,
      num_contexts: 4,
      max_antennas: 64,
      max_layers: 16,
      num_bundles: 8,
      bundle_rows: 17,
      rx_queue_depth: 2,
      reorder_depth: 16,
      admission_bound: 160,
      result_fifo_depth: 2
  };
  localparam string Name = "reorder-odd";
`else
  localparam ldg_cfg_t CFG = LDG_CFG_DEFAULT;
  localparam string Name = "reorder";
`endif

  localparam int NumLanes = CFG.num_lanes;
  localparam int Depth = CFG.reorder_depth;
  localparam int RandomCount = 6000;
  localparam int WatchdogCycles = 200000;
  localparam logic [63:0] RandomSeed = 64'h0bde_7a11_3c5e_9001;
  localparam logic [63:0] BurstSeed = 64'h0bde_7a11_3c5e_9002;
  localparam logic [63:0] AbortSeed = 64'h0bde_7a11_3c5e_9003;
  localparam logic [63:0] PairSeed = 64'h0bde_7a11_3c5e_9004;
  localparam logic [63:0] FlightSeed = 64'h0bde_7a11_3c5e_9005;
  localparam int PairCount = 1200;
  localparam int PairWait = 6;

  // The head skips two aborted entries per cycle, so a full buffer drains in Depth / 2 cycles
  // plus the output buffer and the credit register.
  localparam longint DrainLimit = longint'(Depth) / 2 + 8;

  // The RAM's read takes two cycles, so the output buffer holds three words
  localparam int OutDepth = 3;

  logic clk;
  logic rst_n;
  result_t result[NumLanes];
  logic result_valid[NumLanes];
  logic result_ready[NumLanes];
  reorder_meta_t meta;
  logic meta_valid;
  release_t rel;
  logic rel_valid;
  logic rel_ready;
  logic [1:0] credit;
  abort_t abort;
  logic abort_idle;

  ldg_reorder #(
      .CFG(CFG)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .abort_i     (abort),
      .abort_idle_o(abort_idle),
      .res_i       (result),
      .res_valid_i (result_valid),
      .res_ready_o (result_ready),
      .meta_i      (meta),
      .meta_valid_i(meta_valid),
      .rel_o       (rel),
      .rel_valid_o (rel_valid),
      .rel_ready_i (rel_ready),
      .credit_o    (credit)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Handshakes as sampled at the rising edge
  logic hs_rel;
  release_t rel_seen;
  logic hs_res[NumLanes];
  int writes_seen;

  int writes_now;

  always_comb begin
    writes_now = 0;
    for (int l = 0; l < NumLanes; l++) writes_now += int'(result_valid[l] && result_ready[l]);
  end

  logic idle_seen;
  logic rel_valid_seen;

  always_ff @(posedge clk) begin
    idle_seen <= abort_idle;
    rel_valid_seen <= rel_valid;
    hs_rel <= rel_valid && rel_ready;
    rel_seen <= rel;
    writes_seen <= writes_now;
    for (int l = 0; l < NumLanes; l++) hs_res[l] <= result_valid[l] && result_ready[l];
  end

  // Fixed-seed generator
  logic [63:0] rng_state;

  function automatic int unsigned next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[40:9];
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(next_random() % 100) < percent;
  endfunction

  // Model state
  typedef struct {
    int seq;
    int slot;
    int tag;
    bit first_of_job;
    bit last_of_symbol;
    bit last_of_job;
    longint due;
  } entry_t;

  longint cycle;
  int passed;
  int failed;
  int credits;
  int next_seq;
  int next_tag;
  int admitted;
  int released;
  int admit_limit;
  entry_t in_order[$];
  entry_t pending[$];
  entry_t lane_queue[NumLanes][$];
  int admit_percent;
  int rel_stall_percent;
  int valid_gap_percent;
  int max_delay;
  bit pair_mode;
  bit one_lane;
  int pair_stalls;
  int double_write_cycles;
  longint first_release;
  longint last_release;
  int out_full_cycles;

  task automatic fail(input string message);
    failed++;
    if (failed <= 30) $display("%s: cycle %0d: %s", Name, cycle, message);
  endtask

  task automatic check(input bit condition, input string message);
    if (condition) passed++;
    else fail(message);
  endtask

  task automatic clear_models();
    abort = '0;
    meta = '0;
    meta_valid = 1'b0;
    rel_ready = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      result[l] = '0;
      result_valid[l] = 1'b0;
      lane_queue[l].delete();
    end
    credits  = Depth;
    next_seq = 0;
    admitted = 0;
    released = 0;
    in_order.delete();
    pending.delete();
    double_write_cycles = 0;
    pair_stalls = 0;
    first_release = -1;
    last_release = 0;
  endtask

  // Admission: one RE per cycle at most, while credits last
  task automatic admit();
    meta_valid = 1'b0;
    if (admitted >= admit_limit || credits == 0 || abort.active || !chance(admit_percent)) return;
    begin
      entry_t entry;
      entry.seq = next_seq;
      entry.slot = pick(0, 1);
      entry.tag = next_tag;
      entry.first_of_job = chance(5);
      entry.last_of_symbol = chance(10);
      entry.last_of_job = chance(5);
      entry.due = cycle + 2 + longint'(pick(0, max_delay));
      meta_valid = 1'b1;
      meta.seq = SEQ_W'(entry.seq);
      meta.slot = SLOT_W'(entry.slot);
      meta.first_of_job = entry.first_of_job;
      meta.last_of_symbol = entry.last_of_symbol;
      meta.last_of_job = entry.last_of_job;
      in_order.push_back(entry);
      pending.push_back(entry);
      credits--;
      admitted++;
      next_tag++;
      next_seq = (next_seq + 1) % Depth;
    end
  endtask

  // A finished RE joins a random lane's result queue
  task automatic finish();
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (pending[i].due <= cycle) begin
        int lane;
        lane = pick(0, NumLanes - 1);
        lane_queue[one_lane ? 0 : lane].push_back(pending[i]);
        pending.delete(i);
      end
    end
  endtask

  // Results of one bank go out in pairs, to two idle lanes in the same cycle. The oldest due
  // result pairs with the next due one of its bank, and a result that finds no partner within
  // PairWait cycles goes alone, so the release head is never held up for good.
  task automatic finish_pairs();
    int idle[$];
    for (int l = 0; l < NumLanes; l++) if (lane_queue[l].size() == 0) idle.push_back(l);
    while (idle.size() >= 2) begin
      int first;
      int second;
      int lane_a;
      int lane_b;
      int index;
      first  = -1;
      second = -1;
      for (int i = 0; i < pending.size() && second < 0; i++) begin
        if (pending[i].due <= cycle) begin
          if (first < 0) first = i;
          else if (pending[i].seq % 2 == pending[first].seq % 2) second = i;
        end
      end
      if (second < 0) break;
      index  = pick(0, idle.size() - 1);
      lane_a = idle[index];
      idle.delete(index);
      index  = pick(0, idle.size() - 1);
      lane_b = idle[index];
      idle.delete(index);
      lane_queue[lane_a].push_back(pending[first]);
      lane_queue[lane_b].push_back(pending[second]);
      pending.delete(second);
      pending.delete(first);
      if (rel_valid && !rel_ready) pair_stalls++;
    end
    begin
      int i;
      i = 0;
      while (i < pending.size() && idle.size() != 0) begin
        if (pending[i].due + longint'(PairWait) <= cycle) begin
          int index;
          index = pick(0, idle.size() - 1);
          lane_queue[idle[index]].push_back(pending[i]);
          idle.delete(index);
          pending.delete(i);
        end else begin
          i++;
        end
      end
    end
  endtask

  task automatic take_results();
    for (int l = 0; l < NumLanes; l++) begin
      if (hs_res[l]) begin
        void'(lane_queue[l].pop_front());
        result_valid[l] = 1'b0;
      end
    end
  endtask

  task automatic offer_results();
    for (int l = 0; l < NumLanes; l++) begin
      if (!result_valid[l] && lane_queue[l].size() != 0 && !chance(valid_gap_percent)) begin
        entry_t entry;
        entry = lane_queue[l][0];
        result_valid[l] = 1'b1;
        result[l] = '0;
        result[l].seq = SEQ_W'(entry.seq);
        result[l].slot = SLOT_W'(entry.slot);
        result[l].payload[31:0] = entry.tag;
        result[l].payload[PAYLOAD_W-1-:32] = ~entry.tag;
        result[l].payload[PAYLOAD_W/2+:32] = entry.tag * 32'h9e37_79b9;
      end
    end
  endtask

  task automatic observe_release();
    if (hs_rel) begin
      entry_t expected;
      int tag;
      if (first_release < 0) first_release = cycle;
      last_release = cycle;
      if (in_order.size() == 0) begin
        fail("release with nothing admitted");
        return;
      end
      expected = in_order.pop_front();
      tag = int'(rel_seen.payload[31:0]);
      check(tag == expected.tag, $sformatf("released tag %0d, expected %0d", tag, expected.tag));
      check(
          rel_seen.payload[PAYLOAD_W-1-:32] == ~expected.tag &&
            rel_seen.payload[PAYLOAD_W/2+:32] == expected.tag * 32'h9e37_79b9,
          "release payload corrupted");
      check(
          int'(rel_seen.slot) == expected.slot &&
            rel_seen.first_of_job == expected.first_of_job &&
            rel_seen.last_of_symbol == expected.last_of_symbol &&
            rel_seen.last_of_job == expected.last_of_job,
          "release metadata wrong");
      released++;
    end
    credits += int'(credit);
    check(credits <= Depth, "more credits than entries");
    rel_ready = !chance(rel_stall_percent);
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (!rst_n) return;
    if (writes_seen >= 2) double_write_cycles++;
    if (int'(dut.out_cnt_q) == OutDepth) out_full_cycles++;
    observe_release();
    take_results();
    if (pair_mode) finish_pairs();
    else finish();
    offer_results();
    admit();
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    clear_models();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run(input string label, input int count, input int stop_after);
    longint start;
    longint last_progress;
    int last_released;
    admit_limit = count;
    start = cycle;
    last_progress = cycle;
    last_released = 0;
    while (released < count) begin
      step();
      if (released != last_released) begin
        last_released = released;
        last_progress = cycle;
      end
      if (cycle - last_progress > 5000) begin
        fail($sformatf("%s: no release for 5000 cycles, %0d of %0d released", label, released, count
             ));
        break;
      end
      if (stop_after > 0 && released >= stop_after) begin
        $display("%s: %s: reset after %0d releases", Name, label, released);
        return;
      end
    end
    repeat (4) step();
    check(in_order.size() == 0 && credits == Depth, $sformatf(
          "%s: %0d entries left, %0d credits", label, in_order.size(), credits));
    $display("%s: %s: %0d released in %0d cycles, %0d cycles with two writes", Name, label,
             released, cycle - start, double_write_cycles);
  endtask

  // Abort of the slots in mask. The entries of those slots leave the expected release order at
  // once, their results still arrive at the lane ports and must be taken and dropped, and every
  // credit must come back.
  task automatic run_abort(input string label, input logic [NUM_SLOTS-1:0] mask);
    longint start;
    int dropped;
    bit aborted_held;
    bit checked;
    longint idle_cycles;
    entry_t kept[$];
    dropped = 0;
    aborted_held = 1'b0;
    checked = 1'b0;
    foreach (in_order[i]) begin
      if (mask[in_order[i].slot]) begin
        dropped++;
        aborted_held = 1'b1;
      end else begin
        kept.push_back(in_order[i]);
      end
    end
    in_order = kept;
    abort.active = 1'b1;
    abort.slots = mask;
    start = cycle;
    step();
    check(!aborted_held || !idle_seen, $sformatf(
          "%s: idle in the first cycle of the abort with entries of aborted slots", label));
    forever begin
      bit lanes_busy;
      lanes_busy = 1'b0;
      foreach (pending[i]) if (mask[pending[i].slot]) lanes_busy = 1'b1;
      for (int l = 0; l < NumLanes; l++) begin
        foreach (lane_queue[l][i]) if (mask[lane_queue[l][i].slot]) lanes_busy = 1'b1;
      end
      if (idle_seen && !checked) begin
        checked = 1'b1;
        idle_cycles = cycle - start;
        // Entries of a slot that is not aborted hold the head in order, so the limit applies
        // only when every entry was aborted.
        check(kept.size() != 0 || cycle - start <= DrainLimit, $sformatf(
              "%s: drained %0d entries in %0d cycles", label, dropped, cycle - start));
        check(
            credits == Depth - in_order.size(), $sformatf(
            "%s: %0d credits after the drain with %0d entries kept", label, credits, in_order.size()
            ));
      end
      if (idle_seen && !lanes_busy) break;
      if (cycle - start > 4 * longint'(Depth) + 1000) begin
        fail($sformatf("%s: abort never drained", label));
        break;
      end
      step();
    end
    abort = '0;
    $display("%s: %s: %0d entries dropped, %0d kept, idle after %0d cycles", Name, label, dropped,
             kept.size(), idle_cycles);
  endtask

  // Abort with the read pipeline busy. With a full buffer, written out of order, the release
  // either runs freely, so that entries sit in the issue and read stages, or is stalled, so that
  // the output buffer is full. The slot of the entry deepest in the pipeline is aborted.
  task automatic run_flight_abort(input string label, input bit stalled);
    int wait_cycles;
    logic [NUM_SLOTS-1:0] mask;
    rng_state = FlightSeed;
    admit_percent = 100;
    rel_stall_percent = 100;
    valid_gap_percent = 0;
    max_delay = 40;
    apply_reset();
    admit_limit = Depth;
    repeat (Depth + 120) step();
    rel_stall_percent = stalled ? 100 : 0;
    wait_cycles = 0;
    while (wait_cycles < 100 && !(stalled ? int'(dut.out_cnt_q) == OutDepth :
                                  dut.issue_valid_q && dut.read_valid_q)) begin
      step();
      wait_cycles++;
    end
    check(wait_cycles < 100, $sformatf("%s: read pipeline never reached its state", label));
    mask = '0;
    if (stalled) mask[rel.slot] = 1'b1;
    else mask[dut.read_side_q.slot] = 1'b1;
    $display("%s: %s: %0d in the output buffer, issue stage %0d, read stage %0d", Name, label,
             dut.out_cnt_q, dut.issue_valid_q, dut.read_valid_q);
    rel_stall_percent = 30;
    run_abort(label, mask);
    admitted = in_order.size();
    released = 0;
    run({"after the ", label}, in_order.size() + RandomCount / 8, 0);
  endtask

  initial begin
    cycle = 0;
    passed = 0;
    failed = 0;
    out_full_cycles = 0;
    next_tag = 0;
    pair_mode = 1'b0;
    one_lane = 1'b0;
    rst_n = 1'b0;
    clear_models();

    // Random order, delays and backpressure
    rng_state = RandomSeed;
    admit_percent = 70;
    rel_stall_percent = 30;
    valid_gap_percent = 20;
    max_delay = 300;
    apply_reset();
    run("random", RandomCount, 0);

    // Reset with entries in flight, then traffic again
    admit_percent = 90;
    apply_reset();
    run("before reset", RandomCount, 700);
    apply_reset();
    run("after reset", RandomCount / 2, 0);

    // Full buffer written out of order, then released with no backpressure
    rng_state = BurstSeed;
    admit_percent = 100;
    rel_stall_percent = 100;
    valid_gap_percent = 0;
    max_delay = 40;
    apply_reset();
    admit_limit = Depth;
    repeat (Depth + 120) step();
    check(double_write_cycles > 0, "never two writes in one cycle");
    rel_stall_percent = 0;
    run("full buffer", Depth, 0);
    check(last_release - first_release + 1 == longint'(Depth), $sformatf(
          "full buffer took %0d cycles to release, not one per cycle",
          last_release - first_release + 1));

    // Abort with the buffer full: results partly written, the output buffer full, both slots
    // mixed. Slot 1 is aborted and slot 0 must come out untouched and in order.
    rng_state = AbortSeed;
    admit_percent = 100;
    rel_stall_percent = 100;
    valid_gap_percent = 10;
    max_delay = 2 * Depth;
    apply_reset();
    admit_limit = Depth;
    repeat (Depth + Depth / 2) step();
    check(credits == 0, "abort case: buffer not full before the abort");
    rel_stall_percent = 30;
    run_abort("abort of slot 1, buffer full", 2'b10);
    admitted = in_order.size();
    released = 0;
    run("after the abort", in_order.size() + RandomCount / 4, 0);

    // Abort of both slots in traffic with backpressure, then the next jobs without a reset
    admit_percent = 80;
    rel_stall_percent = 50;
    max_delay = 200;
    admitted = 0;
    released = 0;
    admit_limit = RandomCount;
    repeat (Depth * 3) step();
    run_abort("abort of both slots", 2'b11);
    check(in_order.size() == 0 && credits == Depth, "abort of both slots: entries or credits left");
    admitted = 0;
    released = 0;
    run("after the second abort", RandomCount / 4, 0);

    // Two lanes finish into one bank in the same cycle while the release is stalled in about
    // 80% of the cycles
    rng_state = PairSeed;
    admit_percent = 100;
    rel_stall_percent = 80;
    valid_gap_percent = 0;
    max_delay = 4;
    pair_mode = 1'b1;
    apply_reset();
    run("same-bank pairs", PairCount, 0);
    check(pair_stalls > 0, "same-bank pairs: no pair met a stalled release");
    $display("%s: same-bank pairs: %0d pairs offered while the release was stalled", Name,
             pair_stalls);
    pair_mode = 1'b0;

    // Every result from lane 0, so that each bank's pointer stands past it when its next
    // result comes and the search has to wrap round to it
    admit_percent = 100;
    rel_stall_percent = 20;
    valid_gap_percent = 0;
    max_delay = 20;
    one_lane = 1'b1;
    apply_reset();
    run("one lane", RandomCount / 8, 0);
    one_lane = 1'b0;

    // Aborts that meet reads in flight and a full output buffer
    run_flight_abort("abort with reads in flight", 1'b0);
    run_flight_abort("abort with the output buffer full", 1'b1);
    check(out_full_cycles > 0, "output buffer never full under backpressure");
    $display("%s: output buffer full in %0d cycles", Name, out_full_cycles);

    $display("%s: %0d passed, %0d failed", Name, passed, failed);
    if (failed == 0 && passed > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%s: test failed", Name);
    end
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("%s: watchdog expired after %0d cycles", Name, WatchdogCycles);
    $display("FAIL");
    $fatal(1, "%s: watchdog", Name);
  end

endmodule
