// Job queue with its rings already enabled across reset

module tb_jobq_mut;
  import ly_pkg::*;

  localparam int WATCHDOG = 20000;
  localparam int ERRORS_MAX = 20;
  localparam longint DESC_REGION = 64'h10_0000_0000;
  localparam longint WINDOW_BASE = 64'h20_0000_0000;
  localparam int QUIET_CYCLES = 300;
  localparam int TEST_UE = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  ly_cfg_if cfg ();
  ly_stat_if stat ();
  ly_rd_if rd ();
  ly_job_if sched_job ();
  ly_job_if wr_job ();
  ly_tag_if tag_free ();
  ly_ucirec_if uci_rec ();

  ly_jobq dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .stat(stat),
      .rd(rd),
      .sched_job(sched_job),
      .wr_job(wr_job),
      .tag_free(tag_free),
      .uci_rec(uci_rec)
  );

  // No job of this bench has UCI, so the record port stays idle
  assign uci_rec.rd_valid = 1'b0;
  assign uci_rec.rd_tag   = '0;

  int errors = 0;
  int checks = 0;
  int cycle_count = 0;
  longint unsigned counter = 64'd1000;

  // Settings, as the register block holds them
  int desc_prod[UES];
  bit [31:0] words[longint];

  function automatic longint desc_base(int u);
    return DESC_REGION + 64'h10000 * u;
  endfunction

  function automatic longint sb_base(int u);
    return WINDOW_BASE + 64'h100_0000 * u;
  endfunction

  function automatic longint res_base(int u);
    return WINDOW_BASE + 64'h80_0000_0000 + 64'h100_0000 * u;
  endfunction

  always_comb begin
    cfg.enable = 1'b1;
    cfg.cycle = counter;
    cfg.deadline_horizon = 32'h4000_0000;
    for (int u = 0; u < UES; u++) begin
      cfg.ue_enable[u] = 1'b1;
      cfg.desc_base[u] = ADDR_W'(desc_base(u));
      cfg.desc_size[u] = 16'd16;
      cfg.desc_prod[u] = 16'(desc_prod[u]);
      cfg.cpl_base[u] = '0;
      cfg.cpl_size[u] = 16'd64;
      cfg.cpl_read[u] = '0;
      cfg.scale[u] = '0;
      cfg.weight[u] = 8'd1;
      cfg.sb_base[u] = ADDR_W'(sb_base(u));
      cfg.sb_limit[u] = ADDR_W'(sb_base(u) + 64'h10_0000);
      cfg.res_base[u] = ADDR_W'(res_base(u));
      cfg.res_limit[u] = ADDR_W'(res_base(u) + 64'h1_0000);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    counter <= counter + 1;
    if (cycle_count > WATCHDOG) begin
      $display("FAIL: cycle watchdog");
      $fatal(1, "watchdog");
    end
  end

  // A legal BG1 descriptor, written to the UE's ring slot
  task automatic post(int u, int slot, int unsigned sw_tag);
    longint a;
    bit [31:0] w[16];
    longint out_addr;
    longint status_addr;
    a = (desc_base(u) + 64 * slot) / 4;
    out_addr = res_base(u) + 64'h101;
    status_addr = res_base(u) + 64'h8000;
    foreach (w[i]) w[i] = '0;
    w[0] = 32'd384 | (32'd0 << 16) | (32'd8 << 20) | (32'd4 << 24) | (32'd1 << 28);
    w[1] = 32'd8448;
    w[2] = 32'd3 | (32'd1 << 8) | (32'd2 << 16) | (32'd1 << 20) | (32'd8 << 24);
    w[3] = 32'd25344;
    w[4] = 32'd9376 | (32'd9408 << 16);
    w[5] = 32'(counter + 64'd100000);
    w[6] = sw_tag;
    w[7] = 32'h1000;
    w[8] = 32'h0000_0003;
    w[9] = 32'h30;
    w[10] = out_addr[31:0];
    w[11] = 32'(out_addr[39:32]);
    w[12] = status_addr[31:0];
    w[13] = 32'(status_addr[39:32]);
    for (int i = 0; i < 16; i++) words[a+i] = w[i];
    desc_prod[u] = (slot + 1) % 16;
  endtask

  // Memory: two beats in order after a short latency
  longint reqs[$];
  int beat;
  int wait_cycles;
  int reads_seen;
  longint last_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      reqs.delete();
      beat = 0;
      wait_cycles = 0;
      rd.r_valid <= 1'b0;
    end else begin
      if (rd.ar_valid && rd.ar_ready) begin
        reqs.push_back(longint'(rd.ar_addr));
        reads_seen++;
        last_read = longint'(rd.ar_addr);
      end
      rd.r_valid <= 1'b0;
      if (reqs.size() > 0 && ++wait_cycles > 4) begin
        bit [DATA_W-1:0] data;
        longint word_addr;
        word_addr = (reqs[0] + 32 * beat) / 4;
        for (int i = 0; i < 8; i++) data[32*i+:32] = words.exists(word_addr + i) ? words[word_addr+i] : 32'h0;
        rd.r_valid <= 1'b1;
        rd.r_data <= data;
        rd.r_last <= (beat == 1);
        rd.r_err <= 1'b0;
        if (beat == 1) begin
          beat = 0;
          wait_cycles = 0;
          void'(reqs.pop_front());
        end else begin
          beat = 1;
        end
      end
    end
  end
  assign rd.ar_ready = rst_n;

  // Job ports, always ready; tags are never released here
  int jobs_seen;
  int sched_seen;
  job_t last_job;
  err_e last_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_job.ready <= 1'b0;
      sched_job.ready <= 1'b0;
    end else begin
      wr_job.ready <= 1'b1;
      sched_job.ready <= 1'b1;
      if (wr_job.valid && wr_job.ready) begin
        jobs_seen++;
        last_job = wr_job.job;
        last_err = wr_job.err;
      end
      if (sched_job.valid && sched_job.ready) sched_seen++;
    end
  end
  assign tag_free.valid = 1'b0;
  assign tag_free.tag = '0;
  assign tag_free.ue = '0;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      $display("FAIL: %s", message);
      errors++;
      if (errors >= ERRORS_MAX) $fatal(1, "FAIL: too many errors");
    end
  endtask

  task automatic start_reset();
    rst_n <= 1'b0;
    for (int u = 0; u < UES; u++) desc_prod[u] = 0;
    repeat (4) @(posedge clk);
    reads_seen = 0;
    jobs_seen = 0;
    sched_seen = 0;
    rst_n <= 1'b1;
  endtask

  // No read and no job while every enabled ring is empty
  task automatic expect_quiet(string name);
    int active;
    active = 0;
    repeat (QUIET_CYCLES) begin
      @(posedge clk);
      if (rd.ar_valid || wr_job.valid || sched_job.valid) active++;
    end
    check(active == 0 && reads_seen == 0 && jobs_seen == 0, $sformatf("%s: %0d active cycles, %0d reads, %0d jobs from empty rings", name,
                                                                     active, reads_seen, jobs_seen));
    for (int u = 0; u < UES; u++) check(stat.desc_cons[u] == 0, $sformatf("%s: UE %0d consumer index %0d", name, u, stat.desc_cons[u]));
  endtask

  // One posted descriptor gives exactly one read and one job
  task automatic expect_one_job(string name, int unsigned sw_tag);
    post(TEST_UE, 0, sw_tag);
    repeat (QUIET_CYCLES) @(posedge clk);
    check(reads_seen == 1 && last_read == desc_base(TEST_UE), $sformatf("%s: %0d reads, last at %0h", name, reads_seen, last_read));
    check(jobs_seen == 1 && sched_seen == 1, $sformatf("%s: %0d jobs to the writer, %0d to the scheduler", name, jobs_seen, sched_seen));
    if (jobs_seen == 1) begin
      check(int'(last_job.ue) == TEST_UE && last_err == ERR_NONE && last_job.desc.sw_tag == sw_tag,
            $sformatf("%s: job of UE %0d, error %s, tag %0h", name, last_job.ue, last_err.name(), last_job.desc.sw_tag));
    end
    check(stat.desc_cons[TEST_UE] == 1, $sformatf("%s: consumer index %0d", name, stat.desc_cons[TEST_UE]));
  endtask

  initial begin
    // Out of the first reset
    start_reset();
    expect_quiet("first reset");
    expect_one_job("first reset", 32'h51);

    // Reset in mid-traffic, rings left enabled
    start_reset();
    for (int slot = 0; slot < 6; slot++) post(TEST_UE, slot, 32'h60 + slot);
    repeat (12) @(posedge clk);
    start_reset();
    expect_quiet("mid-traffic reset");
    expect_one_job("mid-traffic reset", 32'h71);

    if (errors == 0) $display("PASS: tb_jobq_mut, %0d checks", checks);
    else begin
      $display("FAIL: tb_jobq_mut with %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule
