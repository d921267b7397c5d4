// UCI extractor: sorts each classified grid beat into the code block's UL-SCH
// LLRs and the six UCI region streams. It has four register stages: the input
// beat, the 32-wide prefix counts of the four streams, the five-level shifter
// network that compacts each stream to its first bytes, and the packer that
// turns the UL-SCH stream into beats of 32 LLRs for rate recovery. A beat read
// with an error gives zeros everywhere, fails the block only when it held
// UL-SCH LLRs, and marks its UCI bytes as lost. A stop beat ends a block that
// the deadline cut short: the LLRs held for it are dropped, an empty beat with
// err set goes to rate recovery, and its class streams close as lost.
module ly_uci_extract
  import ly_pkg::CH_W;
  import ly_uci_pkg::byte_class_e;
  import ly_uci_pkg::BYTE_ULSCH;
  import ly_uci_pkg::BYTE_ULSCH_PUNCT;
  import ly_uci_pkg::BYTE_ULSCH_PUNCT_ACK1;
  import ly_uci_pkg::BYTE_ACK;
  import ly_uci_pkg::BYTE_ACK1;
  import ly_uci_pkg::BYTE_CSI1;
  import ly_uci_pkg::BYTE_CSI1_HOP1;
  import ly_uci_pkg::BYTE_CSI2;
  import ly_uci_pkg::BYTE_CSI2_HOP1;
  import ly_uci_pkg::BYTE_CSI2_PUNCT;
  import ly_uci_pkg::BYTE_PUNCT_ACK0_CSI2_1;
  import ly_uci_pkg::BYTE_PUNCT_ACK1_CSI2_0;
  import ly_uci_pkg::BYTE_PUNCT_ACK1_CSI2_1;
  import ly_uci_pkg::is_ulsch_byte;
  import ly_uci_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    output logic in_ready,
    input logic [BEAT_BYTES-1:0][CH_W-1:0] in_llr,
    input byte_class_e [BEAT_BYTES-1:0] in_class,
    input logic in_error,
    input logic in_last,
    input logic in_burst_end,
    input logic [CREDIT_W-1:0] in_credit,
    input logic in_stop,
    input logic in_drop_uci,

    output logic out_valid,
    input logic out_ready,
    output logic [BEAT_BYTES-1:0][CH_W-1:0] out_llr,
    output logic [COUNT_W-1:0] out_count,
    output logic out_first,
    output logic out_last,
    output logic out_err,

    output logic uci_valid,
    input logic uci_ready,
    output uci_beat_t uci
);

  localparam int unsigned STREAMS = OUT_CLASSES + 1;
  localparam int unsigned STREAM_ULSCH = 0;
  localparam int unsigned SHIFT_W = BYTE_W;
  localparam int unsigned WINDOW = 2 * BEAT_BYTES;
  localparam int unsigned FILL_W = COUNT_W;

  typedef logic [BEAT_BYTES-1:0][CH_W-1:0] lane_t;

  // Side information that follows a beat through the stages
  typedef struct packed {
    logic last;
    logic burst_end;
    logic [CREDIT_W-1:0] credit;
    logic ulsch_err;
    logic lost;
    logic stop;
    logic drop_uci;
  } side_t;

  // Input stage
  logic s1_valid;
  logic s1_ready;
  lane_t s1_llr;
  byte_class_e [BEAT_BYTES-1:0] s1_class;
  logic s1_error;
  logic s1_last;
  logic s1_burst_end;
  logic [CREDIT_W-1:0] s1_credit;
  logic s1_stop;
  logic s1_drop_uci;

  // Prefix stage
  logic [STREAMS-1:0][BEAT_BYTES-1:0] select;
  lane_t [STREAMS-1:0] value;
  logic [STREAMS-1:0][BEAT_BYTES-1:0][COUNT_W-1:0] zeros;
  logic [BEAT_BYTES-1:0] has_ulsch;
  logic [BEAT_BYTES-1:0] has_uci;
  side_t s1_side;

  logic s2_valid;
  logic s2_ready;
  logic [STREAMS-1:0][BEAT_BYTES-1:0] s2_select;
  lane_t [STREAMS-1:0] s2_value;
  logic [STREAMS-1:0][BEAT_BYTES-1:0][SHIFT_W-1:0] s2_shift;
  logic [STREAMS-1:0][COUNT_W-1:0] s2_count;
  side_t s2_side;

  // Shifter stage
  lane_t [STREAMS-1:0] packed_value;

  logic s3_valid;
  logic s3_ready;
  lane_t [STREAMS-1:0] s3_value;
  logic [STREAMS-1:0][COUNT_W-1:0] s3_count;
  side_t s3_side;

  // Fork to the packer and the UCI writer
  logic uci_done;
  logic ulsch_done;
  logic uci_fire;
  logic pack_take;

  // Packer
  logic [BEAT_BYTES-1:0][CH_W-1:0] acc;
  logic [FILL_W-1:0] fill;
  logic tail_pending;
  logic err_seen;
  logic first_next;
  logic out_full;
  logic out_free;
  logic [COUNT_W:0] total;
  logic [WINDOW-1:0][CH_W-1:0] window;
  logic emit_full;
  logic emit_last;
  logic emit_tail;

  // Input stage
  assign in_ready = rst_n && (!s1_valid || s1_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (in_ready) s1_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      s1_llr <= in_llr;
      s1_class <= in_class;
      s1_error <= in_error;
      s1_last <= in_last;
      s1_burst_end <= in_burst_end;
      s1_credit <= in_credit;
      s1_stop <= in_stop;
      s1_drop_uci <= in_drop_uci;
    end
  end

  // Stream of every byte, one for each count's region. A punctured RE gives
  // its LLR to HARQ-ACK and a zero to the stream it punctures.
  always_comb begin
    byte_class_e kind;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      kind = s1_class[b];
      select[STREAM_ULSCH][b] = is_ulsch_byte(kind);
      select[OUT_ACK+1][b] = (kind == BYTE_ACK) || (kind == BYTE_ULSCH_PUNCT) || (kind == BYTE_CSI2_PUNCT) || (kind == BYTE_PUNCT_ACK0_CSI2_1);
      select[OUT_ACK+2][b] = (kind == BYTE_ACK1) || (kind == BYTE_ULSCH_PUNCT_ACK1) || (kind == BYTE_PUNCT_ACK1_CSI2_0) ||
          (kind == BYTE_PUNCT_ACK1_CSI2_1);
      select[OUT_CSI1+1][b] = (kind == BYTE_CSI1);
      select[OUT_CSI1+2][b] = (kind == BYTE_CSI1_HOP1);
      select[OUT_CSI2+1][b] = (kind == BYTE_CSI2) || (kind == BYTE_CSI2_PUNCT) || (kind == BYTE_PUNCT_ACK1_CSI2_0);
      select[OUT_CSI2+2][b] = (kind == BYTE_CSI2_HOP1) || (kind == BYTE_PUNCT_ACK0_CSI2_1) || (kind == BYTE_PUNCT_ACK1_CSI2_1);

      value[STREAM_ULSCH][b] = (kind == BYTE_ULSCH) && !s1_error ? s1_llr[b] : '0;
      for (int s = 1; s < STREAMS; s++) value[s][b] = s1_error ? '0 : s1_llr[b];
      value[OUT_CSI2+1][b] = (kind == BYTE_CSI2) && !s1_error ? s1_llr[b] : '0;
      value[OUT_CSI2+2][b] = (kind == BYTE_CSI2_HOP1) && !s1_error ? s1_llr[b] : '0;

      has_ulsch[b] = (kind == BYTE_ULSCH);
      has_uci[b] = 1'b0;
      for (int s = 1; s < STREAMS; s++) has_uci[b] = has_uci[b] || select[s][b];
    end
  end

  // Unselected bytes up to each byte, as a parallel prefix in five levels.
  // A selected byte moves down by that many places.
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      for (int b = 0; b < BEAT_BYTES; b++) zeros[s][b] = COUNT_W'(!select[s][b]);
      for (int span = 1; span < BEAT_BYTES; span = span * 2) begin
        for (int b = BEAT_BYTES - 1; b >= span; b--) zeros[s][b] = zeros[s][b] + zeros[s][b-span];
      end
    end
  end

  always_comb begin
    s1_side.last = s1_last;
    s1_side.burst_end = s1_burst_end;
    s1_side.credit = s1_credit;
    s1_side.ulsch_err = s1_error && (|has_ulsch);
    s1_side.lost = (s1_error && (|has_uci)) || s1_stop;
    s1_side.stop = s1_stop;
    s1_side.drop_uci = s1_drop_uci;
  end

  assign s1_ready = !s2_valid || s2_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else if (s1_ready) s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_valid && s1_ready) begin
      s2_select <= select;
      s2_value  <= value;
      s2_side   <= s1_side;
      for (int s = 0; s < STREAMS; s++) begin
        s2_count[s] <= COUNT_W'(BEAT_BYTES) - zeros[s][BEAT_BYTES-1];
        for (int b = 0; b < BEAT_BYTES; b++) s2_shift[s][b] <= SHIFT_W'(zeros[s][b]);
      end
    end
  end

  // Shifter network. Taking the shift's bits from the lowest up, no two bytes
  // ever meet on one place, so each level is a plain 2:1 mux.
  always_comb begin
    logic [BEAT_BYTES-1:0] live;
    logic [BEAT_BYTES-1:0] live_next;
    lane_t lane;
    lane_t lane_next;
    logic [BEAT_BYTES-1:0][SHIFT_W-1:0] shift;
    logic [BEAT_BYTES-1:0][SHIFT_W-1:0] shift_next;
    for (int s = 0; s < STREAMS; s++) begin
      live  = s2_select[s];
      shift = s2_shift[s];
      for (int b = 0; b < BEAT_BYTES; b++) lane[b] = live[b] ? s2_value[s][b] : '0;
      for (int level = 0; level < SHIFT_W; level++) begin
        live_next  = '0;
        lane_next  = '0;
        shift_next = '0;
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (live[b] && !shift[b][level]) begin
            live_next[b]  = 1'b1;
            lane_next[b]  = lane[b];
            shift_next[b] = shift[b];
          end
          if ((b + (1 << level) < BEAT_BYTES) && live[b+(1<<level)] && shift[b+(1<<level)][level]) begin
            live_next[b]  = 1'b1;
            lane_next[b]  = lane[b+(1<<level)];
            shift_next[b] = shift[b+(1<<level)];
          end
        end
        live  = live_next;
        lane  = lane_next;
        shift = shift_next;
      end
      packed_value[s] = lane;
    end
  end

  assign s2_ready = !s3_valid || s3_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) s3_valid <= 1'b0;
    else if (s2_ready) s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (s2_valid && s2_ready) begin
      s3_value <= packed_value;
      s3_count <= s2_count;
      s3_side  <= s2_side;
    end
  end

  // Fork. Each side takes the beat once, and the stage moves on when both have.
  assign uci_valid = rst_n && s3_valid && !uci_done && !s3_side.drop_uci;
  assign uci_fire  = uci_valid && uci_ready;
  assign s3_ready  = (uci_done || uci_fire || s3_side.drop_uci) && (ulsch_done || pack_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uci_done   <= 1'b0;
      ulsch_done <= 1'b0;
    end else if (s3_valid && s3_ready) begin
      uci_done   <= 1'b0;
      ulsch_done <= 1'b0;
    end else begin
      if (uci_fire) uci_done <= 1'b1;
      if (pack_take) ulsch_done <= 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < OUT_CLASSES; c++) begin
      uci.count[c] = s3_count[c+1];
      for (int b = 0; b < BEAT_BYTES; b++) uci.data[c][b] = UCI_W'(signed'(s3_value[c+1][b]));
    end
    uci.last = s3_side.last;
    uci.burst_end = s3_side.burst_end;
    uci.credit = s3_side.credit;
    uci.lost = s3_side.lost;
  end

  // Packer: the UL-SCH stream goes in behind the LLRs held, and a beat leaves
  // once more than 32 are there or the block ends. Holding a full beat until
  // the next one shows more LLRs puts the last flag on the block's true last beat.
  assign out_free = !out_full || out_ready;
  assign pack_take = s3_valid && !ulsch_done && !tail_pending && out_free;
  assign total = (COUNT_W + 1)'(fill) + (COUNT_W + 1)'(s3_count[STREAM_ULSCH]);

  always_comb begin
    logic [WINDOW-1:0][CH_W-1:0] moved;
    moved = '0;
    for (int b = 0; b < BEAT_BYTES; b++) moved[b] = s3_value[STREAM_ULSCH][b];
    for (int level = 0; level < FILL_W; level++) begin
      if (fill[level]) moved = moved << ((1 << level) * CH_W);
    end
    window = moved;
    for (int b = 0; b < BEAT_BYTES; b++) window[b] = moved[b] | acc[b];
  end

  assign emit_full = pack_take && !s3_side.stop && (total > (COUNT_W + 1)'(BEAT_BYTES));
  assign emit_last = pack_take && s3_side.last && !emit_full;
  assign emit_tail = tail_pending && out_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc <= '0;
      fill <= '0;
      tail_pending <= 1'b0;
      err_seen <= 1'b0;
    end else if (emit_tail) begin
      acc <= '0;
      fill <= '0;
      tail_pending <= 1'b0;
      err_seen <= 1'b0;
    end else if (pack_take) begin
      if (emit_full) begin
        acc <= window[WINDOW-1:BEAT_BYTES];
        fill <= FILL_W'(total - (COUNT_W + 1)'(BEAT_BYTES));
        tail_pending <= s3_side.last;
        err_seen <= err_seen || s3_side.ulsch_err;
      end else if (s3_side.last || s3_side.stop) begin
        acc <= '0;
        fill <= '0;
        err_seen <= 1'b0;
      end else begin
        acc <= window[BEAT_BYTES-1:0];
        fill <= FILL_W'(total);
        err_seen <= err_seen || s3_side.ulsch_err;
      end
    end
  end

  // Output register towards rate recovery, quiet while in reset
  assign out_valid = rst_n && out_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_full   <= 1'b0;
      out_llr    <= '0;
      out_count  <= '0;
      out_first  <= 1'b0;
      out_last   <= 1'b0;
      out_err    <= 1'b0;
      first_next <= 1'b1;
    end else begin
      if (out_full && out_ready) out_full <= 1'b0;
      if (emit_tail) begin
        out_full <= 1'b1;
        out_llr <= acc;
        out_count <= fill;
        out_first <= first_next;
        out_last <= 1'b1;
        out_err <= err_seen;
        first_next <= 1'b1;
      end else if (pack_take && s3_side.stop) begin
        out_full <= 1'b1;
        out_llr <= '0;
        out_count <= '0;
        out_first <= first_next;
        out_last <= 1'b1;
        out_err <= 1'b1;
        first_next <= 1'b1;
      end else if (emit_full || emit_last) begin
        out_full <= 1'b1;
        out_llr <= window[BEAT_BYTES-1:0];
        out_count <= emit_full ? COUNT_W'(BEAT_BYTES) : COUNT_W'(total);
        out_first <= first_next;
        out_last <= emit_last;
        out_err <= emit_last && (err_seen || s3_side.ulsch_err);
        first_next <= emit_last;
      end
    end
  end

endmodule
