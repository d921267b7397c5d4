// Assertions for ly_llrin
module ly_llrin_chk
  import ly_pkg::*;
  import ly_uci_pkg::uci_cursor_t;
(
    input logic clk,
    input logic rst_n,
    input logic dispatch_valid,
    input logic dispatch_ready,
    input cb_t dispatch_cb,
    input logic [BUF_W-1:0] dispatch_buffer,
    input logic abort_stage[STAGE_BUFFERS],
    input logic ar_valid,
    input logic ar_ready,
    input logic [ADDR_W-1:0] ar_addr,
    input logic [LEN_W-1:0] ar_len,
    input logic r_valid,
    input logic r_err,
    input logic llr_valid,
    input logic llr_ready,
    input logic llr_first,
    input logic llr_last,
    input logic llr_err,
    input logic [$clog2(LLRS_PER_CYCLE+1)-1:0] llr_count,
    input logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] llr_llr,
    input cb_t llr_cb,
    input logic [BUF_W-1:0] llr_buffer,
    input logic walk_req_valid,
    input logic walk_req_ready,
    input cb_t walk_req_cb,
    input logic [BUF_W-1:0] walk_req_buffer,
    input uci_cursor_t walk_req_cursor,
    input logic walk_fetch_valid,
    input logic walk_fetch_ready,
    input logic [ly_uci_pkg::BEAT_W-1:0] walk_fetch_beat,
    input logic [$clog2(BURST_MAX+1)-1:0] walk_fetch_beats,
    input logic walk_fetch_last,
    input logic reload_valid,
    input logic [BUF_W-1:0] reload_buffer,
    input uci_cursor_t reload_cursor,
    input logic [STAGE_BUFFERS-1:0] entry_req_done,
    input logic [ly_uci_pkg::BEAT_W-1:0] entry_issued[STAGE_BUFFERS],
    input logic [$clog2(QUOTA_RD_LLR+1)-1:0] outstanding,
    input logic [$clog2(QUOTA_RD_LLR*BURST_MAX+1)-1:0] credit,
    input logic issue,
    input logic [$clog2(BURST_MAX+1)-1:0] issue_beats,
    input logic rbuf_pop,
    input logic rbuf_full_write,
    input logic rbuf_out_overflow
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  localparam int unsigned COUNT_W = $clog2(LLRS_PER_CYCLE + 1);
  localparam int unsigned OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned ENTRIES = STAGE_BUFFERS;
  localparam int unsigned ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  // One more slot than the unit has entries, because a freed entry can take a
  // new block while the last beat of its old one waits in the output register
  localparam int unsigned SLOTS = ENTRIES + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BEATS_W = ly_uci_pkg::BEAT_W;
  // Tables span every value of their index, and the spare entries stay unused
  localparam int unsigned SLOT_RANGE = 1 << SLOT_W;
  localparam int unsigned ENTRY_RANGE = 1 << ENTRY_W;
  localparam int unsigned BUFFER_RANGE = 1 << BUF_W;

  // Blocks from dispatch to their last LLR beat, in dispatch order. Each
  // slot notes the unit's entry, which takes blocks round robin, to read how
  // many beats the entry issued once an abort cut its reads short.
  logic [SLOT_RANGE-1:0] slot_valid;
  logic [TAG_W-1:0] slot_tag[SLOT_RANGE];
  logic [C_W-1:0] slot_cb[SLOT_RANGE];
  logic [BUF_W-1:0] slot_buffer[SLOT_RANGE];
  logic [ENTRY_W-1:0] slot_entry[SLOT_RANGE];
  logic [BEATS_W-1:0] slot_total[SLOT_RANGE];
  logic [BEATS_W-1:0] slot_received[SLOT_RANGE];
  logic [SLOT_RANGE-1:0] slot_aborted;
  logic [SLOT_RANGE-1:0] slot_err;
  logic [SLOT_RANGE-1:0] slot_uci;
  logic [SLOT_RANGE-1:0] slot_walked;
  logic [SLOT_W-1:0] slot_open;
  logic [BEATS_W-1:0] slot_err_beats[SLOT_RANGE];
  logic [BEATS_W-1:0] slot_sent[SLOT_RANGE];
  logic [BEATS_W-1:0] slot_sent_err[SLOT_RANGE];
  logic [SLOT_W-1:0] slot_in;
  logic [SLOT_W-1:0] slot_rx;
  logic [SLOT_W:0] rx_left;
  logic [SLOT_W-1:0] slot_out;
  logic [ENTRY_W-1:0] entry_in;

  // The unit's entries and stage aborts, padded to their index range
  logic [ENTRY_RANGE-1:0] entry_done;
  logic [BEATS_W-1:0] entry_beats[ENTRY_RANGE];
  logic [BUFFER_RANGE-1:0] stage_abort;

  always_comb begin
    entry_done = '0;
    for (int i = 0; i < ENTRY_RANGE; i++) entry_beats[i] = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      entry_done[i] = entry_req_done[i];
      entry_beats[i] = entry_issued[i];
    end
    stage_abort = '0;
    for (int b = 0; b < STAGE_BUFFERS; b++) stage_abort[b] = abort_stage[b];
  end

  logic dispatch_clash;
  logic beat_orphan;
  logic beat_foreign;
  logic err_misplaced;
  logic tail_unaborted;
  logic short_unaborted;
  logic uci_beats_lost;
  logic uci_mark_wrong;

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [BEATS_W-1:0] block_beats(input cb_t cb);
    logic [OFFSET_W+E_W:0] last_byte;
    last_byte = (OFFSET_W + E_W + 1)'(cb.llr_addr[OFFSET_W-1:0]) + (OFFSET_W + E_W + 1)'(cb.e) - 1'b1;
    return BEATS_W'(last_byte >> OFFSET_W) + 1'b1;
  endfunction

  // A dispatch never names a buffer that a block still here holds
  always_comb begin
    dispatch_clash = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_valid[i] && slot_buffer[i] == dispatch_buffer) dispatch_clash = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_aborted <= '0;
      slot_err <= '0;
      slot_in <= '0;
      slot_rx <= '0;
      rx_left <= '0;
      slot_out <= '0;
      entry_in <= '0;
      beat_orphan <= 1'b0;
      beat_foreign <= 1'b0;
      err_misplaced <= 1'b0;
      tail_unaborted <= 1'b0;
      short_unaborted <= 1'b0;
      uci_beats_lost <= 1'b0;
      uci_mark_wrong <= 1'b0;
      slot_uci <= '0;
      slot_walked <= '0;
      slot_open <= '0;
      for (int i = 0; i < SLOT_RANGE; i++) begin
        slot_err_beats[i] <= '0;
        slot_sent[i] <= '0;
        slot_sent_err[i] <= '0;
        slot_tag[i] <= '0;
        slot_cb[i] <= '0;
        slot_buffer[i] <= '0;
        slot_entry[i] <= '0;
        slot_total[i] <= '0;
        slot_received[i] <= '0;
      end
    end else begin
      logic [SLOT_W-1:0] rx;
      logic [  SLOT_W:0] left;
      beat_orphan <= 1'b0;
      beat_foreign <= 1'b0;
      err_misplaced <= 1'b0;
      tail_unaborted <= 1'b0;
      short_unaborted <= 1'b0;
      uci_beats_lost <= 1'b0;
      uci_mark_wrong <= 1'b0;

      // The request side's block, whose walk request the walker may take
      if (walk_req_valid && walk_req_ready) slot_walked[slot_open] <= 1'b1;

      // Deadline stops of each block's own buffer
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_valid[i] && stage_abort[slot_buffer[i]]) slot_aborted[i] <= 1'b1;
      end

      // Read data belongs to the oldest block that has not had every beat it
      // issued. Blocks whose reads an abort cut to nothing are passed at once.
      rx = slot_rx;
      left = rx_left;
      for (int i = 0; i < SLOTS; i++) begin
        if (left != '0 && entry_done[slot_entry[rx]] && slot_received[rx] == entry_beats[slot_entry[rx]]) begin
          if (!slot_aborted[rx] && !slot_uci[rx] && entry_beats[slot_entry[rx]] != slot_total[rx]) short_unaborted <= 1'b1;
          rx = next_slot(rx);
          left = left - 1'b1;
        end
      end
      if (r_valid) begin
        if (!slot_valid[rx]) begin
          beat_orphan <= 1'b1;
        end else begin
          slot_received[rx] <= slot_received[rx] + 1'b1;
          if (r_err) slot_err[rx] <= 1'b1;
          if (r_err) slot_err_beats[rx] <= slot_err_beats[rx] + 1'b1;
        end
      end
      slot_rx <= rx;
      rx_left <= left + (SLOT_W + 1)'(dispatch_valid && dispatch_ready);

      // LLR beats in dispatch order, an error only on a block that read one.
      // A UCI block that was not stopped sends every beat it read, with as
      // many errored beats as came back.
      if (llr_valid && llr_ready) begin
        if (!slot_valid[slot_out] || llr_cb.tag != slot_tag[slot_out] || llr_cb.cb != slot_cb[slot_out] || llr_buffer != slot_buffer[slot_out])
          beat_foreign <= 1'b1;
        if (llr_cb.uci != (slot_uci[slot_out] && slot_walked[slot_out])) uci_mark_wrong <= 1'b1;
        if (llr_count != '0) begin
          slot_sent[slot_out] <= slot_sent[slot_out] + 1'b1;
          if (llr_err) slot_sent_err[slot_out] <= slot_sent_err[slot_out] + 1'b1;
        end
        if (llr_last) begin
          if (llr_count == '0 && !slot_aborted[slot_out]) tail_unaborted <= 1'b1;
          if (llr_count != '0 && !slot_uci[slot_out] && llr_err != slot_err[slot_out]) err_misplaced <= 1'b1;
          if (llr_count != '0 && slot_uci[slot_out] && (slot_sent[slot_out] + 1'b1 != slot_received[slot_out] ||
                                                         slot_sent_err[slot_out] + BEATS_W'(llr_err) != slot_err_beats[slot_out]))
            uci_beats_lost <= 1'b1;
          slot_valid[slot_out] <= 1'b0;
          slot_out <= next_slot(slot_out);
        end
      end

      if (dispatch_valid && dispatch_ready) begin
        slot_valid[slot_in] <= 1'b1;
        slot_tag[slot_in] <= dispatch_cb.tag;
        slot_cb[slot_in] <= dispatch_cb.cb;
        slot_buffer[slot_in] <= dispatch_buffer;
        slot_entry[slot_in] <= entry_in;
        slot_total[slot_in] <= block_beats(dispatch_cb);
        slot_received[slot_in] <= '0;
        slot_aborted[slot_in] <= stage_abort[dispatch_buffer];
        slot_err[slot_in] <= 1'b0;
        slot_uci[slot_in] <= dispatch_cb.uci;
        slot_walked[slot_in] <= 1'b0;
        slot_open <= slot_in;
        slot_err_beats[slot_in] <= '0;
        slot_sent[slot_in] <= '0;
        slot_sent_err[slot_in] <= '0;
        slot_in <= next_slot(slot_in);
        entry_in <= (entry_in == ENTRY_W'(ENTRIES - 1)) ? '0 : entry_in + 1'b1;
      end
    end
  end

  // Blocks in phase 1 here, each on its own staging buffer
  buffer_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid |-> int'(dispatch_buffer) < STAGE_BUFFERS);
  distinct_buffers :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid && dispatch_ready |-> !dispatch_clash);
  slot_room :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid && dispatch_ready |-> !slot_valid[slot_in]);
  // Read data, LLR beats and their marks stay with their own block
  data_has_block :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_orphan);
  dispatch_order :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_foreign);
  err_own_block :
  assert property (@(posedge clk) disable iff (!rst_n) !err_misplaced);
  tail_own_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !tail_unaborted);
  reads_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !short_unaborted);
  uci_beats_sent :
  assert property (@(posedge clk) disable iff (!rst_n) !uci_beats_lost);
  // A UCI block's beats carry cb.uci exactly when the walker took its
  // request, so a withdrawn block's tail passes ly_uci as a plain one
  uci_beats_walked :
  assert property (@(posedge clk) disable iff (!rst_n) !uci_mark_wrong);

  // UCI walk requests and fetch commands. The request side works on the block
  // of the latest dispatch, so we follow that block alone: its walk request
  // and, for a UCI block, the commands until the one with fetch_last.
  logic open_valid;
  logic open_uci;
  logic open_aborted;
  logic [BUF_W-1:0] open_buffer;
  logic [ADDR_W-1:0] open_base;
  logic request_owed;
  logic request_taken;
  cb_t request_cb;
  logic request_reload;
  uci_cursor_t request_cursor;
  logic issue_open;
  logic issue_command;
  logic [ADDR_W-1:0] command_addr;
  logic [LEN_W-1:0] command_len;
  logic fetch_take;
  logic [ADDR_W-1:0] fetch_addr;
  logic open_stopped;

  assign fetch_take = walk_fetch_valid && walk_fetch_ready;
  assign fetch_addr = open_base + (ADDR_W'(walk_fetch_beat) << OFFSET_W);
  assign open_stopped = open_aborted || stage_abort[open_buffer];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_uci <= 1'b0;
      open_aborted <= 1'b0;
      open_buffer <= '0;
      open_base <= '0;
      request_owed <= 1'b0;
      request_taken <= 1'b0;
      request_cb <= '0;
      request_reload <= 1'b0;
      request_cursor <= '0;
      issue_open <= 1'b0;
      issue_command <= 1'b0;
      command_addr <= '0;
      command_len <= '0;
    end else begin
      if (open_valid && stage_abort[open_buffer]) open_aborted <= 1'b1;
      if (open_valid && open_uci && (open_stopped || (fetch_take && walk_fetch_last))) open_valid <= 1'b0;
      if (walk_req_valid && walk_req_ready) begin
        request_owed  <= 1'b0;
        request_taken <= 1'b1;
      end else if (open_valid && open_stopped) begin
        request_owed <= 1'b0;
      end

      if (issue) begin
        issue_open <= 1'b1;
        issue_command <= fetch_take;
        command_addr <= fetch_addr;
        command_len <= LEN_W'(walk_fetch_beats - 1'b1);
      end else if (ar_valid && ar_ready) begin
        issue_open <= 1'b0;
      end

      if (dispatch_valid && dispatch_ready) begin
        open_valid <= 1'b1;
        open_uci <= dispatch_cb.uci;
        open_aborted <= stage_abort[dispatch_buffer];
        open_buffer <= dispatch_buffer;
        open_base <= {dispatch_cb.llr_addr[ADDR_W-1:OFFSET_W], OFFSET_W'(0)};
        request_owed <= dispatch_cb.uci;
        request_taken <= 1'b0;
        request_cb <= dispatch_cb;
        request_reload <= dispatch_cb.reload;
        request_cursor <= reload_cursor;
      end
    end
  end

  // Reload cursor beside its dispatch
  reload_cursor_beside :
  assert property (@(posedge clk) disable iff (!rst_n) reload_valid |-> dispatch_valid && dispatch_cb.uci && dispatch_cb.reload && reload_buffer == dispatch_buffer);
  reload_cursor_given :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid && dispatch_cb.uci && dispatch_cb.reload |-> reload_valid);

  // One walk request per UCI block, in dispatch order, withdrawn only by a deadline stop
  walk_request_single :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid && dispatch_ready && dispatch_cb.uci |-> !request_owed);
  walk_request_owed :
  assert property (@(posedge clk) disable iff (!rst_n) walk_req_valid |-> request_owed && !open_stopped);
  walk_request_fields :
  assert property (@(posedge clk) disable iff (!rst_n) walk_req_valid |-> walk_req_cb == request_cb && walk_req_buffer == open_buffer &&
                   (!request_reload || walk_req_cursor == request_cursor));
  walk_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) walk_req_valid && !walk_req_ready |=> walk_req_valid || stage_abort[open_buffer]);

  // Reads of a UCI block are its commands, each taken under the credit and
  // quota rules and sent as one AR inside its 4 KB page
  fetch_own_block :
  assert property (@(posedge clk) disable iff (!rst_n) walk_fetch_ready |-> open_valid && open_uci && request_taken && !open_stopped);
  fetch_length :
  assert property (@(posedge clk) disable iff (!rst_n) walk_fetch_valid |-> walk_fetch_beats != '0 && int'(walk_fetch_beats) <= BURST_MAX);
  fetch_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> int'(fetch_addr[11:0]) + int'(walk_fetch_beats) * BEAT_BYTES <= 4096);
  fetch_credit :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> int'(credit) >= int'(walk_fetch_beats) && int'(outstanding) < QUOTA_RD_LLR);
  fetch_is_issue :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> issue);
  uci_reads_by_command :
  assert property (@(posedge clk) disable iff (!rst_n) issue && open_valid && open_uci |-> fetch_take);
  issue_credit :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> int'(credit) >= int'(issue_beats) && issue_beats != '0);
  issue_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !issue_open);
  ar_has_issue :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> issue_open);
  ar_follows_command :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && issue_command |-> ar_addr == command_addr && ar_len == command_len);
  uci_ar_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && issue_command |-> (int'(ar_addr[11:0]) + (int'(ar_len) + 1) * BEAT_BYTES) <= 4096);
  credit_returned :
  assert property (@(posedge clk) disable iff (!rst_n) rbuf_pop |-> int'(credit) < QUOTA_RD_LLR * BURST_MAX);

  // Coverage of UCI blocks
  cover_uci_err_beat :
  cover property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_ready && llr_cb.uci && llr_err && llr_count != '0 && !llr_last);
  cover_uci_tail :
  cover property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_ready && llr_cb.uci && llr_count == '0);
  cover_fetch_page_end :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_take && int'(fetch_addr[11:0]) + int'(walk_fetch_beats) * BEAT_BYTES == 4096);
  cover_fetch_credit_wait :
  cover property (@(posedge clk) disable iff (!rst_n) walk_fetch_valid && open_valid && open_uci && request_taken && !open_stopped &&
                  int'(credit) < int'(walk_fetch_beats));
  cover_walk_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) walk_req_valid && !walk_req_ready ##1 !walk_req_valid);

  // Symmetric saturation never gives -32
  function automatic logic has_minus_32(input logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] values);
    logic found;
    found = 1'b0;
    for (int i = 0; i < LLRS_PER_CYCLE; i++) found = found || (values[i] == {1'b1, (CH_W - 1)'(0)});
    return found;
  endfunction

  // Read requests
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) ar_valid && !ar_ready |=> ar_valid && $stable(ar_addr) && $stable(ar_len));
  ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_addr[4:0] == '0);
  ar_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> (int'(ar_addr[11:0]) + (int'(ar_len) + 1) * BEAT_BYTES) <= 4096);
  ar_length :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> int'(ar_len) < BURST_MAX);
  quota :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding) <= QUOTA_RD_LLR);
  data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> outstanding != '0);
  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(credit) <= QUOTA_RD_LLR * BURST_MAX);
  return_space :
  assert property (@(posedge clk) disable iff (!rst_n) !rbuf_full_write);
  read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) !rbuf_out_overflow);

  // Dispatch
  nonzero_e :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid && dispatch_ready |-> dispatch_cb.e != '0);

  // LLR stream
  llr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) llr_valid && !llr_ready |=> llr_valid && $stable(
      llr_llr
  ) && $stable(
      llr_count
  ) && $stable(
      llr_first
  ) && $stable(
      llr_last
  ) && $stable(
      llr_err
  ));
  full_beats :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && !llr_last |-> llr_count == COUNT_W'(LLRS_PER_CYCLE));
  empty_only_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_count == '0 |-> llr_last && llr_err);
  err_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_err && !llr_cb.uci |-> llr_last);
  uci_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_cb.uci && llr_count != '0 |-> llr_count == COUNT_W'(LLRS_PER_CYCLE));
  uci_err_zero :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_cb.uci && llr_err |-> llr_llr == '0);
  saturated :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> !has_minus_32(llr_llr));
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ar_valid && !llr_valid && !dispatch_ready && !walk_req_valid && !walk_fetch_ready);

  // Coverage of the stream's shapes
  cover_first_last :
  cover property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_ready && llr_first && llr_last);
  cover_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_ready && llr_count == '0);
  cover_three_blocks :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(slot_valid) >= ENTRIES);

endmodule

bind ly_llrin ly_llrin_chk u_ly_llrin_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dispatch_valid(dispatch.valid),
    .dispatch_ready(dispatch.ready),
    .dispatch_cb(dispatch.cb),
    .dispatch_buffer(dispatch.buffer),
    .abort_stage(ctl.abort_stage),
    .ar_valid(rd.ar_valid),
    .ar_ready(rd.ar_ready),
    .ar_addr(rd.ar_addr),
    .ar_len(rd.ar_len),
    .r_valid(rd.r_valid),
    .r_err(rd.r_err),
    .llr_valid(llr.valid),
    .llr_ready(llr.ready),
    .llr_first(llr.first),
    .llr_last(llr.last),
    .llr_err(llr.err),
    .llr_count(llr.count),
    .llr_llr(llr.llr),
    .llr_cb(llr.cb),
    .llr_buffer(llr.buffer),
    .walk_req_valid(walk.req_valid),
    .walk_req_ready(walk.req_ready),
    .walk_req_cb(walk.req_cb),
    .walk_req_buffer(walk.req_buffer),
    .walk_req_cursor(walk.req_cursor),
    .walk_fetch_valid(walk.fetch_valid),
    .walk_fetch_ready(walk.fetch_ready),
    .walk_fetch_beat(walk.fetch_beat),
    .walk_fetch_beats(walk.fetch_beats),
    .walk_fetch_last(walk.fetch_last),
    .reload_valid(reload_cursor.valid),
    .reload_buffer(reload_cursor.buffer),
    .reload_cursor(reload_cursor.cursor),
    .entry_req_done(entry_req_done),
    .entry_issued(entry_issued),
    .outstanding(outstanding),
    .credit(credit),
    .issue(issue),
    .issue_beats(issue_beats),
    .rbuf_pop(rbuf_pop),
    .rbuf_full_write(u_rbuf.in_valid && u_rbuf.stored == ($clog2(QUOTA_RD_LLR * BURST_MAX + 1))'(QUOTA_RD_LLR * BURST_MAX)),
    .rbuf_out_overflow(u_rbuf.read_inflight && !u_rbuf.out_in_ready)
);
