// Unit testbench of the scheduler, with stub load path and core
module tb_sched;
  import ly_pkg::*;
  import ly_uci_pkg::uci_cursor_t;

  // The share windows grow with the quantum, which is four times longer in the small build
  localparam int WATCHDOG = 2000000 * FOLD_MAX;
  localparam int ERRORS_MAX = 20;
  localparam int SCAN_SLACK = JOBS + 40;
  localparam int EVICT_WINDOW = 1000;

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

  // Circulants of one refill at weight 1. The share windows below are counted
  // in these, so they cover the same number of refills in both builds.
  localparam int unsigned QUANTUM = 512 * FOLD_MAX;

  initial begin
    if (QUANTUM != 1 << dut.QUANTUM_SHIFT) $fatal(1, "FAIL: the testbench's quantum %0d is not the scheduler's", QUANTUM);
  end

  int errors = 0;
  int cycle_count = 0;
  longint unsigned counter = 64'd5000;
  int weight[UES];

  always_comb begin
    cfg.enable = 1'b1;
    cfg.cycle = counter;
    cfg.deadline_horizon = 32'h4000_0000;
    for (int u = 0; u < UES; u++) begin
      cfg.ue_enable[u] = 1'b1;
      cfg.weight[u] = 8'(weight[u]);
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
    int c_first;
    int e_first;
    int e_rest;
    int ncb;
    int harq;
    int unsigned deadline;
    int decode;
    int order;
    longint llr;
    int sb_offset;
    longint sb_base;
    bit sb4;
    bit combined;
    bit flush;
    bit uci;
    bit sb_fail;
  } tjob_t;

  tjob_t jobs[JOBS];
  bit tag_busy[JOBS];
  int results[JOBS];
  bit got_result[JOBS][C_MAX];
  bit evicted_pending[JOBS][C_MAX];
  int first_dispatch_at[JOBS];
  int arrival_count[UES];
  int last_order[UES];
  int last_cb[UES];
  int completed_order[UES];
  int open_tags[UES][$];
  int dispatches[UES];
  int phase2_starts[UES];
  int evictions_seen;
  int last_evict_at;
  int evicted_slice_last;
  int phase2_slices[$];
  int last_reload_slice;

  typedef struct {
    int tag;
    int cb;
    err_e err;
  } fail_rec_t;
  fail_rec_t fail_log[$];
  int deadline_fails;
  int pooled_deadline_records;
  int reloads_seen;

  // Fresh dispatches and reloads of each code block, for the dropped-commit cases
  int sent_count[JOBS][C_MAX];
  int sent_at[JOBS][C_MAX];
  bit sent_ok[JOBS][C_MAX];
  int reload_at[JOBS][C_MAX];

  // 4-bit soft buffers: an evicted block of a job that was new data comes back
  // through phase 1 (a refill), one of a retransmission from the pool
  int sb4_pct = 0;
  int combined_pct = 50;
  int flush_pct = 0;
  bit refill_pending[JOBS][C_MAX];
  int refills_seen;
  int sb4_pool_reloads;
  int decodes_ended;

  // Soft-buffer write reports of first loads, which the load path sends once
  // every write of the block has its response. With sb_fail_pct set, the
  // writes of a job fail with that chance in both formats. A block whose writes
  // failed must not be reloaded from its soft buffer: one of new data comes
  // back through phase 1, and a combined one is not evicted. Neither is a
  // combined block whose report is still to come, and a block of new data
  // leaves the pool only once its report is in.
  int sb_fail_pct = 0;
  int report_min = 1;
  int report_max = 20;
  bit report_in[JOBS][C_MAX];
  bit report_failed[JOBS][C_MAX];
  typedef struct {
    int at;
    int tag;
    int cb;
    bit failed;
  } sb_report_t;
  sb_report_t report_queue[$];
  int report_last_at;
  int sb_fail_refills;
  int sb_fail_held;

  // A resident block that may not be evicted: combined, with its writes failed or unanswered
  function automatic bit pinned(int tag, int cb);
    return jobs[tag].combined && (!report_in[tag][cb] || report_failed[tag][cb]);
  endfunction

  // UCI start cursors: every fresh UCI block gets a cursor of its own in phase
  // 1, and each refill must bring exactly that cursor back beside its dispatch.
  // The phase-1 counts per UE check the one-block rule at the ports.
  int uci_pct = 0;
  int cursor_serial;
  uci_cursor_t block_cursor[JOBS][C_MAX];
  bit block_cursor_set[JOBS][C_MAX];
  int refill_count[JOBS][C_MAX];
  int uci_refills_seen;
  int uci_refills_checked;
  int repeated_refills;
  int last_refill_tag;
  int last_refill_cb;
  int evict_count[JOBS][C_MAX];
  int evicted_tag_last;
  int evicted_cb_last;
  bit refill_entry_seen[CTX_ALL];
  int phase1_of_ue[UES];
  int uci_phase1_ues_max;
  int uci_phase1_waits;
  int one_block_fails;

  // Port-side view of contexts, staging buffers and job progress
  int accounted[JOBS];
  bit dispatched[JOBS][C_MAX];
  int ctx_owner[CTX_ALL];
  bit ctx_loading[CTX_ALL];
  int ctx_load_id[CTX_ALL];
  bit buf_staged[STAGE_BUFFERS];
  int buf_staged_tag[STAGE_BUFFERS];
  int buf_staged_cb[STAGE_BUFFERS];

  // Load-path and core knobs
  int p1_min = 5;
  int p1_max = 30;
  int p2_min = 5;
  int p2_max = 30;
  int core_stop_max = 20;
  int ready_pct = 80;
  int llr_err_pct = 0;
  int llr_err_tag = -1;
  int llr_err_cb = -1;

  // First load report of each job, which carries the job's flush flag
  int reported_at[JOBS];
  bit looked_up[JOBS];
  int flush_flagged_llr;
  int flush_flagged_deadline;
  int flush_unknown;
  int flush_early_missing;
  int fail_refills;
  int fail_pushed_at[$];

  // Job driver
  task automatic send(int ue, int c, int harq, int deadline_ahead, int decode, output int tag);
    tjob_t j;
    job_t  record;
    tag = -1;
    while (tag < 0) begin
      for (int t = 0; t < JOBS; t++)
      if (!tag_busy[t]) begin
        tag = t;
        break;
      end
      if (tag < 0) @(posedge clk);
    end
    j.ue = ue;
    j.c = c;
    j.c_first = (c + 1) / 2;
    j.e_first = 9000 + 8 * (ue % 7);
    j.e_rest = 9000 + 8 * (ue % 7) + 8;
    j.ncb = 25344 - 3 * (ue % 5);
    j.harq = harq;
    j.deadline = 32'(counter) + deadline_ahead;
    j.decode = decode;
    j.order = arrival_count[ue]++;
    j.llr = 40'h12_3456_7801 + 40'h10_0000 * ue;
    j.sb_offset = 32'h4000 * (harq + 1);
    j.sb_base = 40'h80_0000_0000 + 40'h100_0000 * ue;
    // Drawn only in the 4-bit cases, so that the other cases keep their random sequence
    j.sb4 = (sb4_pct != 0) && ($urandom_range(99) < sb4_pct);
    j.combined = (sb4_pct != 0 || sb_fail_pct != 0) && ($urandom_range(99) < combined_pct);
    j.uci = (uci_pct != 0) && ($urandom_range(99) < uci_pct);
    j.flush = (flush_pct != 0) && ($urandom_range(99) < flush_pct);
    j.sb_fail = (sb_fail_pct != 0) && ($urandom_range(99) < sb_fail_pct);
    jobs[tag] = j;
    tag_busy[tag] = 1;
    looked_up[tag] = 0;
    results[tag] = 0;
    first_dispatch_at[tag] = -1;
    reported_at[tag] = -1;
    accounted[tag] = 0;
    for (int k = 0; k < C_MAX; k++) begin
      got_result[tag][k] = 0;
      evicted_pending[tag][k] = 0;
      refill_pending[tag][k] = 0;
      report_in[tag][k] = 0;
      report_failed[tag][k] = 0;
      dispatched[tag][k] = 0;
      sent_count[tag][k] = 0;
      sent_at[tag][k] = -1;
      sent_ok[tag][k] = 0;
      reload_at[tag][k] = -1;
      block_cursor_set[tag][k] = 0;
      refill_count[tag][k] = 0;
      evict_count[tag][k] = 0;
    end
    open_tags[ue].push_back(tag);

    record = '0;
    record.tag = TAG_W'(tag);
    record.ue = UE_W'(ue);
    record.desc.zc = 9'd384;
    record.desc.kp = 14'd8448;
    record.desc.qm = 4'd8;
    record.desc.layers = 3'd2;
    record.desc.rv = 2'd1;
    record.desc.tbcrc24 = 1'b1;
    record.desc.c = C_W'(c);
    record.desc.c_first = C_W'(j.c_first);
    record.desc.e_first = 16'(j.e_first);
    record.desc.e_rest = 16'(j.e_rest);
    record.desc.ncb = NCB_W'(j.ncb);
    record.desc.harq = 4'(harq);
    record.desc.ndi = 1'b1;
    record.desc.iter_cap = 5'd8;
    record.desc.deadline = j.deadline;
    record.desc.llr_addr = ADDR_W'(j.llr);
    record.desc.uci = j.uci;
    record.desc.sb_offset = j.sb_offset;
    record.snap.sb_base = ADDR_W'(j.sb_base);
    record.snap.sb_limit = ADDR_W'(j.sb_base + 64'h100_0000);
    record.snap.scale = 3'(ue % 8);
    record.snap.sb_format = j.sb4;
    @(negedge clk);
    job.valid = 1'b1;
    job.job   = record;
    job.err   = ERR_NONE;
    @(posedge clk);
    while (!job.ready) @(posedge clk);
    @(negedge clk);
    job.valid = 1'b0;
  endtask

  // HARQ unit's lookup at a job's start. It answers three cycles after the
  // request, as ly_harq does, with the job's flush flag. A job is looked up
  // once, and never while an earlier job on its process is open.
  localparam int LOOKUP_DELAY = 3;
  logic answer_valid[LOOKUP_DELAY];
  logic [TAG_W-1:0] answer_tag[LOOKUP_DELAY];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < LOOKUP_DELAY; k++) answer_valid[k] <= 1'b0;
    end else begin
      answer_valid[0] <= lookup.req_valid;
      answer_tag[0] <= lookup.req_tag;
      for (int k = 1; k < LOOKUP_DELAY; k++) begin
        answer_valid[k] <= answer_valid[k-1];
        answer_tag[k] <= answer_tag[k-1];
      end
      if (lookup.req_valid) begin
        tjob_t j;
        int t;
        t = int'(lookup.req_tag);
        j = jobs[t];
        if (!tag_busy[t] || looked_up[t]) begin
          $display("FAIL: lookup of tag %0d, which is %s", t, tag_busy[t] ? "looked up already" : "free");
          errors++;
        end
        if (int'(lookup.req_ue) != j.ue || int'(lookup.req_harq) != j.harq || int'(lookup.req_shape.ncb) != j.ncb || lookup.req_shape.c != C_W'(j.c)
            || lookup.req_shape.zc != 9'd384 || lookup.req_shape.ndi != 1'b1 || lookup.req_shape.sb_format != j.sb4
            || longint'(lookup.req_shape.sb_base) != (j.sb_base >> 5) || int'(lookup.req_shape.sb_offset) != (j.sb_offset >> 5)) begin
          $display("FAIL: lookup of tag %0d with UE %0d, process %0d or shape other than its job's", t, lookup.req_ue, lookup.req_harq);
          errors++;
        end
        for (int o = 0; o < JOBS; o++) begin
          if (o != t && tag_busy[o] && looked_up[o] && jobs[o].ue == j.ue && jobs[o].harq == j.harq) begin
            $display("FAIL: lookup of tag %0d while tag %0d on the same process is open", t, o);
            errors++;
          end
        end
        looked_up[t] = 1;
      end
    end
  end

  assign lookup.rsp_valid = answer_valid[LOOKUP_DELAY-1];
  assign lookup.rsp_tag = answer_tag[LOOKUP_DELAY-1];
  assign lookup.rsp_flush = jobs[answer_tag[LOOKUP_DELAY-1]].flush;

  // Expected record of a fresh dispatch
  task automatic check_cb(cb_t cb);
    tjob_t j;
    int c;
    longint llr;
    longint stride;
    int e_max;
    j   = jobs[cb.tag];
    c   = cb.cb;
    llr = j.llr;
    // Every code block of a job with UCI starts at the grid's start
    if (!j.uci) for (int k = 0; k < c; k++) llr += (k < j.c_first) ? j.e_first : j.e_rest;
    stride = j.sb4 ? ((j.ncb + 63) / 64) * 32 : ((j.ncb + 31) / 32) * 32;
    e_max  = (j.c_first > 0) ? j.e_first : 0;
    if (j.c_first < j.c && j.e_rest > e_max) e_max = j.e_rest;
    if (int'(cb.ue) != j.ue || int'(cb.c) != j.c || cb.last != (c == j.c - 1) || int'(cb.e) != ((c < j.c_first) ? j.e_first : j.e_rest) ||
        int'(cb.e_max) != e_max || longint'(cb.llr_addr) != llr || longint'(cb.sb_addr) != j.sb_base + j.sb_offset + c * stride ||
        cb.crc24b != (j.c > 1) || int'(cb.harq) != j.harq || cb.zc != 9'd384 || int'(cb.scale) != j.ue % 8 || cb.rv != 2'd1 ||
        int'(cb.ncb) != j.ncb || longint'(cb.sb_base) != j.sb_base || cb.uci != j.uci) begin
      $display("FAIL: dispatch record of tag %0d CB %0d: %p", cb.tag, c, cb);
      errors++;
    end
  endtask

  function automatic void take_result(int tag, int cb, string source);
    if (!tag_busy[tag] || cb >= jobs[tag].c) begin
      $display("FAIL: %s result for tag %0d CB %0d that is not in flight", source, tag, cb);
      errors++;
      return;
    end
    if (got_result[tag][cb]) begin
      $display("FAIL: %s result for tag %0d CB %0d twice", source, tag, cb);
      errors++;
      return;
    end
    got_result[tag][cb] = 1;
    results[tag]++;
    if (!dispatched[tag][cb]) accounted[tag]++;
    for (int b = 0; b < STAGE_BUFFERS; b++) if (buf_staged[b] && buf_staged_tag[b] == tag && buf_staged_cb[b] == cb) buf_staged[b] = 0;
  endfunction

  // Phase 1 stub: one code block per staging buffer, all of them in phase 1
  // at once if need be, each reported when its own time is up
  typedef struct {
    cb_t cb;
    logic [BUF_W-1:0] buffer;
    int due;
    bit busy;
  } stage_t;
  stage_t p1[STAGE_BUFFERS];
  bit cursor_owed[STAGE_BUFFERS];
  int cursor_at[STAGE_BUFFERS];
  int cursor_queue[$];
  cb_t staged_q[$];
  logic [BUF_W-1:0] staged_buf_q[$];
  err_e staged_err_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch.ready <= 1'b0;
      staged.valid   <= 1'b0;
      start_cursor.valid <= 1'b0;
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        p1[b].busy = 0;
        buf_staged[b] = 0;
        cursor_owed[b] = 0;
      end
      cursor_queue.delete();
      for (int u = 0; u < UES; u++) phase1_of_ue[u] = 0;
      staged_q.delete();
      staged_buf_q.delete();
      staged_err_q.delete();
    end else begin
      dispatch.ready <= ($urandom_range(99) < ready_pct);
      if (dispatch.valid && dispatch.ready) begin
        int b;
        b = int'(dispatch.buffer);
        if (p1[b].busy) begin
          $display("FAIL: dispatch into busy staging buffer %0d", b);
          errors++;
        end
        if (int'(32'(counter) - jobs[dispatch.cb.tag].deadline) > SCAN_SLACK) begin
          $display("FAIL: tag %0d CB %0d dispatched %0d cycles after its deadline", dispatch.cb.tag, dispatch.cb.cb,
                   32'(counter) - jobs[dispatch.cb.tag].deadline);
          errors++;
        end
        begin
          int errors_before;
          errors_before = errors;
          check_cb(dispatch.cb);
          if (!dispatch.cb.reload) begin
            sent_count[dispatch.cb.tag][dispatch.cb.cb]++;
            sent_at[dispatch.cb.tag][dispatch.cb.cb] = cycle_count;
            sent_ok[dispatch.cb.tag][dispatch.cb.cb] = (errors == errors_before);
          end
        end
        if (dispatch.cb.reload) begin
          tjob_t j;
          j = jobs[dispatch.cb.tag];
          if (!evicted_pending[dispatch.cb.tag][dispatch.cb.cb] || !(j.sb4 || report_failed[dispatch.cb.tag][dispatch.cb.cb]) || j.combined
              || refill_pending[dispatch.cb.tag][dispatch.cb.cb]) begin
            $display("FAIL: tag %0d CB %0d dispatched again, evicted %0d, 4-bit %0d, combined %0d, writes failed %0d", dispatch.cb.tag,
                     dispatch.cb.cb, evicted_pending[dispatch.cb.tag][dispatch.cb.cb], j.sb4, j.combined,
                     report_failed[dispatch.cb.tag][dispatch.cb.cb]);
            errors++;
          end
          if (!j.sb4) sb_fail_refills++;
          refill_pending[dispatch.cb.tag][dispatch.cb.cb] = 1;
          refills_seen++;
        end else begin
          check_order(dispatch.cb);
        end
        if (!dispatch.cb.reload && !dispatched[dispatch.cb.tag][dispatch.cb.cb]) begin
          dispatched[dispatch.cb.tag][dispatch.cb.cb] = 1;
          accounted[dispatch.cb.tag]++;
        end
        p1[b].busy = 1;
        p1[b].cb = dispatch.cb;
        p1[b].buffer = dispatch.buffer;
        p1[b].due = cycle_count + p1_min + $urandom_range(p1_max - p1_min);
        dispatches[dispatch.cb.ue]++;

        // One-block rule
        if (phase1_of_ue[dispatch.cb.ue] != 0) begin
          $display("FAIL: UE %0d has tag %0d CB %0d dispatched beside another code block in its first load phase", dispatch.cb.ue, dispatch.cb.tag,
                   dispatch.cb.cb);
          errors++;
          one_block_fails++;
        end
        phase1_of_ue[dispatch.cb.ue]++;

        // The walker takes a fresh UCI block some cycles into phase 1
        if (dispatch.cb.uci && !dispatch.cb.reload) begin
          cursor_owed[b] = 1;
          cursor_at[b]   = cycle_count + 1 + $urandom_range(p1_min);
          cursor_queue.push_back(b);
        end
      end
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        // A block's phase 1 ends only after its start cursor, unless it is stopped
        if (p1[b].busy && (p1[b].due <= cycle_count || ctl.abort_stage[b]) && (!cursor_owed[b] || ctl.abort_stage[b])) begin
          cb_t cb;
          if (cursor_owed[b]) begin
            cursor_owed[b] = 0;
            foreach (cursor_queue[i]) begin
              if (cursor_queue[i] == b) begin
                cursor_queue.delete(i);
                break;
              end
            end
          end
          cb = p1[b].cb;
          cb.fill_end = NCB_W'(1000 + cb.cb);
          staged_q.push_back(cb);
          staged_buf_q.push_back(p1[b].buffer);
          if (ctl.abort_stage[b]) staged_err_q.push_back(ERR_DEADLINE);
          else if ($urandom_range(99) < llr_err_pct || (llr_err_tag == int'(cb.tag) && llr_err_cb == int'(cb.cb))) staged_err_q.push_back(ERR_LLR_READ);
          else staged_err_q.push_back(ERR_NONE);
          p1[b].busy = 0;
        end
      end
      // Start cursors in dispatch order, each with a serial number of its own
      start_cursor.valid <= 1'b0;
      if (cursor_queue.size() > 0 && cursor_at[cursor_queue[0]] <= cycle_count) begin
        int b;
        logic [$bits(uci_cursor_t)-1:0] bits;
        cb_t cb;
        b = cursor_queue.pop_front();
        cb = p1[b].cb;
        bits = '0;
        repeat (($bits(uci_cursor_t) + 31) / 32) bits = (bits << 32) | $bits(bits)'($urandom);
        bits[31:0] = 32'(cursor_serial++);
        block_cursor[cb.tag][cb.cb] = uci_cursor_t'(bits);
        block_cursor_set[cb.tag][cb.cb] = 1;
        cursor_owed[b] = 0;
        start_cursor.valid  <= 1'b1;
        start_cursor.buffer <= BUF_W'(b);
        start_cursor.cursor <= uci_cursor_t'(bits);
      end

      if (staged.valid && staged.ready) begin
        phase1_of_ue[staged.cb.ue]--;
        if (staged.err == ERR_NONE) begin
          buf_staged[staged.buffer] = 1;
          buf_staged_tag[staged.buffer] = int'(staged.cb.tag);
          buf_staged_cb[staged.buffer] = int'(staged.cb.cb);
        end
        void'(staged_q.pop_front());
        void'(staged_buf_q.pop_front());
        void'(staged_err_q.pop_front());
      end
      staged.valid <= 1'b0;
      if (staged_q.size() > 0) begin
        staged.valid <= 1'b1;
        staged.cb <= staged_q[0];
        staged.buffer <= staged_buf_q[0];
        staged.err <= staged_err_q[0];
      end
    end
  end
  assign staged.ctx = '0;

  // Reload cursor beside every dispatch, and the first load phases of UCI UEs
  always @(posedge clk) begin
    if (rst_n) begin
      bit expect_valid;
      int uci_ues;
      expect_valid = dispatch.valid && dispatch.cb.uci && dispatch.cb.reload;
      if (reload_cursor.valid !== expect_valid || (expect_valid && reload_cursor.buffer !== dispatch.buffer)) begin
        $display("FAIL: reload cursor valid %0d buffer %0d beside a dispatch valid %0d of tag %0d CB %0d, UCI %0d, reload %0d, buffer %0d",
                 reload_cursor.valid, reload_cursor.buffer, dispatch.valid, dispatch.cb.tag, dispatch.cb.cb, dispatch.cb.uci, dispatch.cb.reload,
                 dispatch.buffer);
        errors++;
      end
      if (dispatch.valid && dispatch.ready && expect_valid) begin
        int   tag;
        int   cb;
        tag = int'(dispatch.cb.tag);
        cb  = int'(dispatch.cb.cb);
        uci_refills_seen++;
        refill_count[tag][cb]++;
        if (refill_count[tag][cb] == 2) repeated_refills++;
        last_refill_tag = tag;
        last_refill_cb  = cb;
        if (!block_cursor_set[tag][cb] || reload_cursor.cursor !== block_cursor[tag][cb]) begin
          string owner;
          owner = "no block's";
          for (int t = 0; t < JOBS; t++)
          for (int k = 0; k < C_MAX; k++)
          if (block_cursor_set[t][k] && block_cursor[t][k] === reload_cursor.cursor) owner = $sformatf("tag %0d CB %0d's", t, k);
          $display("FAIL: the refill of tag %0d CB %0d carries %s start cursor (serial %0d, its own %0d)", tag, cb, owner,
                   reload_cursor.cursor[31:0], block_cursor_set[tag][cb] ? int'(block_cursor[tag][cb][31:0]) : -1);
          errors++;
        end else begin
          uci_refills_checked++;
        end
      end
      uci_ues = 0;
      for (int u = 0; u < UES; u++) begin
        bit uci_head;
        uci_head = open_tags[u].size() > 0 && jobs[open_tags[u][0]].uci;
        if (phase1_of_ue[u] > 0 && uci_head) begin
          uci_ues++;
          if (dut.head_ready[u]) uci_phase1_waits++;
        end
      end
      if (uci_ues > uci_phase1_ues_max) uci_phase1_ues_max = uci_ues;
      if (dut.u_dispatch.commit && dut.u_dispatch.commit_refill) refill_entry_seen[dut.u_dispatch.refill_pool] = 1;
    end
  end

  // Phase 2 stub: one code block at a time
  bit p2_busy;
  bit p2_refill;
  cb_t p2_cb;
  logic [BUF_W-1:0] p2_buffer;
  logic [GCTX_W-1:0] p2_ctx;
  int p2_due;
  bit loaded_pending;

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
        // Reports leave in the order of the first loads, at most one a cycle
        if (!p2_cb.reload) begin
          int due;
          due = cycle_count + report_min + $urandom_range(report_max - report_min);
          report_last_at = (due > report_last_at) ? due : report_last_at + 1;
          report_queue.push_back('{report_last_at, int'(p2_cb.tag), int'(p2_cb.cb), jobs[p2_cb.tag].sb_fail});
        end
        loaded.valid <= 1'b0;
        if (reported_at[p2_cb.tag] < 0) reported_at[p2_cb.tag] = cycle_count;
        ctx_loading[p2_ctx] = 0;
        if (loaded.err == ERR_NONE) core_load(p2_cb, int'(p2_ctx));
        else ctx_owner[p2_ctx] = -1;
        p2_busy = 0;
      end
      phase2.ready <= !p2_busy && ($urandom_range(99) < ready_pct);
      if (phase2.valid && phase2.ready) begin
        if (phase2.cb.reload) begin
          tjob_t j;
          j = jobs[phase2.cb.tag];
          if (refill_pending[phase2.cb.tag][phase2.cb.cb] != ((j.sb4 || report_failed[phase2.cb.tag][phase2.cb.cb]) && !j.combined)
              || phase2.cb.combined != j.combined) begin
            $display("FAIL: reload of tag %0d CB %0d, 4-bit %0d, combined %0d (record %0d), writes failed %0d, through phase 1 %0d", phase2.cb.tag,
                     phase2.cb.cb, j.sb4, j.combined, phase2.cb.combined, report_failed[phase2.cb.tag][phase2.cb.cb],
                     refill_pending[phase2.cb.tag][phase2.cb.cb]);
            errors++;
          end
          if (!refill_pending[phase2.cb.tag][phase2.cb.cb] && !report_in[phase2.cb.tag][phase2.cb.cb]) begin
            $display("FAIL: tag %0d CB %0d reloaded from its soft buffer before its writes had their responses", phase2.cb.tag, phase2.cb.cb);
            errors++;
          end
          if (j.sb4 && j.combined) sb4_pool_reloads++;
          if (refill_pending[phase2.cb.tag][phase2.cb.cb] && int'(phase2.cb.fill_end) != 1000 + int'(phase2.cb.cb)) begin
            $display("FAIL: phase 2 of the refill of tag %0d CB %0d lost the fill end", phase2.cb.tag, phase2.cb.cb);
            errors++;
          end
          if (int'(32'(counter) - jobs[phase2.cb.tag].deadline) > SCAN_SLACK) begin
            $display("FAIL: reload of tag %0d CB %0d %0d cycles after its deadline", phase2.cb.tag, phase2.cb.cb,
                     32'(counter) - jobs[phase2.cb.tag].deadline);
            errors++;
          end
          if (!evicted_pending[phase2.cb.tag][phase2.cb.cb]) begin
            $display("FAIL: reload of tag %0d CB %0d that was not evicted", phase2.cb.tag, phase2.cb.cb);
            errors++;
          end
          evicted_pending[phase2.cb.tag][phase2.cb.cb] = 0;
          reloads_seen++;
          reload_at[phase2.cb.tag][phase2.cb.cb] = cycle_count;
        end else if (int'(phase2.cb.fill_end) != 1000 + int'(phase2.cb.cb)) begin
          $display("FAIL: phase 2 of tag %0d CB %0d lost the fill end", phase2.cb.tag, phase2.cb.cb);
          errors++;
        end
        p2_refill = phase2.cb.reload && refill_pending[phase2.cb.tag][phase2.cb.cb];
        if (phase2.cb.reload) refill_pending[phase2.cb.tag][phase2.cb.cb] = 0;
        if (!phase2.cb.reload || p2_refill) buf_staged[phase2.buffer] = 0;
        if (ctx_owner[phase2.ctx] >= 0) begin
          $display("FAIL: phase 2 of UE %0d into context %0d, which UE %0d holds", phase2.cb.ue, phase2.ctx, ctx_owner[phase2.ctx]);
          errors++;
        end
        ctx_owner[phase2.ctx]   = int'(phase2.cb.ue);
        ctx_loading[phase2.ctx] = 1;
        phase2_slices.push_back(int'(phase2.ctx >> CTX_W));
        if (phase2.cb.reload) last_reload_slice = int'(phase2.ctx >> CTX_W);
        ctx_load_id[phase2.ctx]++;
        p2_busy = 1;
        p2_cb = phase2.cb;
        p2_buffer = phase2.buffer;
        p2_ctx = phase2.ctx;
        p2_due = cycle_count + p2_min + $urandom_range(p2_max - p2_min);
        phase2_starts[phase2.cb.ue]++;
      end
      if (p2_busy && !loaded.valid && (p2_due <= cycle_count || ((!p2_cb.reload || p2_refill) && ctl.abort_stage[p2_buffer]))) begin
        cb_t cb;
        // Phase 2 sets the combined and flush flags of the job
        cb = p2_cb;
        cb.combined = jobs[p2_cb.tag].combined;
        cb.flush_warn = jobs[p2_cb.tag].flush;
        loaded.valid <= 1'b1;
        loaded.cb <= cb;
        loaded.buffer <= p2_buffer;
        loaded.ctx <= p2_ctx;
        loaded.err <= ((!p2_cb.reload || p2_refill) && ctl.abort_stage[p2_buffer]) ? ERR_DEADLINE : ERR_NONE;
        p2_due = 1 << 30;
      end
    end
  end

  // Soft-buffer reports, always taken
  assign sbdone.ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      sbdone.valid <= 1'b0;
      report_queue.delete();
      report_last_at = 0;
    end else begin
      sbdone.valid <= 1'b0;
      if (report_queue.size() != 0 && report_queue[0].at <= cycle_count) begin
        sb_report_t report;
        report = report_queue.pop_front();
        sbdone.valid <= 1'b1;
        sbdone.tag <= TAG_W'(report.tag);
        sbdone.cb <= C_W'(report.cb);
        sbdone.err <= report.failed ? ERR_SB_WRITE : ERR_NONE;
        report_in[report.tag][report.cb] = 1;
        report_failed[report.tag][report.cb] = report.failed;
      end
    end
  end

  // Engine stub state
  int layer_cost_of_ue[UES];
  bit layer_decode = 0;
  int layer_wait[ENGINES];
  int layer_last[ENGINES];
  int layers_done[CTX_ALL];
  int layers_of_ue[UES];
  int cycles_of_ue[UES];
  int held_cycles_of_ue[UES];
  int double_charges;

  // Core stub: resident contexts decode for the job's time, stop on abort or evict
  bit core_busy[CTX_ALL];
  cb_t core_cb[CTX_ALL];
  int core_due[CTX_ALL];
  int core_stop_due[CTX_ALL];
  bit evict_hold = 0;

  task automatic core_load(cb_t cb, int k);
    if (core_busy[k]) begin
      $display("FAIL: context %0d loaded while busy", k);
      errors++;
    end
    core_busy[k] = 1;
    core_cb[k] = cb;
    core_due[k] = layer_decode ? 1 << 30 : cycle_count + jobs[cb.tag].decode;
    core_stop_due[k] = -1;
    layers_done[k] = 0;
  endtask

  // Each slice releases at most one of its own contexts a cycle, so two
  // releases can come in one cycle
  int double_releases;
  int release_slice_last[ENGINES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        ctl.release_valid[e] <= 1'b0;
        ctl.release_ctx[e] <= '0;
        ctl.release_evicted[e] <= 1'b0;
      end
      for (int k = 0; k < CTX_ALL; k++) core_busy[k] = 0;
    end else begin
      int released;
      released = 0;
      for (int k = 0; k < CTX_ALL; k++) begin
        if (core_busy[k] && (ctl.abort[k] || ctl.evict[k]) && core_stop_due[k] < 0)
          core_stop_due[k] = (evict_hold && !ctl.abort[k]) ? 1 << 30 : cycle_count + 1 + $urandom_range(core_stop_max);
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
            if (evicted && pinned(int'(core_cb[k].tag), int'(core_cb[k].cb))) begin
              $display("FAIL: tag %0d CB %0d evicted, a combined block whose soft-buffer writes %s", core_cb[k].tag, core_cb[k].cb,
                       report_in[core_cb[k].tag][core_cb[k].cb] ? "failed" : "had no report yet");
              errors++;
            end
            if (evicted) begin
              evicted_pending[core_cb[k].tag][core_cb[k].cb] = 1;
              evict_count[core_cb[k].tag][core_cb[k].cb]++;
              evicted_tag_last = int'(core_cb[k].tag);
              evicted_cb_last  = int'(core_cb[k].cb);
              evictions_seen++;
              last_evict_at = cycle_count;
              evicted_slice_last = e;
            end else begin
              take_result(int'(core_cb[k].tag), int'(core_cb[k].cb), "core");
              decodes_ended++;
            end
            core_busy[k] = 0;
            released++;
            release_slice_last[e] = cycle_count;
            break;
          end
        end
      end
      if (released > 1) double_releases++;
    end
  end
  always_comb for (int k = 0; k < CTX_ALL; k++) ctl.resident[k] = core_busy[k];

  // Engine stub, one per slice: one layer at a time for a resident context of
  // the slice that is not stopping, round-robin, and a held one only when no
  // other context of the slice can take the turn. A layer costs its UE's
  // circulants and takes one cycle for each. With layer_decode set, a code
  // block ends after its job's decode count of layers instead of cycles.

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
      int charged_ue[ENGINES];
      for (int e = 0; e < ENGINES; e++) begin
        int pick;
        bit any_free;
        charged_ue[e] = -1;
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
          ctl.layer_cost[e] <= LAYER_COST_W'(layer_cost_of_ue[core_cb[pick].ue]);
          charged_ue[e] = int'(core_cb[pick].ue);
          layer_last[e] = pick % CONTEXTS;
          layer_wait[e] = layer_cost_of_ue[core_cb[pick].ue] - 1;
          layers_done[pick]++;
          layers_of_ue[core_cb[pick].ue]++;
          cycles_of_ue[core_cb[pick].ue] += layer_cost_of_ue[core_cb[pick].ue];
          if (ctl.hold[pick]) held_cycles_of_ue[core_cb[pick].ue] += layer_cost_of_ue[core_cb[pick].ue];
          if (layer_decode && layers_done[pick] >= jobs[core_cb[pick].tag].decode) core_due[pick] = cycle_count;
        end
      end
      if (ENGINES > 1 && charged_ue[0] >= 0 && charged_ue[0] == charged_ue[ENGINES-1]) double_charges++;
    end
  end

  // Fail records
  always @(posedge clk) begin
    if (!rst_n) begin
      fail.ready <= 1'b0;
      fail_pushed_at.delete();
    end else begin
      int pushed_at;
      fail.ready <= ($urandom_range(99) < ready_pct);
      if (dut.u_fail.fail_push && dut.u_fail.fail_in_ready) fail_pushed_at.push_back(cycle_count);
      if (fail.valid && fail.ready) begin
        pushed_at = fail_pushed_at.pop_front();
        if (fail.result.pass || fail.result.error == ERR_NONE) begin
          $display("FAIL: fail record without an error for tag %0d CB %0d", fail.tag, fail.cb);
          errors++;
        end
        if (fail.result.error == ERR_DEADLINE) deadline_fails++;
        // Every record of a flushed job carries the flag, also one formed
        // before any load report of the job
        if (jobs[fail.tag].flush) begin
          if (fail.result.flush_warn !== 1'b1) begin
            $display("FAIL: fail record of tag %0d CB %0d, error %s, without the flush flag of its job", fail.tag, fail.cb,
                     fail.result.error.name());
            errors++;
          end
          if (reported_at[fail.tag] >= 0 && reported_at[fail.tag] <= pushed_at) begin
            if (fail.result.error == ERR_LLR_READ) flush_flagged_llr++;
            else if (fail.result.error == ERR_DEADLINE) flush_flagged_deadline++;
          end else begin
            flush_unknown++;
            if (fail.result.flush_warn !== 1'b1) flush_early_missing++;
          end
        end else if (fail.result.flush_warn !== 1'b0) begin
          $display("FAIL: fail record of tag %0d CB %0d carries a flush flag its job does not have", fail.tag, fail.cb);
          errors++;
        end
        fail_log.push_back('{int'(fail.tag), int'(fail.cb), fail.result.error});
        if (fail.result.error == ERR_DEADLINE && evicted_pending[fail.tag][fail.cb]) begin
          evicted_pending[fail.tag][fail.cb] = 0;
          pooled_deadline_records++;
        end
        // A refill that failed in phase 1 was evicted and ends here
        if (refill_pending[fail.tag][fail.cb]) begin
          refill_pending[fail.tag][fail.cb] = 0;
          evicted_pending[fail.tag][fail.cb] = 0;
        end
        take_result(int'(fail.tag), int'(fail.cb), "fail");
      end
    end
  end

  // Fail output refill
  // A record at the head of the fail queue whose job has its flush answer
  // must enter the output register in the cycle that register is free or
  // taken, so records of a deadline burst leave at one a cycle.
  logic fail_head_moves;
  always @(posedge clk) begin
    if (!rst_n) begin
      fail_head_moves <= 1'b0;
    end else begin
      if (fail_head_moves && !fail.valid) begin
        $display("FAIL: fail record at the queue head with its flush answer did not enter the free output register (cycle %0d)",
                 cycle_count);
        errors++;
      end
      if (fail.valid && fail.ready && dut.u_fail.fail_out_valid && dut.u_fail.job_known[dut.u_fail.fail_out.tag]) fail_refills++;
      fail_head_moves <= dut.u_fail.fail_out_valid && dut.u_fail.job_known[dut.u_fail.fail_out.tag] && (!fail.valid || fail.ready);
    end
  end

  // Completions, in order per UE, as the writer releases them
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_free.valid <= 1'b0;
    end else begin
      tag_free.valid <= 1'b0;
      for (int u = 0; u < UES; u++) begin
        if (open_tags[u].size() > 0 && results[open_tags[u][0]] == jobs[open_tags[u][0]].c && $urandom_range(3) == 0) begin
          int t;
          t = open_tags[u].pop_front();
          tag_free.valid <= 1'b1;
          tag_free.tag <= TAG_W'(t);
          tag_free.ue <= UE_W'(u);
          tag_busy[t] = 0;
          completed_order[u]++;
          break;
        end
      end
    end
  end

  // Waiting monitor. A UE that holds no context waits while it has a code
  // block staged or evicted and no context is free or reserved for it, or
  // while it has a code block ready for dispatch and no staging buffer and
  // every buffer holds a staged block of a UE that holds a context. Holdings
  // come from the ports, and the free, reserved and buffer states from the
  // scheduler. Once a wait is older than the eviction window, no other UE may
  // hold two. The window grows by the rest of one load phase of a UE holding
  // several. A UE out of credit kept from a free context by one in credit is
  // not counted as waiting here.
  int held[UES];
  int movable[UES];
  bit waiting[UES];
  int wait_start[UES];
  int wait_extra[UES];
  int extra_state[UES];
  int extra_ctx[UES];
  int extra_load[UES];
  int longest_wait;
  int invariant_fails;
  bit monitor_on = 1;

  function automatic bit job_expired(int tag);
    return int'(32'(counter) - jobs[tag].deadline) >= 0;
  endfunction

  function automatic bit ready_for_dispatch(int u);
    for (int i = 0; i < open_tags[u].size(); i++) begin
      int t;
      t = open_tags[u][i];
      if (accounted[t] < jobs[t].c) begin
        if (job_expired(t)) return 0;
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
      if (!job_expired(t)) begin
        for (int c = 0; c < jobs[t].c; c++) if (evicted_pending[t][c]) return 1;
      end
    end
    for (int b = 0; b < STAGE_BUFFERS; b++) if (buf_staged[b] && jobs[buf_staged_tag[b]].ue == u && !job_expired(buf_staged_tag[b])) return 1;
    return 0;
  endfunction

  function automatic bit context_free_to(int u);
    for (int k = 0; k < CTX_ALL; k++) begin
      if (dut.ctx_state_bits[k] == 2'd0) return 1;
      if (dut.ctx_state_bits[k] == 2'd1 && int'(dut.ctx_ue[k]) == u) return 1;
    end
    return 0;
  endfunction

  function automatic bit has_buffer(int u);
    for (int b = 0; b < STAGE_BUFFERS; b++) if (dut.buf_state_bits[b] != 3'd0 && int'(dut.buf_ue[b]) == u) return 1;
    return 0;
  endfunction

  function automatic bit buffers_stuck();
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      bit owner_holds;
      if (!buf_staged[b] || job_expired(buf_staged_tag[b])) return 0;
      owner_holds = 0;
      for (int k = 0; k < CTX_ALL; k++) if (dut.ctx_state_bits[k] != 2'd0 && int'(dut.ctx_ue[k]) == jobs[buf_staged_tag[b]].ue) owner_holds = 1;
      if (!owner_holds) return 0;
    end
    return 1;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) waiting[u] = 0;
    end else if (monitor_on) begin
      int most;
      int second;
      int most_ue;
      for (int u = 0; u < UES; u++) begin
        held[u] = 0;
        movable[u] = 0;
      end
      for (int k = 0; k < CTX_ALL; k++) begin
        if (ctx_owner[k] >= 0) begin
          held[ctx_owner[k]]++;
          if (!(core_busy[k] && pinned(int'(core_cb[k].tag), int'(core_cb[k].cb)))) movable[ctx_owner[k]]++;
        end
      end
      most = 0;
      second = 0;
      most_ue = -1;
      // A block that may not be evicted does not count towards two
      for (int u = 0; u < UES; u++) begin
        if (movable[u] > most) begin
          second = most;
          most = movable[u];
          most_ue = u;
        end else if (movable[u] > second) begin
          second = movable[u];
        end
      end
      for (int u = 0; u < UES; u++) begin
        bit now_waiting;
        bit other_multi;
        now_waiting = (held[u] == 0) && ((has_loadable(u) && !context_free_to(u)) || (ready_for_dispatch(u) && !has_buffer(u) && buffers_stuck()));
        if (!now_waiting) begin
          waiting[u] = 0;
          continue;
        end
        if (!waiting[u]) begin
          waiting[u] = 1;
          wait_start[u] = cycle_count;
          wait_extra[u] = 0;
          extra_state[u] = 0;
        end
        // Rest of one load phase of a context that a UE holding several is loading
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
        if (cycle_count - wait_start[u] > longest_wait) longest_wait = cycle_count - wait_start[u];
        other_multi = (most >= 2 && most_ue != u) || second >= 2;
        if (extra_state[u] != 1 && other_multi && cycle_count - wait_start[u] > EVICT_WINDOW + wait_extra[u]) begin
          $display("FAIL: UE %0d has waited %0d cycles (window %0d) while UE %0d holds %0d contexts", u, cycle_count - wait_start[u],
                   EVICT_WINDOW + wait_extra[u], most_ue, most);
          errors++;
          invariant_fails++;
          // One report per wait
          wait_start[u] = cycle_count;
        end
      end
    end
  end

  // Dispatch picks whose commit checks failed, and the commits, from the
  // scheduler's own dispatch signals
  typedef struct {
    int at;
    int ue;
    int tag;
    int cb;
    string cause;
  } drop_t;
  drop_t drop_log[$];
  int commits_seen;

  always @(negedge clk) begin
    if (!rst_n) begin
      drop_log.delete();
    end else if (dut.u_dispatch.commit) begin
      commits_seen++;
    end else if (dut.u_dispatch.commit_try) begin
      drop_t drop;
      drop.at = cycle_count;
      drop.ue = int'(dut.commit_ue);
      drop.tag = int'(dut.commit_tag);
      drop.cb = int'(dut.commit_cb);
      if (dut.u_dispatch.hold_q) drop.cause = "a pool entry or an eviction of the UE";
      else if (dut.u_dispatch.refill_found_q) drop.cause = "the refill entry";
      else if (!dut.u_dispatch.ready_q) drop.cause = "a head no longer ready";
      else if (dut.u_dispatch.scan_q && dut.head_expire_q) drop.cause = "the scan expiring the head";
      else drop.cause = "the staging buffers";
      drop_log.push_back(drop);
    end
  end

  function automatic int first_drop_of(int ue, int since);
    foreach (drop_log[i]) if (drop_log[i].ue == ue && drop_log[i].at >= since) return i;
    return -1;
  endfunction

  // Order per UE and same-process serialization
  task automatic check_order(cb_t cb);
    int u;
    int order;
    u = int'(cb.ue);
    order = jobs[cb.tag].order;
    if (order < last_order[u] || (order == last_order[u] && int'(cb.cb) <= last_cb[u])) begin
      $display("FAIL: UE %0d dispatched job %0d CB %0d after job %0d CB %0d", u, order, cb.cb, last_order[u], last_cb[u]);
      errors++;
    end
    last_order[u] = order;
    last_cb[u] = int'(cb.cb);
    if (first_dispatch_at[cb.tag] < 0) begin
      first_dispatch_at[cb.tag] = cycle_count;
      for (int i = 0; i < open_tags[u].size(); i++) begin
        int t;
        t = open_tags[u][i];
        if (t != int'(cb.tag) && jobs[t].order < order && jobs[t].harq == jobs[cb.tag].harq) begin
          $display("FAIL: UE %0d job %0d started while job %0d of HARQ process %0d holds its tag", u, order, jobs[t].order, jobs[t].harq);
          errors++;
        end
      end
    end
  endtask

  // Setup
  task automatic do_reset();
    rst_n = 1'b0;
    job.valid = 1'b0;
    for (int t = 0; t < JOBS; t++) begin
      tag_busy[t]  = 0;
      looked_up[t] = 0;
    end
    for (int u = 0; u < UES; u++) begin
      weight[u] = 1;
      arrival_count[u] = 0;
      last_order[u] = -1;
      last_cb[u] = -1;
      completed_order[u] = 0;
      open_tags[u].delete();
      dispatches[u] = 0;
      phase2_starts[u] = 0;
      layer_cost_of_ue[u] = 4;
      layers_of_ue[u] = 0;
      cycles_of_ue[u] = 0;
      held_cycles_of_ue[u] = 0;
    end
    layer_decode = 0;
    llr_err_tag = -1;
    llr_err_cb = -1;
    phase2_slices.delete();
    fail_log.delete();
    last_reload_slice = -1;
    evicted_slice_last = -1;
    double_releases = 0;
    double_charges = 0;
    evictions_seen = 0;
    sb_fail_refills = 0;
    sb_fail_held = 0;
    deadline_fails = 0;
    pooled_deadline_records = 0;
    reloads_seen   = 0;
    decodes_ended  = 0;
    longest_wait   = 0;
    uci_refills_seen = 0;
    uci_refills_checked = 0;
    repeated_refills = 0;
    uci_phase1_ues_max = 0;
    uci_phase1_waits = 0;
    for (int r = 0; r < CTX_ALL; r++) refill_entry_seen[r] = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_done(string name, int limit = 200000);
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
      for (int t = 0; t < JOBS; t++) if (tag_busy[t]) $display("  tag %0d UE %0d: %0d of %0d results", t, jobs[t].ue, results[t], jobs[t].c);
      errors++;
    end
  endtask

  // Test 1: several UEs, several jobs, shared HARQ processes
  task automatic test_streams(int ues, int jobs_per_ue);
    int tag;
    do_reset();
    for (int n = 0; n < jobs_per_ue; n++) begin
      for (int u = 0; u < ues; u++) begin
        int ue;
        ue = (u * 5) % UES;
        if (open_tags[ue].size() < TAGS_PER_UE) send(ue, 1 + $urandom_range(5), $urandom_range(2), 400000, 20 + $urandom_range(200), tag);
      end
      repeat ($urandom_range(50)) @(posedge clk);
    end
    wait_done("streams");
    $display("streams: %0d UEs, %0d evictions, %0d reloads", ues, evictions_seen, reloads_seen);
  endtask

  // Test 2: UE A holds every context of every slice and a staging buffer
  // when B posts work. The eviction and, while A still holds two or more, the start of B's
  // load both fall inside the eviction window of B's wait.
  task automatic test_eviction();
    int tag_a;
    int tag_b;
    int posted_at;
    int window;
    do_reset();
    p1_min = 40;
    p1_max = 60;
    p2_min = 40;
    p2_max = 60;
    send(1, (CTX_ALL + 2 > 8) ? CTX_ALL + 2 : 8, 0, 400000, 20000, tag_a);
    while (!(phase2_starts[1] >= CTX_ALL && dispatches[1] >= CTX_ALL + 1)) @(posedge clk);
    repeat (20) @(posedge clk);
    send(2, 1, 0, 400000, 100, tag_b);
    posted_at = cycle_count;
    while ((evictions_seen == 0 || phase2_starts[2] == 0) && cycle_count - posted_at < 5000) @(posedge clk);
    window = EVICT_WINDOW + wait_extra[2];
    if (evictions_seen == 0 || last_evict_at - posted_at > window) begin
      $display("FAIL: eviction: %0d evictions, the first %0d cycles into the wait, window %0d", evictions_seen, last_evict_at - posted_at, window);
      errors++;
    end
    if (phase2_starts[2] == 0 || (CTX_ALL > 2 && cycle_count - posted_at > window)) begin
      $display("FAIL: eviction: UE 2 started its load %0d cycles into the wait, window %0d", cycle_count - posted_at, window);
      errors++;
    end
    $display("eviction: evicted after %0d cycles, UE 2 loading after %0d, window %0d", last_evict_at - posted_at, cycle_count - posted_at, window);
    // Shorten A's decodes so the test ends
    jobs[tag_a].decode = 200;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
    wait_done("eviction");
    if (reloads_seen != evictions_seen) begin
      $display("FAIL: eviction: %0d evictions but %0d reloads", evictions_seen, reloads_seen);
      errors++;
    end
    if (longest_wait == 0) begin
      $display("FAIL: eviction: the waiting monitor saw no wait");
      errors++;
    end
    p1_min = 5;
    p1_max = 30;
    p2_min = 5;
    p2_max = 30;
  endtask

  // Test 2b: slow first load phases. UE 2 spends most of a window in phase 1
  // with a context free, which is no wait, and UE 1, which already decodes,
  // gets a second code block staged meanwhile. That block must not take a
  // second context before UE 2 holds one, and nothing is evicted.
  task automatic test_slow_load();
    int tag_a;
    int tag_b;
    int posted_at;
    int most_held;
    bit staged_seen;
    do_reset();
    p1_min = 2 * EVICT_WINDOW;
    p1_max = 2 * EVICT_WINDOW;
    p2_min = 20;
    p2_max = 40;
    send(1, 3, 0, 400000, 20000, tag_a);
    // UE 1 decodes its first code block and has its second in phase 1
    while (!(phase2_starts[1] >= 1 && dispatches[1] >= 2 && !p2_busy)) @(posedge clk);
    send(2, 3, 1, 400000, 100, tag_b);
    posted_at = cycle_count;
    most_held = 0;
    staged_seen = 0;
    while (phase2_starts[2] == 0 && cycle_count - posted_at < 4 * EVICT_WINDOW) begin
      int count;
      @(negedge clk);
      count = 0;
      for (int k = 0; k < CTX_ALL; k++) if (ctx_owner[k] == 1) count++;
      if (count > most_held) most_held = count;
      for (int b = 0; b < STAGE_BUFFERS; b++) if (buf_staged[b] && buf_staged_tag[b] == tag_a) staged_seen = 1;
    end
    $display("slow load: UE 2 loading after %0d cycles, UE 1 held up to %0d contexts, longest wait %0d, %0d evictions", cycle_count - posted_at,
             most_held, longest_wait, evictions_seen);
    if (phase2_starts[2] == 0 || !staged_seen) begin
      $display("FAIL: slow load: the case did not come about (UE 2 loading %0d, UE 1 staged %0d)", phase2_starts[2], staged_seen);
      errors++;
    end
    if (most_held > 1 || evictions_seen != 0) begin
      $display("FAIL: slow load: UE 1 took %0d contexts before UE 2 held one, %0d evictions", most_held, evictions_seen);
      errors++;
    end
    jobs[tag_a].decode = 200;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
    p1_min = 5;
    p1_max = 30;
    wait_done("slow load");
    p2_min = 5;
    p2_max = 30;
  endtask

  // Test 2c: UE 1 already holds two contexts and has its third code block in
  // a slow phase 1, UE 2 (and UE 4 with a third buffer) have the other
  // staging buffers, also in a slow phase 1, and UE 3 posts a job. UE 3 has
  // no buffer for longer than the window, but no buffer is stuck and an
  // eviction would give it nothing, so it does not wait and UE 1 keeps both
  // contexts. With two contexts UE 1 holds them all, so the staged blocks of
  // the others wait and evict, and only the monitor judges the case.
  task automatic test_held_before_wait();
    int tag_a;
    int tag_b;
    int tag_c;
    int posted_at;
    do_reset();
    p1_min = 20;
    p1_max = 30;
    p2_min = 20;
    p2_max = 30;
    send(1, 3, 0, 400000, 20000, tag_a);
    while (dispatches[1] < 2) @(posedge clk);
    p1_min = 3 * EVICT_WINDOW;
    p1_max = 3 * EVICT_WINDOW;
    while (phase2_starts[1] < 2 || p2_busy || dispatches[1] < 3) @(posedge clk);
    send(2, 1, 0, 400000, 100, tag_b);
    while (dispatches[2] == 0) @(posedge clk);
    for (int b = 2; b < STAGE_BUFFERS; b++) begin
      int tag_fill;
      send(2 + b, 1, 0, 400000, 100, tag_fill);
      while (dispatches[2+b] == 0) @(posedge clk);
    end
    send(3, 1, 0, 400000, 100, tag_c);
    posted_at = cycle_count;
    while (phase2_starts[3] == 0 && cycle_count - posted_at < 8 * EVICT_WINDOW) @(posedge clk);
    $display("held before wait: UE 3 loading after %0d cycles, longest wait %0d, %0d evictions", cycle_count - posted_at, longest_wait,
             evictions_seen);
    if (phase2_starts[3] == 0 || cycle_count - posted_at < EVICT_WINDOW) begin
      $display("FAIL: held before wait: the case did not come about (UE 3 loading %0d after %0d cycles)", phase2_starts[3],
               cycle_count - posted_at);
      errors++;
    end
    if (CTX_ALL >= 4 && (longest_wait != 0 || evictions_seen != 0)) begin
      $display("FAIL: held before wait: UE 3 counted as waiting (longest wait %0d, %0d evictions)", longest_wait, evictions_seen);
      errors++;
    end
    jobs[tag_a].decode = 200;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
    p1_min = 5;
    p1_max = 30;
    wait_done("held before wait");
    p2_min = 5;
    p2_max = 30;
  endtask

  // Test 2d: every staging buffer holds a staged code block of a UE that
  // holds a context when UE 3 starts to wait with only a code block ready.
  // The holders are UE 1, UE 2 and, with a third buffer, UE 4. With four
  // contexts or more, UE 3 first decodes a block until it is out of credit,
  // the holders take every context, and UE 3 then posts a job. The eviction
  // for its wait frees a context, and one of the staged blocks must take it
  // so that UE 3 gets a buffer: UE 3 loads within a first and a second load
  // phase and two evictions, not after a whole decode. With two contexts the
  // holders hold both when UE 3 posts, so it cannot load before a decode
  // ends, but it must load at the second end at the latest and no context
  // may stay idle.
  task automatic test_stuck_buffers();
    int holder[STAGE_BUFFERS];
    int tag_h[STAGE_BUFFERS];
    int tag_w;
    int tag_next;
    int start;
    int ends_before;
    int waited;
    int idle;
    int limit;
    int held_sum;
    bit ready;
    bit credit_ok;
    do_reset();
    for (int i = 0; i < STAGE_BUFFERS; i++) holder[i] = (i < 2) ? i + 1 : i + 2;
    if (CTX_ALL >= 4) begin
      for (int i = 0; i < STAGE_BUFFERS; i++) weight[holder[i]] = 255;
      weight[3] = 1;
      for (int i = 0; i < STAGE_BUFFERS; i++) send(holder[i], 8, 0, 400000, 40000, tag_h[i]);
      send(3, 1, 0, 400000, 5000, tag_w);
    end else begin
      for (int i = 0; i < STAGE_BUFFERS; i++) send(holder[i], 8, 0, 400000, 3000 + 1500 * i, tag_h[i]);
    end

    // Every context decoding and every buffer staged by a holder
    if (CTX_ALL >= 4) while (results[tag_w] == 0) @(negedge clk);
    start = cycle_count;
    do begin
      @(negedge clk);
      ready = 1;
      for (int b = 0; b < STAGE_BUFFERS; b++) if (!buf_staged[b] || jobs[buf_staged_tag[b]].ue == 3) ready = 0;
      for (int k = 0; k < CTX_ALL; k++) if (ctx_owner[k] < 0 || ctx_loading[k]) ready = 0;
    end while (!ready && cycle_count - start < 20000);
    if (!ready) begin
      $display("FAIL: stuck buffers: the contexts and buffers never filled");
      errors++;
    end

    if (CTX_ALL >= 4) begin
      for (int u = 0; u < UES; u++) held[u] = 0;
      for (int k = 0; k < CTX_ALL; k++) if (ctx_owner[k] >= 0) held[ctx_owner[k]]++;
      held_sum = 0;
      credit_ok = !dut.in_credit[3];
      for (int i = 0; i < STAGE_BUFFERS; i++) begin
        held_sum += held[holder[i]];
        if (!dut.in_credit[holder[i]]) credit_ok = 0;
      end
      if (held_sum != CTX_ALL || !credit_ok) begin
        $display("FAIL: stuck buffers: the case did not come about (holders hold %0d of %0d contexts, UE 3 in credit %0d)", held_sum,
                 CTX_ALL, dut.in_credit[3]);
        errors++;
      end
    end
    send(3, 1, 1, 400000, 200, tag_next);

    // Wait of UE 3 and context-cycles left idle meanwhile
    start = cycle_count;
    ends_before = decodes_ended;
    idle = 0;
    while (phase2_starts[3] < ((CTX_ALL >= 4) ? 2 : 1) && cycle_count - start < 40000) begin
      @(negedge clk);
      for (int k = 0; k < CTX_ALL; k++) if (ctx_owner[k] < 0) idle++;
    end
    waited = cycle_count - start;
    $display("stuck buffers: UE 3 loading after %0d cycles and %0d decode ends, %0d idle context-cycles, %0d evictions", waited,
             decodes_ended - ends_before, idle, evictions_seen);
    limit = 200 + p1_max + p2_max + 2 * core_stop_max;
    if (CTX_ALL >= 4 && (waited > limit || idle > limit)) begin
      $display("FAIL: stuck buffers: UE 3 waited %0d cycles with %0d idle context-cycles, limit %0d", waited, idle, limit);
      errors++;
    end
    if (CTX_ALL < 4 && (decodes_ended - ends_before > 2 || idle > limit)) begin
      $display("FAIL: stuck buffers: UE 3 loaded after %0d decode ends with %0d idle context-cycles, limits 2 and %0d",
               decodes_ended - ends_before, idle, limit);
      errors++;
    end

    // Shorten the long decodes so the test ends
    for (int i = 0; i < STAGE_BUFFERS; i++) jobs[tag_h[i]].decode = 200;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
    wait_done("stuck buffers");
  endtask

  // Test 3: a deadline at each stage of a code block
  task automatic test_deadlines();
    int tag;
    // Not yet dispatched: a long job behind a busy engine
    do_reset();
    send(3, 20, 0, 600, 400, tag);
    wait_done("deadline before dispatch");
    if (deadline_fails == 0) begin
      $display("FAIL: deadline before dispatch: no deadline records");
      errors++;
    end
    // In phase 1
    do_reset();
    p1_min = 3000;
    p1_max = 3000;
    send(3, 2, 1, 500, 100, tag);
    wait_done("deadline in phase 1");
    if (deadline_fails != 2) begin
      $display("FAIL: deadline in phase 1: %0d deadline records for 2 CBs", deadline_fails);
      errors++;
    end
    p1_min = 5;
    p1_max = 30;
    // In phase 2
    do_reset();
    p2_min = 3000;
    p2_max = 3000;
    send(3, 1, 1, 500, 100, tag);
    wait_done("deadline in phase 2");
    if (deadline_fails != 1) begin
      $display("FAIL: deadline in phase 2: %0d deadline records", deadline_fails);
      errors++;
    end
    p2_min = 5;
    p2_max = 30;
    // Resident: the core stops the code block
    do_reset();
    send(3, 1, 1, 800, 100000, tag);
    wait_done("deadline while resident", 5000);
    // Deadline while a job waits behind the same HARQ process
    do_reset();
    begin
      int first;
      send(4, 2, 5, 400000, 3000, first);
      send(4, 2, 5, 1000, 100, tag);
      wait_done("deadline behind its process");
    end
  endtask

  // Test 4: engine share by weight. Four UEs keep jobs queued for the whole
  // run, and each code block ends after a fixed number of layers. The model
  // of the rule gives every backlogged UE w / W of the engine cycles, with
  // weight 0 counting as 1, and the specification allows 20% either way.
  bit keep_sending;
  semaphore send_lock = new(1);

  task automatic feed(int ue, int decode);
    int tag;
    while (keep_sending) begin
      if (open_tags[ue].size() < TAGS_PER_UE) begin
        send_lock.get(1);
        send(ue, 8, arrival_count[ue] % 8, 400000, decode, tag);
        send_lock.put(1);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  function automatic int model_weight(int ue);
    return (weight[ue] == 0) ? 1 : weight[ue];
  endfunction

  task automatic check_shares(string name, int decode[4], int weights[4], int costs[4], int quanta);
    int window;
    int base[4];
    int base_held[4];
    int got[4];
    int total;
    int weight_sum;
    window = quanta * QUANTUM;
    do_reset();
    for (int u = 0; u < 4; u++) weight[u] = weights[u];
    for (int u = 0; u < 4; u++) layer_cost_of_ue[u] = costs[u];
    layer_decode = 1;
    keep_sending = 1;
    for (int u = 0; u < 4; u++) begin
      automatic int ue = u;
      automatic int layers = decode[u];
      fork
        feed(ue, layers);
      join_none
    end
    // Settle first, then count a window of engine cycles while every UE is backlogged
    while (cycles_of_ue[0] + cycles_of_ue[1] + cycles_of_ue[2] + cycles_of_ue[3] < window / 4) @(posedge clk);
    for (int u = 0; u < 4; u++) begin
      base[u] = cycles_of_ue[u];
      base_held[u] = held_cycles_of_ue[u];
    end
    total = 0;
    while (total < window) begin
      @(posedge clk);
      total = 0;
      for (int u = 0; u < 4; u++) total += cycles_of_ue[u] - base[u];
    end
    weight_sum = 0;
    for (int u = 0; u < 4; u++) weight_sum += model_weight(u);
    for (int u = 0; u < 4; u++) begin
      real share;
      real target;
      got[u] = cycles_of_ue[u] - base[u];
      share = real'(got[u]) / real'(total);
      target = real'(model_weight(u)) / real'(weight_sum);
      $display("%s: UE %0d weight %0d cost %0d got %0d of %0d engine cycles (%0d while held), %.1f%% against %.1f%%", name, u, weight[u],
               costs[u], got[u], total, held_cycles_of_ue[u] - base_held[u], 100.0 * share, 100.0 * target);
      if (share < 0.8 * target || share > 1.2 * target) begin
        $display("FAIL: %s: UE %0d has %.1f%% of the engine cycles, outside 20%% of its share %.1f%%", name, u, 100.0 * share,
                 100.0 * target);
        errors++;
      end
    end
    keep_sending = 0;
    wait fork;
    wait_done(name);
  endtask

  // The code blocks are long enough for the engine, not the load stubs, to
  // set the pace, so every UE in credit has a context ready to decode
  task automatic test_weights();
    // Weights 1 to 4 and code blocks of the same length
    check_shares("weights", '{24, 24, 24, 24}, '{1, 2, 3, 4}, '{4, 4, 4, 4}, 190);
    // Weight 0 counts as 1, and one UE decodes eight times as long, as at the
    // iteration cap: it still gets no more than its quarter
    check_shares("cap beside short blocks", '{12, 12, 12, 96}, '{0, 1, 1, 1}, '{4, 4, 4, 4}, 190);
    // Layers of 7 circulants beside a UE at the cap with layers of 16, as
    // rate 1/3 beside rate 0.9 in BG1. Counted in layers, the last UE would
    // take 43% of the engine.
    check_shares("circulants", '{12, 12, 12, 96}, '{1, 1, 1, 1}, '{7, 7, 7, 16}, 160);
    // Short code blocks, so the load stubs set the pace and the engine has
    // turns to spare: the weights now act through the dispatch order
    check_shares("weights, load-bound", '{6, 6, 6, 6}, '{1, 2, 3, 4}, '{4, 4, 4, 4}, 125);
  endtask

  // Test 4c: a weight written while the UE is backlogged takes effect at once.
  // UE 0 starts at weight 255, far ahead of the others, and drops to 1; the
  // share checker holds its counter inside the new range, and from then on the
  // four UEs share the layers equally.
  task automatic test_weight_change();
    int base[4];
    int total;
    do_reset();
    weight[0] = 255;
    layer_decode = 1;
    keep_sending = 1;
    for (int u = 0; u < 4; u++) begin
      automatic int ue = u;
      fork
        feed(ue, 24);
      join_none
    end
    while (layers_of_ue[0] < 600) @(posedge clk);
    @(negedge clk);
    weight[0] = 1;
    // One refill of weight 255 at most can still be spent after the write
    while (layers_of_ue[1] + layers_of_ue[2] + layers_of_ue[3] < 75 * QUANTUM / 8) @(posedge clk);
    for (int u = 0; u < 4; u++) base[u] = layers_of_ue[u];
    total = 0;
    while (total < 125 * QUANTUM / 4) begin
      @(posedge clk);
      total = 0;
      for (int u = 0; u < 4; u++) total += layers_of_ue[u] - base[u];
    end
    for (int u = 0; u < 4; u++) begin
      real share;
      share = real'(layers_of_ue[u] - base[u]) / real'(total);
      $display("weight change: UE %0d has %.1f%% of the layers after the write", u, 100.0 * share);
      if (share < 0.8 * 0.25 || share > 1.2 * 0.25) begin
        $display("FAIL: weight change: UE %0d has %.1f%% of the layers, outside 20%% of 25%%", u, 100.0 * share);
        errors++;
      end
    end
    keep_sending = 0;
    wait fork;
    wait_done("weight change");
  endtask

  // Test 4d: a code block evicted to the reload pool whose deadline passes
  // there gets its deadline record without a reload
  task automatic test_deadline_pooled();
    int tag_a;
    int tag_b;
    int reloads_before;
    do_reset();
    send(1, CTX_ALL + 1, 0, 1500, 20000, tag_a);
    while (!(phase2_starts[1] >= CTX_ALL && dispatches[1] >= CTX_ALL + 1)) @(posedge clk);
    repeat (20) @(posedge clk);
    send(2, 1, 0, 400000, 20000, tag_b);
    while (evictions_seen == 0 && cycle_count < 1 << 30) @(posedge clk);
    reloads_before = reloads_seen;
    while (results[tag_a] < CTX_ALL + 1) @(posedge clk);
    $display("deadline pooled: %0d evictions, %0d reloads, %0d deadline records of pooled code blocks", evictions_seen, reloads_seen,
             pooled_deadline_records);
    if (pooled_deadline_records == 0) begin
      $display("FAIL: deadline pooled: no pooled code block got its deadline record, so the case tests nothing");
      errors++;
    end
    jobs[tag_b].decode = 100;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 100) core_due[k] = cycle_count + 100;
    wait_done("deadline pooled");
  endtask

  // Test 4e: an evicted code block holds its UE back. UE 1 holds every context
  // and has a second job ready but no staging buffer: UE 2 waits with a staged
  // block and the other buffers hold blocks in a long phase 1. The core stub
  // holds the eviction for UE 2 and releases it at nine offsets around the
  // cycle in which one of those blocks ends in a read error and frees its
  // buffer. UE 1 must not be dispatched in the 100 cycles after the release,
  // while its evicted block is in the pool. We judge only the runs in which the
  // buffer frees no earlier than the release, because otherwise UE 1 may have
  // been committed before its eviction.
  function automatic int contexts_busy();
    int count;
    count = 0;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k]) count++;
    return count;
  endfunction

  // Contexts that a UE holds in any state, reservations included
  function automatic int held_contexts(int ue);
    int count;
    count = 0;
    for (int k = 0; k < CTX_ALL; k++) if (dut.ctx_state_bits[k] != 2'd0 && int'(dut.ctx_ue[k]) == ue) count++;
    return count;
  endfunction

  task automatic test_reload_hold();
    int tag_a;
    int tag_b;
    int tag_wait;
    int tag;
    int near_runs;
    int judged_runs;
    near_runs = 0;
    judged_runs = 0;
    for (int offset = -4; offset <= 4; offset++) begin
      int blockers[$];
      int victim;
      int error_buf;
      int released_at;
      int freed_at;
      int early_at;
      string first_load;
      blockers.delete();
      do_reset();
      ready_pct = 100;
      send(1, CTX_ALL, 0, 400000, 20000, tag_a);
      while (contexts_busy() < CTX_ALL && cycle_count < WATCHDOG) @(negedge clk);
      evict_hold = 1;
      send(2, 1, 0, 400000, 100, tag_wait);
      victim = -1;
      while (victim < 0 && cycle_count < WATCHDOG) begin
        @(negedge clk);
        for (int k = 0; k < CTX_ALL; k++) if (ctl.evict[k] && core_busy[k]) victim = k;
      end

      // Blockers in the other buffers, then UE 1's second job
      p1_min = 5000;
      p1_max = 5000;
      for (int b = 0; b < STAGE_BUFFERS - 1; b++) begin
        send(3 + b, 1, 0, 400000, 100, tag);
        blockers.push_back(tag);
        while (dispatches[3 + b] == 0 && cycle_count < WATCHDOG) @(negedge clk);
      end
      send(1, 2, 1, 400000, 100, tag_b);
      repeat (30) @(negedge clk);
      error_buf = -1;
      for (int b = 0; b < STAGE_BUFFERS; b++) if (p1[b].busy && int'(p1[b].cb.tag) == blockers[0]) error_buf = b;
      if (error_buf < 0 || has_buffer(1) || dispatches[1] != CTX_ALL) begin
        $display("FAIL: reload hold: offset %0d, the first blocker is not in phase 1 or UE 1 has a buffer", offset);
        errors++;
        error_buf = 0;
      end

      // Free a buffer and release the eviction close together
      llr_err_tag = blockers[0];
      llr_err_cb = 0;
      p1[error_buf].due = cycle_count + 10;
      core_stop_due[victim] = cycle_count + 10 + offset;
      released_at = -1;
      freed_at = -1;
      early_at = -1;
      while ((released_at < 0 || cycle_count < released_at + 100) && cycle_count < WATCHDOG) begin
        @(negedge clk);
        for (int e = 0; e < ENGINES; e++) if (released_at < 0 && ctl.release_valid[e] && ctl.release_evicted[e]) released_at = cycle_count;
        for (int b = 0; b < STAGE_BUFFERS; b++) if (freed_at < 0 && dut.buf_state_bits[b] == 3'd0) freed_at = cycle_count;
        if (released_at >= 0 && early_at < 0 && dispatch.valid && dispatch.ready && int'(dispatch.cb.ue) == 1 && !dispatch.cb.reload)
          early_at = cycle_count;
      end
      $display("reload hold: offset %0d, released at %0d, buffer free at %0d, UE 1 dispatched at %0d", offset, released_at, freed_at, early_at);
      if (freed_at >= released_at) begin
        judged_runs++;
        if (freed_at <= released_at + 1) near_runs++;
        if (early_at >= 0) begin
          $display("FAIL: reload hold: UE 1 was dispatched %0d cycles after its eviction, with the evicted block in the pool",
                   early_at - released_at);
          errors++;
        end
      end

      // Let everything finish. The evicted block must take a context before
      // UE 1's new code blocks, in every run.
      evict_hold = 0;
      p1_min = 5;
      p1_max = 30;
      for (int b = 0; b < STAGE_BUFFERS; b++) if (p1[b].busy && p1[b].due > cycle_count + 30) p1[b].due = cycle_count + 30;
      jobs[tag_a].decode = 200;
      for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
      first_load = "";
      while (first_load == "" && cycle_count < WATCHDOG) begin
        @(negedge clk);
        if (phase2.valid && phase2.ready && int'(phase2.cb.tag) == tag_a && phase2.cb.reload) first_load = "the evicted block";
        else if (phase2.valid && phase2.ready && int'(phase2.cb.tag) == tag_b) first_load = "a new code block";
      end
      if (first_load != "the evicted block") begin
        $display("FAIL: reload hold: offset %0d, %s of UE 1 took a context first", offset, first_load);
        errors++;
      end
      wait_done("reload hold");
    end
    $display("reload hold: %0d runs judged, %0d with the buffer freed in the cycle of the release or the next", judged_runs, near_runs);
    if (near_runs == 0) begin
      $display("FAIL: reload hold: no run freed the buffer next to the release, so the case tests nothing");
      errors++;
    end
    ready_pct = 80;
    llr_err_tag = -1;
    llr_err_cb = -1;
  endtask

  // Test 4f: the evicted 4-bit block of new data is the last code block of
  // its UE, so only the refill can get the UE dispatched again. It must go
  // through phase 1 and end without a deadline record.
  task automatic test_refill_last();
    int tag_a;
    int tag_b;
    int refills_before;
    do_reset();
    send(1, CTX_ALL, 0, 400000, 20000, tag_a);
    while (contexts_busy() < CTX_ALL && cycle_count < WATCHDOG) @(negedge clk);
    send(2, 1, 0, 400000, 100, tag_b);
    refills_before = refills_seen;
    while (evictions_seen == 0 && cycle_count < WATCHDOG) @(negedge clk);
    jobs[tag_a].decode = 200;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
    wait_done("refill last", 20000);
    $display("refill last: %0d evictions, %0d refills, %0d fail records", evictions_seen, refills_seen - refills_before, fail_log.size());
    if (evictions_seen == 0 || refills_seen - refills_before != evictions_seen || fail_log.size() != 0) begin
      $display("FAIL: refill last: every evicted block must come back through phase 1 and decode");
      errors++;
    end
  endtask

  // Test 4g: a dispatch commit dropped because an eviction of its UE reached
  // the scheduler after the pick. The stimulus is that of test 4e: UE 1 holds
  // every context and has a second job ready, and the core stub releases the
  // held eviction at offsets around the cycle that frees a staging buffer,
  // until a commit of UE 1 is dropped. The dropped code block must then be
  // dispatched once, with its own record, after the evicted block has taken
  // a context again.
  task automatic test_dropped_commit();
    int tag_a;
    int tag_b;
    int tag_wait;
    int tag;
    int runs;
    bit dropped;
    dropped = 0;
    runs = 0;
    for (int offset = -4; offset <= 4 && !dropped; offset++) begin
      int blockers[$];
      int victim;
      int victim_cb;
      int error_buf;
      int start;
      int found;
      drop_t drop;
      runs++;
      blockers.delete();
      do_reset();
      ready_pct = 100;
      send(1, CTX_ALL, 0, 400000, 20000, tag_a);
      while (contexts_busy() < CTX_ALL && cycle_count < WATCHDOG) @(negedge clk);
      evict_hold = 1;
      send(2, 1, 0, 400000, 100, tag_wait);
      victim = -1;
      while (victim < 0 && cycle_count < WATCHDOG) begin
        @(negedge clk);
        for (int k = 0; k < CTX_ALL; k++) if (ctl.evict[k] && core_busy[k]) victim = k;
      end
      victim_cb = int'(core_cb[victim].cb);

      // Blockers in the other buffers, then UE 1's second job
      p1_min = 5000;
      p1_max = 5000;
      for (int b = 0; b < STAGE_BUFFERS - 1; b++) begin
        send(3 + b, 1, 0, 400000, 100, tag);
        blockers.push_back(tag);
        while (dispatches[3 + b] == 0 && cycle_count < WATCHDOG) @(negedge clk);
      end
      send(1, 2, 1, 400000, 100, tag_b);
      repeat (30) @(negedge clk);
      error_buf = -1;
      for (int b = 0; b < STAGE_BUFFERS; b++) if (p1[b].busy && int'(p1[b].cb.tag) == blockers[0]) error_buf = b;
      if (error_buf < 0 || has_buffer(1)) begin
        $display("FAIL: dropped commit: offset %0d, the first blocker is not in phase 1 or UE 1 has a buffer", offset);
        errors++;
        error_buf = 0;
      end

      // Free a buffer and release the eviction close together
      start = cycle_count;
      llr_err_tag = blockers[0];
      llr_err_cb = 0;
      p1[error_buf].due = cycle_count + 10;
      core_stop_due[victim] = cycle_count + 10 + offset;
      repeat (40) @(negedge clk);
      found = first_drop_of(1, start);
      if (found >= 0) begin
        dropped = 1;
        drop = drop_log[found];
        $display("dropped commit: offset %0d, UE 1's commit of tag %0d CB %0d dropped at %0d for %s", offset, drop.tag, drop.cb,
                 drop.at - start, drop.cause);
      end

      // Let everything finish
      evict_hold = 0;
      p1_min = 5;
      p1_max = 30;
      for (int b = 0; b < STAGE_BUFFERS; b++) if (p1[b].busy && p1[b].due > cycle_count + 30) p1[b].due = cycle_count + 30;
      jobs[tag_a].decode = 200;
      for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
      wait_done("dropped commit");

      if (dropped) begin
        $display("dropped commit: tag %0d CB %0d dispatched %0d times, at %0d, record right %0d, evicted block reloaded at %0d",
                 drop.tag, drop.cb, sent_count[drop.tag][drop.cb], sent_at[drop.tag][drop.cb] - start, sent_ok[drop.tag][drop.cb],
                 reload_at[tag_a][victim_cb] - start);
        if (drop.tag != tag_b || drop.cb != 0) begin
          $display("FAIL: dropped commit: the dropped commit was tag %0d CB %0d, not UE 1's next code block (tag %0d CB 0)", drop.tag,
                   drop.cb, tag_b);
          errors++;
        end
        if (sent_count[drop.tag][drop.cb] != 1 || !sent_ok[drop.tag][drop.cb] || !got_result[drop.tag][drop.cb]) begin
          $display("FAIL: dropped commit: tag %0d CB %0d was dispatched %0d times after its dropped commit (record right %0d, result %0d)",
                   drop.tag, drop.cb, sent_count[drop.tag][drop.cb], sent_ok[drop.tag][drop.cb], got_result[drop.tag][drop.cb]);
          errors++;
        end else if (reload_at[tag_a][victim_cb] < 0 || sent_at[drop.tag][drop.cb] <= reload_at[tag_a][victim_cb]) begin
          $display("FAIL: dropped commit: tag %0d CB %0d was dispatched before the evicted block took a context again", drop.tag, drop.cb);
          errors++;
        end
      end
    end
    $display("dropped commit: %0d runs", runs);
    if (!dropped) begin
      $display("FAIL: dropped commit: no commit of UE 1 was dropped at any offset, so the case tests nothing");
      errors++;
    end
    ready_pct = 80;
    llr_err_tag = -1;
    llr_err_cb = -1;
  endtask

  // Test 4h: round-robin after a dropped commit. UE 0 is dispatched first, so
  // UE 1 and then UE 2 follow it in round-robin order. UE 1 posts a job whose
  // deadline passes as it is posted and a second job behind it, and the posts
  // move a cycle at a time over the deadline scan's period until the scan
  // expires the head between a pick of UE 1 and its commit. The dropped code
  // block gets its deadline record, and UE 1's second job then becomes ready.
  // UE 2 posts a job at offsets from the drop until both are ready for the
  // same pick with the same key, holding nothing and in credit. UE 1 has not
  // been dispatched since UE 0, so it must take that pick.
  task automatic turn_run(int delay, int offset, output bit dropped, output bit judged);
    int tag_x;
    int tag_old;
    int tag_new;
    int tag_b;
    int start;
    int found;
    int commits_before;
    drop_t drop;
    dropped = 0;
    judged = 0;
    do_reset();
    ready_pct = 100;
    p1_min = 20;
    p1_max = 20;
    p2_min = 20;
    p2_max = 20;
    send(0, 1, 0, 400000, 4000, tag_x);
    while (dispatches[0] == 0 && cycle_count < WATCHDOG) @(negedge clk);
    repeat (delay) @(negedge clk);
    start = cycle_count;
    commits_before = commits_seen;
    send(1, 1, 0, 1, 100, tag_old);
    send(1, 1, 1, 400000, 100, tag_new);
    tag_b = -1;
    while (first_drop_of(1, start) < 0 && sent_count[tag_old][0] == 0 && results[tag_old] == 0 && cycle_count - start < 3 * JOBS)
      @(negedge clk);
    found = first_drop_of(1, start);
    if (found >= 0) begin
      int pick_ue;
      bit eligible_1;
      bit eligible_2;
      bit tied;
      bit clean;
      bit picked;
      int picked_at;
      int key;
      dropped = 1;
      drop = drop_log[found];
      if (offset >= 0) begin
        fork
          begin
            repeat (offset) @(negedge clk);
            send(2, 1, 0, 400000, 100, tag_b);
          end
          begin
            @(negedge clk);
            while (!dut.u_dispatch.pick && cycle_count - drop.at < 200) @(negedge clk);
            picked = dut.u_dispatch.pick;
            pick_ue = int'(dut.u_dispatch.pick_ue);
            key = int'(dut.key_q[1]);
            eligible_1 = dut.eligible_q[1];
            eligible_2 = dut.eligible_q[2];
            tied = dut.key_q[1] == dut.key_q[2] && dut.in_credit[1] && dut.in_credit[2];
            clean = commits_seen == commits_before && !has_buffer(1) && !has_buffer(2) && held_contexts(1) == 0 && held_contexts(2) == 0 &&
                int'(dut.u_jobs.head_tag[1]) == tag_new && dut.head_ready[1] && tag_b >= 0 && int'(dut.u_jobs.head_tag[2]) == tag_b &&
                dut.head_ready[2];
            picked_at = cycle_count - drop.at;
          end
        join
        judged = picked && eligible_1 && eligible_2 && tied && clean;
        if (judged) begin
          $display("dropped turn: UE 1's commit of tag %0d CB %0d dropped for %s %0d cycles after its post, UE 2 posted %0d cycles after the drop",
                   drop.tag, drop.cb, drop.cause, drop.at - start, offset);
          $display("dropped turn: the next pick, %0d cycles after the drop, found UE 1 and UE 2 ready with key %0d and took UE %0d", picked_at,
                   key, pick_ue);
          if (pick_ue != 1) begin
            $display("FAIL: dropped turn: UE %0d took the pick, but UE 1 follows UE 0 in round-robin order and was not dispatched since",
                     pick_ue);
            errors++;
          end
        end
      end
    end

    // Let everything finish
    jobs[tag_x].decode = 100;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 100) core_due[k] = cycle_count + 100;
    wait_done("dropped turn");
    if (judged) begin
      $display("dropped turn: tag %0d dispatched %0d times with %0d deadline records, tag %0d dispatched %0d times (record right %0d), tag %0d %0d times",
               tag_old, sent_count[tag_old][0], fail_count(tag_old, 0, ERR_DEADLINE), tag_new, sent_count[tag_new][0], sent_ok[tag_new][0],
               tag_b, sent_count[tag_b][0]);
      if (drop.tag != tag_old || sent_count[tag_old][0] != 0 || fail_count(tag_old, 0, ERR_DEADLINE) != 1) begin
        $display("FAIL: dropped turn: the expired code block of the dropped commit was dispatched or did not get one deadline record");
        errors++;
      end
      $display("dropped turn: UE 1's second job dispatched %0d cycles after UE 2's job", sent_at[tag_new][0] - sent_at[tag_b][0]);
      if (sent_count[tag_new][0] != 1 || !sent_ok[tag_new][0] || sent_count[tag_b][0] != 1) begin
        $display("FAIL: dropped turn: the code blocks behind the drop were not each dispatched once with their own record");
        errors++;
      end
    end
  endtask

  task automatic test_dropped_turn();
    int delay;
    bit dropped;
    bit judged;
    delay = -1;
    for (int d = 0; d < JOBS + 8 && delay < 0; d++) begin
      turn_run(d, -1, dropped, judged);
      if (dropped) delay = d;
    end
    if (delay < 0) begin
      $display("FAIL: dropped turn: no commit of UE 1 was dropped at any post time, so the case tests nothing");
      errors++;
    end
    judged = 0;
    for (int offset = 0; offset < 24 && delay >= 0 && !judged; offset++) begin
      turn_run(delay, offset, dropped, judged);
      if (!dropped) begin
        $display("FAIL: dropped turn: the post %0d cycles after UE 0's dispatch no longer drops a commit", delay);
        errors++;
        break;
      end
    end
    if (delay >= 0 && !judged) begin
      $display("FAIL: dropped turn: UE 2 was never ready beside UE 1 at the first pick after the drop, so the case tests nothing");
      errors++;
    end
    ready_pct = 80;
    p1_min = 5;
    p1_max = 30;
    p2_min = 5;
    p2_max = 30;
  endtask

  // Test 4i: round-robin among UEs of one key over consecutive commits.
  // Filler UEs hold every context with long decodes, so no context can be
  // reserved for the UEs under test, and those stay in credit holding nothing.
  // UE 3 is dispatched first and its record waits at the port while six other
  // UEs post one code block each. Their LLR reads fail, so every block frees
  // its staging buffer at the end of phase 1 without needing a context. Each
  // dispatch must then go to the first waiting UE after the one dispatched
  // last, wrapping from the highest UE number to the lowest.
  task automatic test_round_robin();
    int first_ue;
    int group[6];
    int tag;
    int expected[$];
    int seen[$];
    int count_before[UES];
    int start;
    bit ready;
    bit setup_ok;
    int picks;
    first_ue = 3;
    group = '{0, 1, 2, 4, 5, 7};
    do_reset();
    ready_pct = 100;
    p1_min = 20;
    p1_max = 20;
    p2_min = 20;
    p2_max = 20;

    // Fill the contexts
    for (int k = 0; k < CTX_ALL; k++) send(10 + k, 1, 0, 400000, 20000, tag);
    start = cycle_count;
    while (contexts_busy() < CTX_ALL && cycle_count - start < 2000) @(negedge clk);
    if (contexts_busy() < CTX_ALL) begin
      $display("FAIL: round robin: the fillers hold %0d of %0d contexts", contexts_busy(), CTX_ALL);
      errors++;
    end

    // First UE, held at the port
    ready_pct = 0;
    send(first_ue, 1, 0, 400000, 100, tag);
    start = cycle_count;
    while (!(dispatch.valid && int'(dispatch.cb.ue) == first_ue) && cycle_count - start < 200) @(negedge clk);
    if (!dispatch.valid || int'(dispatch.cb.ue) != first_ue) begin
      $display("FAIL: round robin: UE %0d was not dispatched", first_ue);
      errors++;
    end

    // The group posts and waits behind it
    llr_err_pct = 100;
    foreach (group[i]) send(group[i], 1, 0, 400000, 100, tag);
    start = cycle_count;
    do begin
      @(negedge clk);
      ready = 1;
      foreach (group[i]) if (!dut.eligible_q[group[i]] || dut.key_q[group[i]] != dut.key_q[group[0]]) ready = 0;
    end while (!ready && cycle_count - start < 200);
    if (!ready) begin
      $display("FAIL: round robin: the group was never ready with one key, so the case tests nothing");
      errors++;
    end

    // Expected order from the rule
    for (int step = 1; step <= UES; step++) begin
      int u;
      u = (first_ue + step) % UES;
      foreach (group[i]) if (group[i] == u) expected.push_back(u);
    end

    // Release the port and follow the dispatches
    foreach (count_before[u]) count_before[u] = dispatches[u];
    setup_ok = 1;
    picks = 0;
    ready_pct = 100;
    start = cycle_count;
    while (seen.size() < $size(group) && cycle_count - start < 2000) begin
      @(negedge clk);
      foreach (count_before[u]) begin
        if (dispatches[u] != count_before[u]) begin
          count_before[u] = dispatches[u];
          if (u != first_ue) seen.push_back(u);
        end
      end

      // Only the undispatched group ready at each pick, with one key
      if (dut.u_dispatch.pick) begin
        bit waiting[UES];
        int key;
        picks++;
        key = -1;
        foreach (waiting[u]) waiting[u] = 0;
        foreach (group[i]) waiting[group[i]] = 1;
        foreach (seen[i]) waiting[seen[i]] = 0;
        foreach (group[i]) if (waiting[group[i]] && key < 0) key = int'(dut.key_q[group[i]]);
        for (int u = 0; u < UES; u++) begin
          if (dut.eligible_q[u] != waiting[u] || (waiting[u] && int'(dut.key_q[u]) != key)) begin
            if (setup_ok) $display("FAIL: round robin: at pick %0d UE %0d is eligible %0d with key %0d, waiting %0d with key %0d", picks, u,
                                   dut.eligible_q[u], dut.key_q[u], waiting[u], key);
            setup_ok = 0;
          end
        end
      end
    end
    if (!setup_ok) errors++;

    $display("round robin: after UE %0d, %0d picks dispatched %p, expected %p", first_ue, picks, seen, expected);
    if (seen != expected) begin
      $display("FAIL: round robin: the group was not dispatched in round-robin order after UE %0d", first_ue);
      errors++;
    end

    // Let everything finish
    llr_err_pct = 0;
    for (int t = 0; t < JOBS; t++) if (tag_busy[t] && jobs[t].ue >= 10) jobs[t].decode = 100;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 100) core_due[k] = cycle_count + 100;
    wait_done("round robin");
    ready_pct = 80;
    p1_min = 5;
    p1_max = 30;
    p2_min = 5;
    p2_max = 30;
  endtask

  // Test 4b: a deadline passes while the context of a UE out of credit is
  // held. A context that stops is never held, so it reaches its layer
  // boundary and its record comes out within the scan and the stop time.
  task automatic test_deadline_held();
    int tag;
    int deadline_at;
    bit held_seen;
    do_reset();
    weight[4] = 4;
    layer_decode = 1;
    keep_sending = 1;
    fork
      feed(4, 24);
    join_none
    repeat (200) @(posedge clk);
    send(3, 1, 0, 3000, 100000, tag);
    deadline_at = int'(jobs[tag].deadline - 32'(counter)) + cycle_count;
    held_seen = 0;
    while (cycle_count < deadline_at) begin
      @(posedge clk);
      for (int k = 0; k < CTX_ALL; k++) if (ctl.hold[k] && core_busy[k] && core_cb[k].ue == UE_W'(3)) held_seen = 1;
    end
    while (results[tag] == 0 && cycle_count < deadline_at + SCAN_SLACK + core_stop_max + 20) @(posedge clk);
    $display("deadline while held: stopped %0d cycles after the deadline, context held before it %0d", cycle_count - deadline_at, held_seen);
    if (!held_seen) begin
      $display("FAIL: deadline while held: UE 3 was never held, so the case tests nothing");
      errors++;
    end
    if (results[tag] == 0) begin
      $display("FAIL: deadline while held: no record %0d cycles after the deadline", cycle_count - deadline_at);
      errors++;
    end
    keep_sending = 0;
    wait fork;
    wait_done("deadline while held");
  endtask

  // Contexts of a UE on a slice, from the ports
  function automatic int owned_on(int ue, int slice);
    int count;
    count = 0;
    for (int bank = 0; bank < CONTEXTS; bank++) if (ctx_owner[slice*CONTEXTS+bank] == ue && core_busy[slice*CONTEXTS+bank]) count++;
    return count;
  endfunction

  function automatic int busy_context_of(int ue, int slice);
    for (int bank = 0; bank < CONTEXTS; bank++) begin
      if (core_busy[slice*CONTEXTS+bank] && int'(core_cb[slice*CONTEXTS+bank].ue) == ue && core_stop_due[slice*CONTEXTS+bank] < 0)
        return slice * CONTEXTS + bank;
    end
    return -1;
  endfunction

  // Test 6: both slices release a context in the same cycle, first as two
  // finished decodes and then as a finished decode beside an eviction. The
  // scheduler must free both contexts, pool the evicted block, and every
  // code block gets exactly one result.
  task automatic test_two_releases();
    int tag_a;
    int tag_b;
    int k0;
    int k1;
    int due;
    do_reset();
    if (ENGINES < 2) begin
      $display("two releases: skipped, this build has one slice");
      return;
    end
    send(1, 2, 0, 400000, 100000, tag_a);
    while (owned_on(1, 0) == 0 || owned_on(1, 1) == 0) @(negedge clk);
    k0 = busy_context_of(1, 0);
    k1 = busy_context_of(1, 1);
    due = cycle_count + 5;
    core_due[k0] = due;
    core_due[k1] = due;
    while (cycle_count <= due + 1) @(negedge clk);
    if (double_releases == 0 || dut.ctx_state_bits[k0] != 2'd0 || dut.ctx_state_bits[k1] != 2'd0) begin
      $display("FAIL: two releases: %0d double releases, contexts %0d and %0d in states %0d and %0d", double_releases, k0, k1,
               dut.ctx_state_bits[k0], dut.ctx_state_bits[k1]);
      errors++;
    end
    wait_done("two releases");

    // An eviction on one slice and a finished decode on the other
    do_reset();
    send(1, CTX_ALL + 2, 0, 400000, 40000, tag_a);
    while (!(phase2_starts[1] >= CTX_ALL && dispatches[1] >= CTX_ALL + 1)) @(posedge clk);
    repeat (20) @(posedge clk);
    send(2, 1, 0, 400000, 100, tag_b);
    k0 = -1;
    while (k0 < 0 && cycle_count < WATCHDOG) begin
      @(negedge clk);
      for (int k = 0; k < CTX_ALL; k++) if (ctl.evict[k] && core_busy[k]) k0 = k;
    end
    k1 = busy_context_of(1, 1 - k0 / CONTEXTS);
    due = cycle_count + 3;
    core_stop_due[k0] = due;
    core_due[k1] = due;
    while (cycle_count <= due + 1) @(negedge clk);
    $display("two releases: eviction of context %0d beside the end of context %0d, %0d double releases", k0, k1, double_releases);
    if (double_releases == 0 || evictions_seen != 1) begin
      $display("FAIL: two releases: the eviction and the end did not come in one cycle (%0d double releases, %0d evictions)",
               double_releases, evictions_seen);
      errors++;
    end
    jobs[tag_a].decode = 200;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
    wait_done("two releases with an eviction");
    if (reloads_seen != evictions_seen) begin
      $display("FAIL: two releases: %0d evictions but %0d reloads", evictions_seen, reloads_seen);
      errors++;
    end
  endtask

  // Test 7: both slices report a layer of the same UE in one cycle. Layers of
  // one circulant keep both slices reporting every cycle, and the UE's
  // counter must drop by both charges in a single update.
  task automatic test_two_layer_reports();
    int tag;
    int u;
    int checked;
    u = 5;
    do_reset();
    if (ENGINES < 2) begin
      $display("two layer reports: skipped, this build has one slice");
      return;
    end
    layer_decode = 1;
    layer_cost_of_ue[u] = 1;
    send(u, 2, 0, 400000, 600, tag);
    while (owned_on(u, 0) == 0 || owned_on(u, 1) == 0) @(negedge clk);
    checked = 0;
    repeat (400) begin
      longint credit_before;
      longint credit_after;
      bit both;
      // Both charges go into the step a cycle before they reach the counter
      @(negedge clk);
      both = dut.u_share.charge_hit[0][u] && dut.u_share.charge_hit[ENGINES-1][u];
      @(negedge clk);
      both = both && !dut.u_share.refill_q && dut.backlogged_q[u];
      credit_before = longint'($signed(dut.u_share.credit[u]));
      @(negedge clk);
      credit_after = longint'($signed(dut.u_share.credit[u]));
      if (both && credit_before - 2 > -2 * longint'(QUANTUM)) begin
        checked++;
        if (credit_after != credit_before - 2) begin
          $display("FAIL: two layer reports: UE %0d went from %0d to %0d on two charges of 1", u, credit_before, credit_after);
          errors++;
        end
      end
    end
    $display("two layer reports: %0d cycles with both slices charging UE %0d, %0d updates checked", double_charges, u, checked);
    if (double_charges == 0 || checked == 0) begin
      $display("FAIL: two layer reports: the case did not come about");
      errors++;
    end
    wait_done("two layer reports");
  endtask

  // Test 8: slice choice. One UE posts code blocks one after the other, each
  // decoding briefly, so that every pick finds the slices equal and the picks
  // alternate. Then a long block stays on one slice, and the short blocks
  // that follow must all go to the other, which has fewer contexts in use.
  task automatic test_slice_choice();
    int tag;
    int tag_long;
    int long_slice;
    int picks[$];
    do_reset();
    for (int n = 0; n < 6; n++) begin
      send(6, 1, n % 2, 400000, 30, tag);
      wait_done("slice choice");
    end
    picks = phase2_slices;
    $display("slice choice: picks on equal slices %p", picks);
    for (int i = 0; i < picks.size(); i++) begin
      if ((ENGINES > 1 && i > 0 && picks[i] == picks[i-1]) || (ENGINES == 1 && picks[i] != 0)) begin
        $display("FAIL: slice choice: pick %0d went to slice %0d after a tie", i, picks[i]);
        errors++;
      end
    end
    if (picks.size() != 6) begin
      $display("FAIL: slice choice: %0d picks for 6 code blocks", picks.size());
      errors++;
    end

    send(7, 1, 0, 400000, 100000, tag_long);
    while (phase2_starts[7] == 0 || p2_busy) @(negedge clk);
    long_slice = phase2_slices[$];
    phase2_slices.delete();
    for (int n = 0; n < 4; n++) begin
      send(6, 1, n % 2, 400000, 30, tag);
      while (results[tag] == 0) @(negedge clk);
    end
    picks = phase2_slices;
    $display("slice choice: picks beside a long block on slice %0d %p", long_slice, picks);
    for (int i = 0; i < picks.size(); i++) begin
      if ((ENGINES > 1 && picks[i] == long_slice) || (ENGINES == 1 && picks[i] != 0)) begin
        $display("FAIL: slice choice: pick %0d went to slice %0d, which has more contexts in use", i, picks[i]);
        errors++;
      end
    end
    jobs[tag_long].decode = 100;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 100) core_due[k] = cycle_count + 100;
    wait_done("slice choice");
  endtask

  // Test 9: eviction on one slice and the reload on the other. UE 1 holds
  // every context when UE 2 posts, and UE 2 takes the evicted context. When
  // a context of UE 1 on the other slice ends, the pooled block must be
  // reloaded into it.
  task automatic test_evict_other_slice();
    int tag_a;
    int tag_b;
    int k;
    int other;
    do_reset();
    send(1, CTX_ALL + 2, 0, 400000, 40000, tag_a);
    while (!(phase2_starts[1] >= CTX_ALL && dispatches[1] >= CTX_ALL + 1)) @(posedge clk);
    repeat (20) @(posedge clk);
    send(2, 1, 0, 400000, 40000, tag_b);
    while ((evictions_seen == 0 || phase2_starts[2] == 0 || p2_busy) && cycle_count < WATCHDOG) @(negedge clk);
    other = (ENGINES > 1) ? 1 - evicted_slice_last : 0;
    k = busy_context_of(1, other);
    if (k < 0) begin
      $display("FAIL: evict other slice: UE 1 has no context on slice %0d", other);
      errors++;
    end else begin
      core_due[k] = cycle_count + 5;
    end
    while (reloads_seen == 0 && cycle_count < WATCHDOG) @(negedge clk);
    $display("evict other slice: evicted on slice %0d, reloaded on slice %0d", evicted_slice_last, last_reload_slice);
    if (last_reload_slice != other) begin
      $display("FAIL: evict other slice: the reload went to slice %0d, not to the free context on slice %0d", last_reload_slice, other);
      errors++;
    end
    jobs[tag_a].decode = 200;
    jobs[tag_b].decode = 200;
    for (int j = 0; j < CTX_ALL; j++) if (core_busy[j] && core_due[j] > cycle_count + 200) core_due[j] = cycle_count + 200;
    wait_done("evict other slice");
  endtask

  // Test 10: the deadline of one job passes while its code blocks hold every
  // context of every slice. Each context gets its stop request, and every
  // block ends through its slice, so the fail port stays quiet.
  task automatic test_deadline_all_slices();
    int tag;
    int deadline_at;
    bit all_busy;
    bit stopped[CTX_ALL];
    bit all_stopped;
    do_reset();
    send(1, CTX_ALL, 0, 4000, 100000, tag);
    deadline_at = int'(jobs[tag].deadline - 32'(counter)) + cycle_count;
    do begin
      @(negedge clk);
      all_busy = 1;
      for (int k = 0; k < CTX_ALL; k++) if (!core_busy[k]) all_busy = 0;
    end while (!all_busy && cycle_count < deadline_at);
    if (!all_busy) begin
      $display("FAIL: deadline on all slices: the job did not reach every context before its deadline");
      errors++;
    end
    for (int k = 0; k < CTX_ALL; k++) stopped[k] = 0;
    while (results[tag] < CTX_ALL && cycle_count < deadline_at + SCAN_SLACK + 4 * core_stop_max + 100) begin
      @(negedge clk);
      for (int k = 0; k < CTX_ALL; k++) if (ctl.abort[k]) stopped[k] = 1;
    end
    repeat (4 * CTX_ALL) @(negedge clk);
    all_stopped = 1;
    for (int k = 0; k < CTX_ALL; k++) if (!stopped[k]) all_stopped = 0;
    $display("deadline on all slices: %0d results, %0d fail records, every context stopped %0d", results[tag], fail_log.size(), all_stopped);
    if (results[tag] != CTX_ALL || decodes_ended != CTX_ALL || fail_log.size() != 0 || !all_stopped) begin
      $display("FAIL: deadline on all slices: expected %0d stopped contexts and results from the slices", CTX_ALL);
      errors++;
    end
    wait_done("deadline on all slices");
  endtask

  // Test 11: two code blocks in phase 1 at once, and a fault on the second.
  // UE 1 and then UE 2 dispatch a block into a slow phase 1. The deadline of
  // UE 2's job passes there, so only UE 2's buffer is stopped and the record
  // names UE 2's block, while UE 1's block goes on to decode. Then the same
  // with an LLR read error on the second block.
  function automatic int fail_count(int tag, int cb, err_e err);
    int count;
    count = 0;
    foreach (fail_log[i]) if (fail_log[i].tag == tag && fail_log[i].cb == cb && fail_log[i].err == err) count++;
    return count;
  endfunction

  task automatic test_phase1_pair();
    int tag_a;
    int tag_b;
    int buf_a;
    int buf_b;
    bit stopped_a;
    bit stopped_b;
    bit first_waits;
    do_reset();
    p1_min = 2000;
    p1_max = 2000;
    send(1, 1, 0, 400000, 100, tag_a);
    while (dispatches[1] == 0) @(negedge clk);
    send(2, 1, 0, 800, 100, tag_b);
    while (dispatches[2] == 0) @(negedge clk);
    buf_a = -1;
    buf_b = -1;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (p1[b].busy && int'(p1[b].cb.tag) == tag_a) buf_a = b;
      if (p1[b].busy && int'(p1[b].cb.tag) == tag_b) buf_b = b;
    end
    if (buf_a < 0 || buf_b < 0) begin
      $display("FAIL: phase 1 pair: the two blocks are not both in phase 1 (buffers %0d and %0d)", buf_a, buf_b);
      errors++;
      buf_a = 0;
      buf_b = 0;
    end
    stopped_a = 0;
    stopped_b = 0;
    while (results[tag_b] == 0 && cycle_count < WATCHDOG) begin
      @(negedge clk);
      if (ctl.abort_stage[buf_a] && p1[buf_a].busy) stopped_a = 1;
      if (ctl.abort_stage[buf_b]) stopped_b = 1;
    end
    wait_done("phase 1 pair, deadline");
    $display("phase 1 pair: deadline on the second block, stop of its buffer %0d, stop of the first %0d, records %0d and %0d", stopped_b,
             stopped_a, fail_count(tag_b, 0, ERR_DEADLINE), fail_log.size());
    if (!stopped_b || stopped_a || fail_count(tag_b, 0, ERR_DEADLINE) != 1 || fail_log.size() != 1 || !got_result[tag_a][0]) begin
      $display("FAIL: phase 1 pair: the deadline stop did not name the second block alone");
      errors++;
    end

    // LLR read error on the second block
    do_reset();
    p1_min = 500;
    p1_max = 500;
    send(1, 1, 0, 400000, 100, tag_a);
    while (dispatches[1] == 0) @(negedge clk);
    send(2, 1, 0, 400000, 100, tag_b);
    llr_err_tag = tag_b;
    llr_err_cb = 0;
    while (dispatches[2] == 0) @(negedge clk);
    first_waits = 0;
    for (int b = 0; b < STAGE_BUFFERS; b++) if (p1[b].busy && int'(p1[b].cb.tag) == tag_a) first_waits = 1;
    if (!first_waits) begin
      $display("FAIL: phase 1 pair: the first block left phase 1 before the second came");
      errors++;
    end
    wait_done("phase 1 pair, read error");
    $display("phase 1 pair: read error on the second block, records %0d of %0d", fail_count(tag_b, 0, ERR_LLR_READ), fail_log.size());
    if (fail_count(tag_b, 0, ERR_LLR_READ) != 1 || fail_log.size() != 1 || !got_result[tag_a][0]) begin
      $display("FAIL: phase 1 pair: the read error did not name the second block alone");
      errors++;
    end
    p1_min = 5;
    p1_max = 30;
  endtask

  // Test 5: reset in mid-traffic, then a job in the first cycle after it
  // 4-bit soft buffers: the eviction case with new data, whose evicted blocks
  // go through phase 1 again, and with retransmissions, which reload from the
  // pool, then a mix of both formats and both kinds over every UE
  task automatic test_sb4();
    refills_seen = 0;
    sb4_pool_reloads = 0;
    sb4_pct = 100;
    combined_pct = 0;
    test_eviction();
    test_refill_last();
    combined_pct = 100;
    test_eviction();
    sb4_pct = 50;
    combined_pct = 50;
    test_streams(UES, 3);
    test_streams(2, 6);
    $display("4-bit soft buffers: %0d refills through phase 1, %0d 4-bit reloads from the pool", refills_seen, sb4_pool_reloads);
    if (refills_seen == 0 || sb4_pool_reloads == 0) begin
      $display("FAIL: 4-bit soft buffers: a kind of reload did not occur");
      errors++;
    end
    sb4_pct = 0;
    combined_pct = 50;
  endtask

  // Soft-buffer write errors. First every write of UE 1 fails on 8-bit new
  // data, so each of its evicted blocks must come back through phase 1. Then
  // UE 1's blocks are combined and their writes fail, so none may be evicted
  // and UE 2 waits until they end. The first part then runs again with every
  // report 300 to 400 cycles late, with failed and with clean writes, so that
  // the evicted block waits in the pool for its report. Last a mix of formats,
  // kinds and failures over every UE, with reports up to 400 cycles late.
  task automatic test_sb_write_fail();
    int tag_a;
    int tag_b;
    int refills;
    sb_fail_pct = 100;
    combined_pct = 0;
    test_eviction();
    $display("writes failed, new data: %0d evictions, %0d 8-bit refills through phase 1", evictions_seen, sb_fail_refills);
    if (evictions_seen == 0 || sb_fail_refills != evictions_seen) begin
      $display("FAIL: writes failed, new data: every evicted block must come back through phase 1");
      errors++;
    end

    combined_pct = 100;
    do_reset();
    send(1, CTX_ALL, 0, 400000, 3000, tag_a);
    while (contexts_busy() < CTX_ALL && cycle_count < WATCHDOG) @(negedge clk);
    send(2, 1, 0, 400000, 100, tag_b);
    wait_done("writes failed, combined", 40000);
    $display("writes failed, combined: %0d evictions, longest wait %0d cycles", evictions_seen, longest_wait);
    if (evictions_seen != 0 || longest_wait <= EVICT_WINDOW) begin
      $display("FAIL: writes failed, combined: no block may be evicted, and UE 2 must wait for one to end");
      errors++;
    end

    // Reports 300 to 400 cycles after the load, so that the evicted block of
    // new data waits in the pool for its report, with failed and clean writes
    combined_pct = 0;
    report_min = 300;
    report_max = 400;
    test_eviction();
    $display("late reports, writes failed: %0d evictions, %0d 8-bit refills through phase 1", evictions_seen, sb_fail_refills);
    if (evictions_seen == 0 || sb_fail_refills != evictions_seen) begin
      $display("FAIL: late reports, writes failed: every evicted block must come back through phase 1");
      errors++;
    end
    sb_fail_pct = 0;
    test_eviction();
    $display("late reports, writes clean: %0d evictions, %0d reloads", evictions_seen, reloads_seen);

    sb4_pct = 50;
    combined_pct = 50;
    sb_fail_pct = 50;
    report_min = 1;
    refills = 0;
    test_streams(UES, 3);
    refills += sb_fail_refills;
    test_streams(2, 6);
    refills += sb_fail_refills;
    $display("writes failed, mixed: %0d 8-bit refills through phase 1 in the last run, %0d in both", sb_fail_refills, refills);
    sb4_pct = 0;
    combined_pct = 50;
    sb_fail_pct = 0;
    report_min = 1;
    report_max = 20;
  endtask

  // Pinned contexts beside movable ones. UE 1 holds most contexts, all of
  // them combined blocks whose writes fail, UE 2 holds the rest, and UE 3
  // then waits. Only UE 2 can give a context back, so it must be the one
  // evicted within the window. With two contexts no UE can hold a pinned one
  // beside another UE holding two, so there UE 1 and UE 2 hold one each and
  // nothing may be evicted.
  task automatic test_pinned_victim();
    int tag_a;
    int tag_b;
    int tag_c;
    int pinned_count;
    int posted_at;
    int window;
    do_reset();
    pinned_count = (CTX_ALL >= 4) ? CTX_ALL - 3 : 1;
    sb_fail_pct = 100;
    combined_pct = 100;
    send(1, pinned_count, 0, 400000, 20000, tag_a);
    while (held_contexts(1) < pinned_count && cycle_count < WATCHDOG) @(negedge clk);
    sb_fail_pct = 0;
    combined_pct = 0;
    send(2, CTX_ALL - pinned_count, 0, 400000, 20000, tag_b);
    while (contexts_busy() < CTX_ALL && cycle_count < WATCHDOG) @(negedge clk);
    repeat (50) @(negedge clk);
    send(3, 1, 0, 400000, 100, tag_c);
    posted_at = cycle_count;
    while ((evictions_seen == 0 || phase2_starts[3] == 0) && cycle_count - posted_at < 5000) @(negedge clk);
    window = EVICT_WINDOW + wait_extra[3];
    $display("pinned victim: UE 1 holds %0d pinned, UE 2 holds %0d, %0d evictions, the first %0d cycles into the wait, last of tag %0d",
             pinned_count, CTX_ALL - pinned_count, evictions_seen, (evictions_seen != 0) ? last_evict_at - posted_at : -1, evicted_tag_last);
    if (CTX_ALL >= 4) begin
      if (evictions_seen == 0 || last_evict_at - posted_at > window || evicted_tag_last != tag_b) begin
        $display("FAIL: pinned victim: UE 2 must give a context back within the window %0d", window);
        errors++;
      end
      if (phase2_starts[3] == 0 || cycle_count - posted_at > window) begin
        $display("FAIL: pinned victim: UE 3 started its load %0d cycles into the wait, window %0d", cycle_count - posted_at, window);
        errors++;
      end
    end else if (evictions_seen != 0) begin
      $display("FAIL: pinned victim: %0d evictions while every UE holds one context", evictions_seen);
      errors++;
    end

    // Shorten the long decodes so the case ends
    jobs[tag_a].decode = 200;
    jobs[tag_b].decode = 200;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
    wait_done("pinned victim");
    if (reloads_seen + sb_fail_refills != evictions_seen) begin
      $display("FAIL: pinned victim: %0d evictions but %0d reloads and %0d refills", evictions_seen, reloads_seen, sb_fail_refills);
      errors++;
    end
    combined_pct = 50;
  endtask

  // Test 12: UCI start cursors and the one-block rule. Every job has UCI and
  // 4-bit soft buffers of new data, so each evicted block comes back through
  // phase 1, and the monitors check that each refill carries the start cursor
  // its own fresh load got. First the eviction cases, then a block evicted a
  // second time after its refill took a context, two blocks in the pool at
  // once, then several UEs with jobs of several code blocks in a slow phase 1,
  // and a mix of formats and UCI. With two contexts the small build reaches
  // neither the second eviction nor a pool entry other than the first, so there
  // only each cursor's first trip from entry 0 is checked.
  function automatic int block_context(int tag, int cb);
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && int'(core_cb[k].tag) == tag && int'(core_cb[k].cb) == cb) return k;
    return -1;
  endfunction

  task automatic test_uci_evict_twice();
    int tag_a;
    int tag_b;
    int tag_c;
    int tag;
    int tag_r;
    int cb_r;
    int start;
    do_reset();
    send(1, CTX_ALL + 2, 0, 400000, 40000, tag_a);
    while (!(phase2_starts[1] >= CTX_ALL && dispatches[1] >= CTX_ALL + 1)) @(posedge clk);
    repeat (20) @(posedge clk);
    send(2, 1, 0, 400000, 40000, tag_b);
    start = cycle_count;
    while (evictions_seen == 0 && cycle_count - start < 5000) @(negedge clk);
    tag_r = evicted_tag_last;
    cb_r  = evicted_cb_last;

    // End UE 1's other decodes one at a time until the evicted block is resident again
    while (evictions_seen > 0 && block_context(tag_r, cb_r) < 0 && cycle_count - start < 20000) begin
      int k;
      k = -1;
      for (int j = 0; j < CTX_ALL; j++) begin
        if (k < 0 && core_busy[j] && int'(core_cb[j].tag) == tag_a && core_stop_due[j] < 0 && core_due[j] > cycle_count + 5) k = j;
      end
      if (k >= 0) core_due[k] = cycle_count + 5;
      repeat (300) @(negedge clk);
    end

    // Other UEs fill the free contexts, so that a third UE waits and evicts
    // UE 1's newest context, the refilled block
    for (int u = 8; u < UES && contexts_busy() < CTX_ALL; u++) begin
      send(u, 1, 0, 400000, 40000, tag);
      repeat (300) @(negedge clk);
    end
    send(3, 1, 0, 400000, 100, tag_c);
    while (evict_count[tag_r][cb_r] < 2 && cycle_count - start < 30000) @(negedge clk);
    for (int t = 0; t < JOBS; t++) if (tag_busy[t]) jobs[t].decode = 200;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
    wait_done("UCI evicted twice");
    $display("UCI evicted twice: tag %0d CB %0d evicted %0d times and refilled %0d times", tag_r, cb_r, evict_count[tag_r][cb_r],
             refill_count[tag_r][cb_r]);
    if (CTX_ALL >= 4 && refill_count[tag_r][cb_r] < 2) begin
      $display("FAIL: UCI evicted twice: the refilled block was not evicted and refilled again, so the case tests nothing");
      errors++;
    end
  endtask

  // Two UEs wait at once, so two of UE 1's blocks are in the pool together
  // and one of them refills from an entry other than the first
  task automatic test_uci_two_pooled();
    int tag_a;
    int tag;
    int start;
    bit other_entry;
    do_reset();
    send(1, CTX_ALL + 2, 0, 400000, 40000, tag_a);
    while (!(phase2_starts[1] >= CTX_ALL && dispatches[1] >= CTX_ALL + 1)) @(posedge clk);
    repeat (20) @(posedge clk);
    send(2, 1, 0, 400000, 40000, tag);
    send(3, 1, 0, 400000, 40000, tag);
    start = cycle_count;
    while (evictions_seen < 2 && cycle_count - start < 5000) @(negedge clk);
    for (int t = 0; t < JOBS; t++) if (tag_busy[t]) jobs[t].decode = 200;
    for (int k = 0; k < CTX_ALL; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
    wait_done("UCI two pooled");
    other_entry = 0;
    for (int r = 1; r < CTX_ALL; r++) if (refill_entry_seen[r]) other_entry = 1;
    check_uci_refills("UCI two pooled");
    $display("UCI two pooled: a refill from a pool entry other than 0 %0d", other_entry);
    if (CTX_ALL >= 4 && !other_entry) begin
      $display("FAIL: UCI two pooled: every refill came from pool entry 0, so the case tests nothing");
      errors++;
    end
  endtask

  task automatic test_uci_one_block();
    int tag;
    do_reset();
    p1_min = 150;
    p1_max = 300;
    for (int n = 0; n < 2; n++) begin
      for (int u = 0; u < 4; u++) send(2 * u + 1, 3 + u % 2, n, 400000, 100 + 50 * u, tag);
    end
    wait_done("UCI one block");
    $display("UCI one block: up to %0d UCI UEs in phase 1 at once, %0d UE-cycles with a block ready behind one in phase 1, %0d rule failures",
             uci_phase1_ues_max, uci_phase1_waits, one_block_fails);
    if (uci_phase1_ues_max < 2 || uci_phase1_waits == 0) begin
      $display("FAIL: UCI one block: the case did not come about");
      errors++;
    end
    p1_min = 5;
    p1_max = 30;
  endtask

  task automatic check_uci_refills(string name);
    $display("%s: %0d evictions, %0d UCI refills, %0d with their own start cursor", name, evictions_seen, uci_refills_seen, uci_refills_checked);
    if (uci_refills_seen == 0 || uci_refills_checked != uci_refills_seen) begin
      $display("FAIL: %s: every evicted UCI block must come back with its own start cursor", name);
      errors++;
    end
  endtask

  task automatic test_uci_cursor();
    sb4_pct = 100;
    combined_pct = 0;
    uci_pct = 100;
    one_block_fails = 0;
    test_eviction();
    check_uci_refills("UCI eviction");
    test_refill_last();
    check_uci_refills("UCI refill last");
    test_uci_evict_twice();
    check_uci_refills("UCI evicted twice");
    test_uci_two_pooled();
    test_uci_one_block();
    sb4_pct = 50;
    combined_pct = 50;
    uci_pct = 50;
    test_streams(UES, 3);
    $display("UCI streams: %0d evictions, %0d UCI refills, %0d with their own start cursor", evictions_seen, uci_refills_seen, uci_refills_checked);
    if (uci_refills_checked != uci_refills_seen) begin
      $display("FAIL: UCI streams: a refill came back without its own start cursor");
      errors++;
    end
    sb4_pct = 0;
    combined_pct = 50;
    uci_pct = 0;
  endtask

  task automatic test_reset();
    int tag;
    do_reset();
    for (int u = 0; u < 3; u++) send(u, 4, 0, 400000, 300, tag);
    repeat (300) @(posedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (dispatch.valid || phase2.valid || fail.valid || job.ready) begin
      $display("FAIL: reset: a port is active in reset");
      errors++;
    end
    do_reset();
    send(5, 2, 0, 400000, 50, tag);
    wait_done("reset");
  endtask

  // Flush flag on fail records. Half of the jobs are flushed retransmissions,
  // some code blocks fail their LLR reads, and many deadlines pass in the
  // middle of a job, so records come from every source of the fail port.
  task automatic test_flush();
    int tag;
    do_reset();
    flush_pct = 50;
    llr_err_pct = 15;
    flush_flagged_llr = 0;
    flush_flagged_deadline = 0;
    flush_unknown = 0;
    fail_refills = 0;
    // Rounds until both kinds of record have been checked
    for (int round = 0; round < 6 && (flush_flagged_llr == 0 || flush_flagged_deadline == 0); round++) begin
      for (int n = 0; n < 6; n++) begin
        for (int u = 0; u < 6; u++) begin
          int ue;
          ue = (u * 3) % UES;
          if (open_tags[ue].size() < TAGS_PER_UE) send(ue, 2 + $urandom_range(6), n % 3, 1500 + $urandom_range(8000), 200 + $urandom_range(600), tag);
        end
        repeat ($urandom_range(200)) @(posedge clk);
      end
      wait_done("flush");
    end
    $display("flush: %0d LLR_READ and %0d DEADLINE records of flushed jobs with the flag, %0d formed before the job's first report",
             flush_flagged_llr, flush_flagged_deadline, flush_unknown);
    if (flush_flagged_llr == 0 || flush_flagged_deadline == 0) begin
      $display("FAIL: flush: no LLR_READ or no DEADLINE record of a flushed job after its first report, so the case tests too little");
      errors++;
    end
    $display("flush: %0d fail records entered the output register as the one before left", fail_refills);
    if (fail_refills == 0) begin
      $display("FAIL: flush: no fail record followed another back to back, so the refill check was not exercised");
      errors++;
    end
    flush_pct = 0;
    llr_err_pct = 0;
  endtask

  // Flushed jobs none of whose blocks reaches its second load phase, first
  // through LLR read errors and then through a deadline in phase 1. No load
  // report of such a job ever comes, and still every record of it must carry
  // the flush flag.
  task automatic test_flush_early();
    int tag;
    do_reset();
    flush_pct = 100;
    llr_err_pct = 100;
    flush_unknown = 0;
    flush_early_missing = 0;
    send(4, 3, 1, 400000, 200, tag);
    wait_done("flush early, LLR errors");
    llr_err_pct = 0;
    p1_min = 3000;
    p1_max = 3000;
    send(5, 2, 2, 500, 100, tag);
    wait_done("flush early, deadline in phase 1");
    p1_min = 5;
    p1_max = 30;
    // The second job's deadline passes while it waits behind the first on the
    // same process, so its first head action is a deadline step, whose record
    // is formed before the lookup's answer
    send(6, 1, 3, 400000, 3000, tag);
    send(6, 2, 3, 200, 100, tag);
    wait_done("flush early, deadline behind an earlier job");
    $display("flush early: %0d records of flushed jobs formed before any load report, %0d of them without the flag", flush_unknown,
             flush_early_missing);
    if (flush_unknown < 5 || flush_early_missing != 0) begin
      $display("FAIL: flush early: every record of a flushed job must carry the flag");
      errors++;
    end
    flush_pct = 0;
    p1_min = 5;
    p1_max = 30;
  endtask

  // Reset of one cycle with jobs of three UEs in flight, a UE out of credit
  // and a UE eligible. The specification sets no least length for rst_n, so
  // no checker may compare state from before the reset with state after it.
  task automatic test_short_reset();
    int tag;
    bit came_about;
    do_reset();
    for (int u = 0; u < 3; u++) begin
      weight[u] = u + 1;
      layer_cost_of_ue[u] = 4 * (u + 1);
      for (int n = 0; n < TAGS_PER_UE; n++) send(u, 8, n, 400000, 300, tag);
    end
    came_about = 0;
    for (int n = 0; n < 50000 && !came_about; n++) begin
      bit out_of_credit;
      bit eligible;
      @(negedge clk);
      out_of_credit = 0;
      eligible = 0;
      for (int u = 0; u < 3; u++) begin
        if (!dut.in_credit[u]) out_of_credit = 1;
        if (dut.eligible_q[u]) eligible = 1;
      end
      came_about = out_of_credit && eligible;
    end
    if (!came_about) begin
      $display("FAIL: short reset: no cycle had a UE out of credit beside an eligible UE");
      errors++;
    end
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    $display("short reset: one cycle of reset with a UE out of credit and a UE eligible %0d", came_about);
    do_reset();
    send(5, 2, 0, 400000, 50, tag);
    wait_done("short reset");
  endtask

  string only_case;

  initial begin
    for (int u = 0; u < UES; u++) weight[u] = 1;
    // The stuck-buffer case has a run of its own, and the slice cases can be
    // run alone too
    if ($value$plusargs("case=%s", only_case)) begin
      case (only_case)
        "stuck_buffers": test_stuck_buffers();
        "two_releases": test_two_releases();
        "two_layer_reports": test_two_layer_reports();
        "slice_choice": test_slice_choice();
        "evict_other_slice": test_evict_other_slice();
        "deadline_all_slices": test_deadline_all_slices();
        "phase1_pair": test_phase1_pair();
        "weights": test_weights();
        "sb4": test_sb4();
        "reload_hold": test_reload_hold();
        "dropped_commit": test_dropped_commit();
        "dropped_turn": test_dropped_turn();
        "round_robin": test_round_robin();
        "uci_cursor": test_uci_cursor();
        "short_reset": test_short_reset();
        "flush": test_flush();
        "flush_early": test_flush_early();
        "sb_write_fail": test_sb_write_fail();
        "pinned_victim": test_pinned_victim();
        default: $fatal(1, "FAIL: unknown case %s", only_case);
      endcase
      if (errors == 0) $display("PASS: tb_sched case %s (%0d UEs, %0d contexts)", only_case, UES, CTX_ALL);
      else begin
        $display("FAIL: %0d errors", errors);
        $fatal(1, "tb_sched case %s failed", only_case);
      end
      $finish;
    end
    test_streams(2, 6);
    test_streams(UES, 3);
    test_eviction();
    test_slow_load();
    test_held_before_wait();
    test_deadlines();
    test_weights();
    test_deadline_held();
    test_weight_change();
    test_deadline_pooled();
    test_reload_hold();
    test_two_releases();
    test_two_layer_reports();
    test_slice_choice();
    test_evict_other_slice();
    test_deadline_all_slices();
    test_phase1_pair();
    test_sb4();
    test_reset();
    test_short_reset();
    test_flush();
    if (errors == 0) $display("PASS: tb_sched (%0d UEs, %0d contexts)", UES, CTX_ALL);
    else begin
      $display("FAIL: tb_sched with %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule
