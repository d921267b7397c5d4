// Unit test of phase 2 and the HARQ pointer table, through the memory arbiter
// into a behavioral AXI memory, with a fake staging buffer and context bank
module tb_harq;
  import ly_pkg::*;
  import tb_axi_pkg::*;

  localparam longint WATCHDOG = 400000;
  localparam int ERRORS_MAX = 20;
  localparam int unsigned APP_ADDR_W = $clog2(COLS_MAX * FOLD_MAX);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned failures = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d, block state %0d, columns %0d, reads idle %0d, writes idle %0d, issued %0d of %0d", cycle, u_dut.state,
               u_dut.u_col.state, u_dut.rd_idle, u_dut.wr_idle, u_dut.issue_word, u_dut.words_app);
      $fatal(1, "watchdog");
    end
    if (failures >= ERRORS_MAX) $fatal(1, "FAIL: too many errors");
  end

  ly_cb_if phase2 ();
  ly_cb_if loaded ();
  ly_stage_if stage ();
  ly_rd_if sb_rd ();
  ly_wr_if sb_wr ();
  ly_load_if load ();
  ly_sbdone_if sbdone ();
  ly_harq_lookup_if lookup ();
  ly_ctl_if ctl ();
  ly_rd_if desc_rd ();
  ly_rd_if llr_rd ();
  ly_wr_if res_wr ();
  ly_wr_if uci_wr ();

  ly_harq u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase2(phase2),
      .loaded(loaded),
      .stage(stage),
      .rd(sb_rd),
      .wr(sb_wr),
      .load(load),
      .sbdone(sbdone),
      .lookup(lookup),
      .ctl(ctl)
  );

  // Memory side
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

  assign desc_rd.ar_valid = 1'b0;
  assign desc_rd.ar_addr = '0;
  assign desc_rd.ar_len = '0;
  assign llr_rd.ar_valid = 1'b0;
  assign llr_rd.ar_addr = '0;
  assign llr_rd.ar_len = '0;
  assign res_wr.aw_valid = 1'b0;
  assign res_wr.aw_addr = '0;
  assign res_wr.aw_len = '0;
  assign res_wr.w_valid = 1'b0;
  assign res_wr.w_data = '0;
  assign res_wr.w_strb = '0;
  assign res_wr.w_last = 1'b0;
  assign uci_wr.aw_valid = 1'b0;
  assign uci_wr.aw_addr = '0;
  assign uci_wr.aw_len = '0;
  assign uci_wr.w_valid = 1'b0;
  assign uci_wr.w_data = '0;
  assign uci_wr.w_strb = '0;
  assign uci_wr.w_last = 1'b0;

  ly_mem u_arbiter (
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

  tb_axi_mem u_memory (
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

  // Staging buffers: unwritten words read as zero, data two cycles after the address
  logic [DATA_W-1:0] stage_mem  [STAGE_BUFFERS][longint];
  logic [DATA_W-1:0] stage_pipe;

  always @(posedge clk) begin
    stage_pipe <= (stage.rd_en && stage_mem[stage.buffer].exists(longint'(stage.addr))) ? stage_mem[stage.buffer][longint'(stage.addr)] : '0;
    stage.data <= stage_pipe;
  end

  // Fake context bank
  logic [LANES*APP_W-1:0] ctx_mem[longint];
  int unsigned done_count;
  dec_cfg_t done_cfg;
  cb_t done_cb;
  longint done_cycle;

  always @(posedge clk) begin
    if (rst_n && load.we) ctx_mem[longint'(load.addr)] = load.data;
    if (rst_n && load.done) begin
      done_count++;
      done_cfg   = load.cfg;
      done_cb    = load.cb;
      done_cycle = cycle;
    end
  end

  // Soft-buffer done reports, taken with random backpressure
  typedef struct {
    int unsigned tag;
    int unsigned cb;
    int unsigned err;
  } report_t;

  report_t expected_reports[$];
  int unsigned report_count = 0;
  longint report_cycle;

  // Pairing room of the result writer: a first load holds room until its report is taken.
  // One block's worth is far less than the writer has, so that the wait for room is exercised.
  localparam int unsigned PAIR_ROOM = 1;
  bit room_closed = 0;
  int unsigned pair_open = 0;
  int unsigned starts = 0;
  int unsigned room_waits = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_open = 0;
    end else begin
      if (sbdone.start) begin
        pair_open++;
        starts++;
        if (!sbdone.room) begin
          $display("FAIL: a first load started without room");
          failures++;
        end
      end
      if (sbdone.valid && sbdone.ready) pair_open--;
      if (phase2.valid && !phase2.cb.reload && !sbdone.room) room_waits++;
    end
    sbdone.room <= !rst_n || (pair_open < PAIR_ROOM && !room_closed);
  end

  // Lookups at a job's start, as the scheduler makes them before the job's
  // first block. A block handed over right after a reset has none.
  localparam int LOOKUP_ANSWER = 3;
  bit looked_up[JOBS];
  int start_lookups;
  int start_flushes;

  initial lookup.req_valid = 1'b0;

  task automatic start_lookup(input cb_t cb, input int unsigned exp_flush);
    if (looked_up[cb.tag]) return;
    looked_up[cb.tag] = 1;
    if (!rst_n) return;
    @(negedge clk);
    lookup.req_valid = 1'b1;
    lookup.req_tag = cb.tag;
    lookup.req_ue = cb.ue;
    lookup.req_harq = cb.harq;
    lookup.req_shape = '{
        ndi: cb.ndi,
        bg2: cb.bg2,
        zc: cb.zc,
        c: cb.c,
        ncb: cb.ncb,
        sb_base: cb.sb_base[ADDR_W-1:5],
        sb_offset: cb.sb_offset[31:5],
        sb_format: cb.sb_format
    };
    @(negedge clk);
    lookup.req_valid = 1'b0;
    repeat (LOOKUP_ANSWER - 1) @(negedge clk);
    if (lookup.rsp_valid !== 1'b1 || lookup.rsp_tag !== cb.tag || lookup.rsp_flush !== exp_flush[0]) begin
      $display("FAIL: start lookup of tag %0d answered valid %0d tag %0d flush %0d, expected flush %0d", cb.tag, lookup.rsp_valid,
               lookup.rsp_tag, lookup.rsp_flush, exp_flush);
      failures++;
    end
    start_lookups++;
    if (lookup.rsp_flush === 1'b1) start_flushes++;
  endtask

  // Job ends, as the result writer gives them once the job's reports are in
  initial sbdone.end_valid = 1'b0;

  task automatic end_job(input int fd);
    int unsigned tag;
    int unsigned ue;
    int unsigned harq;
    int unsigned clean;
    bit waiting;
    void'($fscanf(fd, "%h %h %h %h", tag, ue, harq, clean));
    // The writer ends a job only once every block of it has left phase 2 and reported
    do begin
      waiting = (u_dut.state != u_dut.IDLE);
      foreach (expected_reports[i]) if (expected_reports[i].tag == tag) waiting = 1;
      if (waiting) @(posedge clk);
    end while (waiting);
    repeat ($urandom_range(1, 8)) @(negedge clk);
    sbdone.end_valid = 1'b1;
    sbdone.end_tag = TAG_W'(tag);
    sbdone.end_ue = UE_W'(ue);
    sbdone.end_harq = HARQ_W'(harq);
    sbdone.end_clean = clean[0];
    @(negedge clk);
    sbdone.end_valid = 1'b0;
    looked_up[tag] = 0;
    // The scheduler starts the next job on the process only after this job's completion
    repeat (4) @(negedge clk);
  endtask

  always @(posedge clk) begin
    sbdone.ready <= ($urandom % 100) < 60;
    loaded.ready <= ($urandom % 100) < 70;
    if (rst_n && sbdone.valid && sbdone.ready) begin
      report_count++;
      report_cycle = cycle;
      if (expected_reports.size() == 0) begin
        $display("FAIL: unexpected soft-buffer report for tag %0d cb %0d", sbdone.tag, sbdone.cb);
        failures++;
      end else begin
        report_t head;
        head = expected_reports.pop_front();
        if (sbdone.tag !== TAG_W'(head.tag) || sbdone.cb !== C_W'(head.cb) || sbdone.err !== err_e'(head.err)) begin
          $display("FAIL: soft-buffer report tag %0d cb %0d err %h, expected tag %0d cb %0d err %h", sbdone.tag, sbdone.cb, sbdone.err, head.tag,
                   head.cb, head.err);
          failures++;
        end
      end
    end
  end

  // Every soft-buffer AW, for the guard check
  longint aw_lo[$];
  longint aw_hi[$];

  always @(posedge clk) begin
    if (rst_n && sb_wr.aw_valid && sb_wr.aw_ready) begin
      aw_lo.push_back(longint'(sb_wr.aw_addr));
      aw_hi.push_back(longint'(sb_wr.aw_addr) + (longint'(sb_wr.aw_len) + 1) * 32);
    end
  end

  // Bursts open on the manager port, to show that a reset cuts real traffic
  int unsigned port_reads;
  int unsigned port_writes;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_reads  = 0;
      port_writes = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) port_reads++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) port_reads--;
      if (m_axi_awvalid && m_axi_awready) port_writes++;
      if (m_axi_bvalid && m_axi_bready) port_writes--;
    end
  end

  // While reset is low nothing is offered or accepted on any port
  int unsigned reset_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n && cycle > 0) begin
      reset_cycles++;
      if (phase2.ready !== 1'b0 || loaded.valid !== 1'b0 || sbdone.valid !== 1'b0 || load.we !== 1'b0 || load.done !== 1'b0
          || sb_rd.ar_valid !== 1'b0 || sb_wr.aw_valid !== 1'b0 || sb_wr.w_valid !== 1'b0 || m_axi_arvalid !== 1'b0
          || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_rready !== 1'b0 || m_axi_bready !== 1'b0) begin
        $display("FAIL: a valid or ready is high in reset at cycle %0d", cycle);
        failures++;
      end
    end
  end

  // Soft-buffer beats requested on the port while a block is in phase 2
  longint beats_read;
  longint beats_written;

  always @(posedge clk) begin
    if (sb_rd.ar_valid && sb_rd.ar_ready) beats_read += longint'(sb_rd.ar_len) + 1;
    if (sb_wr.aw_valid && sb_wr.aw_ready) beats_written += longint'(sb_wr.aw_len) + 1;
  end

  // Stream rate while the block streams, and reads held back by a write
  longint stream_cycles;
  longint stream_words;
  longint overlap_waits;

  always @(posedge clk) begin
    // From the first word on, so that the wait for the first read beat is not counted
    if (u_dut.state == u_dut.STREAM && (stream_words != 0 || u_dut.issue)) stream_cycles++;
    if (u_dut.issue) stream_words++;
    if (u_dut.u_rd.want && u_dut.u_rd.in_window && u_dut.u_rd.overlap) overlap_waits++;
  end

  logic abort_now;
  longint reads_left_at_stop;
  logic [BUF_W-1:0] abort_buffer;
  logic stray_abort;
  int unsigned stray_turn;
  logic release_pending;

  // Deadline stops of the buffers still in phase 1 come and go while a block is in phase 2
  for (genvar b = 0; b < STAGE_BUFFERS; b++) begin : g_abort
    assign ctl.abort_stage[b] = (abort_now && abort_buffer == BUF_W'(b)) || (stray_abort && abort_buffer != BUF_W'(b));
  end

  // Context index of the block, global, on every column write and the load done
  logic [GCTX_W-1:0] block_ctx;
  int unsigned ctx_errors;

  always @(posedge clk) begin
    if (rst_n && (load.we || load.done) && load.ctx !== block_ctx) ctx_errors++;
  end

  task automatic run_block(input int fd, input logic [BUF_W-1:0] stage_buffer);
    longint field[28];
    int unsigned count;
    longint word_index;
    logic [DATA_W-1:0] word;
    string label;
    int unsigned exp_err;
    int unsigned exp_layers;
    int unsigned exp_done;
    int unsigned exp_report;
    int unsigned exp_report_err;
    int unsigned exp_combined;
    int unsigned exp_flush;
    int unsigned exp_reloaded;
    int unsigned exp_read_beats;
    int unsigned exp_write_beats;
    logic [LANES*APP_W-1:0] app_word;
    longint app_addr;
    cb_t cb;
    bit block_loaded;
    longint accept_cycle;
    int unsigned mismatches;
    bit after_reset;

    for (int i = 0; i < 28; i++) void'($fscanf(fd, "%h", field[i]));
    cb = '0;
    cb.tag = TAG_W'(field[0]);
    cb.ue = UE_W'(field[1]);
    cb.cb = C_W'(field[2]);
    cb.last = field[3][0];
    cb.reload = field[4][0];
    cb.bg2 = field[5][0];
    cb.zc = ZC_W'(field[6]);
    cb.fold = FOLD_W'(field[7]);
    cb.kp = K_W'(field[8]);
    cb.filler = K_W'(field[9]);
    cb.ncb = NCB_W'(field[10]);
    cb.c = C_W'(field[11]);
    cb.fill_end = NCB_W'(field[12]);
    cb.sb_addr = ADDR_W'(field[13]);
    cb.sb_offset = 32'(field[14]);
    cb.sb_base = ADDR_W'(field[15]);
    cb.sb_limit = ADDR_W'(field[16]);
    cb.harq = HARQ_W'(field[17]);
    cb.ndi = field[18][0];
    cb.iter_cap = ITER_W'(field[19]);
    cb.sb_format = field[25][0];
    cb.combined = field[26][0];
    cb.sb_lost = field[27][0];

    // Staging contents
    stage_mem[stage_buffer].delete();
    void'($fscanf(fd, "%s", label));
    void'($fscanf(fd, "%h", count));
    for (int unsigned i = 0; i < count; i++) begin
      void'($fscanf(fd, "%h %h", word_index, word));
      stage_mem[stage_buffer][word_index] = word;
    end

    // Expected outcome
    void'($fscanf(fd, "%s", label));
    void'($fscanf(fd, "%h %h %h %h %h %h %h %h %h %h", exp_err, exp_layers, exp_done, exp_report, exp_report_err, exp_combined, exp_flush,
                  exp_reloaded, exp_read_beats, exp_write_beats));
    if (exp_report != 0) expected_reports.push_back('{tag: int'(cb.tag), cb: int'(cb.cb), err: exp_report_err});
    if (!cb.reload && field[23] == 0) start_lookup(cb, exp_flush);

    // Hand the block over, in the first cycle after reset when one is pending
    ctx_mem.delete();
    done_count = 0;
    stream_cycles = 0;
    stream_words = 0;
    overlap_waits = 0;
    beats_read = 0;
    beats_written = 0;
    // Deadline stops: 1 some cycles into phase 2, 2 while the block is held back at a full
    // pairing table, 3 in the cycle the block is taken with the last place free, 4 once the
    // block's third soft-buffer read burst has gone out
    if (field[21] == 2) begin
      room_closed = 1'b1;
      @(negedge clk);
    end
    @(negedge clk);
    phase2.valid = 1'b1;
    phase2.cb = cb;
    phase2.buffer = stage_buffer;
    block_ctx = GCTX_W'($urandom_range(0, CTX_ALL - 1));
    block_loaded = 1'b0;
    stray_turn++;
    phase2.ctx = block_ctx;
    ctx_errors = 0;
    phase2.err = err_e'(field[20]);
    abort_buffer = stage_buffer;
    if (field[21] == 3) begin
      if (!sbdone.room) begin
        $display("FAIL: no pairing room for the deadline stop in the cycle of the handoff");
        failures++;
      end
      abort_now = 1'b1;
    end
    if (field[21] == 2) begin
      fork
        begin
          repeat (20) @(negedge clk);
          abort_now = 1'b1;
          repeat (20) @(negedge clk);
          if (phase2.ready !== 1'b0 || sbdone.start !== 1'b0) begin
            $display("FAIL: a first load was taken at a full pairing table");
            failures++;
          end
          room_closed = 1'b0;
        end
      join_none
    end
    after_reset = release_pending;
    if (release_pending) begin
      rst_n = 1'b1;
      release_pending = 1'b0;
    end
    @(posedge clk);
    if (after_reset && !phase2.ready) begin
      $display("FAIL: phase 2 not taken in the first cycle after reset");
      failures++;
    end
    while (!phase2.ready) @(posedge clk);
    accept_cycle = cycle;
    if (field[23] == 0 && sbdone.start !== exp_report[0]) begin
      $display("FAIL: block tag %0d cb %0d start %0d, expected %0d", cb.tag, cb.cb, sbdone.start, exp_report);
      failures++;
    end
    @(negedge clk);
    phase2.valid = 1'b0;

    // Reset in mid-traffic: nothing of this block is checked
    if (field[23] != 0) begin
      repeat (field[23]) @(negedge clk);
      if (u_dut.state == u_dut.IDLE || port_reads + port_writes == 0) begin
        $display("FAIL: the reset did not fall in the middle of phase 2 (state %0d, %0d reads and %0d writes open)", u_dut.state, port_reads,
                 port_writes);
        failures++;
      end
      $display("reset in phase 2 of tag %0d with %0d reads and %0d writes open on the port", cb.tag, port_reads, port_writes);
      rst_n = 1'b0;
      repeat (4) @(negedge clk);
      expected_reports.delete();
      for (int t = 0; t < JOBS; t++) looked_up[t] = 0;
      release_pending = 1'b1;
      void'($fscanf(fd, "%s", label));
      void'($fscanf(fd, "%h", count));
      return;
    end

    reads_left_at_stop = -1;
    fork
      begin
        if (field[21] == 1 || field[21] == 4) begin
          int unsigned bursts;
          if (field[21] == 1) begin
            repeat (40) @(posedge clk);
          end else begin
            bursts = 0;
            while (bursts < 3) begin
              @(posedge clk);
              if (sb_rd.ar_valid && sb_rd.ar_ready) bursts++;
            end
          end
          abort_now = 1'b1;
          // Beats the stopped block still had to read, sampled in the cycle the stop is seen
          do @(posedge clk); while (!u_dut.stop);
          reads_left_at_stop = longint'(u_dut.u_rd.left);
        end else if (field[21] == 0 && stray_turn % 2 == 1) begin
          repeat (30) @(posedge clk);
          if (!block_loaded) stray_abort = 1'b1;
          repeat (20) @(posedge clk);
          stray_abort = 1'b0;
        end
      end
      begin
        do @(posedge clk); while (!(loaded.valid && loaded.ready));
        block_loaded = 1'b1;
      end
    join_any
    while (!(loaded.valid && loaded.ready)) @(posedge clk);
    @(negedge clk);
    abort_now = 1'b0;
    stray_abort = 1'b0;

    if (loaded.ctx !== block_ctx || ctx_errors != 0) begin
      $display("FAIL: block tag %0d cb %0d loaded into context %0d, expected %0d, with %0d column writes to another context", cb.tag, cb.cb,
               loaded.ctx, block_ctx, ctx_errors);
      failures++;
    end
    if (loaded.err !== err_e'(exp_err) || loaded.cb.tag !== cb.tag || loaded.cb.cb !== cb.cb || loaded.buffer !== stage_buffer) begin
      $display("FAIL: block tag %0d cb %0d loaded with err %h, expected %h", cb.tag, cb.cb, loaded.err, exp_err);
      failures++;
    end
    if (loaded.cb.combined !== exp_combined[0] || loaded.cb.flush_warn !== exp_flush[0] || loaded.cb.reloaded !== exp_reloaded[0]) begin
      $display("FAIL: block tag %0d cb %0d loaded with combined %0d flush %0d reloaded %0d, expected %0d %0d %0d", cb.tag, cb.cb,
               loaded.cb.combined, loaded.cb.flush_warn, loaded.cb.reloaded, exp_combined, exp_flush, exp_reloaded);
      failures++;
    end
    if (exp_err == 0 && (beats_read != exp_read_beats || beats_written != exp_write_beats)) begin
      $display("FAIL: block tag %0d cb %0d read %0d and wrote %0d soft-buffer beats, expected %0d and %0d", cb.tag, cb.cb, beats_read,
               beats_written, exp_read_beats, exp_write_beats);
      failures++;
    end
    if (done_count != exp_done) begin
      $display("FAIL: block tag %0d cb %0d gave %0d load done pulses, expected %0d", cb.tag, cb.cb, done_count, exp_done);
      failures++;
    end
    if (exp_done != 0 && int'(done_cfg.layers) != exp_layers) begin
      $display("FAIL: block tag %0d cb %0d layers %0d, expected %0d", cb.tag, cb.cb, done_cfg.layers, exp_layers);
      failures++;
    end
    if (exp_done != 0 && (done_cb.tag !== cb.tag || done_cb.cb !== cb.cb || done_cb.combined !== exp_combined[0]
        || done_cb.flush_warn !== exp_flush[0] || done_cb.reloaded !== exp_reloaded[0])) begin
      $display("FAIL: block tag %0d cb %0d load done with tag %0d cb %0d combined %0d flush %0d", cb.tag, cb.cb, done_cb.tag, done_cb.cb,
               done_cb.combined, done_cb.flush_warn);
      failures++;
    end

    // Context columns
    void'($fscanf(fd, "%s", label));
    void'($fscanf(fd, "%h", count));
    mismatches = 0;
    for (int unsigned i = 0; i < count; i++) begin
      void'($fscanf(fd, "%h %h", app_addr, app_word));
      if (!ctx_mem.exists(app_addr) || ctx_mem[app_addr] !== app_word) begin
        if (mismatches < 3) $display("FAIL: block tag %0d cb %0d APP word %0d wrong", cb.tag, cb.cb, app_addr);
        mismatches++;
      end
    end
    if (exp_done != 0 && ctx_mem.num() != count) begin
      $display("FAIL: block tag %0d cb %0d wrote %0d APP words, expected %0d", cb.tag, cb.cb, ctx_mem.num(), count);
      mismatches++;
    end
    failures += mismatches;

    // A deadline stop that falls while soft-buffer reads are still to be issued
    if (field[24] == 2) begin
      $display("deadline stop of tag %0d with %0d soft-buffer beats still to read", cb.tag, reads_left_at_stop);
      if (reads_left_at_stop <= 0) begin
        $display("FAIL: the stop left no soft-buffer read to issue, the case does not test it");
        failures++;
      end
    end

    // Reads that had to wait for a write of the same beats
    if (field[24] == 1) begin
      $display("reload of tag %0d: soft-buffer reads held back by an open write in %0d cycles", cb.tag, overlap_waits);
      if (overlap_waits == 0) begin
        $display("FAIL: no read of the reload met an open write, the case does not test the wait");
        failures++;
      end
    end

    // Stream rate with an ideal memory
    if (field[22] == 1) begin
      $display("phase 2 of tag %0d (%0d-bit soft buffer): %0d words in %0d streaming cycles (%0d positions a cycle), %0d cycles from handoff to load done, %0d beats read and %0d written",
               cb.tag, cb.sb_format ? 4 : 8, stream_words, stream_cycles, (32 * stream_words) / (stream_cycles == 0 ? 1 : stream_cycles),
               done_cycle - accept_cycle, beats_read, beats_written);
      if (stream_words != stream_cycles) begin
        $display("FAIL: the stream did not keep 32 positions a cycle with an ideal memory");
        failures++;
      end
    end

    // Phase-2 duration at a fixed memory latency
    if (field[22] == 2) begin
      longint free_cycle;
      while (!phase2.ready) @(posedge clk);
      free_cycle = cycle;
      while (expected_reports.size() != 0) @(posedge clk);
      $display(
          "phase 2 of a BG%0d Zc %0d block, %0d-bit soft buffer, L_old %0d, L_new %0d, %0d-cycle memory latency: %0d cycles to load done, %0d until the next block can start, %0d to the soft-buffer report, %0d beats read and %0d written",
          cb.bg2 ? 2 : 1, cb.zc, cb.sb_format ? 4 : 8, u_dut.fill_old, u_dut.fill_new, latency_min, done_cycle - accept_cycle,
          free_cycle - accept_cycle, report_cycle - accept_cycle, beats_read, beats_written);
    end
  endtask

  task automatic drain_reports();
    while (expected_reports.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  initial begin
    int fd;
    string cases;
    string command;
    int unsigned blocks;
    logic [BUF_W-1:0] stage_buffer;

    if (!$value$plusargs("cases=%s", cases)) begin
      $display("FAIL: no +cases");
      $fatal(1, "FAIL");
    end
    fd = $fopen({cases, "/harq_cases.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open the cases in %s", cases);
      $fatal(1, "FAIL");
    end
    phase2.valid = 1'b0;
    abort_now = 1'b0;
    abort_buffer = '0;
    stray_abort = 1'b0;
    stray_turn = 0;
    block_ctx = '0;
    ctx_errors = 0;
    release_pending = 1'b0;
    stage_buffer = '0;
    blocks = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    while ($fscanf(
        fd, "%s", command
    ) == 1) begin
      if (command == "end") break;
      if (command == "knob") begin
        void'($fscanf(fd, "%h %h %h %h %h", latency_min, latency_max, ready_pct, b_extra, resp_gap_pct));
      end else if (command == "err_add") begin
        err_range_t  range;
        int unsigned write;
        void'($fscanf(fd, "%h %h %h", range.lo, range.hi, write));
        range.write = write[0];
        err_ranges.push_back(range);
      end else if (command == "err_clear") begin
        err_ranges.delete();
      end else if (command == "drain") begin
        drain_reports();
      end else if (command == "end_job") begin
        end_job(fd);
      end else if (command == "cb") begin
        run_block(fd, stage_buffer);
        stage_buffer = (int'(stage_buffer) + 1 == STAGE_BUFFERS) ? '0 : stage_buffer + 1'b1;
        blocks++;
      end else if (command == "guard") begin
        longint lo;
        longint hi;
        void'($fscanf(fd, "%h %h", lo, hi));
        drain_reports();
        foreach (aw_lo[i]) begin
          if (aw_lo[i] < hi && lo < aw_hi[i]) begin
            $display("FAIL: soft-buffer write at %h reached outside the window", aw_lo[i]);
            failures++;
          end
        end
      end else if (command == "mem") begin
        int unsigned count;
        longint beat_addr;
        logic [DATA_W-1:0] word;
        logic [31:0] mask;
        int unsigned bad;
        drain_reports();
        void'($fscanf(fd, "%h", count));
        bad = 0;
        for (int unsigned i = 0; i < count; i++) begin
          logic [DATA_W-1:0] stored;
          void'($fscanf(fd, "%h %h %h", beat_addr, word, mask));
          stored = read_beat(beat_addr);
          for (int k = 0; k < 32; k++) begin
            if (mask[k] && stored[8*k+:8] !== word[8*k+:8]) bad++;
          end
        end
        if (bad != 0) begin
          $display("FAIL: %0d soft-buffer bytes wrong in memory", bad);
          failures++;
        end
      end else begin
        $display("FAIL: unknown case line %s", command);
        failures++;
        break;
      end
    end
    drain_reports();
    $display("%0d blocks, %0d soft-buffer reports, %0d first loads, %0d cycles waiting for pairing room, %0d cycles in reset", blocks, report_count,
             starts, room_waits, reset_cycles);
    $display("%0d jobs looked up at their start, %0d of them flushed", start_lookups, start_flushes);
    if (start_lookups == 0 || start_flushes == 0) begin
      $display("FAIL: no job, or no flushed job, was looked up at its start");
      failures++;
    end
    if (room_waits == 0) begin
      $display("FAIL: no first load waited for pairing room");
      failures++;
    end
    if (blocks == 0 || command != "end") begin
      $display("FAIL: the case file did not run to its end");
      failures++;
    end
    if (release_pending) begin
      $display("FAIL: the case file ends in reset");
      failures++;
    end
    if (failures != 0) begin
      $display("FAIL: %0d errors", failures);
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
