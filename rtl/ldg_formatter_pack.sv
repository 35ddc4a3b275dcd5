// Compaction of an RE's output units towards unit 0. Every kept unit moves down by its own
// shift, which never decreases along the vector, so a logarithmic shifter that takes the
// shift bits from the least significant one up moves the units without collisions.
// Two register stages, half of the shifter levels in each.
module ldg_formatter_pack #(
    parameter  int unsigned UNITS   = 64,
    parameter  int unsigned UNIT_W  = 16,
    parameter  type         meta_t  = logic,
    localparam int unsigned SHIFT_W = $clog2(UNITS)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           in_valid_i,
    input  meta_t                          in_meta_i,
    input  logic  [UNITS-1:0][ UNIT_W-1:0] in_unit_i,
    input  logic  [UNITS-1:0]              in_keep_i,
    input  logic  [UNITS-1:0][SHIFT_W-1:0] in_shift_i,
    output logic                           out_valid_o,
    output meta_t                          out_meta_o,
    output logic  [UNITS-1:0][ UNIT_W-1:0] out_unit_o
);

  localparam int unsigned SPLIT = SHIFT_W / 2;

  typedef struct packed {
    logic keep;
    logic [SHIFT_W-1:0] shift;
    logic [UNIT_W-1:0] data;
  } unit_t;

  typedef unit_t [UNITS-1:0] units_t;

  // One shifter level: a unit with this shift bit set moves down by 2^level
  function automatic units_t compact_level(units_t vector, int unsigned level);
    units_t moved;
    int unsigned step;
    step = 1 << level;
    for (int unsigned p = 0; p < UNITS; p++) begin
      moved[p] = (vector[p].keep && !vector[p].shift[level]) ? vector[p] : '0;
      if (p + step < UNITS) begin
        if (vector[p+step].keep && vector[p+step].shift[level]) begin
          moved[p] = moved[p] | vector[p+step];
        end
      end
    end
    return moved;
  endfunction

  // Low levels
  units_t entry;
  units_t low_moved;
  units_t low_q;
  units_t high_moved;
  logic   low_valid_q;
  meta_t  low_meta_q;

  always_comb begin
    for (int unsigned p = 0; p < UNITS; p++) begin
      entry[p].keep  = in_keep_i[p];
      entry[p].shift = in_shift_i[p];
      entry[p].data  = in_unit_i[p];
    end
    low_moved = entry;
    for (int unsigned level = 0; level < SPLIT; level++) begin
      low_moved = compact_level(low_moved, level);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      low_valid_q <= in_valid_i;
      out_valid_o <= low_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    low_q      <= low_moved;
    low_meta_q <= in_meta_i;
    out_meta_o <= low_meta_q;
    for (int unsigned p = 0; p < UNITS; p++) begin
      out_unit_o[p] <= high_moved[p].data;
    end
  end

  // High levels
  always_comb begin
    high_moved = low_q;
    for (int unsigned level = SPLIT; level < SHIFT_W; level++) begin
      high_moved = compact_level(high_moved, level);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  for (genvar p = 1; p < UNITS; p++) begin : gen_order_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     in_valid_i && in_keep_i[p-1] && in_keep_i[p] |->
                     in_shift_i[p-1] <= in_shift_i[p])
    else $error("ldg_formatter_pack: shift decreases along the vector");
  end
`endif

endmodule
