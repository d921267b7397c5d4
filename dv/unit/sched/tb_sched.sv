// Unit testbench of the scheduler, with stub load path and core
module tb_sched;
  import ly_pkg::*;

  localparam int WATCHDOG = 600000;
  localparam int SCAN_SLACK = JOBS + 40;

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
      .fail(fail)
  );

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
  int deadline_fails;
  int reloads_seen;

  // Load-path and core knobs
  int p1_min = 5;
  int p1_max = 30;
  int p2_min = 5;
  int p2_max = 30;
  int core_stop_max = 20;
  int ready_pct = 80;
  int llr_err_pct = 0;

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
    jobs[tag] = j;
    tag_busy[tag] = 1;
    results[tag] = 0;
    first_dispatch_at[tag] = -1;
    for (int k = 0; k < C_MAX; k++) begin
      got_result[tag][k] = 0;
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
    record.desc.sb_offset = j.sb_offset;
    record.snap.sb_base = ADDR_W'(j.sb_base);
    record.snap.sb_limit = ADDR_W'(j.sb_base + 64'h100_0000);
    record.snap.scale = 3'(ue % 8);
    @(negedge clk);
    job.valid = 1'b1;
    job.job   = record;
    job.err   = ERR_NONE;
    @(posedge clk);
    while (!job.ready) @(posedge clk);
    @(negedge clk);
    job.valid = 1'b0;
  endtask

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
    for (int k = 0; k < c; k++) llr += (k < j.c_first) ? j.e_first : j.e_rest;
    stride = ((j.ncb + 31) / 32) * 32;
    e_max  = (j.c_first > 0) ? j.e_first : 0;
    if (j.c_first < j.c && j.e_rest > e_max) e_max = j.e_rest;
    if (int'(cb.ue) != j.ue || int'(cb.c) != j.c || cb.last != (c == j.c - 1) || int'(cb.e) != ((c < j.c_first) ? j.e_first : j.e_rest) ||
        int'(cb.e_max) != e_max || longint'(cb.llr_addr) != llr || longint'(cb.sb_addr) != j.sb_base + j.sb_offset + c * stride ||
        cb.crc24b != (j.c > 1) || int'(cb.harq) != j.harq || cb.zc != 9'd384 || int'(cb.scale) != j.ue % 8 || cb.rv != 2'd1 ||
        int'(cb.ncb) != j.ncb || longint'(cb.sb_base) != j.sb_base) begin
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
  endfunction

  // Phase 1 stub: two code blocks at most, one per staging buffer
  typedef struct {
    cb_t  cb;
    logic buffer;
    int   due;
    bit   busy;
  } stage_t;
  stage_t p1[2];
  cb_t staged_q[$];
  logic staged_buf_q[$];
  err_e staged_err_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch.ready <= 1'b0;
      staged.valid   <= 1'b0;
      p1[0].busy = 0;
      p1[1].busy = 0;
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
        check_cb(dispatch.cb);
        check_order(dispatch.cb);
        p1[b].busy = 1;
        p1[b].cb = dispatch.cb;
        p1[b].buffer = dispatch.buffer;
        p1[b].due = cycle_count + p1_min + $urandom_range(p1_max - p1_min);
        dispatches[dispatch.cb.ue]++;
      end
      for (int b = 0; b < 2; b++) begin
        if (p1[b].busy && (p1[b].due <= cycle_count || ctl.abort_stage[b])) begin
          cb_t cb;
          cb = p1[b].cb;
          cb.fill_end = NCB_W'(1000 + cb.cb);
          staged_q.push_back(cb);
          staged_buf_q.push_back(p1[b].buffer);
          if (ctl.abort_stage[b]) staged_err_q.push_back(ERR_DEADLINE);
          else if ($urandom_range(99) < llr_err_pct) staged_err_q.push_back(ERR_LLR_READ);
          else staged_err_q.push_back(ERR_NONE);
          p1[b].busy = 0;
        end
      end
      if (staged.valid && staged.ready) begin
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

  // Phase 2 stub: one code block at a time
  bit p2_busy;
  cb_t p2_cb;
  logic p2_buffer;
  logic [CTX_W-1:0] p2_ctx;
  int p2_due;
  bit loaded_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase2.ready <= 1'b0;
      loaded.valid <= 1'b0;
      p2_busy = 0;
    end else begin
      if (loaded.valid && loaded.ready) begin
        loaded.valid <= 1'b0;
        if (loaded.err == ERR_NONE) core_load(p2_cb, int'(p2_ctx));
        p2_busy = 0;
      end
      phase2.ready <= !p2_busy && ($urandom_range(99) < ready_pct);
      if (phase2.valid && phase2.ready) begin
        if (phase2.cb.reload) begin
          if (!evicted_pending[phase2.cb.tag][phase2.cb.cb]) begin
            $display("FAIL: reload of tag %0d CB %0d that was not evicted", phase2.cb.tag, phase2.cb.cb);
            errors++;
          end
          evicted_pending[phase2.cb.tag][phase2.cb.cb] = 0;
          reloads_seen++;
        end else if (int'(phase2.cb.fill_end) != 1000 + int'(phase2.cb.cb)) begin
          $display("FAIL: phase 2 of tag %0d CB %0d lost the fill end", phase2.cb.tag, phase2.cb.cb);
          errors++;
        end
        p2_busy = 1;
        p2_cb = phase2.cb;
        p2_buffer = phase2.buffer;
        p2_ctx = phase2.ctx;
        p2_due = cycle_count + p2_min + $urandom_range(p2_max - p2_min);
        phase2_starts[phase2.cb.ue]++;
      end
      if (p2_busy && !loaded.valid && (p2_due <= cycle_count || (!p2_cb.reload && ctl.abort_stage[p2_buffer]))) begin
        loaded.valid <= 1'b1;
        loaded.cb <= p2_cb;
        loaded.buffer <= p2_buffer;
        loaded.ctx <= p2_ctx;
        loaded.err <= (!p2_cb.reload && ctl.abort_stage[p2_buffer]) ? ERR_DEADLINE : ERR_NONE;
        p2_due = 1 << 30;
      end
    end
  end

  // Core stub: resident contexts decode for the job's time, stop on abort or evict
  bit core_busy[CONTEXTS];
  cb_t core_cb[CONTEXTS];
  int core_due[CONTEXTS];
  int core_stop_due[CONTEXTS];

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

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl.release_valid <= 1'b0;
      for (int k = 0; k < CONTEXTS; k++) core_busy[k] = 0;
    end else begin
      ctl.release_valid <= 1'b0;
      for (int k = 0; k < CONTEXTS; k++) begin
        if (core_busy[k] && (ctl.abort[k] || ctl.evict[k]) && core_stop_due[k] < 0)
          core_stop_due[k] = cycle_count + 1 + $urandom_range(core_stop_max);
      end
      for (int k = 0; k < CONTEXTS; k++) begin
        if (core_busy[k] && (core_due[k] <= cycle_count || (core_stop_due[k] >= 0 && core_stop_due[k] <= cycle_count))) begin
          bit evicted;
          evicted = core_due[k] > cycle_count && ctl.evict[k] && !ctl.abort[k];
          ctl.release_valid <= 1'b1;
          ctl.release_ctx <= CTX_W'(k);
          ctl.release_evicted <= evicted;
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
  always_comb for (int k = 0; k < CONTEXTS; k++) ctl.resident[k] = core_busy[k];

  // Fail records
  always @(posedge clk) begin
    if (!rst_n) begin
      fail.ready <= 1'b0;
    end else begin
      fail.ready <= ($urandom_range(99) < ready_pct);
      if (fail.valid && fail.ready) begin
        if (fail.result.pass || fail.result.error == ERR_NONE) begin
          $display("FAIL: fail record without an error for tag %0d CB %0d", fail.tag, fail.cb);
          errors++;
        end
        if (fail.result.error == ERR_DEADLINE) deadline_fails++;
        take_result(int'(fail.tag), int'(fail.cb), "fail");
      end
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
    for (int t = 0; t < JOBS; t++) tag_busy[t] = 0;
    for (int u = 0; u < UES; u++) begin
      weight[u] = 1;
      arrival_count[u] = 0;
      last_order[u] = -1;
      last_cb[u] = -1;
      completed_order[u] = 0;
      open_tags[u].delete();
      dispatches[u] = 0;
      phase2_starts[u] = 0;
    end
    evictions_seen = 0;
    deadline_fails = 0;
    reloads_seen   = 0;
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

  // Test 2: UE A holds every context and both staging buffers when B posts work
  task automatic test_eviction();
    int tag_a;
    int tag_b;
    int posted_at;
    int bound;
    do_reset();
    p1_min = 40;
    p1_max = 60;
    p2_min = 40;
    p2_max = 60;
    send(1, 8, 0, 400000, 20000, tag_a);
    // Wait for A to hold every context and both buffers
    while (!(phase2_starts[1] >= CONTEXTS && dispatches[1] >= CONTEXTS + 1)) @(posedge clk);
    repeat (20) @(posedge clk);
    posted_at = cycle_count;
    send(2, 1, 0, 400000, 100, tag_b);
    while (phase2_starts[2] == 0 && cycle_count - posted_at < 5000) @(posedge clk);
    // The spec's eviction window plus one phase 2 still running, one phase 1
    // and one phase 2 of B at the stub's longest, and the core's stop time
    bound = 1000 + 3 * p2_max + p1_max + core_stop_max;
    if (phase2_starts[2] == 0 || cycle_count - posted_at > bound) begin
      $display("FAIL: eviction: UE 2 started its load %0d cycles after posting, bound %0d", cycle_count - posted_at, bound);
      errors++;
    end
    if (evictions_seen == 0 && CONTEXTS > 1) begin
      $display("FAIL: eviction: no context was evicted");
      errors++;
    end
    $display("eviction: UE 2 loading after %0d cycles, %0d evictions", cycle_count - posted_at, evictions_seen);
    // Shorten A's decodes so the test ends
    jobs[tag_a].decode = 200;
    for (int k = 0; k < CONTEXTS; k++) if (core_busy[k] && core_due[k] > cycle_count + 200) core_due[k] = cycle_count + 200;
    wait_done("eviction");
    if (reloads_seen != evictions_seen) begin
      $display("FAIL: eviction: %0d evictions but %0d reloads", evictions_seen, reloads_seen);
      errors++;
    end
    p1_min = 5;
    p1_max = 30;
    p2_min = 5;
    p2_max = 30;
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

  // Test 4: weighted round-robin among UEs that hold the same
  task automatic test_weights();
    int tags  [4];
    int heavy;
    do_reset();
    weight[0] = 4;
    for (int u = 0; u < 4; u++) send(u, 150, 0, 400000, 1, tags[u]);
    // Count while every UE still has work
    while (dispatches[0] + dispatches[1] + dispatches[2] + dispatches[3] < 200) @(posedge clk);
    heavy = dispatches[0];
    $display("weights: weight 4 got %0d dispatches, weight 1 got %0d, %0d, %0d", heavy, dispatches[1], dispatches[2], dispatches[3]);
    // The fewest-held rule comes first, so the weight only breaks ties; the
    // heavy UE must still come out ahead of every light one
    for (int u = 1; u < 4; u++) begin
      if (heavy <= dispatches[u]) begin
        $display("FAIL: weights: the UE of weight 4 got %0d dispatches against %0d for UE %0d of weight 1", heavy, dispatches[u], u);
        errors++;
      end
    end
    wait_done("weights");
  endtask

  // Test 5: reset in mid-traffic, then a job in the first cycle after it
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

  initial begin
    for (int u = 0; u < UES; u++) weight[u] = 1;
    test_streams(2, 6);
    test_streams(UES, 3);
    test_eviction();
    test_deadlines();
    test_weights();
    test_reset();
    if (errors == 0) $display("PASS: tb_sched (%0d UEs, %0d contexts)", UES, CONTEXTS);
    else begin
      $display("FAIL: tb_sched with %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule
