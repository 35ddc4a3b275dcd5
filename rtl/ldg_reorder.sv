// Reorder buffer. Results sit by sequence number in two banks chosen by the low bit, each a
// one-read one-write RAM with its own write port, so two lanes can write per cycle and lanes
// that want the same bank are served round robin. The reader releases the head entry once it is
// written, through a two-entry output buffer, and returns one credit per release.
module ldg_reorder
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    input  result_t res_i      [CFG.num_lanes],
    input  logic    res_valid_i[CFG.num_lanes],
    output logic    res_ready_o[CFG.num_lanes],

    input reorder_meta_t meta_i,
    input logic          meta_valid_i,

    output release_t rel_o,
    output logic     rel_valid_o,
    input  logic     rel_ready_i,

    output logic credit_o
);

  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned LaneIdxW = (NumLanes > 1) ? $clog2(NumLanes) : 1;
  localparam int unsigned Depth = CFG.reorder_depth;
  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = Depth / NumBanks;
  localparam int unsigned BankIdxW = IdxW - 1;
  localparam int unsigned OutDepth = 2;

  if (Depth < 4 || 2 ** IdxW != Depth || IdxW > SEQ_W) begin : gen_depth_check
    $error("ldg_reorder: depth must be a power of two from 4 up to 2^SEQ_W");
  end

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic first_of_job;
    logic last_of_symbol;
    logic last_of_job;
  } side_t;

  // Metadata written at admission
  side_t side_q[Depth];
  logic [Depth-1:0] admitted_q;
  logic [Depth-1:0] written_q;

  // Write ports, one per bank
  logic [NumLanes-1:0] bank_req[NumBanks];
  logic [NumLanes-1:0] bank_grant[NumBanks];
  logic [LaneIdxW-1:0] bank_rr_q[NumBanks];
  logic bank_we[NumBanks];
  logic [BankIdxW-1:0] bank_waddr[NumBanks];
  logic [PAYLOAD_W-1:0] bank_wdata[NumBanks];
  logic [IdxW-1:0] bank_seq[NumBanks];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        bank_req[b][l] = res_valid_i[l] && res_i[l].seq[0] == 1'(b);
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic found;
    logic [LaneIdxW-1:0] winner;

    // Round robin from the lane after the last winner
    always_comb begin
      found = 1'b0;
      winner = '0;
      bank_grant[b] = '0;
      for (int unsigned step = 0; step < NumLanes; step++) begin
        int unsigned lane;
        lane = 32'(bank_rr_q[b]) + step;
        if (lane >= NumLanes) lane -= NumLanes;
        if (!found && bank_req[b][lane]) begin
          found  = 1'b1;
          winner = LaneIdxW'(lane);
        end
      end
      if (found) bank_grant[b][winner] = 1'b1;
      bank_we[b] = found;
      bank_seq[b] = res_i[winner].seq[IdxW-1:0];
      bank_waddr[b] = bank_seq[b][IdxW-1:1];
      bank_wdata[b] = res_i[winner].payload;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_rr_q[b] <= '0;
      end else if (found) begin
        bank_rr_q[b] <= (32'(winner) == NumLanes - 1) ? '0 : winner + LaneIdxW'(1);
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      res_ready_o[l] = bank_grant[0][l] || bank_grant[1][l];
    end
  end

  // Read side
  logic [IdxW-1:0] head_q;
  logic read_valid_q;
  side_t read_side_q;
  logic read_bank_q;
  logic [PAYLOAD_W-1:0] bank_rdata[NumBanks];

  release_t out_q[OutDepth];
  logic out_rd_q;
  logic out_wr_q;
  logic [1:0] out_cnt_q;
  logic rel_fire;
  logic read_issue;

  assign rel_fire = rel_valid_o && rel_ready_i;
  assign read_issue = written_q[head_q] &&
      (32'(out_cnt_q) + 32'(read_valid_q) < OutDepth + 32'(rel_fire));

  for (genvar b = 0; b < NumBanks; b++) begin : gen_ram
    ldg_ram_1r1w #(
        .WIDTH(PAYLOAD_W),
        .DEPTH(BankDepth)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (read_issue && head_q[0] == 1'(b)),
        .rd_addr_i(head_q[IdxW-1:1]),
        .rd_data_o(bank_rdata[b]),
        .wr_en_i  (bank_we[b]),
        .wr_addr_i(bank_waddr[b]),
        .wr_data_i(bank_wdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admitted_q <= '0;
      written_q <= '0;
      head_q <= '0;
      read_valid_q <= 1'b0;
      read_side_q <= '0;
      read_bank_q <= 1'b0;
    end else begin
      if (meta_valid_i) begin
        admitted_q[meta_i.seq[IdxW-1:0]] <= 1'b1;
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (bank_we[b]) written_q[bank_seq[b]] <= 1'b1;
      end
      read_valid_q <= read_issue;
      if (read_issue) begin
        written_q[head_q] <= 1'b0;
        admitted_q[head_q] <= 1'b0;
        read_side_q <= side_q[head_q];
        read_bank_q <= head_q[0];
        head_q <= head_q + IdxW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (meta_valid_i) begin
      side_q[meta_i.seq[IdxW-1:0]] <= '{
          slot: meta_i.slot,
          first_of_job: meta_i.first_of_job,
          last_of_symbol: meta_i.last_of_symbol,
          last_of_job: meta_i.last_of_job
      };
    end
  end

  // Output buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_rd_q  <= 1'b0;
      out_wr_q  <= 1'b0;
      out_cnt_q <= '0;
      credit_o  <= 1'b0;
    end else begin
      out_cnt_q <= out_cnt_q + 2'(read_valid_q) - 2'(rel_fire);
      if (read_valid_q) out_wr_q <= !out_wr_q;
      if (rel_fire) out_rd_q <= !out_rd_q;
      credit_o <= rel_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      out_q[out_wr_q] <= '{
          slot: read_side_q.slot,
          last_of_symbol: read_side_q.last_of_symbol,
          last_of_job: read_side_q.last_of_job,
          first_of_job: read_side_q.first_of_job,
          payload: bank_rdata[read_bank_q]
      };
    end
  end

  assign rel_o = out_q[out_rd_q];
  assign rel_valid_o = out_cnt_q != '0;

`ifndef SYNTHESIS
  // Assertions
  logic [NumLanes-1:0] write_unexpected;
  logic [NumLanes-1:0] slot_mismatch;
  logic [NumLanes-1:0] unstable;
  logic [NumLanes-1:0] valid_q;
  result_t res_q[NumLanes];
  logic [NumLanes-1:0] ready_q;
  longint unsigned admitted_cnt_q;
  longint unsigned released_cnt_q;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic [IdxW-1:0] seq;
      seq = res_i[l].seq[IdxW-1:0];
      write_unexpected[l] = res_valid_i[l] && res_ready_o[l] &&
          (written_q[seq] || !admitted_q[seq]);
      slot_mismatch[l] = res_valid_i[l] && res_ready_o[l] && admitted_q[seq] &&
          side_q[seq].slot != res_i[l].slot;
      unstable[l] = valid_q[l] && !ready_q[l] && (!res_valid_i[l] || res_i[l] != res_q[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= '0;
      admitted_cnt_q <= 0;
      released_cnt_q <= 0;
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        valid_q[l] <= res_valid_i[l];
        ready_q[l] <= res_ready_o[l];
        res_q[l]   <= res_i[l];
      end
      admitted_cnt_q <= admitted_cnt_q + longint'(meta_valid_i);
      released_cnt_q <= released_cnt_q + longint'(rel_fire);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) write_unexpected == '0)
  else $error("ldg_reorder: result for a sequence number not admitted or already written");

  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_mismatch == '0)
  else $error("ldg_reorder: result slot differs from its admission");

  assert property (@(posedge clk_i) disable iff (!rst_ni) unstable == '0)
  else $error("ldg_reorder: lane result changed or withdrawn before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      meta_valid_i |-> !admitted_q[meta_i.seq[IdxW-1:0]])
  else $error("ldg_reorder: sequence number admitted again while its entry is in use");

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_we[b] |-> bank_seq[b][0] == 1'(b))
    else $error("ldg_reorder: bank %0d written with the other bank's sequence number", b);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(out_cnt_q) <= OutDepth)
  else $error("ldg_reorder: output buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(
      rel_o
  ))
  else $error("ldg_reorder: release changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) released_cnt_q <= admitted_cnt_q)
  else $error("ldg_reorder: more releases than admissions");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admitted_cnt_q - released_cnt_q <= longint'(Depth))
  else $error("ldg_reorder: more entries in use than the depth");
`endif

endmodule
