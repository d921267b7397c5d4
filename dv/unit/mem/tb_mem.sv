// Unit test of the memory arbiter against a behavioral AXI memory
module tb_mem;
  import ly_pkg::*;
  import tb_axi_pkg::*;

  localparam longint WATCHDOG = 400000;
  localparam int unsigned BURSTS = 1500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic releasing = 1'b0;
  longint cycle = 0;
  int unsigned phase = 0;
  int unsigned bursts = 0;
  int unsigned issue_pct = 90;

  always #1 clk = ~clk;

  ly_rd_if desc_rd ();
  ly_rd_if llr_rd ();
  ly_rd_if sb_rd ();
  ly_wr_if sb_wr ();
  ly_wr_if res_wr ();
  ly_wr_if uci_wr ();

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [DATA_W-1:0] m_axi_wdata;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [ID_W-1:0] m_axi_rid;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  ly_mem u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .desc_rd(desc_rd),
      .llr_rd(llr_rd),
      .sb_rd(sb_rd),
      .sb_wr(sb_wr),
      .res_wr(res_wr),
      .uci_wr(uci_wr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

  tb_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

  // Requesters in ID order
  localparam int unsigned REQUESTERS = 6;
  localparam int unsigned READERS = 3;
  logic done[REQUESTERS];
  int unsigned errors[REQUESTERS];
  int unsigned max_outstanding[REQUESTERS];
  longint write_base[3];

  tb_mem_reader #(
      .QUOTA(QUOTA_RD_DESC),
      .BASE (64'h00_0000_0000)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .releasing(releasing),
      .bursts(bursts),
      .issue_pct(issue_pct),
      .port(desc_rd),
      .done(done[0]),
      .errors(errors[0]),
      .max_outstanding(max_outstanding[0])
  );

  tb_mem_reader #(
      .QUOTA(QUOTA_RD_LLR),
      .BASE (64'h01_0000_0000)
  ) u_llr (
      .clk(clk),
      .rst_n(rst_n),
      .releasing(releasing),
      .bursts(bursts),
      .issue_pct(issue_pct),
      .port(llr_rd),
      .done(done[1]),
      .errors(errors[1]),
      .max_outstanding(max_outstanding[1])
  );

  tb_mem_reader #(
      .QUOTA(QUOTA_RD_SB),
      .BASE (64'h02_0000_0000)
  ) u_sb_rd (
      .clk(clk),
      .rst_n(rst_n),
      .releasing(releasing),
      .bursts(bursts),
      .issue_pct(issue_pct),
      .port(sb_rd),
      .done(done[2]),
      .errors(errors[2]),
      .max_outstanding(max_outstanding[2])
  );

  tb_mem_writer #(
      .QUOTA(QUOTA_WR_SB)
  ) u_sb_wr (
      .clk(clk),
      .rst_n(rst_n),
      .releasing(releasing),
      .bursts(bursts),
      .issue_pct(issue_pct),
      .base(write_base[0]),
      .port(sb_wr),
      .done(done[3]),
      .errors(errors[3]),
      .max_outstanding(max_outstanding[3])
  );

  tb_mem_writer #(
      .QUOTA(QUOTA_WR_RESULT)
  ) u_res_wr (
      .clk(clk),
      .rst_n(rst_n),
      .releasing(releasing),
      .bursts(bursts),
      .issue_pct(issue_pct),
      .base(write_base[1]),
      .port(res_wr),
      .done(done[4]),
      .errors(errors[4]),
      .max_outstanding(max_outstanding[4])
  );

  tb_mem_writer #(
      .QUOTA(QUOTA_WR_UCI)
  ) u_uci_wr (
      .clk(clk),
      .rst_n(rst_n),
      .releasing(releasing),
      .bursts(bursts),
      .issue_pct(issue_pct),
      .base(write_base[2]),
      .port(uci_wr),
      .done(done[5]),
      .errors(errors[5]),
      .max_outstanding(max_outstanding[5])
  );

  // Outstanding bursts per ID on the port, counted here
  localparam int unsigned QUOTA_BY_ID[REQUESTERS] = '{QUOTA_RD_DESC, QUOTA_RD_LLR, QUOTA_RD_SB, QUOTA_WR_SB, QUOTA_WR_RESULT, QUOTA_WR_UCI};
  int unsigned port_out[REQUESTERS];
  int unsigned port_max[REQUESTERS];
  int unsigned quota_errors = 0;
  int unsigned port_r_err = 0;
  int unsigned req_r_err = 0;
  int unsigned port_b_err = 0;
  int unsigned req_b_err = 0;
  longint first_grant_cycle = -1;
  longint reset_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int id = 0; id < REQUESTERS; id++) port_out[id] = 0;
      reset_cycle <= cycle;
    end else begin
      int unsigned reads;
      int unsigned writes;
      if (m_axi_arvalid && m_axi_arready) port_out[m_axi_arid]++;
      if (m_axi_awvalid && m_axi_awready) port_out[m_axi_awid]++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) port_out[m_axi_rid]--;
      if (m_axi_bvalid && m_axi_bready) port_out[m_axi_bid]--;
      if (m_axi_rvalid && m_axi_rresp == 2'b10) port_r_err++;
      if (m_axi_bvalid && m_axi_bresp == 2'b10) port_b_err++;
      req_r_err += (desc_rd.r_valid && desc_rd.r_err) + (llr_rd.r_valid && llr_rd.r_err) + (sb_rd.r_valid && sb_rd.r_err);
      req_b_err += (sb_wr.b_valid && sb_wr.b_err) + (res_wr.b_valid && res_wr.b_err) + (uci_wr.b_valid && uci_wr.b_err);
      reads  = port_out[0] + port_out[1] + port_out[2];
      writes = port_out[3] + port_out[4] + port_out[5];
      for (int id = 0; id < REQUESTERS; id++) begin
        if (port_out[id] > QUOTA_BY_ID[id]) begin
          $error("FAIL: ID %0d has %0d bursts outstanding, quota %0d", id, port_out[id], QUOTA_BY_ID[id]);
          quota_errors++;
        end
        if (port_out[id] > port_max[id]) port_max[id] = port_out[id];
      end
      if (reads > READS_MAX || writes > WRITES_MAX) begin
        $error("FAIL: %0d reads and %0d writes outstanding", reads, writes);
        quota_errors++;
      end
      if (first_grant_cycle < 0 && (desc_rd.ar_ready || llr_rd.ar_ready || sb_rd.ar_ready || sb_wr.aw_ready || res_wr.aw_ready ||
                                    uci_wr.aw_ready))
        first_grant_cycle <= cycle - reset_cycle;
    end
  end

  // Round-robin fairness. A requester that asks while under its quota keeps asking until it is
  // granted, and in that time at most every other requester of its direction is granted once.
  logic req_valid[REQUESTERS];
  logic req_grant[REQUESTERS];
  logic req_done[REQUESTERS];
  int unsigned req_out[REQUESTERS];
  int unsigned passed_over[REQUESTERS];
  int unsigned passed_over_max[REQUESTERS];
  int unsigned fairness_errors = 0;

  assign req_valid = '{desc_rd.ar_valid, llr_rd.ar_valid, sb_rd.ar_valid, sb_wr.aw_valid, res_wr.aw_valid, uci_wr.aw_valid};
  assign req_grant = '{desc_rd.ar_valid && desc_rd.ar_ready, llr_rd.ar_valid && llr_rd.ar_ready, sb_rd.ar_valid && sb_rd.ar_ready,
                       sb_wr.aw_valid && sb_wr.aw_ready, res_wr.aw_valid && res_wr.aw_ready, uci_wr.aw_valid && uci_wr.aw_ready};
  assign req_done = '{desc_rd.r_valid && desc_rd.r_last, llr_rd.r_valid && llr_rd.r_last, sb_rd.r_valid && sb_rd.r_last, sb_wr.b_valid,
                      res_wr.b_valid, uci_wr.b_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < REQUESTERS; i++) begin
        req_out[i] = 0;
        passed_over[i] = 0;
      end
    end else begin
      for (int i = 0; i < REQUESTERS; i++) begin
        automatic int first = (i < READERS) ? 0 : READERS;
        automatic int last = (i < READERS) ? READERS : REQUESTERS;
        if (req_grant[i] || !req_valid[i] || req_out[i] >= QUOTA_BY_ID[i]) begin
          passed_over[i] = 0;
        end else begin
          for (int j = first; j < last; j++) if (j != i && req_grant[j]) passed_over[i]++;
          if (passed_over[i] > passed_over_max[i]) passed_over_max[i] = passed_over[i];
          if (passed_over[i] > last - first - 1) begin
            $error("FAIL: requester %0d passed over by %0d grants while it waits under its quota", i, passed_over[i]);
            fairness_errors++;
          end
        end
      end
      for (int i = 0; i < REQUESTERS; i++) req_out[i] = req_out[i] + req_grant[i] - req_done[i];
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic reset_for(int unsigned cycles, int unsigned next_bursts);
    @(negedge clk);
    rst_n  = 1'b0;
    bursts = next_bursts;
    repeat (cycles) @(negedge clk);
    releasing = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    releasing = 1'b0;
  endtask

  function automatic bit all_done();
    for (int i = 0; i < REQUESTERS; i++) if (!done[i]) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    int unsigned failures;
    int unsigned mismatches;
    failures = 0;
    for (int id = 0; id < REQUESTERS; id++) begin
      port_max[id] = 0;
      passed_over_max[id] = 0;
    end
    rd_err_permille = 30;
    wr_err_permille = 30;
    latency_max = 200;
    ready_pct = 60;
    write_base[0] = 64'h10_0000_0000;
    write_base[1] = 64'h11_0000_0000;
    write_base[2] = 64'h12_0000_0000;

    // First run, cut by a reset in mid-traffic
    reset_for(5, BURSTS);
    repeat (1500 + $urandom_range(0, 500)) @(posedge clk);
    if (all_done()) begin
      $display("FAIL: traffic finished before the mid-traffic reset");
      failures++;
    end

    // Second run from the first cycle after reset, checked to the end
    write_base[0] = 64'h20_0000_0000;
    write_base[1] = 64'h21_0000_0000;
    write_base[2] = 64'h22_0000_0000;
    first_grant_cycle = -1;
    reset_for(3, BURSTS);
    while (!all_done()) @(posedge clk);
    repeat (50) @(posedge clk);

    if (first_grant_cycle != 1) begin
      $display("FAIL: first grant %0d cycles after reset, expected in the first cycle", first_grant_cycle);
      failures++;
    end
    for (int i = 0; i < REQUESTERS; i++) begin
      failures += errors[i];
      $display("requester %0d: largest outstanding %0d (port %0d), quota %0d, passed over at most %0d times", i, max_outstanding[i], port_max[i],
               QUOTA_BY_ID[i], passed_over_max[i]);
      if (port_max[i] != QUOTA_BY_ID[i]) begin
        $display("FAIL: requester %0d never reached its quota, the test does not load the port", i);
        failures++;
      end
    end
    failures += quota_errors + fairness_errors;
    $display("SLVERR beats: R %0d on the port, %0d delivered; B %0d on the port, %0d delivered", port_r_err, req_r_err, port_b_err, req_b_err);
    if (port_r_err == 0 || port_b_err == 0 || port_r_err != req_r_err || port_b_err != req_b_err) begin
      $display("FAIL: SLVERR not delivered one for one");
      failures++;
    end
    mismatches = u_sb_wr.check_memory() + u_res_wr.check_memory() + u_uci_wr.check_memory();
    if (mismatches != 0) $display("FAIL: %0d written beats wrong in memory", mismatches);
    failures += mismatches;
    $display("R beats %0d, W beats %0d, cycles %0d", u_mem.r_beats, u_mem.w_beats, cycle);
    if (failures != 0) begin
      $display("FAIL: %0d errors", failures);
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
