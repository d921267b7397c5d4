// Assertions for ly_uci: class counts over a job, reads inside the grid, UCI
// areas, the fetch's reservations and the hand-over of cursors
module ly_uci_top_chk
  import ly_pkg::*;
  import ly_uci_pkg::*;
  import ly_uci_out_pkg::uci_block_t;
  import ly_uci_out_pkg::OUT_CLASSES;
  import ly_uci_out_pkg::REGION_W;
  import ly_uci_out_pkg::credit_spare;
  import ly_uci_out_pkg::CREDIT_W;
#(
    parameter int unsigned SEQ_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Setup and walk start
    input logic set_done,
    input logic set_skip,
    input logic set_fresh,
    input logic set_first,
    input logic walk_start,
    input logic set_cursor_ok,
    input logic set_matched,
    input logic [SEQ_W-1:0] set_seq,
    // verilator lint_off UNUSEDSIGNAL
    input cb_t set_cb,
    input uci_record_t set_record,
    // verilator lint_on UNUSEDSIGNAL
    input logic [QBYTES_W-1:0] set_q,
    input logic walk_stop,
    input logic walking,
    input logic [UE_W-1:0] walk_ue,
    input logic walk_fresh,

    // Walker's cut stage
    input logic cut_take,
    // verilator lint_off UNUSEDSIGNAL
    input uci_chunk_t cut_chunk,
    // verilator lint_on UNUSEDSIGNAL
    input count_marks_t cut_marks,
    input logic [RANK_W-1:0] kept_res,

    // Fetch
    input logic fetch_valid,
    input logic fetch_ready,
    input logic [BEAT_W-1:0] fetch_beat,
    input logic [$clog2(BURST_MAX+1)-1:0] fetch_beats,
    input logic fetch_last,
    input logic [SEQ_W-1:0] fetch_seq,
    input logic [(1<<SEQ_W)-1:0] seq_aborted_now,
    input logic head_reserved,
    input logic fetch_take,
    input logic fetch_keep,
    input logic fetch_close,
    input logic fetch_skip_close,
    input logic fetch_cmd_pop,
    input logic [UCI_BYTES_W-1:0] beat_uci_bytes,
    input logic walk_reload,
    input logic reserve_valid,
    input logic [CREDIT_W-1:0] reserve_entries,

    // Input side
    input logic data_go,
    input logic stop_go,
    input logic llr_in_valid,
    input logic llr_in_uci,
    input logic llr_in_last,
    input logic [TAG_W-1:0] llr_in_tag,
    input logic [BUF_W-1:0] llr_in_buffer,
    input logic [SEQ_W:0] blocks,
    input logic [SEQ_W-1:0] in_seq,
    input logic [SEQ_W-1:0] queue_seq,
    input logic queue_burst_end,
    input logic [CREDIT_W-1:0] queue_credit,
    input logic [(1<<SEQ_W)-1:0] seq_fresh,
    input logic [TAG_W-1:0] in_tag,
    input logic [BUF_W-1:0] in_buffer,
    input logic [11:0] in_credit_open,

    // Writer blocks
    input logic blk_valid,
    input logic blk_ready,
    input uci_block_t blk,
    input logic wq_in_ready
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  localparam int unsigned SEQS = 1 << SEQ_W;
  localparam int unsigned GRID_W = 32;
  localparam int unsigned AREA_ADDR_W = ly_pkg::ADDR_W;

  // Fresh blocks find their own cursor while their UE's chain holds
  own_cursor :
  assert property (@(posedge clk) disable iff (!rst_n) set_done && set_fresh && !set_first && set_cursor_ok |-> set_matched);
  writer_block_room :
  assert property (@(posedge clk) disable iff (!rst_n) set_done && set_fresh |-> wq_in_ready);

  // Grid bounds and page of each block's commands
  logic [GRID_W-1:0] grid_res;
  logic [GRID_W-1:0] grid_last_beat[SEQS];
  logic [6:0] page_beat[SEQS];

  always_comb begin
    grid_res = '0;
    for (int l = 0; l < SYMBOLS_MAX; l++) if (SYMBOL_W'(l) < set_record.symbols) grid_res = grid_res + GRID_W'(set_record.data_res[l]);
  end

  always_ff @(posedge clk) begin
    if (set_done && !set_skip) begin
      grid_last_beat[set_seq] <= (GRID_W'(set_cb.llr_addr[4:0]) + grid_res * GRID_W'(set_q) - 1) >> 5;
      page_beat[set_seq] <= set_cb.llr_addr[11:5];
    end
  end

  command_size :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> (fetch_beats >= 1) && (fetch_beats <= ($bits(fetch_beats))'(BURST_MAX)));
  command_inside_grid :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> (GRID_W'(fetch_beat) + GRID_W'(fetch_beats) - 1 <= grid_last_beat[fetch_seq]));
  command_inside_page :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> (8'(7'(page_beat[fetch_seq] + fetch_beat[6:0])) + 8'(fetch_beats) <= 8'd128));
  command_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) fetch_valid && !fetch_ready |=> seq_aborted_now[$past(
      fetch_seq
  )] || (fetch_valid && $stable(
      {fetch_beat, fetch_beats, fetch_last, fetch_seq}
  )));

  // Credit: each first-load command reserves ceil(n / 32) + 5 entries for its
  // n UCI bytes, counted here from the walker's beats, before it is offered
  logic [15:0] command_bytes;
  logic [CREDIT_W-1:0] expected_credit[$];
  logic [15:0] closing_bytes;

  assign closing_bytes = command_bytes + (walk_reload ? 16'd0 : 16'(beat_uci_bytes));

  // The first command of a first load also holds the flush entries of the block
  logic first_command;
  logic [REGION_W-1:0] command_regions;
  logic [REGION_W-1:0] seq_regions[SEQS];
  logic [REGION_W-1:0] record_regions;
  logic [15:0] command_extra;

  // Regions of the area that the record's counts use
  always_comb begin
    record_regions = '0;
    for (int h = 0; h < HOPS; h++) begin
      if ((set_record.ack_small ? set_record.ack[h] : set_record.reserved[h]) != '0) record_regions = record_regions + 1'b1;
      if (set_record.csi1[h] != '0) record_regions = record_regions + 1'b1;
      if (set_record.csi2[h] != '0) record_regions = record_regions + 1'b1;
    end
  end

  assign command_extra = 16'(credit_spare(command_regions)) + (first_command ? 16'(command_regions) : 16'd0);

  always_ff @(posedge clk) begin
    if (walk_start) begin
      command_regions <= record_regions;
      seq_regions[set_seq] <= record_regions;
    end
  end
  always_ff @(posedge clk) begin
    if (!rst_n) first_command <= 1'b0;
    else if (walk_start) first_command <= 1'b1;
    else if (fetch_close || fetch_skip_close) first_command <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_bytes <= '0;
      expected_credit.delete();
    end else begin
      if (walk_stop) command_bytes <= '0;
      else if (fetch_close) command_bytes <= '0;
      else if (fetch_skip_close) command_bytes <= '0;
      else if (fetch_take && fetch_keep) command_bytes <= closing_bytes;
      if (fetch_close) expected_credit.push_back(walk_reload ? '0 : CREDIT_W'((closing_bytes + 16'd31) / 16'd32 + command_extra));
      else if (fetch_skip_close) expected_credit.push_back('0);
      if (fetch_cmd_pop && expected_credit.size() != 0) void'(expected_credit.pop_front());
    end
  end

  reservation_size :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_valid |-> (expected_credit.size() != 0) && (reserve_entries == expected_credit[0]));
  offered_after_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> head_reserved);

  // A block that ends normally has handed back every reservation but its last
  // burst's and its flush entries with its beats
  credit_returned :
  assert property (@(posedge clk) disable iff (!rst_n) data_go && llr_in_last && seq_fresh[in_seq] |->
      queue_burst_end && (in_credit_open == 12'(queue_credit) + 12'(seq_regions[in_seq])));
  stop_credit_fits :
  assert property (@(posedge clk) disable iff (!rst_n) stop_go |-> (in_credit_open < 12'(1 << CREDIT_W)));

  // Returned beats meet their own block's queue entries
  entry_of_block :
  assert property (@(posedge clk) disable iff (!rst_n) data_go |-> (queue_seq == in_seq) && (llr_in_tag == in_tag));
  stop_of_block :
  assert property (@(posedge clk) disable iff (!rst_n) stop_go |-> (llr_in_tag == in_tag) && (llr_in_buffer == in_buffer));
  // Every UCI beat, tails included, is one of the oldest block we hold, so
  // none waits for a block that the walker never took
  uci_beat_of_block :
  assert property (@(posedge clk) disable iff (!rst_n) llr_in_valid && llr_in_uci |->
      (blocks != '0) && (llr_in_tag == in_tag) && (llr_in_buffer == in_buffer));

  // UCI areas: every block of a job writes inside the extent its record gives
  logic [AREA_ADDR_W-1:0] area_base[JOBS];
  logic [AREA_ADDR_W-1:0] area_end[JOBS];
  logic [GRID_W-1:0] area_res;

  always_comb begin
    area_res = '0;
    for (int h = 0; h < HOPS; h++) begin
      area_res = area_res + GRID_W'(set_record.ack_small ? set_record.ack[h] : set_record.reserved[h]) + GRID_W'(set_record.csi1[h]) +
          GRID_W'(set_record.csi2[h]);
    end
  end

  always_ff @(posedge clk) begin
    if (set_done && set_first) begin
      area_base[set_cb.tag] <= set_record.out_addr;
      area_end[set_cb.tag]  <= set_record.out_addr + AREA_ADDR_W'(area_res * GRID_W'(set_q));
    end
  end

  block_area :
  assert property (@(posedge clk) disable iff (!rst_n) blk_valid && blk_ready |->
      (blk.area_base == area_base[blk.tag]) && (blk.area_end == area_end[blk.tag]));
  for (genvar c = 0; c < OUT_CLASSES; c++) begin : g_class
    block_start_inside :
    assert property (@(posedge clk) disable iff (!rst_n) blk_valid && blk_ready |->
        (blk.start[c] >= ((c == 0) ? blk.area_base : blk.limit[c-1])) && (blk.start[c] <= blk.limit[c]));
  end

  // Class REs of each hop's count over a job's first loads, kept per UE while its
  // chain of walks holds from the grid's start to its end
  logic [UES-1:0] chained;
  logic [HOPS-1:0][CLASSES-1:0][COUNT_W-1:0] marked[UES];
  logic [HOPS-1:0][CLASSES-1:0][COUNT_W-1:0] marked_next;
  logic [HOPS-1:0][CLASSES-1:0][COUNT_W-1:0] expected[UES];
  logic counting;

  assign counting = walking && walk_fresh && cut_take && !walk_stop;

  // A block that ends inside the grid's last chunk leaves the rest of it to the next
  logic walk_at_end;
  assign walk_at_end = cut_chunk.grid_last && (kept_res == cut_chunk.res);

  always_comb begin
    marked_next = marked[walk_ue];
    for (int c = 0; c < CLASSES; c++) begin
      for (int h = 0; h < HOPS; h++) marked_next[h][c] = marked_next[h][c] + COUNT_W'(count_res(cut_marks[c][h] & res_below(kept_res)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chained <= '0;
    end else begin
      if (set_done && set_fresh) begin
        if (set_first && !set_skip) begin
          chained[set_cb.ue] <= 1'b1;
          marked[set_cb.ue]  <= '0;
          for (int h = 0; h < HOPS; h++) begin
            expected[set_cb.ue][h][CLASS_R] <= set_record.reserved[h];
            expected[set_cb.ue][h][CLASS_CSI1] <= set_record.csi1[h];
            expected[set_cb.ue][h][CLASS_CSI2] <= set_record.csi2[h];
            expected[set_cb.ue][h][CLASS_ACK] <= set_record.ack_small ? set_record.ack[h] : '0;
          end
        end else if (set_skip) begin
          chained[set_cb.ue] <= 1'b0;
        end
      end
      if (walk_stop && walk_fresh) chained[walk_ue] <= 1'b0;
      if (counting) begin
        marked[walk_ue] <= marked_next;
        if (walk_at_end) chained[walk_ue] <= 1'b0;
      end
    end
  end

  class_counts_over_job :
  assert property (@(posedge clk) disable iff (!rst_n) counting && walk_at_end && chained[walk_ue] |-> (marked_next == expected[walk_ue]));

endmodule

bind ly_uci ly_uci_top_chk #(
    .SEQ_W(SEQ_W)
) u_ly_uci_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .set_done(set_done),
    .set_skip(set_skip),
    .set_fresh(set_fresh),
    .set_first(set_first),
    .walk_start(walk_start),
    .set_cursor_ok(set_cursor_ok),
    .set_matched(set_matched),
    .set_seq(set_seq),
    .set_cb(set_cb),
    .set_record(set_record),
    .set_q(set_q),
    .walk_stop(walk_stop),
    .walking(walking),
    .walk_ue(walk_ue),
    .walk_fresh(walk_fresh),
    .cut_take(u_walk.cut_take),
    .cut_chunk(u_walk.cut_chunk),
    .cut_marks(u_walk.cut_marks),
    .kept_res(u_walk.kept_res),
    .fetch_valid(walk.fetch_valid),
    .fetch_ready(walk.fetch_ready),
    .fetch_beat(walk.fetch_beat),
    .fetch_beats(walk.fetch_beats),
    .fetch_last(walk.fetch_last),
    .fetch_seq(fetch_seq),
    .seq_aborted_now(seq_aborted_now),
    .head_reserved(u_fetch.head_reserved),
    .fetch_take(u_fetch.take),
    .fetch_keep(u_fetch.keep),
    .fetch_close(u_fetch.close),
    .fetch_skip_close(u_fetch.skip_close),
    .fetch_cmd_pop(u_fetch.cmd_pop),
    .beat_uci_bytes(beat_uci_bytes),
    .walk_reload(walk_reload),
    .reserve_valid(reserve_valid),
    .reserve_entries(reserve_entries),
    .data_go(data_go),
    .stop_go(stop_go),
    .llr_in_valid(llr_in.valid),
    .llr_in_uci(llr_in.cb.uci),
    .llr_in_last(llr_in.last),
    .llr_in_tag(llr_in.cb.tag),
    .llr_in_buffer(llr_in.buffer),
    .blocks(blocks),
    .in_seq(in_seq),
    .queue_seq(queue_seq),
    .queue_burst_end(queue_burst_end),
    .queue_credit(queue_credit),
    .seq_fresh(seq_fresh),
    .in_tag(seq_tag[in_seq]),
    .in_buffer(seq_buffer[in_seq]),
    .in_credit_open(credit_open[in_seq]),
    .blk_valid(blk_valid),
    .blk_ready(blk_ready),
    .blk(blk),
    .wq_in_ready(wq_in_ready)
);
