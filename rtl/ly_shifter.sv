// Cyclic lane rotation for any size from 2 to LANES, in three register stages.
// Lane i of the output takes input lane (i + shift) mod size. We build it from
// two plain barrel shifts, one down by shift and one up by size - shift, that
// never overlap once the lanes at and above size are masked, and OR them. The
// levels are split over the stages by FIRST_LEVELS and LAST_LEVELS, so that a
// stage that starts at a RAM or ends at one can be left light. The output is
// registered, or left as the third stage's logic when OUTPUT_REG is 0.
module ly_shifter
  import ly_pkg::*;
#(
    parameter int unsigned WIDTH = APP_W,
    parameter int FIRST_LEVELS = 3,
    parameter int LAST_LEVELS = 3,
    parameter bit OUTPUT_REG = 1'b1
) (
    input logic clk,
    input logic [LANES-1:0][WIDTH-1:0] in_data,
    input logic [LANES-1:0] lane_mask,
    input logic [ZC_W-1:0] down,
    input logic [ZC_W-1:0] up,
    output logic [LANES-1:0][WIDTH-1:0] out_data
);

  localparam int unsigned LEVELS = ZC_W;
  localparam int MIDDLE_END = int'(LEVELS) - LAST_LEVELS;

  typedef logic [LANES-1:0][WIDTH-1:0] word_t;

  function automatic word_t move_down(input word_t value, input int unsigned lanes);
    word_t result;
    for (int i = 0; i < LANES; i++) result[i] = (i + lanes < LANES) ? value[i+lanes] : '0;
    return result;
  endfunction

  function automatic word_t move_up(input word_t value, input int unsigned lanes);
    word_t result;
    for (int i = 0; i < LANES; i++) result[i] = (i >= lanes) ? value[i-lanes] : '0;
    return result;
  endfunction

  function automatic word_t masked(input word_t value, input logic [LANES-1:0] mask);
    word_t result;
    for (int i = 0; i < LANES; i++) result[i] = mask[i] ? value[i] : '0;
    return result;
  endfunction

  if (FIRST_LEVELS + LAST_LEVELS > LEVELS) begin : g_levels_check
    $error("shifter stages take more levels than the shift has");
  end

  word_t low_down;
  word_t low_up;
  word_t mid_down;
  word_t mid_up;
  word_t stage1_down;
  word_t stage1_up;
  word_t stage2_down;
  word_t stage2_up;
  logic [ZC_W-1:0] stage1_down_amount;
  logic [ZC_W-1:0] stage1_up_amount;
  logic [ZC_W-1:0] stage2_down_amount;
  logic [ZC_W-1:0] stage2_up_amount;
  logic [LANES-1:0] stage1_mask;
  logic [LANES-1:0] stage2_mask;
  word_t high_down;
  word_t high_up;

  // First stage levels
  always_comb begin
    low_down = masked(in_data, lane_mask);
    low_up   = low_down;
    for (int level = 0; level < FIRST_LEVELS; level++) begin
      if (down[level]) low_down = move_down(low_down, 1 << level);
      if (up[level]) low_up = move_up(low_up, 1 << level);
    end
  end

  always_ff @(posedge clk) begin
    stage1_down <= low_down;
    stage1_up <= low_up;
    stage1_down_amount <= down;
    stage1_up_amount <= up;
    stage1_mask <= lane_mask;
  end

  // Middle stage levels
  always_comb begin
    mid_down = stage1_down;
    mid_up   = stage1_up;
    for (int level = FIRST_LEVELS; level < MIDDLE_END; level++) begin
      if (stage1_down_amount[level]) mid_down = move_down(mid_down, 1 << level);
      if (stage1_up_amount[level]) mid_up = move_up(mid_up, 1 << level);
    end
  end

  always_ff @(posedge clk) begin
    stage2_down <= mid_down;
    stage2_up <= mid_up;
    stage2_down_amount <= stage1_down_amount;
    stage2_up_amount <= stage1_up_amount;
    stage2_mask <= stage1_mask;
  end

  // Last stage levels, merge and output mask
  always_comb begin
    high_down = stage2_down;
    high_up   = stage2_up;
    for (int level = MIDDLE_END; level < LEVELS; level++) begin
      if (stage2_down_amount[level]) high_down = move_down(high_down, 1 << level);
      if (stage2_up_amount[level]) high_up = move_up(high_up, 1 << level);
    end
  end

  if (OUTPUT_REG) begin : g_output_reg
    always_ff @(posedge clk) begin
      out_data <= masked(high_down | high_up, stage2_mask);
    end
  end else begin : g_output_comb
    assign out_data = masked(high_down | high_up, stage2_mask);
  end

endmodule
