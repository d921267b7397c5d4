// One de-interleaved sub-stream: its write pointer and its line buffer.
// Every step places the sub-stream's LLRs of the beat up to the next region
// end (filler start or Ncb) into a two-word window at the pointer and hands a
// word on when it is full, when the pointer jumps, or when the sub-stream ends.
// A jump that leaves the second word touched costs one extra step to flush it.
module ly_ratercv_lane
  import ly_pkg::*;
#(
    parameter int unsigned SHARE_MAX = 32
) (
    input logic clk,
    input logic rst_n,

    // New code block
    input logic load,
    input logic [NCB_W-1:0] start_position,
    input logic [NCB_W-1:0] start_distance,
    input logic start_in_head,
    input logic [E_W-1:0] start_count,
    input logic [NCB_W-1:0] filler_end,
    input logic [NCB_W-1:0] filler_distance,
    input logic [NCB_W-1:0] wrap_position,
    input logic [NCB_W-1:0] wrap_distance,
    input logic wrap_in_head,

    // Beat
    input logic [SHARE_MAX-1:0][CH_W-1:0] beat_llr,
    input logic [5:0] next_share,
    input logic step,
    input logic beat_done,
    output logic lane_done,

    // Word to the staging RAM
    output logic push_valid,
    output logic [NCB_W-6:0] push_word,
    output logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] push_data
);

  localparam int unsigned WORD_W = NCB_W - 5;
  localparam int unsigned SLOTS = 2 * LLRS_PER_CYCLE;

  logic active;
  logic [NCB_W-1:0] position;
  logic [NCB_W-1:0] distance;
  logic in_head;
  logic [E_W-1:0] remaining;
  logic [5:0] taken;
  logic [5:0] available;
  logic flush_pending;
  logic [WORD_W-1:0] flush_word;
  logic [SLOTS-1:0][CH_W-1:0] window;

  logic [5:0] left;
  logic cut_by_remaining;
  logic cut_by_distance;
  logic left_closes;
  logic [5:0] length;
  logic [4:0] offset;
  logic [6:0] segment_end;
  logic jump;
  logic last;
  logic second_touched;
  logic close_first;
  logic segment;
  logic [SHARE_MAX-1:0][CH_W-1:0] unread;
  logic [SLOTS-1:0][CH_W-1:0] placed;
  logic [SLOTS-1:0][CH_W-1:0] merged;

  // LLRs of this sub-stream left in the beat, cut at the region end. The open
  // share of the beat has a register of its own, and the distance is compared
  // with both bounds at once, because the end-of-beat test is the long path
  // into the input queue.
  always_comb begin
    cut_by_remaining = remaining < E_W'(available);
    left = cut_by_remaining ? 6'(remaining) : available;
    if (cut_by_remaining) cut_by_distance = E_W'(distance) < remaining;
    else cut_by_distance = distance < NCB_W'(available);
    length = cut_by_distance ? 6'(distance) : left;
  end

  assign offset = position[4:0];
  assign segment_end = 7'(offset) + 7'(length);
  assign segment = active && !flush_pending && (length != '0);
  assign jump = segment && (NCB_W'(length) == distance);
  assign last = segment && (E_W'(length) == remaining);
  assign second_touched = segment_end > 7'(LLRS_PER_CYCLE);
  assign close_first = segment && (segment_end >= 7'(LLRS_PER_CYCLE) || jump || last);

  // Drop the LLRs already placed, then move the rest to the pointer
  always_comb begin
    unread = beat_llr;
    for (int b = 0; b < 6; b++) begin
      if (taken[b] && (1 << b) < SHARE_MAX) unread = unread >> (CH_W * (1 << b));
      else if (taken[b]) unread = '0;
    end
    placed = (SLOTS * CH_W)'(unread);
    for (int b = 0; b < 5; b++) begin
      if (offset[b]) placed = placed << (CH_W * (1 << b));
    end
    for (int k = 0; k < SLOTS; k++) begin
      merged[k] = (k < int'(segment_end)) ? (window[k] | placed[k]) : window[k];
    end
  end

  assign push_valid = step && active && (flush_pending || close_first);
  assign push_word  = flush_pending ? flush_word : position[NCB_W-1:5];
  assign push_data  = flush_pending ? window[LLRS_PER_CYCLE-1:0] : merged[LLRS_PER_CYCLE-1:0];

  // A step that takes all that is left ends the lane's beat, unless it jumps or
  // ends with the second word touched, which needs a flush step. Length equals
  // left there, so the jump, last and overflow tests use left.
  always_comb begin
    left_closes = (left != '0) && (NCB_W'(left) == distance || E_W'(left) == remaining) && 7'(offset) + 7'(left) > 7'(LLRS_PER_CYCLE);
    if (!active) lane_done = 1'b1;
    else if (flush_pending) lane_done = (left == '0);
    else lane_done = !cut_by_distance && !left_closes;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      position <= '0;
      distance <= '0;
      in_head <= 1'b0;
      remaining <= '0;
      taken <= '0;
      available <= '0;
      flush_pending <= 1'b0;
      flush_word <= '0;
      window <= '0;
    end else if (load) begin
      active <= (start_count != '0);
      position <= start_position;
      distance <= start_distance;
      in_head <= start_in_head;
      remaining <= start_count;
      taken <= '0;
      available <= next_share;
      flush_pending <= 1'b0;
      window <= '0;
    end else if (step && active) begin
      if (flush_pending) begin
        flush_pending <= 1'b0;
        window <= '0;
        if (remaining == '0) active <= 1'b0;
      end else if (segment) begin
        remaining <= remaining - E_W'(length);
        taken <= taken + length;
        available <= available - length;

        if (jump) begin
          position <= in_head ? filler_end : wrap_position;
          distance <= in_head ? filler_distance : wrap_distance;
          in_head  <= in_head ? 1'b0 : wrap_in_head;
        end else begin
          position <= position + NCB_W'(length);
          distance <= distance - NCB_W'(length);
        end

        // Line buffer after the step
        if (jump || last) begin
          window <= '0;
          if (second_touched) begin
            flush_pending <= 1'b1;
            flush_word <= position[NCB_W-1:5] + 1'b1;
            window[LLRS_PER_CYCLE-1:0] <= merged[SLOTS-1:LLRS_PER_CYCLE];
          end else if (last) begin
            active <= 1'b0;
          end
        end else if (segment_end >= 7'(LLRS_PER_CYCLE)) begin
          window <= {(LLRS_PER_CYCLE * CH_W)'(0), merged[SLOTS-1:LLRS_PER_CYCLE]};
        end else begin
          window <= merged;
        end
      end
      if (beat_done) begin
        taken <= '0;
        available <= next_share;
      end
    end else if (step && beat_done) begin
      taken <= '0;
      available <= next_share;
    end
  end

endmodule
