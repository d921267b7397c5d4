// Scheduler contexts: the global contexts of every slice and the reload pool
// of evicted code blocks. It starts second load phases, reserves free contexts
// for waiting UEs and evicts the newest context of the UE holding the most
// while another waits. A new context goes to the slice with fewer contexts in
// use, and credit orders the candidates. When every staging buffer is stuck
// behind the waiting rule while a UE waits for a buffer, one staged block
// takes a free context anyway and its buffer is owed to the waiting UEs.
// Starts, reservations and evictions are picked in one cycle and committed
// in the next. A block is only reloaded from its soft buffer once the load
// path has reported its first load's writes, and only when they were clean.
module ly_sched_ctx
  import ly_pkg::*;
  import ly_uci_pkg::uci_cursor_t;
#(
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned RELOADS = CTX_ALL
) (
    input logic clk,
    input logic rst_n,

    input logic in_credit[UES],
    input logic expire_valid,
    input logic [TAG_W-1:0] expire_tag,
    input logic tag_take_valid,
    input logic [TAG_W-1:0] tag_take,
    input logic tag_freed_valid,
    input logic [TAG_W-1:0] tag_freed,
    input logic commit_try,
    input logic commit,
    input logic [UE_W-1:0] commit_ue,

    input logic loaded_take,
    input logic [GCTX_W-1:0] loaded_ctx,
    input err_e loaded_err,
    input logic loaded_combined,
    input logic report_valid,
    input logic [TAG_W-1:0] report_tag,
    input logic [C_W-1:0] report_cb,
    input logic report_failed,
    input logic pool_flush,
    input logic [GCTX_W-1:0] flush_index,
    input logic pool_refill[RELOADS],
    input logic pool_take,
    input logic [GCTX_W-1:0] pool_take_index,

    input logic release_valid[ENGINES],
    input logic [GCTX_W-1:0] release_ctx[ENGINES],
    input logic release_evicted[ENGINES],

    input logic [2:0] buf_state_bits[STAGE_BUFFERS],
    input cb_t buf_rec[STAGE_BUFFERS],
    input uci_cursor_t buf_cursor[STAGE_BUFFERS],
    input logic buf_expired[STAGE_BUFFERS],
    input logic buf_newer[STAGE_BUFFERS][STAGE_BUFFERS],

    input logic pending_q[UES],
    input logic reservable_q[UES],
    input logic claim_q[UES],
    input logic work_q[UES],
    input logic starved_q[UES],
    input logic any_unplaced_q,
    input logic any_unserved_q,
    input logic any_claim_q,
    input logic any_starved_q,
    input logic any_old_wait_q,
    input logic [UE_W-1:0] victim_ue_q,
    input logic [COUNT_W-1:0] victim_count_q,
    input logic wait_aged,

    ly_cb_if.src phase2,
    output logic ctx_abort[CTX_ALL],
    output logic ctx_evict[CTX_ALL],

    output logic [1:0] ctx_state_bits[CTX_ALL],
    output logic [UE_W-1:0] ctx_ue[CTX_ALL],
    output cb_t ctx_rec[CTX_ALL],
    output logic ctx_expired[CTX_ALL],
    output logic ctx_pinned[CTX_ALL],
    output logic pool_valid[RELOADS],
    output logic [UE_W-1:0] pool_ue[RELOADS],
    output cb_t pool_rec[RELOADS],
    output uci_cursor_t pool_cursor[RELOADS],
    output logic pool_expired[RELOADS],
    output logic owed_q,

    output logic assign_go,
    output logic assign_from_pool,
    output logic [GCTX_W-1:0] assign_ctx,
    output logic [BUF_W-1:0] assign_buf,
    output logic [UE_W-1:0] assign_ue,
    output logic reserve_go,
    output logic [UE_W-1:0] reserve_ue,
    output logic [GCTX_W-1:0] reserve_ctx,
    output logic evict_go,
    output logic [GCTX_W-1:0] evict_ctx
);

  localparam int unsigned POOL_W = (RELOADS > 1) ? $clog2(RELOADS) : 1;
  localparam int unsigned USED_W = $clog2(CONTEXTS + 1);
  localparam int unsigned RANK_W = 2;
  localparam logic [RANK_W-1:0] RANK_RESERVED = 2'd0;
  localparam logic [RANK_W-1:0] RANK_CREDIT = 2'd1;
  localparam logic [RANK_W-1:0] RANK_DEBT = 2'd2;
  localparam logic [RANK_W-1:0] RANK_HOLDER = 2'd3;
  localparam logic [2:0] BUF_STAGED = 3'd3;

  typedef enum logic [1:0] {
    CTX_FREE,
    CTX_RESERVED,
    CTX_LOADING,
    CTX_RESIDENT
  } ctx_state_e;

  ctx_state_e ctx_state[CTX_ALL];
  logic ctx_newer[CTX_ALL][CTX_ALL];
  logic [SLICE_W-1:0] last_slice;

  function automatic logic [SLICE_W-1:0] slice_of(input logic [GCTX_W-1:0] ctx);
    return (ENGINES > 1) ? SLICE_W'(ctx >> CTX_W) : '0;
  endfunction

  always_comb begin
    for (int k = 0; k < CTX_ALL; k++) ctx_state_bits[k] = ctx_state[k];
    for (int r = 0; r < RELOADS; r++) pool_ue[r] = pool_rec[r].ue;
  end

  // The expired flag of each context and pool entry is a register that
  // follows the job unit's flag of its tag, because a lookup by the stored
  // tag was too slow for the decisions behind it. The flag changes in the
  // job unit's order: a new job clears it, then the deadline scan sets it,
  // then a freed tag clears it.
  function automatic logic expired_next(input logic now, input logic [TAG_W-1:0] tag);
    if (tag_take_valid && tag_take == tag) return 1'b0;
    if (expire_valid && expire_tag == tag) return 1'b1;
    if (tag_freed_valid && tag_freed == tag) return 1'b0;
    return now;
  endfunction

  // Free context on the slice with fewer contexts in use, and on a tie the
  // slice not picked last. A reservation counts as in use because it is the
  // next context loaded, and with equal slices that also guarantees the
  // picked slice has a free context whenever any slice has one.
  logic any_free_ctx;
  logic [SLICE_W-1:0] free_slice;
  logic [GCTX_W-1:0] free_ctx;

  always_comb begin
    logic slice_free[ENGINES];
    logic [CTX_W-1:0] slice_bank[ENGINES];
    logic [USED_W-1:0] slice_used[ENGINES];
    any_free_ctx = 1'b0;
    for (int e = 0; e < ENGINES; e++) begin
      slice_free[e] = 1'b0;
      slice_bank[e] = '0;
      slice_used[e] = '0;
      for (int b = CONTEXTS - 1; b >= 0; b--) begin
        if (ctx_state[e*CONTEXTS+b] == CTX_FREE) begin
          slice_free[e] = 1'b1;
          slice_bank[e] = CTX_W'(b);
        end else begin
          slice_used[e] = slice_used[e] + 1'b1;
        end
      end
      any_free_ctx = any_free_ctx || slice_free[e];
    end
    free_slice = '0;
    for (int e = 1; e < ENGINES; e++) begin
      if (slice_used[e] < slice_used[free_slice] || (slice_used[e] == slice_used[free_slice] && free_slice == last_slice)) free_slice = SLICE_W'(e);
    end
    free_ctx = (ENGINES > 1) ? GCTX_W'({free_slice, slice_bank[free_slice]}) : GCTX_W'(slice_bank[0]);
  end

  // Registered search result and pick of the reservation below
  logic [UE_W-1:0] reserve_cand;
  logic reserve_pick;
  logic reserve_wait_q;
  logic evict_wait_q;

  // Contexts held by the UEs that the decisions below look at, from the current state
  logic [COUNT_W-1:0] reserve_held;
  logic [COUNT_W-1:0] victim_held;
  logic pool_held[RELOADS];
  logic [COUNT_W-1:0] buf_holds[STAGE_BUFFERS];

  always_comb begin
    reserve_held = '0;
    victim_held  = '0;
    for (int r = 0; r < RELOADS; r++) pool_held[r] = 1'b0;
    for (int b = 0; b < STAGE_BUFFERS; b++) buf_holds[b] = '0;
    for (int k = 0; k < CTX_ALL; k++) begin
      if (ctx_state[k] != CTX_FREE) begin
        if (ctx_ue[k] == reserve_cand) reserve_held = reserve_held + 1'b1;
        if (ctx_ue[k] == victim_ue_q) victim_held = victim_held + 1'b1;
        for (int r = 0; r < RELOADS; r++) if (ctx_ue[k] == pool_rec[r].ue) pool_held[r] = 1'b1;
        for (int b = 0; b < STAGE_BUFFERS; b++) if (ctx_ue[k] == buf_rec[b].ue) buf_holds[b] = buf_holds[b] + 1'b1;
      end
    end
  end

  // Soft-buffer reports. A first load's report is open from its phase-2 start
  // until the load path has every write response of it, and a failed write
  // marks the record. The write responses can come long after the load ends,
  // so an eviction or a reload may be due before the report.
  //
  // A block of new data is evicted as usual. Its pool entry waits for the
  // report, then reloads from its soft buffer or, after a failed write, goes
  // through phase 1 again. A combined block is not evicted while its report is
  // open or after a failed write, because its values exist only in the soft
  // buffer.
  logic ctx_report_open [CTX_ALL];
  logic pool_report_open[RELOADS];
  logic ctx_report_hit  [CTX_ALL];
  logic pool_report_hit [RELOADS];

  always_comb begin
    for (int k = 0; k < CTX_ALL; k++) begin
      ctx_report_hit[k] = report_valid && (ctx_state[k] == CTX_LOADING || ctx_state[k] == CTX_RESIDENT) && ctx_rec[k].tag == report_tag &&
          ctx_rec[k].cb == report_cb;
      ctx_pinned[k] = ctx_rec[k].combined && (ctx_report_open[k] || ctx_rec[k].sb_lost);
    end
    for (int r = 0; r < RELOADS; r++) begin
      pool_report_hit[r] = report_valid && pool_valid[r] && pool_rec[r].tag == report_tag && pool_rec[r].cb == report_cb;
    end
  end

  //--------------------------------------------------------------------------
  // Phase-2 start, reservation and eviction, at most one a cycle
  //--------------------------------------------------------------------------
  logic phase2_valid_q;
  cb_t phase2_cb_q;
  logic [BUF_W-1:0] phase2_buf_q;
  logic [GCTX_W-1:0] phase2_ctx_q;
  logic swap_go;
  logic [POOL_W-1:0] assign_pool;
  cb_t assign_rec;
  logic start_wait_q;
  logic start_swap_q;
  logic start_from_pool_q;
  logic [POOL_W-1:0] start_pool_q;
  logic [GCTX_W-1:0] start_ctx_q;
  logic [BUF_W-1:0] start_buf_q;
  logic [UE_W-1:0] start_owner_q;
  logic [UE_W-1:0] start_ue_q;
  logic [UE_W-1:0] reserve_next;
  logic evict_pending;
  logic [POOL_W:0] pool_count;
  logic [1:0] evict_hold;

  logic [RANK_W-1:0] pool_rank[RELOADS];
  logic pool_reserved[RELOADS];
  logic [GCTX_W-1:0] pool_reserved_ctx[RELOADS];
  logic [RANK_W-1:0] buf_rank[STAGE_BUFFERS];
  logic buf_reserved[STAGE_BUFFERS];
  logic [GCTX_W-1:0] buf_reserved_ctx[STAGE_BUFFERS];

  // Rank of a candidate for a context: its own reservation, then UEs with no
  // context in credit, then out of credit, then UEs that hold one already
  function automatic logic [RANK_W-1:0] rank_of(input logic reserved, input logic held, input logic credit);
    if (reserved) return RANK_RESERVED;
    if (held) return RANK_HOLDER;
    if (credit) return RANK_CREDIT;
    return RANK_DEBT;
  endfunction

  // Whether a rank may take the free context now. A UE out of credit stands
  // back while a UE in credit has a code block on its way to a context. A UE
  // holding one already only takes another while no UE without a context has
  // a block ready, staged or evicted, even one that does not wait yet.
  logic [(1<<RANK_W)-1:0] rank_allowed;

  always_comb begin
    rank_allowed[RANK_RESERVED] = 1'b1;
    rank_allowed[RANK_CREDIT] = any_free_ctx;
    rank_allowed[RANK_DEBT] = any_free_ctx && !any_claim_q;
    rank_allowed[RANK_HOLDER] = any_free_ctx && !any_unplaced_q;
  end

  always_comb begin
    for (int r = 0; r < RELOADS; r++) begin
      pool_reserved[r] = 1'b0;
      pool_reserved_ctx[r] = '0;
      for (int k = 0; k < CTX_ALL; k++) begin
        if (ctx_state[k] == CTX_RESERVED && ctx_ue[k] == pool_rec[r].ue) begin
          pool_reserved[r] = 1'b1;
          pool_reserved_ctx[r] = GCTX_W'(k);
        end
      end
      pool_rank[r] = rank_of(pool_reserved[r], pool_held[r], in_credit[pool_rec[r].ue]);
    end
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      buf_reserved[b] = 1'b0;
      buf_reserved_ctx[b] = '0;
      for (int k = 0; k < CTX_ALL; k++) begin
        if (ctx_state[k] == CTX_RESERVED && ctx_ue[k] == buf_rec[b].ue) begin
          buf_reserved[b] = 1'b1;
          buf_reserved_ctx[b] = GCTX_W'(k);
        end
      end
      buf_rank[b] = rank_of(buf_reserved[b], buf_holds[b] != '0, in_credit[buf_rec[b].ue]);
    end
  end

  // Stuck buffers: each holds a staged block of a UE that holds a context, so
  // none may take a free one while a UE waits, and a UE without a buffer
  // can't get one either. The block of the UE holding the fewest contexts
  // (the older one on a tie) takes a free context, or else one reserved for
  // a UE without a buffer, and the buffer it frees is owed to a UE without
  // one. The extra context is evicted again under the waiting rule, so this
  // needs room in the pool and only young waits.
  logic stuck;
  logic [BUF_W-1:0] stuck_buf;
  logic [UE_W-1:0] stuck_ue;
  logic stuck_idle;
  logic [GCTX_W-1:0] stuck_ctx;
  logic [UE_W-1:0] stuck_owner;

  always_comb begin
    pool_count = '0;
    for (int r = 0; r < RELOADS; r++) if (pool_valid[r]) pool_count = pool_count + 1'b1;
    stuck_idle = any_free_ctx;
    stuck_ctx  = free_ctx;
    stuck_owner = '0;
    for (int k = CTX_ALL - 1; k >= 0; k--) begin
      if (!any_free_ctx && ctx_state[k] == CTX_RESERVED && starved_q[ctx_ue[k]]) begin
        stuck_idle = 1'b1;
        stuck_ctx  = GCTX_W'(k);
        stuck_owner = ctx_ue[k];
      end
    end
    stuck = stuck_idle && any_starved_q && !any_old_wait_q && !owed_q && (pool_count < (POOL_W + 1)'(RELOADS));
    for (int b = 0; b < STAGE_BUFFERS; b++) if (buf_state_bits[b] != BUF_STAGED || buf_expired[b] || buf_holds[b] == '0) stuck = 1'b0;
    stuck_buf = '0;
    for (int b = 1; b < STAGE_BUFFERS; b++) begin
      if (buf_holds[b] < buf_holds[stuck_buf] || (buf_holds[b] == buf_holds[stuck_buf] && buf_newer[stuck_buf][b])) stuck_buf = BUF_W'(b);
    end

    // UE by compare, as a two-bit number can name a fourth buffer
    stuck_ue = '0;
    for (int b = 0; b < STAGE_BUFFERS; b++) if (stuck_buf == BUF_W'(b)) stuck_ue = buf_rec[b].ue;
  end

  // Lowest rank wins, the pool wins ties in its own order, and the older
  // staged buffer wins between buffers. Every pair of candidates is compared
  // at once and the winner picked one-hot, because a compare chain through
  // the candidates was too slow for the context writes behind it.
  localparam int unsigned CANDIDATES = RELOADS + STAGE_BUFFERS;

  logic [CANDIDATES-1:0] cand_valid;
  logic [CANDIDATES-1:0] cand_win;
  logic [RANK_W-1:0] cand_rank[CANDIDATES];
  logic [GCTX_W-1:0] cand_ctx[CANDIDATES];
  logic [BUF_W-1:0] cand_buf[CANDIDATES];
  logic [UE_W-1:0] cand_ue[CANDIDATES];
  logic cand_before[CANDIDATES][CANDIDATES];

  always_comb begin
    for (int r = 0; r < RELOADS; r++) begin
      cand_valid[r] = pool_valid[r] && !pool_refill[r] && !pool_report_open[r] && !pool_expired[r] && rank_allowed[pool_rank[r]];
      cand_rank[r] = pool_rank[r];
      cand_ctx[r] = pool_reserved[r] ? pool_reserved_ctx[r] : free_ctx;
      cand_buf[r] = '0;
      cand_ue[r] = pool_rec[r].ue;
    end
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      cand_valid[RELOADS+b] = buf_state_bits[b] == BUF_STAGED && !buf_expired[b] && rank_allowed[buf_rank[b]];
      cand_rank[RELOADS+b] = buf_rank[b];
      cand_ctx[RELOADS+b] = buf_reserved[b] ? buf_reserved_ctx[b] : free_ctx;
      cand_buf[RELOADS+b] = BUF_W'(b);
      cand_ue[RELOADS+b] = buf_rec[b].ue;
    end
    for (int i = 0; i < CANDIDATES; i++) begin
      for (int j = 0; j < CANDIDATES; j++) begin
        if (i >= RELOADS && j >= RELOADS) cand_before[j][i] = buf_newer[i-RELOADS][j-RELOADS];
        else cand_before[j][i] = j < i;
      end
    end
    for (int i = 0; i < CANDIDATES; i++) begin
      cand_win[i] = cand_valid[i];
      for (int j = 0; j < CANDIDATES; j++) begin
        if (j != i && cand_valid[j] && (cand_rank[j] < cand_rank[i] || (cand_rank[j] == cand_rank[i] && cand_before[j][i]))) cand_win[i] = 1'b0;
      end
    end
  end

  // Start, stage 1: the winner from the current state, or else a stuck
  // buffer, held in registers for a cycle. Only its numbers are held, and
  // stage 2 reads the record from its pool entry or buffer, which cannot
  // change while the pick waits. No winner leaves the free context and
  // buffer 0 in the pick.
  logic start_pick;
  logic start_swap;
  logic start_from_pool;
  logic [POOL_W-1:0] start_pool;
  logic [GCTX_W-1:0] start_ctx;
  logic [BUF_W-1:0] start_buf;
  logic [UE_W-1:0] start_ue;

  always_comb begin
    logic any_win;
    logic [GCTX_W-1:0] win_ctx;
    logic [BUF_W-1:0] win_buf;
    logic [UE_W-1:0] win_ue;
    any_win = |cand_win;
    start_swap = !any_win && stuck;
    start_from_pool = 1'b0;
    start_pool = '0;
    win_ctx = '0;
    win_buf = '0;
    win_ue = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      win_ctx = win_ctx | (cand_win[i] ? cand_ctx[i] : '0);
      win_buf = win_buf | (cand_win[i] ? cand_buf[i] : '0);
      win_ue = win_ue | (cand_win[i] ? cand_ue[i] : '0);
    end
    for (int r = 0; r < RELOADS; r++) begin
      start_from_pool = start_from_pool || cand_win[r];
      start_pool = start_pool | (cand_win[r] ? POOL_W'(r) : '0);
    end

    if (start_swap) begin
      start_buf = stuck_buf;
      start_ctx = stuck_ctx;
      start_ue = stuck_ue;
    end else if (any_win) begin
      start_buf = win_buf;
      start_ctx = win_ctx;
      start_ue = win_ue;
    end else begin
      start_buf = '0;
      start_ctx = free_ctx;
      start_ue = buf_rec[0].ue;
    end
    start_pick = (any_win || stuck) && !phase2_valid_q && !start_wait_q && !reserve_wait_q && !evict_wait_q;
  end

  // Start, stage 2: the pick is committed if its pool entry or staged buffer
  // is still there and unexpired, and its context is still free or still
  // reserved for the same UE. Nothing else is picked, reserved or evicted
  // while a pick waits, so only an expiry drops it in practice.
  always_comb begin
    logic source_ok;
    logic buf_ok;
    logic ctx_ok;
    cb_t staged_rec;
    buf_ok = 1'b0;
    staged_rec = buf_rec[0];
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (start_buf_q == BUF_W'(b)) begin
        buf_ok = buf_state_bits[b] == BUF_STAGED && !buf_expired[b];
        staged_rec = buf_rec[b];
      end
    end
    source_ok = start_from_pool_q ? pool_valid[start_pool_q] && !pool_expired[start_pool_q] : buf_ok;
    ctx_ok = ctx_state[start_ctx_q] == CTX_FREE ||
        (ctx_state[start_ctx_q] == CTX_RESERVED && (start_swap_q ? starved_q[start_owner_q] : ctx_ue[start_ctx_q] == start_ue_q));
    assign_go = start_wait_q && source_ok && ctx_ok;

    // A refill that went through phase 1 again stays a reload
    assign_rec = start_from_pool_q ? pool_rec[start_pool_q] : staged_rec;
    assign_rec.reload = start_from_pool_q || assign_rec.reload;
  end

  assign swap_go = assign_go && start_swap_q;
  assign assign_from_pool = start_from_pool_q;
  assign assign_pool = start_pool_q;
  assign assign_ctx = start_ctx_q;
  assign assign_buf = start_buf_q;
  assign assign_ue = start_ue_q;

  // Reservation for a UE that has something to load and no context,
  // round-robin, and first among UEs in credit whose code block is already on
  // its way. A UE out of credit with only a code block ready gets one only
  // when no UE in credit waits, since the context would otherwise stay idle
  // and its wait would evict another UE's work. A UE whose only code block is
  // still in phase 1 gets one too, so that the context does not go back to a
  // UE holding several and get evicted again. The search is registered, the
  // free context is picked a cycle later, and the reservation is made in the
  // cycle after that if the context is still free and the UE still waits.
  logic reserve_found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_found <= 1'b0;
      reserve_cand <= '0;
    end else begin
      logic found_high;
      logic found_low;
      logic [UE_W-1:0] high_ue;
      logic [UE_W-1:0] low_ue;
      found_high = 1'b0;
      found_low = 1'b0;
      high_ue = '0;
      low_ue = '0;
      for (int u = UES - 1; u >= 0; u--) begin
        if (any_claim_q ? claim_q[u] : reservable_q[u]) begin
          found_low = 1'b1;
          low_ue = UE_W'(u);
          if (UE_W'(u) >= reserve_next) begin
            found_high = 1'b1;
            high_ue = UE_W'(u);
          end
        end
      end
      reserve_found <= (found_high || found_low) && !reserve_go;
      reserve_cand <= found_high ? high_ue : low_ue;
    end
  end

  assign reserve_pick = reserve_found && !start_pick && !start_wait_q && !reserve_wait_q && !evict_wait_q && any_free_ctx && pending_q[reserve_cand] &&
      (reserve_held == '0);
  assign reserve_go = reserve_wait_q && ctx_state[reserve_ctx] == CTX_FREE && pending_q[reserve_ue];

  // Eviction of the newest resident context of the UE holding the most,
  // passing over pinned ones. It is picked and committed like a start, and
  // dropped if the context was released or stopped meanwhile or its UE no
  // longer holds two.
  logic victim_ctx  [CTX_ALL];
  logic evict_found;
  logic [GCTX_W-1:0] evict_cand;
  logic evict_pick;
  logic [UE_W-1:0] evict_ue_q;

  always_comb begin
    evict_pending = 1'b0;
    for (int k = 0; k < CTX_ALL; k++) if (ctx_evict[k]) evict_pending = 1'b1;
    for (int k = 0; k < CTX_ALL; k++) begin
      victim_ctx[k] = (ctx_state[k] == CTX_RESIDENT) && (ctx_ue[k] == victim_ue_q) && !ctx_abort[k] && !ctx_expired[k] && !ctx_pinned[k];
    end
    evict_found = 1'b0;
    evict_cand  = '0;
    for (int k = 0; k < CTX_ALL; k++) begin
      logic newest;
      newest = victim_ctx[k];
      for (int j = 0; j < CTX_ALL; j++) if (j != k && victim_ctx[j] && ctx_newer[j][k]) newest = 1'b0;
      if (newest) begin
        evict_found = 1'b1;
        evict_cand  = GCTX_W'(k);
      end
    end
    evict_pick = (evict_hold == '0) && ((any_unserved_q && !any_free_ctx) || wait_aged) && !start_pick && !reserve_pick && !start_wait_q &&
        !reserve_wait_q && !evict_wait_q && !evict_pending && (pool_count < (POOL_W + 1)'(RELOADS)) && (victim_count_q > COUNT_W'(1)) &&
        (victim_held > COUNT_W'(1)) && evict_found;
  end

  always_comb begin
    logic one_loaded;
    logic two_loaded;
    one_loaded = 1'b0;
    two_loaded = 1'b0;
    for (int k = 0; k < CTX_ALL; k++) begin
      if ((ctx_state[k] == CTX_LOADING || ctx_state[k] == CTX_RESIDENT) && ctx_ue[k] == evict_ue_q) begin
        two_loaded = two_loaded || one_loaded;
        one_loaded = 1'b1;
      end
    end
    evict_go = evict_wait_q && ctx_state[evict_ctx] == CTX_RESIDENT && !ctx_abort[evict_ctx] && !ctx_expired[evict_ctx] && !ctx_pinned[evict_ctx] &&
        two_loaded;
  end

  assign phase2.valid = phase2_valid_q;
  assign phase2.cb = phase2_cb_q;
  assign phase2.buffer = phase2_buf_q;
  assign phase2.ctx = phase2_ctx_q;
  assign phase2.err = ERR_NONE;

  logic any_release;

  always_comb begin
    any_release = 1'b0;
    for (int e = 0; e < ENGINES; e++) any_release = any_release || release_valid[e];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase2_valid_q <= 1'b0;
      start_wait_q <= 1'b0;
      reserve_wait_q <= 1'b0;
      evict_wait_q <= 1'b0;
      reserve_next <= '0;
      owed_q <= 1'b0;
      evict_hold <= '0;
      last_slice <= '0;
    end else begin
      start_wait_q <= start_pick;
      reserve_wait_q <= reserve_pick;
      evict_wait_q <= evict_pick;
      if (assign_go) phase2_valid_q <= 1'b1;
      else if (phase2.ready) phase2_valid_q <= 1'b0;
      if (reserve_go) reserve_next <= reserve_ue + 1'b1;
      if (swap_go) owed_q <= 1'b1;
      else if (commit || !any_starved_q) owed_q <= 1'b0;
      if (reserve_go) last_slice <= slice_of(reserve_ctx);
      else if (assign_go && ctx_state[assign_ctx] == CTX_FREE) last_slice <= slice_of(assign_ctx);

      // The per-UE view lags by two cycles, so give it time to see a new
      // owner before deciding that someone still waits
      if (reserve_go || assign_go || any_release || loaded_take) evict_hold <= 2'd3;
      else if (evict_hold != '0) evict_hold <= evict_hold - 1'b1;
    end
  end

  // The picks are loaded in every cycle without one waiting, which keeps the
  // long pick logic off their enables
  always_ff @(posedge clk) begin
    if (!start_wait_q) begin
      start_swap_q <= start_swap;
      start_from_pool_q <= start_from_pool;
      start_pool_q <= start_pool;
      start_ctx_q <= start_ctx;
      start_buf_q <= start_buf;
      start_owner_q <= stuck_owner;
      start_ue_q <= start_ue;
    end
    if (!reserve_wait_q) begin
      reserve_ue <= reserve_cand;
      reserve_ctx <= free_ctx;
    end
    if (!evict_wait_q) begin
      evict_ue_q <= victim_ue_q;
      evict_ctx <= evict_cand;
    end
    if (assign_go) begin
      phase2_cb_q  <= assign_rec;
      phase2_buf_q <= assign_buf;
      phase2_ctx_q <= assign_ctx;
    end
  end

  //--------------------------------------------------------------------------
  // Contexts and pool
  //--------------------------------------------------------------------------

  // Pool entries for evicted releases: slice 0 takes the lowest free entry
  // and slice 1 the highest. The picks come from the registered entries
  // alone, which keeps the releases out of the search before the wide record
  // writes. Only one eviction is asked for at a time, and the two picks
  // differ whenever two entries are free.
  logic [POOL_W-1:0] pool_slot[ENGINES];

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      pool_slot[e] = '0;
      if (e == 0) begin
        for (int r = RELOADS - 1; r >= 0; r--) if (!pool_valid[r]) pool_slot[e] = POOL_W'(r);
      end else begin
        for (int r = 0; r < RELOADS; r++) if (!pool_valid[r]) pool_slot[e] = POOL_W'(r);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < CTX_ALL; k++) begin
        ctx_state[k] <= CTX_FREE;
        ctx_evict[k] <= 1'b0;
        ctx_abort[k] <= 1'b0;
        ctx_expired[k] <= 1'b0;
        ctx_report_open[k] <= 1'b0;
        for (int j = 0; j < CTX_ALL; j++) ctx_newer[k][j] <= 1'b0;
      end
      for (int r = 0; r < RELOADS; r++) begin
        pool_valid[r] <= 1'b0;
        pool_expired[r] <= 1'b0;
        pool_report_open[r] <= 1'b0;
      end
    end else begin
      for (int k = 0; k < CTX_ALL; k++) ctx_expired[k] <= expired_next(ctx_expired[k], ctx_rec[k].tag);
      for (int r = 0; r < RELOADS; r++) pool_expired[r] <= expired_next(pool_expired[r], pool_rec[r].tag);

      // Start of phase 2, of a code block that stage 2 found unexpired
      if (assign_go) begin
        ctx_state[assign_ctx] <= CTX_LOADING;
        ctx_ue[assign_ctx] <= assign_rec.ue;
        ctx_rec[assign_ctx] <= assign_rec;
        ctx_expired[assign_ctx] <= expired_next(1'b0, assign_rec.tag);
        // A reload from the pool left it after its report
        ctx_report_open[assign_ctx] <= !assign_rec.reload;
        for (int j = 0; j < CTX_ALL; j++) begin
          ctx_newer[assign_ctx][j] <= (GCTX_W'(j) != assign_ctx);
          ctx_newer[j][assign_ctx] <= 1'b0;
        end
        if (assign_from_pool) pool_valid[assign_pool] <= 1'b0;
      end
      if (reserve_go) begin
        ctx_state[reserve_ctx] <= CTX_RESERVED;
        ctx_ue[reserve_ctx] <= reserve_ue;
      end

      // End of phase 2. The combined flag comes from phase 2 and decides how an eviction reloads.
      if (loaded_take) ctx_state[loaded_ctx] <= (loaded_err == ERR_NONE) ? CTX_RESIDENT : CTX_FREE;
      if (loaded_take) ctx_rec[loaded_ctx].combined <= loaded_combined;

      // Soft-buffer reports
      for (int k = 0; k < CTX_ALL; k++) begin
        if (ctx_report_hit[k]) begin
          ctx_report_open[k] <= 1'b0;
          if (report_failed) ctx_rec[k].sb_lost <= 1'b1;
        end
      end
      for (int r = 0; r < RELOADS; r++) begin
        if (pool_report_hit[r]) begin
          pool_report_open[r] <= 1'b0;
          if (report_failed) pool_rec[r].sb_lost <= 1'b1;
        end
      end

      // Reservations of UEs that no longer have anything to load
      for (int k = 0; k < CTX_ALL; k++) begin
        if (ctx_state[k] == CTX_RESERVED && !work_q[ctx_ue[k]] && !(assign_go && assign_ctx == GCTX_W'(k)) && !(commit_try && commit_ue == ctx_ue[k]))
          ctx_state[k] <= CTX_FREE;
      end

      // Stop requests to the slices
      for (int k = 0; k < CTX_ALL; k++) begin
        logic released;
        released = 1'b0;
        for (int e = 0; e < ENGINES; e++) if (release_valid[e] && release_ctx[e] == GCTX_W'(k)) released = 1'b1;
        ctx_abort[k] <= (ctx_state[k] == CTX_RESIDENT) && ctx_expired[k] && !released;
      end
      if (evict_go) ctx_evict[evict_ctx] <= 1'b1;

      // Releases by the slices
      for (int e = 0; e < ENGINES; e++) begin
        if (release_valid[e]) begin
          ctx_state[release_ctx[e]] <= CTX_FREE;
          ctx_evict[release_ctx[e]] <= 1'b0;
          ctx_abort[release_ctx[e]] <= 1'b0;
          if (release_evicted[e]) begin
            pool_valid[pool_slot[e]] <= 1'b1;
            pool_rec[pool_slot[e]]   <= ctx_rec[release_ctx[e]];
            pool_expired[pool_slot[e]] <= expired_next(ctx_expired[release_ctx[e]], ctx_rec[release_ctx[e]].tag);
            pool_report_open[pool_slot[e]] <= ctx_report_open[release_ctx[e]] && !ctx_report_hit[release_ctx[e]];
            if (ctx_report_hit[release_ctx[e]] && report_failed) pool_rec[pool_slot[e]].sb_lost <= 1'b1;
          end
        end
      end
      if (pool_flush) pool_valid[flush_index] <= 1'b0;
      if (pool_take) pool_valid[POOL_W'(pool_take_index)] <= 1'b0;
    end
  end

  // Start cursors follow their records into the contexts and the pool
  uci_cursor_t ctx_cursor[CTX_ALL];
  uci_cursor_t assign_cursor;

  always_comb begin
    assign_cursor = buf_cursor[0];
    for (int b = 0; b < STAGE_BUFFERS; b++) if (start_buf_q == BUF_W'(b)) assign_cursor = buf_cursor[b];
    if (start_from_pool_q) assign_cursor = pool_cursor[start_pool_q];
  end

  always_ff @(posedge clk) begin
    if (assign_go) ctx_cursor[assign_ctx] <= assign_cursor;
    for (int e = 0; e < ENGINES; e++) if (release_valid[e] && release_evicted[e]) pool_cursor[pool_slot[e]] <= ctx_cursor[release_ctx[e]];
  end

endmodule
