// Proof harness: the scheduler's registered expiry flags and pick-cycle state
// against the lookups and searches they replace, and with SCHED_ORDER the
// order in which each UE's fresh code blocks leave. Every input is free but
// for the rules the scheduler's checker states about it.
module sched_state_formal
  import ly_pkg::*;
(
    input logic clk,

    // Free choices of the settings, the job queue, the load path and the slices
    input logic [CYCLE_W-1:0] cycle,
    input logic [WEIGHT_W-1:0] weight[UES],
    input logic job_valid,
    input job_t job_in,
    input err_e job_err,
    input logic free_valid,
    input logic [TAG_W-1:0] free_tag,
    input logic [UE_W-1:0] free_ue,
    input logic dispatch_ready,
    input logic staged_valid,
    input logic [BUF_W-1:0] staged_buffer,
    input cb_t staged_cb,
    input err_e staged_err,
    input logic phase2_ready,
    input logic loaded_valid,
    input logic [GCTX_W-1:0] loaded_ctx,
    input cb_t loaded_cb,
    input err_e loaded_err,
    input logic release_valid,
    input logic [GCTX_W-1:0] release_ctx,
    input logic release_evicted,
    input logic resident[CTX_ALL],
    input logic layer_valid,
    input logic [GCTX_W-1:0] layer_ctx,
    input logic [LAYER_COST_W-1:0] layer_cost,
    input logic fail_ready,
    input logic lookup_valid,
    input logic [TAG_W-1:0] lookup_tag,
    input logic lookup_flush
);

  localparam logic [2:0] BUF_FREE = 3'd0;
  localparam logic [2:0] BUF_PHASE1 = 3'd2;
  localparam logic [2:0] BUF_PHASE2 = 3'd4;
  localparam logic [1:0] CTX_FREE = 2'd0;
  localparam logic [1:0] CTX_LOADING = 2'd2;
  localparam logic [1:0] CTX_RESIDENT = 2'd3;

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

  logic rst_n;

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

  // Every soft-buffer report of a first load is clean and comes with the end of its second phase
  assign sbdone.valid = loaded.valid && loaded.ready && !loaded.cb.reload;
  assign sbdone.ready = 1'b1;
  assign sbdone.tag = loaded.cb.tag;
  assign sbdone.cb = loaded.cb.cb;
  assign sbdone.err = ERR_NONE;
  assign start_cursor.buffer = '0;
  assign start_cursor.cursor = '0;

  // Answers of HARQ lookups are free
  assign lookup.rsp_valid = lookup_valid;
  assign lookup.rsp_tag = lookup_tag;
  assign lookup.rsp_flush = lookup_flush;

  // Reset in the first cycle only
  logic started = 1'b0;
  assign rst_n = started;

  always_ff @(posedge clk) started <= 1'b1;

  // Port wiring
  always_comb begin
    cfg.enable = 1'b1;
    cfg.cycle = cycle;
    cfg.deadline_horizon = '0;
    for (int u = 0; u < UES; u++) begin
      cfg.ue_enable[u] = 1'b1;
      cfg.weight[u] = weight[u];
      cfg.desc_base[u] = '0;
      cfg.desc_size[u] = '0;
      cfg.desc_prod[u] = '0;
      cfg.cpl_base[u] = '0;
      cfg.cpl_size[u] = '0;
      cfg.cpl_read[u] = '0;
      cfg.scale[u] = '0;
      cfg.sb_format[u] = '0;
      cfg.sb_base[u] = '0;
      cfg.sb_limit[u] = '0;
      cfg.res_base[u] = '0;
      cfg.res_limit[u] = '0;
    end
    job.valid = job_valid;
    job.job = job_in;
    job.err = job_err;
    tag_free.valid = free_valid;
    tag_free.tag = free_tag;
    tag_free.ue = free_ue;
    dispatch.ready = dispatch_ready;
    staged.valid = staged_valid;
    staged.buffer = staged_buffer;
    staged.cb = staged_cb;
    staged.ctx = '0;
    staged.err = staged_err;
    phase2.ready = phase2_ready;
    loaded.valid = loaded_valid;
    loaded.ctx = loaded_ctx;
    loaded.cb = loaded_cb;
    loaded.buffer = '0;
    loaded.err = loaded_err;
    ctl.release_valid[0] = release_valid;
    ctl.release_ctx[0] = release_ctx;
    ctl.release_evicted[0] = release_evicted;
    ctl.layer_valid[0] = layer_valid;
    ctl.layer_ctx[0] = layer_ctx;
    ctl.layer_cost[0] = layer_cost;
    for (int k = 0; k < CTX_ALL; k++) ctl.resident[k] = resident[k];
    fail.ready = fail_ready;
  end

  // Input rules, as the scheduler's checker states them: a job takes a free
  // tag, a freed tag is live and of its UE, reports name a buffer in phase 1
  // or a loading context, and a slice releases and charges only contexts it
  // holds, evicted ones only when asked. A UE holds at most TAGS_PER_UE tags
  // and its tags are freed after their completions, so a job never finds its
  // UE's queue full. That rule is put on the queue count here.
  always_comb begin
    if (rst_n) begin
      if (job_valid) assume (!dut.u_jobs.tag_live[job_in.tag] && dut.u_jobs.queue_count[job_in.ue] < 3'(TAGS_PER_UE));
      if (free_valid) assume (dut.u_jobs.tag_live[free_tag] && dut.u_jobs.tag_ue[free_tag] == free_ue);
      if (staged_valid) assume (dut.buf_state_bits[staged_buffer] == BUF_PHASE1);
      if (loaded_valid) assume (dut.ctx_state_bits[loaded_ctx] == CTX_LOADING);
      if (release_valid) assume (dut.ctx_state_bits[release_ctx] == CTX_RESIDENT);
      if (release_valid && release_evicted) assume (dut.ctx_evict[release_ctx]);
      if (layer_valid) assume (dut.ctx_state_bits[layer_ctx] == CTX_LOADING || dut.ctx_state_bits[layer_ctx] == CTX_RESIDENT);
    end
  end

  // Records written, as the checker keeps them
  logic ctx_written[CTX_ALL];
  logic pool_written[CTX_ALL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < CTX_ALL; k++) ctx_written[k] <= 1'b0;
      for (int r = 0; r < CTX_ALL; r++) pool_written[r] <= 1'b0;
    end else begin
      for (int k = 0; k < CTX_ALL; k++) if (dut.ctx_state_bits[k] == CTX_LOADING) ctx_written[k] <= 1'b1;
      for (int r = 0; r < CTX_ALL; r++) if (dut.pool_valid[r]) pool_written[r] <= 1'b1;
    end
  end

  // Expiry flags
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < CTX_ALL; k++) begin
        if (ctx_written[k] || dut.ctx_state_bits[k] == CTX_LOADING)
          assert (dut.ctx_expired[k] == dut.tag_expired[dut.ctx_rec[k].tag]);
        assert (dut.ctx_state_bits[k] != CTX_RESIDENT || ctx_written[k]);
      end
      for (int r = 0; r < CTX_ALL; r++) begin
        if (pool_written[r] || dut.pool_valid[r])
          assert (dut.pool_expired[r] == dut.tag_expired[dut.pool_rec[r].tag]);
      end
    end
  end

  // Dispatch commit: a search of the pool and staging buffers in the commit
  // cycle agrees with what the pick registered
  logic now_reload;
  logic now_refill;
  logic [GCTX_W-1:0] now_refill_pool;
  logic now_buffers_ok;

  always_comb begin
    logic [1:0] busy;
    logic phase2_only;
    now_reload = 1'b0;
    now_refill = 1'b0;
    now_refill_pool = '0;
    for (int r = CTX_ALL - 1; r >= 0; r--) begin
      if (dut.pool_valid[r] && dut.pool_ue[r] == dut.commit_ue) begin
        if (dut.pool_refill[r] && !dut.pool_expired[r]) begin
          now_refill = 1'b1;
          now_refill_pool = GCTX_W'(r);
        end else begin
          now_reload = 1'b1;
        end
      end
    end
    busy = '0;
    phase2_only = 1'b1;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (dut.buf_state_bits[b] != BUF_FREE && dut.buf_ue[b] == dut.commit_ue) begin
        busy = busy + 1'b1;
        if (dut.buf_state_bits[b] != BUF_PHASE2) phase2_only = 1'b0;
      end
    end
    now_buffers_ok = (busy == '0) || (busy == 2'd1 && phase2_only);
  end

  // Ready heads: one that does not move stays ready unless the scan expired it
  logic ready_last[UES];
  logic scan_last[UES];

  always_ff @(posedge clk) begin
    for (int u = 0; u < UES; u++) begin
      ready_last[u] <= rst_n && dut.u_jobs.head_ready[u] && !dut.u_jobs.head_act[u];
      scan_last[u] <= dut.u_jobs.head_scan[u];
    end
  end

  // Invariants the properties rest on: one code block between pick and
  // handoff, the builder's stages beside the dispatch's, a refilled head
  // stale until its refill, bounded queues, and room in the pool for every
  // eviction asked for or about to be
  logic [2:0] pool_used;
  logic [5:0] in_flight;

  always_comb begin
    in_flight = {dut.u_dispatch.commit_q, dut.u_dispatch.read_q, dut.u_dispatch.build_busy[0], dut.u_dispatch.build_busy[1],
                 dut.u_dispatch.build_busy[2], dut.u_dispatch.dispatch_valid_q};
    pool_used = 3'(dut.u_ctx.evict_wait_q);
    for (int r = 0; r < CTX_ALL; r++) pool_used = pool_used + 3'(dut.pool_valid[r]);
    for (int k = 0; k < CTX_ALL; k++) pool_used = pool_used + 3'(dut.ctx_evict[k]);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert ((in_flight & (in_flight - 1'b1)) == '0);
      assert (!dut.u_dispatch.u_build.s1_valid || dut.u_dispatch.build_busy[0]);
      assert (!dut.u_dispatch.u_build.s2_valid || dut.u_dispatch.build_busy[1]);
      assert (!dut.u_dispatch.u_build.out_valid || dut.u_dispatch.build_busy[2]);
      assert (!dut.u_jobs.refill_q || dut.u_jobs.head_stale[dut.u_jobs.refill_ue_q]);
      for (int u = 0; u < UES; u++) assert (dut.u_jobs.queue_count[u] <= 3'(TAGS_PER_UE));
      assert (pool_used <= 3'(CTX_ALL));
    end
  end

  // Commit properties
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.commit) begin
        assert (!now_reload && now_refill == dut.commit_refill && (!dut.commit_refill || now_refill_pool == dut.refill_pool));
        assert (now_buffers_ok);
      end
      if (dut.u_dispatch.commit_q && !dut.u_dispatch.hold_q && !dut.commit_refill) assert (!now_reload && !now_refill);
      if (dut.u_dispatch.commit_q) assert (dut.u_dispatch.buffers_ok_q == now_buffers_ok);
      if (dut.commit && dut.commit_refill)
        assert (dut.pool_valid[dut.refill_pool] && dut.pool_refill[dut.refill_pool] && !dut.pool_expired[dut.refill_pool] &&
                dut.pool_ue[dut.refill_pool] == dut.commit_ue);
      if (dut.u_jobs.commit) assert (dut.u_jobs.head_ready[dut.u_jobs.commit_ue]);
      for (int u = 0; u < UES; u++) begin
        if (ready_last[u]) assert (dut.u_jobs.head_ready[u] == !(scan_last[u] && dut.u_jobs.head_expire_q));
      end
    end
  end

`ifdef SCHED_ORDER
  // Code-block order: a fresh code block other than a job's first follows the
  // UE's last fresh one of the same job. A tag is freed only after its
  // completion, so never while its job is still queued.
  localparam int unsigned TABLE_W = TAG_W + UE_W + $bits(desc_t) + $bits(ue_snap_t);

  logic free_queued;

  always_comb begin
    free_queued = 1'b0;
    for (int i = 0; i < TAGS_PER_UE; i++) begin
      if (3'(i) < dut.u_jobs.queue_count[free_ue] &&
          dut.u_jobs.queue_tag[free_ue][2'(dut.u_jobs.queue_rd[free_ue] + 2'(i))] == free_tag)
        free_queued = 1'b1;
    end
    if (rst_n && free_valid) assume (!free_queued);
  end

  logic sent_any[UES];
  logic [TAG_W-1:0] sent_tag[UES];
  logic [C_W-1:0] sent_cb[UES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) sent_any[u] <= 1'b0;
    end else if (dispatch.valid && dispatch.ready && !dispatch.cb.reload) begin
      sent_any[dispatch.cb.ue] <= 1'b1;
      sent_tag[dispatch.cb.ue] <= dispatch.cb.tag;
      sent_cb[dispatch.cb.ue] <= dispatch.cb.cb;
    end
  end

  // The fresh code block between commit and handoff, at whichever stage it is
  logic flight_valid;
  logic [UE_W-1:0] flight_ue;
  logic [TAG_W-1:0] flight_tag;
  logic [C_W-1:0] flight_cb;

  always_comb begin
    flight_valid = 1'b0;
    flight_ue = '0;
    flight_tag = '0;
    flight_cb = '0;
    if (dut.u_dispatch.read_q && !dut.u_dispatch.refill_q) begin
      flight_valid = 1'b1;
      flight_ue = dut.table_ue;
      flight_tag = dut.table_tag;
      flight_cb = dut.u_dispatch.read_cb_q;
    end
    if (dut.u_dispatch.u_build.s1_valid) begin
      flight_valid = 1'b1;
      flight_ue = dut.u_dispatch.u_build.s1_job.ue;
      flight_tag = dut.u_dispatch.u_build.s1_job.tag;
      flight_cb = dut.u_dispatch.u_build.s1_cb;
    end
    if (dut.u_dispatch.u_build.s2_valid) begin
      flight_valid = 1'b1;
      flight_ue = dut.u_dispatch.u_build.s2_job.ue;
      flight_tag = dut.u_dispatch.u_build.s2_job.tag;
      flight_cb = dut.u_dispatch.u_build.s2_cb;
    end
    if (dut.u_dispatch.u_build.out_valid) begin
      flight_valid = 1'b1;
      flight_ue = dut.u_dispatch.u_build.out_cb.ue;
      flight_tag = dut.u_dispatch.u_build.out_cb.tag;
      flight_cb = dut.u_dispatch.u_build.out_cb.cb;
    end
    if (dut.u_dispatch.dispatch_valid_q && !dut.u_dispatch.dispatch_cb_q.reload) begin
      flight_valid = 1'b1;
      flight_ue = dut.u_dispatch.dispatch_cb_q.ue;
      flight_tag = dut.u_dispatch.dispatch_cb_q.tag;
      flight_cb = dut.u_dispatch.dispatch_cb_q.cb;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // The property, as the dispatch checker states it
      if (dispatch.valid && dispatch.ready && !dispatch.cb.reload && dispatch.cb.cb != '0)
        assert (sent_any[dispatch.cb.ue] && sent_tag[dispatch.cb.ue] == dispatch.cb.tag && sent_cb[dispatch.cb.ue] + 1'b1 == dispatch.cb.cb);

      // Invariants: the build's stages carry fresh blocks only, a block in
      // flight follows the UE's last one, and a ready head that has started
      // follows the UE's newest block, in flight or sent
      assert (dut.u_dispatch.u_build.s1_valid == (dut.u_dispatch.build_busy[0] && !dut.u_dispatch.refill_q));
      assert (dut.u_dispatch.u_build.s2_valid == (dut.u_dispatch.build_busy[1] && !dut.u_dispatch.refill_q));
      assert (dut.u_dispatch.u_build.out_valid == (dut.u_dispatch.build_busy[2] && !dut.u_dispatch.refill_q));
      if (dut.u_dispatch.dispatch_valid_q) assert (dut.u_dispatch.dispatch_cb_q.reload == dut.u_dispatch.refill_q);
      if (flight_valid && flight_cb != '0)
        assert (sent_any[flight_ue] && sent_tag[flight_ue] == flight_tag && sent_cb[flight_ue] + 1'b1 == flight_cb);
      for (int u = 0; u < UES; u++) begin
        if (dut.u_jobs.head_ready[u] && dut.u_jobs.cursor[u] != '0) begin
          if (flight_valid && flight_ue == UE_W'(u))
            assert (flight_tag == dut.u_jobs.head_tag[u] && flight_cb + 1'b1 == dut.u_jobs.cursor[u]);
          else
            assert (sent_any[u] && sent_tag[u] == dut.u_jobs.head_tag[u] && sent_cb[u] + 1'b1 == dut.u_jobs.cursor[u]);
        end
      end

      // The job table holds every live tag's own number and UE, and each
      // queue holds live tags of its UE, the head first
      for (int t = 0; t < JOBS; t++) begin
        if (dut.u_jobs.tag_live[t]) begin
          assert (dut.u_jobs.u_job_table.mem[t][TABLE_W-1-:TAG_W] == TAG_W'(t));
          assert (dut.u_jobs.u_job_table.mem[t][TABLE_W-1-TAG_W-:UE_W] == dut.u_jobs.tag_ue[t]);
        end
      end
      for (int u = 0; u < UES; u++) begin
        for (int i = 0; i < TAGS_PER_UE; i++) begin
          if (3'(i) < dut.u_jobs.queue_count[u]) begin
            assert (dut.u_jobs.tag_live[dut.u_jobs.queue_tag[u][2'(dut.u_jobs.queue_rd[u] + 2'(i))]]);
            assert (dut.u_jobs.tag_ue[dut.u_jobs.queue_tag[u][2'(dut.u_jobs.queue_rd[u] + 2'(i))]] == UE_W'(u));
          end
        end
        if (dut.u_jobs.head_stale[u]) assert (dut.u_jobs.queue_count[u] != '0);
        if (dut.u_jobs.cursor[u] != '0) assert (dut.u_jobs.head_started[u] && dut.u_jobs.queue_count[u] != '0 && !dut.u_jobs.head_stale[u]);
        if (dut.u_jobs.queue_count[u] != '0 && !dut.u_jobs.head_stale[u])
          assert (dut.u_jobs.head_tag[u] == dut.u_jobs.queue_tag[u][dut.u_jobs.queue_rd[u]]);
      end
      if (dut.u_jobs.refill_q)
        assert (dut.u_jobs.refill_tag_q == dut.u_jobs.queue_tag[dut.u_jobs.refill_ue_q][dut.u_jobs.queue_rd[dut.u_jobs.refill_ue_q]]);
    end
  end
`endif

endmodule
