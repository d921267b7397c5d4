// Scheduler: per-UE code-block dispatch, context assignment over every engine
// slice, eviction, deadlines and the engine share. Accepted jobs queue per UE
// (ly_sched_jobs), their code blocks go one at a time into a free staging
// buffer (ly_sched_dispatch, ly_sched_buf) and take a global context when
// their second load phase starts (ly_sched_view, ly_sched_ctx). Code blocks
// that end without a decode get a fail record (ly_sched_fail), and credit
// counters charged with the circulants of every slice (ly_sched_share) order
// the UEs and hold contexts of UEs over their share. The start cursor of a
// UCI block is kept beside its record, and a refill hands it to the loader.
module ly_sched
  import ly_pkg::*;
  import ly_uci_pkg::uci_cursor_t;
#(
    parameter int unsigned QUANTUM_SHIFT = 9 + $clog2(FOLD_MAX)
) (
    input logic clk,
    input logic rst_n,
    ly_cfg_if.unit cfg,
    ly_stat_if.sched stat,
    ly_job_if.dst job,
    ly_tag_if.dst tag_free,
    ly_cb_if.src dispatch,
    ly_cb_if.dst staged,
    ly_cb_if.src phase2,
    ly_cb_if.dst loaded,
    ly_ctl_if.sched ctl,
    ly_result_if.src fail,
    ly_cursor_if.dst start_cursor,
    ly_cursor_if.src reload_cursor,
    ly_sbdone_if.mon sbdone,
    ly_harq_lookup_if.sched lookup
);

  // Counts of contexts and staging buffers a UE holds, and the dispatch key
  // of one plus that sum below the credit bit
  localparam int unsigned COUNT_W = $clog2(CTX_ALL + STAGE_BUFFERS + 2);
  localparam int unsigned KEY_W = COUNT_W + 1;
  localparam int unsigned RELOADS = CTX_ALL;
  localparam int unsigned FAIL_DEPTH = 4;

  // A wait this old evicts even with a context free, because a UE behind
  // stuck staging buffers, or out of credit beside a UE in credit that claims
  // the free context, can't use it. Two
  // more evictions at a layer boundary each must still fit the 1,000-cycle
  // window of the specification.
  localparam int unsigned EVICT_AGE = 400;

  // Jobs and heads
  logic head_ready[UES];
  logic head_scan[UES];
  logic head_expire_q;
  logic has_job[UES];
  logic tag_expired[JOBS];
  logic expire_valid;
  logic [TAG_W-1:0] expire_tag;
  logic tag_take_valid;
  logic [TAG_W-1:0] tag_take;
  logic tag_freed_valid;
  logic [TAG_W-1:0] tag_freed;
  logic [TAG_W-1:0] commit_tag;
  logic [C_W-1:0] commit_cb;
  desc_t table_desc;
  ue_snap_t table_snap;
  logic [TAG_W-1:0] table_tag;
  logic [UE_W-1:0] table_ue;
  logic step;
  logic step_request;
  logic [UE_W-1:0] step_ue;
  logic [TAG_W-1:0] step_tag;
  logic [C_W-1:0] step_cb;

  // Dispatch
  logic commit_try;
  logic commit;
  logic commit_refill;
  logic commit_fresh;
  logic [GCTX_W-1:0] refill_pool;
  logic [TAG_W-1:0] buf_commit_tag;
  logic [C_W-1:0] buf_commit_cb;
  logic [UE_W-1:0] commit_ue;
  logic build_valid;
  cb_t build_cb;
  logic [BUF_W-1:0] build_buf;
  logic dispatch_take;
  logic [BUF_W-1:0] dispatch_buf;
  uci_cursor_t refill_cursor;

  // Staging buffers
  logic [2:0] buf_state_bits[STAGE_BUFFERS];
  logic [2:0] buf_next_bits[STAGE_BUFFERS];
  logic [UE_W-1:0] buf_ue[STAGE_BUFFERS];
  cb_t buf_rec[STAGE_BUFFERS];
  uci_cursor_t buf_cursor[STAGE_BUFFERS];
  logic buf_expired[STAGE_BUFFERS];
  logic buf_newer[STAGE_BUFFERS][STAGE_BUFFERS];
  logic any_free_buf;
  logic [BUF_W-1:0] free_buf;
  logic abort_stage[STAGE_BUFFERS];

  // Contexts and pool
  logic [1:0] ctx_state_bits[CTX_ALL];
  logic [UE_W-1:0] ctx_ue[CTX_ALL];
  cb_t ctx_rec[CTX_ALL];
  logic ctx_expired[CTX_ALL];
  logic ctx_abort[CTX_ALL];
  logic ctx_pinned[CTX_ALL];
  logic ctx_evict[CTX_ALL];
  logic pool_valid[RELOADS];
  logic [UE_W-1:0] pool_ue[RELOADS];
  cb_t pool_rec[RELOADS];
  uci_cursor_t pool_cursor[RELOADS];
  logic pool_expired[RELOADS];
  logic pool_refill[RELOADS];
  logic owed_q;
  logic assign_go;
  logic assign_from_pool;
  logic [GCTX_W-1:0] assign_ctx;
  logic [BUF_W-1:0] assign_buf;
  logic phase2_from_buf;
  logic evict_go;

  // Per-UE view
  logic [KEY_W-1:0] key_q[UES];
  logic eligible_q[UES];
  logic pending_q[UES];
  logic reservable_q[UES];
  logic claim_q[UES];
  logic work_q[UES];
  logic starved_q[UES];
  logic backlogged_q[UES];
  logic any_unplaced_q;
  logic any_unserved_q;
  logic any_claim_q;
  logic any_starved_q;
  logic any_old_wait_q;
  logic [UE_W-1:0] victim_ue_q;
  logic [COUNT_W-1:0] victim_count_q;
  logic wait_aged;

  // Load reports and fail records
  logic staged_take;
  logic loaded_take;
  logic pool_flush;
  logic [GCTX_W-1:0] flush_index;
  logic stale_drop;
  logic [BUF_W-1:0] stale_buf;

  // Only the checkers read these
  /* verilator lint_off UNUSEDSIGNAL */
  logic waiting_q[UES];
  logic fresh_q[UES];
  logic [UE_W-1:0] assign_ue;
  logic reserve_go;
  logic [UE_W-1:0] reserve_ue;
  logic [GCTX_W-1:0] reserve_ctx;
  logic [GCTX_W-1:0] evict_ctx;
  logic [$clog2(FAIL_DEPTH+1)-1:0] fail_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Share
  logic in_credit[UES];
  logic hold[CTX_ALL];
  logic release_valid[ENGINES];
  logic [GCTX_W-1:0] release_ctx[ENGINES];
  logic release_evicted[ENGINES];
  logic [UE_W-1:0] release_ue[ENGINES];
  logic layer_valid[ENGINES];
  logic [GCTX_W-1:0] layer_ctx[ENGINES];
  logic [LAYER_COST_W-1:0] layer_cost[ENGINES];
  logic [WEIGHT_W-1:0] weight[UES];
  logic [DEADLINE_W-1:0] cycle;
  logic [BUF_W-1:0] staged_buffer;
  err_e staged_err;
  logic [NCB_W-1:0] staged_fill_end;
  logic [GCTX_W-1:0] loaded_ctx;
  err_e loaded_err;

  assign cycle = cfg.cycle[DEADLINE_W-1:0];
  assign staged_buffer = staged.buffer;
  assign staged_err = staged.err;
  assign staged_fill_end = staged.cb.fill_end;
  assign loaded_ctx = loaded.ctx;
  assign loaded_err = loaded.err;
  assign dispatch_buf = dispatch.buffer;
  assign phase2_from_buf = assign_go && !assign_from_pool;

  // Cursor of a refill of a UCI block, beside its dispatch
  assign reload_cursor.valid = dispatch.valid && dispatch.cb.uci && dispatch.cb.reload;
  assign reload_cursor.buffer = dispatch.buffer;
  assign reload_cursor.cursor = refill_cursor;

  // An evicted block of new data is loaded again from its LLRs when its soft
  // buffer can't give the values it was loaded with: in the 4-bit format, which
  // holds only the quantized copy, and after a failed soft-buffer write. It takes
  // a staging buffer, not a context.
  always_comb begin
    for (int r = 0; r < RELOADS; r++) pool_refill[r] = (pool_rec[r].sb_format == SB_FORMAT_4 || pool_rec[r].sb_lost) && !pool_rec[r].combined;
  end

  // Soft-buffer reports of first loads, registered before they are matched
  // against every context and pool entry
  logic report_valid;
  logic [TAG_W-1:0] report_tag;
  logic [C_W-1:0] report_cb;
  logic report_failed;

  always_ff @(posedge clk) begin
    if (!rst_n) report_valid <= 1'b0;
    else report_valid <= sbdone.valid && sbdone.ready;
  end

  always_ff @(posedge clk) begin
    report_tag <= sbdone.tag;
    report_cb <= sbdone.cb;
    report_failed <= (sbdone.err == ERR_SB_WRITE);
  end

  assign commit_fresh = commit && !commit_refill;
  assign buf_commit_tag = commit_refill ? pool_rec[refill_pool].tag : commit_tag;
  assign buf_commit_cb = commit_refill ? pool_rec[refill_pool].cb : commit_cb;

  always_comb begin
    for (int u = 0; u < UES; u++) weight[u] = cfg.weight[u];
    for (int e = 0; e < ENGINES; e++) begin
      release_valid[e] = ctl.release_valid[e];
      release_ctx[e] = ctl.release_ctx[e];
      release_evicted[e] = ctl.release_evicted[e];
      release_ue[e] = ctx_rec[ctl.release_ctx[e]].ue;
      layer_valid[e] = ctl.layer_valid[e];
      layer_ctx[e] = ctl.layer_ctx[e];
      layer_cost[e] = ctl.layer_cost[e];
    end
    for (int k = 0; k < CTX_ALL; k++) begin
      ctl.abort[k] = ctx_abort[k];
      ctl.evict[k] = ctx_evict[k];
      ctl.hold[k]  = hold[k];
    end
    for (int b = 0; b < STAGE_BUFFERS; b++) ctl.abort_stage[b] = abort_stage[b];
  end

  ly_sched_jobs u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .job(job),
      .tag_free(tag_free),
      .commit_try(commit_try),
      .commit(commit_fresh),
      .commit_ue(commit_ue),
      .commit_tag(commit_tag),
      .commit_cb(commit_cb),
      .table_desc(table_desc),
      .table_snap(table_snap),
      .table_tag(table_tag),
      .table_ue(table_ue),
      .step(step),
      .step_request(step_request),
      .step_ue(step_ue),
      .step_tag(step_tag),
      .step_cb(step_cb),
      .head_ready(head_ready),
      .head_scan(head_scan),
      .head_expire_q(head_expire_q),
      .has_job(has_job),
      .tag_expired(tag_expired),
      .expire_valid(expire_valid),
      .expire_tag(expire_tag),
      .tag_take_valid(tag_take_valid),
      .tag_take(tag_take),
      .tag_freed_valid(tag_freed_valid),
      .tag_freed(tag_freed),
      .lookup_valid(lookup.req_valid),
      .lookup_tag(lookup.req_tag),
      .lookup_ue(lookup.req_ue),
      .lookup_harq(lookup.req_harq),
      .lookup_shape(lookup.req_shape)
  );

  ly_sched_dispatch #(
      .COUNT_W(COUNT_W),
      .KEY_W(KEY_W),
      .RELOADS(RELOADS)
  ) u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .key_q(key_q),
      .eligible_q(eligible_q),
      .head_ready(head_ready),
      .head_scan(head_scan),
      .head_expire_q(head_expire_q),
      .buf_state_bits(buf_state_bits),
      .buf_next_bits(buf_next_bits),
      .buf_ue(buf_ue),
      .pool_valid(pool_valid),
      .pool_ue(pool_ue),
      .pool_refill(pool_refill),
      .pool_expired(pool_expired),
      .pool_rec(pool_rec),
      .pool_cursor(pool_cursor),
      .release_valid(release_valid),
      .release_evicted(release_evicted),
      .release_ue(release_ue),
      .any_free_buf(any_free_buf),
      .free_buf(free_buf),
      .commit_try(commit_try),
      .commit(commit),
      .commit_refill(commit_refill),
      .refill_pool(refill_pool),
      .commit_ue(commit_ue),
      .commit_cb(commit_cb),
      .table_desc(table_desc),
      .table_snap(table_snap),
      .table_tag(table_tag),
      .table_ue(table_ue),
      .build_valid(build_valid),
      .build_cb(build_cb),
      .build_buf(build_buf),
      .refill_cursor(refill_cursor),
      .dispatch_take(dispatch_take),
      .dispatch(dispatch)
  );

  ly_sched_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .tag_expired(tag_expired),
      .commit(commit),
      .commit_ue(commit_ue),
      .commit_tag(buf_commit_tag),
      .commit_cb(buf_commit_cb),
      .build_valid(build_valid),
      .build_cb(build_cb),
      .build_buf(build_buf),
      .dispatch_take(dispatch_take),
      .dispatch_buf(dispatch_buf),
      .build_cursor(refill_cursor),
      .start_valid(start_cursor.valid),
      .start_buffer(start_cursor.buffer),
      .start_cursor(start_cursor.cursor),
      .staged_take(staged_take),
      .staged_buffer(staged_buffer),
      .staged_err(staged_err),
      .staged_fill_end(staged_fill_end),
      .stale_drop(stale_drop),
      .stale_buf(stale_buf),
      .phase2_go(phase2_from_buf),
      .phase2_buf(assign_buf),
      .phase2_ctx(assign_ctx),
      .loaded_take(loaded_take),
      .loaded_ctx(loaded_ctx),
      .buf_state_bits(buf_state_bits),
      .buf_next_bits(buf_next_bits),
      .buf_ue(buf_ue),
      .buf_rec(buf_rec),
      .buf_cursor(buf_cursor),
      .buf_expired(buf_expired),
      .buf_newer(buf_newer),
      .any_free_buf(any_free_buf),
      .free_buf(free_buf),
      .abort_stage(abort_stage)
  );

  ly_sched_view #(
      .COUNT_W(COUNT_W),
      .KEY_W(KEY_W),
      .RELOADS(RELOADS),
      .EVICT_AGE(EVICT_AGE)
  ) u_view (
      .clk(clk),
      .rst_n(rst_n),
      .head_ready(head_ready),
      .has_job(has_job),
      .in_credit(in_credit),
      .owed_q(owed_q),
      .buf_state_bits(buf_state_bits),
      .buf_ue(buf_ue),
      .buf_expired(buf_expired),
      .ctx_state_bits(ctx_state_bits),
      .ctx_ue(ctx_ue),
      .ctx_pinned(ctx_pinned),
      .pool_valid(pool_valid),
      .pool_ue(pool_ue),
      .pool_expired(pool_expired),
      .pool_refill(pool_refill),
      .key_q(key_q),
      .eligible_q(eligible_q),
      .waiting_q(waiting_q),
      .pending_q(pending_q),
      .reservable_q(reservable_q),
      .claim_q(claim_q),
      .fresh_q(fresh_q),
      .work_q(work_q),
      .starved_q(starved_q),
      .backlogged_q(backlogged_q),
      .any_unplaced_q(any_unplaced_q),
      .any_unserved_q(any_unserved_q),
      .any_claim_q(any_claim_q),
      .any_starved_q(any_starved_q),
      .any_old_wait_q(any_old_wait_q),
      .victim_ue_q(victim_ue_q),
      .victim_count_q(victim_count_q),
      .wait_aged(wait_aged)
  );

  ly_sched_ctx #(
      .COUNT_W(COUNT_W),
      .RELOADS(RELOADS)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .in_credit(in_credit),
      .expire_valid(expire_valid),
      .expire_tag(expire_tag),
      .tag_take_valid(tag_take_valid),
      .tag_take(tag_take),
      .tag_freed_valid(tag_freed_valid),
      .tag_freed(tag_freed),
      .commit_try(commit_try),
      .commit(commit),
      .commit_ue(commit_ue),
      .loaded_take(loaded_take),
      .loaded_ctx(loaded_ctx),
      .loaded_err(loaded_err),
      .loaded_combined(loaded.cb.combined),
      .report_valid(report_valid),
      .report_tag(report_tag),
      .report_cb(report_cb),
      .report_failed(report_failed),
      .pool_flush(pool_flush),
      .flush_index(flush_index),
      .pool_refill(pool_refill),
      .pool_take(commit && commit_refill),
      .pool_take_index(refill_pool),
      .release_valid(release_valid),
      .release_ctx(release_ctx),
      .release_evicted(release_evicted),
      .buf_state_bits(buf_state_bits),
      .buf_rec(buf_rec),
      .buf_cursor(buf_cursor),
      .buf_expired(buf_expired),
      .buf_newer(buf_newer),
      .pending_q(pending_q),
      .reservable_q(reservable_q),
      .claim_q(claim_q),
      .work_q(work_q),
      .starved_q(starved_q),
      .any_unplaced_q(any_unplaced_q),
      .any_unserved_q(any_unserved_q),
      .any_claim_q(any_claim_q),
      .any_starved_q(any_starved_q),
      .any_old_wait_q(any_old_wait_q),
      .victim_ue_q(victim_ue_q),
      .victim_count_q(victim_count_q),
      .wait_aged(wait_aged),
      .phase2(phase2),
      .ctx_abort(ctx_abort),
      .ctx_evict(ctx_evict),
      .ctx_state_bits(ctx_state_bits),
      .ctx_ue(ctx_ue),
      .ctx_rec(ctx_rec),
      .ctx_expired(ctx_expired),
      .ctx_pinned(ctx_pinned),
      .pool_valid(pool_valid),
      .pool_ue(pool_ue),
      .pool_rec(pool_rec),
      .pool_cursor(pool_cursor),
      .pool_expired(pool_expired),
      .owed_q(owed_q),
      .assign_go(assign_go),
      .assign_from_pool(assign_from_pool),
      .assign_ctx(assign_ctx),
      .assign_buf(assign_buf),
      .assign_ue(assign_ue),
      .reserve_go(reserve_go),
      .reserve_ue(reserve_ue),
      .reserve_ctx(reserve_ctx),
      .evict_go(evict_go),
      .evict_ctx(evict_ctx)
  );

  ly_sched_fail #(
      .FAIL_DEPTH(FAIL_DEPTH),
      .RELOADS(RELOADS)
  ) u_fail (
      .clk(clk),
      .rst_n(rst_n),
      .staged(staged),
      .loaded(loaded),
      .fail(fail),
      .stat(stat),
      .buf_state_bits(buf_state_bits),
      .buf_rec(buf_rec),
      .buf_expired(buf_expired),
      .ctx_rec(ctx_rec),
      .pool_valid(pool_valid),
      .pool_rec(pool_rec),
      .pool_expired(pool_expired),
      .evict_go(evict_go),
      .tag_take_valid(tag_take_valid),
      .tag_take(tag_take),
      .step_request(step_request),
      .step_ue(step_ue),
      .step_tag(step_tag),
      .step_cb(step_cb),
      .flush_valid(lookup.rsp_valid),
      .flush_tag(lookup.rsp_tag),
      .flush_value(lookup.rsp_flush),
      .staged_take(staged_take),
      .loaded_take(loaded_take),
      .step(step),
      .pool_flush(pool_flush),
      .flush_index(flush_index),
      .stale_drop(stale_drop),
      .stale_buf(stale_buf),
      .fail_level(fail_level)
  );

  ly_sched_share #(
      .QUANTUM_SHIFT(QUANTUM_SHIFT)
  ) u_share (
      .clk(clk),
      .rst_n(rst_n),
      .weight(weight),
      .layer_valid(layer_valid),
      .layer_ctx(layer_ctx),
      .layer_cost(layer_cost),
      .ctx_state_bits(ctx_state_bits),
      .ctx_ue(ctx_ue),
      .ctx_abort(ctx_abort),
      .ctx_evict(ctx_evict),
      .ctx_expired(ctx_expired),
      .backlogged_q(backlogged_q),
      .in_credit(in_credit),
      .hold(hold)
  );

endmodule
