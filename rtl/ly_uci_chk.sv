// Assertions for ly_uci_walk and its planner
module ly_uci_chk
  import ly_uci_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready,
    input uci_record_t req_record,
    input logic [QBYTES_W-1:0] req_qbytes,
    input logic req_first,
    input logic [BYTE_W-1:0] req_origin,
    input uci_cursor_t req_cursor,
    input logic [COUNT_W-1:0] req_ulsch,
    input logic req_last,
    input logic stop,
    input logic beat_valid,
    input logic beat_ready,
    input logic [BEAT_W-1:0] beat_index,
    input byte_class_e [BEAT_BYTES-1:0] beat_class,
    input logic beat_cb_end,
    input logic [BYTE_W-1:0] beat_cb_end_byte,
    input logic beat_walk_end,
    input logic beat_grid_end,
    input logic cursor_valid,
    input uci_cursor_t cursor,
    input logic load,
    input logic walk_over,
    // The checker reads a few fields of the record, cursor and chunk
    // verilator lint_off UNUSEDSIGNAL
    input uci_record_t record,
    input logic [QBYTES_W-1:0] qbytes,
    input uci_cursor_t start_cursor,
    // verilator lint_on UNUSEDSIGNAL
    input logic last_block,
    input logic plan_valid,
    input logic plan_ready,
    input uci_plan_t plan,
    input logic grid_done,
    input logic [CLASSES-1:0][HOPS-1:0][COUNT_W-1:0] leftover,
    input logic cut_take,
    // verilator lint_off UNUSEDSIGNAL
    input uci_chunk_t cut_chunk,
    // verilator lint_on UNUSEDSIGNAL
    input count_marks_t cut_marks,
    input logic [RANK_W-1:0] kept_res,
    input logic block_end,
    input logic [COUNT_W-1:0] ulsch_left,
    input logic [RANK_W-1:0] cut_count
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  localparam int unsigned GRID_W = 32;

  // Handshakes, and none taken in reset
  no_request_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_ready);
  req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) req_valid && !req_ready |=> req_valid && $stable(
      {req_record, req_qbytes, req_first, req_origin, req_cursor, req_ulsch, req_last}
  ));
  // A stop withdraws the walk's beat on purpose
  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) beat_valid && !beat_ready && !stop |=> beat_valid && $stable(
      {beat_index, beat_class, beat_cb_end, beat_cb_end_byte, beat_walk_end, beat_grid_end}
  ));
  // The end of a walk, a stop and the load of the next drop the queued plans on purpose
  plan_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) plan_valid && !plan_ready && !load && !walk_over && !stop |=> plan_valid && $stable(plan));
  qbytes_legal :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> (req_qbytes >= QBYTES_W'(1)) && (req_qbytes <= QBYTES_W'(BEAT_BYTES)));

  // Every count fits the grid, as validation guarantees
  counts_fit_grid :
  assert property (@(posedge clk) disable iff (!rst_n) grid_done |-> (leftover == '0));

  // UL-SCH REs of the block: the last block uses them up at the grid's end,
  // and no other block reaches the grid's end
  ulsch_used_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) cut_take && cut_chunk.grid_last && last_block |-> (COUNT_W'(cut_count) == ulsch_left));
  block_ends_inside_grid :
  assert property (@(posedge clk) disable iff (!rst_n) cut_take && cut_chunk.grid_last && !last_block |-> block_end);

  // Marked REs of each class's count of each hop over a walk that runs from the grid's
  // start to its end through cursors handed on unchanged
  logic chained;
  uci_cursor_t saved_cursor;
  logic [HOPS-1:0][CLASSES-1:0][COUNT_W-1:0] marked;
  logic [HOPS-1:0][CLASSES-1:0][COUNT_W-1:0] marked_next;
  logic [HOPS-1:0][CLASSES-1:0][COUNT_W-1:0] expected;

  // A block that ends inside the grid's last chunk leaves the rest of it to the next
  logic walk_at_end;
  assign walk_at_end = cut_chunk.grid_last && (kept_res == cut_chunk.res);

  always_comb begin
    marked_next = marked;
    for (int c = 0; c < CLASSES; c++) begin
      for (int h = 0; h < HOPS; h++) marked_next[h][c] = marked[h][c] + COUNT_W'(count_res(cut_marks[c][h] & res_below(kept_res)));
    end
    for (int h = 0; h < HOPS; h++) begin
      expected[h][CLASS_R] = record.reserved[h];
      expected[h][CLASS_CSI1] = record.csi1[h];
      expected[h][CLASS_CSI2] = record.csi2[h];
      expected[h][CLASS_ACK] = record.ack_small ? record.ack[h] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chained <= 1'b0;
      marked <= '0;
      saved_cursor <= '0;
    end else begin
      if (stop) begin
        chained <= 1'b0;
      end else if (req_valid && req_ready) begin
        if (req_first) begin
          chained <= 1'b1;
          marked  <= '0;
        end else if (req_cursor != saved_cursor) begin
          chained <= 1'b0;
        end
      end else if (cut_take) begin
        marked <= marked_next;
        if (walk_at_end) chained <= 1'b0;
      end
      if (cursor_valid) saved_cursor <= cursor;
    end
  end

  class_counts_kept :
  assert property (@(posedge clk) disable iff (!rst_n) cut_take && walk_at_end && chained |-> (marked_next == expected));

  // Nothing past the grid's end
  logic [GRID_W-1:0] grid_res;
  logic [GRID_W-1:0] grid_last_byte;

  always_comb begin
    grid_res = '0;
    for (int l = 0; l < SYMBOLS_MAX; l++) begin
      if (SYMBOL_W'(l) < record.symbols) grid_res = grid_res + GRID_W'(record.data_res[l]);
    end
    grid_last_byte = GRID_W'(start_cursor.origin) + grid_res * GRID_W'(qbytes) - 1;
  end

  beat_inside_grid :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> (GRID_W'(beat_index) <= (grid_last_byte >> BYTE_W)));
  for (genvar b = 0; b < BEAT_BYTES; b++) begin : g_byte
    byte_inside_grid :
    assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && (GRID_W'(beat_index) * BEAT_BYTES + b > grid_last_byte) |-> (beat_class[b] == BYTE_NONE));
  end
  // No beat between the end of a walk and the next request
  logic walk_ended;

  always_ff @(posedge clk) begin
    if (!rst_n) walk_ended <= 1'b0;
    else if ((req_valid && req_ready) || stop) walk_ended <= 1'b0;
    else if (beat_valid && beat_ready && beat_walk_end) walk_ended <= 1'b1;
  end

  no_beat_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> !walk_ended);

  // A walk's beats start at its cursor's beat and rise by one
  logic walk_beat_seen;
  logic [BEAT_W-1:0] walk_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_beat_seen <= 1'b0;
    end else if (req_valid && req_ready) begin
      walk_beat_seen <= 1'b0;
    end else if (beat_valid && beat_ready) begin
      walk_beat_seen <= 1'b1;
      walk_beat <= beat_index;
    end
  end

  beat_first_at_cursor :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !walk_beat_seen |-> (beat_index == start_cursor.beat));
  beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && walk_beat_seen |-> (beat_index == walk_beat + 1'b1));

  // Bytes of each class on the beats of a chained walk from the grid's start
  // to its end. HARQ-ACK over the reserved set punctures CSI part 2 and
  // UL-SCH, so it is counted in the bytes of both punctured kinds.
  localparam int unsigned KINDS = 14;

  logic bytes_chained;
  logic [KINDS-1:0][GRID_W-1:0] bytes_seen;
  logic [KINDS-1:0][GRID_W-1:0] bytes_next;
  logic [GRID_W-1:0] total_r;
  logic [GRID_W-1:0] total_csi1;
  logic [GRID_W-1:0] total_csi2;
  logic [GRID_W-1:0] total_ulsch;
  logic bytes_match;

  always_comb begin
    bytes_next = bytes_seen;
    for (int b = 0; b < BEAT_BYTES; b++) bytes_next[beat_class[b]] = bytes_next[beat_class[b]] + 1'b1;
    total_r = GRID_W'(record.reserved[0]) + GRID_W'(record.reserved[1]);
    total_csi1 = GRID_W'(record.csi1[0]) + GRID_W'(record.csi1[1]);
    total_csi2 = GRID_W'(record.csi2[0]) + GRID_W'(record.csi2[1]);
    total_ulsch = grid_res - total_csi1 - total_csi2 - (record.ack_small ? '0 : total_r);
    bytes_match = (bytes_next[BYTE_CSI1] == GRID_W'(record.csi1[0]) * GRID_W'(qbytes)) &&
        (bytes_next[BYTE_CSI1_HOP1] == GRID_W'(record.csi1[1]) * GRID_W'(qbytes)) &&
        (bytes_next[BYTE_CSI2] + bytes_next[BYTE_CSI2_PUNCT] + bytes_next[BYTE_PUNCT_ACK1_CSI2_0] == GRID_W'(record.csi2[0]) * GRID_W'(qbytes)) &&
        (bytes_next[BYTE_CSI2_HOP1] + bytes_next[BYTE_PUNCT_ACK0_CSI2_1] + bytes_next[BYTE_PUNCT_ACK1_CSI2_1] ==
         GRID_W'(record.csi2[1]) * GRID_W'(qbytes)) &&
        (bytes_next[BYTE_ULSCH] + bytes_next[BYTE_ULSCH_PUNCT] + bytes_next[BYTE_ULSCH_PUNCT_ACK1] == total_ulsch * GRID_W'(qbytes)) &&
        (bytes_next[BYTE_ACK] == (record.ack_small ? '0 : GRID_W'(record.reserved[0]) * GRID_W'(qbytes))) &&
        (bytes_next[BYTE_ACK1] == (record.ack_small ? '0 : GRID_W'(record.reserved[1]) * GRID_W'(qbytes))) &&
        (bytes_next[BYTE_ULSCH_PUNCT] + bytes_next[BYTE_CSI2_PUNCT] + bytes_next[BYTE_PUNCT_ACK0_CSI2_1] ==
         (record.ack_small ? GRID_W'(record.ack[0]) * GRID_W'(qbytes) : '0)) &&
        (bytes_next[BYTE_ULSCH_PUNCT_ACK1] + bytes_next[BYTE_PUNCT_ACK1_CSI2_0] + bytes_next[BYTE_PUNCT_ACK1_CSI2_1] ==
         (record.ack_small ? GRID_W'(record.ack[1]) * GRID_W'(qbytes) : '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bytes_chained <= 1'b0;
      bytes_seen <= '0;
    end else if (stop) begin
      bytes_chained <= 1'b0;
    end else if (req_valid && req_ready) begin
      if (req_first) begin
        bytes_chained <= 1'b1;
        bytes_seen <= '0;
      end else if (req_cursor != saved_cursor) begin
        bytes_chained <= 1'b0;
      end
    end else if (beat_valid && beat_ready) begin
      bytes_seen <= bytes_next;
      if (beat_grid_end) bytes_chained <= 1'b0;
    end
  end

  class_bytes_kept :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_ready && beat_grid_end && bytes_chained |-> bytes_match);

  grid_end_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && beat_grid_end |-> (GRID_W'(beat_index) == (grid_last_byte >> BYTE_W)) && beat_walk_end);

endmodule

bind ly_uci_walk ly_uci_chk u_ly_uci_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_record(req_record),
    .req_qbytes(req_qbytes),
    .req_first(req_first),
    .req_origin(req_origin),
    .req_cursor(req_cursor),
    .req_ulsch(req_ulsch),
    .req_last(req_last),
    .stop(stop),
    .beat_valid(beat_valid),
    .beat_ready(beat_ready),
    .beat_index(beat_index),
    .beat_class(beat_class),
    .beat_cb_end(beat_cb_end),
    .beat_cb_end_byte(beat_cb_end_byte),
    .beat_walk_end(beat_walk_end),
    .beat_grid_end(beat_grid_end),
    .cursor_valid(cursor_valid),
    .cursor(cursor),
    .load(load),
    .walk_over(walk_over),
    .record(record),
    .qbytes(qbytes),
    .start_cursor(start_cursor),
    .last_block(last_block),
    .plan_valid(plan_valid),
    .plan_ready(plan_ready),
    .plan(plan),
    .grid_done(u_plan.grid_done),
    .leftover(u_plan.leftover),
    .cut_take(cut_take),
    .cut_chunk(cut_chunk),
    .cut_marks(cut_marks),
    .kept_res(kept_res),
    .block_end(block_end),
    .ulsch_left(ulsch_left),
    .cut_count(cut_count)
);
