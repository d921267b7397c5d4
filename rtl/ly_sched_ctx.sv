// Scheduler contexts: the staging buffers, the contexts and the reload pool of
// evicted code blocks, with a registered per-UE view of what each UE holds. It
// starts second load phases, reserves free contexts for waiting UEs and evicts
// the newest context of the UE holding the most while another waits. Credit
// orders the candidates, and a UE out of credit stands back while a UE in
// credit has a code block on its way to a context. When both staging buffers
// are stuck behind that rule while a UE waits for a buffer, one staged block
// takes a free context anyway and its buffer is owed to the waiting UEs.
module ly_sched_ctx
  import ly_pkg::*;
#(
    parameter int unsigned KEY_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic head_ready[UES],
    input logic has_job[UES],
    input logic in_credit[UES],
    input logic tag_expired[JOBS],

    input logic commit_try,
    input logic commit,
    input logic [UE_W-1:0] commit_ue,
    input logic [TAG_W-1:0] commit_tag,
    input logic [C_W-1:0] commit_cb,
    input logic build_valid,
    input cb_t build_cb,
    input logic build_buf,
    input logic dispatch_take,
    input logic dispatch_buf,

    input logic staged_take,
    input logic staged_buffer,
    input err_e staged_err,
    input logic [NCB_W-1:0] staged_fill_end,
    input logic loaded_take,
    input logic [CTX_W-1:0] loaded_ctx,
    input err_e loaded_err,
    input logic pool_flush,
    input logic [CTX_W-1:0] flush_index,
    input logic stale_drop,
    input logic stale_buf,

    input logic release_valid,
    input logic [CTX_W-1:0] release_ctx,
    input logic release_evicted,

    ly_cb_if.src phase2,
    output logic ctx_abort[CONTEXTS],
    output logic ctx_evict[CONTEXTS],
    output logic abort_stage[STAGE_BUFFERS],

    output logic [2:0] buf_state_bits[STAGE_BUFFERS],
    output logic [UE_W-1:0] buf_ue[STAGE_BUFFERS],
    output cb_t buf_rec[STAGE_BUFFERS],
    output logic buf_expired[STAGE_BUFFERS],
    output logic [1:0] ctx_state_bits[CONTEXTS],
    output logic [UE_W-1:0] ctx_ue[CONTEXTS],
    output cb_t ctx_rec[CONTEXTS],
    output logic ctx_expired[CONTEXTS],
    output logic pool_valid[CONTEXTS],
    output logic [UE_W-1:0] pool_ue[CONTEXTS],
    output cb_t pool_rec[CONTEXTS],
    output logic pool_expired[CONTEXTS],
    output logic any_free_buf,
    output logic free_buf,

    output logic [KEY_W-1:0] key_q[UES],
    output logic eligible_q[UES],
    output logic waiting_q[UES],
    output logic fresh_q[UES],
    output logic backlogged_q[UES],

    output logic assign_go,
    output logic [CTX_W-1:0] assign_ctx,
    output logic [UE_W-1:0] assign_ue,
    output logic reserve_go,
    output logic [CTX_W-1:0] free_ctx,
    output logic evict_go
);

  localparam int unsigned RELOADS = CONTEXTS;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned BUF_W = 1;
  localparam int unsigned POOL_W = (RELOADS > 1) ? $clog2(RELOADS) : 1;
  localparam int unsigned RANK_W = 2;
  localparam logic [RANK_W-1:0] RANK_RESERVED = 2'd0;
  localparam logic [RANK_W-1:0] RANK_CREDIT = 2'd1;
  localparam logic [RANK_W-1:0] RANK_DEBT = 2'd2;
  localparam logic [RANK_W-1:0] RANK_HOLDER = 2'd3;

  // A wait this old evicts even with a context free, because the waiting UE
  // may be held up by a slow first load phase rather than by a context. Two
  // more evictions at a layer boundary each must still fit the 1,000-cycle
  // window of the specification.
  localparam int unsigned EVICT_AGE = 400;
  localparam int unsigned AGE_W = $clog2(EVICT_AGE + 1);

  // Wait ages in ticks of 128 cycles. A stuck buffer is only moved while no
  // wait has seen two ticks, so every wait is younger than 256 cycles and the
  // eviction of the extra context, at most EVICT_AGE later, still falls in
  // the window of every wait.
  localparam int unsigned TICK_W = 7;
  localparam logic [1:0] YOUNG_TICKS = 2'd2;

  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_DISPATCH,
    BUF_PHASE1,
    BUF_STAGED,
    BUF_PHASE2
  } buf_state_e;

  typedef enum logic [1:0] {
    CTX_FREE,
    CTX_RESERVED,
    CTX_LOADING,
    CTX_RESIDENT
  } ctx_state_e;

  // Staging buffers, contexts and the reload pool
  buf_state_e buf_state[STAGE_BUFFERS];
  logic older_buffer;
  ctx_state_e ctx_state[CONTEXTS];
  logic ctx_has_buffer[CONTEXTS];
  logic [BUF_W-1:0] ctx_buffer[CONTEXTS];
  logic ctx_newer[CONTEXTS][CONTEXTS];

  // Registered per-UE view
  logic pending_q[UES];
  logic reservable_q[UES];
  logic claim_q[UES];
  logic work_q[UES];
  logic starved_q[UES];
  logic any_waiting_q;
  logic any_unserved_q;
  logic any_claim_q;
  logic any_credit_fresh_q;
  logic any_credit_waiting_q;
  logic any_starved_q;
  logic any_old_wait_q;
  logic owed_q;
  logic [TICK_W-1:0] tick_count;
  logic [1:0] wait_ticks[UES];
  logic [COUNT_W-1:0] victim_count_q;
  logic any_free_ctx;

  always_comb begin
    for (int b = 0; b < STAGE_BUFFERS; b++) buf_expired[b] = tag_expired[buf_rec[b].tag];
    for (int k = 0; k < CONTEXTS; k++) ctx_expired[k] = tag_expired[ctx_rec[k].tag];
    for (int r = 0; r < RELOADS; r++) pool_expired[r] = tag_expired[pool_rec[r].tag];
    any_free_ctx = 1'b0;
    free_ctx = '0;
    for (int k = CONTEXTS - 1; k >= 0; k--) begin
      if (ctx_state[k] == CTX_FREE) begin
        any_free_ctx = 1'b1;
        free_ctx = CTX_W'(k);
      end
    end
    any_free_buf = 1'b0;
    free_buf = '0;
    for (int b = STAGE_BUFFERS - 1; b >= 0; b--) begin
      if (buf_state[b] == BUF_FREE) begin
        any_free_buf = 1'b1;
        free_buf = BUF_W'(b);
      end
    end
  end

  // Contexts held by the UEs that the decisions below look at, from the current state
  logic [COUNT_W-1:0] reserve_held;
  logic [COUNT_W-1:0] victim_held;
  logic pool_held[RELOADS];
  logic [COUNT_W-1:0] buf_holds[STAGE_BUFFERS];
  logic [UE_W-1:0] reserve_ue;
  logic [UE_W-1:0] victim_ue_q;

  always_comb begin
    reserve_held = '0;
    victim_held  = '0;
    for (int r = 0; r < RELOADS; r++) pool_held[r] = 1'b0;
    for (int b = 0; b < STAGE_BUFFERS; b++) buf_holds[b] = '0;
    for (int k = 0; k < CONTEXTS; k++) begin
      if (ctx_state[k] != CTX_FREE) begin
        if (ctx_ue[k] == reserve_ue) reserve_held = reserve_held + 1'b1;
        if (ctx_ue[k] == victim_ue_q) victim_held = victim_held + 1'b1;
        for (int r = 0; r < RELOADS; r++) if (ctx_ue[k] == pool_rec[r].ue) pool_held[r] = 1'b1;
        for (int b = 0; b < STAGE_BUFFERS; b++) if (ctx_ue[k] == buf_rec[b].ue) buf_holds[b] = buf_holds[b] + 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Per-UE view, one cycle behind the state. Every action below checks the
  // current state of what it touches, so the lag costs a cycle at most.
  //--------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) begin
        key_q[u] <= '0;
        eligible_q[u] <= 1'b0;
        waiting_q[u] <= 1'b0;
        pending_q[u] <= 1'b0;
        reservable_q[u] <= 1'b0;
        claim_q[u] <= 1'b0;
        fresh_q[u] <= 1'b0;
        work_q[u] <= 1'b0;
        starved_q[u] <= 1'b0;
        backlogged_q[u] <= 1'b0;
        wait_ticks[u] <= '0;
      end
      tick_count <= '0;
      any_waiting_q <= 1'b0;
      any_unserved_q <= 1'b0;
      any_claim_q <= 1'b0;
      any_credit_fresh_q <= 1'b0;
      any_credit_waiting_q <= 1'b0;
      any_starved_q <= 1'b0;
      any_old_wait_q <= 1'b0;
    end else begin
      logic any_waiting;
      logic any_unserved;
      logic any_claim;
      logic any_credit_fresh;
      logic any_credit_waiting;
      logic any_starved;
      logic any_old_wait;
      any_waiting = 1'b0;
      any_unserved = 1'b0;
      any_claim = 1'b0;
      any_credit_fresh = 1'b0;
      any_credit_waiting = 1'b0;
      any_starved = 1'b0;
      any_old_wait = 1'b0;
      tick_count <= tick_count + 1'b1;
      for (int u = 0; u < UES; u++) begin
        logic [COUNT_W-1:0] holds;
        logic [COUNT_W-1:0] loaded_holds;
        logic [COUNT_W-1:0] buffers;
        logic phase2_only;
        logic reserved;
        logic reload;
        logic pooled;
        logic staged_here;
        logic fresh;
        logic waiting;
        logic loading;
        logic starved;
        holds = '0;
        loaded_holds = '0;
        buffers = '0;
        phase2_only = 1'b1;
        reserved = 1'b0;
        reload = 1'b0;
        pooled = 1'b0;
        staged_here = 1'b0;
        for (int k = 0; k < CONTEXTS; k++) begin
          if (ctx_state[k] != CTX_FREE && ctx_ue[k] == UE_W'(u)) holds = holds + 1'b1;
          if ((ctx_state[k] == CTX_LOADING || ctx_state[k] == CTX_RESIDENT) && ctx_ue[k] == UE_W'(u)) loaded_holds = loaded_holds + 1'b1;
          if (ctx_state[k] == CTX_RESERVED && ctx_ue[k] == UE_W'(u)) reserved = 1'b1;
        end
        for (int b = 0; b < STAGE_BUFFERS; b++) begin
          if (buf_state[b] != BUF_FREE && buf_rec[b].ue == UE_W'(u)) begin
            buffers = buffers + 1'b1;
            if (buf_state[b] != BUF_PHASE2) phase2_only = 1'b0;
            if (buf_state[b] == BUF_STAGED && !buf_expired[b]) staged_here = 1'b1;
          end
        end
        for (int r = 0; r < RELOADS; r++) begin
          if (pool_valid[r] && pool_rec[r].ue == UE_W'(u)) begin
            pooled = 1'b1;
            if (!pool_expired[r]) reload = 1'b1;
          end
        end
        fresh   = head_ready[u] && !reload;
        // A reservation is not a context yet, so its UE still waits
        waiting = (fresh || reload || staged_here) && (loaded_holds == '0);
        loading = reload || (buffers != '0 && !phase2_only);
        starved = fresh && (buffers == '0) && (loaded_holds == '0);
        key_q[u] <= {!in_credit[u], reserved ? (KEY_W - 1)'(0) : (KEY_W - 1)'(COUNT_W'(1) + holds + buffers)};
        if (owed_q) eligible_q[u] <= starved;
        else eligible_q[u] <= fresh && (buffers == '0 || (buffers == COUNT_W'(1) && phase2_only)) && (in_credit[u] || reserved || !any_credit_fresh_q);
        waiting_q[u] <= waiting;
        pending_q[u] <= (fresh || loading) && (holds == '0);
        reservable_q[u] <= (fresh || loading) && (holds == '0) && (in_credit[u] || loading || !any_credit_fresh_q || !any_credit_waiting_q);
        claim_q[u] <= loading && (holds == '0) && in_credit[u];
        fresh_q[u] <= fresh;
        work_q[u] <= fresh || loading;
        starved_q[u] <= starved;
        backlogged_q[u] <= has_job[u] || (loaded_holds != '0) || (buffers != '0) || pooled;
        any_waiting = any_waiting || waiting;
        any_unserved = any_unserved || (waiting && !reserved);
        any_claim = any_claim || (loading && (holds == '0) && in_credit[u]);
        any_credit_fresh = any_credit_fresh || (fresh && in_credit[u]);
        any_credit_waiting = any_credit_waiting || (waiting && in_credit[u]);
        any_starved = any_starved || starved;
        any_old_wait = any_old_wait || (waiting && wait_ticks[u] >= YOUNG_TICKS);
        if (!waiting_q[u]) wait_ticks[u] <= '0;
        else if (tick_count == '1 && wait_ticks[u] != '1) wait_ticks[u] <= wait_ticks[u] + 1'b1;
      end
      any_waiting_q <= any_waiting;
      any_unserved_q <= any_unserved;
      any_claim_q <= any_claim;
      any_credit_fresh_q <= any_credit_fresh;
      any_credit_waiting_q <= any_credit_waiting;
      any_starved_q <= any_starved;
      any_old_wait_q <= any_old_wait;
    end
  end

  // UE holding the most contexts. Only owners of contexts can hold any, so we
  // count per context rather than search the UEs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_ue_q <= '0;
      victim_count_q <= '0;
    end else begin
      logic [UE_W-1:0] best_ue;
      logic [COUNT_W-1:0] best_count;
      best_ue = '0;
      best_count = '0;
      for (int k = 0; k < CONTEXTS; k++) begin
        logic [COUNT_W-1:0] count;
        count = '0;
        if (ctx_state[k] == CTX_LOADING || ctx_state[k] == CTX_RESIDENT) begin
          for (int j = 0; j < CONTEXTS; j++) begin
            if ((ctx_state[j] == CTX_LOADING || ctx_state[j] == CTX_RESIDENT) && ctx_ue[j] == ctx_ue[k]) count = count + 1'b1;
          end
        end
        if (count > best_count) begin
          best_count = count;
          best_ue = ctx_ue[k];
        end
      end
      victim_ue_q <= best_ue;
      victim_count_q <= best_count;
    end
  end

  // Age of the current wait while some UE holds several contexts
  logic [AGE_W-1:0] wait_age;

  always_ff @(posedge clk) begin
    if (!rst_n) wait_age <= '0;
    else if (!any_waiting_q || victim_count_q <= COUNT_W'(1)) wait_age <= '0;
    else if (wait_age != AGE_W'(EVICT_AGE)) wait_age <= wait_age + 1'b1;
  end

  //--------------------------------------------------------------------------
  // Phase-2 start, reservation and eviction, at most one a cycle
  //--------------------------------------------------------------------------
  logic phase2_valid_q;
  cb_t phase2_cb_q;
  logic [BUF_W-1:0] phase2_buf_q;
  logic [CTX_W-1:0] phase2_ctx_q;
  logic assign_from_pool;
  logic [POOL_W-1:0] assign_pool;
  logic [BUF_W-1:0] assign_buf;
  cb_t assign_rec;
  logic [UE_W-1:0] reserve_next;
  logic [CTX_W-1:0] evict_ctx;
  logic evict_pending;
  logic [POOL_W:0] pool_count;
  logic [1:0] evict_hold;

  logic [RANK_W-1:0] pool_rank[RELOADS];
  logic pool_reserved[RELOADS];
  logic [CTX_W-1:0] pool_reserved_ctx[RELOADS];
  logic [RANK_W-1:0] buf_rank[STAGE_BUFFERS];
  logic buf_reserved[STAGE_BUFFERS];
  logic [CTX_W-1:0] buf_reserved_ctx[STAGE_BUFFERS];

  // Rank of a candidate for a context: its own reservation, then UEs with no
  // context in credit, then out of credit, then UEs that hold one already
  function automatic logic [RANK_W-1:0] rank_of(input logic reserved, input logic held, input logic credit);
    if (reserved) return RANK_RESERVED;
    if (held) return RANK_HOLDER;
    if (credit) return RANK_CREDIT;
    return RANK_DEBT;
  endfunction

  // Whether a rank may take the free context now. A UE out of credit stands
  // back while a UE in credit has a code block on its way to a context, and a
  // UE holding one already only takes another while nobody waits.
  logic [(1<<RANK_W)-1:0] rank_allowed;

  always_comb begin
    rank_allowed[RANK_RESERVED] = 1'b1;
    rank_allowed[RANK_CREDIT] = any_free_ctx;
    rank_allowed[RANK_DEBT] = any_free_ctx && !any_claim_q;
    rank_allowed[RANK_HOLDER] = any_free_ctx && !any_waiting_q;
  end

  always_comb begin
    for (int r = 0; r < RELOADS; r++) begin
      pool_reserved[r] = 1'b0;
      pool_reserved_ctx[r] = '0;
      for (int k = 0; k < CONTEXTS; k++) begin
        if (ctx_state[k] == CTX_RESERVED && ctx_ue[k] == pool_rec[r].ue) begin
          pool_reserved[r] = 1'b1;
          pool_reserved_ctx[r] = CTX_W'(k);
        end
      end
      pool_rank[r] = rank_of(pool_reserved[r], pool_held[r], in_credit[pool_rec[r].ue]);
    end
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      buf_reserved[b] = 1'b0;
      buf_reserved_ctx[b] = '0;
      for (int k = 0; k < CONTEXTS; k++) begin
        if (ctx_state[k] == CTX_RESERVED && ctx_ue[k] == buf_rec[b].ue) begin
          buf_reserved[b] = 1'b1;
          buf_reserved_ctx[b] = CTX_W'(k);
        end
      end
      buf_rank[b] = rank_of(buf_reserved[b], buf_holds[b] != '0, in_credit[buf_rec[b].ue]);
    end
  end

  // Both buffers stuck: each holds a staged block of a UE that holds a
  // context, so neither may take a free one while a UE waits, and a UE
  // without a buffer can't get one either. The block of the UE holding fewer
  // contexts takes a free context, or else one reserved for a UE without a
  // buffer, and the buffer it frees is owed to a UE without one. The extra
  // context is evicted again under the waiting rule, so this needs room in
  // the pool and only young waits.
  logic stuck;
  logic stuck_buf;
  logic stuck_idle;
  logic [CTX_W-1:0] stuck_ctx;

  always_comb begin
    pool_count = '0;
    for (int r = 0; r < RELOADS; r++) if (pool_valid[r]) pool_count = pool_count + 1'b1;
    stuck_idle = any_free_ctx;
    stuck_ctx  = free_ctx;
    for (int k = CONTEXTS - 1; k >= 0; k--) begin
      if (!any_free_ctx && ctx_state[k] == CTX_RESERVED && starved_q[ctx_ue[k]]) begin
        stuck_idle = 1'b1;
        stuck_ctx  = CTX_W'(k);
      end
    end
    stuck = stuck_idle && any_starved_q && !any_old_wait_q && !owed_q && (pool_count < (POOL_W + 1)'(RELOADS));
    for (int b = 0; b < STAGE_BUFFERS; b++) if (buf_state[b] != BUF_STAGED || buf_expired[b] || buf_holds[b] == '0) stuck = 1'b0;
    stuck_buf = older_buffer;
    if (buf_holds[!older_buffer] < buf_holds[older_buffer]) stuck_buf = !older_buffer;
  end

  // Lowest rank wins, the pool wins ties in its own order, and the older
  // staged buffer wins between buffers. Every pair of candidates is compared
  // at once and the winner picked one-hot, because a compare chain through
  // the candidates was too slow for the context writes behind it.
  localparam int unsigned CANDIDATES = RELOADS + STAGE_BUFFERS;

  logic swap_go;
  logic [CANDIDATES-1:0] cand_valid;
  logic [CANDIDATES-1:0] cand_win;
  logic [RANK_W-1:0] cand_rank[CANDIDATES];
  logic [CTX_W-1:0] cand_ctx[CANDIDATES];
  logic [BUF_W-1:0] cand_buf[CANDIDATES];
  cb_t cand_rec[CANDIDATES];

  always_comb begin
    for (int r = 0; r < RELOADS; r++) begin
      cand_valid[r] = pool_valid[r] && !pool_expired[r] && rank_allowed[pool_rank[r]];
      cand_rank[r] = pool_rank[r];
      cand_ctx[r] = pool_reserved[r] ? pool_reserved_ctx[r] : free_ctx;
      cand_buf[r] = '0;
      cand_rec[r] = pool_rec[r];
    end
    for (int i = 0; i < STAGE_BUFFERS; i++) begin
      logic [BUF_W-1:0] b;
      b = (i == 0) ? older_buffer : !older_buffer;
      cand_valid[RELOADS+i] = buf_state[b] == BUF_STAGED && !buf_expired[b] && rank_allowed[buf_rank[b]];
      cand_rank[RELOADS+i] = buf_rank[b];
      cand_ctx[RELOADS+i] = buf_reserved[b] ? buf_reserved_ctx[b] : free_ctx;
      cand_buf[RELOADS+i] = b;
      cand_rec[RELOADS+i] = buf_rec[b];
    end
    for (int i = 0; i < CANDIDATES; i++) begin
      cand_win[i] = cand_valid[i];
      for (int j = 0; j < CANDIDATES; j++) begin
        if (j != i && cand_valid[j] && (cand_rank[j] < cand_rank[i] || (cand_rank[j] == cand_rank[i] && j < i))) cand_win[i] = 1'b0;
      end
    end
  end

  always_comb begin
    logic any_win;
    logic pool_flushed;
    logic [CTX_W-1:0] win_ctx;
    logic [BUF_W-1:0] win_buf;
    logic [$bits(cb_t)-1:0] win_rec;
    any_win = |cand_win;
    swap_go = !any_win && stuck;
    assign_from_pool = 1'b0;
    assign_pool = '0;
    pool_flushed = 1'b0;
    win_ctx = '0;
    win_buf = '0;
    win_rec = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      win_ctx = win_ctx | (cand_win[i] ? cand_ctx[i] : '0);
      win_buf = win_buf | (cand_win[i] ? cand_buf[i] : '0);
      win_rec = win_rec | (cand_win[i] ? cand_rec[i] : '0);
    end
    for (int r = 0; r < RELOADS; r++) begin
      assign_from_pool = assign_from_pool || cand_win[r];
      assign_pool = assign_pool | (cand_win[r] ? POOL_W'(r) : '0);
      pool_flushed = pool_flushed || (cand_win[r] && pool_flush && flush_index == POOL_W'(r));
    end

    // No winner leaves the free context and buffer 0 on the outputs
    if (swap_go) begin
      assign_buf = stuck_buf;
      assign_ctx = stuck_ctx;
      assign_rec = buf_rec[stuck_buf];
    end else if (any_win) begin
      assign_buf = win_buf;
      assign_ctx = win_ctx;
      assign_rec = cb_t'(win_rec);
    end else begin
      assign_buf = '0;
      assign_ctx = free_ctx;
      assign_rec = buf_rec[0];
    end
    assign_go = (any_win || swap_go) && !phase2_valid_q && !pool_flushed;
    swap_go = swap_go && assign_go;
    assign_rec.reload = assign_from_pool;
  end

  assign assign_ue = assign_rec.ue;

  // Reservation for a UE that has something to load and no context,
  // round-robin, and first among UEs in credit whose code block is already on
  // its way. A UE out of credit with only a code block ready gets one only
  // when no UE in credit waits, since the context would otherwise stay idle
  // and its wait would evict another UE's work. A UE whose only code block is still in phase 1 gets one too, so
  // that the context does not go back to a UE holding several and get evicted
  // again. The search is registered, and the reservation checks the candidate
  // again.
  logic reserve_found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_found <= 1'b0;
      reserve_ue <= '0;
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
      reserve_ue <= found_high ? high_ue : low_ue;
    end
  end

  assign reserve_go = reserve_found && !assign_go && any_free_ctx && pending_q[reserve_ue] && (reserve_held == '0);

  // Eviction of the newest resident context of the UE holding the most
  logic victim_ctx  [CONTEXTS];
  logic evict_found;

  always_comb begin
    evict_pending = 1'b0;
    for (int k = 0; k < CONTEXTS; k++) if (ctx_evict[k]) evict_pending = 1'b1;
    for (int k = 0; k < CONTEXTS; k++) begin
      victim_ctx[k] = (ctx_state[k] == CTX_RESIDENT) && (ctx_ue[k] == victim_ue_q) && !ctx_abort[k] && !ctx_expired[k];
    end
    evict_found = 1'b0;
    evict_ctx   = '0;
    for (int k = 0; k < CONTEXTS; k++) begin
      logic newest;
      newest = victim_ctx[k];
      for (int j = 0; j < CONTEXTS; j++) if (j != k && victim_ctx[j] && ctx_newer[j][k]) newest = 1'b0;
      if (newest) begin
        evict_found = 1'b1;
        evict_ctx   = CTX_W'(k);
      end
    end
    evict_go = (evict_hold == '0) && ((any_unserved_q && !any_free_ctx) || wait_age == AGE_W'(EVICT_AGE)) && !assign_go && !reserve_go && !evict_pending &&
        (pool_count < (POOL_W + 1)'(RELOADS)) && (victim_count_q > COUNT_W'(1)) && (victim_held > COUNT_W'(1)) && evict_found;
  end

  assign phase2.valid = phase2_valid_q;
  assign phase2.cb = phase2_cb_q;
  assign phase2.buffer = phase2_buf_q;
  assign phase2.ctx = phase2_ctx_q;
  assign phase2.err = ERR_NONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase2_valid_q <= 1'b0;
      reserve_next <= '0;
      owed_q <= 1'b0;
      evict_hold <= '0;
    end else begin
      if (assign_go) phase2_valid_q <= 1'b1;
      else if (phase2.ready) phase2_valid_q <= 1'b0;
      if (reserve_go) reserve_next <= reserve_ue + 1'b1;
      if (swap_go) owed_q <= 1'b1;
      else if (commit || !any_starved_q) owed_q <= 1'b0;

      // The per-UE view lags by two cycles, so give it time to see a new
      // owner before deciding that someone still waits
      if (reserve_go || assign_go || release_valid || loaded_take) evict_hold <= 2'd3;
      else if (evict_hold != '0) evict_hold <= evict_hold - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (assign_go) begin
      phase2_cb_q  <= assign_rec;
      phase2_buf_q <= assign_buf;
      phase2_ctx_q <= assign_ctx;
    end
  end

  //--------------------------------------------------------------------------
  // Buffers, contexts and pool
  //--------------------------------------------------------------------------
  logic [POOL_W-1:0] pool_free_index;

  always_comb begin
    pool_free_index = '0;
    for (int r = RELOADS - 1; r >= 0; r--) if (!pool_valid[r]) pool_free_index = POOL_W'(r);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < STAGE_BUFFERS; b++) buf_state[b] <= BUF_FREE;
      older_buffer <= 1'b0;
      for (int k = 0; k < CONTEXTS; k++) begin
        ctx_state[k] <= CTX_FREE;
        ctx_evict[k] <= 1'b0;
        ctx_abort[k] <= 1'b0;
        ctx_has_buffer[k] <= 1'b0;
        for (int j = 0; j < CONTEXTS; j++) ctx_newer[k][j] <= 1'b0;
      end
      for (int r = 0; r < RELOADS; r++) pool_valid[r] <= 1'b0;
    end else begin
      // Dispatch
      if (commit) begin
        buf_state[free_buf]   <= BUF_DISPATCH;
        buf_rec[free_buf].ue  <= commit_ue;
        buf_rec[free_buf].tag <= commit_tag;
        buf_rec[free_buf].cb  <= commit_cb;
      end
      if (build_valid) buf_rec[build_buf] <= build_cb;
      if (dispatch_take) buf_state[dispatch_buf] <= BUF_PHASE1;

      // End of phase 1
      if (staged_take) begin
        if (staged_err != ERR_NONE || buf_expired[staged_buffer]) begin
          buf_state[staged_buffer] <= BUF_FREE;
        end else begin
          buf_state[staged_buffer] <= BUF_STAGED;
          buf_rec[staged_buffer].fill_end <= staged_fill_end;
          older_buffer <= (buf_state[!staged_buffer] == BUF_STAGED) ? !staged_buffer : staged_buffer;
        end
      end
      if (stale_drop) buf_state[stale_buf] <= BUF_FREE;

      // Start of phase 2
      if (assign_go) begin
        ctx_state[assign_ctx] <= CTX_LOADING;
        ctx_ue[assign_ctx] <= assign_rec.ue;
        ctx_rec[assign_ctx] <= assign_rec;
        ctx_has_buffer[assign_ctx] <= !assign_from_pool;
        ctx_buffer[assign_ctx] <= assign_buf;
        for (int j = 0; j < CONTEXTS; j++) begin
          ctx_newer[assign_ctx][j] <= (CTX_W'(j) != assign_ctx);
          ctx_newer[j][assign_ctx] <= 1'b0;
        end
        if (assign_from_pool) pool_valid[assign_pool] <= 1'b0;
        else buf_state[assign_buf] <= BUF_PHASE2;
      end
      if (reserve_go) begin
        ctx_state[free_ctx] <= CTX_RESERVED;
        ctx_ue[free_ctx] <= reserve_ue;
      end

      // End of phase 2
      if (loaded_take) begin
        if (ctx_has_buffer[loaded_ctx]) buf_state[ctx_buffer[loaded_ctx]] <= BUF_FREE;
        ctx_has_buffer[loaded_ctx] <= 1'b0;
        ctx_state[loaded_ctx] <= (loaded_err == ERR_NONE) ? CTX_RESIDENT : CTX_FREE;
      end

      // Reservations of UEs that no longer have anything to load
      for (int k = 0; k < CONTEXTS; k++) begin
        if (ctx_state[k] == CTX_RESERVED && !work_q[ctx_ue[k]] && !(assign_go && assign_ctx == CTX_W'(k)) && !(commit_try && commit_ue == ctx_ue[k]))
          ctx_state[k] <= CTX_FREE;
      end

      // Stop requests to the core
      for (int k = 0; k < CONTEXTS; k++) begin
        ctx_abort[k] <= (ctx_state[k] == CTX_RESIDENT) && ctx_expired[k] && !(release_valid && release_ctx == CTX_W'(k));
      end
      if (evict_go) ctx_evict[evict_ctx] <= 1'b1;

      // Release by the core
      if (release_valid) begin
        ctx_state[release_ctx] <= CTX_FREE;
        ctx_evict[release_ctx] <= 1'b0;
        ctx_abort[release_ctx] <= 1'b0;
        if (release_evicted) begin
          pool_valid[pool_free_index] <= 1'b1;
          pool_rec[pool_free_index]   <= ctx_rec[release_ctx];
        end
      end
      if (pool_flush) pool_valid[flush_index] <= 1'b0;
    end
  end

  // Plain copies of the state for the other units and the checkers
  always_comb begin
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      buf_state_bits[b] = buf_state[b];
      buf_ue[b] = buf_rec[b].ue;
      abort_stage[b] = (buf_state[b] == BUF_PHASE1 || buf_state[b] == BUF_PHASE2) && buf_expired[b];
    end
    for (int k = 0; k < CONTEXTS; k++) ctx_state_bits[k] = ctx_state[k];
    for (int r = 0; r < RELOADS; r++) pool_ue[r] = pool_rec[r].ue;
  end

endmodule
