// Inner-product unit of the lane, shared by the three arithmetic pass kinds.
// Operand muxes pick (h, x) per cycle: (h_u, h_u) for preprocessing, (h_u, r or t) for an
// iteration and (t >> 5, t) for the downlink norm. Each antenna forms conj(h) x with four real
// multipliers and drops PROD_DROP bits, and a balanced tree adds the terms, two levels per stage.
// A build with fewer antennas keeps the six levels and their registers, and a level that is
// left with one term passes it on. The pass kind arrives one stage ahead of its operands, so the
// operand selects are registered with one copy per GROUP_SIZE antennas.
module ldg_lane_dot
  import ldg_pkg::*;
#(
    parameter ldg_cfg_t CFG = LDG_CFG_DEFAULT,
    parameter int unsigned GROUP_SIZE = 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             valid_i,
    input  pass_e                            kind_i,
    input  cplx_t     [CFG.max_antennas-1:0] column_i,
    input  cplx_res_t [CFG.max_antennas-1:0] vector_i,
    output logic                             valid_o,
    output tree_t                            sum_i_o,
    output tree_t                            sum_q_o
);

  localparam int unsigned NumAnt = CFG.max_antennas;
  localparam int unsigned Groups = (NumAnt + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned NormDrop = 5;  // t_hi = floor_shift(t, 5)
  localparam int unsigned ProdW = SAMPLE_W + RES_W;
  localparam int unsigned TermW = ProdW + 1 - PROD_DROP;
  localparam int unsigned Latency = 7;

  localparam int unsigned Levels = 6;

  // Terms left after a number of tree levels
  function automatic int unsigned level_terms(int unsigned levels);
    int unsigned terms = NumAnt;
    for (int unsigned level = 0; level < levels; level++) begin
      terms = (terms + 1) / 2;
    end
    return terms;
  endfunction

  if (!(NumAnt inside {4, 8, 16, 32, 64})) begin : gen_antenna_check
    $error("ldg_lane_dot: max_antennas must be 4, 8, 16, 32 or 64");
  end

  if (GROUP_SIZE < 1) begin : gen_group_check
    $error("ldg_lane_dot: GROUP_SIZE must be at least 1");
  end

  typedef logic signed [TermW-1:0] term_t;

  // Operand selects, one copy per antenna group
  logic [Groups-1:0] square_copy_q;
  logic [Groups-1:0] norm_copy_q;

  for (genvar g = 0; g < Groups; g++) begin : gen_select_copy
    always_ff @(posedge clk_i) begin
      square_copy_q[g] <= kind_i == PASS_PRE;
      norm_copy_q[g]   <= kind_i == PASS_NORM;
    end
  end

  // Operand select
  cplx_t     [NumAnt-1:0] op_h;
  cplx_res_t [NumAnt-1:0] op_x;

  for (genvar a = 0; a < NumAnt; a++) begin : gen_operand
    cplx_t     norm_h;
    cplx_res_t square_x;

    assign norm_h.i   = SAMPLE_W'(vector_i[a].i >>> NormDrop);
    assign norm_h.q   = SAMPLE_W'(vector_i[a].q >>> NormDrop);
    assign square_x.i = RES_W'(column_i[a].i);
    assign square_x.q = RES_W'(column_i[a].q);
    assign op_h[a]    = norm_copy_q[a/GROUP_SIZE] ? norm_h : column_i[a];
    assign op_x[a]    = square_copy_q[a/GROUP_SIZE] ? square_x : vector_i[a];
  end

  cplx_t     [NumAnt-1:0] op_h_q;
  cplx_res_t [NumAnt-1:0] op_x_q;

  always_ff @(posedge clk_i) begin
    op_h_q <= op_h;
    op_x_q <= op_x;
  end

  // Complex products, conj(h) x with PROD_DROP bits dropped
  term_t [NumAnt-1:0] term_i_q;
  term_t [NumAnt-1:0] term_q_q;

  for (genvar a = 0; a < NumAnt; a++) begin : gen_antenna
    ldg_cmul #(
        .A_W  (SAMPLE_W),
        .B_W  (RES_W),
        .CONJ (1'b1),
        .DROP (PROD_DROP),
        .ROUND(1'b0),
        .OUT_W(TermW)
    ) u_cmul (
        .clk_i  (clk_i),
        .a_i_i  (op_h_q[a].i),
        .a_q_i  (op_h_q[a].q),
        .b_i_i  (op_x_q[a].i),
        .b_q_i  (op_x_q[a].q),
        .out_i_o(term_i_q[a]),
        .out_q_o(term_q_q[a])
    );
  end

  // Adder tree, registered after every second level
  for (genvar l = 0; l <= Levels; l++) begin : gen_level
    localparam int unsigned Terms = level_terms(l);

    tree_t [Terms-1:0] sum_i;
    tree_t [Terms-1:0] sum_q;

    if (l == 0) begin : gen_products
      for (genvar k = 0; k < Terms; k++) begin : gen_term
        assign sum_i[k] = tree_t'(term_i_q[k]);
        assign sum_q[k] = tree_t'(term_q_q[k]);
      end
    end else begin : gen_adders
      localparam int unsigned Inputs = level_terms(l - 1);

      tree_t [Terms-1:0] node_i;
      tree_t [Terms-1:0] node_q;

      for (genvar k = 0; k < Terms; k++) begin : gen_node
        if (2 * k + 1 < Inputs) begin : gen_add
          assign node_i[k] = gen_level[l-1].sum_i[2*k] + gen_level[l-1].sum_i[2*k+1];
          assign node_q[k] = gen_level[l-1].sum_q[2*k] + gen_level[l-1].sum_q[2*k+1];
        end else begin : gen_pass
          assign node_i[k] = gen_level[l-1].sum_i[2*k];
          assign node_q[k] = gen_level[l-1].sum_q[2*k];
        end
      end

      if (l % 2 == 0) begin : gen_register
        always_ff @(posedge clk_i) begin
          sum_i <= node_i;
          sum_q <= node_q;
        end
      end else begin : gen_wire
        assign sum_i = node_i;
        assign sum_q = node_q;
      end
    end
  end

  assign sum_i_o = gen_level[Levels].sum_i[0];
  assign sum_q_o = gen_level[Levels].sum_q[0];

  // Valid pipeline
  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i))
  else $error("ldg_lane_dot: valid_i unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {sum_i_o, sum_q_o}
  ))
  else $error("ldg_lane_dot: unknown tree result");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      square_copy_q == {Groups{square_copy_q[0]}} && norm_copy_q == {Groups{norm_copy_q[0]}})
  else $error("ldg_lane_dot: copies of an operand select disagree");
`endif

endmodule
