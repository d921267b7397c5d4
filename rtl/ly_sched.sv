// Scheduler: per-UE code-block dispatch, context assignment, eviction and deadlines.
// Accepted jobs queue per UE, and we dispatch their code blocks one at a time into a
// free staging buffer, choosing the UE that holds the fewest contexts and buffers and
// breaking ties by weighted round-robin. A staged code block takes a context when its
// second load phase starts. A UE that waits with no context gets a free one reserved,
// or an eviction frees one, and jobs past their deadline are stopped wherever they are.
module ly_sched
  import ly_pkg::*;
(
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

  localparam int unsigned RELOADS = CONTEXTS;
  localparam int unsigned QUEUE_W = $clog2(TAGS_PER_UE);
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned KEY_W = 3;
  localparam int unsigned BUF_W = 1;
  localparam int unsigned POOL_W = (RELOADS > 1) ? $clog2(RELOADS) : 1;
  localparam int unsigned FAIL_DEPTH = 4;
  localparam logic [SYND_W-1:0] NO_WEIGHT = '1;

  // A wait this old evicts even with a context free, because the waiting UE
  // may be held up by a slow first load phase rather than by a context. Two
  // more evictions at a layer boundary each must still fit the 1,000-cycle
  // window of the specification.
  localparam int unsigned EVICT_AGE = 400;
  localparam int unsigned AGE_W = $clog2(EVICT_AGE + 1);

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

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [C_W-1:0] cb;
    logic loaded;
    err_e err;
  } fail_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    desc_t desc;
    ue_snap_t snap;
  } table_t;

  function automatic logic memory_error(input err_e err);
    return (err == ERR_LLR_READ) || (err == ERR_SB_READ) || (err == ERR_SB_WRITE);
  endfunction

  // Per-tag state
  logic tag_live[JOBS];
  logic tag_expired[JOBS];
  logic tag_started[JOBS];
  logic [UE_W-1:0] tag_ue[JOBS];
  logic [HARQ_W-1:0] tag_harq[JOBS];
  logic [C_W-1:0] tag_c[JOBS];
  logic [DEADLINE_W-1:0] tag_deadline[JOBS];
  logic [TAG_W-1:0] scan_tag;

  // Per-UE queues and head cache
  logic [TAG_W-1:0] queue_tag[UES][TAGS_PER_UE];
  logic [QUEUE_W-1:0] queue_rd[UES];
  logic [COUNT_W-1:0] queue_count[UES];
  logic [TAG_W-1:0] head_tag[UES];
  logic [C_W-1:0] head_c[UES];
  logic [HARQ_W-1:0] head_harq[UES];
  logic head_expired[UES];
  logic head_started[UES];
  logic [C_W-1:0] cursor[UES];
  logic [HARQ_PROCS-1:0] harq_busy[UES];
  logic head_stale[UES];
  logic head_ready[UES];
  logic head_expired_ready[UES];
  logic head_last[UES];

  // Staging buffers, contexts and the reload pool
  buf_state_e buf_state[STAGE_BUFFERS];
  cb_t buf_rec[STAGE_BUFFERS];
  logic older_buffer;
  ctx_state_e ctx_state[CONTEXTS];
  logic [UE_W-1:0] ctx_ue[CONTEXTS];
  cb_t ctx_rec[CONTEXTS];
  logic ctx_has_buffer[CONTEXTS];
  logic [BUF_W-1:0] ctx_buffer[CONTEXTS];
  logic ctx_evict[CONTEXTS];
  logic ctx_abort[CONTEXTS];
  logic ctx_newer[CONTEXTS][CONTEXTS];
  logic pool_valid[RELOADS];
  cb_t pool_rec[RELOADS];

  // Registered per-UE view
  logic [KEY_W-1:0] key_q[UES];
  logic eligible_q[UES];
  // Only the checker watches the per-UE wait flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic waiting_q[UES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic pending_q[UES];
  logic fresh_q[UES];
  logic work_q[UES];
  logic any_waiting_q;
  logic any_unserved_q;
  logic [UE_W-1:0] victim_ue_q;
  logic [COUNT_W-1:0] victim_count_q;

  // Expiry of the tags that buffers, contexts and pool entries hold
  logic buf_expired[STAGE_BUFFERS];
  logic ctx_expired[CONTEXTS];
  logic pool_expired[RELOADS];
  logic any_free_ctx;
  logic [CTX_W-1:0] free_ctx;
  logic any_free_buf;
  logic [BUF_W-1:0] free_buf;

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

  // Head job of each UE: startable, stopped by its deadline, at its last code block
  logic head_startable[UES];

  always_comb begin
    for (int u = 0; u < UES; u++) head_startable[u] = (queue_count[u] != '0) && !head_stale[u] && (head_started[u] || !harq_busy[u][head_harq[u]]);
  end

  always_comb begin
    for (int u = 0; u < UES; u++) begin
      head_ready[u] = head_startable[u] && !head_expired[u];
      head_expired_ready[u] = head_startable[u] && head_expired[u];
      head_last[u] = (cursor[u] + 1'b1 == head_c[u]);
    end
  end

  // Contexts held by one UE, from the current state
  function automatic logic [COUNT_W-1:0] held_by(input logic [UE_W-1:0] ue);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int k = 0; k < CONTEXTS; k++) if (ctx_state[k] != CTX_FREE && ctx_ue[k] == ue) count = count + 1'b1;
    return count;
  endfunction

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
        fresh_q[u] <= 1'b0;
        work_q[u] <= 1'b0;
      end
      any_waiting_q  <= 1'b0;
      any_unserved_q <= 1'b0;
    end else begin
      logic any_waiting;
      logic any_unserved;
      any_waiting  = 1'b0;
      any_unserved = 1'b0;
      for (int u = 0; u < UES; u++) begin
        logic [COUNT_W-1:0] holds;
        logic [COUNT_W-1:0] loaded_holds;
        logic [COUNT_W-1:0] buffers;
        logic phase2_only;
        logic reserved;
        logic reload;
        logic staged_here;
        logic fresh;
        logic waiting;
        holds = '0;
        loaded_holds = '0;
        buffers = '0;
        phase2_only = 1'b1;
        reserved = 1'b0;
        reload = 1'b0;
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
        for (int r = 0; r < RELOADS; r++) if (pool_valid[r] && pool_rec[r].ue == UE_W'(u) && !pool_expired[r]) reload = 1'b1;
        fresh   = head_ready[u] && !reload;
        // A reservation is not a context yet, so its UE still waits
        waiting = (fresh || reload || staged_here) && (loaded_holds == '0);
        key_q[u] <= reserved ? '0 : KEY_W'(1) + KEY_W'(holds) + KEY_W'(buffers);
        eligible_q[u] <= fresh && (buffers == '0 || (buffers == COUNT_W'(1) && phase2_only));
        waiting_q[u] <= waiting;
        pending_q[u] <= (fresh || reload || (buffers != '0 && !phase2_only)) && (holds == '0);
        fresh_q[u] <= fresh;
        work_q[u] <= fresh || reload || (buffers != '0 && !phase2_only);
        any_waiting  = any_waiting || waiting;
        any_unserved = any_unserved || (waiting && !reserved);
      end
      any_waiting_q  <= any_waiting;
      any_unserved_q <= any_unserved;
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
  // Dispatch pick over two cycles: the lowest key present, then a round-robin
  // scan of the UEs with that key
  //--------------------------------------------------------------------------
  logic [UE_W-1:0] rr_next;
  logic [UE_W-1:0] rr_other;
  logic [WEIGHT_W-1:0] rr_credit;
  logic [UE_W-1:0] rr_start_q;
  logic leader_fresh_q;
  logic [KEY_W-1:0] best_key_q;
  logic pick;
  logic [UE_W-1:0] pick_ue;
  logic dispatch_busy;
  logic lost_lead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_key_q <= '1;
      rr_start_q <= '0;
      leader_fresh_q <= 1'b0;
    end else begin
      logic [(1<<KEY_W)-1:0] present;
      present = '0;
      for (int u = 0; u < UES; u++) if (eligible_q[u]) present[key_q[u]] = 1'b1;
      best_key_q <= '1;
      for (int k = (1 << KEY_W) - 1; k >= 0; k--) if (present[k]) best_key_q <= KEY_W'(k);
      rr_start_q <= fresh_q[rr_next] ? rr_other : rr_next;
      leader_fresh_q <= fresh_q[rr_next];
    end
  end

  always_comb begin
    logic [UES-1:0] match;
    logic found_high;
    logic found_low;
    logic [UE_W-1:0] high_ue;
    logic [UE_W-1:0] low_ue;
    for (int u = 0; u < UES; u++) match[u] = eligible_q[u] && (key_q[u] == best_key_q);
    found_high = 1'b0;
    found_low = 1'b0;
    high_ue = '0;
    low_ue = '0;
    for (int u = UES - 1; u >= 0; u--) begin
      if (match[u]) begin
        found_low = 1'b1;
        low_ue = UE_W'(u);
        if (UE_W'(u) >= rr_start_q) begin
          found_high = 1'b1;
          high_ue = UE_W'(u);
        end
      end
    end
    pick_ue = match[rr_next] ? rr_next : (found_high ? high_ue : low_ue);
    pick = (found_high || found_low) && !dispatch_busy && any_free_buf;
  end

  //--------------------------------------------------------------------------
  // Dispatch commit, one cycle after the pick
  //--------------------------------------------------------------------------
  logic commit_q;
  logic [UE_W-1:0] commit_ue_q;
  logic commit;
  logic commit_reload;
  logic [COUNT_W-1:0] commit_buffers;
  logic commit_phase2_only;
  logic read_q;
  logic [C_W-1:0] read_cb_q;
  logic [BUF_W-1:0] read_buf_q;
  logic [BUF_W-1:0] build_buf[3];
  logic build_busy[3];
  table_t table_data;
  table_t table_in;
  logic build_valid;
  cb_t build_cb;
  logic dispatch_valid_q;
  cb_t dispatch_cb_q;
  logic [BUF_W-1:0] dispatch_buf_q;

  always_comb begin
    commit_reload = 1'b0;
    for (int r = 0; r < RELOADS; r++) if (pool_valid[r] && pool_rec[r].ue == commit_ue_q) commit_reload = 1'b1;
    commit_buffers = '0;
    commit_phase2_only = 1'b1;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (buf_state[b] != BUF_FREE && buf_rec[b].ue == commit_ue_q) begin
        commit_buffers = commit_buffers + 1'b1;
        if (buf_state[b] != BUF_PHASE2) commit_phase2_only = 1'b0;
      end
    end
    commit = commit_q && head_ready[commit_ue_q] && !commit_reload && any_free_buf &&
        (commit_buffers == '0 || (commit_buffers == COUNT_W'(1) && commit_phase2_only));
  end

  assign dispatch_busy = commit_q || read_q || build_busy[0] || build_busy[1] || build_busy[2] || dispatch_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      read_q   <= 1'b0;
      for (int i = 0; i < 3; i++) build_busy[i] <= 1'b0;
      dispatch_valid_q <= 1'b0;
      rr_next <= '0;
      rr_other <= '0;
      rr_credit <= '0;
      lost_lead_q <= 1'b0;
    end else begin
      commit_q <= pick;
      read_q <= commit;
      build_busy[0] <= read_q;
      build_busy[1] <= build_busy[0];
      build_busy[2] <= build_busy[1];
      if (build_valid) dispatch_valid_q <= 1'b1;
      else if (dispatch.ready) dispatch_valid_q <= 1'b0;

      lost_lead_q <= pick && (pick_ue != rr_next) && leader_fresh_q;

      // Weighted round-robin, a cycle after the pick: the leader keeps the lead
      // for weight grants. A leader with work that lost to a UE holding less
      // keeps its lead, and the others rotate behind it, because otherwise the
      // fewest-held rule would hide every weight.
      if (commit_q && lost_lead_q) begin
        rr_other <= commit_ue_q + 1'b1;
      end else if (commit_q) begin
        logic [WEIGHT_W-1:0] weight;
        logic [WEIGHT_W-1:0] used;
        weight = (cfg.weight[commit_ue_q] == '0) ? WEIGHT_W'(1) : cfg.weight[commit_ue_q];
        used   = ((commit_ue_q == rr_next) ? rr_credit : '0) + 1'b1;
        if (used >= weight) begin
          rr_next   <= commit_ue_q + 1'b1;
          rr_credit <= '0;
        end else begin
          rr_next   <= commit_ue_q;
          rr_credit <= used;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) commit_ue_q <= pick_ue;
    if (commit) begin
      read_cb_q  <= cursor[commit_ue_q];
      read_buf_q <= free_buf;
    end
    build_buf[0] <= read_buf_q;
    build_buf[1] <= build_buf[0];
    build_buf[2] <= build_buf[1];
    if (build_valid) begin
      dispatch_cb_q  <= build_cb;
      dispatch_buf_q <= build_buf[2];
    end
  end

  ly_ram_1r1w #(
      .WIDTH($bits(table_t)),
      .DEPTH(JOBS)
  ) u_job_table (
      .clk(clk),
      .rd_en(commit),
      .rd_addr(head_tag[commit_ue_q]),
      .rd_data(table_data),
      .wr_en(job.valid && job.ready),
      .wr_addr(job.job.tag),
      .wr_data(table_in)
  );

  assign table_in.tag  = job.job.tag;
  assign table_in.ue   = job.job.ue;
  assign table_in.desc = job.job.desc;
  assign table_in.snap = job.job.snap;

  ly_sched_build u_build (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_q),
      .in_tag(table_data.tag),
      .in_ue(table_data.ue),
      .in_desc(table_data.desc),
      .in_snap(table_data.snap),
      .in_cb(read_cb_q),
      .out_valid(build_valid),
      .out_cb(build_cb)
  );

  assign dispatch.valid = dispatch_valid_q;
  assign dispatch.cb = dispatch_cb_q;
  assign dispatch.buffer = dispatch_buf_q;
  assign dispatch.ctx = '0;
  assign dispatch.err = ERR_NONE;

  //--------------------------------------------------------------------------
  // Deadline fail steps for the head job of one UE, when no commit runs. The
  // search is registered and the step checks its UE again.
  //--------------------------------------------------------------------------
  logic step_found;
  logic [UE_W-1:0] step_ue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_found <= 1'b0;
      step_ue <= '0;
    end else begin
      step_found <= 1'b0;
      for (int u = UES - 1; u >= 0; u--) begin
        if (head_expired_ready[u]) begin
          step_found <= 1'b1;
          step_ue <= UE_W'(u);
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Fail records
  //--------------------------------------------------------------------------
  logic fail_in_ready;
  logic fail_push;
  fail_t fail_in;
  fail_t fail_out;
  logic fail_out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FAIL_DEPTH+1)-1:0] fail_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic loaded_take;
  logic staged_take;
  logic step;
  logic pool_flush;
  logic [POOL_W-1:0] flush_index;
  logic stale_drop;
  logic [BUF_W-1:0] stale_buf;

  assign loaded.ready = fail_in_ready;
  assign staged.ready = fail_in_ready && !loaded.valid;
  assign loaded_take  = loaded.valid && loaded.ready;
  assign staged_take  = staged.valid && staged.ready;

  always_comb begin
    logic busy;
    busy = (loaded_take && loaded.err != ERR_NONE) || (staged_take && (staged.err != ERR_NONE || buf_expired[staged.buffer]));
    step = !busy && fail_in_ready && step_found && head_expired_ready[step_ue] && !commit;
    busy = busy || step;
    pool_flush = 1'b0;
    flush_index = '0;
    for (int r = RELOADS - 1; r >= 0; r--) begin
      if (pool_valid[r] && pool_expired[r]) begin
        pool_flush  = 1'b1;
        flush_index = POOL_W'(r);
      end
    end
    pool_flush = pool_flush && !busy && fail_in_ready;
    busy = busy || pool_flush;
    stale_drop = 1'b0;
    stale_buf = '0;
    for (int b = STAGE_BUFFERS - 1; b >= 0; b--) begin
      if (buf_state[b] == BUF_STAGED && buf_expired[b] && !(staged_take && staged.buffer == BUF_W'(b))) begin
        stale_drop = 1'b1;
        stale_buf  = BUF_W'(b);
      end
    end
    stale_drop = stale_drop && !busy && fail_in_ready;

    fail_push = 1'b1;
    fail_in.loaded = 1'b0;
    fail_in.err = ERR_DEADLINE;
    if (loaded_take && loaded.err != ERR_NONE) begin
      fail_in.tag = ctx_rec[loaded.ctx].tag;
      fail_in.ue = ctx_rec[loaded.ctx].ue;
      fail_in.cb = ctx_rec[loaded.ctx].cb;
      fail_in.loaded = 1'b1;
      fail_in.err = loaded.err;
    end else if (staged_take && (staged.err != ERR_NONE || buf_expired[staged.buffer])) begin
      fail_in.tag = buf_rec[staged.buffer].tag;
      fail_in.ue  = buf_rec[staged.buffer].ue;
      fail_in.cb  = buf_rec[staged.buffer].cb;
      fail_in.err = (staged.err != ERR_NONE) ? staged.err : ERR_DEADLINE;
    end else if (step) begin
      fail_in.tag = head_tag[step_ue];
      fail_in.ue  = step_ue;
      fail_in.cb  = cursor[step_ue];
    end else if (pool_flush) begin
      fail_in.tag = pool_rec[flush_index].tag;
      fail_in.ue = pool_rec[flush_index].ue;
      fail_in.cb = pool_rec[flush_index].cb;
      fail_in.loaded = 1'b1;
    end else begin
      fail_in.tag = buf_rec[stale_buf].tag;
      fail_in.ue  = buf_rec[stale_buf].ue;
      fail_in.cb  = buf_rec[stale_buf].cb;
      fail_push   = stale_drop;
    end
  end

  ly_fifo #(
      .WIDTH($bits(fail_t)),
      .DEPTH(FAIL_DEPTH)
  ) u_fail (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fail_push),
      .in_ready(fail_in_ready),
      .in_data(fail_in),
      .out_valid(fail_out_valid),
      .out_ready(fail.ready),
      .out_data(fail_out),
      .level(fail_level)
  );

  assign fail.valid = fail_out_valid;
  assign fail.tag = fail_out.tag;
  assign fail.ue = fail_out.ue;
  assign fail.cb = fail_out.cb;
  assign fail.loaded = fail_out.loaded;
  assign fail.result.pass = 1'b0;
  assign fail.result.crc24b_ok = 1'b0;
  assign fail.result.combined = 1'b0;
  assign fail.result.flush_warn = 1'b0;
  assign fail.result.iterations = '0;
  assign fail.result.syndrome = NO_WEIGHT;
  assign fail.result.error = fail_out.err;

  //--------------------------------------------------------------------------
  // Phase-2 assignment, reservation and eviction, at most one a cycle
  //--------------------------------------------------------------------------
  logic phase2_valid_q;
  cb_t phase2_cb_q;
  logic [BUF_W-1:0] phase2_buf_q;
  logic [CTX_W-1:0] phase2_ctx_q;
  logic assign_go;
  logic assign_from_pool;
  logic [POOL_W-1:0] assign_pool;
  logic [BUF_W-1:0] assign_buf;
  logic [CTX_W-1:0] assign_ctx;
  cb_t assign_rec;
  logic reserve_go;
  logic [UE_W-1:0] reserve_ue;
  logic [UE_W-1:0] reserve_next;
  logic evict_go;
  logic [CTX_W-1:0] evict_ctx;
  logic evict_pending;
  logic [POOL_W:0] pool_count;
  logic [1:0] evict_hold;

  logic [1:0] pool_class[RELOADS];
  logic pool_reserved[RELOADS];
  logic [CTX_W-1:0] pool_reserved_ctx[RELOADS];
  logic [1:0] buf_class[STAGE_BUFFERS];
  logic buf_reserved[STAGE_BUFFERS];
  logic [CTX_W-1:0] buf_reserved_ctx[STAGE_BUFFERS];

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
      if (pool_reserved[r]) pool_class[r] = 2'd0;
      else if (held_by(pool_rec[r].ue) == '0) pool_class[r] = 2'd1;
      else pool_class[r] = 2'd2;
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
      if (buf_reserved[b]) buf_class[b] = 2'd0;
      else if (held_by(buf_rec[b].ue) == '0) buf_class[b] = 2'd1;
      else buf_class[b] = 2'd2;
    end
  end

  // Candidate classes: 0 binds a reservation, 1 is a UE without a context,
  // 2 is any other UE and only while nobody waits
  always_comb begin
    logic [1:0] best_class;
    logic [BUF_W-1:0] b;
    assign_go = 1'b0;
    assign_from_pool = 1'b0;
    assign_pool = '0;
    assign_buf = '0;
    assign_ctx = free_ctx;
    assign_rec = buf_rec[0];
    best_class = 2'd3;
    for (int r = RELOADS - 1; r >= 0; r--) begin
      if (pool_valid[r] && !pool_expired[r] && (pool_reserved[r] || (any_free_ctx && (pool_class[r] == 2'd1 || !any_waiting_q))) &&
          pool_class[r] <= best_class) begin
        best_class = pool_class[r];
        assign_go = 1'b1;
        assign_from_pool = 1'b1;
        assign_pool = POOL_W'(r);
        assign_ctx = pool_reserved[r] ? pool_reserved_ctx[r] : free_ctx;
        assign_rec = pool_rec[r];
      end
    end
    for (int i = 0; i < STAGE_BUFFERS; i++) begin
      b = (i == 0) ? older_buffer : !older_buffer;
      if (buf_state[b] == BUF_STAGED && !buf_expired[b] && (buf_reserved[b] || (any_free_ctx && (buf_class[b] == 2'd1 || !any_waiting_q))) &&
          buf_class[b] < best_class) begin
        best_class = buf_class[b];
        assign_go = 1'b1;
        assign_from_pool = 1'b0;
        assign_buf = b;
        assign_ctx = buf_reserved[b] ? buf_reserved_ctx[b] : free_ctx;
        assign_rec = buf_rec[b];
      end
    end
    assign_go = assign_go && !phase2_valid_q && !(assign_from_pool && pool_flush && flush_index == assign_pool);
    assign_rec.reload = assign_from_pool;
  end

  // Reservation for a UE that has something to load and no context, round-robin.
  // A UE whose only code block is still in phase 1 gets one too, so that the
  // context does not go back to a UE holding several and get evicted again.
  // The search is registered, and the reservation checks the candidate again.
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
        if (pending_q[u]) begin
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

  assign reserve_go = reserve_found && !assign_go && any_free_ctx && pending_q[reserve_ue] && (held_by(reserve_ue) == '0);

  // Eviction of the newest resident context of the UE holding the most
  logic victim_ctx  [CONTEXTS];
  logic evict_found;

  always_comb begin
    evict_pending = 1'b0;
    for (int k = 0; k < CONTEXTS; k++) if (ctx_evict[k]) evict_pending = 1'b1;
    pool_count = '0;
    for (int r = 0; r < RELOADS; r++) if (pool_valid[r]) pool_count = pool_count + 1'b1;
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
        (pool_count < (POOL_W + 1)'(RELOADS)) && (victim_count_q > COUNT_W'(1)) && (held_by(victim_ue_q) > COUNT_W'(1)) && evict_found;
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
      evict_hold <= '0;
    end else begin
      if (assign_go) phase2_valid_q <= 1'b1;
      else if (phase2.ready) phase2_valid_q <= 1'b0;
      if (reserve_go) reserve_next <= reserve_ue + 1'b1;

      // The per-UE view lags by two cycles, so give it time to see a new
      // owner before deciding that someone still waits
      if (reserve_go || assign_go || ctl.release_valid || loaded_take) evict_hold <= 2'd3;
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
        buf_rec[free_buf].ue  <= commit_ue_q;
        buf_rec[free_buf].tag <= head_tag[commit_ue_q];
        buf_rec[free_buf].cb  <= cursor[commit_ue_q];
      end
      if (build_valid) buf_rec[build_buf[2]] <= build_cb;
      if (dispatch.valid && dispatch.ready) buf_state[dispatch_buf_q] <= BUF_PHASE1;

      // End of phase 1
      if (staged_take) begin
        if (staged.err != ERR_NONE || buf_expired[staged.buffer]) begin
          buf_state[staged.buffer] <= BUF_FREE;
        end else begin
          buf_state[staged.buffer] <= BUF_STAGED;
          buf_rec[staged.buffer].fill_end <= staged.cb.fill_end;
          older_buffer <= (buf_state[!staged.buffer] == BUF_STAGED) ? !staged.buffer : staged.buffer;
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
        if (ctx_has_buffer[loaded.ctx]) buf_state[ctx_buffer[loaded.ctx]] <= BUF_FREE;
        ctx_has_buffer[loaded.ctx] <= 1'b0;
        ctx_state[loaded.ctx] <= (loaded.err == ERR_NONE) ? CTX_RESIDENT : CTX_FREE;
      end

      // Reservations of UEs that no longer have anything to load
      for (int k = 0; k < CONTEXTS; k++) begin
        if (ctx_state[k] == CTX_RESERVED && !work_q[ctx_ue[k]] && !(assign_go && assign_ctx == CTX_W'(k)) && !(commit_q && commit_ue_q == ctx_ue[k]))
          ctx_state[k] <= CTX_FREE;
      end

      // Stop requests to the core
      for (int k = 0; k < CONTEXTS; k++) begin
        ctx_abort[k] <= (ctx_state[k] == CTX_RESIDENT) && ctx_expired[k] && !(ctl.release_valid && ctl.release_ctx == CTX_W'(k));
      end
      if (evict_go) ctx_evict[evict_ctx] <= 1'b1;

      // Release by the core
      if (ctl.release_valid) begin
        ctx_state[ctl.release_ctx] <= CTX_FREE;
        ctx_evict[ctl.release_ctx] <= 1'b0;
        ctx_abort[ctl.release_ctx] <= 1'b0;
        if (ctl.release_evicted) begin
          pool_valid[pool_free_index] <= 1'b1;
          pool_rec[pool_free_index]   <= ctx_rec[ctl.release_ctx];
        end
      end
      if (pool_flush) pool_valid[flush_index] <= 1'b0;
    end
  end

  // Plain copies of the state for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] buf_state_bits[STAGE_BUFFERS];
  logic [UE_W-1:0] buf_ue[STAGE_BUFFERS];
  logic [1:0] ctx_state_bits[CONTEXTS];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      buf_state_bits[b] = buf_state[b];
      buf_ue[b] = buf_rec[b].ue;
    end
    for (int k = 0; k < CONTEXTS; k++) ctx_state_bits[k] = ctx_state[k];
  end

  always_comb begin
    for (int k = 0; k < CONTEXTS; k++) begin
      ctl.abort[k] = ctx_abort[k];
      ctl.evict[k] = ctx_evict[k];
    end
    for (int b = 0; b < STAGE_BUFFERS; b++) ctl.abort_stage[b] = (buf_state[b] == BUF_PHASE1 || buf_state[b] == BUF_PHASE2) && buf_expired[b];
  end

  //--------------------------------------------------------------------------
  // Jobs, queues, heads and deadlines
  //--------------------------------------------------------------------------
  logic job_take;
  logic head_action;
  logic [UE_W-1:0] action_ue;
  logic action_pop;
  logic scan_hit;
  logic job_ready_q;
  logic refill_q;
  logic [UE_W-1:0] refill_ue_q;
  logic [TAG_W-1:0] refill_tag_q;

  assign job.ready = job_ready_q;
  assign job_take = job.valid && job.ready;
  assign head_action = commit || step;
  assign action_ue = commit ? commit_ue_q : step_ue;
  assign action_pop = head_action && head_last[action_ue];

  // Deadline scan, one tag a cycle over two stages. A tag freed or taken while
  // in the scan is dropped, so an old deadline never marks a new job.
  logic scan_valid_q;
  logic [TAG_W-1:0] scan_tag_q;
  logic [UE_W-1:0] scan_ue_q;
  logic [DEADLINE_W-1:0] scan_deadline_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_valid_q <= 1'b0;
    end else begin
      scan_valid_q <= tag_live[scan_tag] && !tag_expired[scan_tag] && !(tag_free.valid && tag_free.tag == scan_tag) &&
          !(job_take && job.job.tag == scan_tag);
    end
  end

  always_ff @(posedge clk) begin
    scan_tag_q <= scan_tag;
    scan_ue_q <= tag_ue[scan_tag];
    scan_deadline_q <= tag_deadline[scan_tag];
  end

  assign scan_hit = scan_valid_q && !(tag_free.valid && tag_free.tag == scan_tag_q) && ($signed(scan_deadline_q - cfg.cycle[DEADLINE_W-1:0]) < 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_ready_q <= 1'b0;
      scan_tag <= '0;
      for (int t = 0; t < JOBS; t++) begin
        tag_live[t] <= 1'b0;
        tag_expired[t] <= 1'b0;
        tag_started[t] <= 1'b0;
      end
      for (int u = 0; u < UES; u++) begin
        queue_rd[u] <= '0;
        queue_count[u] <= '0;
        cursor[u] <= '0;
        head_expired[u] <= 1'b0;
        head_started[u] <= 1'b0;
        head_stale[u] <= 1'b0;
        harq_busy[u] <= '0;
      end
      refill_q <= 1'b0;
    end else begin
      job_ready_q <= 1'b1;
      scan_tag <= (scan_tag == TAG_W'(JOBS - 1)) ? '0 : scan_tag + 1'b1;

      // Completion frees the tag and its HARQ process
      if (tag_free.valid) begin
        tag_live[tag_free.tag] <= 1'b0;
        tag_expired[tag_free.tag] <= 1'b0;
        tag_started[tag_free.tag] <= 1'b0;
        if (tag_started[tag_free.tag]) harq_busy[tag_free.ue][tag_harq[tag_free.tag]] <= 1'b0;
      end

      // Deadline scan
      if (scan_hit) begin
        tag_expired[scan_tag_q] <= 1'b1;
        if (queue_count[scan_ue_q] != '0 && head_tag[scan_ue_q] == scan_tag_q) head_expired[scan_ue_q] <= 1'b1;
      end

      // Head action: a dispatch or a deadline fail step
      if (head_action) begin
        cursor[action_ue] <= action_pop ? '0 : cursor[action_ue] + 1'b1;
        tag_started[head_tag[action_ue]] <= 1'b1;
        head_started[action_ue] <= 1'b1;
        harq_busy[action_ue][head_harq[action_ue]] <= 1'b1;
      end

      // Queue push and pop; the head cache follows the queue
      for (int u = 0; u < UES; u++) begin
        logic push;
        logic pop;
        push = job_take && (job.job.ue == UE_W'(u));
        pop  = action_pop && (action_ue == UE_W'(u));
        if (push) queue_tag[u][QUEUE_W'(queue_rd[u]+QUEUE_W'(queue_count[u]))] <= job.job.tag;
        if (pop) queue_rd[u] <= queue_rd[u] + 1'b1;
        queue_count[u] <= queue_count[u] + (push ? COUNT_W'(1) : '0) - (pop ? COUNT_W'(1) : '0);
        if (push && (queue_count[u] == '0 || (pop && queue_count[u] == COUNT_W'(1)))) begin
          head_tag[u] <= job.job.tag;
          head_c[u] <= job.job.desc.c;
          head_harq[u] <= job.job.desc.harq;
          head_expired[u] <= 1'b0;
          head_started[u] <= 1'b0;
        end else if (pop && queue_count[u] > COUNT_W'(1)) begin
          head_stale[u] <= 1'b1;
        end
      end

      // Refill of a popped head from the next queued tag, a cycle later
      refill_q <= action_pop && (queue_count[action_ue] > COUNT_W'(1));
      refill_ue_q <= action_ue;
      refill_tag_q <= queue_tag[action_ue][queue_rd[action_ue]+1'b1];
      if (refill_q) begin
        head_stale[refill_ue_q] <= 1'b0;
        head_tag[refill_ue_q] <= refill_tag_q;
        head_c[refill_ue_q] <= tag_c[refill_tag_q];
        head_harq[refill_ue_q] <= tag_harq[refill_tag_q];
        head_expired[refill_ue_q] <= tag_expired[refill_tag_q] || (scan_hit && scan_tag_q == refill_tag_q);
        head_started[refill_ue_q] <= 1'b0;
      end

      if (job_take) begin
        tag_live[job.job.tag] <= 1'b1;
        tag_expired[job.job.tag] <= 1'b0;
        tag_started[job.job.tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      tag_ue[job.job.tag] <= job.job.ue;
      tag_harq[job.job.tag] <= job.job.desc.harq;
      tag_c[job.job.tag] <= job.job.desc.c;
      tag_deadline[job.job.tag] <= job.job.desc.deadline;
    end
  end

  //--------------------------------------------------------------------------
  // Events
  //--------------------------------------------------------------------------
  logic [3:0] deadline_events;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deadline_events  <= '0;
      stat.ev_eviction <= 1'b0;
      stat.ev_mem_err  <= 1'b0;
    end else begin
      logic [3:0] added;
      added = (fail_push && fail_in_ready && fail_in.err == ERR_DEADLINE) ? 4'd1 : 4'd0;
      for (int k = 0; k < CONTEXTS; k++) begin
        if (!ctx_abort[k] && (ctx_state[k] == CTX_RESIDENT) && ctx_expired[k] && !(ctl.release_valid && ctl.release_ctx == CTX_W'(k)))
          added = added + 1'b1;
      end
      deadline_events  <= deadline_events + added - ((deadline_events != '0) ? 4'd1 : 4'd0);
      stat.ev_eviction <= evict_go;
      stat.ev_mem_err  <= (loaded_take && memory_error(loaded.err)) || (staged_take && memory_error(staged.err));
    end
  end

  assign stat.ev_deadline_abort = (deadline_events != '0);

endmodule
