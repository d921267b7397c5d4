// Assertions for ly_uci_wr: handshakes, buffer room and credit, and where the
// UCI beats may land
module ly_uci_out_chk
  import ly_pkg::TAG_W;
  import ly_pkg::LEN_W;
  import ly_pkg::BURST_MAX;
  import ly_uci_out_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic blk_valid,
    input logic blk_ready,
    input uci_block_t blk,
    input logic in_valid,
    input logic in_ready,
    input uci_beat_t in_beat,
    input logic aw_valid,
    input logic aw_ready,
    input logic [ADDR_W-1:0] aw_addr,
    input logic [LEN_W-1:0] aw_len,
    input logic w_valid,
    input logic w_ready,
    input logic [BEAT_BYTES-1:0] w_strb,
    input logic [BEAT_BYTES*UCI_W-1:0] w_data,
    input logic w_last,
    input logic reserve_valid,
    input logic [CREDIT_W-1:0] reserve_entries,
    input logic [ROOM_W-1:0] room,
    input logic [ROOM_W:0] occupied,
    input logic [ROOM_W:0] reserved,
    input logic [CREDIT_W-1:0] burst_pushed,
    input logic [PUSH_W-1:0] pushes,
    input logic take,
    input logic packers_fit,
    input logic [OUT_CLASSES-1:0][SLOT_W-1:0] packer_held,
    input logic block_open,
    input logic drain_any,
    input logic drain,
    input logic [CLASS_W-1:0] drain_class,
    input logic [CLASS_W-1:0] drain_last,
    input logic [CLASS_W-1:0] pick_class,
    input uci_out_beat_t drain_beat,
    input logic stage_valid,
    input logic [CLASS_W-1:0] stage_class,
    input logic [HELD_W-1:0] stage_held,
    input logic buf_ready,
    input logic append,
    input logic [CLASS_W-1:0] append_class,
    input logic [TAG_W-1:0] append_tag,
    input uci_out_beat_t append_beat,
    input logic [$clog2(UCI_QUOTA+1)-1:0] outstanding,
    input logic wdata_room,
    input logic read_pending,
    input logic clear_valid,
    input logic [TAG_W-1:0] clear_tag
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  // Bounds and tag of the current block, kept from its load
  logic [TAG_W-1:0] block_tag;
  logic [OUT_CLASSES-1:0][ADDR_W-1:0] block_limit;
  logic [ADDR_W-1:0] block_base;
  logic [ADDR_W-1:0] block_end;

  always_ff @(posedge clk) begin
    if (blk_valid && blk_ready) begin
      block_tag   <= blk.tag;
      block_limit <= blk.limit;
      block_base  <= blk.area_base;
      block_end   <= blk.area_end;
    end
  end

  // Strobed bytes of a beat leaving its packer. The checks below look at the
  // beat there rather than at the buffer, because the next block's bounds can
  // load while the beat waits in the stage register.
  logic [ADDR_W-1:0] low_byte;
  logic [ADDR_W-1:0] high_byte;
  logic [ADDR_W-1:0] region_base;
  logic [OUT_CLASSES-1:0][ADDR_W-1:0] mark;
  logic [OUT_CLASSES-1:0][TAG_W-1:0] mark_tag;
  logic [OUT_CLASSES-1:0] mark_valid;

  always_comb begin
    low_byte  = '0;
    high_byte = '0;
    for (int b = BEAT_BYTES - 1; b >= 0; b--) begin
      if (drain_beat.strb[b]) low_byte = {drain_beat.addr, BYTE_W'(b)};
    end
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (drain_beat.strb[b]) high_byte = {drain_beat.addr, BYTE_W'(b)};
    end
    region_base = (drain_class == CLASS_W'(OUT_ACK)) ? block_base : block_limit[drain_class-1'b1];
  end

  // A tag's marks go when the tag is cleared for its next job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_valid <= '0;
    end else begin
      for (int c = 0; c < OUT_CLASSES; c++) begin
        if (clear_valid && (mark_tag[c] == clear_tag)) mark_valid[c] <= 1'b0;
      end
      if (drain) begin
        mark_valid[drain_class] <= 1'b1;
        mark[drain_class] <= high_byte + 1'b1;
        mark_tag[drain_class] <= block_tag;
      end
    end
  end

  // A packer holding two beats
  logic packer_pair;

  always_comb begin
    packer_pair = 1'b0;
    for (int c = 0; c < OUT_CLASSES; c++) begin
      if (packer_held[c] > SLOT_W'(1)) packer_pair = 1'b1;
    end
  end

  // One-deep copy of the stage register
  logic staged;
  logic [CLASS_W-1:0] staged_class;
  logic [TAG_W-1:0] staged_tag;
  uci_out_beat_t staged_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged <= 1'b0;
    end else begin
      if (append) staged <= 1'b0;
      if (drain) begin
        staged <= 1'b1;
        staged_class <= drain_class;
        staged_tag <= block_tag;
        staged_beat <= drain_beat;
      end
    end
  end

  // Handshakes
  blk_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) blk_valid && !blk_ready |=> blk_valid && $stable(blk));
  in_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) in_valid && !in_ready |=> in_valid && $stable(in_beat));
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) aw_valid && !aw_ready |=> aw_valid && $stable({aw_addr, aw_len}));
  w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) w_valid && !w_ready |=> w_valid && $stable({w_strb, w_data, w_last}));
  // in_ready is gated by rst_n and block_open is not, which the edge that ends
  // a one-cycle reset samples. The sampled rst_n skips that edge alone.
  ready_as_packers :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> in_ready == (block_open && packers_fit));
  open_block_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) block_open |-> !packer_pair);
  no_beat_without_block :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> block_open);

  // Room and credit
  buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) (occupied + reserved) <= (ROOM_W + 1)'(BUFFER_BEATS));
  buffer_never_full_on_append :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> buf_ready);
  reserve_fits :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_valid |-> (reserve_entries <= room));
  reservation_covers_beat :
  assert property (@(posedge clk) disable iff (!rst_n) take && !in_beat.burst_end |-> (reserved >= (ROOM_W + 1)'(pushes)));
  reservation_covers_burst :
  assert property (@(posedge clk) disable iff (!rst_n) take && in_beat.burst_end |->
      ((ROOM_W + 1)'(burst_pushed) + (ROOM_W + 1)'(pushes) <= (ROOM_W + 1)'(in_beat.credit)) &&
      ((ROOM_W + 1)'(in_beat.credit) - (ROOM_W + 1)'(burst_pushed) <= reserved));

  // Output area: inside the job's area and the class's own region, and each
  // class's bytes in increasing order, never twice
  beat_has_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) drain |-> (drain_beat.strb != '0));
  beat_in_area :
  assert property (@(posedge clk) disable iff (!rst_n) drain |-> (low_byte >= block_base) && (high_byte < block_end));
  beat_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) drain |-> (low_byte >= region_base) && (high_byte < block_limit[drain_class]));
  class_bytes_once :
  assert property (@(posedge clk) disable iff (!rst_n) drain && mark_valid[drain_class] && (mark_tag[drain_class] == block_tag) |->
      (low_byte >= mark[drain_class]));

  // Stage register. The buffer must take exactly the beats that left the
  // packers, in order and each once, with the tag of the block they left.
  stage_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) drain |-> !staged || append);
  append_takes_stage :
  assert property (@(posedge clk) disable iff (!rst_n) append |->
      staged && (append_class == staged_class) && (append_tag == staged_tag) && (append_beat == staged_beat));
  stage_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n) drain_any && buf_ready |-> drain);
  stage_counted :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> (stage_held != '0));

  // Requester
  burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |->
      (aw_addr[BYTE_W-1:0] == '0) && (aw_len < LEN_W'(BURST_MAX)) &&
      (({1'b0, aw_addr[PAGE_W-1:0]} + ((PAGE_W + 1)'(aw_len) << BYTE_W)) <= (PAGE_W + 1)'((1 << PAGE_W) - BEAT_BYTES)));
  quota :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= $bits(outstanding)'(UCI_QUOTA));
  w_has_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> (w_strb != '0));
  w_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> wdata_room);

  // The class tables have OUT_CLASSES rows and a wider index, whose rows past
  // them read x in the RTL. The layout's equivalence proof relies on it.
  class_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drain_last < CLASS_W'(OUT_CLASSES)) && (pick_class < CLASS_W'(OUT_CLASSES)) && (drain_class < CLASS_W'(OUT_CLASSES)) &&
      (stage_class < CLASS_W'(OUT_CLASSES)));

endmodule

bind ly_uci_wr ly_uci_out_chk u_ly_uci_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .blk_valid(blk_valid),
    .blk_ready(blk_ready),
    .blk(blk),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_beat(in_beat),
    .aw_valid(wr.aw_valid),
    .aw_ready(wr.aw_ready),
    .aw_addr(wr.aw_addr),
    .aw_len(wr.aw_len),
    .w_valid(wr.w_valid),
    .w_ready(wr.w_ready),
    .w_strb(wr.w_strb),
    .w_data(wr.w_data),
    .w_last(wr.w_last),
    .reserve_valid(reserve_valid),
    .reserve_entries(reserve_entries),
    .room(room),
    .occupied(occupied),
    .reserved(reserved),
    .burst_pushed(burst_pushed),
    .pushes(pushes),
    .take(take),
    .packers_fit(&fits),
    .packer_held(slot_held),
    .block_open(block_open),
    .drain_any(drain_any),
    .drain(drain),
    .drain_class(drain_class),
    .drain_last(drain_last),
    .pick_class(u_buf.pick_q),
    .drain_beat(slot_beat[drain_class]),
    .stage_valid(stage_valid),
    .stage_class(stage_class),
    .stage_held(held[stage_tag]),
    .buf_ready(buf_ready),
    .append(u_buf.append),
    .append_class(u_buf.in_class),
    .append_tag(u_buf.in_tag),
    .append_beat(u_buf.in_beat),
    .outstanding(u_buf.outstanding),
    .wdata_room(u_buf.wdata_room_unused),
    .read_pending(u_buf.read_pending),
    .clear_valid(clear_valid),
    .clear_tag(clear_tag)
);
