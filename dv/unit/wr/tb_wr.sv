// Result writer testbench: stub sources, a behavioral memory and expected values from the memory formats
module tb_wr;
  import ly_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned UES_USED = 6;
  localparam longint WINDOW_BASE = 64'h0100_0000;
  localparam longint WINDOW_STRIDE = 64'h0010_0000;
  localparam longint WINDOW_SIZE = 64'h0008_0000;
  localparam longint RING_BASE = 64'h0010_0000;
  localparam longint RING_STRIDE = 64'h1000;
  localparam int unsigned HOLD_RELEASE_COUNT = 8;
  // Entries of the writer's pairing table, and the code blocks of each job that fills it
  localparam int unsigned PAIR_ENTRIES = 32;
  localparam int unsigned FILL_CBS = 24;
  // Jobs whose code blocks each take one error path, and the number of paths
  localparam int unsigned PATH_JOBS = 8;
  localparam int unsigned PATHS = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  ly_cfg_if cfg_bus ();
  ly_stat_if stat_bus ();
  ly_job_if job_bus ();
  ly_result_if dec_bus ();
  ly_result_if fail_bus ();
  ly_hd_if hd_bus ();
  ly_sbdone_if sb_bus ();
  ly_verdict_if verdict_bus ();
  ly_wr_if wr_bus ();
  ly_tag_if tag_bus ();
  ly_ucitag_if uci_bus ();

  ly_wr dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_bus.unit),
      .stat(stat_bus.wr),
      .job(job_bus.dst),
      .dec_result(dec_bus.dst),
      .fail_result(fail_bus.dst),
      .hd(hd_bus.dst),
      .sbdone(sb_bus.dst),
      .verdict(verdict_bus.dst),
      .wr(wr_bus.req),
      .uci_tag(uci_bus.wr),
      .tag_free(tag_bus.src)
  );

  // Cycle count, watchdog and errors
  longint cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  assign cfg_bus.cycle = 64'(cycle);

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("mismatch: %s", what);
    end
  endtask

  // Jobs and code blocks as the stubs see them
  typedef enum int {
    FATE_DECODED,
    FATE_FAIL_UNLOADED,
    FATE_FAIL_LOADED
  } fate_e;

  class cb_item;
    int job_index;
    int cb;
    fate_e fate;
    bit pass;
    bit crc24b_ok;
    bit combined;
    bit flush_warn;
    bit reloaded;
    int iterations;
    int syndrome;
    err_e error;
    err_e sb_error;
    int items_left;
    bit started;
    bit result_sent;
    bit report_sent;
    bit formed;
    byte payload[];
  endclass

  class job_item;
    int index;
    int ue;
    int tag;
    int slot;
    int sw_tag;
    int c;
    int p;
    int kp;
    longint out_addr;
    longint status_addr;
    longint res_base;
    longint res_limit;
    err_e reject;
    bit deadline_batch;
    bit paths;
    bit hold;
    bit out_of_window;
    bit data_poison;
    bit status_poison;
    bit cpl_poison;
    bit verdict_ok;
    cb_item cbs[];
    longint accept_cycle;
    int results_left;
    int cpl_index;
    int lap_phase;
    int harq;
    int fill_phase;
    int ends_seen;
    bit accepted;
    // UCI on the job's PUSCH, its outcome as the UCI unit reports it, and when its tag drained
    bit uci;
    bit uci_complete;
    bit uci_late;
    bit uci_hold;
    longint drain_cycle;
    int clears_seen;
  endclass

  job_item jobs[$];
  job_item tag_owner[JOBS];
  job_item ue_order[UES_USED][$];

  // Memory layout per UE
  longint ring_base[UES_USED];
  int ring_size[UES_USED];
  int ue_jobs_fetched[UES_USED];
  longint next_free[UES_USED];

  function automatic longint window_base(input int ue);
    return WINDOW_BASE + longint'(ue) * WINDOW_STRIDE;
  endfunction

  function automatic longint take_space(input int ue, input longint bytes, input int align);
    longint addr = next_free[ue] + longint'($urandom_range(0, 96));
    addr = (addr + align - 1) / align * align;
    next_free[ue] = addr + bytes + 64;
    if (next_free[ue] > window_base(ue) + WINDOW_SIZE - 65536) $fatal(1, "scenario overflows the UE's window");
    return addr;
  endfunction

  // Behavioral memory: bytes, legal byte set, poisoned bytes
  byte mem[longint];
  bit legal[longint];
  bit poison[longint];
  bit cpl_poison_addr[longint];
  int unsigned slverr_results = 0;
  int unsigned slverr_cpl = 0;

  function automatic bit is_ring(input longint addr);
    for (int u = 0; u < UES_USED; u++) if (addr >= ring_base[u] && addr < ring_base[u] + 32 * ring_size[u]) return 1;
    return 0;
  endfunction

  // Scenario
  function automatic cb_item make_cb(input job_item job, input int cb, input int kind);
    cb_item item = new();
    int roll = $urandom_range(0, 99);
    item.job_index = job.index;
    item.cb = cb;
    item.fate = FATE_DECODED;
    item.pass = 1;
    item.crc24b_ok = (job.c > 1);
    item.combined = $urandom_range(0, 1);
    item.flush_warn = ($urandom_range(0, 5) == 0);
    item.reloaded = ($urandom_range(0, 3) == 0);
    item.iterations = $urandom_range(1, 8);
    item.syndrome = 0;
    item.error = ERR_NONE;
    item.sb_error = ERR_NONE;
    if (kind == 1) begin
      if (roll < 15) begin
        item.fate  = FATE_FAIL_UNLOADED;
        item.error = (roll < 5) ? ERR_LLR_READ : ERR_DEADLINE;
      end else if (roll < 30) begin
        item.fate  = FATE_FAIL_LOADED;
        item.error = (roll < 18) ? ERR_SB_READ : (roll < 20) ? ERR_LLR_READ : ERR_DEADLINE;
        if (roll < 25) item.sb_error = ERR_SB_WRITE;
      end else if (roll < 45) begin
        item.pass = 0;
        item.crc24b_ok = 0;
        item.syndrome = $urandom_range(1, 400);
        item.iterations = 8;
      end else if (roll < 55) begin
        item.sb_error = ERR_SB_WRITE;
      end
    end
    if (kind == 9) begin
      // One path per code block. Every block that reached phase 2 sends a report, also when
      // it carries an error from phase 1 or was evicted and failed later.
      case (cb % PATHS)
        // decoded, with and without a soft-buffer write error
        0: ;
        1: item.sb_error = ERR_SB_WRITE;
        // phase-1 errors handed into phase 2
        2: begin
          item.fate  = FATE_FAIL_LOADED;
          item.error = ERR_LLR_READ;
        end
        3: begin
          item.fate  = FATE_FAIL_LOADED;
          item.error = ERR_DEADLINE;
        end
        // phase-2 read and window errors, and a deadline stop in phase 2 with a write error
        4: begin
          item.fate  = FATE_FAIL_LOADED;
          item.error = ERR_SB_READ;
        end
        5: begin
          item.fate  = FATE_FAIL_LOADED;
          item.error = ERR_SB_WINDOW;
        end
        6: begin
          item.fate = FATE_FAIL_LOADED;
          item.error = ERR_DEADLINE;
          item.sb_error = ERR_SB_WRITE;
        end
        // stopped by its deadline while resident, with its hard decisions written
        7: begin
          item.error = ERR_DEADLINE;
          item.pass = 0;
          item.crc24b_ok = 0;
          item.syndrome = $urandom_range(1, 400);
        end
        // evicted, then its reload failed on a read error after a clean first load, or its
        // deadline passed in the reload pool after a first load with a write error
        8: begin
          item.fate  = FATE_FAIL_LOADED;
          item.error = ERR_SB_READ;
        end
        9: begin
          item.fate = FATE_FAIL_LOADED;
          item.error = ERR_DEADLINE;
          item.sb_error = ERR_SB_WRITE;
        end
        // lost before phase 2
        10: begin
          item.fate  = FATE_FAIL_UNLOADED;
          item.error = ERR_LLR_READ;
        end
        default: begin
          item.fate  = FATE_FAIL_UNLOADED;
          item.error = ERR_DEADLINE;
        end
      endcase
      if (item.fate != FATE_DECODED) begin
        item.iterations = 0;
        item.syndrome   = 16'hFFFF;
      end
    end
    if (job.deadline_batch && $urandom_range(0, 2) != 0) begin
      item.fate = ($urandom_range(0, 1) == 0) ? FATE_FAIL_UNLOADED : FATE_FAIL_LOADED;
      item.error = ERR_DEADLINE;
      item.pass = 0;
      item.iterations = 0;
      item.syndrome = 16'hFFFF;
    end
    if (item.fate != FATE_DECODED) begin
      item.pass = 0;
      item.crc24b_ok = 0;
      item.combined = 0;
      item.flush_warn = 0;
      item.reloaded = 0;
    end
    item.payload = new[job.p];
    foreach (item.payload[i]) item.payload[i] = byte'($urandom);
    return item;
  endfunction

  function automatic void add_job(input int ue, input int kind);
    job_item job = new();
    int roll = $urandom_range(0, 99);
    job.index = jobs.size();
    job.ue = ue;
    job.slot = $urandom_range(0, 65535);
    job.sw_tag = $urandom;
    job.c = (roll < 50) ? 1 : (roll < 85) ? $urandom_range(2, 5) : $urandom_range(6, 14);
    if (kind == 9) begin
      job.c = PATHS;
      job.paths = 1;
    end
    job.p = (roll % 3 == 0) ? $urandom_range(1, 40) : $urandom_range(41, 700);
    if ($urandom_range(0, 9) == 0) job.p = 1053;
    job.kp = 8 * job.p + ((job.c > 1) ? 24 : 0);
    job.res_base = window_base(ue);
    job.res_limit = window_base(ue) + WINDOW_SIZE;
    job.reject = ERR_NONE;
    job.harq = $urandom_range(0, HARQ_PROCS - 1);
    job.verdict_ok = ($urandom_range(0, 9) != 0);
    job.uci = ($urandom_range(0, 2) == 0);
    job.uci_complete = ($urandom_range(0, 1) == 0);
    job.uci_late = ($urandom_range(0, 1) == 0);
    job.drain_cycle = -1;
    job.out_addr = take_space(ue, longint'(job.c) * job.p, 1);
    job.status_addr = take_space(ue, 8 * longint'(job.c), 8);
    case (kind)
      2: job.reject = err_e'((roll < 30) ? ERR_GRAPH : (roll < 60) ? ERR_RESULT_RANGE : ERR_DEADLINE_RANGE);
      3: begin
        job.out_of_window = 1;
        // Straddle the limit by at least one byte, or sit wholly in another UE's window
        if ($urandom_range(0, 1) == 0 && job.c * job.p > 1) job.out_addr = job.res_limit - longint'($urandom_range(1, job.c * job.p - 1));
        else job.out_addr = window_base((ue + 1) % UES_USED) + WINDOW_SIZE - 32768 + longint'($urandom_range(0, 4096));
      end
      4: begin
        job.out_of_window = 1;
        if ($urandom_range(0, 1) == 0) job.status_addr = job.res_base - 8 * longint'($urandom_range(1, job.c));
        else job.status_addr = window_base((ue + 2) % UES_USED) + WINDOW_SIZE - 8 * longint'($urandom_range(64, 512));
      end
      5: job.data_poison = 1;
      6: job.status_poison = 1;
      7: job.cpl_poison = 1;
      8: job.deadline_batch = 1;
      default: ;
    endcase
    job.cbs = new[job.c];
    for (int cb = 0; cb < job.c; cb++) job.cbs[cb] = make_cb(job, cb, (kind == 1 || kind == 8) ? 1 : (kind == 9) ? 9 : 0);
    jobs.push_back(job);
  endfunction

  function automatic void build_scenario(input int count);
    for (int u = 0; u < UES_USED; u++) begin
      ring_base[u] = RING_BASE + longint'(u) * RING_STRIDE;
      ring_size[u] = $urandom_range(2, 7);
      next_free[u] = window_base(u) + 64;
      ue_jobs_fetched[u] = 0;
    end

    // UE 0 opens with a job held back until UE 1 has completed several jobs
    add_job(0, 0);
    jobs[0].hold = 1;
    jobs[0].verdict_ok = 1;
    for (int n = 0; n < 2 * HOLD_RELEASE_COUNT; n++) add_job(1, 0);

    // UE 4 opens with a UCI job whose tag drains only once UE 5 has completed several jobs
    add_job(4, 0);
    jobs[$].uci = 1;
    jobs[$].uci_hold = 1;
    for (int n = 0; n < 2 * HOLD_RELEASE_COUNT; n++) add_job(5, 0);
    for (int n = 0; n < count; n++) begin
      int kind = $urandom_range(0, 12);
      if (kind > 8) kind = 0;
      add_job($urandom_range(0, UES_USED - 1), kind);
      if (n % (count / PATH_JOBS) == 0) add_job($urandom_range(0, UES_USED - 1), 9);
    end

    // Two rounds that fill the pairing table, one with reports ahead of results and one the other
    // way, each with more loaded code blocks than the table has entries
    for (int phase = 1; phase <= 2; phase++) begin
      for (int n = 0; n < 2; n++) begin
        job_item job;
        add_job(2 + n, 0);
        job = jobs[$];
        job.fill_phase = phase;
        job.c = FILL_CBS;
        job.p = $urandom_range(8, 48);
        job.kp = 8 * job.p + 24;
        job.out_addr = take_space(job.ue, longint'(job.c) * job.p, 1);
        job.status_addr = take_space(job.ue, 8 * longint'(job.c), 8);
        job.cbs = new[job.c];
        for (int cb = 0; cb < job.c; cb++) begin
          job.cbs[cb] = make_cb(job, cb, 0);
          if ($urandom_range(0, 7) == 0) job.cbs[cb].sb_error = ERR_SB_WRITE;
        end
      end
    end
  endfunction

  // Expected outcome of a job
  function automatic err_e cb_record_error(input cb_item item);
    if (item.error != ERR_NONE) return item.error;
    if (item.fate != FATE_FAIL_UNLOADED) return item.sb_error;
    return ERR_NONE;
  endfunction

  function automatic bit cb_record_pass(input cb_item item);
    return item.pass && (cb_record_error(item) == ERR_NONE);
  endfunction

  function automatic bit all_decoded(input job_item job);
    foreach (job.cbs[i]) if (job.cbs[i].fate != FATE_DECODED) return 0;
    return 1;
  endfunction

  function automatic bit job_clean(input job_item job);
    foreach (job.cbs[i]) if (cb_record_error(job.cbs[i]) != ERR_NONE) return 0;
    return 1;
  endfunction

  function automatic bit any_failed(input job_item job);
    foreach (job.cbs[i]) if (!cb_record_pass(job.cbs[i])) return 1;
    return 0;
  endfunction

  function automatic err_e expected_code(input job_item job);
    if (job.reject != ERR_NONE) return job.reject;
    if (job.out_of_window) return ERR_RESULT_WRITE;
    if (job.data_poison || job.status_poison) return ERR_RESULT_WRITE;
    foreach (job.cbs[i]) if (cb_record_error(job.cbs[i]) != ERR_NONE) return cb_record_error(job.cbs[i]);
    if (any_failed(job)) return ERR_CB_FAIL;
    if (!job.verdict_ok) return ERR_TB_CRC;
    return ERR_NONE;
  endfunction

  // Legal bytes of an accepted job and its poisoned addresses
  function automatic void mark_job(input job_item job);
    for (longint a = job.out_addr; a < job.out_addr + longint'(job.c) * job.p; a++) begin
      if (a >= job.res_base && a < job.res_limit) legal[a] = 1;
    end
    for (longint a = job.status_addr; a < job.status_addr + 8 * longint'(job.c); a++) begin
      if (a >= job.res_base && a < job.res_limit) legal[a] = 1;
    end
    if (job.data_poison) poison[job.out_addr+longint'($urandom_range(0, job.c*job.p-1))] = 1;
    if (job.status_poison) poison[job.status_addr+8*longint'($urandom_range(0, job.c-1))] = 1;
  endfunction

  // Tag pool
  int tags_free[$];
  int tags_held[UES_USED];

  // Work pools of the stubs
  cb_item hd_pool[$];
  cb_item dec_pool[$];
  cb_item fail_pool[$];
  cb_item sb_pool[$];
  cb_item batch_pool[$];
  int verdict_pool[$];
  int ue1_completed = 0;
  int ue_completed[UES_USED];
  int jobs_done = 0;
  int path_jobs_done = 0;

  // Code blocks enter the stubs' pools in fetch order, with a bounded number of them part way
  // reported, as the load path and the contexts bound it in the block
  int cb_in_flight_max = 12;
  cb_item backlog[$];
  int cb_in_flight = 0;

  // A round that fills the pairing table holds back one kind of event
  int fill_go = 0;
  bit hold_results = 0;
  bit hold_reports = 0;
  int unsigned starts = 0;

  function automatic void queue_work(input job_item job);
    job.results_left = 0;
    if (job.reject != ERR_NONE) return;
    foreach (job.cbs[i]) begin
      if (job.cbs[i].fate == FATE_DECODED) job.results_left++;
      backlog.push_back(job.cbs[i]);
    end
  endfunction

  function automatic void item_sent(input cb_item item);
    item.items_left--;
    if (item.items_left == 0) cb_in_flight--;
  endfunction

  task automatic releaser();
    forever begin
      @(negedge clk);
      while (backlog.size() != 0 && cb_in_flight < cb_in_flight_max) begin
        cb_item  item = backlog[0];
        job_item job = jobs[item.job_index];
        // A block that reaches phase 2 starts only while the writer has room to pair it
        if (item.fate != FATE_FAIL_UNLOADED && !item.started) begin
          if (!sb_bus.room) break;
          sb_bus.start = 1;
          sb_bus.start_tag = TAG_W'(job.tag);
          sb_bus.start_cb = C_W'(item.cb);
          item.started = 1;
          starts++;
          @(negedge clk);
          sb_bus.start = 0;
        end
        void'(backlog.pop_front());
        cb_in_flight++;
        item.items_left = 0;
        if (item.fate == FATE_DECODED) begin
          hd_pool.push_back(item);
          dec_pool.push_back(item);
          item.items_left += 2;
        end else begin
          if (job.deadline_batch) batch_pool.push_back(item);
          else fail_pool.push_back(item);
          item.items_left++;
        end
        if (item.fate != FATE_FAIL_UNLOADED) begin
          sb_pool.push_back(item);
          item.items_left++;
        end
      end
    end
  endtask

  function automatic cb_item take_random(ref cb_item pool[$]);
    int pick = $urandom_range(0, pool.size() - 1);
    cb_item item = pool[pick];
    pool.delete(pick);
    return item;
  endfunction

  // UCI unit stub. A UCI job's tag drains at a random time, some soon after the job is taken and
  // some only after its last record. The tags of other jobs, rejected UCI jobs included, give
  // random answers, and a rejected UCI job's tag never drains.
  bit tag_drained[JOBS];
  bit tag_complete[JOBS];
  int unsigned uci_retries = 0;
  int unsigned uci_incomplete_seen = 0;
  int unsigned uci_incomplete_expected = 0;

  function automatic bit all_formed(input job_item job);
    foreach (job.cbs[i]) if (!job.cbs[i].formed) return 0;
    return 1;
  endfunction

  task automatic drain_later(input job_item job);
    if (job.uci_hold) begin
      while (ue_completed[5] < HOLD_RELEASE_COUNT) @(negedge clk);
    end else if (job.uci_late) begin
      while (!all_formed(job)) @(negedge clk);
    end
    repeat ($urandom_range(0, job.uci_late ? 600 : 200)) @(negedge clk);
    job.drain_cycle = cycle;
    tag_drained[job.tag] = 1;
  endtask

  function automatic void uci_accepted(input job_item job);
    if (job.uci && job.reject == ERR_NONE) begin
      tag_drained[job.tag]  = 0;
      tag_complete[job.tag] = job.uci_complete;
      fork
        drain_later(job);
      join_none
    end else begin
      tag_drained[job.tag]  = (job.uci && job.reject != ERR_NONE) ? 1'b0 : 1'($urandom);
      tag_complete[job.tag] = 1'($urandom);
    end
  endfunction

  always @(posedge clk) begin
    job_item job;
    uci_bus.drained  <= tag_drained[uci_bus.query_tag];
    uci_bus.complete <= tag_complete[uci_bus.query_tag];
    if (rst_n) begin
      job = tag_owner[uci_bus.query_tag];
      if (job != null && job.accepted && job.uci && job.reject == ERR_NONE)
        check(uci_bus.query_c == C_W'(job.c), $sformatf("job %0d query C %0d, expected %0d", job.index, uci_bus.query_c, job.c));
      if (uci_bus.clear_valid) begin
        job = tag_owner[uci_bus.clear_tag];
        if (job == null) begin
          errors++;
          $error("UCI clear for tag %0d with no job", uci_bus.clear_tag);
        end else begin
          check(job.uci && job.reject == ERR_NONE, $sformatf("job %0d UCI clear without UCI", job.index));
          check(tag_drained[job.tag], $sformatf("job %0d UCI clear before its tag drained", job.index));
          job.clears_seen++;
        end
      end
      if (dut.u_track.uci_retry) uci_retries++;
      if (stat_bus.ev_uci_incomplete) uci_incomplete_seen++;
    end
  end

  // Job source in fetch order
  task automatic job_driver();
    foreach (jobs[n]) begin
      job_item job = jobs[n];
      // Ring room as the job queue reserves it, with software reading every entry at once
      while (tags_free.size() == 0 || tags_held[job.ue] >= TAGS_PER_UE || tags_held[job.ue] + 1 > ring_size[job.ue] - 1) @(negedge clk);
      while (fill_go < job.fill_phase) @(negedge clk);
      repeat ($urandom_range(0, 6)) @(negedge clk);
      job.tag = tags_free.pop_front();
      tags_held[job.ue]++;
      tag_owner[job.tag] = job;
      job.cpl_index = ue_jobs_fetched[job.ue] % ring_size[job.ue];
      job.lap_phase = ((ue_jobs_fetched[job.ue] / ring_size[job.ue]) % 2 == 0) ? 1 : 0;
      ue_jobs_fetched[job.ue]++;
      if (job.cpl_poison) cpl_poison_addr[ring_base[job.ue]+32*job.cpl_index] = 1;
      ue_order[job.ue].push_back(job);
      job_bus.valid = 1;
      job_bus.err = job.reject;
      job_bus.job = '0;
      job_bus.job.tag = TAG_W'(job.tag);
      job_bus.job.ue = UE_W'(job.ue);
      job_bus.job.slot = 16'(job.slot);
      job_bus.job.desc.c = C_W'(job.c);
      job_bus.job.desc.kp = K_W'(job.kp);
      job_bus.job.desc.sw_tag = job.sw_tag;
      job_bus.job.desc.out_addr = ADDR_W'(job.out_addr);
      job_bus.job.desc.status_addr = ADDR_W'(job.status_addr);
      job_bus.job.desc.harq = HARQ_W'(job.harq);
      job_bus.job.desc.uci = job.uci;
      job_bus.job.snap.res_base = ADDR_W'(job.res_base);
      job_bus.job.snap.res_limit = ADDR_W'(job.res_limit);
      #1;
      while (!job_bus.ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      job_bus.valid = 0;
      job_bus.job = 'x;
      job.accept_cycle = cycle;
      job.accepted = 1;
      uci_accepted(job);
      if (job.reject == ERR_NONE) mark_job(job);
      queue_work(job);
    end
  endtask

  // hd stream, one CB at a time, beats of 32 bytes
  task automatic hd_driver();
    forever begin
      cb_item item;
      job_item job;
      int beats;
      while (hd_pool.size() == 0) @(negedge clk);
      item  = take_random(hd_pool);
      job   = jobs[item.job_index];
      beats = (job.p + BEAT_BYTES - 1) / BEAT_BYTES;
      for (int b = 0; b < beats; b++) begin
        int bytes = (b == beats - 1) ? job.p - b * BEAT_BYTES : BEAT_BYTES;
        if ($urandom_range(0, 3) == 0) begin
          hd_bus.valid = 0;
          repeat ($urandom_range(1, 3)) @(negedge clk);
        end
        hd_bus.valid = 1;
        hd_bus.tag = TAG_W'(job.tag);
        hd_bus.ue = UE_W'(job.ue);
        hd_bus.cb = C_W'(item.cb);
        hd_bus.last = (b == beats - 1);
        hd_bus.bytes = 6'(bytes);
        for (int i = 0; i < BEAT_BYTES; i++) hd_bus.data[i] = (i < bytes) ? item.payload[b*BEAT_BYTES+i] : 8'($urandom);
        #1;
        while (!hd_bus.ready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
      end
      hd_bus.valid = 0;
      item_sent(item);
    end
  endtask

  // Order in which the two halves of a started block came, so that both orders are seen
  int unsigned reports_first = 0;
  int unsigned results_first = 0;

  function automatic void note_half(input cb_item item, input bit report);
    if (report) begin
      item.report_sent = 1;
      if (item.result_sent) results_first++;
    end else begin
      item.result_sent = 1;
      if (item.report_sent) reports_first++;
    end
  endfunction

  task automatic drive_result(input bit decoded, input cb_item item);
    job_item job = jobs[item.job_index];
    if (decoded) begin
      dec_bus.valid = 1;
      dec_bus.tag = TAG_W'(job.tag);
      dec_bus.ue = UE_W'(job.ue);
      dec_bus.cb = C_W'(item.cb);
      dec_bus.loaded = 1;
      dec_bus.result.pass = item.pass;
      dec_bus.result.crc24b_ok = item.crc24b_ok;
      dec_bus.result.combined = item.combined;
      dec_bus.result.flush_warn = item.flush_warn;
      dec_bus.result.reloaded = item.reloaded;
      dec_bus.result.iterations = ITER_W'(item.iterations);
      dec_bus.result.syndrome = SYND_W'(item.syndrome);
      dec_bus.result.error = item.error;
      #1;
      while (!dec_bus.ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      dec_bus.valid = 0;
      note_half(item, 0);
      item_sent(item);
      job.results_left--;
      if (job.results_left == 0) verdict_pool.push_back(job.index);
    end else begin
      fail_bus.valid = 1;
      fail_bus.tag = TAG_W'(job.tag);
      fail_bus.ue = UE_W'(job.ue);
      fail_bus.cb = C_W'(item.cb);
      fail_bus.loaded = (item.fate == FATE_FAIL_LOADED);
      fail_bus.result.pass = 1'b0;
      fail_bus.result.crc24b_ok = 1'b0;
      fail_bus.result.combined = 1'b0;
      fail_bus.result.flush_warn = 1'b0;
      fail_bus.result.reloaded = 1'b0;
      fail_bus.result.iterations = ITER_W'(item.iterations);
      fail_bus.result.syndrome = SYND_W'(item.syndrome);
      fail_bus.result.error = item.error;
      #1;
      while (!fail_bus.ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      fail_bus.valid = 0;
      if (item.fate == FATE_FAIL_LOADED) note_half(item, 0);
      item_sent(item);
    end
  endtask

  task automatic dec_driver();
    forever begin
      while (dec_pool.size() == 0 || hold_results) @(negedge clk);
      repeat ($urandom_range(0, 8)) @(negedge clk);
      drive_result(1, take_random(dec_pool));
    end
  endtask

  // Scheduler fail results; a deadline batch goes out back to back in CB order
  task automatic fail_driver();
    forever begin
      while ((fail_pool.size() == 0 && batch_pool.size() == 0) || hold_results) @(negedge clk);
      if (batch_pool.size() != 0) begin
        int index = batch_pool[0].job_index;
        cb_item batch[$];
        for (int i = 0; i < batch_pool.size(); i++) begin
          if (batch_pool[i].job_index == index) begin
            batch.push_back(batch_pool[i]);
            batch_pool.delete(i);
            i--;
          end
        end
        foreach (batch[i]) drive_result(0, batch[i]);
      end else begin
        repeat ($urandom_range(0, 10)) @(negedge clk);
        drive_result(0, take_random(fail_pool));
      end
    end
  endtask

  task automatic sb_driver();
    forever begin
      cb_item  item;
      job_item job;
      while (sb_pool.size() == 0 || hold_reports) @(negedge clk);
      repeat ($urandom_range(0, 12)) @(negedge clk);
      item = take_random(sb_pool);
      job = jobs[item.job_index];
      sb_bus.valid = 1;
      sb_bus.tag = TAG_W'(job.tag);
      sb_bus.cb = C_W'(item.cb);
      sb_bus.err = item.sb_error;
      #1;
      while (!sb_bus.ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      sb_bus.valid = 0;
      note_half(item, 1);
      item_sent(item);
    end
  endtask

  // TB CRC verdicts: a job with a failed CB only ever gets a failing verdict
  task automatic verdict_driver();
    forever begin
      int pick;
      job_item job;
      while (verdict_pool.size() == 0) @(negedge clk);
      repeat ($urandom_range(0, 20)) @(negedge clk);
      pick = $urandom_range(0, verdict_pool.size() - 1);
      job  = jobs[verdict_pool[pick]];
      if (job.hold && ue1_completed < HOLD_RELEASE_COUNT) continue;
      verdict_pool.delete(pick);
      if (!all_decoded(job) || tag_owner[job.tag] != job) continue;
      verdict_bus.valid = 1;
      verdict_bus.tag = TAG_W'(job.tag);
      verdict_bus.ok = job.verdict_ok && !any_failed(job);
      @(negedge clk);
      verdict_bus.valid = 0;
    end
  endtask

  // Memory: AW, then W in AW order, then B in order after a random latency
  typedef struct {
    longint addr;
    int len;
  } aw_entry_t;
  typedef struct {
    longint due;
    bit err;
  } b_entry_t;

  aw_entry_t aw_queue[$];
  b_entry_t b_queue[$];
  int w_beat = 0;
  bit w_err = 0;
  longint w_bytes_addr[$];
  byte w_bytes_value[$];
  int max_latency = 40;

  task automatic memory_aw();
    bit seen_valid;
    logic [ADDR_W-1:0] seen_addr;
    logic [LEN_W-1:0] seen_len;
    wr_bus.aw_ready = 0;
    forever begin
      @(negedge clk);
      if (seen_valid && wr_bus.aw_ready) begin
        aw_entry_t entry;
        entry.addr = longint'(seen_addr);
        entry.len  = int'(seen_len);
        check(seen_len < 16, "burst of more than 16 beats");
        check(seen_addr[4:0] == 0, "unaligned burst address");
        check(seen_addr[11:0] + 32 * (seen_len + 1) <= 4096, "burst crosses 4 KB");
        aw_queue.push_back(entry);
      end
      wr_bus.aw_ready = ($urandom_range(0, 99) < 70);
      #1;
      seen_valid = wr_bus.aw_valid;
      seen_addr  = wr_bus.aw_addr;
      seen_len   = wr_bus.aw_len;
    end
  endtask

  task automatic memory_w();
    bit seen_valid;
    logic [DATA_W-1:0] seen_data;
    logic [STRB_W-1:0] seen_strb;
    logic seen_last;
    wr_bus.w_ready = 0;
    forever begin
      @(negedge clk);
      if (seen_valid && wr_bus.w_ready) begin
        aw_entry_t entry = aw_queue[0];
        longint beat_addr = entry.addr + 32 * w_beat;
        check(seen_last == (w_beat == entry.len), "wlast");
        for (int i = 0; i < STRB_W; i++) begin
          if (seen_strb[i]) begin
            longint a = beat_addr + i;
            if (!legal.exists(a) && !is_ring(a)) begin
              errors++;
              $error("write outside every legal range at 0x%0h", a);
            end
            if (poison.exists(a) || cpl_poison_addr.exists(a)) w_err = 1;
            w_bytes_addr.push_back(a);
            w_bytes_value.push_back(byte'(seen_data[8*i+:8]));
          end
        end
        w_beat++;
        if (seen_last) begin
          b_entry_t response;
          response.due = cycle + longint'($urandom_range(0, max_latency));
          response.err = w_err;
          if (w_err) begin
            if (is_ring(entry.addr)) begin
              slverr_cpl++;
              cpl_poison_addr.delete(entry.addr);
            end else begin
              slverr_results++;
            end
          end else begin
            foreach (w_bytes_addr[i]) mem[w_bytes_addr[i]] = w_bytes_value[i];
          end
          if (b_queue.size() != 0 && b_queue[$].due > response.due) response.due = b_queue[$].due;
          b_queue.push_back(response);
          aw_queue.pop_front();
          w_beat = 0;
          w_err  = 0;
          w_bytes_addr.delete();
          w_bytes_value.delete();
        end
      end
      wr_bus.w_ready = (aw_queue.size() != 0) && ($urandom_range(0, 99) < 75);
      #1;
      seen_valid = wr_bus.w_valid;
      seen_data  = wr_bus.w_data;
      seen_strb  = wr_bus.w_strb;
      seen_last  = wr_bus.w_last;
    end
  endtask

  task automatic memory_b();
    wr_bus.b_valid = 0;
    wr_bus.b_err   = 0;
    forever begin
      @(negedge clk);
      wr_bus.b_valid = 0;
      if (b_queue.size() != 0 && b_queue[0].due <= cycle) begin
        wr_bus.b_valid = 1;
        wr_bus.b_err   = b_queue[0].err;
        b_queue.pop_front();
      end
    end
  endtask

  // Completion monitor
  int tb_pass_expected = 0;
  int tb_fail_expected = 0;
  int cb_pass_expected = 0;
  int cb_fail_expected = 0;
  int cb_pass_seen = 0;
  int cb_fail_seen = 0;
  int deadline_expected = 0;
  int deadline_seen = 0;
  int tb_pass_seen = 0;
  int tb_fail_seen = 0;
  int result_err_seen = 0;
  int cpl_err_seen = 0;

  function automatic logic [31:0] mem_word(input longint addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = mem.exists(addr + i) ? mem[addr+i] : 8'hxx;
    return value;
  endfunction

  task automatic check_completion(input job_item job, input bit cpl_err, input int err_ue, input int err_slot);
    longint entry = ring_base[job.ue] + 32 * job.cpl_index;
    err_e code = expected_code(job);
    bit rejected = (job.reject != ERR_NONE);
    int passes = 0;
    int iterations = 0;
    logic [31:0] word1;
    string name = $sformatf("job %0d (UE %0d tag %0d)", job.index, job.ue, job.tag);
    bit uci_present = job.uci && !rejected;

    check(ue_order[job.ue].size() != 0 && ue_order[job.ue][0] == job, $sformatf("%s completed out of order", name));
    if (ue_order[job.ue].size() != 0 && ue_order[job.ue][0] == job) void'(ue_order[job.ue].pop_front());

    if (!rejected) begin
      foreach (job.cbs[i]) begin
        if (cb_record_pass(job.cbs[i])) passes++;
        if (job.cbs[i].iterations > iterations) iterations = job.cbs[i].iterations;
        if (cb_record_pass(job.cbs[i])) cb_pass_expected++;
        else cb_fail_expected++;
        if (cb_record_error(job.cbs[i]) == ERR_DEADLINE) deadline_expected++;
      end
      if (code == ERR_NONE) tb_pass_expected++;
      else tb_fail_expected++;
    end
    if (uci_present && !job.uci_complete) uci_incomplete_expected++;
    check(job.clears_seen == (uci_present ? 1 : 0), $sformatf("%s UCI cleared %0d times", name, job.clears_seen));

    // Completion entry, or the register report of its failed write
    check(cpl_err == job.cpl_poison, $sformatf("%s completion write error report", name));
    if (job.cpl_poison) begin
      check(err_ue == job.ue && err_slot == job.slot, $sformatf("%s error register UE and slot", name));
    end else begin
      word1 = 32'(job.lap_phase) | (32'(code == ERR_NONE) << 1) | (32'(!rejected && all_decoded(job) && job.verdict_ok && !any_failed(job)) << 2) |
          (32'(rejected) << 3) | (32'(uci_present) << 4) | (32'(uci_present && job.uci_complete) << 5) | (32'(code) << 8) | (32'(job.slot) << 16);
      check(mem_word(entry) === 32'(job.sw_tag), $sformatf("%s entry sw_tag", name));
      check(mem_word(entry + 4) === word1, $sformatf("%s entry word 1: 0x%08h, expected 0x%08h", name, mem_word(entry + 4), word1));
      check(mem_word(entry + 8) === (32'(job.c) | (32'(passes) << 16)), $sformatf("%s entry word 2: 0x%08h", name, mem_word(entry + 8)));
      check(mem_word(entry + 12) === 32'(iterations), $sformatf("%s entry word 3", name));
      check(mem_word(entry + 16) >= 32'(job.accept_cycle) && mem_word(entry + 16) <= 32'(cycle), $sformatf("%s entry cycle", name));
      if (uci_present)
        check(job.drain_cycle >= 0 && mem_word(entry + 16) > 32'(job.drain_cycle), $sformatf(
              "%s entry built in cycle %0d, its UCI tag drained in cycle %0d", name, mem_word(entry + 16), job.drain_cycle));
      for (int w = 5; w < 8; w++) check(mem_word(entry + 4 * w) === 0, $sformatf("%s entry word %0d", name, w));
    end
    check(stat_bus.cpl_idx[job.ue] == 16'((job.cpl_index + 1) % ring_size[job.ue]), $sformatf("%s completion index", name));
    check(job.ends_seen == (rejected ? 0 : 1), $sformatf("%s ended %0d times before its tag came free", name, job.ends_seen));

    // Records and data are all in memory by now
    if (!rejected && !job.out_of_window) begin
      foreach (job.cbs[i]) begin
        cb_item item = job.cbs[i];
        longint record = job.status_addr + 8 * i;
        longint data = job.out_addr + longint'(i) * job.p;
        logic [31:0] expected0;
        logic [31:0] expected1;
        expected0 = 32'(cb_record_pass(item)) | (32'(item.crc24b_ok) << 1) | (32'(item.combined) << 2) | (32'(item.flush_warn) << 3) | (32'(item.reloaded) << 4) |
            (32'(item.iterations) << 8) | (32'(item.syndrome & 16'hFFFF) << 16);
        expected1 = 32'(cb_record_error(item)) | (32'(i) << 16);
        if (!job.status_poison) begin
          check(mem_word(record) === expected0, $sformatf("%s CB %0d record word 0: 0x%08h, expected 0x%08h", name, i, mem_word(record), expected0));
          check(mem_word(record + 4) === expected1, $sformatf(
                "%s CB %0d record word 1: 0x%08h, expected 0x%08h", name, i, mem_word(record + 4), expected1));
        end
        if (!job.data_poison) begin
          bit same = 1;
          for (int b = 0; b < job.p; b++) begin
            if (item.fate == FATE_DECODED) begin
              if (!mem.exists(data + b) || mem[data+b] != item.payload[b]) same = 0;
            end else if (mem.exists(data + b)) begin
              same = 0;
            end
          end
          check(same, $sformatf("%s CB %0d data (%s)", name, i, (item.fate == FATE_DECODED) ? "decoded" : "not decoded"));
        end
      end
    end
  endtask

  // Status bursts that carry more than one record, seen where the status writer queues them
  int batched_bursts = 0;

  // Every record is formed once, with the halves of its own code block
  int unsigned records_formed = 0;

  task automatic record_monitor();
    forever begin
      @(negedge clk);
      if (dut.u_status.record_valid) begin
        job_item job = tag_owner[dut.u_status.record.tag];
        records_formed++;
        if (job == null || int'(dut.u_status.record.cb) >= job.c) begin
          errors++;
          $error("record for tag %0d CB %0d with no such code block", dut.u_status.record.tag, dut.u_status.record.cb);
        end else begin
          cb_item item = job.cbs[dut.u_status.record.cb];
          string  name = $sformatf("job %0d CB %0d", job.index, item.cb);
          check(!item.formed, $sformatf("%s record formed twice", name));
          item.formed = 1;
          check(dut.u_status.record.error == cb_record_error(item), $sformatf("%s record error %0h", name, dut.u_status.record.error));
          check(dut.u_status.record.pass == cb_record_pass(item), $sformatf("%s record pass", name));
          check(int'(dut.u_status.record.iterations) == item.iterations && dut.u_status.record.combined == item.combined &&
                dut.u_status.record.reloaded == item.reloaded, $sformatf(
                "%s record iterations and flags", name));
          check(dut.u_status.record.decoded == (item.fate == FATE_DECODED), $sformatf("%s record decoded", name));
        end
      end
    end
  endtask

  function automatic int table_entries();
    int n = 0;
    for (int e = 0; e < PAIR_ENTRIES; e++) if (dut.u_status.pend_valid[e]) n++;
    return n;
  endfunction

  // A fill round: once every block that could start has delivered its free half, the table is full,
  // the writer gives no room, and the next loaded block waits
  task automatic fill_round(input int phase);
    int unsigned starts_full;
    int full_cycles = 0;
    hold_results = (phase == 1);
    hold_reports = (phase == 2);
    cb_in_flight_max = 4 * FILL_CBS;
    fill_go = phase;
    do begin
      @(negedge clk);
      if (sb_bus.room || ((phase == 1) ? (sb_pool.size() != 0 || sb_bus.valid) : (dec_pool.size() != 0 || dec_bus.valid))) full_cycles = 0;
      else full_cycles++;
    end while (full_cycles < 200);
    starts_full = starts;
    check(table_entries() == PAIR_ENTRIES, $sformatf("fill round %0d: %0d entries in use, expected %0d", phase, table_entries(), PAIR_ENTRIES));
    check(backlog.size() != 0 && backlog[0].fate != FATE_FAIL_UNLOADED && !backlog[0].started, $sformatf(
          "fill round %0d: no loaded block waits for room", phase));
    repeat (100) begin
      @(negedge clk);
      check(!sb_bus.room && starts == starts_full, $sformatf("fill round %0d: room or a start while the table is full", phase));
    end
    $display("fill round %0d: %0d entries held, %0d blocks started, %0d blocks waiting", phase, table_entries(), starts_full, backlog.size());
    hold_results = 0;
    hold_reports = 0;
  endtask

  task automatic completion_monitor();
    forever begin
      @(negedge clk);
      if (dut.u_status.burst_push && dut.u_status.burst_in.records > 1) batched_bursts++;
      if (stat_bus.ev_cb_pass) cb_pass_seen++;
      if (stat_bus.ev_cb_fail) cb_fail_seen++;
      if (stat_bus.ev_deadline_abort) deadline_seen++;
      if (stat_bus.ev_tb_pass) tb_pass_seen++;
      if (stat_bus.ev_tb_fail) tb_fail_seen++;
      if (stat_bus.ev_result_write_err) result_err_seen++;
      if (stat_bus.ev_cpl_write_err) cpl_err_seen++;
      if (sb_bus.end_valid) begin
        job_item job = tag_owner[sb_bus.end_tag];
        if (job == null) begin
          errors++;
          $error("job end for tag %0d with no job", sb_bus.end_tag);
        end else begin
          job.ends_seen++;
          check(job.reject == ERR_NONE, $sformatf("job %0d was rejected and ended", job.index));
          check(sb_bus.end_ue == UE_W'(job.ue) && sb_bus.end_harq == HARQ_W'(job.harq), $sformatf("job %0d end UE and process", job.index));
          check(sb_bus.end_clean == job_clean(job), $sformatf("job %0d end clean %0d, expected %0d", job.index, sb_bus.end_clean, job_clean(job)));
          foreach (job.cbs[i]) check(job.cbs[i].formed, $sformatf("job %0d ended before the record of CB %0d", job.index, i));
        end
      end
      if (tag_bus.valid) begin
        job_item job = tag_owner[tag_bus.tag];
        if (job == null) begin
          errors++;
          $error("tag %0d released with no job", tag_bus.tag);
        end else begin
          check(tag_bus.ue == UE_W'(job.ue), "tag_free UE");
          check_completion(job, stat_bus.ev_cpl_write_err, int'(stat_bus.cpl_err_ue), int'(stat_bus.cpl_err_slot));
          tag_owner[tag_bus.tag] = null;
          tags_held[job.ue]--;
          tags_free.push_back(int'(tag_bus.tag));
          ue_completed[job.ue]++;
          if (job.ue == 1) ue1_completed++;
          if (job.hold) check(ue1_completed >= HOLD_RELEASE_COUNT, "held job completed before its release");
          jobs_done++;
          if (job.paths) path_jobs_done++;
        end
      end
    end
  endtask

  // Quiet sources
  task automatic sources_idle();
    job_bus.valid = 0;
    dec_bus.valid = 0;
    fail_bus.valid = 0;
    hd_bus.valid = 0;
    sb_bus.valid = 0;
    sb_bus.start = 0;
    sb_bus.start_tag = '0;
    sb_bus.start_cb = '0;
    verdict_bus.valid = 0;
    uci_bus.drained = 0;
    uci_bus.complete = 0;
    wr_bus.aw_ready = 0;
    wr_bus.w_ready = 0;
    wr_bus.b_valid = 0;
    wr_bus.b_err = 0;
  endtask

  initial begin
    int seed;
    int count;
    count = 400;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    max_latency = $urandom_range(10, 200);
    sources_idle();
    build_scenario(count);
    for (int t = 0; t < JOBS; t++) tags_free.push_back(t);
    for (int u = 0; u < UES; u++) begin
      cfg_bus.cpl_base[u] = (u < UES_USED) ? ADDR_W'(ring_base[u]) : '0;
      cfg_bus.cpl_size[u] = (u < UES_USED) ? 16'(ring_size[u]) : 16'd2;
    end
    repeat (4) @(negedge clk);
    rst_n = 1;

    fork
      job_driver();
      releaser();
      hd_driver();
      dec_driver();
      fail_driver();
      sb_driver();
      verdict_driver();
      memory_aw();
      memory_w();
      memory_b();
      record_monitor();
      completion_monitor();
    join_none

    for (int phase = 1; phase <= 2; phase++) begin
      int earlier_jobs;
      earlier_jobs = 0;
      foreach (jobs[n]) if (jobs[n].fill_phase < phase) earlier_jobs++;
      while (jobs_done < earlier_jobs) begin
        @(negedge clk);
        if (cycle % 20000 == 0) begin
          $display("cycle %0d: %0d of %0d jobs done, backlog %0d, in flight %0d, pools hd %0d dec %0d fail %0d sb %0d verdict %0d, room %0d", cycle,
                   jobs_done, jobs.size(), backlog.size(), cb_in_flight, hd_pool.size(), dec_pool.size(), fail_pool.size(), sb_pool.size(),
                   verdict_pool.size(), sb_bus.room);
          for (int u = 0; u < UES_USED; u++) begin
            if (ue_order[u].size() != 0) $display("  UE %0d head job %0d tag %0d", u, ue_order[u][0].index, ue_order[u][0].tag);
          end
        end
      end
      fill_round(phase);
    end

    while (jobs_done < jobs.size()) begin
      @(negedge clk);
      if (cycle % 20000 == 0) begin
        $display("cycle %0d: %0d of %0d jobs done, backlog %0d, in flight %0d, pools hd %0d dec %0d fail %0d sb %0d batch %0d verdict %0d", cycle,
                 jobs_done, jobs.size(), backlog.size(), cb_in_flight, hd_pool.size(), dec_pool.size(), fail_pool.size(), sb_pool.size(),
                 batch_pool.size(), verdict_pool.size());
        for (int u = 0; u < UES_USED; u++) begin
          if (ue_order[u].size() != 0) $display("  UE %0d head job %0d tag %0d", u, ue_order[u][0].index, ue_order[u][0].tag);
        end
      end
    end
    repeat (50) @(negedge clk);

    check(hd_pool.size() == 0 && dec_pool.size() == 0 && fail_pool.size() == 0 && sb_pool.size() == 0 && backlog.size() == 0, "stub work left over");
    check(cb_pass_seen == cb_pass_expected, $sformatf("CB pass events %0d, expected %0d", cb_pass_seen, cb_pass_expected));
    check(cb_fail_seen == cb_fail_expected, $sformatf("CB fail events %0d, expected %0d", cb_fail_seen, cb_fail_expected));
    // The deadline counter takes one event for each DEADLINE record, and for nothing else
    check(deadline_seen == deadline_expected, $sformatf("deadline events %0d, DEADLINE records %0d", deadline_seen, deadline_expected));
    check(deadline_expected != 0, "scenario has no DEADLINE record");
    check(tb_pass_seen == tb_pass_expected, $sformatf("TB pass events %0d, expected %0d", tb_pass_seen, tb_pass_expected));
    check(tb_fail_seen == tb_fail_expected, $sformatf("TB fail events %0d, expected %0d", tb_fail_seen, tb_fail_expected));
    check(result_err_seen == slverr_results, $sformatf("result write error events %0d, SLVERR responses %0d", result_err_seen, slverr_results));
    check(cpl_err_seen == slverr_cpl, $sformatf("completion write error events %0d, SLVERR responses %0d", cpl_err_seen, slverr_cpl));
    check(slverr_cpl != 0 && slverr_results != 0, "scenario has no SLVERR");
    check(batched_bursts != 0, "no status burst carried more than one record");
    check(reports_first != 0 && results_first != 0, $sformatf("pairing orders: %0d reports first, %0d results first", reports_first, results_first));
    check(uci_incomplete_seen == uci_incomplete_expected, $sformatf("UCI incomplete events %0d, expected %0d", uci_incomplete_seen,
                                                                     uci_incomplete_expected));
    check(uci_retries != 0, "no UCI job was picked before its tag drained");
    check(path_jobs_done == PATH_JOBS, $sformatf("%0d of %0d jobs with one error path per code block completed", path_jobs_done, PATH_JOBS));
    check(table_entries() == 0 && dut.u_status.blocks_open == 0, "pairing table not empty at the end");
    foreach (jobs[n]) begin
      if (jobs[n].reject == ERR_NONE) foreach (jobs[n].cbs[i]) check(jobs[n].cbs[i].formed, $sformatf("job %0d CB %0d has no record", n, i));
    end

    if (errors != 0) begin
      $display("FAIL: %0d of %0d checks failed", errors, checks);
      $fatal(1, "result writer test failed");
    end
    $display("%0d blocks paired with the report first, %0d with the result first, %0d jobs with one error path per code block", reports_first,
             results_first, path_jobs_done);
    $display("%0d UCI jobs completed with UCI incomplete, %0d picks given up for an undrained UCI tag", uci_incomplete_seen, uci_retries);
    $display("PASS: %0d jobs, %0d checks, %0d batched status bursts, %0d cycles, latency up to %0d, UES %0d", jobs.size(), checks, batched_bursts,
             cycle, max_latency, UES);
    $finish;
  end

endmodule
