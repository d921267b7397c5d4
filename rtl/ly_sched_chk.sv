// Assertions for ly_sched
module ly_sched_chk
  import ly_pkg::*;
#(
    parameter int unsigned EVICT_WINDOW   = 1000,
    // Dispatches of other UEs that a UE in credit with a code block ready may
    // see before its own. Counted in dispatches, because a staging buffer only
    // comes free when a load ends, so cycles depend on decode times.
    parameter int unsigned DISPATCH_BOUND = 2 * UES,
    // Cycles a context may stay free while every staging buffer is stuck
    // behind the waiting rule and a young wait has no buffer
    parameter int unsigned STUCK_BOUND = 4,
    parameter int unsigned STUCK_YOUNG = 128
) (
    input logic clk,
    input logic rst_n,
    input logic dispatch_valid,
    input logic dispatch_ready,
    input cb_t dispatch_cb,
    input logic phase2_valid,
    input logic phase2_ready,
    input cb_t phase2_cb,
    input logic [GCTX_W-1:0] phase2_ctx,
    input logic fail_valid,
    input logic fail_ready,
    input logic [TAG_W-1:0] fail_tag,
    input logic [C_W-1:0] fail_cb,
    input logic staged_valid,
    input logic [BUF_W-1:0] staged_buffer,
    input logic loaded_valid,
    input logic [GCTX_W-1:0] loaded_ctx,
    input logic release_valid[ENGINES],
    input logic [GCTX_W-1:0] release_ctx[ENGINES],
    input logic release_evicted[ENGINES],
    input logic layer_valid[ENGINES],
    input logic [GCTX_W-1:0] layer_ctx[ENGINES],
    input logic [2:0] buf_state[STAGE_BUFFERS],
    input logic [UE_W-1:0] buf_ue[STAGE_BUFFERS],
    input logic buf_expired[STAGE_BUFFERS],
    input logic [1:0] ctx_state[CTX_ALL],
    input logic [UE_W-1:0] ctx_ue[CTX_ALL],
    input logic ctx_evict[CTX_ALL],
    input logic ctx_pinned[CTX_ALL],
    input logic pool_valid[CTX_ALL],
    input logic tag_expired[JOBS],
    input cb_t ctx_rec[CTX_ALL],
    input logic ctx_expired[CTX_ALL],
    input cb_t pool_rec[CTX_ALL],
    input logic pool_expired[CTX_ALL],
    input logic assign_go,
    input logic [GCTX_W-1:0] assign_ctx,
    input logic [UE_W-1:0] assign_ue,
    input logic reserve_go,
    input logic [GCTX_W-1:0] reserve_ctx,
    input logic waiting_q[UES],
    input logic fresh_q[UES],
    input logic in_credit[UES],
    input logic tag_free_valid,
    input logic [TAG_W-1:0] tag_free_tag,
    input logic [UE_W-1:0] tag_free_ue,
    input logic [$clog2(5)-1:0] fail_level
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  localparam logic [2:0] BUF_FREE = 3'd0;
  localparam logic [2:0] BUF_PHASE1 = 3'd2;
  localparam logic [2:0] BUF_STAGED = 3'd3;
  localparam logic [2:0] BUF_PHASE2 = 3'd4;
  localparam logic [1:0] CTX_FREE = 2'd0;
  localparam logic [1:0] CTX_RESERVED = 2'd1;
  localparam logic [1:0] CTX_LOADING = 2'd2;
  localparam logic [1:0] CTX_RESIDENT = 2'd3;

  // Handshakes
  dispatch_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) dispatch_valid && !dispatch_ready |=> dispatch_valid && $stable(dispatch_cb));
  phase2_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) phase2_valid && !phase2_ready |=> phase2_valid && $stable(phase2_cb) && $stable(phase2_ctx));
  fail_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) fail_valid && !fail_ready |=> fail_valid && $stable(fail_tag) && $stable(fail_cb));
  fail_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) fail_level <= 3'd4);
  idle_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !dispatch_valid && !phase2_valid && !fail_valid);

  // Reports only for code blocks that are where the report says
  staged_from_phase1 :
  assert property (@(posedge clk) disable iff (!rst_n) staged_valid |-> buf_state[staged_buffer] == BUF_PHASE1);
  loaded_from_loading :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_valid |-> ctx_state[loaded_ctx] == CTX_LOADING);

  // Each slice releases and reports layers of its own contexts only, so two
  // reports of one cycle never name the same context
  generate
    for (genvar e = 0; e < ENGINES; e++) begin : g_slice
      release_resident :
      assert property (@(posedge clk) disable iff (!rst_n) release_valid[e] |-> ctx_state[release_ctx[e]] == CTX_RESIDENT);
      evicted_when_asked :
      assert property (@(posedge clk) disable iff (!rst_n) release_valid[e] && release_evicted[e] |-> ctx_evict[release_ctx[e]]);
      release_own_slice :
      assert property (@(posedge clk) disable iff (!rst_n) release_valid[e] |-> int'(release_ctx[e] >> CTX_W) == e);
      layer_own_slice :
      assert property (@(posedge clk) disable iff (!rst_n) layer_valid[e] |-> int'(layer_ctx[e] >> CTX_W) == e);
      // The load report can trail the slice's first layer, so a loading context may be charged
      layer_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
        layer_valid[e] |-> ctx_state[layer_ctx[e]] == CTX_LOADING || ctx_state[layer_ctx[e]] == CTX_RESIDENT);
    end
  endgenerate

  // No context is handed out twice. A reservation goes to its own UE, or to a
  // stuck staged block while its UE has a code block ready and no staging
  // buffer.
  logic assign_reserved_idle;
  always_comb begin
    assign_reserved_idle = ctx_state[assign_ctx] == CTX_RESERVED && fresh_q[ctx_ue[assign_ctx]];
    for (int b = 0; b < STAGE_BUFFERS; b++) if (buf_state[b] != BUF_FREE && buf_ue[b] == ctx_ue[assign_ctx]) assign_reserved_idle = 1'b0;
  end
  assign_free_or_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    assign_go |-> ctx_state[assign_ctx] == CTX_FREE || (ctx_state[assign_ctx] == CTX_RESERVED && ctx_ue[assign_ctx] == assign_ue) ||
      assign_reserved_idle);
  reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_go |-> ctx_state[reserve_ctx] == CTX_FREE);
  assign_or_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) !(assign_go && reserve_go));

  // The expired flag kept with every context and pool entry equals the job
  // unit's flag of the stored tag, from the cycle the record is first
  // written. A context's record is written as it starts loading, and a pool
  // entry's as it becomes valid.
  logic ctx_written[CTX_ALL];
  logic pool_written[CTX_ALL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < CTX_ALL; k++) ctx_written[k] <= 1'b0;
      for (int r = 0; r < CTX_ALL; r++) pool_written[r] <= 1'b0;
    end else begin
      for (int k = 0; k < CTX_ALL; k++) if (ctx_state[k] == CTX_LOADING) ctx_written[k] <= 1'b1;
      for (int r = 0; r < CTX_ALL; r++) if (pool_valid[r]) pool_written[r] <= 1'b1;
    end
  end

  generate
    for (genvar k = 0; k < CTX_ALL; k++) begin : g_ctx_expired
      ctx_expired_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
        ctx_written[k] || ctx_state[k] == CTX_LOADING |-> ctx_expired[k] == tag_expired[ctx_rec[k].tag]);
      pool_expired_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
        pool_written[k] || pool_valid[k] |-> pool_expired[k] == tag_expired[pool_rec[k].tag]);
    end
  endgenerate

  // Every evicted block finds a pool entry, also when both slices release
  // an evicted block in one cycle
  int pool_free;
  int evicted_now;
  logic pool_room;
  always_comb begin
    pool_free = 0;
    for (int r = 0; r < CTX_ALL; r++) if (!pool_valid[r]) pool_free++;
    evicted_now = 0;
    for (int e = 0; e < ENGINES; e++) if (release_valid[e] && release_evicted[e]) evicted_now++;
    pool_room = pool_free > 0;
  end
  pool_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) evicted_now <= pool_free);

  // Per-UE code-block order of fresh dispatches within a job
  logic [TAG_W-1:0] last_tag[UES];
  logic [C_W-1:0] last_cb[UES];
  logic last_known[UES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) last_known[u] <= 1'b0;
    end else begin
      // A freed tag can come back with a new job of the same UE
      if (tag_free_valid && last_tag[tag_free_ue] == tag_free_tag) last_known[tag_free_ue] <= 1'b0;
      if (dispatch_valid && dispatch_ready && !dispatch_cb.reload) begin
        last_known[dispatch_cb.ue] <= 1'b1;
        last_tag[dispatch_cb.ue] <= dispatch_cb.tag;
        last_cb[dispatch_cb.ue] <= dispatch_cb.cb;
      end
    end
  end

  cb_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_valid && dispatch_ready && !dispatch_cb.reload && last_known[dispatch_cb.ue] && last_tag[dispatch_cb.ue] == dispatch_cb.tag |->
    dispatch_cb.cb > last_cb[dispatch_cb.ue]);

  // At most one staging buffer per UE outside phase 2
  generate
    for (genvar u = 0; u < UES; u++) begin : g_ue
      logic [1:0] early_buffers;
      always_comb begin
        early_buffers = '0;
        for (int b = 0; b < STAGE_BUFFERS; b++)
        if (buf_state[b] != BUF_FREE && buf_state[b] != BUF_PHASE2 && buf_ue[b] == UE_W'(u)) early_buffers = early_buffers + 1'b1;
      end
      one_early_buffer :
      assert property (@(posedge clk) disable iff (!rst_n) early_buffers <= 2'd1);
    end
  endgenerate

  // A UE holds at most one context of all slices while another UE has waited
  // longer than the eviction window, unless every other one it holds is
  // pinned (a combined block whose soft-buffer writes failed or are unreported)
  int wait_age[UES];
  logic long_wait;
  logic multi_holder;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) wait_age[u] <= 0;
    end else begin
      for (int u = 0; u < UES; u++) wait_age[u] <= waiting_q[u] ? wait_age[u] + 1 : 0;
    end
  end

  always_comb begin
    long_wait = 1'b0;
    for (int u = 0; u < UES; u++) if (wait_age[u] > int'(EVICT_WINDOW)) long_wait = 1'b1;
    multi_holder = 1'b0;
    for (int u = 0; u < UES; u++) begin
      int held;
      int movable;
      held = 0;
      movable = 0;
      for (int k = 0; k < CTX_ALL; k++) begin
        if ((ctx_state[k] == CTX_LOADING || ctx_state[k] == CTX_RESIDENT) && ctx_ue[k] == UE_W'(u)) begin
          held++;
          if (!(ctx_state[k] == CTX_RESIDENT && ctx_pinned[k])) movable++;
        end
      end
      if (held > 1 && movable > 0) multi_holder = 1'b1;
    end
  end

  one_context_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) long_wait |-> !multi_holder);

  // Stuck staging buffers: every one holds a staged code block of a UE that
  // holds a context, a context is free or reserved for a UE without a buffer, and a
  // UE with a code block ready has no buffer and no context. While every wait
  // is young and the pool has room, one staged block must take the idle
  // context within STUCK_BOUND cycles.
  logic stuck;
  int stuck_age;

  always_comb begin
    logic idle_ctx;
    logic starved;
    logic old_wait;
    idle_ctx = 1'b0;
    for (int k = 0; k < CTX_ALL; k++) begin
      logic idle;
      idle = ctx_state[k] == CTX_FREE || (ctx_state[k] == CTX_RESERVED && fresh_q[ctx_ue[k]]);
      for (int b = 0; b < STAGE_BUFFERS; b++) if (ctx_state[k] == CTX_RESERVED && buf_state[b] != BUF_FREE && buf_ue[b] == ctx_ue[k]) idle = 1'b0;
      if (idle) idle_ctx = 1'b1;
    end
    starved = 1'b0;
    old_wait = 1'b0;
    for (int u = 0; u < UES; u++) begin
      logic busy;
      busy = 1'b0;
      for (int b = 0; b < STAGE_BUFFERS; b++) if (buf_state[b] != BUF_FREE && buf_ue[b] == UE_W'(u)) busy = 1'b1;
      for (int k = 0; k < CTX_ALL; k++) if ((ctx_state[k] == CTX_LOADING || ctx_state[k] == CTX_RESIDENT) && ctx_ue[k] == UE_W'(u)) busy = 1'b1;
      if (fresh_q[u] && !busy) starved = 1'b1;
      if (wait_age[u] >= int'(STUCK_YOUNG)) old_wait = 1'b1;
    end
    stuck = idle_ctx && starved && !old_wait && pool_room && !phase2_valid;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      logic held;
      held = 1'b0;
      for (int k = 0; k < CTX_ALL; k++) if (ctx_state[k] != CTX_FREE && ctx_ue[k] == buf_ue[b]) held = 1'b1;
      if (buf_state[b] != BUF_STAGED || buf_expired[b] || !held) stuck = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) stuck_age <= 0;
    else stuck_age <= stuck ? stuck_age + 1 : 0;
  end

  stuck_buffers_move :
  assert property (@(posedge clk) disable iff (!rst_n) stuck_age <= int'(STUCK_BOUND));

  // Every UE in credit with a code block ready for dispatch is dispatched
  // before the other UEs are dispatched DISPATCH_BOUND times. A UE out of
  // credit starts its count again once it is back in credit, which the share
  // checker bounds.
  int dispatch_age[UES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) dispatch_age[u] <= 0;
    end else begin
      for (int u = 0; u < UES; u++) begin
        if (!fresh_q[u] || !in_credit[u] || (dispatch_valid && dispatch_ready && dispatch_cb.ue == UE_W'(u))) dispatch_age[u] <= 0;
        else if (dispatch_valid && dispatch_ready) dispatch_age[u] <= dispatch_age[u] + 1;
      end
    end
  end

  generate
    for (genvar u = 0; u < UES; u++) begin : g_dispatch
      dispatch_within_bound :
      assert property (@(posedge clk) disable iff (!rst_n) dispatch_age[u] < int'(DISPATCH_BOUND));
    end
  endgenerate

endmodule

bind ly_sched ly_sched_chk u_ly_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dispatch_valid(dispatch.valid),
    .dispatch_ready(dispatch.ready),
    .dispatch_cb(dispatch.cb),
    .phase2_valid(phase2.valid),
    .phase2_ready(phase2.ready),
    .phase2_cb(phase2.cb),
    .phase2_ctx(phase2.ctx),
    .fail_valid(fail.valid),
    .fail_ready(fail.ready),
    .fail_tag(fail.tag),
    .fail_cb(fail.cb),
    .staged_valid(staged.valid),
    .staged_buffer(staged.buffer),
    .loaded_valid(loaded.valid),
    .loaded_ctx(loaded.ctx),
    .release_valid(ctl.release_valid),
    .release_ctx(ctl.release_ctx),
    .release_evicted(ctl.release_evicted),
    .layer_valid(ctl.layer_valid),
    .layer_ctx(ctl.layer_ctx),
    .buf_state(buf_state_bits),
    .buf_ue(buf_ue),
    .buf_expired(buf_expired),
    .ctx_state(ctx_state_bits),
    .ctx_ue(ctx_ue),
    .ctx_evict(ctx_evict),
    .ctx_pinned(ctx_pinned),
    .pool_valid(pool_valid),
    .tag_expired(tag_expired),
    .ctx_rec(ctx_rec),
    .ctx_expired(ctx_expired),
    .pool_rec(pool_rec),
    .pool_expired(pool_expired),
    .assign_go(assign_go),
    .assign_ctx(assign_ctx),
    .assign_ue(assign_ue),
    .reserve_go(reserve_go),
    .reserve_ctx(reserve_ctx),
    .waiting_q(waiting_q),
    .fresh_q(fresh_q),
    .in_credit(in_credit),
    .tag_free_valid(tag_free.valid),
    .tag_free_tag(tag_free.tag),
    .tag_free_ue(tag_free.ue),
    .fail_level(fail_level)
);
