// UCI writer: packs the extractor's six region streams into beats of the
// output area and writes them through the UCI requester. A code block's place
// in the area comes in on the block port ahead of its first beat, and once its
// last bytes have left the class packers the writer hands back where each class
// goes on. The room left in the buffer after the fetch's reservations is the
// fetch's credit, and each job tag counts its beats from the packers to their
// write responses, with flags for lost and failed writes.
module ly_uci_wr
  import ly_pkg::TAG_W;
  import ly_pkg::JOBS;
  import ly_uci_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic blk_valid,
    output logic blk_ready,
    // Only the checker reads the bounds
    // verilator lint_off UNUSEDSIGNAL
    input uci_block_t blk,
    // verilator lint_on UNUSEDSIGNAL

    input logic in_valid,
    output logic in_ready,
    input uci_beat_t in_beat,

    ly_wr_if.req wr,

    input logic reserve_valid,
    input logic [CREDIT_W-1:0] reserve_entries,
    output logic [ROOM_W-1:0] room,

    output logic closed_valid,
    output logic [TAG_W-1:0] closed_tag,
    output logic [OUT_CLASSES-1:0][ADDR_W-1:0] closed_next,

    input logic [TAG_W-1:0] query_tag,
    output logic [HELD_W-1:0] query_held,
    output logic query_lost,
    output logic query_write_err,

    input logic clear_valid,
    input logic [TAG_W-1:0] clear_tag,

    output logic write_error
);

  localparam int unsigned COUNT_SUM_W = ROOM_W + 1;

  // Current block
  logic block_open;
  logic closing;
  logic [TAG_W-1:0] block_tag;
  logic take;

  // Class packers
  logic [OUT_CLASSES-1:0][SLOT_W-1:0] need;
  // Only the checker reads the packers' own rule for taking a beat
  // verilator lint_off UNUSEDSIGNAL
  logic [OUT_CLASSES-1:0] fits;
  // verilator lint_on UNUSEDSIGNAL
  logic [OUT_CLASSES-1:0] holding;
  logic [OUT_CLASSES-1:0] slot_valid;
  logic [OUT_CLASSES-1:0] slot_ready;
  uci_out_beat_t [OUT_CLASSES-1:0] slot_beat;
  logic [OUT_CLASSES-1:0][ADDR_W-1:0] next_addr;
  logic [OUT_CLASSES-1:0][SLOT_W-1:0] slot_held;
  logic [PUSH_W-1:0] pushes;

  // Drain into the stage register, and from there into the buffer
  logic [CLASS_W-1:0] drain_last;
  logic [CLASS_W-1:0] drain_class;
  logic drain_any;
  logic drain;
  logic stage_valid;
  logic stage_free;
  logic [CLASS_W-1:0] stage_class;
  logic [TAG_W-1:0] stage_tag;
  uci_out_beat_t stage_beat;
  logic buf_ready;
  logic freed;

  // Credit
  logic [COUNT_SUM_W-1:0] occupied;
  logic [COUNT_SUM_W-1:0] reserved;
  logic [CREDIT_W-1:0] burst_pushed;
  logic [COUNT_SUM_W-1:0] spent;

  // Write responses and per-tag state
  logic done_valid;
  logic [TAG_W-1:0] done_tag;
  logic [RUN_W-1:0] done_beats;
  logic done_err;
  logic [HELD_W-1:0] held[JOBS];
  logic [JOBS-1:0] lost;
  logic [JOBS-1:0] write_err;

  // Block port. A block loads once the one ahead has left its packers, so the
  // per-tag counts never see two blocks' beats mixed. Its last beat can still
  // wait in the stage register, which keeps its own tag for the buffer.
  assign blk_ready = rst_n && !block_open && !closing;
  assign take = in_valid && in_ready;

  // A beat is taken only when every packer is empty after this cycle's drain.
  // We decide that from the counts, not from each packer's fits, to keep the
  // round-robin pick off the path to the extractor. A drain empties at most
  // one packer, and a packer that alone holds a beat is the one picked. Only a
  // block's last beat can leave two in a packer, so while a block is open no
  // packer holds two.
  always_comb begin
    for (int c = 0; c < OUT_CLASSES; c++) holding[c] = (slot_held[c] != '0);
  end

  assign in_ready = rst_n && block_open && ((holding & (holding - OUT_CLASSES'(1))) == '0) && ((holding == '0) || stage_free);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_open <= 1'b0;
      closing <= 1'b0;
    end else begin
      if (blk_valid && blk_ready) block_open <= 1'b1;
      else if (take && in_beat.last) block_open <= 1'b0;
      if (take && in_beat.last) closing <= 1'b1;
      else if (closing && (slot_held == '0)) closing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (blk_valid && blk_ready) block_tag <= blk.tag;
  end

  assign closed_valid = closing && (slot_held == '0);
  assign closed_tag   = block_tag;
  assign closed_next  = next_addr;

  for (genvar c = 0; c < OUT_CLASSES; c++) begin : g_class
    ly_uci_wr_pack u_pack (
        .clk(clk),
        .rst_n(rst_n),
        .load(blk_valid && blk_ready),
        .load_addr(blk.start[c]),
        .in_take(take),
        .in_count(in_beat.count[c]),
        .in_data(in_beat.data[c]),
        .in_last(in_beat.last),
        .need(need[c]),
        .fits(fits[c]),
        .out_valid(slot_valid[c]),
        .out_ready(slot_ready[c]),
        .out_beat(slot_beat[c]),
        .next_addr(next_addr[c]),
        .held(slot_held[c])
    );
  end

  always_comb begin
    pushes = '0;
    for (int c = 0; c < OUT_CLASSES; c++) pushes = pushes + PUSH_W'(need[c]);
    if (!take) pushes = '0;
  end

  // Drain, round-robin over the classes
  always_comb begin
    drain_any   = 1'b0;
    drain_class = '0;
    for (int step = OUT_CLASSES; step >= 1; step--) begin
      logic [CLASS_W:0] candidate;
      candidate = (CLASS_W + 1)'(drain_last) + (CLASS_W + 1)'(step);
      if (candidate >= (CLASS_W + 1)'(OUT_CLASSES)) candidate = candidate - (CLASS_W + 1)'(OUT_CLASSES);
      if (slot_valid[candidate[CLASS_W-1:0]]) begin
        drain_any   = 1'b1;
        drain_class = candidate[CLASS_W-1:0];
      end
    end
    for (int c = 0; c < OUT_CLASSES; c++) slot_ready[c] = stage_free && drain_any && (drain_class == CLASS_W'(c));
  end

  assign drain = drain_any && stage_free;

  always_ff @(posedge clk) begin
    if (!rst_n) drain_last <= CLASS_W'(OUT_CLASSES - 1);
    else if (drain) drain_last <= drain_class;
  end

  // Stage register. The pick and the beat mux end here, to keep them off the
  // buffer's tail compares.
  assign stage_free = !stage_valid || buf_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_class <= '0;
    end else begin
      if (stage_free) stage_valid <= drain_any;
      if (drain) stage_class <= drain_class;
    end
  end

  always_ff @(posedge clk) begin
    if (drain) begin
      stage_tag <= block_tag;
      stage_beat <= slot_beat[drain_class];
    end
  end

  ly_uci_wr_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_valid),
      .in_ready(buf_ready),
      .in_class(stage_class),
      .in_tag(stage_tag),
      .in_beat(stage_beat),
      .wr(wr),
      .freed(freed),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .done_beats(done_beats),
      .done_err(done_err)
  );

  // Credit. Every beat that leaves a packer spends one reserved entry, and the
  // burst's last beat gives back what its reservation did not spend.
  assign spent = in_beat.burst_end ? COUNT_SUM_W'(in_beat.credit) - COUNT_SUM_W'(burst_pushed) : COUNT_SUM_W'(pushes);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      reserved <= '0;
      burst_pushed <= '0;
    end else begin
      occupied <= occupied + COUNT_SUM_W'(pushes) - COUNT_SUM_W'(freed);
      reserved <= reserved + (reserve_valid ? COUNT_SUM_W'(reserve_entries) : '0) - (take ? spent : '0);
      if (take) burst_pushed <= in_beat.burst_end ? '0 : burst_pushed + CREDIT_W'(pushes);
    end
  end

  assign room = ROOM_W'(COUNT_SUM_W'(BUFFER_BEATS) - occupied - reserved);

  // Per-tag counts and flags. A beat counts for its tag from the cycle it
  // leaves its packer, because the block can close and look drained while the
  // beat still waits in the stage register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < JOBS; t++) held[t] <= '0;
      lost <= '0;
      write_err <= '0;
    end else begin
      for (int t = 0; t < JOBS; t++) begin
        held[t] <= held[t] + HELD_W'(drain && (block_tag == TAG_W'(t))) - ((done_valid && (done_tag == TAG_W'(t))) ? HELD_W'(done_beats) : '0);
        if (clear_valid && (clear_tag == TAG_W'(t))) begin
          lost[t] <= 1'b0;
          write_err[t] <= 1'b0;
        end else begin
          if (take && in_beat.lost && (block_tag == TAG_W'(t))) lost[t] <= 1'b1;
          if (done_valid && done_err && (done_tag == TAG_W'(t))) write_err[t] <= 1'b1;
        end
      end
    end
  end

  // Answers come a cycle after the tag
  always_ff @(posedge clk) begin
    query_held <= held[query_tag];
    query_lost <= lost[query_tag];
    query_write_err <= write_err[query_tag];
  end
  assign write_error = done_valid && done_err;

endmodule
