// Proof harness: one walk over a whole small grid marks exactly each class's bytes, and nothing past the grid
module walk_formal
  import ly_uci_pkg::*;
#(
    parameter int unsigned SYMBOLS = 2,
    parameter int unsigned RES = 4,
    parameter int unsigned DEPTH = 30
) (
    input logic clk,

    // Record, Q and origin, picked by the solver in reset and held
    input uci_record_t record_pick,
    input logic [QBYTES_W-1:0] qbytes_pick,
    input logic [BYTE_W-1:0] origin_pick
);

  localparam int unsigned SUM_W = 16;
  localparam int unsigned CYCLE_W = $clog2(DEPTH + 1);

  // Shifts and adds in place of a multiplier, which the solver handles badly
  function automatic logic [SUM_W-1:0] times_q(input logic [SUM_W-1:0] value, input logic [QBYTES_W-1:0] q);
    case (q)
      QBYTES_W'(1): return value;
      QBYTES_W'(2): return value << 1;
      QBYTES_W'(3): return value + (value << 1);
      default: return (value << 1) + (value << 2);
    endcase
  endfunction

  logic rst_n;
  logic beat_ready;
  logic req_valid;
  logic req_ready;
  logic beat_valid;
  logic [BEAT_W-1:0] beat_index;
  byte_class_e [BEAT_BYTES-1:0] beat_class;
  logic [UCI_BYTES_W-1:0] beat_uci_bytes;
  logic [ULSCH_BYTES_W-1:0] beat_ulsch_bytes;
  logic beat_cb_end;
  logic [BYTE_W-1:0] beat_cb_end_byte;
  logic beat_walk_end;
  logic beat_grid_end;
  logic cursor_valid;
  uci_cursor_t cursor;

  uci_record_t record;
  logic [QBYTES_W-1:0] qbytes;
  logic [BYTE_W-1:0] origin;
  logic [SUM_W-1:0] ulsch_res;

  ly_uci_walk dut (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_record(record),
      .req_qbytes(qbytes),
      .req_first(1'b1),
      .req_origin(origin),
      .req_cursor('0),
      .req_ulsch(ulsch_res),
      .req_last(1'b1),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_index(beat_index),
      .beat_class(beat_class),
      .beat_uci_bytes(beat_uci_bytes),
      .beat_ulsch_bytes(beat_ulsch_bytes),
      .beat_cb_end(beat_cb_end),
      .beat_cb_end_byte(beat_cb_end_byte),
      .beat_walk_end(beat_walk_end),
      .beat_grid_end(beat_grid_end),
      .cursor_valid(cursor_valid),
      .cursor(cursor)
  );

  // Reset in the first cycle only, then a cycle count that stops at the depth
  logic [CYCLE_W-1:0] cycle = '0;
  assign rst_n = cycle != '0;

  always_ff @(posedge clk) begin
    if (cycle != CYCLE_W'(DEPTH)) cycle <= cycle + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record <= record_pick;
      qbytes <= qbytes_pick;
      origin <= origin_pick;
    end
  end

  // One request, offered from the end of reset until taken
  logic sent;

  always_ff @(posedge clk) begin
    if (!rst_n) sent <= 1'b0;
    else if (req_valid && req_ready) sent <= 1'b1;
  end

  assign req_valid = rst_n && !sent;

  // UCI-capable REs of symbols first to last - 1
  function automatic logic [SUM_W-1:0] capable_of(input uci_record_t grid, input logic [SYMBOL_W-1:0] first, input logic [SYMBOL_W-1:0] last);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int l = 0; l < SYMBOLS; l++) begin
      if ((SYMBOL_W'(l) >= first) && (SYMBOL_W'(l) < last) && (SYMBOL_W'(l) < grid.symbols) && !grid.dmrs[l]) sum = sum + SUM_W'(grid.data_res[l]);
    end
    return sum;
  endfunction

  function automatic logic [SUM_W-1:0] above(input logic [SUM_W-1:0] value, input logic [SUM_W-1:0] floor_value);
    return (value > floor_value) ? value - floor_value : '0;
  endfunction

  // Hop bounds of the record, with N standing in for a missing l1
  logic [SYMBOL_W-1:0] split;
  logic [HOPS-1:0][SYMBOL_W-1:0] l1;
  logic [HOPS-1:0] has_csi;
  logic [SUM_W-1:0] grid_res;

  always_comb begin
    logic [SYMBOL_W-1:0] hop_begin;
    logic [SYMBOL_W-1:0] hop_end;
    logic in_hop;
    logic dmrs_seen;
    logic l1_seen;
    split = record.hopping ? (record.symbols >> 1) : record.symbols;
    grid_res = '0;
    for (int l = 0; l < SYMBOLS; l++) begin
      if (SYMBOL_W'(l) < record.symbols) grid_res = grid_res + SUM_W'(record.data_res[l]);
    end
    for (int h = 0; h < HOPS; h++) begin
      hop_begin = (h == 0) ? '0 : split;
      hop_end = (h == 0) ? split : record.symbols;
      l1[h] = record.symbols;
      has_csi[h] = 1'b0;
      dmrs_seen = 1'b0;
      l1_seen = 1'b0;
      for (int l = 0; l < SYMBOLS; l++) begin
        in_hop = (SYMBOL_W'(l) >= hop_begin) && (SYMBOL_W'(l) < hop_end);
        if (in_hop && !record.dmrs[l]) has_csi[h] = 1'b1;
        if (in_hop && !record.dmrs[l] && dmrs_seen && !l1_seen) begin
          l1[h] = SYMBOL_W'(l);
          l1_seen = 1'b1;
        end
        if (in_hop && record.dmrs[l]) dmrs_seen = 1'b1;
      end
    end
  end

  // Fit conditions of UCI_FIT, counts placed past their hop's end
  logic [SUM_W-1:0] r_in0;
  logic [SUM_W-1:0] r_in1;
  logic [SUM_W-1:0] csi1_spill;
  logic [SUM_W-1:0] csi1_in0;
  logic [SUM_W-1:0] csi1_in1;
  logic [SUM_W-1:0] other_in0;
  logic [SUM_W-1:0] other_in1;

  always_comb begin
    r_in0 = (record.reserved[0] < capable_of(record, l1[0], split)) ? record.reserved[0] : capable_of(record, l1[0], split);
    r_in1 = record.reserved[0] + record.reserved[1] - r_in0;
    csi1_spill = above(record.csi1[0], capable_of(record, '0, split) - r_in0);
    csi1_in1 = record.csi1[1] + csi1_spill;
    csi1_in0 = record.csi1[0] + record.csi1[1] - csi1_in1;
    other_in0 = csi1_in0 + (record.ack_small ? '0 : r_in0);
    other_in1 = csi1_in1 + (record.ack_small ? '0 : r_in1);
  end

  // Totals of both hops
  logic [SUM_W-1:0] total_r;
  logic [SUM_W-1:0] total_ack;
  logic [SUM_W-1:0] total_csi1;
  logic [SUM_W-1:0] total_csi2;

  assign total_r = record.reserved[0] + record.reserved[1];
  assign total_ack = record.ack[0] + record.ack[1];
  assign total_csi1 = record.csi1[0] + record.csi1[1];
  assign total_csi2 = record.csi2[0] + record.csi2[1];
  assign ulsch_res = grid_res - total_csi1 - total_csi2 - (record.ack_small ? '0 : total_r);

  // Small records that validation accepts
  always_comb begin
    if (rst_n) begin
      assume (record.symbols >= SYMBOL_W'(1) && record.symbols <= SYMBOL_W'(SYMBOLS));
      assume (!record.hopping || record.symbols >= SYMBOL_W'(2));
      for (int l = 0; l < SYMBOLS; l++) assume (record.data_res[l] <= RE_W'(RES));

      // Up to 4 data REs in one symbol, or 2 in each of both. With 4 in both
      // the proof takes past the formal runner's limit.
      assume (!(record.data_res[0] > RE_W'(2) && record.data_res[1] != '0));
      assume (!(record.data_res[1] > RE_W'(2) && record.data_res[0] != '0));
      for (int l = SYMBOLS; l < SYMBOLS_MAX; l++) assume (record.data_res[l] == '0);
      assume (qbytes == QBYTES_W'(1) || qbytes == QBYTES_W'(2) || qbytes == QBYTES_W'(3) || qbytes == QBYTES_W'(6));
      assume (origin == '0 || origin == BYTE_W'(30));
      if (!record.hopping) begin
        assume (record.reserved[1] == '0 && record.ack[1] == '0);
        assume (record.csi1[1] == '0 && record.csi2[1] == '0);
      end
      if (!record.ack_small) assume (record.ack[0] == '0 && record.ack[1] == '0);
      assume (record.reserved[0] <= capable_of(record, l1[0], record.symbols));
      assume (record.reserved[1] <= capable_of(record, l1[1], record.symbols) - above(record.reserved[0], capable_of(record, l1[0], l1[1])));
      assume (record.csi1[0] <= capable_of(record, '0, record.symbols) - record.reserved[0] - record.reserved[1]);
      assume (record.csi1[1] <= capable_of(record, split, record.symbols) - r_in1 - csi1_spill);
      assume (record.csi2[0] <= capable_of(record, '0, record.symbols) - other_in0 - other_in1);
      assume (record.csi2[1] <= capable_of(record, split, record.symbols) - other_in1 -
              above(record.csi2[0], capable_of(record, '0, split) - other_in0));
      if (record.ack_small) assume (record.ack[0] <= record.reserved[0] && record.ack[1] <= record.reserved[1]);
      if (record.hopping && !has_csi[0]) assume (record.csi1[0] == '0 && record.csi2[0] == '0);

      // One code block, and its E is not zero
      assume (ulsch_res != '0);
    end
  end

  // Bytes of each class on the beats taken
  logic [SUM_W-1:0] bytes_ulsch;
  logic [SUM_W-1:0] bytes_ulsch_punct;
  logic [SUM_W-1:0] bytes_ack;
  logic [SUM_W-1:0] bytes_csi1;
  logic [SUM_W-1:0] bytes_csi2;
  logic [SUM_W-1:0] bytes_csi2_punct;
  logic [SUM_W-1:0] bytes_csi1_hop1;
  logic [SUM_W-1:0] bytes_csi2_hop1;
  logic [15:0][5:0] beat_bytes;
  logic done;
  logic [SUM_W-1:0] last_beat;
  logic beat_seen;
  logic [BEAT_W-1:0] previous_beat;

  always_comb begin
    beat_bytes = '0;
    for (int b = 0; b < BEAT_BYTES; b++) beat_bytes[beat_class[b]] = beat_bytes[beat_class[b]] + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bytes_ulsch <= '0;
      bytes_ulsch_punct <= '0;
      bytes_ack <= '0;
      bytes_csi1 <= '0;
      bytes_csi2 <= '0;
      bytes_csi2_punct <= '0;
      bytes_csi1_hop1 <= '0;
      bytes_csi2_hop1 <= '0;
      done <= 1'b0;
      beat_seen <= 1'b0;
      previous_beat <= '0;
    end else if (beat_valid && beat_ready) begin
      bytes_ulsch <= bytes_ulsch + SUM_W'(beat_bytes[BYTE_ULSCH]);
      bytes_ulsch_punct <= bytes_ulsch_punct + SUM_W'(beat_bytes[BYTE_ULSCH_PUNCT]) + SUM_W'(beat_bytes[BYTE_ULSCH_PUNCT_ACK1]);
      bytes_ack <= bytes_ack + SUM_W'(beat_bytes[BYTE_ACK]) + SUM_W'(beat_bytes[BYTE_ACK1]);
      bytes_csi1 <= bytes_csi1 + SUM_W'(beat_bytes[BYTE_CSI1]) + SUM_W'(beat_bytes[BYTE_CSI1_HOP1]);
      bytes_csi2 <= bytes_csi2 + SUM_W'(beat_bytes[BYTE_CSI2]) + SUM_W'(beat_bytes[BYTE_CSI2_HOP1]);
      bytes_csi2_punct <= bytes_csi2_punct + SUM_W'(beat_bytes[BYTE_CSI2_PUNCT]) + SUM_W'(beat_bytes[BYTE_PUNCT_ACK0_CSI2_1]) +
          SUM_W'(beat_bytes[BYTE_PUNCT_ACK1_CSI2_0]) + SUM_W'(beat_bytes[BYTE_PUNCT_ACK1_CSI2_1]);
      bytes_csi1_hop1 <= bytes_csi1_hop1 + SUM_W'(beat_bytes[BYTE_CSI1_HOP1]);
      bytes_csi2_hop1 <= bytes_csi2_hop1 + SUM_W'(beat_bytes[BYTE_CSI2_HOP1]) + SUM_W'(beat_bytes[BYTE_PUNCT_ACK0_CSI2_1]) +
          SUM_W'(beat_bytes[BYTE_PUNCT_ACK1_CSI2_1]);
      if (beat_walk_end) done <= 1'b1;
      beat_seen <= 1'b1;
      previous_beat <= beat_index;
    end
  end

  // No backpressure. Every stalled beat would lengthen the walk by a cycle and
  // the proof's depth with it, so stalls are left to the unit test.
  assign beat_ready = 1'b1;

  assign last_beat = (SUM_W'(origin) + times_q(grid_res, qbytes) - 1'b1) >> BYTE_W;

  // Counts at the walk's end, with HARQ-ACK puncturing CSI part 2 and UL-SCH
  // when the reserved set is placed
  always_ff @(posedge clk) begin
    if (rst_n && done) begin
      assert (!beat_valid);
      assert (bytes_csi1 == times_q(total_csi1, qbytes));
      assert (bytes_csi1_hop1 == times_q(record.csi1[1], qbytes));
      assert (bytes_csi2_hop1 == times_q(record.csi2[1], qbytes));
      assert (bytes_csi2 + bytes_csi2_punct == times_q(total_csi2, qbytes));
      assert (bytes_ulsch + bytes_ulsch_punct == times_q(ulsch_res, qbytes));
      if (record.ack_small) begin
        assert (bytes_ack == '0);
        assert (bytes_ulsch_punct + bytes_csi2_punct == times_q(total_ack, qbytes));
      end else begin
        assert (bytes_ack == times_q(total_r, qbytes));
        assert (bytes_ulsch_punct == '0 && bytes_csi2_punct == '0);
      end
    end
  end

  // Beats in order and inside the grid, the last one marked as the grid's end
  always_ff @(posedge clk) begin
    if (rst_n && beat_valid) begin
      assert (SUM_W'(beat_index) <= last_beat);
      assert (!beat_seen || beat_index == previous_beat + 1'b1);
      assert (beat_seen || SUM_W'(beat_index) == '0);
      assert (beat_walk_end == beat_grid_end);
      if (beat_grid_end) assert (SUM_W'(beat_index) == last_beat);
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (SUM_W'(beat_index) * SUM_W'(BEAT_BYTES) + SUM_W'(b) > SUM_W'(origin) + times_q(grid_res, qbytes) - 1'b1 ||
            SUM_W'(beat_index) * SUM_W'(BEAT_BYTES) + SUM_W'(b) < SUM_W'(origin))
          assert (beat_class[b] == BYTE_NONE);
      end
    end
  end

  // Every walk ends within the depth
  always_ff @(posedge clk) begin
    if (cycle == CYCLE_W'(DEPTH - 1)) assert (done);
  end

  // Walks that reach HARQ-ACK over the reserved set, hopping and a grid that straddles beats
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (done && record.ack_small && bytes_csi2_punct != '0 && bytes_ulsch_punct != '0);
      cover (done && !record.ack_small && bytes_ack != '0 && bytes_csi2 != '0);
      cover (done && record.hopping && record.csi1[1] != '0);
      cover (done && record.hopping && record.csi1[1] != '0 && record.csi1[0] > capable_of(record, '0, split));
      cover (done && record.hopping && record.csi2[1] != '0 && record.csi2[0] > capable_of(record, '0, split) - csi1_in0);
      cover (done && qbytes == QBYTES_W'(3) && origin == BYTE_W'(30) && last_beat == SUM_W'(1));
    end
  end

endmodule
