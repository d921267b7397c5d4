// Scheduler: per-UE code-block dispatch, context assignment, eviction,
// deadlines and the engine share. Accepted jobs queue per UE (ly_sched_jobs),
// their code blocks go one at a time into a free staging buffer
// (ly_sched_dispatch) and take a context when their second load phase starts
// (ly_sched_ctx). Code blocks that end without a decode get a fail record
// (ly_sched_fail). Credit counters charged with the engine's circulants
// (ly_sched_share) order the UEs and hold contexts of UEs over their share.
module ly_sched
  import ly_pkg::*;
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
    ly_result_if.src fail
);

  localparam int unsigned KEY_W = 4;
  localparam int unsigned FAIL_DEPTH = 4;

  // Jobs and heads
  logic head_ready[UES];
  logic has_job[UES];
  logic tag_expired[JOBS];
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
  logic [UE_W-1:0] commit_ue;
  logic build_valid;
  cb_t build_cb;
  logic build_buf;
  logic dispatch_take;

  // Buffers, contexts and pool
  logic [2:0] buf_state_bits[STAGE_BUFFERS];
  logic [UE_W-1:0] buf_ue[STAGE_BUFFERS];
  cb_t buf_rec[STAGE_BUFFERS];
  logic buf_expired[STAGE_BUFFERS];
  logic [1:0] ctx_state_bits[CONTEXTS];
  logic [UE_W-1:0] ctx_ue[CONTEXTS];
  cb_t ctx_rec[CONTEXTS];
  logic ctx_expired[CONTEXTS];
  logic ctx_abort[CONTEXTS];
  logic ctx_evict[CONTEXTS];
  logic abort_stage[STAGE_BUFFERS];
  logic pool_valid[CONTEXTS];
  logic [UE_W-1:0] pool_ue[CONTEXTS];
  cb_t pool_rec[CONTEXTS];
  logic pool_expired[CONTEXTS];
  logic any_free_buf;
  logic free_buf;
  logic [KEY_W-1:0] key_q[UES];
  logic eligible_q[UES];
  logic backlogged_q[UES];
  logic evict_go;

  // Load reports and fail records
  logic staged_take;
  logic loaded_take;
  logic pool_flush;
  logic [CTX_W-1:0] flush_index;
  logic stale_drop;
  logic stale_buf;

  // Only the checkers read these
  /* verilator lint_off UNUSEDSIGNAL */
  logic waiting_q[UES];
  logic fresh_q[UES];
  logic assign_go;
  logic [CTX_W-1:0] assign_ctx;
  logic [UE_W-1:0] assign_ue;
  logic reserve_go;
  logic [CTX_W-1:0] free_ctx;
  logic [$clog2(FAIL_DEPTH+1)-1:0] fail_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Share
  logic in_credit[UES];
  logic hold[CONTEXTS];
  logic release_valid;
  logic [CTX_W-1:0] release_ctx;
  logic release_evicted;
  logic layer_valid;
  logic [CTX_W-1:0] layer_ctx;
  logic [LAYER_COST_W-1:0] layer_cost;
  logic [WEIGHT_W-1:0] weight[UES];
  logic [DEADLINE_W-1:0] cycle;
  logic staged_buffer;
  err_e staged_err;
  logic [NCB_W-1:0] staged_fill_end;
  logic [CTX_W-1:0] loaded_ctx;
  err_e loaded_err;
  logic dispatch_buf;

  assign release_valid = ctl.release_valid;
  assign release_ctx = ctl.release_ctx;
  assign release_evicted = ctl.release_evicted;
  assign layer_valid = ctl.layer_valid;
  assign layer_ctx = ctl.layer_ctx;
  assign layer_cost = ctl.layer_cost;
  assign cycle = cfg.cycle[DEADLINE_W-1:0];
  assign staged_buffer = staged.buffer;
  assign staged_err = staged.err;
  assign staged_fill_end = staged.cb.fill_end;
  assign loaded_ctx = loaded.ctx;
  assign loaded_err = loaded.err;
  assign dispatch_buf = dispatch.buffer;

  always_comb begin
    for (int u = 0; u < UES; u++) weight[u] = cfg.weight[u];
    for (int k = 0; k < CONTEXTS; k++) begin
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
      .commit(commit),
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
      .has_job(has_job),
      .tag_expired(tag_expired)
  );

  ly_sched_dispatch #(
      .KEY_W(KEY_W)
  ) u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .key_q(key_q),
      .eligible_q(eligible_q),
      .head_ready(head_ready),
      .buf_state_bits(buf_state_bits),
      .buf_ue(buf_ue),
      .pool_valid(pool_valid),
      .pool_ue(pool_ue),
      .any_free_buf(any_free_buf),
      .free_buf(free_buf),
      .commit_try(commit_try),
      .commit(commit),
      .commit_ue(commit_ue),
      .commit_cb(commit_cb),
      .table_desc(table_desc),
      .table_snap(table_snap),
      .table_tag(table_tag),
      .table_ue(table_ue),
      .build_valid(build_valid),
      .build_cb(build_cb),
      .build_buf(build_buf),
      .dispatch_take(dispatch_take),
      .dispatch(dispatch)
  );

  ly_sched_ctx #(
      .KEY_W(KEY_W)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .head_ready(head_ready),
      .has_job(has_job),
      .in_credit(in_credit),
      .tag_expired(tag_expired),
      .commit_try(commit_try),
      .commit(commit),
      .commit_ue(commit_ue),
      .commit_tag(commit_tag),
      .commit_cb(commit_cb),
      .build_valid(build_valid),
      .build_cb(build_cb),
      .build_buf(build_buf),
      .dispatch_take(dispatch_take),
      .dispatch_buf(dispatch_buf),
      .staged_take(staged_take),
      .staged_buffer(staged_buffer),
      .staged_err(staged_err),
      .staged_fill_end(staged_fill_end),
      .loaded_take(loaded_take),
      .loaded_ctx(loaded_ctx),
      .loaded_err(loaded_err),
      .pool_flush(pool_flush),
      .flush_index(flush_index),
      .stale_drop(stale_drop),
      .stale_buf(stale_buf),
      .release_valid(release_valid),
      .release_ctx(release_ctx),
      .release_evicted(release_evicted),
      .phase2(phase2),
      .ctx_abort(ctx_abort),
      .ctx_evict(ctx_evict),
      .abort_stage(abort_stage),
      .buf_state_bits(buf_state_bits),
      .buf_ue(buf_ue),
      .buf_rec(buf_rec),
      .buf_expired(buf_expired),
      .ctx_state_bits(ctx_state_bits),
      .ctx_ue(ctx_ue),
      .ctx_rec(ctx_rec),
      .ctx_expired(ctx_expired),
      .pool_valid(pool_valid),
      .pool_ue(pool_ue),
      .pool_rec(pool_rec),
      .pool_expired(pool_expired),
      .any_free_buf(any_free_buf),
      .free_buf(free_buf),
      .key_q(key_q),
      .eligible_q(eligible_q),
      .waiting_q(waiting_q),
      .fresh_q(fresh_q),
      .backlogged_q(backlogged_q),
      .assign_go(assign_go),
      .assign_ctx(assign_ctx),
      .assign_ue(assign_ue),
      .reserve_go(reserve_go),
      .free_ctx(free_ctx),
      .evict_go(evict_go)
  );

  ly_sched_fail #(
      .FAIL_DEPTH(FAIL_DEPTH)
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
      .ctx_state_bits(ctx_state_bits),
      .ctx_rec(ctx_rec),
      .ctx_expired(ctx_expired),
      .ctx_abort(ctx_abort),
      .pool_valid(pool_valid),
      .pool_rec(pool_rec),
      .pool_expired(pool_expired),
      .release_valid(release_valid),
      .release_ctx(release_ctx),
      .evict_go(evict_go),
      .step_request(step_request),
      .step_ue(step_ue),
      .step_tag(step_tag),
      .step_cb(step_cb),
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
