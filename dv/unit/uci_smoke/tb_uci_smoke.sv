// Directed smoke test of ly_uci: a block without UCI, then the two-block UCI
// example of the interface specification (Q = 2, N = 4) on a grid that starts
// 8 bytes into a beat
module tb_uci_smoke;
  import ly_pkg::*;
  import ly_uci_pkg::uci_record_t;

  localparam longint WATCHDOG = 20000;
  localparam int ERRORS_MAX = 20;
  localparam int unsigned GRID_RES = 42;
  localparam int unsigned QB = 2;
  localparam int unsigned ORIGIN = 8;
  localparam logic [ADDR_W-1:0] GRID_ADDR = 40'h10_0000_1008;
  localparam logic [ADDR_W-1:0] OUT_ADDR = 40'h00_0002_0040;
  localparam int unsigned TAG = 3;
  localparam int unsigned UE = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned failures = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
    if (failures >= ERRORS_MAX) $fatal(1, "FAIL: too many errors");
  end

  task automatic fail(string message);
    $display("FAIL: %s (cycle %0d)", message, cycle);
    failures++;
  endtask

  // RE classes of the example: U UL-SCH, A HARQ-ACK, 1 and 2 CSI parts
  string re_class = {"UUUUUU", "A1A1A1A1A111", "12U2U2U2UUUU", "UUUUUUUUUUUU"};

  function automatic logic [CH_W-1:0] grid_llr(int unsigned b);
    return CH_W'(((b * 7 + 3) % 63) - 31);
  endfunction

  ly_walk_if walk ();
  ly_llr_if llr_in ();
  ly_llr_if llr_out ();
  ly_ctl_if ctl ();
  ly_ucirec_if rec ();
  ly_cursor_if start_cursor ();
  ly_ucitag_if tag ();
  ly_wr_if wr ();
  ly_stat_if stat ();

  ly_uci u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .walk(walk),
      .llr_in(llr_in),
      .llr_out(llr_out),
      .ctl(ctl),
      .rec(rec),
      .start_cursor(start_cursor),
      .tag(tag),
      .wr(wr),
      .stat(stat)
  );

  always_comb for (int b = 0; b < STAGE_BUFFERS; b++) ctl.abort_stage[b] = 1'b0;

  // Record store
  uci_record_t record;
  initial begin
    record = '0;
    record.symbols = 4'd4;
    record.dmrs = 14'b1;
    record.data_res[0] = 12'd6;
    record.data_res[1] = 12'd12;
    record.data_res[2] = 12'd12;
    record.data_res[3] = 12'd12;
    record.reserved[0] = 16'd5;
    record.csi1[0] = 16'd8;
    record.csi2[0] = 16'd4;
    record.out_addr = OUT_ADDR;
  end

  always_ff @(posedge clk) begin
    if (rec.rd_valid) begin
      if (rec.rd_tag != TAG_W'(TAG)) fail($sformatf("record read for tag %0d", rec.rd_tag));
      rec.rd_record <= record;
    end
  end

  // Fetch: every command is taken and its beats return a few cycles later
  int unsigned fetch_q[$];
  bit fetch_last_q[$];
  int unsigned commands = 0;
  assign walk.fetch_ready = 1'b1;

  always_ff @(posedge clk) begin
    if (rst_n && walk.fetch_valid) begin
      commands++;
      if (walk.fetch_beats == 0 || walk.fetch_beats > BURST_MAX) fail($sformatf("command of %0d beats", walk.fetch_beats));
      for (int i = 0; i < walk.fetch_beats; i++) begin
        fetch_q.push_back(walk.fetch_beat + i);
        fetch_last_q.push_back(walk.fetch_last && (i == walk.fetch_beats - 1));
      end
    end
  end

  function automatic cb_t block(int unsigned index, bit uci, int unsigned e);
    cb_t cb;
    cb = '0;
    cb.tag = TAG_W'(TAG);
    cb.ue = UE_W'(UE);
    cb.cb = C_W'(index);
    cb.c = C_W'(2);
    cb.last = (index == 1);
    cb.uci = uci;
    cb.qm = 4'd2;
    cb.layers = 3'd1;
    cb.e = E_W'(e);
    cb.llr_addr = GRID_ADDR;
    return cb;
  endfunction

  // Drive one block's beats on llr_in
  bit in_first;
  task automatic send_beat(cb_t cb, logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] llr, int unsigned count, bit first, bit last);
    llr_in.valid <= 1'b1;
    llr_in.cb <= cb;
    llr_in.buffer <= '0;
    llr_in.llr <= llr;
    llr_in.count <= ($clog2(LLRS_PER_CYCLE + 1))'(count);
    llr_in.first <= first;
    llr_in.last <= last;
    llr_in.err <= 1'b0;
    @(posedge clk);
    while (!llr_in.ready) @(posedge clk);
    llr_in.valid <= 1'b0;
  endtask

  task automatic run_uci_block(int unsigned index, int unsigned e);
    cb_t cb;
    bit first;
    bit done;
    logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] llr;
    cb = block(index, 1'b1, e);
    walk.req_valid <= 1'b1;
    walk.req_cb <= cb;
    walk.req_buffer <= '0;
    walk.req_cursor <= '0;
    @(posedge clk);
    while (!walk.req_ready) @(posedge clk);
    walk.req_valid <= 1'b0;
    first = 1'b1;
    done  = 1'b0;
    while (!done) begin
      if (fetch_q.size() == 0) begin
        @(posedge clk);
        continue;
      end
      repeat (3) @(posedge clk);
      for (int i = 0; i < LLRS_PER_CYCLE; i++) begin
        int signed b;
        b = int'(fetch_q[0]) * 32 + i - int'(ORIGIN);
        llr[i] = (b >= 0 && b < GRID_RES * QB) ? grid_llr(b) : '0;
      end
      done = fetch_last_q[0];
      void'(fetch_q.pop_front());
      void'(fetch_last_q.pop_front());
      send_beat(cb, llr, 32, first, done);
      first = 1'b0;
    end
  endtask

  // Rate recovery side
  logic [CH_W-1:0] out_llrs[$];
  int unsigned out_blocks[$];
  int unsigned out_counts[$];
  bit out_uci[$];
  assign llr_out.ready = 1'b1;

  always_ff @(posedge clk) begin
    if (rst_n && llr_out.valid) begin
      for (int i = 0; i < llr_out.count; i++) out_llrs.push_back(llr_out.llr[i]);
      if (llr_out.err) fail("LLR beat with err");
      if (llr_out.last) begin
        out_blocks.push_back(llr_out.cb.cb);
        out_counts.push_back(out_llrs.size());
        out_uci.push_back(llr_out.cb.uci);
      end
    end
  end

  // UCI writes
  logic [7:0] written[longint];
  int unsigned bursts = 0;
  int unsigned w_left = 0;
  longint w_addr;
  int unsigned b_due = 0;
  assign wr.aw_ready = (w_left == 0);
  assign wr.w_ready  = 1'b1;

  always_ff @(posedge clk) begin
    wr.b_valid <= 1'b0;
    wr.b_err   <= 1'b0;
    if (rst_n && wr.aw_valid && wr.aw_ready) begin
      bursts++;
      w_left <= wr.aw_len + 1;
      w_addr <= wr.aw_addr;
    end
    if (rst_n && wr.w_valid && wr.w_ready) begin
      if (w_left == 0) fail("W beat without AW");
      for (int b = 0; b < 32; b++) begin
        if (wr.w_strb[b]) begin
          if (written.exists(w_addr + b)) fail($sformatf("byte %0h written twice", w_addr + b));
          written[w_addr+b] = wr.w_data[8*b+:8];
        end
      end
      w_addr <= w_addr + 32;
      w_left <= w_left - 1;
      if (wr.w_last) wr.b_valid <= 1'b1;
    end
  end

  int unsigned cursor_pulses = 0;
  always_ff @(posedge clk) if (rst_n && start_cursor.valid) cursor_pulses++;

  // Expected streams
  task automatic check();
    logic [CH_W-1:0] ulsch[$];
    logic [7:0] area[$];
    int unsigned wrong;
    for (int g = 0; g < GRID_RES; g++) if (re_class[g] == "U") for (int q = 0; q < QB; q++) ulsch.push_back(grid_llr(g * QB + q));
    foreach (re_class[g]) if (re_class[g] == "A") for (int q = 0; q < QB; q++) area.push_back(8'(signed'(grid_llr(g * QB + q))));
    foreach (re_class[g]) if (re_class[g] == "1") for (int q = 0; q < QB; q++) area.push_back(8'(signed'(grid_llr(g * QB + q))));
    foreach (re_class[g]) if (re_class[g] == "2") for (int q = 0; q < QB; q++) area.push_back(8'(signed'(grid_llr(g * QB + q))));

    // The block without UCI came first with its 40 LLRs
    if (out_blocks.size() != 3) fail($sformatf("%0d blocks out, 3 expected", out_blocks.size()));
    else begin
      if (out_uci[0] || out_counts[0] != 40) fail($sformatf("first block uci %0b with %0d LLRs", out_uci[0], out_counts[0]));
      if (out_counts[1] != 40 + 24 || out_counts[2] != 40 + 24 + 26)
        fail($sformatf("UCI blocks end at %0d and %0d LLRs", out_counts[1], out_counts[2]));
      for (int i = 0; i < 40; i++) if (out_llrs[i] != CH_W'(i)) fail($sformatf("pass-through LLR %0d is %0d", i, out_llrs[i]));
      wrong = 0;
      for (int i = 0; i < 50; i++) if (out_llrs[40+i] != ulsch[i]) wrong++;
      if (wrong) fail($sformatf("%0d UL-SCH LLRs wrong", wrong));
    end

    if (written.size() != 34) fail($sformatf("%0d UCI bytes written, 34 expected", written.size()));
    wrong = 0;
    foreach (area[i]) if (!written.exists(OUT_ADDR + i) || written[OUT_ADDR+i] != area[i]) wrong++;
    if (wrong) fail($sformatf("%0d UCI bytes wrong or missing", wrong));
    if (cursor_pulses != 2) fail($sformatf("%0d start cursor pulses", cursor_pulses));
  endtask

  initial begin
    logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] llr;
    walk.req_valid = 1'b0;
    llr_in.valid = 1'b0;
    tag.query_tag = TAG_W'(TAG);
    tag.query_c = C_W'(2);
    tag.clear_valid = 1'b0;
    tag.clear_tag = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // A block without UCI, 40 LLRs in two beats
    for (int i = 0; i < LLRS_PER_CYCLE; i++) llr[i] = CH_W'(i);
    send_beat(block(0, 1'b0, 40), llr, 32, 1'b1, 1'b0);
    for (int i = 0; i < LLRS_PER_CYCLE; i++) llr[i] = CH_W'(32 + i);
    send_beat(block(0, 1'b0, 40), llr, 8, 1'b0, 1'b1);

    run_uci_block(0, 24);
    repeat (30) @(posedge clk);
    run_uci_block(1, 26);
    repeat (200) @(posedge clk);

    @(posedge clk);
    @(posedge clk);
    if (!tag.drained) fail("tag not drained");
    if (!tag.complete) fail("tag not complete");
    check();
    $display("smoke: %0d commands, %0d bursts, %0d UCI bytes, %0d LLRs out", commands, bursts, written.size(), out_llrs.size());
    if (failures == 0) $display("PASS: smoke");
    else $display("FAIL: %0d errors", failures);
    $finish;
  end

endmodule
