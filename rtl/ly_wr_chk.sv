// Assertions for the result writer
module ly_wr_chk
  import ly_pkg::*;
  import ly_wr_pkg::*;
#(
    parameter int unsigned PAIR_ENTRIES = 32,
    // Cycles an entry may hold a result without its report. The report only waits for the
    // CB's soft-buffer write responses, so this is far above any memory latency.
    parameter int unsigned REPORT_WAIT_MAX = 65536
) (
    input logic clk,
    input logic rst_n,

    // Jobs in fetch order
    input logic              job_valid,
    input logic              job_ready,
    input logic [ TAG_W-1:0] job_tag,
    input logic [  UE_W-1:0] job_ue,
    input logic [ADDR_W-1:0] job_res_base,
    input logic [ADDR_W-1:0] job_res_limit,

    // Inputs from the decoder, scheduler and loader
    input logic                            dec_valid,
    input logic                            dec_ready,
    input logic [               TAG_W-1:0] dec_tag,
    input logic [                 C_W-1:0] dec_cb,
    input logic                            fail_valid,
    input logic                            fail_ready,
    input logic [               TAG_W-1:0] fail_tag,
    input logic [                 C_W-1:0] fail_cb,
    input logic                            sb_valid,
    input logic                            sb_ready,
    input logic [               TAG_W-1:0] sb_tag,
    input logic [                 C_W-1:0] sb_cb,
    input logic                            hd_valid,
    input logic                            hd_ready,
    input logic [               TAG_W-1:0] hd_tag,
    input logic [                 C_W-1:0] hd_cb,
    input logic [$clog2(BEAT_BYTES+1)-1:0] hd_bytes,
    input logic                            hd_last,

    // Results port
    input logic              aw_valid,
    input logic              aw_ready,
    input logic [ADDR_W-1:0] aw_addr,
    input logic [ LEN_W-1:0] aw_len,
    input logic              w_valid,
    input logic              w_ready,
    input logic [DATA_W-1:0] w_data,
    input logic [STRB_W-1:0] w_strb,
    input logic              w_last,
    input logic              b_valid,

    // Burst grants inside the port
    input logic grant,
    input logic [1:0] grant_source,
    input logic [ADDR_W-1:0] grant_addr,
    input logic [BEAT_INDEX_W-1:0] grant_len,
    input logic [TAG_W-1:0] grant_tag,
    input logic grant_drop,

    // Tag release
    input logic             free_valid,
    input logic [TAG_W-1:0] free_tag,
    input logic [ UE_W-1:0] free_ue,

    // Pairing table: loads started, entries opened, events matched and job ends
    input logic sb_start,
    input logic sb_room,
    input logic opening,
    input logic [TAG_W-1:0] opening_tag,
    input logic [C_W-1:0] opening_cb,
    input logic free_found,
    input logic pend_valid[PAIR_ENTRIES],
    input logic [TAG_W-1:0] pend_tag[PAIR_ENTRIES],
    input logic [C_W-1:0] pend_cb[PAIR_ENTRIES],
    input logic pend_has_result[PAIR_ENTRIES],
    input logic pend_has_report[PAIR_ENTRIES],
    input logic match_fire,
    input logic event_is_sb,
    input logic event_loaded,
    input logic event_hit,
    input logic [$clog2(PAIR_ENTRIES+1)-1:0] blocks_open,
    input logic pair_done,
    input logic end_valid,
    input logic [TAG_W-1:0] end_tag,

    // UCI state of the tags, cleared once per UCI job as its completion is built
    input logic job_uci,
    input logic uci_clear_valid,
    input logic [TAG_W-1:0] uci_clear_tag,
    input logic uci_incomplete
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  // Shadow of the result windows and of the completion order
  logic [ADDR_W-1:0] shadow_base[JOBS];
  logic [ADDR_W-1:0] shadow_limit[JOBS];
  logic [TAG_W-1:0] shadow_order[UES][TAGS_PER_UE];
  logic [1:0] shadow_head[UES];
  logic [2:0] shadow_count[UES];
  logic job_take;

  assign job_take = job_valid && job_ready;

  always_ff @(posedge clk) begin
    if (job_take) begin
      shadow_base[job_tag] <= job_res_base;
      shadow_limit[job_tag] <= job_res_limit;
      shadow_order[job_ue][2'(shadow_head[job_ue]+2'(shadow_count[job_ue]))] <= job_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) begin
        shadow_head[u]  <= '0;
        shadow_count[u] <= '0;
      end
    end else begin
      for (int u = 0; u < UES; u++) begin
        logic push;
        logic pop;
        push = job_take && (job_ue == UE_W'(u));
        pop  = free_valid && (free_ue == UE_W'(u));
        shadow_count[u] <= shadow_count[u] + 3'(push) - 3'(pop);
        if (pop) shadow_head[u] <= shadow_head[u] + 1'b1;
      end
    end
  end

  // Completions per UE in fetch order, at most four jobs per UE
  order_kept :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> (shadow_count[free_ue] != '0) && (free_tag == shadow_order[free_ue][shadow_head[free_ue]]));
  tags_per_ue :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> shadow_count[job_ue] - 3'(free_valid && free_ue == job_ue) < 3'(TAGS_PER_UE));

  // Bursts granted to the port, in the order their data leaves
  logic [ADDR_W-1:0] grant_addr_queue[WRITES_MAX];
  logic [BEAT_INDEX_W-1:0] grant_len_queue[WRITES_MAX];
  logic [TAG_W-1:0] grant_tag_queue[WRITES_MAX];
  logic grant_windowed_queue[WRITES_MAX];
  logic [$clog2(WRITES_MAX)-1:0] queue_head;
  logic [$clog2(WRITES_MAX)-1:0] queue_tail;
  logic [$clog2(WRITES_MAX+1)-1:0] queue_count;
  logic [BEAT_INDEX_W-1:0] beat_index;
  logic w_take;
  logic issue;

  assign w_take = w_valid && w_ready;
  assign issue  = grant && !grant_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
      beat_index  <= '0;
    end else begin
      if (issue) begin
        grant_addr_queue[queue_tail] <= grant_addr;
        grant_len_queue[queue_tail] <= grant_len;
        grant_tag_queue[queue_tail] <= grant_tag;
        grant_windowed_queue[queue_tail] <= (grant_source != 2'(SRC_CPL));
        queue_tail <= queue_tail + 1'b1;
      end
      if (w_take && w_last) begin
        queue_head <= queue_head + 1'b1;
        beat_index <= '0;
      end else if (w_take) begin
        beat_index <= beat_index + 1'b1;
      end
      queue_count <= queue_count + ($clog2(WRITES_MAX + 1))'(issue) - ($clog2(WRITES_MAX + 1))'(w_take && w_last);
    end
  end

  // Strobed byte range of the beat on W
  logic [BEAT_SHIFT-1:0] first_lane;
  logic [BEAT_SHIFT-1:0] last_lane;
  logic [ADDR_W-1:BEAT_SHIFT] beat_addr;
  logic [ADDR_W-1:0] head_base;
  logic [ADDR_W-1:0] head_limit;

  always_comb begin
    first_lane = '0;
    last_lane  = '0;
    for (int j = BEAT_BYTES - 1; j >= 0; j--) if (w_strb[j]) first_lane = BEAT_SHIFT'(j);
    for (int j = 0; j < BEAT_BYTES; j++) if (w_strb[j]) last_lane = BEAT_SHIFT'(j);
  end

  assign beat_addr  = grant_addr_queue[queue_head][ADDR_W-1:BEAT_SHIFT] + (ADDR_W - BEAT_SHIFT)'(beat_index);
  assign head_base  = shadow_base[grant_tag_queue[queue_head]];
  assign head_limit = shadow_limit[grant_tag_queue[queue_head]];

  // No write outside the job's result window
  w_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) w_take && grant_windowed_queue[queue_head] && (w_strb != '0) |->
      ({beat_addr, first_lane} >= head_base) && ({beat_addr, last_lane} < head_limit));

  // Burst rules
  w_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> queue_count != '0);
  w_last_at_length :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> (w_last == (beat_index == grant_len_queue[queue_head])));
  aw_length :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_len < LEN_W'(BURST_MAX));
  aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_addr[BEAT_SHIFT-1:0] == '0);
  aw_within_4k :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> 13'(aw_addr[11:0]) + 13'({aw_len, BEAT_SHIFT'(0)}) < 13'd4096);

  // Results quota
  logic [$clog2(WRITES_MAX+1)-1:0] writes_open;

  always_ff @(posedge clk) begin
    if (!rst_n) writes_open <= '0;
    else writes_open <= writes_open + ($clog2(WRITES_MAX + 1))'(aw_valid && aw_ready) - ($clog2(WRITES_MAX + 1))'(b_valid);
  end

  within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= ($clog2(WRITES_MAX + 1))'(QUOTA_WR_RESULT));
  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> writes_open != '0);

  // Handshakes hold until taken
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) rst_n && aw_valid && !aw_ready |=> aw_valid && $stable(aw_addr) && $stable(aw_len));
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) rst_n && w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ));
  dec_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) rst_n && dec_valid && !dec_ready |=> dec_valid && $stable(dec_tag) && $stable(dec_cb));
  fail_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) rst_n && fail_valid && !fail_ready |=> fail_valid && $stable(fail_tag) && $stable(fail_cb));
  sb_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) rst_n && sb_valid && !sb_ready |=> sb_valid && $stable(sb_tag) && $stable(sb_cb));
  hd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) rst_n && hd_valid && !hd_ready |=> hd_valid && $stable(hd_tag) && $stable(hd_cb));

  // Decoded data comes as whole beats but the last, one CB at a time
  logic hd_inside;
  logic [TAG_W-1:0] hd_open_tag;
  logic [C_W-1:0] hd_open_cb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hd_inside <= 1'b0;
    end else if (hd_valid && hd_ready) begin
      hd_inside   <= !hd_last;
      hd_open_tag <= hd_tag;
      hd_open_cb  <= hd_cb;
    end
  end

  hd_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n) hd_valid && !hd_last |-> hd_bytes == ($clog2(BEAT_BYTES + 1))'(BEAT_BYTES));
  hd_some_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) hd_valid |-> hd_bytes != '0 && hd_bytes <= ($clog2(BEAT_BYTES + 1))'(BEAT_BYTES));
  hd_one_cb :
  assert property (@(posedge clk) disable iff (!rst_n) hd_valid && hd_inside |-> hd_tag == hd_open_tag && hd_cb == hd_open_cb);

  // Pairing entries
  localparam int unsigned OPEN_W = $clog2(PAIR_ENTRIES + 1);
  localparam int unsigned WAIT_W = $clog2(REPORT_WAIT_MAX + 1);

  logic [OPEN_W-1:0] entries_valid;
  logic opening_twice;
  logic end_leaves_open;
  logic [WAIT_W-1:0] report_wait[PAIR_ENTRIES];
  logic report_late;

  always_comb begin
    entries_valid   = '0;
    opening_twice   = 1'b0;
    end_leaves_open = end_valid && opening && (opening_tag == end_tag);
    for (int e = 0; e < PAIR_ENTRIES; e++) begin
      if (pend_valid[e]) entries_valid = entries_valid + 1'b1;
      if (pend_valid[e] && pend_tag[e] == opening_tag && pend_cb[e] == opening_cb) opening_twice = 1'b1;
      if (pend_valid[e] && pend_tag[e] == end_tag) end_leaves_open = end_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < PAIR_ENTRIES; e++) begin
      if (!rst_n || !pend_valid[e] || !pend_has_result[e] || pend_has_report[e]) report_wait[e] <= '0;
      else if (report_wait[e] != '1) report_wait[e] <= report_wait[e] + 1'b1;
    end
  end

  always_comb begin
    report_late = 1'b0;
    for (int e = 0; e < PAIR_ENTRIES; e++) if (report_wait[e] >= WAIT_W'(REPORT_WAIT_MAX)) report_late = 1'b1;
  end

  // A first load starts only with room, and its entry opens in a free place, once per CB
  start_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) sb_start |-> sb_room);
  entry_free_at_open :
  assert property (@(posedge clk) disable iff (!rst_n) opening |-> free_found);
  entry_opened_once :
  assert property (@(posedge clk) disable iff (!rst_n) opening |-> !opening_twice);
  open_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_open == entries_valid + OPEN_W'(opening) + OPEN_W'(pair_done));

  // A report always has its entry, and a result has one exactly when the scheduler says its CB
  // reached phase 2
  report_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) match_fire && event_is_sb |-> event_hit);
  result_entry_as_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) match_fire && !event_is_sb |-> event_hit == event_loaded);

  // Every entry closes before its job ends, and a result never waits long for its report
  entry_closed_by_job_end :
  assert property (@(posedge clk) disable iff (!rst_n) !end_leaves_open);
  report_follows_result :
  assert property (@(posedge clk) disable iff (!rst_n) !report_late);

  // Tags of accepted UCI jobs that have not had their UCI clear
  logic uci_open[JOBS];

  always_ff @(posedge clk) begin
    for (int t = 0; t < JOBS; t++) begin
      if (!rst_n) uci_open[t] <= 1'b0;
      else if (job_take && job_uci && job_tag == TAG_W'(t)) uci_open[t] <= 1'b1;
      else if (uci_clear_valid && uci_clear_tag == TAG_W'(t)) uci_open[t] <= 1'b0;
    end
  end

  uci_clear_once :
  assert property (@(posedge clk) disable iff (!rst_n) uci_clear_valid |-> uci_open[uci_clear_tag]);
  uci_cleared_before_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !uci_open[free_tag]);
  uci_incomplete_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n) uci_incomplete |-> uci_clear_valid);

  // Nothing is taken or offered in reset
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !aw_valid && !w_valid && !job_ready && !dec_ready && !fail_ready && !sb_ready && !hd_ready);

endmodule

bind ly_wr ly_wr_chk u_ly_wr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_tag(job.job.tag),
    .job_ue(job.job.ue),
    .job_res_base(job.job.snap.res_base),
    .job_res_limit(job.job.snap.res_limit),
    .dec_valid(dec_result.valid),
    .dec_ready(dec_result.ready),
    .dec_tag(dec_result.tag),
    .dec_cb(dec_result.cb),
    .fail_valid(fail_result.valid),
    .fail_ready(fail_result.ready),
    .fail_tag(fail_result.tag),
    .fail_cb(fail_result.cb),
    .sb_valid(sbdone.valid),
    .sb_ready(sbdone.ready),
    .sb_tag(sbdone.tag),
    .sb_cb(sbdone.cb),
    .hd_valid(hd.valid),
    .hd_ready(hd.ready),
    .hd_tag(hd.tag),
    .hd_cb(hd.cb),
    .hd_bytes(hd.bytes),
    .hd_last(hd.last),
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
    .grant(u_port.grant),
    .grant_source(u_port.choice),
    .grant_addr(u_port.chosen.addr),
    .grant_len(u_port.chosen.len),
    .grant_tag(u_port.chosen.tag),
    .grant_drop(u_port.chosen.drop),
    .free_valid(tag_free.valid),
    .free_tag(tag_free.tag),
    .free_ue(tag_free.ue),
    .sb_start(sbdone.start),
    .sb_room(sbdone.room),
    .opening(u_status.opening),
    .opening_tag(u_status.opening_tag),
    .opening_cb(u_status.opening_cb),
    .free_found(u_status.free_found),
    .pend_valid(u_status.pend_valid),
    .pend_tag(u_status.pend_tag),
    .pend_cb(u_status.pend_cb),
    .pend_has_result(u_status.pend_has_result),
    .pend_has_report(u_status.pend_has_report),
    .match_fire(u_status.match_fire),
    .event_is_sb(u_status.event_is_sb),
    .event_loaded(u_status.event_loaded),
    .event_hit(u_status.hit),
    .blocks_open(u_status.blocks_open),
    .pair_done(u_status.pair_done),
    .end_valid(sbdone.end_valid),
    .end_tag(sbdone.end_tag),
    .job_uci(job.job.desc.uci && job.err == ERR_NONE),
    .uci_clear_valid(uci_tag.clear_valid),
    .uci_clear_tag(uci_tag.clear_tag),
    .uci_incomplete(stat.ev_uci_incomplete)
);
