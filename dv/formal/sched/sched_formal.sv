// Proof harness: every UE in credit with a code block ready for dispatch is
// dispatched within BOUND cycles and before 2 * UES dispatches of other UEs,
// as the scheduler's checker states it. A UE out of credit is in credit again after
// two refills that charge it nothing, and a refill follows once no backlogged
// UE has credit. The quantum is one circulant per unit of weight, and every
// layer costs the engine from one circulant to the most a layer can take.
module sched_formal
  import ly_pkg::*;
#(
    parameter int unsigned ACTIVE_UES = 2,
    parameter int unsigned STAGE_MAX = 3,
    parameter int unsigned LOAD_MAX = 3,
    // Covers let a decode run up to 32 cycles against the proof's 16, so that
    // one UE can hold both contexts while the code block of another is
    // dispatched and staged. Their traces are then not all the proof's.
`ifdef SCHED_COVER
    parameter int unsigned DECODE_MAX = 32,
`else
    parameter int unsigned DECODE_MAX = 16,
`endif
    parameter int unsigned STOP_MAX = 2,
    parameter int unsigned BOUND = 32
) (
    input logic clk,

    // Free choices of the environment, new in every cycle
    input logic job_offer,
    input logic [UE_W-1:0] job_ue,
    input logic job_two,
    input logic job_harq,
    input logic dispatch_ready,
    input logic [STAGE_BUFFERS-1:0] stage_finish,
    input logic phase2_ready,
    input logic load_finish,
    input logic [CTX_ALL-1:0] decode_finish,
    input logic [CTX_ALL-1:0] stop_finish,
    input logic fail_ready,
    input logic lookup_flush,
    input logic [ACTIVE_UES-1:0] free_go,
    input logic layer_go,
    input logic [GCTX_W-1:0] layer_pick,
    input logic [LAYER_COST_W-1:0] layer_cost
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned TAGS = ACTIVE_UES * SLOTS;
  localparam int unsigned AGE_W = $clog2(BOUND + 2);
  localparam logic [DEADLINE_W-1:0] FAR = 32'h4000_0000;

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

  ly_sched #(
      .QUANTUM_SHIFT(0)
  ) dut (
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

  // HARQ lookups at a job's start, answered three cycles later with any flush
  logic [2:0] answer_valid;
  logic [TAG_W-1:0] answer_tag[3];

  always_ff @(posedge clk) begin
    answer_valid <= rst_n ? {answer_valid[1:0], lookup.req_valid} : '0;
    answer_tag[0] <= lookup.req_tag;
    answer_tag[1] <= answer_tag[0];
    answer_tag[2] <= answer_tag[1];
  end

  assign lookup.rsp_valid = answer_valid[2];
  assign lookup.rsp_tag = answer_tag[2];
  assign lookup.rsp_flush = lookup_flush;

  // Reset in the first cycle only
  logic [1:0] start = '0;
  assign rst_n = start != '0;

  always_ff @(posedge clk) begin
    if (start != '1) start <= start + 1'b1;
  end

  // Scheduling weights 1 and 2
  localparam logic [WEIGHT_W-1:0] WEIGHT_LOW = WEIGHT_W'(1);
  localparam logic [WEIGHT_W-1:0] WEIGHT_HIGH = WEIGHT_W'(2);

  always_comb begin
    cfg.enable = 1'b1;
    cfg.cycle = '0;
    cfg.deadline_horizon = FAR;
    for (int u = 0; u < UES; u++) begin
      cfg.ue_enable[u] = 1'b1;
      cfg.weight[u] = (u == 1) ? WEIGHT_HIGH : WEIGHT_LOW;
      cfg.desc_base[u] = '0;
      cfg.desc_size[u] = '0;
      cfg.desc_prod[u] = '0;
      cfg.cpl_base[u] = '0;
      cfg.cpl_size[u] = '0;
      cfg.cpl_read[u] = '0;
      cfg.scale[u] = '0;
      cfg.sb_base[u] = '0;
      cfg.sb_limit[u] = '0;
      cfg.res_base[u] = '0;
      cfg.res_limit[u] = '0;
    end
  end

  // Jobs: two tags per UE used in turn, one or two code blocks, HARQ process 0 or 1
  logic [C_W-1:0] tag_c[TAGS];
  logic tag_harq[TAGS];
  logic [C_W-1:0] tag_sent[TAGS];
  logic [C_W-1:0] tag_done[TAGS];
  logic [1:0] open_jobs[ACTIVE_UES];
  logic next_slot[ACTIVE_UES];
  logic head_slot[ACTIVE_UES];
  logic [$clog2(CTX_ALL+1)-1:0] reloads[ACTIVE_UES];
  logic [TAG_W-1:0] offer_tag;

  assign offer_tag = TAG_W'(SLOTS * job_ue + next_slot[job_ue]);

  always_comb begin
    job.valid = rst_n && job_offer && (job_ue < UE_W'(ACTIVE_UES)) && (open_jobs[job_ue] < 2'(SLOTS));
    job.err = ERR_NONE;
    job.job = '0;
    job.job.tag = offer_tag;
    job.job.ue = job_ue;
    job.job.desc.c = job_two ? C_W'(2) : C_W'(1);
    job.job.desc.c_first = job.job.desc.c;
    job.job.desc.harq = HARQ_W'(job_harq);
    job.job.desc.deadline = FAR;
  end

  // Phase 1: each staging buffer finishes within STAGE_MAX cycles, buffer 0 reports first
  logic stage_busy[STAGE_BUFFERS];
  logic stage_done[STAGE_BUFFERS];
  logic [3:0] stage_age[STAGE_BUFFERS];
  cb_t stage_cb[STAGE_BUFFERS];
  logic [BUF_W-1:0] stage_pick;

  assign stage_pick = BUF_W'(!stage_done[0]);

  always_comb begin
    staged.valid = rst_n && (stage_done[0] || stage_done[1]);
    staged.buffer = stage_pick;
    staged.cb = stage_cb[stage_pick];
    staged.ctx = '0;
    staged.err = ERR_NONE;
    dispatch.ready = rst_n && dispatch_ready;
  end

  // Phase 2: one code block at a time, done within LOAD_MAX cycles
  logic load_busy;
  logic load_done;
  logic [3:0] load_age;
  cb_t load_cb;
  logic [GCTX_W-1:0] load_ctx;
  logic [BUF_W-1:0] load_buffer;

  always_comb begin
    phase2.ready = rst_n && phase2_ready && !load_busy;
    loaded.valid = rst_n && load_done;
    loaded.cb = load_cb;
    loaded.ctx = load_ctx;
    loaded.buffer = load_buffer;
    loaded.err = ERR_NONE;
  end

  // Core: decodes within DECODE_MAX cycles, stops within STOP_MAX cycles of an eviction
  logic core_busy[CTX_ALL];
  logic core_done[CTX_ALL];
  logic core_stopped[CTX_ALL];
  logic [$clog2(DECODE_MAX)-1:0] core_age[CTX_ALL];
  logic [3:0] stop_age[CTX_ALL];
  logic [TAG_W-1:0] core_tag[CTX_ALL];
  logic [UE_W-1:0] core_ue[CTX_ALL];
  logic release_go;
  logic [GCTX_W-1:0] release_ctx;

  logic release_evicted;

  always_comb begin
    release_go = 1'b0;
    release_ctx = '0;
    release_evicted = 1'b0;
    for (int k = CTX_ALL - 1; k >= 0; k--) begin
      if (core_busy[k] && (core_done[k] || core_stopped[k])) begin
        release_go = 1'b1;
        release_ctx = GCTX_W'(k);
        release_evicted = !core_done[k] && core_stopped[k] && ctl.evict[k];
      end
    end
  end

  assign ctl.release_valid[0] = rst_n && release_go;
  assign ctl.release_ctx[0] = release_ctx;
  assign ctl.release_evicted[0] = release_evicted;
  assign fail.ready = rst_n && fail_ready;

  always_comb begin
    for (int k = 0; k < CTX_ALL; k++) ctl.resident[k] = core_busy[k];
  end

  // Engine: layers for decoding contexts, a held one only when no other is
  // decoding, and never two idle cycles in a row while one is
  logic decoding[CTX_ALL];
  logic any_unheld;
  logic any_decoding;
  logic layer_idle_last;

  always_comb begin
    any_unheld = 1'b0;
    any_decoding = 1'b0;
    for (int k = 0; k < CTX_ALL; k++) begin
      decoding[k] = core_busy[k] && !core_done[k] && !core_stopped[k] && !ctl.evict[k] && !ctl.abort[k];
      any_decoding = any_decoding || decoding[k];
      any_unheld = any_unheld || (decoding[k] && !ctl.hold[k]);
    end
    ctl.layer_valid[0] = rst_n && layer_go && decoding[layer_pick] && (!ctl.hold[layer_pick] || !any_unheld);
    ctl.layer_ctx[0] = layer_pick;
    ctl.layer_cost[0] = layer_cost;
  end

  logic hold_last;

  always_ff @(posedge clk) begin
    layer_idle_last <= !ctl.layer_valid[0];
    hold_last <= ctl.hold[1];
  end

  // Completions in order per UE, UE 0 first when both are due
  logic free_go_ue[ACTIVE_UES];
  logic free_any;
  logic [UE_W-1:0] free_ue;
  logic [3:0] free_age[ACTIVE_UES];

  always_comb begin
    free_any = 1'b0;
    free_ue  = '0;
    for (int u = ACTIVE_UES - 1; u >= 0; u--) begin
      logic [TAG_W-1:0] head;
      head = TAG_W'(SLOTS * u + head_slot[u]);
      free_go_ue[u] = (open_jobs[u] != '0) && (tag_done[head] == tag_c[head]) && (free_go[u] || free_age[u] >= 4'd3);
      if (free_go_ue[u]) begin
        free_any = 1'b1;
        free_ue  = UE_W'(u);
      end
    end
    tag_free.valid = rst_n && free_any;
    tag_free.ue = free_ue;
    tag_free.tag = TAG_W'(SLOTS * free_ue + head_slot[free_ue]);
  end

  // Environment state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < ACTIVE_UES; u++) begin
        open_jobs[u] <= '0;
        next_slot[u] <= 1'b0;
        head_slot[u] <= 1'b0;
        reloads[u]   <= '0;
        free_age[u]  <= '0;
      end
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        stage_busy[b] <= 1'b0;
        stage_done[b] <= 1'b0;
      end
      load_busy <= 1'b0;
      load_done <= 1'b0;
      for (int k = 0; k < CTX_ALL; k++) begin
        core_busy[k] <= 1'b0;
        core_done[k] <= 1'b0;
        core_stopped[k] <= 1'b0;
      end
    end else begin
      // New job
      if (job.valid && job.ready) begin
        tag_c[offer_tag] <= job.job.desc.c;
        tag_harq[offer_tag] <= job_harq;
        tag_sent[offer_tag] <= '0;
        tag_done[offer_tag] <= '0;
        next_slot[job_ue] <= !next_slot[job_ue];
      end

      // Phase 1
      if (dispatch.valid && dispatch.ready) begin
        stage_busy[dispatch.buffer] <= 1'b1;
        stage_age[dispatch.buffer]  <= '0;
        stage_cb[dispatch.buffer]   <= dispatch.cb;
        if (!dispatch.cb.reload) tag_sent[dispatch.cb.tag] <= tag_sent[dispatch.cb.tag] + 1'b1;
      end
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        if (stage_busy[b] && !stage_done[b]) begin
          stage_age[b] <= stage_age[b] + 1'b1;
          if (stage_finish[b] || stage_age[b] >= 4'(STAGE_MAX - 1)) stage_done[b] <= 1'b1;
        end
      end
      if (staged.valid && staged.ready) begin
        stage_busy[stage_pick] <= 1'b0;
        stage_done[stage_pick] <= 1'b0;
      end

      // Phase 2
      if (phase2.valid && phase2.ready) begin
        load_busy <= 1'b1;
        load_age <= '0;
        load_cb <= phase2.cb;
        load_ctx <= phase2.ctx;
        load_buffer <= phase2.buffer;
      end
      if (load_busy && !load_done) begin
        load_age <= load_age + 1'b1;
        if (load_finish || load_age >= 4'(LOAD_MAX - 1)) load_done <= 1'b1;
      end
      if (loaded.valid && loaded.ready) begin
        load_busy <= 1'b0;
        load_done <= 1'b0;
        core_busy[load_ctx] <= 1'b1;
        core_done[load_ctx] <= 1'b0;
        core_stopped[load_ctx] <= 1'b0;
        core_age[load_ctx] <= '0;
        stop_age[load_ctx] <= '0;
        core_tag[load_ctx] <= load_cb.tag;
        core_ue[load_ctx] <= load_cb.ue;
      end

      // Core
      for (int k = 0; k < CTX_ALL; k++) begin
        if (core_busy[k] && !core_done[k]) begin
          core_age[k] <= core_age[k] + 1'b1;
          if (decode_finish[k] || core_age[k] >= $bits(core_age[k])'(DECODE_MAX - 1)) core_done[k] <= 1'b1;
        end
        if (core_busy[k] && !core_stopped[k] && (ctl.evict[k] || ctl.abort[k])) begin
          stop_age[k] <= stop_age[k] + 1'b1;
          if (stop_finish[k] || stop_age[k] >= 4'(STOP_MAX - 1)) core_stopped[k] <= 1'b1;
        end
      end
      if (release_go) begin
        core_busy[release_ctx] <= 1'b0;
        core_done[release_ctx] <= 1'b0;
        core_stopped[release_ctx] <= 1'b0;
        if (release_evicted) begin
          reloads[core_ue[release_ctx]] <= reloads[core_ue[release_ctx]] + 1'b1;
        end else begin
          tag_done[core_tag[release_ctx]] <= tag_done[core_tag[release_ctx]] + 1'b1;
        end
      end
      if (phase2.valid && phase2.ready && phase2.cb.reload) reloads[phase2.cb.ue] <= reloads[phase2.cb.ue] - 1'b1;

      // Completions
      for (int u = 0; u < ACTIVE_UES; u++) begin
        logic take;
        logic give;
        take = job.valid && job.ready && job_ue == UE_W'(u);
        give = tag_free.valid && free_ue == UE_W'(u);
        open_jobs[u] <= open_jobs[u] + (take ? 2'd1 : 2'd0) - (give ? 2'd1 : 2'd0);
        if (give) head_slot[u] <= !head_slot[u];
        free_age[u] <= (open_jobs[u] != '0 && !give) ? free_age[u] + ((free_age[u] != '1) ? 4'd1 : 4'd0) : '0;
      end
    end
  end

  // Ready for dispatch, as seen at the ports: the oldest job with code blocks
  // not yet dispatched, not behind an open job on the same HARQ process, and
  // no evicted code block of the UE waiting for its reload
  logic ready_ue[ACTIVE_UES];
  logic [AGE_W-1:0] wait_age[ACTIVE_UES];

  always_comb begin
    for (int u = 0; u < ACTIVE_UES; u++) begin
      logic [TAG_W-1:0] first;
      logic [TAG_W-1:0] second;
      first = TAG_W'(SLOTS * u + head_slot[u]);
      second = TAG_W'(SLOTS * u + !head_slot[u]);
      ready_ue[u] = 1'b0;
      if (open_jobs[u] != '0 && tag_sent[first] < tag_c[first]) ready_ue[u] = 1'b1;
      else if (open_jobs[u] == 2'd2 && tag_sent[second] < tag_c[second])
        ready_ue[u] = (tag_sent[second] != '0) || (tag_harq[second] != tag_harq[first]);
      ready_ue[u] = ready_ue[u] && (reloads[u] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < ACTIVE_UES; u++) wait_age[u] <= '0;
    end else begin
      for (int u = 0; u < ACTIVE_UES; u++) begin
        if (!ready_ue[u] || (dispatch.valid && dispatch.ready && dispatch.cb.ue == UE_W'(u))) wait_age[u] <= '0;
        else if (wait_age[u] != '1) wait_age[u] <= wait_age[u] + 1'b1;
      end
    end
  end

  // Environment rules: handshakes are never refused two cycles running
  logic dispatch_ready_last;
  logic phase2_ready_last;
  logic fail_ready_last;

  always_ff @(posedge clk) begin
    dispatch_ready_last <= dispatch_ready;
    phase2_ready_last <= phase2_ready;
    fail_ready_last <= fail_ready;
  end

  always_comb begin
    if (rst_n) begin
      assume (dispatch_ready || dispatch_ready_last);
      assume (phase2_ready || phase2_ready_last);
      assume (fail_ready || fail_ready_last);
      assume (ctl.layer_valid[0] || !layer_idle_last || !any_decoding);
      assume (layer_cost != '0 && layer_cost <= LAYER_COST_W'(ROW_DEGREE_MAX * FOLD_MAX));
    end
`ifdef SCHED_COVER
    // The covers search a narrower environment: handshakes always ready,
    // decodes at their longest, and load phases at their longest or, for the
    // eviction, their shortest
    assume (dispatch_ready && phase2_ready && fail_ready && layer_go);
    assume (decode_finish == '0 && stop_finish == '1);
`ifdef SCHED_COVER_SHORT
    assume (stage_finish == '1 && load_finish);
`else
    assume (stage_finish == '0 && !load_finish);
`endif
    assume (free_go == '1 && job_two && job_harq == job_ue[0]);
    assume (job_ue == ((open_jobs[0] != '0 || head_slot[0]) ? UE_W'(1) : UE_W'(0)));
`endif
  end


  // The same bound counted only while the UE is in credit, as the scheduler's
  // checker counts it, and the two rules that bring a UE back in credit: a
  // refill follows once no backlogged UE has credit, and a UE that is charged
  // nothing is in credit again after two refills
  logic [AGE_W-1:0] credit_age[ACTIVE_UES];
  logic [AGE_W-1:0] credit_passed[ACTIVE_UES];
  logic [1:0] dry_refills[ACTIVE_UES];
  logic charge_landing[ACTIVE_UES];
  logic spent_last;
  logic any_backlogged;
  logic any_in_credit;

  always_comb begin
    any_backlogged = 1'b0;
    any_in_credit = 1'b0;
    for (int u = 0; u < UES; u++) begin
      any_backlogged = any_backlogged || dut.backlogged_q[u];
      any_in_credit = any_in_credit || (dut.backlogged_q[u] && dut.in_credit[u]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spent_last <= 1'b0;
      for (int u = 0; u < ACTIVE_UES; u++) begin
        credit_age[u] <= '0;
        credit_passed[u] <= '0;
        dry_refills[u] <= '0;
        charge_landing[u] <= 1'b0;
      end
    end else begin
      spent_last <= any_backlogged && !any_in_credit && !dut.u_share.refill_q;
      for (int u = 0; u < ACTIVE_UES; u++) begin
        if (!dut.fresh_q[u] || !dut.in_credit[u] || (dispatch.valid && dispatch.ready && dispatch.cb.ue == UE_W'(u))) begin
          credit_age[u] <= '0;
          credit_passed[u] <= '0;
        end else begin
          if (credit_age[u] != '1) credit_age[u] <= credit_age[u] + 1'b1;
          if (dispatch.valid && dispatch.ready && credit_passed[u] != '1) credit_passed[u] <= credit_passed[u] + 1'b1;
        end
        // A charge reaches the counter through the share's step a cycle after its hit
        charge_landing[u] <= dut.u_share.charge_hit[0][u];
        if (dut.in_credit[u] || charge_landing[u]) dry_refills[u] <= '0;
        else if (dut.u_share.refill_q && dry_refills[u] != '1) dry_refills[u] <= dry_refills[u] + 1'b1;
      end
    end
  end

  // The properties, and covers that show the cases come about
  always @(posedge clk) begin
    if (rst_n) begin
      for (int u = 0; u < ACTIVE_UES; u++) begin
        assert (credit_age[u] < AGE_W'(BOUND));
        assert (credit_passed[u] < AGE_W'(2 * UES));
        assert (dry_refills[u] <= 2'd2);
      end
      if (spent_last) assert (dut.u_share.refill_q);
      cover_eviction: cover (stat.ev_eviction);
      cover_wait: cover (wait_age[1] == AGE_W'(BOUND / 2));
      cover_hold_layer: cover (ctl.hold[0] && ctl.layer_valid[0] && ctl.layer_ctx[0] == '0);
      cover_hold_release: cover (core_busy[1] && hold_last && !ctl.hold[1]);
    end
  end

endmodule
