// Smoke test of ly_uci. The directed part runs the two-block UCI example of
// the interface specification (Q = 2, N = 4): two UEs' jobs interleaved with
// blocks without UCI, one grid across a 4 KB page, a reload, and a job stopped
// by its deadline. The sweep then runs the generated jobs one after the other
// and compares every code block's LLRs and UCI area with the model.
module tb_uci_smoke;
  import ly_pkg::*;
  import ly_uci_pkg::uci_record_t;
  import ly_uci_pkg::uci_cursor_t;
  import ly_uci_pkg::record_from_words;

  localparam longint WATCHDOG = 2000000;
  localparam int unsigned SWEEP_TAG = 9;
  localparam int unsigned SWEEP_UE = 4;
  localparam int ERRORS_MAX = 20;
  localparam int unsigned GRID_RES = 42;
  localparam int unsigned QB = 2;
  localparam int unsigned AREA_BYTES = 34;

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

  // Jobs by tag: grid and UCI area addresses
  logic [ADDR_W-1:0] grid_addr[int];
  logic [ADDR_W-1:0] out_addr[int];
  initial begin
    grid_addr[3] = 40'h10_0000_1008;
    out_addr[3]  = 40'h00_0002_0040;
    grid_addr[5] = 40'h10_0000_1ff4;
    out_addr[5]  = 40'h00_0002_0400;
    grid_addr[7] = 40'h10_0000_3000;
    out_addr[7]  = 40'h00_0002_0800;
  end

  // Generated jobs of the sweep, by tag
  uci_record_t sweep_records[int];
  logic [7:0] sweep_grids[int][$];
  int unsigned case_qm_of[int];
  int unsigned case_layers_of[int];
  int unsigned case_blocks_of[int];
  int err_block_of[int];
  int err_beat_of[int];
  int unsigned latency_max = 3;

  function automatic logic [CH_W-1:0] grid_llr(int unsigned job, int unsigned b);
    if (sweep_grids.exists(job)) return CH_W'(sweep_grids[job][b]);
    return CH_W'(((b * 7 + job * 5 + 3) % 63) - 31);
  endfunction

  function automatic int unsigned grid_bytes(int unsigned job);
    return sweep_grids.exists(job) ? sweep_grids[job].size() : GRID_RES * QB;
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

  logic abort_now = 1'b0;
  always_comb for (int b = 0; b < STAGE_BUFFERS; b++) ctl.abort_stage[b] = (b == 0) && abort_now;

  // Record store
  function automatic uci_record_t record_of(int unsigned job);
    uci_record_t record;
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
    record.out_addr = out_addr[job];
    return record;
  endfunction

  always_ff @(posedge clk) begin
    if (rec.rd_valid) begin
      if (sweep_records.exists(int'(rec.rd_tag))) rec.rd_record <= sweep_records[int'(rec.rd_tag)];
      else if (!out_addr.exists(int'(rec.rd_tag))) fail($sformatf("record read for tag %0d", rec.rd_tag));
      else rec.rd_record <= record_of(int'(rec.rd_tag));
    end
  end

  // Fetch: commands are taken while the block is not stopped
  int unsigned fetch_q[$];
  bit fetch_last_q[$];
  int unsigned commands = 0;
  int unsigned command_beats = 0;
  assign walk.fetch_ready = !abort_now;

  always_ff @(posedge clk) begin
    if (rst_n && walk.fetch_valid && walk.fetch_ready) begin
      commands++;
      command_beats += walk.fetch_beats;
      if (walk.fetch_beats == 0 || walk.fetch_beats > BURST_MAX) fail($sformatf("command of %0d beats", walk.fetch_beats));
      for (int i = 0; i < walk.fetch_beats; i++) begin
        fetch_q.push_back(walk.fetch_beat + i);
        fetch_last_q.push_back(walk.fetch_last && (i == walk.fetch_beats - 1));
      end
    end
  end

  function automatic cb_t block(int unsigned job, int unsigned ue, int unsigned index, bit uci, bit reload, int unsigned e);
    cb_t cb;
    cb = '0;
    cb.tag = TAG_W'(job);
    cb.ue = UE_W'(ue);
    cb.cb = C_W'(index);
    cb.c = C_W'(case_blocks_of.exists(job) ? case_blocks_of[job] : 2);
    cb.last = (index + 1 == (case_blocks_of.exists(job) ? case_blocks_of[job] : 2));
    cb.uci = uci;
    cb.reload = reload;
    cb.qm = 4'(case_qm_of.exists(job) ? case_qm_of[job] : 2);
    cb.layers = 3'(case_layers_of.exists(job) ? case_layers_of[job] : 1);
    cb.e = E_W'(e);
    cb.llr_addr = uci ? grid_addr[job] : 40'h20_0000_0000;
    return cb;
  endfunction

  // A beat on llr_in, left valid after its handshake. The caller clears valid
  // before it waits, never in the cycle of the next beat, because one of the
  // simulators keeps the clear when both come in one time step.
  task automatic send_beat(cb_t cb, logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] llr, int unsigned count, bit first, bit last, bit err);
    llr_in.valid <= 1'b1;
    llr_in.cb <= cb;
    llr_in.buffer <= '0;
    llr_in.llr <= llr;
    llr_in.count <= ($clog2(LLRS_PER_CYCLE + 1))'(count);
    llr_in.first <= first;
    llr_in.last <= last;
    llr_in.err <= err;
    @(posedge clk);
    while (!llr_in.ready) @(posedge clk);
  endtask

  task automatic run_plain_block(int unsigned llrs);
    logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] llr;
    for (int base = 0; base < llrs; base += 32) begin
      for (int i = 0; i < LLRS_PER_CYCLE; i++) llr[i] = CH_W'(base + i);
      send_beat(block(0, 0, 0, 1'b0, 1'b0, llrs), llr, (llrs - base > 32) ? 32 : llrs - base, base == 0, base + 32 >= llrs, 1'b0);
    end
    llr_in.valid <= 1'b0;
    @(posedge clk);
  endtask

  // A walk request as the LLR fetch makes it on taking a dispatch, cleared
  // after its handshake and a cycle apart from the next
  task automatic request_block(cb_t cb, uci_cursor_t cursor);
    walk.req_valid <= 1'b1;
    walk.req_cb <= cb;
    walk.req_buffer <= '0;
    walk.req_cursor <= cursor;
    @(posedge clk);
    while (!walk.req_ready) @(posedge clk);
    walk.req_valid <= 1'b0;
    @(posedge clk);
  endtask

  // One UCI block's beats as the LLR fetch would return them. A stop after
  // some beats raises the deadline stop, drops the rest and ends with the tail.
  task automatic serve_block(int unsigned job, cb_t cb, int stop_after);
    bit first;
    bit done;
    int unsigned sent;
    int fetch_beat_now;
    logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] llr;
    first = 1'b1;
    done  = 1'b0;
    sent  = 0;
    while (!done) begin
      if (stop_after >= 0 && sent == stop_after) begin
        abort_now <= 1'b1;
        llr_in.valid <= 1'b0;
        repeat (4) @(posedge clk);
        fetch_q.delete();
        fetch_last_q.delete();
        send_beat(cb, '0, 0, first, 1'b1, 1'b1);
        abort_now <= 1'b0;
        break;
      end
      if (fetch_q.size() == 0) begin
        llr_in.valid <= 1'b0;
        @(posedge clk);
        continue;
      end
      begin
        int unsigned latency;
        latency = $urandom_range(0, latency_max);
        if (latency != 0) begin
          llr_in.valid <= 1'b0;
          repeat (latency) @(posedge clk);
        end
      end
      for (int i = 0; i < LLRS_PER_CYCLE; i++) begin
        int signed b;
        b = int'(fetch_q[0]) * 32 + i - int'(grid_addr[job][4:0]);
        llr[i] = (b >= 0 && b < grid_bytes(job)) ? grid_llr(job, b) : '0;
      end
      done = fetch_last_q[0];
      fetch_beat_now = int'(fetch_q[0]);
      void'(fetch_q.pop_front());
      void'(fetch_last_q.pop_front());
      if (err_block_of.exists(job) && !cb.reload && int'(cb.cb) == err_block_of[job] && fetch_beat_now == err_beat_of[job])
        send_beat(cb, '0, 32, first, done, 1'b1);
      else send_beat(cb, llr, 32, first, done, 1'b0);
      first = 1'b0;
      sent++;
    end
    llr_in.valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic run_uci_block(int unsigned job, int unsigned ue, int unsigned index, int unsigned e, bit reload, uci_cursor_t cursor,
                               int stop_after);
    cb_t cb;
    cb = block(job, ue, index, 1'b1, reload, e);
    request_block(cb, cursor);
    serve_block(job, cb, stop_after);
  endtask

  // Rate recovery side: the LLRs of each block as they leave
  typedef struct {
    int unsigned job;
    int unsigned index;
    bit uci;
    bit err;
    bit tail;
    int unsigned llrs;
  } out_block_t;
  logic [CH_W-1:0] out_llrs[$];
  logic [CH_W-1:0] block_llrs[$][$];
  out_block_t out_blocks[$];
  bit out_open = 1'b0;
  logic out_ready = 1'b1;
  int unsigned ready_pct = 75;
  assign llr_out.ready = out_ready;
  always_ff @(posedge clk) out_ready <= ($urandom_range(0, 99) < ready_pct);

  always_ff @(posedge clk) begin
    if (rst_n && llr_out.valid && llr_out.ready) begin
      if (llr_out.first == out_open) fail($sformatf("first flag %0b with a block open %0b", llr_out.first, out_open));
      for (int i = 0; i < llr_out.count; i++) out_llrs.push_back(llr_out.llr[i]);
      if (!llr_out.last && llr_out.count != 32) fail($sformatf("beat of %0d LLRs ahead of the last", llr_out.count));
      if (llr_out.err && !llr_out.last) fail("err ahead of the last beat");
      out_open = !llr_out.last;
      if (llr_out.last) begin
        out_blocks.push_back('{llr_out.cb.tag, llr_out.cb.cb, llr_out.cb.uci, llr_out.err, llr_out.count == 0, out_llrs.size()});
        block_llrs.push_back(out_llrs);
        out_llrs.delete();
      end
    end
  end

  // UCI writes: bursts are taken in order, and W may come with its AW
  logic [7:0] written[longint];
  int unsigned bursts = 0;
  longint aw_addrs[$];
  int unsigned aw_beats[$];
  assign wr.aw_ready = 1'b1;
  assign wr.w_ready  = 1'b1;

  always_ff @(posedge clk) begin
    wr.b_valid <= 1'b0;
    wr.b_err   <= 1'b0;
    if (rst_n && wr.aw_valid && wr.aw_ready) begin
      bursts++;
      aw_addrs.push_back(wr.aw_addr);
      aw_beats.push_back(wr.aw_len + 1);
    end
    if (rst_n && wr.w_valid && wr.w_ready) begin
      if (aw_addrs.size() == 0) begin
        fail("W beat without AW");
      end else begin
        for (int b = 0; b < 32; b++) begin
          if (wr.w_strb[b]) begin
            if (written.exists(aw_addrs[0] + b)) fail($sformatf("byte %0h written twice", aw_addrs[0] + b));
            written[aw_addrs[0]+b] = wr.w_data[8*b+:8];
          end
        end
        aw_addrs[0] += 32;
        aw_beats[0]--;
        if ((aw_beats[0] == 0) != wr.w_last) fail("w_last not on the burst's last beat");
        if (wr.w_last) begin
          wr.b_valid <= 1'b1;
          void'(aw_addrs.pop_front());
          void'(aw_beats.pop_front());
        end
      end
    end
  end

  // Events of the run, so that the log shows what the cases reached
  int unsigned skipped_walks = 0;
  int unsigned stopped_walks = 0;
  int unsigned room_waits = 0;
  int unsigned stop_beats_seen = 0;
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.set_done && u_dut.set_skip) skipped_walks++;
      if (u_dut.walk_stop && !$past(u_dut.walk_stop)) stopped_walks++;
      if (u_dut.u_fetch.cmd_valid && !u_dut.u_fetch.head_reserved && !u_dut.u_fetch.head_aborted && !u_dut.reserve_valid &&
          (u_dut.u_fetch.cmd_head.credit != 0))
        room_waits++;
      if (u_dut.stop_go) stop_beats_seen++;
    end
  end

  // Start cursors by job and block, for the reload
  uci_cursor_t cursors[int];
  int unsigned cursor_pulses = 0;
  always_ff @(posedge clk) begin
    if (rst_n && start_cursor.valid) begin
      cursor_pulses++;
      cursors[cursor_pulses] = start_cursor.cursor;
    end
  end

  // Expected streams of a job
  function automatic void expected(int unsigned job, ref logic [CH_W-1:0] ulsch[$], ref logic [7:0] area[$]);
    string order = "A12";
    ulsch.delete();
    area.delete();
    for (int g = 0; g < GRID_RES; g++) if (re_class[g] == "U") for (int q = 0; q < QB; q++) ulsch.push_back(grid_llr(job, g * QB + q));
    for (int k = 0; k < 3; k++)
    for (int g = 0; g < GRID_RES; g++)
    if (re_class[g] == order[k]) for (int q = 0; q < QB; q++) area.push_back(8'(signed'(grid_llr(job, g * QB + q))));
  endfunction

  task automatic check_block(int unsigned n, int unsigned job, int unsigned index, bit uci, int unsigned llrs);
    logic [CH_W-1:0] ulsch[$];
    logic [7:0] area[$];
    int unsigned wrong;
    if (n >= out_blocks.size()) begin
      fail($sformatf("block %0d missing", n));
      return;
    end
    if (out_blocks[n].uci != uci || (uci && (out_blocks[n].job != job || out_blocks[n].index != index)))
      fail($sformatf("block %0d is tag %0d index %0d, %0d %0d expected", n, out_blocks[n].job, out_blocks[n].index, job, index));
    if (out_blocks[n].llrs != llrs || out_blocks[n].err) fail($sformatf("block %0d: %0d LLRs err %0b", n, out_blocks[n].llrs, out_blocks[n].err));
    wrong = 0;
    expected(job, ulsch, area);
    for (int i = 0; i < block_llrs[n].size() && i < llrs; i++) begin
      if (!uci && block_llrs[n][i] != CH_W'(i)) wrong++;
      if (uci && block_llrs[n][i] != ulsch[(index==1?24 : 0)+i]) wrong++;
    end
    if (wrong) fail($sformatf("block %0d: %0d LLRs wrong", n, wrong));
  endtask

  task automatic check_area(int unsigned job, bit whole);
    logic [CH_W-1:0] ulsch[$];
    logic [7:0] area[$];
    int unsigned missing;
    int unsigned wrong;
    expected(job, ulsch, area);
    missing = 0;
    wrong   = 0;
    foreach (area[i]) begin
      if (!written.exists(out_addr[job] + i)) missing++;
      else if (written[out_addr[job]+i] != area[i]) wrong++;
    end
    if (wrong || (whole && missing)) fail($sformatf("tag %0d area: %0d bytes missing, %0d wrong", job, missing, wrong));
  endtask

  task automatic query(int unsigned job, bit complete);
    tag.query_tag <= TAG_W'(job);
    tag.query_c   <= C_W'(case_blocks_of.exists(job) ? case_blocks_of[job] : 2);
    @(posedge clk);
    @(posedge clk);
    if (!tag.drained) fail($sformatf("tag %0d not drained", job));
    if (tag.complete != complete) fail($sformatf("tag %0d complete %0b", job, tag.complete));
  endtask

  // Sweep over the generated jobs. A generated job is kept under its tag, and
  // two jobs without reloads or stops run side by side on two UEs: their
  // requests interleave and run ahead of the data, each UE's next block waiting
  // until the data of its block ahead has been sent.
  logic [7:0] flat_of[int][$];
  logic [7:0] area_of[int][$];
  logic [7:0] err_stream_of[int][$];
  int unsigned e_of[int][$];
  int unsigned reloads_of[int][$];
  bit failed_of[int][$];
  int complete_of[int];
  int stop_block_of[int];
  int stop_beats_of[int];
  int unsigned case_of[int];

  task automatic read_case(string case_dir, int unsigned n, int unsigned job, output bit found);
    int fd;
    int code;
    int index;
    int grid_beat;
    int origin;
    int reload_count;
    int count;
    int unsigned value;
    int qm;
    int layers;
    int blocks;
    int ready;
    string kind;
    logic [15:0][31:0] words;
    found = 0;
    fd = $fopen($sformatf("%s/case_%03d.txt", case_dir, n), "r");
    if (fd == 0) return;
    found = 1;
    case_of[job] = n;
    sweep_grids[job] = {};
    flat_of[job] = {};
    area_of[job] = {};
    err_stream_of[job] = {};
    e_of[job] = {};
    reloads_of[job] = {};
    failed_of[job] = {};
    err_block_of[job] = -1;
    err_beat_of[job] = -1;
    complete_of[job] = 1;
    stop_block_of[job] = -1;
    stop_beats_of[job] = -1;
    code = $fscanf(fd, "%s %d %d %d %d %d %d %d %d", kind, index, qm, layers, grid_beat, origin, blocks, reload_count, ready);
    if (code != 9 || kind != "P") fail($sformatf("case %0d: bad parameter line", n));
    case_qm_of[job] = qm;
    case_layers_of[job] = layers;
    case_blocks_of[job] = blocks;
    ready_pct = ready;
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      if (kind == "R") begin
        for (int w = 0; w < 16; w++) code = $fscanf(fd, "%h", words[w]);
      end else if (kind == "G") begin
        code = $fscanf(fd, "%d", count);
        for (int i = 0; i < count; i++) begin
          code = $fscanf(fd, "%h", value);
          sweep_grids[job].push_back(8'(value));
        end
      end else if (kind == "B") begin
        int e;
        code = $fscanf(fd, "%d %d", index, e);
        e_of[job].push_back(e);
        for (int i = 0; i < e; i++) begin
          code = $fscanf(fd, "%h", value);
          flat_of[job].push_back(8'(value));
        end
      end else if (kind == "U") begin
        code = $fscanf(fd, "%d", count);
        for (int i = 0; i < count; i++) begin
          code = $fscanf(fd, "%h", value);
          area_of[job].push_back(8'(value));
        end
      end else if (kind == "L") begin
        code = $fscanf(fd, "%d", index);
        reloads_of[job].push_back(index);
      end else if (kind == "E") begin
        int block_index;
        int beat;
        code = $fscanf(fd, "%d %d", block_index, beat);
        err_block_of[job] = block_index;
        err_beat_of[job] = beat;
        for (int i = 0; i < e_of[job][block_index]; i++) begin
          code = $fscanf(fd, "%h", value);
          err_stream_of[job].push_back(8'(value));
        end
      end else if (kind == "F") begin
        for (int b = 0; b < blocks; b++) begin
          code = $fscanf(fd, "%d", value);
          failed_of[job].push_back(value != 0);
        end
      end else if (kind == "C") begin
        code = $fscanf(fd, "%d", complete_of[job]);
      end else if (kind == "S") begin
        code = $fscanf(fd, "%d %d", stop_block_of[job], stop_beats_of[job]);
      end else begin
        fail($sformatf("case %0d: unknown line %s", n, kind));
        break;
      end
    end
    $fclose(fd);
    if (e_of[job].size() != blocks || reloads_of[job].size() != reload_count) fail($sformatf("case %0d: %0d blocks read", n, e_of[job].size()));
    sweep_records[job] = record_from_words(words);
    grid_addr[job] = 40'h30_0000_0000 + 40'(job) * 40'h100_0000 + 40'(grid_beat * 32 + origin);
    out_addr[job] = sweep_records[job].out_addr + 40'(job) * 40'h10_0000;
    sweep_records[job].out_addr = out_addr[job];
  endtask

  // Expected LLR of a first load or reload
  function automatic logic [CH_W-1:0] expected_llr(int unsigned job, int unsigned b, bit reload, int unsigned i);
    int unsigned offset;
    offset = 0;
    for (int k = 0; k < b; k++) offset += e_of[job][k];
    if (!reload && int'(b) == err_block_of[job]) return CH_W'(err_stream_of[job][i]);
    return CH_W'(flat_of[job][offset+i]);
  endfunction

  // Checks of one job after its run: outputs of its tag in order from first_out
  task automatic check_job(int unsigned job, int unsigned first_out);
    int unsigned n;
    int unsigned wrong;
    int unsigned missing;
    int unsigned blocks;
    int stop_block;
    blocks = case_blocks_of[job];
    stop_block = stop_block_of[job];
    n = 0;
    for (int o = first_out; o < out_blocks.size(); o++) begin
      int unsigned b;
      bit reload;
      if (out_blocks[o].job != job || !out_blocks[o].uci) continue;
      reload = (n >= blocks);
      b = reload ? reloads_of[job][n-blocks] : n;
      wrong = 0;
      if (n >= blocks + reloads_of[job].size()) begin
        fail($sformatf("case %0d: output %0d past the job's blocks", case_of[job], n));
        break;
      end
      if (stop_block >= 0 && int'(b) >= stop_block) begin
        // A stopped block ends with the tail after a prefix of its LLRs
        if (out_blocks[o].index != b || !out_blocks[o].tail || !out_blocks[o].err || out_blocks[o].llrs > e_of[job][b])
          fail($sformatf("case %0d stopped block %0d: tail %0b, %0d LLRs", case_of[job], b, out_blocks[o].tail, out_blocks[o].llrs));
        else for (int i = 0; i < out_blocks[o].llrs; i++) if (block_llrs[o][i] != expected_llr(job, b, 1'b0, i)) wrong++;
      end else begin
        if (out_blocks[o].index != b || out_blocks[o].llrs != e_of[job][b])
          fail($sformatf(
               "case %0d output %0d: block %0d with %0d LLRs, block %0d with %0d expected",
               case_of[job],
               n,
               out_blocks[o].index,
               out_blocks[o].llrs,
               b,
               e_of[job][b]
               ));
        else for (int i = 0; i < e_of[job][b]; i++) if (block_llrs[o][i] != expected_llr(job, b, reload, i)) wrong++;
        if (out_blocks[o].err != (!reload && failed_of[job][b])) fail($sformatf("case %0d output %0d: err %0b", case_of[job], n, out_blocks[o].err));
      end
      if (wrong) fail($sformatf("case %0d block %0d: %0d LLRs wrong", case_of[job], b, wrong));
      n++;
    end
    if (n != blocks + reloads_of[job].size()) fail($sformatf("case %0d: %0d blocks out", case_of[job], n));

    wrong   = 0;
    missing = 0;
    foreach (area_of[job][i]) begin
      if (!written.exists(out_addr[job] + i)) missing++;
      else if (written[out_addr[job]+i] != area_of[job][i]) wrong++;
    end
    if (stop_block >= 0)
      $display(
          "case %0d: stopped in block %0d after %0d beats, %0d of %0d UCI bytes written",
          case_of[job],
          stop_block,
          stop_beats_of[job],
          area_of[job].size() - missing,
          area_of[job].size()
      );
    if (wrong || (missing && stop_block < 0))
      fail($sformatf("case %0d area of %0d bytes: %0d missing, %0d wrong", case_of[job], area_of[job].size(), missing, wrong));
  endtask

  // Bytes written outside the areas of the given jobs
  function automatic int unsigned stray_bytes(int unsigned job_a, int unsigned job_b);
    int unsigned stray;
    stray = 0;
    foreach (written[a]) begin
      bit in_a;
      bit in_b;
      in_a = (a >= out_addr[job_a]) && (a < out_addr[job_a] + area_of[job_a].size());
      in_b = (job_b != 0) && (a >= out_addr[job_b]) && (a < out_addr[job_b] + area_of[job_b].size());
      if (!in_a && !in_b) stray++;
    end
    return stray;
  endfunction

  task automatic finish_job(int unsigned job);
    query(job, complete_of[job] != 0 && stop_block_of[job] < 0);
    tag.clear_valid <= 1'b1;
    tag.clear_tag   <= TAG_W'(job);
    @(posedge clk);
    tag.clear_valid <= 1'b0;
  endtask

  // One job alone, block after block, then its reloads
  task automatic run_single(int unsigned job, int unsigned ue);
    int unsigned first_out;
    int unsigned first_pulse;
    first_out   = out_blocks.size();
    first_pulse = cursor_pulses;
    foreach (e_of[job][b]) begin
      int stop_after;
      stop_after = (stop_block_of[job] < 0 || b < stop_block_of[job]) ? -1 : (b == stop_block_of[job]) ? stop_beats_of[job] : 0;
      run_uci_block(job, ue, b, e_of[job][b], 1'b0, '0, stop_after);
    end
    foreach (reloads_of[job][r])
      run_uci_block(job, ue, reloads_of[job][r], e_of[job][reloads_of[job][r]], 1'b1, cursors[first_pulse+reloads_of[job][r]+1], -1);
    while (out_blocks.size() < first_out + e_of[job].size() + reloads_of[job].size()) @(posedge clk);
    repeat (200) @(posedge clk);
    check_job(job, first_out);
    if (stray_bytes(job, 0)) fail($sformatf("case %0d: %0d bytes written outside the area", case_of[job], stray_bytes(job, 0)));
    finish_job(job);
  endtask

  // Two jobs side by side
  task automatic run_pair(int unsigned job_a, int unsigned ue_a, int unsigned job_b, int unsigned ue_b);
    int unsigned first_out;
    int unsigned order_job[$];
    int unsigned order_ue[$];
    int unsigned order_block[$];
    int unsigned issued[$];
    int unsigned sent_done[int];
    int unsigned blocks_max;
    first_out  = out_blocks.size();
    blocks_max = (e_of[job_a].size() > e_of[job_b].size()) ? e_of[job_a].size() : e_of[job_b].size();
    for (int b = 0; b < blocks_max; b++) begin
      if (b < e_of[job_a].size()) begin
        order_job.push_back(job_a);
        order_ue.push_back(ue_a);
        order_block.push_back(b);
      end
      if (b < e_of[job_b].size()) begin
        order_job.push_back(job_b);
        order_ue.push_back(ue_b);
        order_block.push_back(b);
      end
    end
    sent_done[job_a] = 0;
    sent_done[job_b] = 0;
    fork
      begin
        foreach (order_job[k]) begin
          while (sent_done[order_job[k]] < order_block[k]) @(posedge clk);
          request_block(block(order_job[k], order_ue[k], order_block[k], 1'b1, 1'b0, e_of[order_job[k]][order_block[k]]), '0);
          issued.push_back(k);
        end
      end
      begin
        for (int k = 0; k < order_job.size(); k++) begin
          while (issued.size() == 0) @(posedge clk);
          void'(issued.pop_front());
          serve_block(order_job[k], block(order_job[k], order_ue[k], order_block[k], 1'b1, 1'b0, e_of[order_job[k]][order_block[k]]), -1);
          sent_done[order_job[k]] = order_block[k] + 1;
        end
      end
    join
    while (out_blocks.size() < first_out + order_job.size()) @(posedge clk);
    repeat (200) @(posedge clk);
    check_job(job_a, first_out);
    check_job(job_b, first_out);
    if (stray_bytes(job_a, job_b))
      fail($sformatf("cases %0d and %0d: %0d bytes written outside the areas", case_of[job_a], case_of[job_b], stray_bytes(job_a, job_b)));
    finish_job(job_a);
    finish_job(job_b);
  endtask

  task automatic run_sweep(output int unsigned cases, output int unsigned pairs);
    string case_dir;
    bit found;
    bit found_b;
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = ".";
    cases = 0;
    pairs = 0;
    forever begin
      read_case(case_dir, cases, SWEEP_TAG, found);
      if (!found) break;
      latency_max = cases % 4;
      written.delete();
      $display("case %0d: Q %0d, %0d blocks, %0d reloads, read error in block %0d, stop in block %0d, from cycle %0d", cases,
               case_qm_of[SWEEP_TAG] * case_layers_of[SWEEP_TAG], case_blocks_of[SWEEP_TAG], reloads_of[SWEEP_TAG].size(), err_block_of[SWEEP_TAG],
               stop_block_of[SWEEP_TAG], cycle);
      if (reloads_of[SWEEP_TAG].size() == 0 && stop_block_of[SWEEP_TAG] < 0) begin
        read_case(case_dir, cases + 1, SWEEP_TAG + 1, found_b);
        if (found_b && reloads_of[SWEEP_TAG+1].size() == 0 && stop_block_of[SWEEP_TAG+1] < 0) begin
          $display("case %0d runs beside case %0d", cases + 1, cases);
          run_pair(SWEEP_TAG, SWEEP_UE, SWEEP_TAG + 1, SWEEP_UE + 1);
          cases += 2;
          pairs++;
          continue;
        end
      end
      run_single(SWEEP_TAG, SWEEP_UE);
      cases++;
    end
  endtask

  initial begin
    int unsigned outside;
    int unsigned sweep_cases;
    int unsigned sweep_pairs;
    walk.req_valid = 1'b0;
    llr_in.valid = 1'b0;
    tag.query_tag = '0;
    tag.query_c = '0;
    tag.clear_valid = 1'b0;
    tag.clear_tag = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Two jobs interleaved with blocks without UCI
    run_plain_block(40);
    run_uci_block(3, 1, 0, 24, 1'b0, '0, -1);
    run_uci_block(5, 2, 0, 24, 1'b0, '0, -1);
    run_plain_block(8);
    repeat (30) @(posedge clk);
    run_uci_block(3, 1, 1, 26, 1'b0, '0, -1);
    run_uci_block(5, 2, 1, 26, 1'b0, '0, -1);
    repeat (100) @(posedge clk);
    query(3, 1'b1);
    query(5, 1'b1);

    // Reload of the second job's last block from its start cursor
    begin
      int unsigned commands_before;
      int unsigned bytes;
      commands_before = commands;
      bytes = written.size();
      run_uci_block(5, 2, 1, 26, 1'b1, cursors[4], -1);
      repeat (100) @(posedge clk);
      if (written.size() != bytes) fail("the reload wrote UCI");
      if (commands - commands_before != 1) fail($sformatf("the reload took %0d commands", commands - commands_before));
    end

    // A job stopped by its deadline after one beat, and its second block not walked
    run_uci_block(7, 3, 0, 24, 1'b0, '0, 1);
    run_uci_block(7, 3, 1, 26, 1'b0, '0, 0);
    repeat (100) @(posedge clk);
    query(7, 1'b0);

    check_block(0, 0, 0, 1'b0, 40);
    check_block(1, 3, 0, 1'b1, 24);
    check_block(2, 5, 0, 1'b1, 24);
    check_block(3, 0, 0, 1'b0, 8);
    check_block(4, 3, 1, 1'b1, 26);
    check_block(5, 5, 1, 1'b1, 26);
    check_block(6, 5, 1, 1'b1, 26);
    if (out_blocks.size() != 9) fail($sformatf("%0d blocks out, 9 expected", out_blocks.size()));
    for (int n = 7; n < 9 && n < out_blocks.size(); n++) begin
      if (!out_blocks[n].tail || !out_blocks[n].err || out_blocks[n].job != 7) fail($sformatf("block %0d does not end with the tail", n));
    end
    check_area(3, 1'b1);
    check_area(5, 1'b1);
    check_area(7, 1'b0);
    outside = 0;
    foreach (written[a]) begin
      bit in_area;
      in_area = 0;
      foreach (out_addr[j]) if (a >= out_addr[j] && a < out_addr[j] + AREA_BYTES) in_area = 1;
      if (!in_area) outside++;
    end
    if (outside) fail($sformatf("%0d bytes written outside the areas", outside));
    if (cursor_pulses != 6) fail($sformatf("%0d start cursor pulses, 6 expected", cursor_pulses));
    if (u_dut.room != 64) fail($sformatf("write buffer room %0d after the run", u_dut.room));

    run_sweep(sweep_cases, sweep_pairs);
    if (sweep_pairs == 0) fail("no two generated jobs ran side by side");
    if (sweep_cases == 0) fail("no generated case ran");
    $display("smoke: %0d generated jobs, %0d pairs side by side, %0d commands of %0d beats, %0d bursts, %0d blocks out", sweep_cases, sweep_pairs,
             commands, command_beats, bursts, out_blocks.size());
    $display("smoke: %0d walks not started, %0d walks stopped, %0d stop beats, %0d cycles a command waited for room", skipped_walks, stopped_walks,
             stop_beats_seen, room_waits);
    if (room_waits == 0) fail("no command waited for room in the write buffer");
    if (stopped_walks == 0) fail("no walk was stopped in mid-walk");
    if (failures == 0) $display("PASS: smoke");
    else $display("FAIL: %0d errors", failures);
    $finish;
  end

endmodule
