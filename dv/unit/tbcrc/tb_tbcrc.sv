// Unit testbench of ly_tbcrc: interleaved jobs, releases in flight, and a reset under traffic
module tb_tbcrc;
  import ly_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ACTIVE_MAX = (JOBS < 24) ? JOBS : 24;
  localparam int unsigned LATENCY_MAX = 12;
  localparam int unsigned VERDICT_WAIT = 40;
  localparam int RESET_CYCLES = 5;

  typedef enum int {
    WAITING,
    SENDING,
    AWAITING,
    DONE,
    ABANDONED
  } job_state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  ly_pcrc_if pcrc ();
  ly_tag_if tag_free ();
  ly_verdict_if verdict ();

  ly_tbcrc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .pcrc(pcrc),
      .tag_free(tag_free),
      .verdict(verdict)
  );

  // Jobs from the case file
  int job_c[];
  int job_payload[];
  int job_wide[];
  int job_ok[];
  int job_sent[];
  int job_release[];
  int job_first[];
  int part_cb[];
  int part_crc[];

  job_state_e job_state[];
  int job_tag[];
  int job_next[];
  int job_last_accept[];
  bit job_early[];
  int tag_job[JOBS];
  int free_due[JOBS];
  int release_job[JOBS];
  int release_cycle[JOBS];

  int errors = 0;
  int cycle = 0;
  int start_queue[$];
  int started = 0;
  int reuse_tags[$];
  int reset_at_start;
  int reset_countdown;
  int reset_cycles_left = 0;
  bit first_after_reset = 1'b0;
  int offer_job = -1;

  int cancelled = 0;
  int kills_in_flight = 0;
  int early_verdicts = 0;
  int verdicts_checked = 0;
  int verdicts_pass = 0;
  int accepted = 0;
  int offered_cycles = 0;
  int stalled_cycles = 0;
  int resets_seen = 0;

  task automatic fail(input string message);
    $display("FAIL: cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= 20) $fatal(1, "too many errors");
  endtask

  task automatic load_cases();
    string dir;
    int fd;
    int count;
    int parts;
    if (!$value$plusargs("cases=%s", dir)) begin
      $display("FAIL: no +cases directory");
      $fatal(1);
    end
    fd = $fopen({dir, "/jobs.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s/jobs.txt", dir);
      $fatal(1);
    end
    if ($fscanf(fd, "%d", count) != 1) begin
      $display("FAIL: unreadable job count");
      $fatal(1);
    end
    job_c = new[count];
    job_payload = new[count];
    job_wide = new[count];
    job_ok = new[count];
    job_sent = new[count];
    job_release = new[count];
    job_early = new[count];
    job_first = new[count];
    job_state = new[count];
    job_tag = new[count];
    job_next = new[count];
    job_last_accept = new[count];
    part_cb = new[count * C_MAX];
    part_crc = new[count * C_MAX];
    parts = 0;
    for (int j = 0; j < count; j++) begin
      if ($fscanf(fd, "%d %d %d %d %d %d", job_c[j], job_payload[j], job_wide[j], job_ok[j], job_sent[j], job_release[j]) != 6) begin
        $display("FAIL: unreadable job %0d", j);
        $fatal(1);
      end
      job_first[j] = parts;
      job_state[j] = WAITING;
      job_tag[j]   = -1;
      job_next[j]  = 0;
      for (int p = 0; p < job_sent[j]; p++) begin
        if ($fscanf(fd, "%d %h", part_cb[parts], part_crc[parts]) != 2) begin
          $display("FAIL: unreadable partial %0d of job %0d", p, j);
          $fatal(1);
        end
        parts++;
      end
    end
    $fclose(fd);
    $display("%0d jobs, %0d partials", count, parts);
  endtask

  // A tag is reused no earlier than the cycle after its release
  function automatic int pick_free_tag(input int released);
    int start;
    // Released tags are reused first, so that a job follows on a tag whose old partials were dropped in flight.
    if (reuse_tags.size() != 0 && reuse_tags[0] != released) return reuse_tags.pop_front();
    start = $urandom_range(JOBS - 1);
    for (int i = 0; i < JOBS; i++) begin
      int t;
      t = (start + i) % JOBS;
      if (tag_job[t] < 0 && free_due[t] < 0 && t != released) return t;
    end
    return -1;
  endfunction

  function automatic int pick_sending_job();
    int candidates[$];
    foreach (job_state[j]) begin
      if (job_state[j] == SENDING) candidates.push_back(j);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Reset under traffic drops every job in flight and frees every tag. Those jobs run again later.
  task automatic cancel_all();
    foreach (job_state[j]) begin
      if (job_state[j] inside {SENDING, AWAITING}) begin
        job_state[j] = WAITING;
        job_next[j]  = 0;
        start_queue.push_back(j);
        cancelled++;
      end
    end
    for (int t = 0; t < JOBS; t++) begin
      tag_job[t] = -1;
      free_due[t] = -1;
      release_job[t] = -1;
      release_cycle[t] = -1;
    end
    offer_job = -1;
    reuse_tags.delete();
  endtask

  function automatic int held_tags();
    int held;
    held = 0;
    for (int t = 0; t < JOBS; t++) held += int'(tag_job[t] >= 0);
    return held;
  endfunction

  function automatic int jobs_in(input job_state_e state);
    int count;
    count = 0;
    foreach (job_state[j]) count += int'(job_state[j] == state);
    return count;
  endfunction

  // Observe the cycle that ends at this edge, then drive the next one
  always @(posedge clk) begin
    logic running;

    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
      $fatal(1);
    end

    if (!rst_n) begin
      if (pcrc.ready) fail("pcrc ready during reset");
      if (verdict.valid) fail("verdict during reset");
    end else begin
      // Partial accepted
      if (pcrc.valid) begin
        offered_cycles++;
        if (!pcrc.ready && !first_after_reset) stalled_cycles++;
      end
      if (pcrc.valid && pcrc.ready) begin
        int j;
        j = offer_job;
        accepted++;
        job_next[j]++;
        job_last_accept[j] = cycle;
        offer_job = -1;
        if (job_next[j] == job_sent[j]) begin
          if (job_release[j] < 0) begin
            job_state[j] = AWAITING;
          end else begin
            job_state[j] = ABANDONED;
            free_due[job_tag[j]] = cycle + job_release[j];
          end
        end
      end

      // Verdict. A job released before its verdict may still get one, at the latest in the cycle of the release.
      if (verdict.valid) begin
        int j;
        j = tag_job[verdict.tag];
        if (j < 0 && release_cycle[verdict.tag] == cycle - 1) j = release_job[verdict.tag];
        if (j < 0) begin
          fail($sformatf("verdict for idle tag %0d", verdict.tag));
        end else if (!(job_state[j] == AWAITING || (job_state[j] == ABANDONED && job_sent[j] == job_c[j] && !job_early[j]))) begin
          fail($sformatf("verdict for job %0d (tag %0d) in state %s", j, verdict.tag, job_state[j].name()));
        end else begin
          if (verdict.ok != job_ok[j][0]) begin
            fail($sformatf("job %0d C=%0d P=%0d: verdict ok=%0d, expected %0d", j, job_c[j], job_payload[j], verdict.ok, job_ok[j]));
          end
          if (cycle - job_last_accept[j] > int'(LATENCY_MAX)) begin
            fail($sformatf("job %0d verdict %0d cycles after its last partial", j, cycle - job_last_accept[j]));
          end
          if (job_state[j] == AWAITING) begin
            verdicts_checked++;
            verdicts_pass += job_ok[j];
            job_state[j] = DONE;
            free_due[verdict.tag] = cycle + $urandom_range(20);
          end else begin
            early_verdicts++;
            job_early[j] = 1'b1;
          end
        end
      end

      // Missing verdicts
      foreach (job_state[j]) begin
        if (job_state[j] == AWAITING && cycle - job_last_accept[j] > int'(VERDICT_WAIT)) begin
          fail($sformatf("job %0d (tag %0d) got no verdict", j, job_tag[j]));
          job_state[j] = DONE;
        end
      end
    end
    first_after_reset = 1'b0;

    // Reset under traffic, once, a few cycles after the chosen job started
    if (cycle == RESET_CYCLES) rst_n <= 1'b1;
    running = rst_n;
    if (reset_cycles_left > 0) begin
      reset_cycles_left--;
      if (reset_cycles_left == 0) begin
        rst_n <= 1'b1;
        first_after_reset = 1'b1;
        running = 1'b1;
      end
    end else if (rst_n && started == reset_at_start && resets_seen == 0) begin
      if (reset_countdown > 0) begin
        reset_countdown--;
      end else begin
        resets_seen++;
        $display("reset at cycle %0d with %0d tags held", cycle, held_tags());
        rst_n <= 1'b0;
        reset_cycles_left = 1 + $urandom_range(3);
        cancel_all();
        running = 1'b0;
        pcrc.valid <= 1'b0;
        tag_free.valid <= 1'b0;
      end
    end

    if (running) begin
      int t;
      int released;

      // Release one tag
      released = -1;
      tag_free.valid <= 1'b0;
      for (int i = 0; i < JOBS; i++) begin
        if (free_due[i] >= 0 && free_due[i] <= cycle) begin
          tag_free.valid <= 1'b1;
          tag_free.tag <= TAG_W'(i);
          tag_free.ue <= UE_W'($urandom);
          // Partials accepted in the last ten cycles are still in the pipeline
          if (job_state[tag_job[i]] == ABANDONED && cycle - job_last_accept[tag_job[i]] < 10) kills_in_flight++;
          if (job_state[tag_job[i]] == ABANDONED || $urandom_range(1) == 0) reuse_tags.push_back(i);
          release_job[i] = tag_job[i];
          release_cycle[i] = cycle;
          free_due[i] = -1;
          tag_job[i] = -1;
          released = i;
          break;
        end
      end

      // Start a job
      t = pick_free_tag(released);
      if (t >= 0 && start_queue.size() != 0 && held_tags() < int'(ACTIVE_MAX) && !(started == reset_at_start && resets_seen == 0)) begin
        int j;
        j = start_queue.pop_front();
        job_tag[j] = t;
        job_state[j] = SENDING;
        tag_job[t] = j;
        started++;
      end

      // Offer a partial
      if (offer_job < 0 && ($urandom_range(3) != 0 || first_after_reset)) offer_job = pick_sending_job();
      if (offer_job >= 0) begin
        int p;
        p = job_first[offer_job] + job_next[offer_job];
        pcrc.valid <= 1'b1;
        pcrc.tag <= TAG_W'(job_tag[offer_job]);
        pcrc.cb <= C_W'(part_cb[p]);
        pcrc.c <= C_W'(job_c[offer_job]);
        pcrc.payload_bits <= K_W'(job_payload[offer_job]);
        pcrc.tbcrc24 <= job_wide[offer_job][0];
        // Bits above a CRC16 carry no meaning and get random values
        pcrc.crc <= job_wide[offer_job] != 0 ? 24'(part_crc[p]) : {8'($urandom), 16'(part_crc[p])};
      end else begin
        pcrc.valid <= 1'b0;
        pcrc.crc   <= 24'($urandom);
      end
    end
  end

  initial begin
    load_cases();
    for (int t = 0; t < JOBS; t++) begin
      tag_job[t] = -1;
      free_due[t] = -1;
      release_job[t] = -1;
      release_cycle[t] = -1;
    end
    for (int j = 0; j < job_c.size(); j++) start_queue.push_back(j);
    reset_at_start = job_c.size() / 3 + $urandom_range(job_c.size() / 3);
    reset_countdown = $urandom_range(30);
    pcrc.valid = 1'b0;
    pcrc.tag = '0;
    pcrc.cb = '0;
    pcrc.c = '0;
    pcrc.payload_bits = '0;
    pcrc.tbcrc24 = 1'b0;
    pcrc.crc = '0;
    tag_free.valid = 1'b0;
    tag_free.tag = '0;
    tag_free.ue = '0;
    do @(negedge clk); while (start_queue.size() != 0 || jobs_in(SENDING) != 0 || jobs_in(AWAITING) != 0 || held_tags() != 0);
    repeat (20) @(negedge clk);

    if (resets_seen != 1) fail("the reset under traffic did not happen");
    if (stalled_cycles != 0) fail($sformatf("%0d cycles of backpressure", stalled_cycles));
    if (jobs_in(DONE) + jobs_in(ABANDONED) != job_c.size() || jobs_in(DONE) != verdicts_checked) begin
      fail($sformatf("%0d verdicts for %0d done jobs, %0d abandoned, of %0d", verdicts_checked, jobs_in(DONE), jobs_in(ABANDONED), job_c.size()));
    end
    if (kills_in_flight == 0) fail("no tag was released with partials in flight");
    if (verdicts_pass == 0 || verdicts_pass == verdicts_checked) fail("verdicts were not checked both ways");
    $display("%0d verdicts checked (%0d ok), %0d jobs released early (%0d with partials in flight, %0d verdicts before the release)",
             verdicts_checked, verdicts_pass, jobs_in(ABANDONED), kills_in_flight, early_verdicts);
    $display("%0d jobs rerun after the reset", cancelled);
    $display("%0d partials accepted in %0d offered cycles, %0d stalled", accepted, offered_cycles, stalled_cycles);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
