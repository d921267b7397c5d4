// Scheduler testbench: waits of a UE numbered below the last context reservation
module tb_sched_mut;
  import ly_pkg::*;

  localparam int WATCHDOG = 200000;
  localparam int ERRORS_MAX = 20;
  localparam int EVICT_WINDOW = 1000;
  localparam int WAITER_PHASE1 = 1500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  ly_cfg_if cfg ();
  ly_stat_if stat ();
  ly_job_if job ();
  ly_tag_if tag_free ();
  ly_cb_if dispatch ();
  ly_cb_if staged ();
  ly_cb_if phase2 ();
  ly_cb_if loaded ();
  ly_ctl_if ctl ();
  ly_result_if fail ();
  ly_cursor_if start_cursor ();
  ly_cursor_if reload_cursor ();
  ly_sbdone_if sbdone ();
  ly_harq_lookup_if lookup ();

  ly_sched dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .stat(stat),
      .job(job),
      .tag_free(tag_free),
      .dispatch(dispatch),
      .staged(staged),
      .phase2(phase2),
      .loaded(loaded),
      .ctl(ctl),
      .fail(fail),
      .start_cursor(start_cursor),
      .reload_cursor(reload_cursor),
      .sbdone(sbdone),
      .lookup(lookup)
  );

  // No start cursors
  assign start_cursor.valid  = 1'b0;

  // HARQ lookups at a job's start, answered three cycles later without a flush
  logic [2:0] answer_valid;
  logic [TAG_W-1:0] answer_tag[3];

  always @(posedge clk) begin
    answer_valid <= rst_n ? {answer_valid[1:0], lookup.req_valid} : '0;
    answer_tag[0] <= lookup.req_tag;
    answer_tag[1] <= answer_tag[0];
    answer_tag[2] <= answer_tag[1];
  end

  assign lookup.rsp_valid = answer_valid[2];
  assign lookup.rsp_tag = answer_tag[2];
  assign lookup.rsp_flush = 1'b0;

  // Every soft-buffer report of a first load is clean and comes with the end of its second phase
  assign sbdone.valid = loaded.valid && loaded.ready && !loaded.cb.reload;
  assign sbdone.ready = 1'b1;
  assign sbdone.tag = loaded.cb.tag;
  assign sbdone.cb = loaded.cb.cb;
  assign sbdone.err = ERR_NONE;
  assign start_cursor.buffer = '0;
  assign start_cursor.cursor = '0;

  int errors = 0;
  int cycle_count = 0;
  longint unsigned counter = 64'd5000;

  always_comb begin
    cfg.enable = 1'b1;
    cfg.cycle = counter;
    cfg.deadline_horizon = 32'h4000_0000;
    for (int u = 0; u < UES; u++) begin
      cfg.ue_enable[u] = 1'b1;
      cfg.weight[u] = 8'd1;
      cfg.desc_base[u] = '0;
      cfg.desc_size[u] = 16'd16;
      cfg.desc_prod[u] = '0;
      cfg.cpl_base[u] = '0;
      cfg.cpl_size[u] = 16'd16;
      cfg.cpl_read[u] = '0;
      cfg.scale[u] = '0;
      cfg.sb_base[u] = '0;
      cfg.sb_limit[u] = '0;
      cfg.res_base[u] = '0;
      cfg.res_limit[u] = '0;
    end
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    counter <= counter + 1;
    if (cycle_count > WATCHDOG) begin
      $display("FAIL: cycle watchdog");
      $fatal(1, "watchdog");
    end
    if (errors >= ERRORS_MAX) $fatal(1, "FAIL: too many errors");
  end

  // Jobs as the testbench sent them
  typedef struct {
    int ue;
    int c;
    int harq;
    int decode;
  } tjob_t;

  tjob_t jobs[JOBS];
  bit tag_busy[JOBS];
  int results[JOBS];
  bit got_result[JOBS][C_MAX];
  bit dispatched[JOBS][C_MAX];
  bit evicted_pending[JOBS][C_MAX];
  int accounted[JOBS];
  int open_tags[UES][$];
  int dispatches[UES];
  int phase2_starts[UES];
  int free_at_dispatch[UES];
  bit buf_staged_seen[UES];
  int evictions_seen;
  int reloads_seen;

  // Port-side view of contexts and staging buffers
  int ctx_owner[CTX_ALL];
  bit ctx_loading[CTX_ALL];
  int ctx_load_id[CTX_ALL];
  bit buf_busy[STAGE_BUFFERS];
  bit buf_staged[STAGE_BUFFERS];
  int buf_tag[STAGE_BUFFERS];
  int buf_cb[STAGE_BUFFERS];

  // Load-path and core timing; a UE's own first-phase time overrides the range
  localparam int P1_MIN = 20;
  localparam int P1_MAX = 30;
  localparam int P2_MIN = 20;
  localparam int P2_MAX = 30;
  localparam int CORE_STOP_MAX = 20;
  localparam int READY_PCT = 80;
  int p1_of_ue[UES];

  task automatic send(int ue, int c, int harq, int decode, output int tag);
    job_t record;
    tag = -1;
    for (int t = 0; t < JOBS && tag < 0; t++) if (!tag_busy[t]) tag = t;
    if (tag < 0) begin
      $display("FAIL: no free tag");
      $fatal(1, "tags");
    end
    jobs[tag] = '{ue: ue, c: c, harq: harq, decode: decode};
    tag_busy[tag] = 1;
    results[tag] = 0;
    accounted[tag] = 0;
    for (int k = 0; k < C_MAX; k++) begin
      got_result[tag][k] = 0;
      dispatched[tag][k] = 0;
      evicted_pending[tag][k] = 0;
    end
    open_tags[ue].push_back(tag);

    record = '0;
    record.tag = TAG_W'(tag);
    record.ue = UE_W'(ue);
    record.desc.zc = 9'd384;
    record.desc.kp = 14'd8448;
    record.desc.qm = 4'd8;
    record.desc.layers = 3'd2;
    record.desc.rv = 2'd0;
    record.desc.tbcrc24 = 1'b1;
    record.desc.c = C_W'(c);
    record.desc.c_first = C_W'(c);
    record.desc.e_first = 16'd9000;
    record.desc.e_rest = 16'd9000;
    record.desc.ncb = NCB_W'(25344);
    record.desc.harq = 4'(harq);
    record.desc.ndi = 1'b1;
    record.desc.iter_cap = 5'd8;
    record.desc.deadline = 32'(counter) + 32'd1_000_000;
    record.desc.llr_addr = ADDR_W'(40'h10_0000 * ue);
    record.desc.sb_offset = 32'h4000 * (harq + 1);
    record.snap.sb_base = ADDR_W'(40'h80_0000_0000 + 40'h100_0000 * ue);
    record.snap.sb_limit = ADDR_W'(40'h80_0000_0000 + 40'h100_0000 * ue + 40'h100_0000);
    @(negedge clk);
    job.valid = 1'b1;
    job.job   = record;
    job.err   = ERR_NONE;
    @(posedge clk);
    while (!job.ready) @(posedge clk);
    @(negedge clk);
    job.valid = 1'b0;
  endtask

  function automatic void take_result(int tag, int cb, string source);
    if (!tag_busy[tag] || cb >= jobs[tag].c || got_result[tag][cb]) begin
      $display("FAIL: %s result for tag %0d CB %0d that is not in flight or came twice", source, tag, cb);
      errors++;
      return;
    end
    got_result[tag][cb] = 1;
    results[tag]++;
  endfunction

  // Phase 1 stub, one code block per staging buffer
  int p1_due[STAGE_BUFFERS];
  cb_t p1_cb[STAGE_BUFFERS];
  cb_t staged_q[$];
  logic [BUF_W-1:0] staged_buf_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch.ready <= 1'b0;
      staged.valid   <= 1'b0;
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        buf_busy[b]   = 0;
        buf_staged[b] = 0;
      end
      staged_q.delete();
      staged_buf_q.delete();
    end else begin
      dispatch.ready <= ($urandom_range(99) < READY_PCT);
      if (dispatch.valid && dispatch.ready) begin
        int b;
        b = int'(dispatch.buffer);
        if (buf_busy[b]) begin
          $display("FAIL: dispatch into busy staging buffer %0d", b);
          errors++;
        end
        if (dispatches[dispatch.cb.ue] == 0) begin
          free_at_dispatch[dispatch.cb.ue] = 0;
          for (int k = 0; k < CTX_ALL; k++) if (ctx_owner[k] < 0) free_at_dispatch[dispatch.cb.ue]++;
        end
        if (!dispatch.cb.reload && !dispatched[dispatch.cb.tag][dispatch.cb.cb]) begin
          dispatched[dispatch.cb.tag][dispatch.cb.cb] = 1;
          accounted[dispatch.cb.tag]++;
        end
        buf_busy[b] = 1;
        buf_tag[b] = int'(dispatch.cb.tag);
        buf_cb[b] = int'(dispatch.cb.cb);
        p1_cb[b] = dispatch.cb;
        p1_due[b] = cycle_count + ((p1_of_ue[dispatch.cb.ue] > 0) ? p1_of_ue[dispatch.cb.ue] : P1_MIN + $urandom_range(P1_MAX - P1_MIN));
        dispatches[dispatch.cb.ue]++;
      end
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        if (buf_busy[b] && !buf_staged[b] && p1_due[b] <= cycle_count) begin
          cb_t cb;
          cb = p1_cb[b];
          cb.fill_end = NCB_W'(1000 + cb.cb);
          staged_q.push_back(cb);
          staged_buf_q.push_back(BUF_W'(b));
          p1_due[b] = 1 << 30;
        end
      end
      if (staged.valid && staged.ready) begin
        buf_staged[staged.buffer] = 1;
        for (int b = 0; b < STAGE_BUFFERS; b++) begin
          if (BUF_W'(b) != staged.buffer && phase2_starts[staged.cb.ue] > 0 && buf_busy[b] && !buf_staged[b]) buf_staged_seen[staged.cb.ue] = 1;
        end
        void'(staged_q.pop_front());
        void'(staged_buf_q.pop_front());
      end
      staged.valid <= 1'b0;
      if (staged_q.size() > 0) begin
        staged.valid <= 1'b1;
        staged.cb <= staged_q[0];
        staged.buffer <= staged_buf_q[0];
        staged.err <= ERR_NONE;
      end
    end
  end
  assign staged.ctx = '0;

  // Phase 2 stub, one code block at a time
  bit p2_busy;
  cb_t p2_cb;
  logic [BUF_W-1:0] p2_buffer;
  logic [GCTX_W-1:0] p2_ctx;
  int p2_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase2.ready <= 1'b0;
      loaded.valid <= 1'b0;
      p2_busy = 0;
      for (int k = 0; k < CTX_ALL; k++) begin
        ctx_owner[k]   = -1;
        ctx_loading[k] = 0;
      end
    end else begin
      if (loaded.valid && loaded.ready) begin
        loaded.valid <= 1'b0;
        ctx_loading[p2_ctx] = 0;
        if (!p2_cb.reload) begin
          buf_busy[p2_buffer]   = 0;
          buf_staged[p2_buffer] = 0;
        end
        core_load(p2_cb, int'(p2_ctx));
        p2_busy = 0;
      end
      phase2.ready <= !p2_busy && ($urandom_range(99) < READY_PCT);
      if (phase2.valid && phase2.ready) begin
        if (phase2.cb.reload) begin
          if (!evicted_pending[phase2.cb.tag][phase2.cb.cb]) begin
            $display("FAIL: reload of tag %0d CB %0d that was not evicted", phase2.cb.tag, phase2.cb.cb);
            errors++;
          end
          evicted_pending[phase2.cb.tag][phase2.cb.cb] = 0;
          reloads_seen++;
        end else if (!buf_staged[phase2.buffer] || buf_tag[phase2.buffer] != int'(phase2.cb.tag) || buf_cb[phase2.buffer] != int'(phase2.cb.cb)) begin
          $display("FAIL: phase 2 of tag %0d CB %0d from staging buffer %0d, which does not hold it", phase2.cb.tag, phase2.cb.cb, phase2.buffer);
          errors++;
        end
        if (ctx_owner[phase2.ctx] >= 0) begin
          $display("FAIL: phase 2 of UE %0d into context %0d, which UE %0d holds", phase2.cb.ue, phase2.ctx, ctx_owner[phase2.ctx]);
          errors++;
        end
        ctx_owner[phase2.ctx]   = int'(phase2.cb.ue);
        ctx_loading[phase2.ctx] = 1;
        ctx_load_id[phase2.ctx]++;
        p2_busy = 1;
        p2_cb = phase2.cb;
        p2_buffer = phase2.buffer;
        p2_ctx = phase2.ctx;
        p2_due = cycle_count + P2_MIN + $urandom_range(P2_MAX - P2_MIN);
        phase2_starts[phase2.cb.ue]++;
      end
      if (p2_busy && !loaded.valid && p2_due <= cycle_count) begin
        loaded.valid <= 1'b1;
        loaded.cb <= p2_cb;
        loaded.buffer <= p2_buffer;
        loaded.ctx <= p2_ctx;
        loaded.err <= ERR_NONE;
        p2_due = 1 << 30;
      end
    end
  end

  // Core stub: a resident context decodes for its job's time and stops on eviction
  bit core_busy[CTX_ALL];
  cb_t core_cb[CTX_ALL];
  int core_due[CTX_ALL];
  int core_stop_due[CTX_ALL];

  task automatic core_load(cb_t cb, int k);
    if (core_busy[k]) begin
      $display("FAIL: context %0d loaded while busy", k);
      errors++;
    end
    core_busy[k] = 1;
    core_cb[k] = cb;
    core_due[k] = cycle_count + jobs[cb.tag].decode;
    core_stop_due[k] = -1;
  endtask

  // One release a slice a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENGINES; e++) ctl.release_valid[e] <= 1'b0;
      for (int k = 0; k < CTX_ALL; k++) core_busy[k] = 0;
    end else begin
      for (int k = 0; k < CTX_ALL; k++) begin
        if (core_busy[k] && (ctl.abort[k] || ctl.evict[k]) && core_stop_due[k] < 0)
          core_stop_due[k] = cycle_count + 1 + $urandom_range(CORE_STOP_MAX);
      end
      for (int e = 0; e < ENGINES; e++) begin
        ctl.release_valid[e] <= 1'b0;
        for (int bank = 0; bank < CONTEXTS; bank++) begin
          int k;
          k = e * CONTEXTS + bank;
          if (core_busy[k] && (core_due[k] <= cycle_count || (core_stop_due[k] >= 0 && core_stop_due[k] <= cycle_count))) begin
            bit evicted;
            evicted = core_due[k] > cycle_count && ctl.evict[k] && !ctl.abort[k];
            ctl.release_valid[e] <= 1'b1;
            ctl.release_ctx[e] <= GCTX_W'(k);
            ctl.release_evicted[e] <= evicted;
            ctx_owner[k] = -1;
            if (evicted) begin
              evicted_pending[core_cb[k].tag][core_cb[k].cb] = 1;
              evictions_seen++;
            end else begin
              take_result(int'(core_cb[k].tag), int'(core_cb[k].cb), "core");
            end
            core_busy[k] = 0;
            break;
          end
        end
      end
    end
  end
  always_comb for (int k = 0; k < CTX_ALL; k++) ctl.resident[k] = core_busy[k];

  // Engine stub, one per slice: a layer of four circulants every fourth
  // cycle for a resident context of the slice that is not stopping,
  // round-robin, and a held one only when no other of the slice can take it
  int layer_wait[ENGINES];
  int layer_last[ENGINES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        ctl.layer_valid[e] <= 1'b0;
        ctl.layer_ctx[e] <= '0;
        ctl.layer_cost[e] <= '0;
        layer_wait[e] = 0;
        layer_last[e] = 0;
      end
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        int pick;
        bit any_free;
        ctl.layer_valid[e] <= 1'b0;
        pick = -1;
        any_free = 0;
        for (int bank = 0; bank < CONTEXTS; bank++) begin
          int k;
          k = e * CONTEXTS + bank;
          if (core_busy[k] && core_stop_due[k] < 0 && !ctl.hold[k]) any_free = 1;
        end
        for (int i = 1; i <= CONTEXTS; i++) begin
          int k;
          k = e * CONTEXTS + (layer_last[e] + i) % CONTEXTS;
          if (pick < 0 && core_busy[k] && core_stop_due[k] < 0 && (!ctl.hold[k] || !any_free)) pick = k;
        end
        if (layer_wait[e] > 0) begin
          layer_wait[e]--;
        end else if (pick >= 0) begin
          ctl.layer_valid[e] <= 1'b1;
          ctl.layer_ctx[e] <= GCTX_W'(pick);
          ctl.layer_cost[e] <= LAYER_COST_W'(4);
          layer_last[e] = pick % CONTEXTS;
          layer_wait[e] = 3;
        end
      end
    end
  end

  // Fail records are not expected: no deadline is near and no load fails
  always @(posedge clk) begin
    if (!rst_n) begin
      fail.ready <= 1'b0;
    end else begin
      fail.ready <= 1'b1;
      if (fail.valid && fail.ready) begin
        $display("FAIL: fail record with error %0d for tag %0d CB %0d", fail.result.error, fail.tag, fail.cb);
        errors++;
        take_result(int'(fail.tag), int'(fail.cb), "fail");
      end
    end
  end

  // Completions in order per UE
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_free.valid <= 1'b0;
    end else begin
      tag_free.valid <= 1'b0;
      for (int u = 0; u < UES; u++) begin
        if (open_tags[u].size() > 0 && results[open_tags[u][0]] == jobs[open_tags[u][0]].c) begin
          int t;
          t = open_tags[u].pop_front();
          tag_free.valid <= 1'b1;
          tag_free.tag <= TAG_W'(t);
          tag_free.ue <= UE_W'(u);
          tag_busy[t] = 0;
          break;
        end
      end
    end
  end

  // Waiting monitor, from the ports alone. A UE waits while it holds no context
  // and has a code block ready for dispatch, staged or evicted. A wait that
  // starts with no context free while another UE holds several must see an
  // eviction within the window, and once the window is over no other UE may
  // hold two. The window grows by the rest of one load phase of a context that
  // a UE holding several is loading.
  int held[UES];
  bit waiting[UES];
  int wait_start[UES];
  int wait_extra[UES];
  int extra_state[UES];
  int extra_ctx[UES];
  int extra_load[UES];
  bit evict_owed[UES];
  int waits_seen[UES];
  int evict_owed_seen[UES];
  int longest_wait[UES];
  int evict_requests;
  bit evict_seen[CTX_ALL];

  function automatic bit ready_for_dispatch(int u);
    for (int i = 0; i < open_tags[u].size(); i++) begin
      int t;
      t = open_tags[u][i];
      if (accounted[t] < jobs[t].c) begin
        if (accounted[t] == 0) begin
          for (int j = 0; j < i; j++) if (jobs[open_tags[u][j]].harq == jobs[t].harq) return 0;
        end
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit has_loadable(int u);
    for (int i = 0; i < open_tags[u].size(); i++) begin
      int t;
      t = open_tags[u][i];
      for (int c = 0; c < jobs[t].c; c++) if (evicted_pending[t][c]) return 1;
    end
    for (int b = 0; b < STAGE_BUFFERS; b++) if (buf_staged[b] && jobs[buf_tag[b]].ue == u) return 1;
    return 0;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) waiting[u] = 0;
      for (int k = 0; k < CTX_ALL; k++) evict_seen[k] = 0;
    end else begin
      int most;
      int most_ue;
      bit any_free;
      bit new_request;
      new_request = 0;
      for (int k = 0; k < CTX_ALL; k++) begin
        if (ctl.evict[k] && !evict_seen[k]) begin
          new_request = 1;
          evict_requests++;
        end
        evict_seen[k] = ctl.evict[k];
      end
      for (int u = 0; u < UES; u++) held[u] = 0;
      any_free = 0;
      for (int k = 0; k < CTX_ALL; k++) begin
        if (ctx_owner[k] >= 0) held[ctx_owner[k]]++;
        else any_free = 1;
      end
      for (int u = 0; u < UES; u++) begin
        bit now_waiting;
        now_waiting = (held[u] == 0) && (ready_for_dispatch(u) || has_loadable(u));
        if (!now_waiting) begin
          waiting[u] = 0;
          continue;
        end
        most = 0;
        most_ue = -1;
        for (int v = 0; v < UES; v++) begin
          if (v != u && held[v] > most) begin
            most = held[v];
            most_ue = v;
          end
        end
        if (!waiting[u]) begin
          waiting[u] = 1;
          wait_start[u] = cycle_count;
          wait_extra[u] = 0;
          extra_state[u] = 0;
          evict_owed[u] = !any_free && most >= 2;
          waits_seen[u]++;
          if (evict_owed[u]) evict_owed_seen[u]++;
        end
        if (new_request) evict_owed[u] = 0;
        if (extra_state[u] == 0) begin
          for (int k = 0; k < CTX_ALL; k++) begin
            if (extra_state[u] == 0 && ctx_loading[k] && ctx_owner[k] != u && held[ctx_owner[k]] >= 2) begin
              extra_state[u] = 1;
              extra_ctx[u]   = k;
              extra_load[u]  = ctx_load_id[k];
            end
          end
        end
        if (extra_state[u] == 1) begin
          if (ctx_loading[extra_ctx[u]] && ctx_load_id[extra_ctx[u]] == extra_load[u]) wait_extra[u]++;
          else extra_state[u] = 2;
        end
        if (cycle_count - wait_start[u] > longest_wait[u]) longest_wait[u] = cycle_count - wait_start[u];
        if (extra_state[u] != 1 && cycle_count - wait_start[u] > EVICT_WINDOW + wait_extra[u]) begin
          if (evict_owed[u]) begin
            $display("FAIL: UE %0d started waiting with no context free and UE %0d holding %0d, and saw no eviction in %0d cycles", u, most_ue, most,
                     EVICT_WINDOW + wait_extra[u]);
            errors++;
            evict_owed[u] = 0;
          end
          if (most >= 2) begin
            $display("FAIL: UE %0d has waited %0d cycles (window %0d) while UE %0d holds %0d contexts", u, cycle_count - wait_start[u],
                     EVICT_WINDOW + wait_extra[u], most_ue, most);
            errors++;
            // One report per wait
            wait_start[u] = cycle_count;
          end
        end
      end
    end
  end

  // Event trace, +trace
  bit trace_on = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (dispatch.valid && dispatch.ready)
        $display("%0d dispatch UE %0d CB %0d buffer %0d", cycle_count, dispatch.cb.ue, dispatch.cb.cb, dispatch.buffer);
      if (staged.valid && staged.ready) $display("%0d staged UE %0d buffer %0d", cycle_count, staged.cb.ue, staged.buffer);
      if (phase2.valid && phase2.ready)
        $display("%0d phase 2 UE %0d CB %0d context %0d reload %0d", cycle_count, phase2.cb.ue, phase2.cb.cb, phase2.ctx, phase2.cb.reload);
      for (int e = 0; e < ENGINES; e++) begin
        if (ctl.release_valid[e]) $display("%0d release context %0d evicted %0d", cycle_count, ctl.release_ctx[e], ctl.release_evicted[e]);
      end
    end
  end

  task automatic do_reset();
    rst_n = 1'b0;
    job.valid = 1'b0;
    for (int t = 0; t < JOBS; t++) tag_busy[t] = 0;
    for (int u = 0; u < UES; u++) begin
      open_tags[u].delete();
      dispatches[u] = 0;
      phase2_starts[u] = 0;
      longest_wait[u] = 0;
      waits_seen[u] = 0;
      buf_staged_seen[u] = 0;
      evict_owed_seen[u] = 0;
      p1_of_ue[u] = 0;
    end
    evictions_seen = 0;
    reloads_seen   = 0;
    evict_requests = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_done(string name, int limit);
    int start;
    bit busy;
    start = cycle_count;
    do begin
      @(posedge clk);
      busy = 0;
      for (int t = 0; t < JOBS; t++) if (tag_busy[t]) busy = 1;
    end while (busy && cycle_count - start < limit);
    if (busy) begin
      $display("FAIL: %s: jobs still open after %0d cycles", name, limit);
      errors++;
    end
  endtask

  task automatic finish_test(string name);
    for (int t = 0; t < JOBS; t++) if (tag_busy[t]) jobs[t].decode = 200;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
    for (int u = 0; u < UES; u++) p1_of_ue[u] = 0;
    wait_done(name, 50000);
    if (reloads_seen != evictions_seen) begin
      $display("FAIL: %s: %0d evictions but %0d reloads", name, evictions_seen, reloads_seen);
      errors++;
    end
  endtask

  // Test 1: the holder is the first UE served after reset, so it takes the
  // first context reservation and the pointer moves above the waiter, and UE 0
  // stays idle. The holder then takes every context. The waiter's wait starts
  // with no context free, and its only code block has a slow first load phase.
  task automatic test_evict_below_pointer(int holder, int waiter);
    int tag_holder;
    int tag_waiter;
    int posted_at;
    do_reset();
    send(holder, CTX_ALL + 3, 0, 20000, tag_holder);
    while (!(phase2_starts[holder] >= CTX_ALL && buf_staged.or() && !p2_busy)) @(posedge clk);
    repeat (10) @(posedge clk);
    p1_of_ue[waiter] = WAITER_PHASE1;
    send(waiter, 1, 0, 300, tag_waiter);
    posted_at = cycle_count;
    while (phase2_starts[waiter] == 0 && cycle_count - posted_at < 4 * EVICT_WINDOW + WAITER_PHASE1) @(posedge clk);
    $display("evict below pointer: UE %0d loading %0d cycles after its job, %0d waits, %0d evictions, longest wait %0d", waiter,
             cycle_count - posted_at, waits_seen[waiter], evictions_seen, longest_wait[waiter]);
    if (phase2_starts[waiter] == 0) begin
      $display("FAIL: evict below pointer: UE %0d never got a context", waiter);
      errors++;
    end
    if (evict_owed_seen[waiter] == 0 || evict_requests == 0) begin
      $display("FAIL: evict below pointer: the case did not come about (%0d waits owing an eviction, %0d evictions asked)", evict_owed_seen[waiter],
               evict_requests);
      errors++;
    end
    finish_test("evict below pointer");
  endtask

  // Test 2: as test 1, but one context is free when the waiter's code block is
  // dispatched, and the holder has its next code block staged during the
  // waiter's first load phase. In the large build other UEs hold one context
  // each, so the holder starts with one.
  task automatic test_free_below_pointer(int holder, int waiter);
    int tag_holder;
    int tag_waiter;
    int tag_fill;
    int posted_at;
    do_reset();
    send(holder, 2, 0, 20000, tag_holder);
    while (dispatches[holder] == 0) @(posedge clk);
    p1_of_ue[holder] = 300;
    for (int f = 0; f < int'(CTX_ALL) - 2; f++) begin
      send(holder - 1 - f, 1, 0, 20000, tag_fill);
      while (phase2_starts[holder-1-f] == 0) @(posedge clk);
    end
    while (dispatches[holder] < 2) @(posedge clk);
    p1_of_ue[waiter] = WAITER_PHASE1;
    send(waiter, 1, 0, 300, tag_waiter);
    posted_at = cycle_count;
    while (phase2_starts[waiter] == 0 && cycle_count - posted_at < 4 * EVICT_WINDOW + WAITER_PHASE1) @(posedge clk);
    $display("free below pointer: UE %0d loading %0d cycles after its job, %0d free contexts at its dispatch, %0d evictions", waiter,
             cycle_count - posted_at, free_at_dispatch[waiter], evictions_seen);
    if (phase2_starts[waiter] == 0) begin
      $display("FAIL: free below pointer: UE %0d never got a context", waiter);
      errors++;
    end
    if (free_at_dispatch[waiter] != 1 || !buf_staged_seen[holder]) begin
      $display("FAIL: free below pointer: the case did not come about (%0d contexts free at dispatch, holder staged %0d)", free_at_dispatch[waiter],
               buf_staged_seen[holder]);
      errors++;
    end
    finish_test("free below pointer");
  endtask

  initial begin
    test_evict_below_pointer(UES - 2, 3);
    test_free_below_pointer(UES - 2, 3);
    if (errors == 0) $display("PASS: tb_sched_mut (%0d UEs, %0d contexts)", UES, CTX_ALL);
    else begin
      $display("FAIL: tb_sched_mut with %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule
