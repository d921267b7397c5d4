// Assertions for ly_harq, bound to every instance
module ly_harq_chk
  import ly_pkg::*;
#(
    // Writes in flight, as many as the writer's list holds
    parameter int unsigned OPEN_MAX = 16
) (
    input logic clk,
    input logic rst_n,

    // Block handoff
    input logic phase2_valid,
    input logic phase2_ready,
    input cb_t phase2_cb,
    input logic [BUF_W-1:0] phase2_buffer,
    input logic [GCTX_W-1:0] phase2_ctx,
    input err_e phase2_err,
    input logic loaded_valid,
    input logic loaded_ready,
    input cb_t loaded_cb,
    input logic [BUF_W-1:0] loaded_buffer,
    input logic [GCTX_W-1:0] loaded_ctx,
    input err_e loaded_err,
    input logic sbdone_valid,
    input logic sbdone_ready,
    input logic [TAG_W-1:0] sbdone_tag,
    input logic [C_W-1:0] sbdone_cb,
    input err_e sbdone_err,
    input logic sbdone_start,
    input logic [TAG_W-1:0] sbdone_start_tag,
    input logic [C_W-1:0] sbdone_start_cb,
    input logic load_we,
    input logic load_done,

    // Soft-buffer traffic
    input logic ar_valid,
    input logic ar_ready,
    input logic [ADDR_W-1:0] ar_addr,
    input logic [LEN_W-1:0] ar_len,
    input logic r_valid,
    input logic aw_valid,
    input logic aw_ready,
    input logic [ADDR_W-1:0] aw_addr,
    input logic [LEN_W-1:0] aw_len,
    input logic w_valid,
    input logic w_ready,
    input logic [DATA_W-1:0] w_data,
    input logic [STRB_W-1:0] w_strb,
    input logic w_last,
    input logic b_valid,

    // Block in phase 2 and its window
    input logic [TAG_W-1:0] block_tag,
    input logic [C_W-1:0] block_cb,
    input logic [ADDR_W-1:0] window_lo,
    input logic [ADDR_W-1:0] window_hi,
    input logic [ADDR_W-1:0] block_sb_addr,
    input logic [NCB_W-1:0] block_ncb,
    input logic block_nibbles,
    input logic engines_start,
    input logic sb_pop,
    input logic col_push,
    input logic col_room,
    input logic wr_push,
    input logic [5:0] wr_free,

    // Pointer table update, as decided and as written a cycle later
    input logic table_store,
    input logic [TAG_W-1:0] table_tag,
    input logic table_write_err,
    input logic table_wr,
    input logic [UE_W+HARQ_W-1:0] table_wr_index,

    // Job state and job ends from the writer
    input logic pair_room,
    input logic arrive_open,
    input logic [C_W-1:0] arrive_next,
    input logic job_read,
    input logic [2*NCB_W+1:0] job_fields,
    input logic block_busy,
    input logic table_rd,
    input logic [UE_W+HARQ_W-1:0] lookup_index,
    input logic end_valid,
    input logic [TAG_W-1:0] end_tag,
    input logic end_drop,
    input logic [UE_W+HARQ_W-1:0] end_index,

    // Both lookups of a job's process
    input logic start_answer,
    input logic [TAG_W-1:0] start_tag,
    input logic start_flush,
    input logic first_compare,
    input logic first_flush,

    // Overlap check between the reader's next burst and the writes in flight
    input logic [ADDR_W-6:0] check_lo,
    input logic [ADDR_W-6:0] check_hi,
    input logic list_valid[OPEN_MAX],
    input logic [ADDR_W-6:0] list_lo[OPEN_MAX],
    input logic [ADDR_W-6:0] list_hi[OPEN_MAX],
    input logic list_take,
    input logic overlap
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned OPEN_W = $clog2(OPEN_MAX);
  localparam int unsigned RETURN_BEATS = QUOTA_RD_SB * BURST_MAX;
  localparam int unsigned BEAT_ADDR_W = ADDR_W - 5;

  // A burst stays inside one 4 KB page and one 16-beat limit
  function automatic logic burst_legal(input logic [11:5] page_beat, input logic [LEN_W-1:0] len);
    logic [12:0] first;
    logic [12:0] last;
    first = {1'b0, page_beat, 5'd0};
    last  = first + ((13'(len) + 13'd1) << 5) - 13'd1;
    return (len < LEN_W'(BURST_MAX)) && (last < 13'(PAGE_BYTES));
  endfunction

  function automatic logic in_window(input logic [ADDR_W-1:0] addr, input logic [LEN_W-1:0] len);
    logic [ADDR_W:0] burst_end;
    burst_end = (ADDR_W + 1)'(addr) + (((ADDR_W + 1)'(len) + 1'b1) << 5);
    return (addr >= window_lo) && (burst_end <= (ADDR_W + 1)'(window_hi));
  endfunction

  // The block's own soft buffer, 32 * ceil(Ncb / 32) bytes, or 32 * ceil(Ncb / 64) in the 4-bit format
  function automatic logic in_extent(input logic [ADDR_W-1:0] addr, input logic [LEN_W-1:0] len);
    logic [ADDR_W:0] burst_end;
    logic [ADDR_W:0] extent_end;
    burst_end  = (ADDR_W + 1)'(addr) + (((ADDR_W + 1)'(len) + 1'b1) << 5);
    extent_end = (ADDR_W + 1)'(block_sb_addr) + ((((ADDR_W + 1)'(block_ncb) + (block_nibbles ? 63 : 31)) >> (block_nibbles ? 6 : 5)) << 5);
    return (addr >= block_sb_addr) && (burst_end <= extent_end);
  endfunction

  // Reset: nothing offered or accepted
  reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !(phase2_ready || loaded_valid || sbdone_valid || load_we || load_done || ar_valid || aw_valid || w_valid));

  // Buffer and context indices name a staging buffer and a context that exist
  index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) phase2_valid |-> int'(phase2_buffer) < STAGE_BUFFERS && int'(phase2_ctx) < CTX_ALL);

  // Handshakes hold until taken
  phase2_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (phase2_valid && !phase2_ready) |=> (phase2_valid && $stable(
      {phase2_cb, phase2_buffer, phase2_ctx, phase2_err}
  )));
  loaded_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (loaded_valid && !loaded_ready) |=> (loaded_valid && $stable(
      {loaded_cb, loaded_buffer, loaded_ctx, loaded_err}
  )));
  sbdone_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (sbdone_valid && !sbdone_ready) |=> (sbdone_valid && $stable(
      {sbdone_tag, sbdone_cb, sbdone_err}
  )));
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (ar_valid && !ar_ready) |=> (ar_valid && $stable({ar_addr, ar_len})));
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (aw_valid && !aw_ready) |=> (aw_valid && $stable({aw_addr, aw_len})));
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (w_valid && !w_ready) |=> (w_valid && $stable({w_data, w_strb, w_last})));
  sbdone_error_code :
  assert property (@(posedge clk) disable iff (!rst_n) sbdone_valid |-> (sbdone_err == ERR_NONE || sbdone_err == ERR_SB_WRITE));

  // Bursts stay in their page and in the block's window
  ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> burst_legal(ar_addr[11:5], ar_len));
  aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> burst_legal(aw_addr[11:5], aw_len));
  ar_window :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> in_window(ar_addr, ar_len));
  aw_window :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> in_window(aw_addr, aw_len));
  ar_extent :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> in_extent(ar_addr, ar_len));
  aw_extent :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> in_extent(aw_addr, aw_len));

  // Writes waiting for B, in order, with the block that wrote them
  logic open_valid[OPEN_MAX];
  logic [BEAT_ADDR_W-1:0] open_lo[OPEN_MAX];
  logic [BEAT_ADDR_W-1:0] open_hi[OPEN_MAX];
  logic [TAG_W-1:0] open_tag[OPEN_MAX];
  logic [C_W-1:0] open_cb[OPEN_MAX];
  logic [OPEN_W-1:0] open_head;
  logic [OPEN_W-1:0] open_tail;
  logic [OPEN_W:0] open_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_head  <= '0;
      open_tail  <= '0;
      open_count <= '0;
      for (int unsigned i = 0; i < OPEN_MAX; i++) open_valid[i] <= 1'b0;
    end else begin
      if (aw_valid && aw_ready) begin
        open_valid[open_tail] <= 1'b1;
        open_lo[open_tail] <= aw_addr[ADDR_W-1:5];
        open_hi[open_tail] <= aw_addr[ADDR_W-1:5] + BEAT_ADDR_W'(aw_len);
        open_tag[open_tail] <= block_tag;
        open_cb[open_tail] <= block_cb;
        open_tail <= open_tail + 1'b1;
      end
      if (b_valid) begin
        open_valid[open_head] <= 1'b0;
        open_head <= open_head + 1'b1;
      end
      open_count <= open_count + (OPEN_W + 1)'(aw_valid && aw_ready) - (OPEN_W + 1)'(b_valid);
    end
  end

  logic read_overlaps;
  logic block_open;
  logic job_open;

  always_comb begin
    read_overlaps = 1'b0;
    block_open = 1'b0;
    job_open = 1'b0;
    for (int unsigned i = 0; i < OPEN_MAX; i++) begin
      if (open_valid[i] && open_lo[i] <= ar_addr[ADDR_W-1:5] + BEAT_ADDR_W'(ar_len) && ar_addr[ADDR_W-1:5] <= open_hi[i]) read_overlaps = 1'b1;
      if (open_valid[i] && open_tag[i] == sbdone_tag && open_cb[i] == sbdone_cb) block_open = 1'b1;
      if (open_valid[i] && open_tag[i] == table_tag) job_open = 1'b1;
    end
  end

  b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> open_count != '0);
  open_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) open_count < (OPEN_W + 1)'(OPEN_MAX));

  // A read never passes a write to the same beats
  no_read_over_open_write :
  assert property (@(posedge clk) disable iff (!rst_n) (ar_valid && ar_ready) |-> !read_overlaps);

  // The writer's list entries have no reset and are written on AW take. A
  // wrong entry widens or narrows the overlap answer in ways the reads seldom
  // meet, so we compare each entry with the bursts seen on the AW port.
  logic list_differs;

  always_comb begin
    list_differs = 1'b0;
    for (int unsigned i = 0; i < OPEN_MAX; i++) begin
      if (list_valid[i] != open_valid[i]) list_differs = 1'b1;
      if (open_valid[i] && (list_lo[i] != open_lo[i] || list_hi[i] != open_hi[i])) list_differs = 1'b1;
    end
  end

  list_as_open_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !list_differs);

  // The writer's overlap answer, split into a compare per possible last beat, against the whole compare
  // with the reader's planned last beat
  logic overlap_whole;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overlap_whole <= 1'b0;
    end else begin
      overlap_whole <= list_take;
      for (int unsigned i = 0; i < OPEN_MAX; i++) begin
        if (list_valid[i] && list_lo[i] <= check_hi && check_lo <= list_hi[i]) overlap_whole <= 1'b1;
      end
    end
  end

  overlap_as_whole_compare :
  assert property (@(posedge clk) disable iff (!rst_n) overlap == overlap_whole);

  // Reports and the table wait for every write response
  sbdone_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n) sbdone_valid |-> !block_open);
  table_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n) table_store |-> (!job_open && !table_write_err));

  // A first load needs room to pair its report, and continues its tag's open job in index order
  logic first_load;

  assign first_load = phase2_valid && phase2_ready && !phase2_cb.reload;

  first_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) first_load |-> pair_room);
  start_is_first_load :
  assert property (@(posedge clk) disable iff (!rst_n) sbdone_start == first_load);
  start_names_block :
  assert property (@(posedge clk) disable iff (!rst_n) sbdone_start |-> sbdone_start_tag == phase2_cb.tag && sbdone_start_cb == phase2_cb.cb);

  // Every start gets exactly one report, whatever errors its CB meets, and reports come in the
  // order of the starts because blocks pass phase 2 one at a time and marks leave in order
  localparam int unsigned STARTS_MAX = 64;
  localparam int unsigned STARTS_W = $clog2(STARTS_MAX);

  logic [TAG_W-1:0] started_tag[STARTS_MAX];
  logic [C_W-1:0] started_cb[STARTS_MAX];
  logic [STARTS_W-1:0] started_head;
  logic [STARTS_W-1:0] started_tail;
  logic [STARTS_W:0] started_count;
  logic report_take;

  assign report_take = sbdone_valid && sbdone_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_head  <= '0;
      started_tail  <= '0;
      started_count <= '0;
    end else begin
      if (sbdone_start) begin
        started_tag[started_tail] <= sbdone_start_tag;
        started_cb[started_tail] <= sbdone_start_cb;
        started_tail <= started_tail + 1'b1;
      end
      if (report_take) started_head <= started_head + 1'b1;
      started_count <= started_count + (STARTS_W + 1)'(sbdone_start) - (STARTS_W + 1)'(report_take);
    end
  end

  starts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) started_count < (STARTS_W + 1)'(STARTS_MAX));
  report_of_started_block :
  assert property (@(posedge clk) disable iff (!rst_n) sbdone_valid |->
      (started_count != '0) && (sbdone_tag == started_tag[started_head]) && (sbdone_cb == started_cb[started_head]));
  job_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) first_load && arrive_open |-> phase2_cb.cb >= arrive_next);

  // The job fields have no reset, so a block may read them only after its job's first block wrote them
  job_next_written :
  assert property (@(posedge clk) disable iff (!rst_n) first_load && arrive_open |-> !$isunknown(arrive_next));
  job_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) job_read |-> !$isunknown(job_fields));

  // A job ends after its last block left phase 2, and before another job can use its process
  end_after_phase2 :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> !(block_busy && block_tag == end_tag));
  end_apart_from_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) end_drop |-> !(table_rd && lookup_index == end_index));
  end_apart_from_store :
  assert property (@(posedge clk) disable iff (!rst_n) end_drop |-> !(table_wr && table_wr_index == end_index));

  // No job looks up a process while an earlier job on it, under another tag, has not been ended
  logic looked_up[JOBS];
  logic [UE_W+HARQ_W-1:0] looked_up_index[JOBS];
  logic process_unended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < JOBS; t++) looked_up[t] <= 1'b0;
    end else begin
      if (end_valid) looked_up[end_tag] <= 1'b0;
      if (table_rd) begin
        looked_up[block_tag] <= 1'b1;
        looked_up_index[block_tag] <= lookup_index;
      end
    end
  end

  always_comb begin
    process_unended = 1'b0;
    for (int t = 0; t < JOBS; t++) begin
      if (looked_up[t] && looked_up_index[t] == lookup_index && TAG_W'(t) != block_tag) process_unended = 1'b1;
    end
  end

  lookup_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) table_rd |-> !process_unended);

  // The lookup at the job's start and the one of its first block in phase 2
  // find the same flush. A block handed over right after a reset can come
  // without a start lookup, so only a job that had one is compared.
  logic start_known  [JOBS];
  logic start_flushed[JOBS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < JOBS; t++) start_known[t] <= 1'b0;
    end else begin
      if (end_valid) start_known[end_tag] <= 1'b0;
      if (start_answer) start_known[start_tag] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_answer) start_flushed[start_tag] <= start_flush;
  end

  start_lookup_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) first_compare && start_known[block_tag] |-> first_flush == start_flushed[block_tag]);

  // Read data is always taken: the return buffer never holds more than it reserved
  logic [$clog2(RETURN_BEATS+1)-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n || engines_start) held <= '0;
    else held <= held + ($bits(held))'(r_valid) - ($bits(held))'(sb_pop);
  end

  return_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) held <= ($bits(held))'(RETURN_BEATS));
  return_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) sb_pop |-> (held != '0 || r_valid));

  // The stream issues only what the column and write queues can take
  column_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) col_push |-> col_room);
  write_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_push |-> wr_free != '0);

endmodule

bind ly_harq ly_harq_chk u_ly_harq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase2_valid(phase2.valid),
    .phase2_ready(phase2.ready),
    .phase2_cb(phase2.cb),
    .phase2_buffer(phase2.buffer),
    .phase2_ctx(phase2.ctx),
    .phase2_err(phase2.err),
    .loaded_valid(loaded.valid),
    .loaded_ready(loaded.ready),
    .loaded_cb(loaded.cb),
    .loaded_buffer(loaded.buffer),
    .loaded_ctx(loaded.ctx),
    .loaded_err(loaded.err),
    .sbdone_valid(sbdone.valid),
    .sbdone_ready(sbdone.ready),
    .sbdone_tag(sbdone.tag),
    .sbdone_cb(sbdone.cb),
    .sbdone_err(sbdone.err),
    .sbdone_start(sbdone.start),
    .sbdone_start_tag(sbdone.start_tag),
    .sbdone_start_cb(sbdone.start_cb),
    .load_we(load.we),
    .load_done(load.done),
    .ar_valid(rd.ar_valid),
    .ar_ready(rd.ar_ready),
    .ar_addr(rd.ar_addr),
    .ar_len(rd.ar_len),
    .r_valid(rd.r_valid),
    .aw_valid(wr.aw_valid),
    .aw_ready(wr.aw_ready),
    .aw_addr(wr.aw_addr),
    .aw_len(wr.aw_len),
    .w_valid(wr.w_valid),
    .w_ready(wr.w_ready),
    .w_data(wr.w_data),
    .w_strb(wr.w_strb),
    .w_last(wr.w_last),
    .b_valid(wr.b_valid),
    .block_tag(cb.tag),
    .block_cb(cb.cb),
    .window_lo({window_lo, 5'b0}),
    .window_hi({window_hi, 5'b0}),
    .block_sb_addr(cb.sb_addr),
    .block_ncb(cb.ncb),
    .block_nibbles(nibbles),
    .engines_start(engines_start),
    .sb_pop(sb_pop),
    .col_push(col_push),
    .col_room(col_room_unused),
    .wr_push(wr_push),
    .wr_free(wr_free),
    .table_store(store),
    .table_tag(done_data.tag),
    .table_write_err(done_write_err),
    .table_wr(table_wr),
    .table_wr_index(table_wr_index),
    .pair_room(sbdone.room),
    .arrive_open(job_open[phase2.cb.tag]),
    .arrive_next(job_next[phase2.cb.tag]),
    .job_read(state == LOOKUP_DATA && !first && err == ERR_NONE),
    .job_fields({job_old[cb.tag], job_new[cb.tag], job_combined[cb.tag], job_flush[cb.tag]}),
    .block_busy(state != IDLE && !cb.reload),
    .table_rd(table_rd),
    .lookup_index(cb_index),
    .end_valid(end_valid),
    .end_tag(end_tag),
    .end_drop(end_valid && !end_clean),
    .end_index(end_index),
    .start_answer(lookup.rsp_valid),
    .start_tag(lookup.rsp_tag),
    .start_flush(lookup.rsp_flush),
    .first_compare(state == LOOKUP_DATA && first),
    .first_flush(shape_flush),
    .check_lo(check_lo),
    .check_hi(u_rd.plan_last[ADDR_W-6:0]),
    .list_valid(u_wr.list_valid),
    .list_lo(u_wr.list_lo),
    .list_hi(u_wr.list_hi),
    .list_take(u_wr.aw_take),
    .overlap(overlap)
);
