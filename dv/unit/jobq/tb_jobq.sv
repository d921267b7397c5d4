// Unit testbench of the job queue

module tb_jobq;
  import ly_pkg::*;
  import ly_uci_pkg::uci_record_t;

  localparam int WATCHDOG = 400000;
  localparam int ERRORS_MAX = 20;
  localparam longint DESC_REGION = 64'h10_0000_0000;
  localparam longint WINDOW_BASE = 64'h20_0000_0000;
  localparam int UCI_CASES_MAX = 256;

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

  // Test state
  int errors = 0;
  int cycle_count = 0;
  bit freeze_cycle = 0;
  longint unsigned counter = 64'd1000;

  // Memory: descriptor words by word address
  bit [31:0] words[longint];
  int read_err_at[longint];

  // Settings as the testbench drives them
  bit ue_enable[UES];
  longint desc_base[UES];
  int desc_size[UES];
  int desc_prod[UES];
  int cpl_size[UES];
  int cpl_read[UES];
  int scale[UES];
  bit sb_format[UES];
  longint sb_base[UES];
  longint sb_limit[UES];
  longint res_base[UES];
  longint res_limit[UES];
  bit global_enable;
  int unsigned horizon;

  always_comb begin
    cfg.enable = global_enable;
    cfg.cycle = counter;
    cfg.deadline_horizon = horizon;
    for (int u = 0; u < UES; u++) begin
      cfg.ue_enable[u] = ue_enable[u];
      cfg.desc_base[u] = ADDR_W'(desc_base[u]);
      cfg.desc_size[u] = 16'(desc_size[u]);
      cfg.desc_prod[u] = 16'(desc_prod[u]);
      cfg.cpl_base[u] = '0;
      cfg.cpl_size[u] = 16'(cpl_size[u]);
      cfg.cpl_read[u] = 16'(cpl_read[u]);
      cfg.scale[u] = SCALE_W'(scale[u]);
      cfg.weight[u] = 8'd1;
      cfg.sb_format[u] = sb_format[u];
      cfg.sb_base[u] = ADDR_W'(sb_base[u]);
      cfg.sb_limit[u] = ADDR_W'(sb_limit[u]);
      cfg.res_base[u] = ADDR_W'(res_base[u]);
      cfg.res_limit[u] = ADDR_W'(res_limit[u]);
    end
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (!freeze_cycle) counter <= counter + 1;
    if (cycle_count > WATCHDOG) begin
      $display("FAIL: cycle watchdog");
      $fatal(1, "watchdog");
    end
    if (errors >= ERRORS_MAX) $fatal(1, "FAIL: too many errors");
  end

  // Descriptor as the testbench builds it
  typedef struct {
    int zc;
    bit bg2;
    int rv;
    int qm;
    int layers;
    bit tbcrc24;
    int kp;
    int filler;
    int c;
    int c_first;
    int harq;
    bit ndi;
    int iter_cap;
    int ncb;
    int e_first;
    int e_rest;
    int unsigned deadline;
    int unsigned sw_tag;
    int unsigned sb_offset;
    longint llr_addr;
    longint out_addr;
    longint status_addr;
    // UCI record, its read error beat and the generated verdict (-1: the testbench's own rules)
    bit uci;
    longint uci_addr;
    bit [31:0] record[16];
    int record_err;
    int verdict;
  } tdesc_t;

  function automatic void put_desc(int ue, int slot, tdesc_t d);
    longint a;
    bit [31:0] w[16];
    a = (desc_base[ue] + 64 * slot) / 4;
    foreach (w[i]) w[i] = '0;
    w[0]  = 32'(d.zc) | (32'(d.bg2) << 12) | (32'(d.rv) << 16) | (32'(d.qm) << 20) | (32'(d.layers) << 24) | (32'(d.tbcrc24) << 28);
    w[1]  = 32'(d.kp) | (32'(d.filler) << 16);
    w[2]  = 32'(d.c) | (32'(d.c_first) << 8) | (32'(d.harq) << 16) | (32'(d.ndi) << 20) | (32'(d.iter_cap) << 24);
    w[3]  = 32'(d.ncb);
    w[4]  = 32'(d.e_first) | (32'(d.e_rest) << 16);
    w[5]  = d.deadline;
    w[6]  = d.sw_tag;
    w[7]  = d.sb_offset;
    w[8]  = d.llr_addr[31:0];
    w[9]  = 32'(d.llr_addr[39:32]);
    w[10] = d.out_addr[31:0];
    w[11] = 32'(d.out_addr[39:32]);
    w[12] = d.status_addr[31:0];
    w[13] = 32'(d.status_addr[39:32]);
    // Ignored bits of words 14 and 15 set
    w[14] = d.uci ? (d.uci_addr[31:0] & 32'hffff_ffc0) | 32'h3f : 32'hdead_beee;
    w[15] = d.uci ? 32'(d.uci_addr[39:32]) | 32'hab00_0000 : 32'hfeed_f00d;
    for (int i = 0; i < 16; i++) words[a+i] = w[i];
    if (d.uci) begin
      for (int i = 0; i < 16; i++) words[d.uci_addr/4+i] = d.record[i];
      read_err_at[d.uci_addr] = d.record_err;
    end
  endfunction

  // A legal BG1 job near the target workload
  function automatic tdesc_t base_desc(int ue, int unsigned sw_tag);
    tdesc_t d;
    d.zc = 384;
    d.bg2 = 0;
    d.rv = 0;
    d.qm = 8;
    d.layers = 4;
    d.tbcrc24 = 1;
    d.kp = 8448;
    d.filler = 0;
    d.c = 3;
    d.c_first = 1;
    d.harq = 2;
    d.ndi = 1;
    d.iter_cap = 8;
    d.ncb = 25344;
    d.e_first = 9376;
    d.e_rest = 9408;
    d.deadline = 32'(counter + 64'd100000);
    d.sw_tag = sw_tag;
    d.sb_offset = 32'h1000;
    d.llr_addr = 40'h30_0000_0003;
    d.out_addr = res_base[ue] + 64'h101;
    d.status_addr = res_base[ue] + 64'h8000;
    d.uci = 0;
    d.uci_addr = 0;
    foreach (d.record[i]) d.record[i] = '0;
    d.record_err = 0;
    d.verdict = -1;
    return d;
  endfunction

  // Reference validation
  function automatic bit is_legal_zc(int zc);
    int sets[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
    for (int s = 0; s < 8; s++) for (int j = 0; j < 8; j++) if ((sets[s] << j) == zc && zc <= 384) return 1;
    return 0;
  endfunction

  function automatic bit e_ok(int e, int layers, int qm);
    return e != 0 && (e % (layers * qm)) == 0;
  endfunction

  function automatic err_e ref_err(tdesc_t d, int ue, bit read_err, int unsigned cycle_lo, bit have_prev, int unsigned prev_deadline);
    longint k;
    longint p;
    longint n_max;
    longint n_min;
    longint stride;
    longint start;
    int ahead;
    if (read_err) return ERR_DESC_READ;
    k = d.bg2 ? 10 * d.zc : 22 * d.zc;
    if (!is_legal_zc(d.zc) || d.kp + d.filler != k || d.kp < 2 * d.zc) return ERR_GRAPH;
    p = d.kp - (d.c > 1 ? 24 : 0);
    if (d.c == 0 || d.c > 152 || d.c_first > d.c || p <= 0 || p % 8 != 0 || (d.c > 1 && !d.tbcrc24)) return ERR_SIZE;
    n_max = d.bg2 ? 50 * d.zc : 66 * d.zc;
    n_min = d.bg2 ? 12 * d.zc : 24 * d.zc;
    if (!(d.qm inside {1, 2, 4, 6, 8}) || d.layers < 1 || d.layers > 4 || d.ncb > n_max || d.ncb < n_min) return ERR_RATE;
    if (d.c_first > 0 && !e_ok(d.e_first, d.layers, d.qm)) return ERR_RATE;
    if (d.c_first < d.c && !e_ok(d.e_rest, d.layers, d.qm)) return ERR_RATE;
    if (d.iter_cap == 0) return ERR_ITER;
    // A beat holds 32 positions in the 8-bit format and 64 in the 4-bit one
    stride = sb_format[ue] ? ((d.ncb + 63) / 64) * 32 : ((d.ncb + 31) / 32) * 32;
    start  = sb_base[ue] + longint'(d.sb_offset);
    if (d.sb_offset % 32 != 0 || start < sb_base[ue] || start + d.c * stride > sb_limit[ue]) return ERR_SB_RANGE;
    if (d.status_addr % 8 != 0 || d.out_addr < res_base[ue] || d.out_addr + d.c * (p / 8) > res_limit[ue] || d.status_addr < res_base[ue] ||
        d.status_addr + 8 * d.c > res_limit[ue])
      return ERR_RESULT_RANGE;
    ahead = int'(d.deadline - cycle_lo);
    if (ahead <= 0 || $unsigned(ahead) > horizon) return ERR_DEADLINE_RANGE;
    if (have_prev && int'(d.deadline - prev_deadline) < 0) return ERR_DEADLINE_RANGE;
    return ERR_NONE;
  endfunction

  // Addresses whose second beat has been returned
  bit beats_returned[longint];

  // Record address of each ring slot that holds a descriptor with UCI. The consumer index
  // must not pass such a slot before both beats of its record have come back.
  longint slot_record[UES][int];
  int cons_seen[UES];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (cons_seen[u]) cons_seen[u] = 0;
    end else begin
      for (int u = 0; u < UES; u++) begin
        if (int'(stat.desc_cons[u]) != cons_seen[u]) begin
          for (int slot = cons_seen[u]; slot != int'(stat.desc_cons[u]); slot = (slot + 1) % desc_size[u]) begin
            if (slot_record[u].exists(slot) && !beats_returned.exists(slot_record[u][slot])) begin
              $display("FAIL: UE %0d slot %0d consumed before its record was read", u, slot);
              errors++;
            end
          end
          cons_seen[u] = int'(stat.desc_cons[u]);
        end
      end
    end
  end

  // Expected stream: what was written to each slot
  tdesc_t posted[UES][$];
  int posted_slot[UES][$];
  int posted_read_err[UES][$];

  localparam longint RECORD_REGION = 64'h40_0000_0000;
  int records_placed;

  task automatic post(int ue, tdesc_t d, int read_err = 0);
    int slot;
    // Every record gets an address of its own, so that its read can be told apart
    if (d.uci) begin
      d.uci_addr = RECORD_REGION + 64 * records_placed;
      records_placed++;
    end
    // Software waits for a free ring entry
    while ((desc_prod[ue] + 1) % desc_size[ue] == int'(stat.desc_cons[ue])) @(posedge clk);
    slot = desc_prod[ue];
    put_desc(ue, slot, d);
    read_err_at[desc_base[ue]+64*slot] = read_err;
    posted[ue].push_back(d);
    posted_slot[ue].push_back(slot);
    posted_read_err[ue].push_back(read_err);
    if (d.uci && read_err == 0) slot_record[ue][slot] = d.uci_addr;
    else if (slot_record[ue].exists(slot)) slot_record[ue].delete(slot);
    desc_prod[ue] = (slot + 1) % desc_size[ue];
  endtask

  // Memory responder: random ready, random latency, two beats in order
  typedef struct {
    longint addr;
    int due;
  } req_t;
  req_t reqs[$];
  int latency_max = 40;
  int ar_ready_pct = 70;
  bit ar_ready_q;
  int beat;
  longint ar_seen[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      reqs.delete();
      beat = 0;
      ar_ready_q <= 1'b0;
      rd.r_valid <= 1'b0;
    end else begin
      if (rd.ar_valid && ar_ready_q) begin
        req_t r;
        if (rd.ar_len != 8'd1) begin
          $display("FAIL: descriptor burst length %0d", rd.ar_len);
          errors++;
        end
        r.addr = longint'(rd.ar_addr);
        r.due  = cycle_count + 1 + $urandom_range(latency_max);
        reqs.push_back(r);
        ar_seen.push_back(r.addr);
      end
      ar_ready_q <= ($urandom_range(99) < ar_ready_pct);
      rd.r_valid <= 1'b0;
      if (reqs.size() > 0 && reqs[0].due <= cycle_count) begin
        bit [DATA_W-1:0] data;
        longint wa;
        wa = (reqs[0].addr + 32 * beat) / 4;
        for (int i = 0; i < 8; i++) data[32*i+:32] = words.exists(wa + i) ? words[wa+i] : 32'hx;
        rd.r_valid <= 1'b1;
        rd.r_data  <= data;
        rd.r_last  <= (beat == 1);
        rd.r_err   <= read_err_at.exists(reqs[0].addr) && (read_err_at[reqs[0].addr] == beat + 1);
        if (beat == 1) begin
          beat = 0;
          beats_returned[reqs[0].addr] = 1;
          void'(reqs.pop_front());
        end else begin
          beat = 1;
        end
      end
    end
  end
  assign rd.ar_ready = ar_ready_q;

  // Job receivers and tag release
  int wr_ready_pct = 80;
  int sched_ready_pct = 80;
  int release_delay_max = 30;
  typedef struct {
    job_t job;
    err_e err;
    int   due;
  } seen_t;
  seen_t seen_wr[$];
  job_t seen_sched[$];
  seen_t to_release[UES][$];
  int fetched[UES];
  int accepted_count;
  int rejected_count;
  int unsigned unfinished_deadlines[UES][$];
  int cpl_written[UES];
  int release_budget = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_job.ready <= 1'b0;
      sched_job.ready <= 1'b0;
      tag_free.valid <= 1'b0;
    end else begin
      wr_job.ready <= ($urandom_range(99) < wr_ready_pct);
      sched_job.ready <= ($urandom_range(99) < sched_ready_pct);
      if (stat.ev_job_accepted) accepted_count++;
      if (stat.ev_job_rejected) rejected_count++;
      if (wr_job.valid && wr_job.ready) begin
        seen_t s;
        s.job = wr_job.job;
        s.err = wr_job.err;
        s.due = cycle_count + 1 + $urandom_range(release_delay_max);
        check_job(s.job, s.err);
        seen_wr.push_back(s);
        to_release[s.job.ue].push_back(s);
      end
      if (sched_job.valid && sched_job.ready) begin
        if (sched_job.err != ERR_NONE) begin
          $display("FAIL: rejected job on the scheduler port");
          errors++;
        end
        seen_sched.push_back(sched_job.job);
      end

      // Completions are released in fetch order per UE, one per cycle
      tag_free.valid <= 1'b0;
      if (release_budget != 0) begin
        for (int u = 0; u < UES; u++) begin
          if (to_release[u].size() > 0 && to_release[u][0].due <= cycle_count) begin
            seen_t s;
            s = to_release[u].pop_front();
            tag_free.valid <= 1'b1;
            tag_free.tag <= s.job.tag;
            tag_free.ue <= s.job.ue;
            if (s.err == ERR_NONE) void'(unfinished_deadlines[u].pop_front());
            cpl_written[u] = (cpl_written[u] + 1) % cpl_size[u];
            if (release_budget > 0) release_budget--;
            break;
          end
        end
      end
    end
  end

  // Expected values for every job leaving on the writer port
  task automatic check_job(job_t j, err_e e);
    int u;
    tdesc_t d;
    err_e expect_err;
    bit have_prev;
    int unsigned prev;
    u = int'(j.ue);
    if (posted[u].size() == 0) begin
      $display("FAIL: job from UE %0d with nothing posted", u);
      errors++;
      return;
    end
    d = posted[u].pop_front();
    if (int'(j.slot) != posted_slot[u].pop_front()) begin
      $display("FAIL: UE %0d slot %0d out of order", u, j.slot);
      errors++;
    end
    have_prev = unfinished_deadlines[u].size() > 0;
    prev = have_prev ? unfinished_deadlines[u][$] : 0;
    if (d.verdict >= 0) begin
      expect_err = err_e'(d.verdict);
      void'(posted_read_err[u].pop_front());
    end else begin
      expect_err = ref_err(d, u, posted_read_err[u].pop_front() != 0, 32'(counter), have_prev, prev);
    end
    if (e != expect_err) begin
      $display("FAIL: UE %0d slot %0d error %s, expected %s", u, j.slot, e.name(), expect_err.name());
      errors++;
    end
    if (e == ERR_NONE) unfinished_deadlines[u].push_back(d.deadline);
    fetched[u]++;
    queue_readback(j, e, d);
    if (e == ERR_DESC_READ) return;
    if (j.desc.zc != ZC_W'(d.zc) || j.desc.bg2 != d.bg2 || j.desc.rv != 2'(d.rv) || j.desc.qm != 4'(d.qm) || j.desc.layers != 3'(d.layers) ||
        j.desc.tbcrc24 != d.tbcrc24 || j.desc.kp != K_W'(d.kp) || j.desc.filler != K_W'(d.filler) || j.desc.c != C_W'(d.c) ||
        j.desc.c_first != C_W'(d.c_first) || j.desc.harq != 4'(d.harq) || j.desc.ndi != d.ndi || j.desc.iter_cap != 5'(d.iter_cap) ||
        j.desc.ncb != NCB_W'(d.ncb) || j.desc.e_first != 16'(d.e_first) || j.desc.e_rest != 16'(d.e_rest) || j.desc.deadline != d.deadline ||
        j.desc.sw_tag != d.sw_tag || j.desc.sb_offset != d.sb_offset || j.desc.llr_addr != ADDR_W'(d.llr_addr) ||
        j.desc.out_addr != ADDR_W'(d.out_addr) || j.desc.status_addr != ADDR_W'(d.status_addr) || j.desc.uci != d.uci ||
        (d.uci && j.desc.uci_addr != ADDR_W'(d.uci_addr))) begin
      $display("FAIL: UE %0d slot %0d descriptor fields differ: %p", u, j.slot, j.desc);
      $display("  expected %p", d);
      errors++;
    end
    if (j.snap.sb_base != ADDR_W'(sb_base[u]) || j.snap.sb_limit != ADDR_W'(sb_limit[u]) || j.snap.res_base != ADDR_W'(res_base[u]) ||
        j.snap.res_limit != ADDR_W'(res_limit[u]) || j.snap.scale != SCALE_W'(scale[u]) || j.snap.sb_format != sb_format[u]) begin
      $display("FAIL: UE %0d slot %0d snapshot differs", u, j.slot);
      errors++;
    end
  endtask

  // Stored records, read back through the record port after each job reaches the writer. An accepted
  // job with UCI must have stored its own record; any other job must have left its tag's record as it
  // was, which we can tell once an accepted UCI job has used the tag.
  typedef struct {
    logic [TAG_W-1:0] tag;
    uci_record_t record;
    bit own;
  } readback_t;
  readback_t readbacks[$];
  uci_record_t shadow[JOBS];
  bit shadow_known[JOBS];
  int own_reads;
  int unchanged_reads;
  int rejected_unchanged_reads;
  bit read_sent;
  bit read_due;
  readback_t read_sent_item;
  readback_t read_due_item;

  function automatic uci_record_t decode_record(bit [31:0] w[16]);
    uci_record_t r;
    r.symbols = w[0][3:0];
    r.hopping = w[0][4];
    r.ack_small = w[0][5];
    r.dmrs = w[0][29:16];
    for (int l = 0; l < 14; l++) r.data_res[l] = (l % 2 == 0) ? w[1+l/2][11:0] : w[1+l/2][27:16];
    for (int h = 0; h < 2; h++) begin
      r.reserved[h] = w[8+2*h][15:0];
      r.ack[h] = w[8+2*h][31:16];
      r.csi1[h] = w[9+2*h][15:0];
      r.csi2[h] = w[9+2*h][31:16];
    end
    r.out_addr = {w[13][7:0], w[12]};
    return r;
  endfunction

  function automatic void queue_readback(job_t j, err_e e, tdesc_t d);
    readback_t item;
    item.tag = j.tag;
    if (e == ERR_NONE && d.uci) begin
      item.record = decode_record(d.record);
      item.own = 1;
      shadow[j.tag] = item.record;
      shadow_known[j.tag] = 1;
      readbacks.push_back(item);
    end else if (shadow_known[j.tag]) begin
      item.record = shadow[j.tag];
      item.own = 0;
      if (e != ERR_NONE && d.uci) rejected_unchanged_reads++;
      readbacks.push_back(item);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      uci_rec.rd_valid <= 1'b0;
      uci_rec.rd_tag <= '0;
      read_sent <= 1'b0;
      read_due <= 1'b0;
      readbacks.delete();
    end else begin
      if (read_due) begin
        if (uci_rec.rd_record !== read_due_item.record) begin
          $display("FAIL: record of tag %0d read back as %p, expected %p (%s)", read_due_item.tag, uci_rec.rd_record, read_due_item.record,
                   read_due_item.own ? "stored by its job" : "left by an earlier job");
          errors++;
        end else if (read_due_item.own) begin
          own_reads++;
        end else begin
          unchanged_reads++;
        end
      end
      read_due <= read_sent;
      read_due_item <= read_sent_item;
      read_sent <= 1'b0;
      uci_rec.rd_valid <= 1'b0;
      if (readbacks.size() > 0) begin
        readback_t item;
        item = readbacks.pop_front();
        read_sent_item <= item;
        read_sent <= 1'b1;
        uci_rec.rd_valid <= 1'b1;
        uci_rec.rd_tag <= item.tag;
      end
    end
  end

  // Setup and helpers
  task automatic setup_ue(int u, int ring, int cpl);
    ue_enable[u] = 1;
    desc_base[u] = DESC_REGION + 64'h10000 * u;
    desc_size[u] = ring;
    desc_prod[u] = 0;
    cpl_size[u] = cpl;
    cpl_read[u] = 0;
    scale[u] = u % 8;
    sb_format[u] = 0;
    sb_base[u] = WINDOW_BASE + 64'h100_0000 * u;
    sb_limit[u] = sb_base[u] + 64'h10_0000;
    res_base[u] = WINDOW_BASE + 64'h80_0000_0000 + 64'h100_0000 * u;
    res_limit[u] = res_base[u] + 64'h1_0000;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    freeze_cycle = 0;
    release_budget = -1;
    global_enable = 1;
    horizon = 32'h4000_0000;
    for (int u = 0; u < UES; u++) begin
      ue_enable[u] = 0;
      desc_base[u] = DESC_REGION + 64'h10000 * u;
      desc_size[u] = 16;
      desc_prod[u] = 0;
      cpl_size[u] = 64;
      cpl_read[u] = 0;
      scale[u] = 0;
      sb_format[u] = 0;
      sb_base[u] = 0;
      sb_limit[u] = 0;
      res_base[u] = 0;
      res_limit[u] = 0;
      posted[u].delete();
      posted_slot[u].delete();
      posted_read_err[u].delete();
      to_release[u].delete();
      unfinished_deadlines[u].delete();
      fetched[u] = 0;
      cpl_written[u] = 0;
    end
    seen_wr.delete();
    seen_sched.delete();
    ar_seen.delete();
    beats_returned.delete();
    records_placed = 0;
    foreach (shadow_known[t]) shadow_known[t] = 0;
    foreach (slot_record[u]) slot_record[u].delete();
    accepted_count = 0;
    rejected_count = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_quiet(int cycles = 400);
    int quiet;
    quiet = 0;
    while (quiet < cycles) begin
      @(posedge clk);
      if (rd.ar_valid || rd.r_valid || wr_job.valid || tag_free.valid || reqs.size() > 0) quiet = 0;
      else quiet++;
    end
  endtask

  task automatic expect_all_fetched(string name);
    for (int u = 0; u < UES; u++) begin
      if (posted[u].size() != 0) begin
        $display("FAIL: %s: UE %0d has %0d descriptors not fetched", name, u, posted[u].size());
        errors++;
      end
      if (int'(stat.desc_cons[u]) != desc_prod[u]) begin
        $display("FAIL: %s: UE %0d consumer index %0d, producer %0d", name, u, stat.desc_cons[u], desc_prod[u]);
        errors++;
      end
    end
  endtask

  // Validation cases: a legal job changed in one or two fields
  tdesc_t cases[$];

  function automatic void add_case(tdesc_t d);
    cases.push_back(d);
  endfunction

  task automatic build_cases(int u);
    tdesc_t b;
    tdesc_t d;
    b = base_desc(u, 0);

    // Graph
    add_case(b);
    d = b;
    d.zc = 383;
    d.kp = 22 * 383;
    add_case(d);
    d = b;
    d.zc = 416;
    d.kp = 22 * 416 - 100;
    d.filler = 100;
    add_case(d);
    d = b;
    d.zc = 2;
    d.kp = 44;
    d.c = 1;
    d.c_first = 1;
    d.ncb = 48;
    d.e_first = 32;
    add_case(d);
    d = b;
    d.filler = 8;
    d.kp = 8440;
    add_case(d);
    d = b;
    d.filler = 9;
    d.kp = 8440;
    add_case(d);
    d = b;
    d.bg2 = 1;
    d.kp = 3840;
    d.ncb = 50 * 384;
    add_case(d);
    d = b;
    d.bg2 = 1;
    d.kp = 3840 + 8;
    d.ncb = 50 * 384;
    add_case(d);

    // Smallest K' on either graph, and one step below it
    d = b;
    d.kp = 2 * 384;
    d.filler = 22 * 384 - d.kp;
    add_case(d);
    d.kp = 2 * 384 - 8;
    d.filler = 22 * 384 - d.kp;
    add_case(d);
    d = b;
    d.bg2 = 1;
    d.kp = 2 * 384;
    d.filler = 10 * 384 - d.kp;
    d.ncb = 50 * 384;
    add_case(d);
    d.kp = 2 * 384 - 8;
    d.filler = 10 * 384 - d.kp;
    add_case(d);
    d = b;
    d.zc = 4;
    d.kp = 8;
    d.filler = 80;
    d.c = 1;
    d.c_first = 1;
    d.ncb = 96;
    d.e_first = 32;
    add_case(d);
    d.kp = 7;
    d.filler = 81;
    add_case(d);

    // Size
    d = b;
    d.c = 152;
    d.c_first = 0;
    d.sb_offset = 0;
    add_case(d);
    d = b;
    d.zc = 64;
    d.kp = 22 * 64;
    d.ncb = 66 * 64;
    d.c = 152;
    d.c_first = 0;
    d.e_rest = 9376;
    d.sb_offset = 0;
    d.out_addr = res_base[u];
    add_case(d);
    d.c = 153;
    add_case(d);
    d = b;
    d.c = 153;
    d.c_first = 0;
    add_case(d);
    d = b;
    d.c = 0;
    d.c_first = 0;
    add_case(d);
    d = b;
    d.c_first = 3;
    add_case(d);
    d = b;
    d.c_first = 4;
    add_case(d);
    d = b;
    d.c = 1;
    d.c_first = 1;
    d.tbcrc24 = 0;
    add_case(d);
    d = b;
    d.c = 2;
    d.c_first = 1;
    d.tbcrc24 = 0;
    add_case(d);
    d = b;
    d.zc = 2;
    d.kp = 32;
    d.filler = 12;
    d.c = 1;
    d.c_first = 1;
    d.ncb = 48;
    d.e_first = 32;
    add_case(d);
    d = b;
    d.zc = 2;
    d.kp = 36;
    d.filler = 8;
    d.c = 1;
    d.c_first = 1;
    d.ncb = 48;
    d.e_first = 32;
    add_case(d);
    d = b;
    d.zc = 2;
    d.kp = 32;
    d.filler = 12;
    d.c = 2;
    d.c_first = 2;
    d.ncb = 48;
    d.e_first = 32;
    add_case(d);
    d = b;
    d.zc = 2;
    d.kp = 24;
    d.filler = 20;
    d.c = 2;
    d.c_first = 2;
    d.ncb = 48;
    d.e_first = 32;
    add_case(d);

    // Rate
    for (int q = 0; q <= 9; q++) begin
      d = b;
      d.qm = q;
      d.layers = 1;
      d.e_first = 9360;
      d.e_rest = 9360;
      add_case(d);
    end
    for (int l = 0; l <= 7; l++) begin
      d = b;
      d.layers = l;
      d.qm = 1;
      d.e_first = 9360;
      d.e_rest = 9360;
      add_case(d);
    end
    d = b;
    d.ncb = 66 * 384;
    add_case(d);
    d = b;
    d.ncb = 66 * 384 + 1;
    add_case(d);
    d = b;
    d.ncb = 24 * 384;
    add_case(d);
    d = b;
    d.ncb = 24 * 384 - 1;
    add_case(d);
    d = b;
    d.bg2 = 1;
    d.kp = 3840;
    d.ncb = 50 * 384 + 1;
    add_case(d);
    d = b;
    d.bg2 = 1;
    d.kp = 3840;
    d.ncb = 12 * 384;
    add_case(d);
    d = b;
    d.bg2 = 1;
    d.kp = 3840;
    d.ncb = 12 * 384 - 1;
    add_case(d);
    d = b;
    d.e_first = 0;
    add_case(d);
    d = b;
    d.e_rest = 0;
    add_case(d);
    d = b;
    d.c_first = 0;
    d.e_first = 0;
    add_case(d);
    d = b;
    d.c_first = 3;
    d.e_rest = 0;
    add_case(d);
    d = b;
    d.e_first = 9376 + 16;
    add_case(d);
    d = b;
    d.e_first = 9376 + 8;
    add_case(d);
    d = b;
    d.e_rest = 9408 + 4;
    add_case(d);
    // Multiples of 3, 9 and 18 at their boundaries
    d = b;
    d.qm = 6;
    d.layers = 1;
    d.e_first = 9366;
    d.e_rest = 9366;
    add_case(d);
    d = b;
    d.qm = 6;
    d.layers = 1;
    d.e_first = 9366 + 2;
    d.e_rest = 9366;
    add_case(d);
    d = b;
    d.qm = 6;
    d.layers = 1;
    d.e_first = 9366 + 3;
    d.e_rest = 9366;
    add_case(d);
    d = b;
    d.qm = 6;
    d.layers = 3;
    d.e_first = 18 * 520;
    d.e_rest = 18 * 520;
    add_case(d);
    d = b;
    d.qm = 6;
    d.layers = 3;
    d.e_first = 18 * 520 + 6;
    d.e_rest = 18 * 520;
    add_case(d);
    d = b;
    d.qm = 6;
    d.layers = 3;
    d.e_first = 18 * 520 + 9;
    d.e_rest = 18 * 520;
    add_case(d);
    d = b;
    d.qm = 6;
    d.layers = 3;
    d.e_first = 18 * 3640;
    d.e_rest = 18 * 3640;
    add_case(d);
    d = b;
    d.qm = 1;
    d.layers = 3;
    d.e_first = 65535;
    d.e_rest = 65535;
    add_case(d);
    d = b;
    d.qm = 1;
    d.layers = 3;
    d.e_first = 65534;
    d.e_rest = 65535;
    add_case(d);
    d = b;
    d.qm = 8;
    d.layers = 3;
    d.e_first = 24 * 390;
    d.e_rest = 24 * 390;
    add_case(d);
    d = b;
    d.qm = 8;
    d.layers = 3;
    d.e_first = 24 * 390 + 8;
    d.e_rest = 24 * 390;
    add_case(d);
    d = b;
    d.qm = 8;
    d.layers = 4;
    d.e_first = 32 * 2047;
    d.e_rest = 32 * 2047;
    add_case(d);

    // Iterations
    d = b;
    d.iter_cap = 0;
    add_case(d);
    d = b;
    d.iter_cap = 1;
    add_case(d);
    d = b;
    d.iter_cap = 31;
    add_case(d);

    // Soft-buffer window: 3 strides of 25344 bytes each
    d = b;
    d.sb_offset = 32'h10_0000 - 3 * 25344;
    add_case(d);
    d = b;
    d.sb_offset = 32'h10_0000 - 3 * 25344 + 32;
    add_case(d);
    d = b;
    d.sb_offset = 32'h10;
    add_case(d);
    d = b;
    d.sb_offset = 32'hffff_ffe0;
    add_case(d);
    d = b;
    d.ncb = 25343;
    d.sb_offset = 32'h10_0000 - 3 * 25344;
    add_case(d);
    d = b;
    d.ncb = 25313;
    d.sb_offset = 32'h10_0000 - 3 * 25344 + 64;
    add_case(d);
    d = b;
    d.ncb = 25312;
    d.sb_offset = 32'h10_0000 - 3 * 25344 + 96;
    add_case(d);

    // Result window: 3 code blocks of 1053 bytes, status 24 bytes
    d = b;
    d.out_addr = res_base[u];
    add_case(d);
    d = b;
    d.out_addr = res_base[u] - 1;
    add_case(d);
    d = b;
    d.out_addr = res_limit[u] - 3 * 1053;
    add_case(d);
    d = b;
    d.out_addr = res_limit[u] - 3 * 1053 + 1;
    add_case(d);
    d = b;
    d.status_addr = res_base[u];
    add_case(d);
    d = b;
    d.status_addr = res_base[u] - 8;
    add_case(d);
    d = b;
    d.status_addr = res_limit[u] - 24;
    add_case(d);
    d = b;
    d.status_addr = res_limit[u] - 16;
    add_case(d);
    d = b;
    d.status_addr = res_base[u] + 4;
    add_case(d);
    d = b;
    d.c = 1;
    d.c_first = 1;
    d.out_addr = res_limit[u] - 1056;
    add_case(d);
    d = b;
    d.c = 1;
    d.c_first = 1;
    d.out_addr = res_limit[u] - 1055;
    add_case(d);

    // Error order: two rules broken at once
    d = b;
    d.zc = 383;
    d.c = 0;
    add_case(d);
    d = b;
    d.c = 0;
    d.qm = 3;
    add_case(d);
    d = b;
    d.qm = 3;
    d.iter_cap = 0;
    add_case(d);
    d = b;
    d.iter_cap = 0;
    d.sb_offset = 4;
    add_case(d);
    d = b;
    d.sb_offset = 4;
    d.status_addr = 3;
    add_case(d);
    d = b;
    d.status_addr = 3;
    d.deadline = 32'(counter) - 5;
    add_case(d);
    d = b;
    d.kp = 100;
    d.deadline = 0;
    add_case(d);
  endtask

  // Test 1: in-order fetch through ring wrap-around
  task automatic test_ring();
    do_reset();
    setup_ue(3, 8, 64);
    for (int i = 0; i < 20; i++) begin
      post(3, base_desc(3, i));
      repeat ($urandom_range(20)) @(posedge clk);
    end
    wait_quiet();
    expect_all_fetched("ring");
    if (fetched[3] != 20 || seen_sched.size() != 20) begin
      $display("FAIL: ring: fetched %0d, to scheduler %0d", fetched[3], seen_sched.size());
      errors++;
    end
  endtask

  // Test 2: every rule at its boundary, and the order of rules
  task automatic test_rules();
    int expected_rejects;
    do_reset();
    freeze_cycle = 1;
    setup_ue(5, 256, 512);
    cases.delete();
    build_cases(5);
    expected_rejects = 0;
    foreach (cases[i]) begin
      cases[i].sw_tag = i;
      post(5, cases[i], 0);
    end
    // Read errors on either beat
    post(5, base_desc(5, 900), 1);
    post(5, cases[2], 2);
    wait_quiet();
    expect_all_fetched("rules");
    if (accepted_count + rejected_count != fetched[5]) begin
      $display("FAIL: rules: %0d accepted and %0d rejected events for %0d jobs", accepted_count, rejected_count, fetched[5]);
      errors++;
    end

    // Deadline distances at the horizon, with the counter frozen
    horizon = 1000;
    begin
      tdesc_t d;
      d = base_desc(5, 1);
      d.deadline = 32'(counter) + 1;
      post(5, d);
      d.deadline = 32'(counter) + 1000;
      post(5, d);
      d.deadline = 32'(counter) + 1001;
      post(5, d);
      d.deadline = 32'(counter);
      post(5, d);
      d.deadline = 32'(counter) - 1;
      post(5, d);
    end
    wait_quiet();
    horizon = 32'h4000_0000;

    // Order against unfinished jobs: hold completions while three jobs pass
    release_budget = 0;
    begin
      tdesc_t d;
      d = base_desc(5, 2);
      d.deadline = 32'(counter) + 5000;
      post(5, d);
      d.deadline = 32'(counter) + 4999;
      post(5, d);
      d.deadline = 32'(counter) + 5000;
      post(5, d);
    end
    wait_quiet(100);
    release_budget = -1;
    wait_quiet();
    // Once those are finished an earlier deadline is fine again
    begin
      tdesc_t d;
      d = base_desc(5, 3);
      d.deadline = 32'(counter) + 10;
      post(5, d);
    end
    wait_quiet();
    expect_all_fetched("deadlines");
    $display("rules: %0d jobs, %0d accepted, %0d rejected", fetched[5], accepted_count, rejected_count);
  endtask

  // Soft-buffer extent in the 4-bit format: a stride of 32 * ceil(Ncb / 64) bytes, 12,672
  // for Ncb 25,344, then the same descriptors after the UE went back to 8 bits
  task automatic test_sb_format();
    tdesc_t b;
    tdesc_t d;
    tdesc_t list[$];
    do_reset();
    freeze_cycle = 1;
    setup_ue(9, 64, 128);
    b = base_desc(9, 0);
    d = b;
    d.sb_offset = 32'h10_0000 - 3 * 12672;
    list.push_back(d);
    d.sb_offset = 32'h10_0000 - 3 * 12672 + 32;
    list.push_back(d);
    d.sb_offset = 32'h10_0000 - 3 * 25344;
    list.push_back(d);
    d.ncb = 25343;
    d.sb_offset = 32'h10_0000 - 3 * 12672;
    list.push_back(d);
    d.ncb = 25281;
    d.sb_offset = 32'h10_0000 - 3 * 12672 + 32;
    list.push_back(d);
    d.ncb = 25280;
    d.sb_offset = 32'h10_0000 - 3 * 12672 + 96;
    list.push_back(d);
    d.ncb = 25280;
    d.sb_offset = 32'h10_0000 - 3 * 12672 + 128;
    list.push_back(d);
    d = b;
    d.zc = 3;
    d.kp = 64;
    d.filler = 2;
    d.ncb = 197;
    d.c = 152;
    d.c_first = 0;
    d.e_rest = 32;
    d.sb_offset = 32'h10_0000 - 152 * 128;
    list.push_back(d);
    d.sb_offset = 32'h10_0000 - 152 * 128 + 32;
    list.push_back(d);
    sb_format[9] = 1;
    foreach (list[i]) begin
      list[i].sw_tag = i;
      post(9, list[i]);
    end
    wait_quiet();
    sb_format[9] = 0;
    foreach (list[i]) begin
      list[i].sw_tag = 100 + i;
      post(9, list[i]);
    end
    wait_quiet();
    expect_all_fetched("soft-buffer format");
    freeze_cycle = 0;
    $display("soft-buffer format: %0d jobs, %0d accepted, %0d rejected", fetched[9], accepted_count, rejected_count);
  endtask

  // Test 3: reserved tags. Half the UEs flood the table and never complete;
  // every other UE must still get its reserved tag.
  task automatic test_reservation();
    int heavy;
    int total;
    do_reset();
    release_budget = 0;
    heavy = UES / 2;
    for (int u = 0; u < UES; u++) setup_ue(u, 16, 64);
    for (int u = 0; u < heavy; u++) for (int i = 0; i < 8; i++) post(u, base_desc(u, i));
    wait_quiet(200);
    total = 0;
    for (int u = 0; u < UES; u++) total += stat.tags_held[u];
    if (total != heavy + (JOBS - UES)) begin
      $display("FAIL: reservation: %0d tags held by the heavy UEs, expected %0d", total, heavy + (JOBS - UES));
      errors++;
    end
    for (int u = 0; u < heavy; u++) begin
      if (stat.tags_held[u] == 0 || stat.tags_held[u] > 4) begin
        $display("FAIL: reservation: UE %0d holds %0d tags", u, stat.tags_held[u]);
        errors++;
      end
    end
    // Every other UE posts one job and gets it fetched
    for (int u = heavy; u < UES; u++) post(u, base_desc(u, 100 + u));
    wait_quiet(200);
    for (int u = heavy; u < UES; u++) begin
      if (fetched[u] != 1 || stat.tags_held[u] != 1) begin
        $display("FAIL: reservation: UE %0d fetched %0d with the table full", u, fetched[u]);
        errors++;
      end
    end
    // Release everything and let the heavy UEs drain
    release_budget = -1;
    wait_quiet();
    expect_all_fetched("reservation");

    // Per-UE cap with plenty of shared tags
    do_reset();
    release_budget = 0;
    setup_ue(1, 16, 64);
    for (int i = 0; i < 9; i++) post(1, base_desc(1, i));
    wait_quiet(200);
    if (stat.tags_held[1] != 4) begin
      $display("FAIL: cap: UE 1 holds %0d tags", stat.tags_held[1]);
      errors++;
    end
    release_budget = -1;
    wait_quiet();
    expect_all_fetched("cap");
  endtask

  // Test 4: completion-ring room. Software stops reading one UE's ring; it stops
  // at the ring's room while another UE keeps going.
  task automatic test_ring_room();
    int unread;
    int expect_held;
    do_reset();
    setup_ue(2, 32, 6);
    setup_ue(7, 32, 64);
    release_budget = 0;
    for (int i = 0; i < 20; i++) post(2, base_desc(2, i));
    wait_quiet(200);
    // Room: unread + held + 1 <= size - 1 with nothing unread gives 4
    if (stat.tags_held[2] != 4) begin
      $display("FAIL: ring room: held %0d with an empty ring of 6", stat.tags_held[2]);
      errors++;
    end
    // Completions land but software reads none: the ring fills up
    unread = 0;
    for (int step = 0; step < 6; step++) begin
      release_budget = 1;
      wait_quiet(100);
      unread++;
      expect_held = 6 - 1 - unread;
      if (expect_held > 4) expect_held = 4;
      if (int'(stat.tags_held[2]) != expect_held) begin
        $display("FAIL: ring room: %0d unread, held %0d, expected %0d", unread, stat.tags_held[2], expect_held);
        errors++;
      end
      if (expect_held == 0) break;
    end
    // Another UE is not held up
    for (int i = 0; i < 6; i++) post(7, base_desc(7, i));
    release_budget = -1;
    repeat (600) @(posedge clk);
    if (fetched[7] != 6) begin
      $display("FAIL: ring room: UE 7 fetched %0d of 6 behind a full ring", fetched[7]);
      errors++;
    end
    if (stat.tags_held[2] != 0) begin
      $display("FAIL: ring room: UE 2 holds %0d tags with a full ring", stat.tags_held[2]);
      errors++;
    end
    // Software reads one entry, then everything
    release_budget = 0;
    cpl_read[2] = (cpl_read[2] + 1) % 6;
    wait_quiet(100);
    if (stat.tags_held[2] != 1 || fetched[2] != 6) begin
      $display("FAIL: ring room: one entry read gave %0d held, %0d fetched", stat.tags_held[2], fetched[2]);
      errors++;
    end
    release_budget = -1;
    for (int k = 0; k < 40 && posted[2].size() > 0; k++) begin
      cpl_read[2] = cpl_written[2];
      wait_quiet(60);
    end
    expect_all_fetched("ring room");
  endtask

  // Test 5: a doorbell in the cycle of a fetch, swept across the fetch
  task automatic test_doorbell();
    for (int offset = 0; offset < 12; offset++) begin
      do_reset();
      setup_ue(4, 8, 64);
      latency_max  = 3;
      ar_ready_pct = 100;
      post(4, base_desc(4, 0));
      repeat (offset) @(posedge clk);
      post(4, base_desc(4, 1));
      post(4, base_desc(4, 2));
      wait_quiet(100);
      expect_all_fetched("doorbell");
      if (ar_seen.size() != 3) begin
        $display("FAIL: doorbell at %0d: %0d reads for 3 descriptors", offset, ar_seen.size());
        errors++;
      end
    end
    latency_max  = 40;
    ar_ready_pct = 70;
  endtask

  // Test 6: random traffic over many UEs with backpressure
  task automatic test_random(int seed_jobs);
    int active[$];
    do_reset();
    for (int k = 0; k < 6; k++) begin
      int u;
      u = $urandom_range(UES - 1);
      if (ue_enable[u]) continue;
      setup_ue(u, 2 + $urandom_range(14), 4 + $urandom_range(20));
      sb_format[u] = 1'($urandom_range(1));
      active.push_back(u);
    end
    wr_ready_pct = 50;
    sched_ready_pct = 50;
    for (int i = 0; i < seed_jobs; i++) begin
      int u;
      int room;
      u = active[$urandom_range(active.size()-1)];
      room = (int'(stat.desc_cons[u]) - desc_prod[u] - 1 + desc_size[u]) % desc_size[u];
      if (room > 0) post(u, base_desc(u, i));
      repeat ($urandom_range(6)) @(posedge clk);
      if ($urandom_range(9) == 0) cpl_read[u] = cpl_written[u];
    end
    for (int k = 0; k < 200; k++) begin
      foreach (active[i]) cpl_read[active[i]] = cpl_written[active[i]];
      repeat (20) @(posedge clk);
    end
    wait_quiet();
    expect_all_fetched("random");
    wr_ready_pct = 80;
    sched_ready_pct = 80;
  endtask

  // Test 7: reset in mid-traffic, then a doorbell in the first cycle after it
  task automatic test_reset();
    do_reset();
    setup_ue(6, 16, 64);
    for (int i = 0; i < 10; i++) post(6, base_desc(6, i));
    repeat (25) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (rd.ar_valid || wr_job.valid || sched_job.valid) begin
      $display("FAIL: reset: a port is active in reset");
      errors++;
    end
    for (int u = 0; u < UES; u++) begin
      if (stat.tags_held[u] != 0 || stat.desc_cons[u] != 0) begin
        $display("FAIL: reset: UE %0d state survives reset", u);
        errors++;
      end
    end
    do_reset();
    setup_ue(6, 16, 64);
    @(negedge clk);
    post(6, base_desc(6, 50));
    post(6, base_desc(6, 51));
    wait_quiet();
    expect_all_fetched("reset");
  endtask

  // Generated UCI cases: descriptor and record words with the model's verdict
  string case_dir;
  tdesc_t uci_cases[$];
  string uci_names[$];
  int uci_desc_err[$];
  int uci_ue;
  longint uci_sb_base;
  longint uci_sb_limit;
  longint uci_res_base;
  longint uci_res_limit;

  task automatic load_uci_cases(string file);
    int fd;
    int code;
    string tag;
    int case_verdict;
    int desc_err;
    int rec_err;
    int ahead;
    bit [31:0] w[16];
    tdesc_t d;
    uci_cases.delete();
    uci_names.delete();
    uci_desc_err.delete();
    fd = $fopen({case_dir, "/", file}, "r");
    if (fd == 0) begin
      $display("FAIL: no case file %s in %s", file, case_dir);
      errors++;
      return;
    end
    code = $fscanf(fd, "%s %d %h %h %h %h", tag, uci_ue, uci_sb_base, uci_sb_limit, uci_res_base, uci_res_limit);
    if (code != 6 || tag != "window") begin
      $display("FAIL: %s: no window line", file);
      errors++;
      return;
    end
    forever begin
      code = $fscanf(fd, "%s %h %d %d %d", tag, case_verdict, desc_err, rec_err, ahead);
      if (code != 5) break;
      for (int i = 0; i < 16; i++) code += $fscanf(fd, "%h", w[i]);
      for (int i = 0; i < 16; i++) code += $fscanf(fd, "%h", d.record[i]);
      if (code != 37) begin
        $display("FAIL: %s: short line for case %s", file, tag);
        errors++;
        break;
      end
      d.zc = int'(w[0][8:0]);
      d.bg2 = w[0][12];
      d.rv = int'(w[0][17:16]);
      d.qm = int'(w[0][23:20]);
      d.layers = int'(w[0][26:24]);
      d.tbcrc24 = w[0][28];
      d.kp = int'(w[1][13:0]);
      d.filler = int'(w[1][29:16]);
      d.c = int'(w[2][7:0]);
      d.c_first = int'(w[2][15:8]);
      d.harq = int'(w[2][19:16]);
      d.ndi = w[2][20];
      d.iter_cap = int'(w[2][28:24]);
      d.ncb = int'(w[3][14:0]);
      d.e_first = int'(w[4][15:0]);
      d.e_rest = int'(w[4][31:16]);
      // The deadline is set at posting, this far ahead of the counter
      d.deadline = 32'(ahead);
      d.sw_tag = w[6];
      d.sb_offset = w[7];
      d.llr_addr = {w[9][7:0], w[8]};
      d.out_addr = {w[11][7:0], w[10]};
      d.status_addr = {w[13][7:0], w[12]};
      d.uci = w[14][0];
      d.uci_addr = {w[15][7:0], w[14][31:6], 6'd0};
      d.record_err = rec_err;
      d.verdict = case_verdict;
      uci_cases.push_back(d);
      uci_names.push_back(tag);
      uci_desc_err.push_back(desc_err);
    end
    $fclose(fd);
    if (uci_cases.size() == 0) begin
      $display("FAIL: %s holds no case", file);
      errors++;
    end
  endtask

  function automatic void set_uci_window(int u);
    sb_base[u] = uci_sb_base;
    sb_limit[u] = uci_sb_limit;
    res_base[u] = uci_res_base;
    res_limit[u] = uci_res_limit;
  endfunction

  task automatic post_uci(int u, int index);
    tdesc_t d;
    d = uci_cases[index];
    d.deadline = 32'(counter) + d.deadline;
    post(u, d, uci_desc_err[index]);
  endtask

  // Test 8: every UCI rule just passing and just failing, read errors of the record on either
  // beat, and the order of the UCI rules among the others
  task automatic test_uci_rules();
    int first_ar[longint];
    do_reset();
    freeze_cycle = 1;
    load_uci_cases("uci_rules.txt");
    setup_ue(uci_ue, 256, 512);
    set_uci_window(uci_ue);
    foreach (uci_cases[i]) post_uci(uci_ue, i);
    wait_quiet();
    expect_all_fetched("UCI rules");

    // The record is read once, after its descriptor, and not at all after a descriptor read error
    foreach (ar_seen[i]) begin
      if (first_ar.exists(ar_seen[i])) begin
        $display("FAIL: UCI rules: address %h read twice", ar_seen[i]);
        errors++;
      end
      first_ar[ar_seen[i]] = i;
    end
    for (int i = 0; i < uci_cases.size(); i++) begin
      longint desc_addr;
      longint record_addr;
      desc_addr = desc_base[uci_ue] + 64 * i;
      record_addr = RECORD_REGION + 64 * i;
      if (uci_desc_err[i] != 0) begin
        if (first_ar.exists(record_addr)) begin
          $display("FAIL: UCI rules: %s read its record after a descriptor read error", uci_names[i]);
          errors++;
        end
      end else if (!first_ar.exists(record_addr) || !first_ar.exists(desc_addr) || first_ar[record_addr] < first_ar[desc_addr]) begin
        $display("FAIL: UCI rules: %s did not read its record after its descriptor", uci_names[i]);
        errors++;
      end
    end
    freeze_cycle = 0;
    $display("UCI rules: %0d jobs, %0d accepted, %0d rejected, %0d records read back", fetched[uci_ue], accepted_count, rejected_count,
             own_reads);
  endtask

  // Test 9: jobs with and without UCI on three UEs under random latency and backpressure, with
  // enough jobs that tags come back to rejected jobs after an accepted record was stored
  task automatic test_uci_random(int count);
    int ues[3] = '{1, 5, 9};
    int next_case;
    int reads_before;
    do_reset();
    load_uci_cases("uci_random.txt");
    foreach (ues[i]) begin
      setup_ue(ues[i], 16, 64);
      set_uci_window(ues[i]);
    end
    wr_ready_pct = 50;
    sched_ready_pct = 50;
    latency_max = 60;
    next_case = 0;
    reads_before = rejected_unchanged_reads;
    for (int i = 0; i < count; i++) begin
      int u;
      int room;
      u = ues[$urandom_range(2)];
      room = (int'(stat.desc_cons[u]) - desc_prod[u] - 1 + desc_size[u]) % desc_size[u];
      if (room > 0) begin
        if ($urandom_range(2) != 0) begin
          post_uci(u, next_case);
          next_case = (next_case + 1) % uci_cases.size();
        end else begin
          post(u, base_desc(u, 0), $urandom_range(9) == 0 ? 1 + $urandom_range(1) : 0);
        end
      end
      repeat ($urandom_range(8)) @(posedge clk);
      if ($urandom_range(3) == 0) cpl_read[u] = cpl_written[u];
    end
    for (int k = 0; k < 200; k++) begin
      foreach (ues[i]) cpl_read[ues[i]] = cpl_written[ues[i]];
      repeat (20) @(posedge clk);
    end
    wait_quiet();
    expect_all_fetched("UCI random");
    if (rejected_unchanged_reads == reads_before) begin
      $display("FAIL: UCI random: no rejected UCI job got a tag whose stored record was known");
      errors++;
    end
    wr_ready_pct = 80;
    sched_ready_pct = 80;
    latency_max = 40;
    $display("UCI random: %0d jobs, %0d records read back, %0d unchanged tags read, %0d of them after a rejected UCI job",
             fetched[ues[0]] + fetched[ues[1]] + fetched[ues[2]], own_reads, unchanged_reads, rejected_unchanged_reads - reads_before);
  endtask

  initial begin
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = ".";
    test_ring();
    test_rules();
    test_sb_format();
    test_reservation();
    test_ring_room();
    test_doorbell();
    test_random(300);
    test_reset();
    test_uci_rules();
    test_uci_random(3000);
    if (own_reads == 0) begin
      $display("FAIL: no stored record was read back");
      errors++;
    end
    if (errors == 0) $display("PASS: tb_jobq (%0d UEs, %0d tags)", UES, JOBS);
    else begin
      $display("FAIL: tb_jobq with %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule
