// Top-level testbench: register program, memory image and result checks
`timescale 1ns / 1ps

module tb_top;

  localparam int UE_MAX = 64;
  localparam int REG_ID = 'h0000;
  localparam int REG_BUILD = 'h0004;
  localparam int REG_CTRL = 'h0008;
  localparam int REG_STATUS = 'h000C;
  localparam int REG_CYCLE_LO = 'h0010;
  localparam int REG_CYCLE_HI = 'h0014;
  localparam int REG_IRQ_ENABLE = 'h0024;
  localparam int REG_CPL_PENDING_0 = 'h0030;
  localparam int REG_CPL_PENDING_1 = 'h0034;
  localparam int REG_EVICTIONS = 'h005C;
  localparam int REG_ENGINE_BUSY = 'h0068;
  localparam int REG_ENGINE_ISSUE = 'h006C;
  localparam int REG_ENGINE_MULTI = 'h0070;
  localparam int REG_ENGINE_MULTI_ISSUE = 'h0074;
  localparam int SLICE_STRIDE = 'h10;
  localparam int ENGINES_MAX = 2;
  localparam int UE_BASE = 'h1000;
  localparam int UE_STRIDE = 'h80;
  localparam int UE_CTRL = 'h00;
  localparam int UE_CPL_BASE_LO = 'h20;
  localparam int UE_CPL_BASE_HI = 'h24;
  localparam int UE_CPL_SIZE = 'h28;
  localparam int UE_CPL_IDX = 'h2C;
  localparam int UE_CPL_READ = 'h30;
  localparam int IRQ_SLACK = 64;
  localparam int UTIL_SAMPLE_MIN = 1000;
  localparam int RESULT_ID = 4;
  localparam int UCI_ID = 5;
  localparam int CLOSE_GAP = 8;
  localparam real CLOCK_NS = 3.0;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // Ports of the block
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [255:0] m_axi_wdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [3:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic irq;

  ly_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .irq           (irq)
  );

  ly_tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  // Expected completions, in order per epoch and UE
  typedef struct {
    int           epoch;
    int           ue;
    bit           stale;
    longint       bits;
    logic [255:0] entry;
    logic [255:0] mask;
    bit           taken;
  } cpl_t;

  typedef struct {
    int     ue;
    longint tag;
    longint due;
  } bound_t;

  cpl_t          cpl_expect         [     $];
  bound_t        bounds             [     $];
  logic   [31:0] allowed            [longint];

  // Software view of the rings
  longint        cpl_base           [UE_MAX];
  int            cpl_size           [UE_MAX];
  bit            ue_enabled         [UE_MAX];
  bit            ue_held            [UE_MAX];
  int            sw_read            [UE_MAX];
  int            consumed           [UE_MAX];
  int            acked              [UE_MAX];
  int            ring_written       [UE_MAX];
  longint        bits_done          [UE_MAX];
  longint        last_done          [UE_MAX];
  logic   [31:0] irq_enable;

  string         case_dir;
  int            errors = 0;
  int            epoch = 0;
  longint        cycle = 0;
  longint        watchdog = 2000000;
  longint        bound_fixed = 4000;
  longint        bound_per_latency = 4;
  int            pair_jobs = 0;
  int            pair_close = 0;
  longint        tput_start = 0;
  real           tput_history       [     $];
  longint        done_cycle         [UE_MAX]  [$];
  longint        done_bits          [UE_MAX]  [$];
  int            share_weight       [UE_MAX];
  bit            axil_busy = 0;
  bit            in_reset = 1;
  bit            finished = 0;
  bit            verbose = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Reloaded outcomes of 4-bit retransmissions, each taken where its record's reload flag is set
  typedef struct {
    longint         flag;
    logic   [ 31:0] touch;
    logic   [255:0] mask;
    logic   [255:0] data;
  } reload_t;

  reload_t reload_lines[longint][$];
  int      reloads_seen = 0;

  // Soft-buffer beats at the port inside one window
  longint  sb_window_lo = 0;
  longint  sb_window_hi = 0;
  longint  sb_read_beats = 0;
  longint  sb_write_beats = 0;
  longint  sb_beats_kept[string][2];

  always @(posedge clk) begin
    if (m_axi_arvalid && m_axi_arready && m_axi_araddr >= sb_window_lo && m_axi_araddr < sb_window_hi)
      sb_read_beats <= sb_read_beats + m_axi_arlen + 1;
    if (m_axi_awvalid && m_axi_awready && m_axi_awaddr >= sb_window_lo && m_axi_awaddr < sb_window_hi)
      sb_write_beats <= sb_write_beats + m_axi_awlen + 1;
  end

  // LLR read beats at the port, from the first LLR burst after llrrate_start to the last beat returned
  longint  llr_rate_beats = 0;
  longint  llr_rate_first = -1;
  longint  llr_rate_last = -1;
  real     llr_rate_kept[string];

  // Cycles from each LLR request of the window to its first beat. The window opens at the first request, so
  // that burst's latency is part of the window's length.
  longint  llr_requests[$];
  bit      llr_burst_open = 0;
  longint  llr_rate_bursts = 0;
  longint  llr_rate_first_beat = -1;
  longint  llr_latency_sum = 0;
  longint  llr_latency_max = 0;
  real     llr_rate_tail_kept[string];

  // Keep this in one process with the window's counters. Every added static process draws a seed and shifts
  // those of the processes after it, which moves the memory timing of every seed.
  always @(posedge clk) begin
    longint requested;
    if (m_axi_arvalid && m_axi_arready && m_axi_arid == 1 && llr_rate_first < 0) llr_rate_first <= cycle;
    if (m_axi_rvalid && m_axi_rready && m_axi_rid == 1 && llr_rate_first >= 0) begin
      llr_rate_beats <= llr_rate_beats + 1;
      llr_rate_last  <= cycle;
    end

    // Request to first beat
    if (!rst_n) begin
      llr_requests.delete();
      llr_burst_open = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 1) llr_requests.push_back(cycle);
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == 1) begin
        if (!llr_burst_open && llr_requests.size() > 0) begin
          requested = llr_requests.pop_front();
          if (llr_rate_first >= 0 && requested >= llr_rate_first) begin
            if (llr_rate_first_beat < 0) llr_rate_first_beat = cycle;
            llr_rate_bursts++;
            llr_latency_sum += cycle - requested;
            if (cycle - requested > llr_latency_max) llr_latency_max = cycle - requested;
          end
        end
        llr_burst_open = !m_axi_rlast;
      end
    end
  end

  function automatic void report_llr_rate(string label, int line_no);
    real rate;
    if (llr_rate_beats == 0 || llr_rate_last < llr_rate_first) begin
      fail($sformatf("program line %0d: no LLR beat read for %s", line_no, label));
      return;
    end
    rate = real'(llr_rate_beats) / (llr_rate_last - llr_rate_first + 1);
    llr_rate_kept[label] = rate;
    $display("LLR load %s: %0d beats in %0d cycles, %0.3f beats a cycle", label, llr_rate_beats, llr_rate_last - llr_rate_first + 1, rate);
    $display("figure load_rate_%s %0.3f beats_per_cycle", label, rate);
    if (llr_rate_bursts > 0 && llr_rate_last >= llr_rate_first_beat) begin
      llr_rate_tail_kept[label] = real'(llr_rate_beats) / (llr_rate_last - llr_rate_first_beat + 1);
      $display("LLR load %s: %0d bursts, first beat after %0d cycles, then %0.3f beats a cycle, latency %0.1f cycles on average and %0d at most",
               label, llr_rate_bursts, llr_rate_first_beat - llr_rate_first, llr_rate_tail_kept[label],
               real'(llr_latency_sum) / llr_rate_bursts, llr_latency_max);
    end
  endfunction

  function automatic void report_llr_ratio(string with_uci, string without_uci, int minimum, int line_no);
    real percent;
    if (!llr_rate_kept.exists(with_uci) || !llr_rate_kept.exists(without_uci) || llr_rate_kept[without_uci] <= 0.0) begin
      fail($sformatf("program line %0d: no load rates %s and %s", line_no, with_uci, without_uci));
      return;
    end
    percent = 100.0 * llr_rate_kept[with_uci] / llr_rate_kept[without_uci];
    $display("load rate %s: %0.1f%% of %s (target at least %0d%%)", with_uci, percent, without_uci, minimum);
    $display("figure load_ratio_%s %0.1f %%", with_uci, percent);
    // Printed only, to show how much of the figure is the first burst's latency
    if (llr_rate_tail_kept.exists(with_uci) && llr_rate_tail_kept.exists(without_uci))
      $display("load rate %s from the first beat: %0.1f%% of %s", with_uci,
               100.0 * llr_rate_tail_kept[with_uci] / llr_rate_tail_kept[without_uci], without_uci);
    if (percent < minimum) fail($sformatf("program line %0d: load rate of %s below its target", line_no, with_uci));
  endfunction

  task automatic load_reloads();
    int             fd;
    string          kind;
    reload_t        item;
    logic   [ 39:0] addr;
    logic   [ 39:0] flag;
    int             lines;
    reload_lines.delete();
    reloads_seen = 0;
    fd = $fopen(path("reload.txt"), "r");
    if (fd == 0) begin
      fail("cannot open reload.txt");
      return;
    end
    lines = 0;
    while ($fscanf(fd, "%s %h %h %h %h %h", kind, flag, addr, item.touch, item.mask, item.data) == 6) begin
      if (kind != "r") fail($sformatf("reload.txt: unknown line kind %s", kind));
      item.flag = flag;
      reload_lines[longint'(addr) / 32].push_back(item);
      lines++;
    end
    if (!$feof(fd)) fail("reload.txt: a line does not parse");
    $fclose(fd);
    $display("reloaded outcomes: %0d lines", lines);
  endtask

  function automatic bit reload_flag(longint flag);
    logic [255:0] seen;
    if (!u_mem.byte_written(flag)) return 0;
    seen = u_mem.peek_line(flag / 32);
    return seen[8*(flag%32)+4];
  endfunction

  // Bytes of a line that a flagged record's reloaded outcome replaces
  function automatic void take_reloads(longint line, inout logic [255:0] mask, inout logic [255:0] data);
    if (!reload_lines.exists(line)) return;
    foreach (reload_lines[line][i]) begin
      reload_t item = reload_lines[line][i];
      if (!reload_flag(item.flag)) continue;
      if (item.flag / 32 == line && item.touch[item.flag%32]) reloads_seen++;
      for (int b = 0; b < 32; b++) begin
        if (!item.touch[b]) continue;
        mask[8*b+:8] = item.mask[8*b+:8];
        data[8*b+:8] = item.data[8*b+:8];
      end
    end
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("%0t ERROR %s", $time, text);
    if (errors > 40) begin
      $display("FAIL: too many errors");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic string path(string name);
    return {case_dir, "/", name};
  endfunction

  // Register port driver

  task automatic axil_lock();
    while (axil_busy) @(posedge clk);
    axil_busy = 1;
  endtask

  task automatic axil_unlock();
    axil_busy = 0;
  endtask

  // AW and W start in either order with a random gap between them
  task automatic axil_write_raw(input int addr, input logic [31:0] data, input logic [3:0] strb, input bit prompt = 0);
    int aw_delay;
    int w_delay;
    bit aw_done;
    bit w_done;
    int step;
    aw_delay = 0;
    w_delay  = 0;
    if (!prompt) begin
      case ($urandom_range(
          2, 0
      ))
        1: w_delay = $urandom_range(3, 1);
        2: aw_delay = $urandom_range(3, 1);
        default: ;
      endcase
    end
    aw_done = 0;
    w_done  = 0;
    step    = 0;
    s_axil_awaddr <= 16'(addr);
    s_axil_wdata  <= data;
    s_axil_wstrb  <= strb;
    while (!(aw_done && w_done)) begin
      if (!aw_done && step >= aw_delay) s_axil_awvalid <= 1'b1;
      if (!w_done && step >= w_delay) s_axil_wvalid <= 1'b1;
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1;
        s_axil_wvalid <= 1'b0;
      end
      step++;
    end
    repeat ($urandom_range(2, 0)) @(posedge clk);
    s_axil_bready <= 1'b1;
    @(posedge clk);
    while (!s_axil_bvalid) @(posedge clk);
    s_axil_bready <= 1'b0;
    if (s_axil_bresp != 2'b00) fail($sformatf("register write 0x%04h: response %0d", addr, s_axil_bresp));
  endtask

  task automatic axil_read_raw(input int addr, output logic [31:0] data);
    s_axil_araddr  <= 16'(addr);
    s_axil_arvalid <= 1'b1;
    @(posedge clk);
    while (!s_axil_arready) @(posedge clk);
    s_axil_arvalid <= 1'b0;
    repeat ($urandom_range(2, 0)) @(posedge clk);
    s_axil_rready <= 1'b1;
    @(posedge clk);
    while (!s_axil_rvalid) @(posedge clk);
    s_axil_rready <= 1'b0;
    data = s_axil_rdata;
    if (s_axil_rresp != 2'b00) fail($sformatf("register read 0x%04h: response %0d", addr, s_axil_rresp));
  endtask

  task automatic reg_write(input int addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    axil_lock();
    axil_write_raw(addr, data, strb);
    if (strb == 4'hF) note_write(addr, data);
    axil_unlock();
  endtask

  task automatic reg_read(input int addr, output logic [31:0] data);
    axil_lock();
    axil_read_raw(addr, data);
    axil_unlock();
  endtask

  // Keep the software view of ring settings in step with our own writes
  function automatic void note_write(int addr, logic [31:0] data);
    int ue;
    int offset;
    if (addr == REG_IRQ_ENABLE) irq_enable = data;
    if (addr < UE_BASE || addr >= UE_BASE + UE_MAX * UE_STRIDE) return;
    ue     = (addr - UE_BASE) / UE_STRIDE;
    offset = (addr - UE_BASE) % UE_STRIDE;
    if (ue_enabled[ue] && offset inside {UE_CPL_BASE_LO, UE_CPL_BASE_HI, UE_CPL_SIZE}) return;
    case (offset)
      UE_CTRL: ue_enabled[ue] = data[0];
      UE_CPL_BASE_LO: cpl_base[ue] = {cpl_base[ue][39:32], data[31:5], 5'b0};
      UE_CPL_BASE_HI: cpl_base[ue] = {data[7:0], cpl_base[ue][31:0]};
      UE_CPL_SIZE: cpl_size[ue] = int'(data[15:0]);
      default: ;
    endcase
  endfunction

  // Case files

  task automatic load_memory();
    int           fd;
    logic [ 39:0] addr;
    logic [ 31:0] mask;
    logic [255:0] data;
    int           lines;
    fd = $fopen(path("mem.txt"), "r");
    if (fd == 0) begin
      fail("cannot open mem.txt");
      return;
    end
    lines = 0;
    while ($fscanf(
        fd, "%h %h %h\n", addr, mask, data
    ) == 3) begin
      u_mem.poke_line(longint'(addr) / 32, mask, data);
      lines++;
    end
    if (!$feof(fd)) fail($sformatf("mem.txt: line %0d does not parse", lines + 1));
    $fclose(fd);
    $display("memory image: %0d lines", lines);
  endtask

  task automatic load_completions();
    int          fd;
    cpl_t        item;
    int          stale;
    logic [31:0] word;
    int          n;
    fd = $fopen(path("cpl.txt"), "r");
    if (fd == 0) begin
      fail("cannot open cpl.txt");
      return;
    end
    while ($fscanf(
        fd, "%d %d %d %d", item.epoch, item.ue, stale, item.bits
    ) == 4) begin
      item.stale = stale != 0;
      item.taken = 0;
      n = 0;
      for (int w = 0; w < 8; w++) begin
        n += $fscanf(fd, " %h", word);
        item.entry[32*w+:32] = word;
      end
      for (int w = 0; w < 8; w++) begin
        n += $fscanf(fd, " %h", word);
        item.mask[32*w+:32] = word;
      end
      if (n != 16) fail($sformatf("cpl.txt: entry %0d is short", cpl_expect.size() + 1));
      cpl_expect.push_back(item);
    end
    if (!$feof(fd)) fail($sformatf("cpl.txt: line %0d does not parse", cpl_expect.size() + 1));
    $fclose(fd);
    $display("expected completions: %0d", cpl_expect.size());
  endtask

  // Expected lines: bytes the block may write (touch), and the bits of
  // those that must match (mask). The cycle word and whatever the stimulus
  // leaves open carry a zero mask. A part file holds what the jobs finished so
  // far have written, and only its bytes are compared.
  task automatic check_regions(string name = "expect.txt", bit whole = 1);
    int             fd;
    string          kind;
    logic   [ 39:0] addr;
    logic   [ 31:0] touch;
    logic   [255:0] mask;
    logic   [255:0] data;
    logic   [255:0] seen;
    longint         line;
    int             compared;
    int             mismatches;
    int             unwritten;
    int             outside;
    int             twice;
    logic   [ 31:0] uci_strobes[longint];
    fd = $fopen(path(name), "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", name));
      return;
    end
    compared   = 0;
    mismatches = 0;
    unwritten  = 0;
    if (whole) load_reloads();
    while ($fscanf(
        fd, "%s %h %h %h %h", kind, addr, touch, mask, data
    ) == 5) begin
      if (kind != "c") fail($sformatf("%s: unknown line kind %s", name, kind));
      line = longint'(addr) / 32;
      seen = u_mem.peek_line(line);
      if (whole) begin
        allowed[line] = touch;
        take_reloads(line, mask, data);
      end
      for (int b = 0; b < 32; b++) begin
        if (!touch[b] || mask[8*b+:8] == 8'h00) continue;
        compared++;
        if (!u_mem.byte_written(line * 32 + b)) begin
          unwritten++;
          if (unwritten <= 10) fail($sformatf("byte 0x%010h never written (expected %02h)", line * 32 + b, data[8*b+:8]));
        end else if ((seen[8*b+:8] & mask[8*b+:8]) !== (data[8*b+:8] & mask[8*b+:8])) begin
          mismatches++;
          if (mismatches <= 20)
            fail($sformatf("byte 0x%010h is %02h, expected %02h under mask %02h", line * 32 + b, seen[8*b+:8], data[8*b+:8], mask[8*b+:8]));
        end
      end
    end
    if (!$feof(fd)) fail($sformatf("%s: a line does not parse", name));
    $fclose(fd);
    if (mismatches + unwritten > 0) fail($sformatf("%0d bytes differ and %0d were never written", mismatches, unwritten));
    if (!whole) begin
      $display("%0d: regions of %s: %0d bytes compared, %0d differ, %0d never written", cycle, name, compared, mismatches, unwritten);
      return;
    end

    outside = 0;
    foreach (u_mem.line_written[l]) begin
      logic [31:0] stray;
      stray = u_mem.line_written[l] & ~(allowed.exists(l) ? allowed[l] : 32'h0);
      if (stray != 0) begin
        outside++;
        if (outside <= 10) fail($sformatf("write outside the expected regions: line 0x%010h strobes %08h", l * 32, stray));
      end
    end

    // A UCI byte goes out once at most, whatever its burst's response
    twice = 0;
    foreach (u_mem.write_log[w]) begin
      longint      uci_line;
      logic [31:0] strobes;
      if (int'(u_mem.write_log[w].id) != UCI_ID) continue;
      uci_line = u_mem.write_log[w].line;
      strobes  = u_mem.write_log[w].strb;
      if (uci_strobes.exists(uci_line) && (uci_strobes[uci_line] & strobes) != 0) begin
        twice++;
        if (twice <= 10) fail($sformatf("UCI bytes written twice: line 0x%010h strobes %08h", uci_line * 32, uci_strobes[uci_line] & strobes));
      end
      uci_strobes[uci_line] = (uci_strobes.exists(uci_line) ? uci_strobes[uci_line] : 32'h0) | strobes;
    end
    $display("regions: %0d bytes compared, %0d differ, %0d never written, %0d lines written outside", compared, mismatches, unwritten, outside);
    $display("code blocks checked against their reloaded outcome: %0d", reloads_seen);
  endtask

  // Completion service: reads entries the way driver software would,
  // woken by the interrupt, and compares each with the next expected one

  function automatic int next_expected(int ue);
    foreach (cpl_expect[i]) if (!cpl_expect[i].taken && cpl_expect[i].epoch == epoch && cpl_expect[i].ue == ue) return i;
    return -1;
  endfunction

  function automatic int nth_expected(int ue, int n);
    int k = 0;
    foreach (cpl_expect[i]) begin
      if (cpl_expect[i].epoch == epoch && cpl_expect[i].ue == ue) begin
        if (k == n) return i;
        k++;
      end
    end
    return -1;
  endfunction

  function automatic void compare_entry(int ue, int slot);
    int           index;
    logic [255:0] seen;
    logic [255:0] want;
    logic [255:0] mask;
    index = next_expected(ue);
    seen  = u_mem.peek_line((cpl_base[ue] + 32 * slot) / 32);
    if (index < 0) begin
      fail($sformatf("UE %0d: unexpected completion in slot %0d: %h", ue, slot, seen));
      return;
    end
    cpl_expect[index].taken = 1;
    want = cpl_expect[index].entry;
    if (cpl_expect[index].stale) begin
      if (seen[32] === want[32]) fail($sformatf("UE %0d slot %0d: the entry write failed, yet its phase bit looks current (%h)", ue, slot, seen));
      return;
    end
    mask = cpl_expect[index].mask;
    mask[4*32+:32] = '0;
    if ((seen & mask) !== (want & mask))
      fail($sformatf(
           "UE %0d slot %0d: completion\n  seen     %h\n  expected %h\n  mask     %h (word 4, the cycle, never compared)", ue, slot, seen, want, mask
           ));
  endfunction

  task automatic service_ue(int ue);
    logic [31:0] value;
    int          index;
    int          fresh;
    int          base;
    base = UE_BASE + UE_STRIDE * ue;
    axil_read_raw(base + UE_CPL_IDX, value);
    index = int'(value[15:0]);
    if (cpl_size[ue] < 2 || index >= cpl_size[ue]) begin
      fail($sformatf("UE %0d: CPL_IDX %0d with ring size %0d", ue, index, cpl_size[ue]));
      return;
    end
    fresh = (index - sw_read[ue] + cpl_size[ue]) % cpl_size[ue];
    if (consumed[ue] + fresh > ring_written[ue])
      fail($sformatf("UE %0d: CPL_IDX %0d moved ahead of the entry write responses (%0d seen, %0d read)", ue, index, ring_written[ue], consumed[ue]));
    while (sw_read[ue] != index) begin
      compare_entry(ue, sw_read[ue]);
      sw_read[ue] = (sw_read[ue] + 1) % cpl_size[ue];
      consumed[ue]++;
    end
    axil_write_raw(base + UE_CPL_READ, sw_read[ue], 4'hF);
    acked[ue] = consumed[ue];
  endtask

  task automatic completion_service();
    logic [31:0] pending[2];
    int          served;
    forever begin
      @(posedge clk);
      if (in_reset || !irq) continue;
      axil_lock();
      if (in_reset) begin
        axil_unlock();
        continue;
      end
      axil_read_raw(REG_CPL_PENDING_0, pending[0]);
      axil_read_raw(REG_CPL_PENDING_1, pending[1]);
      served = 0;
      for (int ue = 0; ue < UE_MAX; ue++) begin
        if (!pending[ue/32][ue%32]) continue;
        if (!ue_enabled[ue]) fail($sformatf("CPL_PENDING shows UE %0d, which is not enabled", ue));
        if (ue_held[ue]) continue;
        service_ue(ue);
        served++;
      end
      axil_unlock();
      if (served == 0) repeat (64) @(posedge clk);
    end
  endtask

  // Write responses of completion entries, the interrupt's shadow and
  // the deadline bound
  function automatic void note_ring_write(longint addr);
    int index;
    longint tag;
    for (int ue = 0; ue < UE_MAX; ue++) begin
      if (cpl_size[ue] == 0) continue;
      if (addr < cpl_base[ue] || addr >= cpl_base[ue] + 32 * cpl_size[ue]) continue;
      index = nth_expected(ue, ring_written[ue]);
      ring_written[ue]++;
      if (index >= 0) begin
        bits_done[ue] += cpl_expect[index].bits;
        last_done[ue] = cycle;
        done_cycle[ue].push_back(cycle);
        done_bits[ue].push_back(cpl_expect[index].bits);
        tag = longint'(cpl_expect[index].entry[31:0]);
        foreach (bounds[b]) begin
          if (bounds[b].ue == ue && bounds[b].tag == tag) begin
            longint limit;
            limit = bound_fixed + bound_per_latency * u_mem.latency_seen;
            $display("deadline bound: UE %0d tag %0d completion response %0d cycles after the deadline (limit %0d + %0d * %0d = %0d)", ue, tag,
                     cycle - bounds[b].due, bound_fixed, bound_per_latency, u_mem.latency_seen, limit);
            if (cycle - bounds[b].due > limit) fail($sformatf("UE %0d tag %0d: completion later than the deadline bound", ue, tag));
          end
        end
      end
      return;
    end
  endfunction

  always @(posedge clk) begin
    while (u_mem.done_addr.size() > 0) begin
      longint addr;
      int     id;
      addr = u_mem.done_addr.pop_front();
      id   = u_mem.done_id.pop_front();
      if (id == RESULT_ID) note_ring_write(addr);
    end
  end

  int irq_high_idle = 0;
  int irq_low_busy = 0;
  always @(posedge clk) begin
    bit pending;
    pending = 0;
    for (int ue = 0; ue < UE_MAX; ue++) if (ue_enabled[ue] && ring_written[ue] != acked[ue]) pending = 1;
    if (in_reset || irq_enable != 32'h1) begin
      irq_high_idle <= 0;
      irq_low_busy  <= 0;
    end else begin
      irq_high_idle <= (irq && !pending) ? irq_high_idle + 1 : 0;
      irq_low_busy  <= (!irq && pending) ? irq_low_busy + 1 : 0;
      if (irq_high_idle == IRQ_SLACK) fail("irq stays high with no completion pending");
      if (irq_low_busy == IRQ_SLACK) fail("irq stays low while a completion is pending");
    end
  end

  // Program interpreter

  function automatic int wait_done(int ue, int count);
    return acked[ue] >= count;
  endfunction

  function automatic bit all_taken();
    foreach (cpl_expect[i]) if (cpl_expect[i].epoch == epoch && !cpl_expect[i].taken) return 0;
    return 1;
  endfunction

  // Bursts open per requester, and addresses fenced off after a reset
  localparam int DESC_ID = 0;
  localparam int LLR_ID = 1;
  localparam int SB_READ_ID = 2;
  localparam int SB_WRITE_ID = 3;
  localparam int REQUESTERS = 6;
  int      reads_open          [REQUESTERS];
  int      writes_open         [REQUESTERS];
  bit      result_write_is_ring[         $];
  longint  phase_bursts        [string];
  longint  fence_lo            [         $];
  longint  fence_hi            [         $];
  realtime released_at = -1;

  function automatic bit in_ring(longint addr);
    for (int ue = 0; ue < UE_MAX; ue++) if (cpl_size[ue] != 0 && addr >= cpl_base[ue] && addr < cpl_base[ue] + 32 * cpl_size[ue]) return 1;
    return 0;
  endfunction

  function automatic bit fenced(longint addr);
    foreach (fence_lo[i]) if (addr >= fence_lo[i] && addr < fence_hi[i]) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (reads_open[i]) reads_open[i] = 0;
      foreach (writes_open[i]) writes_open[i] = 0;
      result_write_is_ring.delete();
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        if (fenced(longint'(m_axi_araddr)))
          fail($sformatf("read of 0x%010h, an address of the traffic before reset", m_axi_araddr));
        if (m_axi_arid < REQUESTERS) reads_open[m_axi_arid]++;
        if (m_axi_arid == DESC_ID) phase_bursts["desc"]++;
        if (m_axi_arid == LLR_ID && reads_open[SB_READ_ID] == 0 && writes_open[SB_WRITE_ID] == 0) phase_bursts["load1"]++;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid < REQUESTERS) reads_open[m_axi_rid]--;
      if (m_axi_awvalid && m_axi_awready) begin
        if (fenced(longint'(m_axi_awaddr)))
          fail($sformatf("write to 0x%010h, an address of the traffic before reset", m_axi_awaddr));
        if (m_axi_awid < REQUESTERS) writes_open[m_axi_awid]++;
        if (m_axi_awid == SB_WRITE_ID) phase_bursts["load2"]++;
        if (m_axi_awid == RESULT_ID) begin
          result_write_is_ring.push_back(in_ring(longint'(m_axi_awaddr)));
          if (result_write_is_ring[$]) phase_bursts["cpl"]++;
          else phase_bursts["result"]++;
        end
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bid < REQUESTERS) begin
        writes_open[m_axi_bid]--;
        if (m_axi_bid == RESULT_ID && result_write_is_ring.size() > 0) void'(result_write_is_ring.pop_front());
      end
    end
  end

  // Stimulus of the last cycle of the next reset: a register write and read,
  // and a read beat and a write response of no burst on the memory port. None
  // of them may be taken. An ID below zero leaves that memory channel out.
  bit          edge_armed = 0;
  int          edge_write_addr;
  logic [31:0] edge_write_data;
  int          edge_read_addr;
  int          edge_read_id;
  int          edge_write_id;

  task automatic edge_stimulus();
    @(negedge clk);
    s_axil_awaddr  <= 16'(edge_write_addr);
    s_axil_wdata   <= edge_write_data;
    s_axil_wstrb   <= 4'hF;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_araddr  <= 16'(edge_read_addr);
    s_axil_arvalid <= 1'b1;
    u_mem.present_stray(edge_read_id, edge_write_id);
  endtask

  // The block has nothing to fetch after a reset until CTRL.enable is written,
  // so a request on the memory port before the response of that write can only
  // come from the traffic before the reset
  bit          quiet_until_enable = 0;
  longint      released_cycle = -1;
  bit          fetch_seen = 1;
  logic [15:0] axil_aw_seen        [$];
  logic [31:0] axil_w_seen         [$];

  task automatic do_reset(int cycles);
    axil_lock();
    reset_now(cycles);
    axil_unlock();
  endtask

  // Reset with the register port held by the caller. Every valid and ready
  // output of both ports must stay low in each cycle that samples rst_n low.
  task automatic reset_now(int cycles);
    int loud;
    in_reset = 1;
    rst_n <= 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    loud = 0;
    for (int held = 0; held < cycles; held++) begin
      if (edge_armed && held == cycles - 1) edge_stimulus();
      @(posedge clk);
      if ({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready} != '0) begin
        loud++;
        if (loud <= 3)
          fail($sformatf(
               "in reset: register port awready %b wready %b arready %b bvalid %b rvalid %b, memory port arvalid %b awvalid %b wvalid %b rready %b bready %b",
               s_axil_awready,
               s_axil_wready,
               s_axil_arready,
               s_axil_bvalid,
               s_axil_rvalid,
               m_axi_arvalid,
               m_axi_awvalid,
               m_axi_wvalid,
               m_axi_rready,
               m_axi_bready
               ));
      end
    end
    $display("%0d: reset held %0d cycles, %0d of them with a valid or ready output high", cycle, cycles, loud);
    if (edge_armed) begin
      $display("%0d: in the last cycle of the reset, a write of %08h to 0x%04h, a read of 0x%04h, a read beat of ID %0d and a write response of ID %0d",
               cycle, edge_write_data, edge_write_addr, edge_read_addr, edge_read_id, edge_write_id);
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;
      s_axil_arvalid <= 1'b0;
      edge_armed = 0;
    end
    quiet_until_enable = 1;
    released_cycle = cycle;
    fetch_seen = 0;
    epoch++;
    released_at = $time;
    for (int ue = 0; ue < UE_MAX; ue++) begin
      cpl_base[ue] = 0;
      cpl_size[ue] = 0;
      ue_enabled[ue] = 0;
      ue_held[ue] = 0;
      sw_read[ue] = 0;
      consumed[ue] = 0;
      acked[ue] = 0;
      ring_written[ue] = 0;
      bits_done[ue] = 0;
      last_done[ue] = 0;
    end
    irq_enable = 0;
    bounds.delete();
    rst_n <= 1'b1;
    in_reset = 0;
  endtask

  // Resets placed in a phase of the traffic. A phase is recognized from the
  // bursts open on the memory port: descriptor reads, LLR reads alone (the
  // first load phase), soft-buffer writes (the second), result writes and
  // completion writes. The resident phase reads the counter of cycles with
  // two or more resident contexts instead.
  function automatic int ring_writes_open();
    int count = 0;
    foreach (result_write_is_ring[i]) count += int'(result_write_is_ring[i]);
    return count;
  endfunction

  function automatic bit phase_active(string phase);
    case (phase)
      "desc": return reads_open[DESC_ID] > 0;
      "load1": return reads_open[LLR_ID] > 0 && reads_open[SB_READ_ID] == 0 && writes_open[SB_WRITE_ID] == 0;
      "load2": return writes_open[SB_WRITE_ID] > 0;
      "result": return writes_open[RESULT_ID] > ring_writes_open();
      "cpl": return ring_writes_open() > 0;
      default: return 0;
    endcase
  endfunction

  function automatic string open_bursts();
    return $sformatf(
        "descriptor reads %0d, LLR reads %0d, soft-buffer reads %0d and writes %0d, result writes %0d, completion writes %0d",
        reads_open[DESC_ID],
        reads_open[LLR_ID],
        reads_open[SB_READ_ID],
        writes_open[SB_WRITE_ID],
        writes_open[RESULT_ID] - ring_writes_open(),
        ring_writes_open()
    );
  endfunction

  // After the count-th burst of the phase from now and a further delay, reset
  // in the first cycle in which the phase holds
  task automatic reset_in_phase(string phase, int count, int delay, int cycles, int limit, int line_no);
    longint start;
    longint first;
    axil_lock();
    start = cycle;
    if (phase == "resident" || phase == "resident_all") begin
      resident_wait(count, delay, limit, line_no, phase == "resident_all");
      leave_pending();
    end else begin
      if (!phase_bursts.exists(phase)) phase_bursts[phase] = 0;
      first = phase_bursts[phase];
      while (phase_bursts[phase] - first < count && cycle - start < limit) @(posedge clk);
      repeat (delay) @(posedge clk);
      leave_pending();
      while (!phase_active(phase) && cycle - start < limit) @(posedge clk);
      if (!phase_active(phase) || phase_bursts[phase] - first < count)
        fail($sformatf("program line %0d: %0d bursts of phase %s and the phase not open within %0d cycles", line_no, count, phase, limit));
    end
    $display("%0d: reset in phase %s (burst %0d, delay %0d) with %s", cycle, phase, count, delay, open_bursts());
    reset_now(cycles);
    axil_unlock();
  endtask

  // Reset a set number of cycles after the count-th handshake from now on one
  // memory channel (ar, aw, r with RLAST, b, or bidle for a write response
  // that leaves no write of its ID open), of one ID or of any (-1). A handshake
  // is seen before the clock edge that takes it, so with no delay the first
  // cycle of the reset is the cycle after that edge.
  function automatic bit handshake_now(string channel, int id);
    case (channel)
      "ar": return m_axi_arvalid && m_axi_arready && (id < 0 || int'(m_axi_arid) == id);
      "aw": return m_axi_awvalid && m_axi_awready && (id < 0 || int'(m_axi_awid) == id);
      "r": return m_axi_rvalid && m_axi_rready && m_axi_rlast && (id < 0 || int'(m_axi_rid) == id);
      "b": return m_axi_bvalid && m_axi_bready && (id < 0 || int'(m_axi_bid) == id);
      "bidle":
      return m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == id && id >= 0 && id < REQUESTERS && writes_open[id] == 1 &&
          !(m_axi_awvalid && m_axi_awready && int'(m_axi_awid) == id);
      default: return 0;
    endcase
  endfunction

  task automatic reset_after(string channel, int id, int count, int delay, int cycles, int limit, int line_no);
    longint start;
    int     seen;
    axil_lock();
    leave_pending();
    start = cycle;
    seen  = 0;
    while (seen < count && cycle - start < limit) begin
      @(negedge clk);
      #1;
      if (handshake_now(channel, id)) seen++;
    end
    if (seen < count) fail($sformatf("program line %0d: %0d handshakes of %s ID %0d within %0d cycles, %0d wanted", line_no, seen, channel, id, limit, count));
    @(posedge clk);
    repeat (delay) @(posedge clk);
    $display("%0d: reset %0d cycles after handshake %0d of %s ID %0d, with %s", cycle, delay, count, channel, id, open_bursts());
    reset_now(cycles);
    axil_unlock();
  endtask

  // A register write with AW, W and BREADY raised together, which takes as
  // few cycles as the block allows
  task automatic axil_write_quick(int addr, logic [31:0] data);
    bit aw_done;
    bit w_done;
    bit b_done;
    int step;

    // The access before us may drop BREADY at this rising edge. Raise it at
    // the falling edge instead, because Verilator can keep the
    // earlier of two non-blocking writes to BREADY in one time step.
    @(negedge clk);
    s_axil_awaddr  <= 16'(addr);
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    {aw_done, w_done, b_done} = '0;
    step = 0;
    while (!(aw_done && w_done && b_done) && step < 200) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1;
        s_axil_wvalid <= 1'b0;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        b_done = 1;
        s_axil_bready <= 1'b0;
        if (s_axil_bresp != 2'b00) fail($sformatf("register write 0x%04h: response %0d", addr, s_axil_bresp));
      end
      step++;
    end
    if (!b_done) fail($sformatf("register write 0x%04h: no response within 200 cycles", addr));
  endtask

  // A register read and write taken but not answered, so that the reset also
  // meets the register port in mid-transfer. The write leaves IRQ_ENABLE as it is.
  task automatic leave_pending();
    bit ar_done;
    bit aw_done;
    bit w_done;
    s_axil_araddr  <= 16'(REG_STATUS);
    s_axil_arvalid <= 1'b1;
    s_axil_awaddr  <= 16'(REG_IRQ_ENABLE);
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= irq_enable;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    {ar_done, aw_done, w_done} = '0;
    while (!(ar_done && aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_arvalid && s_axil_arready) begin
        ar_done = 1;
        s_axil_arvalid <= 1'b0;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1;
        s_axil_wvalid <= 1'b0;
      end
    end
  endtask

  // Two counter reads that differ by at least half the cycles between them
  // show two or more contexts resident over that stretch. With every_slice
  // set, the counter of each engine slice must show it.
  task automatic resident_wait(int count, int delay, int limit, int line_no, bit every_slice);
    logic   [31:0] value;
    logic   [31:0] previous[ENGINES_MAX];
    logic   [31:0] latest  [ENGINES_MAX];
    longint        start;
    longint        read_at;
    int            runs;
    int            slices;
    bit            grown;
    start  = cycle;
    slices = 1;
    if (every_slice) begin
      axil_read_raw(REG_BUILD, value);
      slices = int'(value[23:20]);
      if (slices < 1 || slices > ENGINES_MAX) begin
        fail($sformatf("program line %0d: BUILD reads %08h, which gives %0d engines", line_no, value, slices));
        slices = 1;
      end
    end
    repeat (delay) @(posedge clk);
    for (int slice = 0; slice < slices; slice++) begin
      axil_read_raw(REG_ENGINE_MULTI + SLICE_STRIDE * slice, previous[slice]);
      latest[slice] = previous[slice];
    end
    read_at = cycle;
    runs    = 0;
    while (runs < count && cycle - start < limit) begin
      grown = 1;
      for (int slice = 0; slice < slices; slice++) begin
        axil_read_raw(REG_ENGINE_MULTI + SLICE_STRIDE * slice, latest[slice]);
        if (latest[slice] == previous[slice] || latest[slice] - previous[slice] < (cycle - read_at) / 2) grown = 0;
      end
      runs = grown ? runs + 1 : 0;
      for (int slice = 0; slice < slices; slice++) previous[slice] = latest[slice];
      read_at = cycle;
    end
    if (runs < count) fail($sformatf("program line %0d: two contexts not resident on %0d slice(s) within %0d cycles", line_no, slices, limit));
    for (int slice = 0; slice < slices; slice++)
      $display("%0d: slice %0d has had two or more contexts resident for %0d cycles so far", cycle, slice, latest[slice]);
  endtask

  // A read and a write on the register port in the first cycle after reset:
  // AR, AW and W must each be taken at the first clock edge, while the memory
  // port already holds RREADY and BREADY high
  task automatic first_access(int read_addr, logic [31:0] want, logic [31:0] mask, int write_addr, logic [31:0] data, int line_no);
    logic [31:0] value;
    bit          ar_done;
    bit          aw_done;
    bit          w_done;
    bit          r_done;
    bit          b_done;
    int          step;
    axil_lock();
    if ($time != released_at) fail($sformatf("program line %0d: not in the first cycle after a reset", line_no));
    s_axil_araddr  <= 16'(read_addr);
    s_axil_arvalid <= 1'b1;
    s_axil_awaddr  <= 16'(write_addr);
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    s_axil_rready  <= 1'b1;
    s_axil_bready  <= 1'b1;
    {ar_done, aw_done, w_done, r_done, b_done} = '0;
    step = 0;
    while (!(ar_done && aw_done && w_done && r_done && b_done) && step < 200) begin
      @(posedge clk);
      if (step == 0) begin
        if (!(s_axil_arready && s_axil_awready && s_axil_wready))
          fail($sformatf("first cycle after reset: arready %b awready %b wready %b", s_axil_arready, s_axil_awready, s_axil_wready));
        if (!(m_axi_rready && m_axi_bready)) fail($sformatf("first cycle after reset: memory port rready %b bready %b", m_axi_rready, m_axi_bready));
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_done = 1;
        s_axil_arvalid <= 1'b0;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1;
        s_axil_wvalid <= 1'b0;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        r_done = 1;
        value  = s_axil_rdata;
        s_axil_rready <= 1'b0;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        b_done = 1;
        s_axil_bready <= 1'b0;
      end
      step++;
    end
    if (!(r_done && b_done)) fail("first access after reset: no response within 200 cycles");
    else if ((value & mask) !== (want & mask))
      fail($sformatf("program line %0d: register 0x%04h reads %08h, expected %08h under mask %08h", line_no, read_addr, value, want, mask));
    note_write(write_addr, data);
    $display("%0d: first access after reset taken", cycle);
    axil_unlock();
  endtask

  task automatic report_throughput(logic [63:0] ue_mask, int minimum, string label);
    longint bits;
    longint last;
    real    mbps;
    bits = 0;
    last = tput_start;
    for (int ue = 0; ue < UE_MAX; ue++) begin
      if (!ue_mask[ue]) continue;
      bits += bits_done[ue];
      if (last_done[ue] > last) last = last_done[ue];
    end
    mbps = (last > tput_start) ? bits / ((last - tput_start) * CLOCK_NS) * 1000.0 : 0.0;
    tput_history.push_back(mbps);
    $display("figure throughput_%s %0.1f Mb/s", label, mbps);
    if (minimum > 0) begin
      $display("throughput %s: %0d bits in %0d cycles, %0.1f Mb/s (target at least %0d Mb/s)", label, bits, last - tput_start, mbps, minimum);
      if (mbps < minimum) fail($sformatf("throughput %s below its target", label));
    end else begin
      $display("throughput %s: %0d bits in %0d cycles, %0.1f Mb/s", label, bits, last - tput_start, mbps);
    end
  endtask

  // Completions of each UE since the last tput_start
  function automatic void report_ues(logic [63:0] ue_mask);
    for (int ue = 0; ue < UE_MAX; ue++) begin
      if (!ue_mask[ue]) continue;
      $display("UE %0d: %0d completions, %0d bits, last %0d cycles after the start", ue, done_cycle[ue].size(), bits_done[ue],
               done_cycle[ue].size() > 0 ? last_done[ue] - tput_start : 0);
    end
  endfunction

  // Shares of the decoded bits while every UE of the mask is backlogged. The
  // window opens when each UE has had its first completion and closes at the
  // last completion of the UE that finishes first, so every UE still has work
  // queued or decoding throughout.
  function automatic void report_shares(logic [63:0] ue_mask, int tolerance, int least);
    longint start;
    longint stop;
    longint total;
    longint bits     [UE_MAX];
    int     count    [UE_MAX];
    int     weights;
    real    worst;
    int     worst_ue;
    start   = 0;
    stop    = -1;
    total   = 0;
    weights = 0;
    for (int ue = 0; ue < UE_MAX; ue++) begin
      bits[ue]  = 0;
      count[ue] = 0;
      if (!ue_mask[ue]) continue;
      if (done_cycle[ue].size() == 0) begin
        fail($sformatf("shares: UE %0d has no completion", ue));
        return;
      end
      if (done_cycle[ue][0] > start) start = done_cycle[ue][0];
      if (stop < 0 || done_cycle[ue][done_cycle[ue].size()-1] < stop) stop = done_cycle[ue][done_cycle[ue].size()-1];
      weights += share_weight[ue];
    end
    for (int ue = 0; ue < UE_MAX; ue++) begin
      if (!ue_mask[ue]) continue;
      for (int i = 0; i < done_cycle[ue].size(); i++) begin
        if (done_cycle[ue][i] <= start || done_cycle[ue][i] > stop) continue;
        bits[ue] += done_bits[ue][i];
        count[ue]++;
      end
      total += bits[ue];
    end
    $display("shares: window from cycle %0d to %0d after the start (%0d cycles), %0d bits", start - tput_start, stop - tput_start, stop - start,
             total);
    if (total == 0 || weights == 0) begin
      fail("shares: nothing decoded in the window");
      return;
    end
    worst    = 0.0;
    worst_ue = -1;
    for (int ue = 0; ue < UE_MAX; ue++) begin
      real share;
      real want;
      real deviation;
      if (!ue_mask[ue]) continue;
      share     = real'(bits[ue]) / total;
      want      = real'(share_weight[ue]) / weights;
      deviation = 100.0 * (share - want) / want;
      $display("shares: UE %0d weight %0d, %0d completions, %0d bits, share %0.1f%%, expected %0.1f%%, off by %0.1f%%", ue, share_weight[ue],
               count[ue], bits[ue], 100.0 * share, 100.0 * want, deviation);
      if (count[ue] < least) fail($sformatf("shares: UE %0d has %0d completions in the window, fewer than %0d", ue, count[ue], least));
      if (deviation < 0.0) deviation = -deviation;
      if (deviation > worst) begin
        worst    = deviation;
        worst_ue = ue;
      end
    end
    $display("shares: largest deviation %0.1f%% (UE %0d), limit %0d%% of the expected share", worst, worst_ue, tolerance);
    if (worst > tolerance) fail("shares: a UE's share is outside its limit");
  endfunction

  task automatic read_engines(output int engines);
    logic [31:0] value;
    reg_read(REG_BUILD, value);
    engines = int'(value[23:20]);
    if (engines < 1 || engines > ENGINES_MAX) begin
      fail($sformatf("BUILD reads %08h, which gives %0d engines", value, engines));
      engines = 1;
    end
  endtask

  // Lane utilization of each engine slice from its own counters. A minimum of
  // zero prints the figures without judging them.
  task automatic report_utilization(int minimum);
    logic [31:0] multi;
    logic [31:0] issue;
    real         percent;
    int          engines;
    read_engines(engines);
    for (int slice = 0; slice < engines; slice++) begin
      reg_read(REG_ENGINE_MULTI + SLICE_STRIDE * slice, multi);
      reg_read(REG_ENGINE_MULTI_ISSUE + SLICE_STRIDE * slice, issue);
      percent = multi != 0 ? 100.0 * issue / multi : 0.0;
      if (minimum > 0) begin
        $display("lane utilization, slice %0d: %0d of %0d cycles with two or more contexts issue, %0.1f%% (target at least %0d%%)", slice, issue,
                 multi, percent, minimum);
        if (multi < UTIL_SAMPLE_MIN)
          fail($sformatf("lane utilization, slice %0d: only %0d cycles with two or more contexts, too few to measure", slice, multi));
        else if (percent < minimum) fail($sformatf("lane utilization of slice %0d below its target", slice));
      end else begin
        $display("lane utilization, slice %0d: %0d of %0d cycles with two or more contexts issue, %0.1f%% (printed only)", slice, issue, multi,
                 percent);
      end
      $display("figure utilization_slice%0d %0.1f %%", slice, percent);
    end
  endtask

  // Issue counters of every slice; a slice that never issued fails
  task automatic report_slices(int want, int line_no);
    logic [31:0] busy;
    logic [31:0] issue;
    int          engines;
    read_engines(engines);
    if (engines != want) fail($sformatf("program line %0d: BUILD gives %0d engines, the build has %0d", line_no, engines, want));
    for (int slice = 0; slice < engines; slice++) begin
      reg_read(REG_ENGINE_BUSY + SLICE_STRIDE * slice, busy);
      reg_read(REG_ENGINE_ISSUE + SLICE_STRIDE * slice, issue);
      $display("slice %0d: %0d cycles with a context resident, %0d issuing", slice, busy, issue);
      if (issue == 0) fail($sformatf("program line %0d: slice %0d issued no circulant", line_no, slice));
    end
  endtask

  // Evictions from the event counter
  task automatic report_evictions();
    logic [31:0] count;
    reg_read(REG_EVICTIONS, count);
    $display("figure evictions %0d", count);
  endtask

  // Code blocks decoded per second, from the completions of the UEs in MASK
  // since tput_start, each job carrying blocks code blocks
  function automatic void report_rate(logic [63:0] ue_mask, int blocks, string label);
    longint count;
    longint last;
    real    rate;
    count = 0;
    last  = tput_start;
    for (int ue = 0; ue < UE_MAX; ue++) begin
      if (!ue_mask[ue]) continue;
      count += done_cycle[ue].size();
      if (done_cycle[ue].size() > 0 && last_done[ue] > last) last = last_done[ue];
    end
    count *= blocks;
    rate = (last > tput_start) ? count / ((last - tput_start) * CLOCK_NS * 1.0e-9) : 0.0;
    $display("code block rate %s: %0d code blocks in %0d cycles, %0.0f a second", label, count, last - tput_start, rate);
    $display("figure %s %0.1f code_blocks_per_second", label, rate);
    if (count == 0) fail($sformatf("code block rate %s: no code block finished", label));
  endfunction

  // When the result data of two code blocks of one job leave back to back, the
  // later one had finished before or just after the earlier one's unload ended.
  // The slices themselves can't be seen at the ports, so this is the closest
  // sign of both finishing together.
  function automatic void report_pair(longint out, int payload_bytes, int blocks, int line_no);
    longint first[$];
    longint last [$];
    int     order[$];
    longint gap;
    longint best;
    for (int i = 0; i < blocks; i++) begin
      first.push_back(-1);
      last.push_back(-1);
    end
    foreach (u_mem.write_log[w]) begin
      longint base;
      if (u_mem.write_log[w].id != RESULT_ID) continue;
      base = u_mem.write_log[w].line * 32;
      for (int b = 0; b < 32; b++) begin
        longint index;
        if (!u_mem.write_log[w].strb[b] || base + b < out || base + b >= out + longint'(blocks) * payload_bytes) continue;
        index = (base + b - out) / payload_bytes;
        if (first[index] < 0) first[index] = u_mem.write_log[w].cycle;
        last[index] = u_mem.write_log[w].cycle;
      end
    end
    for (int i = 0; i < blocks; i++) begin
      if (first[i] < 0) begin
        fail($sformatf("program line %0d: code block %0d at 0x%010h has no data written", line_no, i, out));
        return;
      end
      order.push_back(i);
    end
    order.sort() with (first[item]);
    best = -1;
    for (int i = 1; i < blocks; i++) begin
      gap = first[order[i]] - last[order[i-1]];
      if (best < 0 || gap < best) best = gap;
    end
    pair_jobs++;
    if (best <= CLOSE_GAP) pair_close++;
    $display("pair at 0x%010h: code block %0d data from cycle %0d to %0d, the next from %0d, gap %0d cycles%s", out, order[0], first[order[0]],
             last[order[0]], first[order[1]], best, best <= CLOSE_GAP ? ", back to back" : "");
  endfunction

  // Order in which the status records of one job were first written
  function automatic void report_record_order(longint status, int count);
    longint first [$];
    string  order;
    int     sorted[$];
    for (int i = 0; i < count; i++) begin
      longint addr;
      addr = status + 8 * i;
      first.push_back(-1);
      foreach (u_mem.write_log[w]) begin
        if (u_mem.write_log[w].line == addr / 32 && u_mem.write_log[w].strb[addr%32]) begin
          first[i] = u_mem.write_log[w].cycle;
          break;
        end
      end
    end
    for (int i = 0; i < count; i++) sorted.push_back(i);
    sorted.sort() with (first[item]);
    order = "";
    foreach (sorted[i]) order = {order, $sformatf(" %0d", sorted[i])};
    $display("status records at 0x%010h written in the order%s", status, order);
  endfunction

  // Register accesses at chosen cycles

  // A write and a read whose handshakes lie gap cycles apart (0 for the same
  // cycle), with the write taken first at cycle start or later. A negative
  // address leaves that access out. RREADY and BREADY are high throughout.
  // Requests change just after a falling edge and handshakes are sampled 1 ns
  // later, before the rising edge that takes them, because a process woken by
  // the rising edge sees the design's outputs before or after their update
  // depending on the simulator. The number of that edge is the value of cycle
  // then, the same number an always block reads at the edge.
  task automatic axil_timed(input int write_addr, input logic [31:0] data, input int read_addr, input int gap, input longint start,
                            output logic [31:0] value, output longint write_at, output longint read_at);
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit ar_sent;
    bit b_done;
    bit r_done;
    bit aw_take;
    bit w_take;
    bit ar_take;
    bit b_take;
    bit r_take;
    int step;
    write_at = -1;
    read_at  = -1;
    value    = 'x;
    {aw_done, w_done, b_done} = {3{write_addr < 0}};
    {ar_done, r_done} = {2{read_addr < 0}};
    ar_sent = read_addr < 0;
    {aw_take, w_take, ar_take, b_take, r_take} = '0;
    @(negedge clk);
    while (cycle < start) @(negedge clk);
    if (write_addr >= 0) begin
      s_axil_awaddr <= 16'(write_addr);
      s_axil_wdata  <= data;
      s_axil_wstrb  <= 4'hF;
      s_axil_awvalid <= 1'b1;
      s_axil_wvalid <= 1'b1;
      s_axil_bready <= 1'b1;
    end
    if (read_addr >= 0) begin
      s_axil_araddr <= 16'(read_addr);
      s_axil_rready <= 1'b1;
    end
    step = 0;
    while (!(aw_done && w_done && ar_done && b_done && r_done) && step < 200) begin
      if (aw_take) s_axil_awvalid <= 1'b0;
      if (w_take) s_axil_wvalid <= 1'b0;
      if (ar_take) s_axil_arvalid <= 1'b0;
      if (b_take) s_axil_bready <= 1'b0;
      if (r_take) s_axil_rready <= 1'b0;
      if (!ar_sent && (gap == 0 || write_addr < 0 || (write_at >= 0 && cycle >= write_at + gap))) begin
        ar_sent = 1;
        s_axil_arvalid <= 1'b1;
      end
      #1;
      aw_take = s_axil_awvalid && s_axil_awready;
      w_take  = s_axil_wvalid && s_axil_wready;
      ar_take = s_axil_arvalid && s_axil_arready;
      b_take  = s_axil_bvalid && s_axil_bready;
      r_take  = s_axil_rvalid && s_axil_rready;
      aw_done |= aw_take;
      w_done |= w_take;
      if (write_addr >= 0 && aw_done && w_done && write_at < 0) write_at = cycle;
      if (ar_take) begin
        ar_done = 1;
        read_at = cycle;
      end
      if (b_take) begin
        b_done = 1;
        if (s_axil_bresp != 2'b00) fail($sformatf("register write 0x%04h: response %0d", write_addr, s_axil_bresp));
      end
      if (r_take) begin
        r_done = 1;
        value  = s_axil_rdata;
        if (s_axil_rresp != 2'b00) fail($sformatf("register read 0x%04h: response %0d", read_addr, s_axil_rresp));
      end
      @(negedge clk);
      step++;
    end
    {s_axil_awvalid, s_axil_wvalid, s_axil_arvalid, s_axil_bready, s_axil_rready} <= '0;
    if (!(aw_done && w_done && ar_done && b_done && r_done)) fail("timed register access: no response within 200 cycles");
  endtask

  // A write, then a second write and a read together delay cycles after its
  // handshake, without waiting for its response
  task automatic axil_lead(input int lead_addr, input logic [31:0] lead_data, input int delay, input int write_addr, input logic [31:0] data,
                           input int read_addr, output logic [31:0] value, output longint lead_at, output longint write_at,
                           output longint read_at);
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit second;
    bit r_done;
    bit aw_take;
    bit w_take;
    bit ar_take;
    bit b_take;
    bit r_take;
    int responses;
    int step;
    lead_at  = -1;
    write_at = -1;
    read_at  = -1;
    value    = 'x;
    {aw_done, w_done, ar_done, second, r_done} = '0;
    {aw_take, w_take, ar_take, b_take, r_take} = '0;
    responses = 0;
    @(negedge clk);
    s_axil_awaddr <= 16'(lead_addr);
    s_axil_wdata  <= lead_data;
    s_axil_wstrb  <= 4'hF;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid <= 1'b1;
    s_axil_bready <= 1'b1;
    s_axil_araddr <= 16'(read_addr);
    s_axil_rready <= 1'b1;
    step = 0;
    while (!(second && aw_done && w_done && ar_done && r_done && responses == 2) && step < 200) begin
      if (aw_take) s_axil_awvalid <= 1'b0;
      if (w_take) s_axil_wvalid <= 1'b0;
      if (ar_take) s_axil_arvalid <= 1'b0;
      if (r_take) s_axil_rready <= 1'b0;
      if (responses == 2) s_axil_bready <= 1'b0;
      if (!second && lead_at >= 0 && cycle >= lead_at + delay) begin
        second = 1;
        {aw_done, w_done} = '0;
        s_axil_awaddr <= 16'(write_addr);
        s_axil_wdata  <= data;
        s_axil_awvalid <= 1'b1;
        s_axil_wvalid <= 1'b1;
        s_axil_arvalid <= 1'b1;
      end
      #1;
      aw_take = s_axil_awvalid && s_axil_awready;
      w_take  = s_axil_wvalid && s_axil_wready;
      ar_take = s_axil_arvalid && s_axil_arready;
      b_take  = s_axil_bvalid && s_axil_bready;
      r_take  = s_axil_rvalid && s_axil_rready;
      aw_done |= aw_take;
      w_done |= w_take;
      if (aw_done && w_done) begin
        if (!second && lead_at < 0) lead_at = cycle;
        else if (second && write_at < 0) write_at = cycle;
      end
      if (ar_take) begin
        ar_done = 1;
        read_at = cycle;
      end
      if (b_take) begin
        responses++;
        if (s_axil_bresp != 2'b00) fail($sformatf("register write: response %0d", s_axil_bresp));
      end
      if (r_take) begin
        r_done = 1;
        value  = s_axil_rdata;
      end
      @(negedge clk);
      step++;
    end
    {s_axil_awvalid, s_axil_wvalid, s_axil_arvalid, s_axil_bready, s_axil_rready} <= '0;
    if (!(second && aw_done && w_done && ar_done && r_done && responses == 2)) fail("timed register access: no response within 200 cycles");
  endtask

  // A counter that counts in every cycle, cleared and then read gap cycles
  // later. The event of the clear's own cycle wins, so the read returns the
  // number of cycles from the write to the read.
  task automatic count_check(int addr, int gap, int line_no);
    logic [31:0] value;
    longint      write_at;
    longint      read_at;
    axil_lock();
    axil_timed(addr, 32'h0, addr, gap, 0, value, write_at, read_at);
    axil_unlock();
    $display("%0d: counter 0x%04h cleared in cycle %0d and read in cycle %0d: %0d", cycle, addr, write_at, read_at, value);
    if (longint'(value) != read_at - write_at)
      fail($sformatf("program line %0d: counter 0x%04h reads %0d, %0d cycles after it was cleared", line_no, addr, value, read_at - write_at));
  endtask

  // CYCLE_LO must move by exactly the cycles between two reads, and CYCLE_HI
  // must hold the upper half latched by the last of them
  task automatic ticks_check(int reads, logic [31:0] high, int line_no);
    logic [31:0] value;
    logic [31:0] last;
    longint      write_at;
    longint      read_at;
    longint      last_at;
    axil_lock();
    for (int i = 0; i < reads; i++) begin
      axil_timed(-1, 32'h0, REG_CYCLE_LO, 0, 0, value, write_at, read_at);
      if (i > 0 && longint'(value - last) != read_at - last_at)
        fail($sformatf("program line %0d: CYCLE_LO moved by %0d in %0d cycles", line_no, value - last, read_at - last_at));
      last    = value;
      last_at = read_at;
      repeat ($urandom_range(5, 0)) @(posedge clk);
      axil_timed(-1, 32'h0, REG_CYCLE_HI, 0, 0, value, write_at, read_at);
      if (value !== high) fail($sformatf("program line %0d: CYCLE_HI reads %08h, expected %08h", line_no, value, high));
    end
    axil_unlock();
    $display("%0d: CYCLE_LO followed the cycles over %0d reads, last %0d", cycle, reads, last);
  endtask

  // Meetings of a register access with an event of the block. The event is
  // placed by an anchor on the memory port (the next descriptor read request,
  // or the next completion-entry write request) or by the handshake of a
  // write of our own, and a read and a write of the same register go out
  // together a set number of cycles after it. The value read there tells
  // whether the event came before that cycle.
  typedef struct {
    longint offset;
    bit     after;
  } meet_t;

  meet_t  meets        [string][$];
  string  anchor_kind = "";
  longint anchor_at = -1;

  always @(posedge clk) begin
    if (anchor_kind != "" && anchor_at < 0) begin
      if (anchor_kind == "desc" && m_axi_arvalid && m_axi_arready && m_axi_arid == DESC_ID) anchor_at = cycle;
      if (anchor_kind == "ring" && m_axi_awvalid && m_axi_awready && m_axi_awid == RESULT_ID && in_ring(longint'(m_axi_awaddr))) anchor_at = cycle;
    end
  end

  task automatic meet(string label, string kind, int first_addr, logic [31:0] first_data, int delay, int read_addr, int write_addr,
                      logic [31:0] data, logic [31:0] mask, logic [31:0] early, logic [31:0] late, int line_no);
    logic   [31:0] value;
    longint        write_at;
    longint        read_at;
    longint        anchor;
    longint        start;
    meet_t         item;
    axil_lock();
    if (kind == "self") begin
      axil_lead(first_addr, first_data, delay, write_addr, data, read_addr, value, anchor, write_at, read_at);
      note_write(first_addr, first_data);
    end else begin
      anchor_at   = -1;
      anchor_kind = kind;
      axil_timed(first_addr, first_data, -1, 0, 0, value, write_at, read_at);
      note_write(first_addr, first_data);
      start = cycle;
      while (anchor_at < 0 && cycle - start < 100000) @(posedge clk);
      anchor      = anchor_at;
      anchor_kind = "";
      if (anchor < 0) begin
        fail($sformatf("program line %0d: no %s anchor within 100000 cycles", line_no, kind));
        axil_unlock();
        return;
      end
      axil_timed(write_addr, data, read_addr, 0, anchor + delay, value, write_at, read_at);
    end
    axil_unlock();
    if (write_at != read_at) fail($sformatf("program line %0d: the read was taken in cycle %0d and the write in %0d", line_no, read_at, write_at));
    item.offset = write_at - anchor;
    if ((value & mask) === (early & mask)) item.after = 0;
    else if ((value & mask) === (late & mask)) item.after = 1;
    else fail($sformatf("program line %0d: register 0x%04h reads %08h, neither %08h nor %08h under mask %08h", line_no, read_addr, value, early, late, mask));
    meets[label].push_back(item);
    $display("%0d: meet %s: access %0d cycles after the %s anchor reads %08h (%s the event)", cycle, label, item.offset, kind, value,
             item.after ? "after" : "before");
  endtask

  // The outcomes seen on either side must be taken at neighbouring offsets,
  // so that the sweep passed through the cycle of the event
  function automatic void meet_check(string label, int line_no);
    meet_t  items       [$];
    longint before_last;
    longint after_first;
    int     before_count;
    int     after_count;
    bit     neighbours;
    if (!meets.exists(label)) begin
      fail($sformatf("program line %0d: no meeting %s", line_no, label));
      return;
    end
    items        = meets[label];
    before_last  = -1;
    after_first  = -1;
    before_count = 0;
    after_count  = 0;
    neighbours   = 0;
    foreach (items[i]) begin
      if (items[i].after) begin
        after_count++;
        if (after_first < 0 || items[i].offset < after_first) after_first = items[i].offset;
      end else begin
        before_count++;
        if (items[i].offset > before_last) before_last = items[i].offset;
      end
      foreach (items[j]) if (!items[i].after && items[j].after && items[j].offset == items[i].offset + 1) neighbours = 1;
    end
    $display("meet %s: %0d accesses before the event (last at offset %0d), %0d after it (first at offset %0d)", label, before_count, before_last,
             after_count, after_first);
    if (before_count == 0 || after_count == 0 || !neighbours)
      fail($sformatf("program line %0d: the sweep %s has no neighbouring offsets with the outcomes before and after the event", line_no, label));
    else if (before_last >= after_first) fail($sformatf("program line %0d: the outcomes of %s overlap in their offsets", line_no, label));
  endfunction

  // A doorbell in a cycle of chosen phase, for a descriptor whose deadline
  // passes a set number of cycles after it. CYCLE_LO is read first, so the
  // deadline word is exact in the block's own count.
  longint last_bell = -1;
  longint pick_offset = -1;

  task automatic bell_at(int period, int phase, longint deadline_addr, int after, int prod_addr, logic [31:0] prod, int line_no);
    logic [31:0] value;
    longint      write_at;
    longint      read_at;
    longint      bell;
    if (after < 0) begin
      if (pick_offset < 0) fail($sformatf("program line %0d: a deadline before the dispatch needs pickfrom first", line_no));
      after = int'(pick_offset) + after;
    end
    axil_lock();
    axil_timed(-1, 32'h0, REG_CYCLE_LO, 0, 0, value, write_at, read_at);
    bell = cycle + 4;
    while (bell % period != phase) bell++;
    u_mem.poke_word(deadline_addr, value + 32'(bell - read_at + after));
    axil_timed(prod_addr, prod, -1, 0, bell, value, write_at, read_at);
    axil_unlock();
    note_write(prod_addr, prod);
    if (write_at != bell) fail($sformatf("program line %0d: the doorbell was taken in cycle %0d, not %0d", line_no, write_at, bell));
    last_bell = write_at;
    $display("%0d: doorbell in cycle %0d, phase %0d of %0d, deadline %0d cycles later", cycle, write_at, phase, period, after);
  endtask

  // Cycles from the last doorbell to the first read request of one requester
  // inside an address range
  task automatic pick_from(int id, longint lo, longint hi, int line_no);
    longint start;
    start = cycle;
    forever begin
      @(negedge clk);
      #1;
      if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == id && longint'(m_axi_araddr) >= lo && longint'(m_axi_araddr) < hi) break;
      if (cycle - start > 100000) begin
        fail($sformatf("program line %0d: no read of ID %0d in [0x%010h, 0x%010h) within 100000 cycles", line_no, id, lo, hi));
        return;
      end
    end
    pick_offset = cycle - last_bell;
    @(posedge clk);
    $display("%0d: first read of ID %0d in range %0d cycles after the doorbell", cycle, id, pick_offset);
  endtask

  // Read beats of one requester inside an address range
  int     beat_id = -1;
  longint beat_lo = 0;
  longint beat_hi = 0;
  longint beats_seen = 0;

  always @(posedge clk) begin
    if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == beat_id && longint'(m_axi_araddr) >= beat_lo && longint'(m_axi_araddr) < beat_hi)
      beats_seen = beats_seen + m_axi_arlen + 1;
  end

  function automatic int word_count(string text);
    int  count;
    byte previous;
    count    = 0;
    previous = " ";
    for (int i = 0; i < text.len(); i++) begin
      byte current;
      current = text.getc(i);
      if (current > 8'h20 && previous <= 8'h20) count = count + 1;
      previous = current;
    end
    return count;
  endfunction

  function automatic void need(int got, int want, int line_no);
    if (got != want) fail($sformatf("program line %0d: %0d fields, %0d expected", line_no, got, want));
  endfunction

  // Counter 0x0058 against the DEADLINE records among N records at A. Both
  // kinds of record must be present, so that the stops straddle the end of
  // the decode.
  task automatic stop_count(longint address, int records, int counter, int line_no);
    int stopped;
    logic [31:0] value;
    stopped = 0;
    for (int i = 0; i < records; i++) begin
      if (!u_mem.byte_written(address + 8 * i + 4)) fail($sformatf("program line %0d: status record %0d never written", line_no, i));
      else if (u_mem.peek_byte(address + 8 * i + 4) == 8'h20) stopped++;
    end
    reg_read(counter, value);
    $display("records with DEADLINE: %0d of %0d, counter 0x%04h: %0d", stopped, records, counter, value);
    if (value != 32'(stopped)) fail($sformatf("program line %0d: counter 0x%04h reads %0d, %0d records carry DEADLINE", line_no, counter, value, stopped));
    if (stopped == 0 || stopped == records) fail($sformatf("program line %0d: the stops did not straddle the end of the decode", line_no));
  endtask

  task automatic run_program();
    int            fd;
    string         text;
    string         command;
    longint        a;
    longint        b;
    longint        c;
    longint        d;
    logic   [31:0] value;
    logic   [31:0] other;
    int            line_no;
    fd = $fopen(path("program.txt"), "r");
    if (fd == 0) begin
      fail("cannot open program.txt");
      return;
    end
    line_no = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      line_no++;
      if (text.len() < 2 || text[0] == "#") continue;
      a = 0;
      b = 0;
      c = 0;
      d = 0;
      void'($sscanf(text, "%s", command));
      if (verbose) $display("%0d: %s", cycle, text.substr(0, text.len() - 2));
      case (command)
        "wr": begin
          need($sscanf(text, "%s %h %h", command, a, b), 3, line_no);
          reg_write(int'(a), 32'(b));
        end
        "wrs": begin
          need($sscanf(text, "%s %h %h %h", command, a, b, c), 4, line_no);
          reg_write(int'(a), 32'(b), 4'(c));
        end
        "rd": begin
          need($sscanf(text, "%s %h %h %h", command, a, b, c), 4, line_no);
          reg_read(int'(a), value);
          if ((value & 32'(c)) !== 32'(b & c))
            fail($sformatf("program line %0d: register 0x%04h reads %08h, expected %08h under mask %08h", line_no, a, value, b, c));
        end
        "show": begin
          need($sscanf(text, "%s %h", command, a), 2, line_no);
          reg_read(int'(a), value);
          $display("register 0x%04h = 0x%08h (%0d)", a, value, value);
        end
        "poll": begin
          need($sscanf(text, "%s %h %h %h %d", command, a, b, c, d), 5, line_no);
          reg_read(int'(a), value);
          while ((value & 32'(c)) !== 32'(b & c) && d > 0) begin
            repeat (16) @(posedge clk);
            d -= 16;
            reg_read(int'(a), value);
          end
          if ((value & 32'(c)) !== 32'(b & c)) fail($sformatf("program line %0d: register 0x%04h still reads %08h", line_no, a, value));
        end
        "wrx": begin
          // A write the block must ignore, kept out of our view of the rings
          need($sscanf(text, "%s %h %h", command, a, b), 3, line_no);
          axil_lock();
          axil_write_raw(int'(a), 32'(b), 4'hF);
          axil_unlock();
        end
        "both": begin
          // A read and a write issued in the same cycle
          need($sscanf(text, "%s %h %h %h %h %h", command, a, b, c, d, other), 6, line_no);
          axil_lock();
          fork
            axil_read_raw(int'(a), value);
            axil_write_raw(int'(d), other, 4'hF, 1);
          join
          note_write(int'(d), other);
          axil_unlock();
          if ((value & 32'(c)) !== 32'(b & c))
            fail($sformatf("program line %0d: register 0x%04h reads %08h, expected %08h under mask %08h", line_no, a, value, b, c));
        end
        "gap": begin
          // A write and a read gap cycles apart, 0 for the same cycle
          longint want, mask, write_at, read_at;
          need($sscanf(text, "%s %h %h %h %d %h %h", command, a, b, c, d, want, mask), 7, line_no);
          axil_lock();
          axil_timed(int'(a), 32'(b), int'(c), int'(d), 0, value, write_at, read_at);
          axil_unlock();
          note_write(int'(a), 32'(b));
          if (read_at - write_at != d) fail($sformatf("program line %0d: read %0d cycles after the write, not %0d", line_no, read_at - write_at, d));
          else if ((value & 32'(mask)) !== 32'(want & mask))
            fail($sformatf("program line %0d: register 0x%04h reads %08h %0d cycles after the write, expected %08h under mask %08h", line_no, c,
                           value, d, want, mask));
        end
        "count": begin
          need($sscanf(text, "%s %h %d", command, a, b), 3, line_no);
          count_check(int'(a), int'(b), line_no);
        end
        "ticks": begin
          need($sscanf(text, "%s %d %h", command, a, b), 3, line_no);
          ticks_check(int'(a), 32'(b), line_no);
        end
        "grow": begin
          // Read until the register reaches N, at most LIMIT cycles
          longint start;
          need($sscanf(text, "%s %h %d %d", command, a, b, c), 4, line_no);
          start = cycle;
          reg_read(int'(a), value);
          while (value < b && cycle - start < c) begin
            repeat (16) @(posedge clk);
            reg_read(int'(a), value);
          end
          if (value < b) fail($sformatf("program line %0d: register 0x%04h still reads %0d, below %0d", line_no, a, value, b));
        end
        "meet": begin
          string label, kind;
          longint delay, read_addr, write_addr, data, mask, early, late;
          need($sscanf(text, "%s %s %s %h %h %d %h %h %h %h %h %h", command, label, kind, a, b, delay, read_addr, write_addr, data, mask, early,
                       late), 12, line_no);
          meet(label, kind, int'(a), 32'(b), int'(delay), int'(read_addr), int'(write_addr), 32'(data), 32'(mask), 32'(early), 32'(late),
               line_no);
        end
        "meetafter": begin
          // The register after the meeting, VA when the access came before the event and VB when after
          string label;
          longint mask, want;
          need($sscanf(text, "%s %s %h %h %h %h", command, label, a, mask, b, c), 6, line_no);
          if (!meets.exists(label) || meets[label].size() == 0) fail($sformatf("program line %0d: no meeting %s", line_no, label));
          else begin
            want = meets[label][$].after ? c : b;
            reg_read(int'(a), value);
            if ((value & 32'(mask)) !== 32'(want & mask))
              fail($sformatf("program line %0d: register 0x%04h reads %08h after the meeting at offset %0d, expected %08h under mask %08h", line_no,
                             a, value, meets[label][$].offset, want, mask));
          end
        end
        "meetcheck": begin
          string label;
          need($sscanf(text, "%s %s", command, label), 2, line_no);
          meet_check(label, line_no);
        end
        "serve": begin
          // Read the new completions of a UE as the service would, also while it is held
          need($sscanf(text, "%s %d", command, a), 2, line_no);
          axil_lock();
          service_ue(int'(a));
          axil_unlock();
        end
        "beats": begin
          need($sscanf(text, "%s %d %h %h", command, a, b, c), 4, line_no);
          beat_id    = int'(a);
          beat_lo    = b;
          beat_hi    = c;
          beats_seen = 0;
        end
        "beatcheck": begin
          need($sscanf(text, "%s %d", command, a), 2, line_no);
          $display("read beats of ID %0d in [0x%010h, 0x%010h): %0d", beat_id, beat_lo, beat_hi, beats_seen);
          if (beats_seen != a) fail($sformatf("program line %0d: %0d read beats, expected %0d", line_no, beats_seen, a));
        end
        "beatpart": begin
          // Step S of L reached when part of the N beats of the range was read since beats
          string label;
          meet_t item;
          need($sscanf(text, "%s %s %d %d", command, label, a, b), 4, line_no);
          item.offset = a;
          item.after  = beats_seen > 0 && beats_seen < b;
          meets[label].push_back(item);
          $display("%0d: %s step %0d: %0d read beats of %0d", cycle, label, a, beats_seen, b);
        end
        "zerorec": begin
          // Step S of L reached when the record at A has zero iterations after N soft-buffer beats were written
          string label;
          meet_t item;
          longint flags_want, written;
          logic [7:0] flags, iterations;
          logic [15:0] weight;
          need($sscanf(text, "%s %s %d %h %h %d", command, label, a, b, flags_want, written), 6, line_no);
          flags = u_mem.peek_byte(b);
          iterations = u_mem.peek_byte(b + 1);
          weight = {u_mem.peek_byte(b + 3), u_mem.peek_byte(b + 2)};
          $display("%0d: %s step %0d: flags %02h, %0d iterations, weight %04h, %0d soft-buffer beats written", cycle, label, a, flags, iterations,
                   weight, sb_write_beats);
          if (iterations == 0 && (flags != 8'(flags_want) || weight != 16'hFFFF))
            fail($sformatf("program line %0d: record with no iteration has flags %02h and weight %04h, expected %02h and ffff", line_no, flags, weight,
                           flags_want));
          item.offset = a;
          item.after  = iterations == 0 && sb_write_beats == written;
          meets[label].push_back(item);
        end
        "some": begin
          string label;
          int hits;
          need($sscanf(text, "%s %s", command, label), 2, line_no);
          hits = 0;
          if (meets.exists(label)) foreach (meets[label][i]) hits += meets[label][i].after;
          $display("%s: %0d steps reached", label, hits);
          if (hits == 0) fail($sformatf("program line %0d: no step of %s reached", line_no, label));
        end
        "stopcount": begin
          need($sscanf(text, "%s %h %d %h", command, a, b, c), 4, line_no);
          stop_count(a, int'(b), int'(c), line_no);
        end
        "bellat": begin
          longint after, prod_addr, prod;
          need($sscanf(text, "%s %d %d %h %d %h %h", command, a, b, c, after, prod_addr, prod), 7, line_no);
          bell_at(int'(a), int'(b), c, int'(after), int'(prod_addr), 32'(prod), line_no);
        end
        "pickfrom": begin
          need($sscanf(text, "%s %d %h %h", command, a, b, c), 4, line_no);
          pick_from(int'(a), b, c, line_no);
        end
        "beatnote": begin
          // Whether the counted range was read since beats, kept per step
          string label;
          meet_t item;
          need($sscanf(text, "%s %s %d", command, label, a), 3, line_no);
          item.offset = a;
          item.after  = beats_seen > 0;
          meets[label].push_back(item);
          $display("%0d: %s step %0d: %0d beats read", cycle, label, a, beats_seen);
        end
        "beatboth": begin
          string label;
          meet_t steps[$];
          int read_steps;
          need($sscanf(text, "%s %s", command, label), 2, line_no);
          read_steps = 0;
          if (meets.exists(label)) steps = meets[label];
          foreach (steps[i]) read_steps += steps[i].after;
          $display("%s: %0d of %0d steps read the range", label, read_steps, steps.size());
          if (steps.size() == 0 || read_steps == 0 || read_steps == steps.size())
            fail($sformatf("program line %0d: the steps of %s did not give both outcomes", line_no, label));
        end
        "memw": begin
          need($sscanf(text, "%s %h %h", command, a, b), 3, line_no);
          u_mem.poke_word(a, 32'(b));
        end
        "deadline": begin
          // The deadline word is set from the block's own counter, and the
          // bound check measures from our cycle of that read
          need($sscanf(text, "%s %h %d %d %d", command, a, b, c, d), 5, line_no);
          reg_read(REG_CYCLE_LO, value);
          u_mem.poke_word(a, value + 32'(b));
          if (c >= 0 && d > 0) begin
            bound_t bound;
            bound.ue  = int'(c);
            bound.tag = d;
            bound.due = cycle + b;
            bounds.push_back(bound);
          end
        end
        "hold": begin
          need($sscanf(text, "%s %d %d", command, a, b), 3, line_no);
          ue_held[a] = b != 0;
        end
        "wait": begin
          need($sscanf(text, "%s %d %d", command, a, b), 3, line_no);
          while (!wait_done(int'(a), int'(b))) @(posedge clk);
        end
        "waitall": begin
          while (!all_taken()) @(posedge clk);
        end
        "idle": begin
          need($sscanf(text, "%s %d", command, a), 2, line_no);
          repeat (a) @(posedge clk);
        end
        "lat": begin
          need($sscanf(text, "%s %d %d", command, a, b), 3, line_no);
          u_mem.set_latency(int'(a), int'(b));
        end
        "latid": begin
          need($sscanf(text, "%s %d %d %d", command, a, b, c), 4, line_no);
          u_mem.set_id_latency(int'(a), int'(b), int'(c));
        end
        "stall": begin
          int ar, r, aw, w, bb;
          need($sscanf(text, "%s %d %d %d %d %d", command, ar, r, aw, w, bb), 6, line_no);
          u_mem.set_stalls(ar, r, aw, w, bb);
        end
        "errw", "errr": begin
          // Optional response (SLVERR by default), AXI ID (-1 for any) and beats-inside flag
          int fields, resp, id, beat_only;
          resp      = 2;
          id        = -1;
          beat_only = 0;
          // Both simulators must read the line, and one of them gives up on a
          // conversion that runs past the end of the text, so we count words first.
          fields = word_count(text);
          unique case (fields)
            4: need($sscanf(text, "%s %h %h %d", command, a, b, c), 4, line_no);
            5: need($sscanf(text, "%s %h %h %d %d", command, a, b, c, resp), 5, line_no);
            6: need($sscanf(text, "%s %h %h %d %d %d", command, a, b, c, resp, id), 6, line_no);
            7: need($sscanf(text, "%s %h %h %d %d %d %d", command, a, b, c, resp, id, beat_only), 7, line_no);
            default: need(fields, 4, line_no);
          endcase
          u_mem.add_error(command == "errw", a, b, int'(c), 2'(resp), id, beat_only != 0);
        end
        "errclr": u_mem.clear_errors();
        "reset": begin
          need($sscanf(text, "%s %d", command, a), 2, line_no);
          do_reset(int'(a));
        end
        "resetat": begin
          string phase;
          int count, delay, cycles, limit;
          need($sscanf(text, "%s %s %d %d %d %d", command, phase, count, delay, cycles, limit), 6, line_no);
          reset_in_phase(phase, count, delay, cycles, limit, line_no);
        end
        "resetafter": begin
          string channel;
          int id, count, delay, cycles, limit;
          need($sscanf(text, "%s %s %d %d %d %d %d", command, channel, id, count, delay, cycles, limit), 7, line_no);
          if (!(channel inside {"ar", "aw", "r", "b", "bidle"})) fail($sformatf("program line %0d: unknown channel %s", line_no, channel));
          reset_after(channel, id, count, delay, cycles, limit, line_no);
        end
        "edge": begin
          longint read_id, write_id;
          need($sscanf(text, "%s %h %h %h %d %d", command, a, b, c, read_id, write_id), 6, line_no);
          edge_armed      = 1;
          edge_write_addr = int'(a);
          edge_write_data = 32'(b);
          edge_read_addr  = int'(c);
          edge_read_id    = int'(read_id);
          edge_write_id   = int'(write_id);
        end
        "quick": begin
          need($sscanf(text, "%s %h %h", command, a, b), 3, line_no);
          axil_lock();
          axil_write_quick(int'(a), 32'(b));
          note_write(int'(a), 32'(b));
          axil_unlock();
        end
        "first": begin
          need($sscanf(text, "%s %h %h %h %h %h", command, a, b, c, d, other), 6, line_no);
          first_access(int'(a), 32'(b), 32'(c), int'(d), other, line_no);
        end
        "fence": begin
          need($sscanf(text, "%s %h %h", command, a, b), 3, line_no);
          if (a == b) begin
            fence_lo.delete();
            fence_hi.delete();
          end else begin
            fence_lo.push_back(a);
            fence_hi.push_back(b);
          end
        end
        "watchdog": begin
          need($sscanf(text, "%s %d", command, a), 2, line_no);
          if (!$test$plusargs("watchdog=")) watchdog = a;
        end
        "tput_start": begin
          tput_start = cycle;
          for (int ue = 0; ue < UE_MAX; ue++) begin
            bits_done[ue] = 0;
            last_done[ue] = 0;
            done_cycle[ue].delete();
            done_bits[ue].delete();
          end
        end
        "ues": begin
          need($sscanf(text, "%s %h", command, a), 2, line_no);
          report_ues(64'(a));
        end
        "weight": begin
          need($sscanf(text, "%s %d %d", command, a, b), 3, line_no);
          share_weight[a] = int'(b);
        end
        "shares": begin
          need($sscanf(text, "%s %h %d %d", command, a, b, c), 4, line_no);
          report_shares(64'(a), int'(b), int'(c));
        end
        "tput": begin
          string label;
          need($sscanf(text, "%s %h %d %s", command, a, b, label), 4, line_no);
          report_throughput(64'(a), int'(b), label);
        end
        "share": begin
          need($sscanf(text, "%s %h %d", command, a, b), 3, line_no);
          if (tput_history.size() < 2) fail("share needs two throughput figures");
          else begin
            real ratio;
            ratio = tput_history[$-1] > 0.0 ? tput_history[$] / tput_history[$-1] : 0.0;
            $display("isolation: UEs %0h keep %0.1f%% of their throughput (target at least %0d%%)", a, 100.0 * ratio, b);
            if (100.0 * ratio < b) fail("isolation below its target");
          end
          report_evictions();
        end
        "util": begin
          need($sscanf(text, "%s %d", command, a), 2, line_no);
          report_utilization(int'(a));
        end
        "slices": begin
          need($sscanf(text, "%s %d", command, a), 2, line_no);
          report_slices(int'(a), line_no);
        end
        "irq": begin
          // Sampled a few cycles after the last register write, which covers the two-cycle lag of the output
          need($sscanf(text, "%s %d", command, a), 2, line_no);
          repeat (4) @(posedge clk);
          if (irq !== 1'(a)) fail($sformatf("program line %0d: irq is %b, expected %0d", line_no, irq, a));
        end
        "atleast": begin
          need($sscanf(text, "%s %h %d", command, a, b), 3, line_no);
          reg_read(int'(a), value);
          $display("register 0x%04h = %0d (at least %0d)", a, value, b);
          if (value < b) fail($sformatf("program line %0d: register 0x%04h reads %0d, fewer than %0d", line_no, a, value, b));
        end
        "rate": begin
          string label;
          need($sscanf(text, "%s %h %d %s", command, a, b, label), 4, line_no);
          report_rate(64'(a), int'(b), label);
          report_evictions();
        end
        "pair": begin
          need($sscanf(text, "%s %h %d %d", command, a, b, c), 4, line_no);
          report_pair(a, int'(b), int'(c), line_no);
        end
        "pairs": begin
          need($sscanf(text, "%s %d", command, a), 2, line_no);
          $display("code blocks of one job unloaded back to back (gap at most %0d cycles): %0d of %0d jobs", CLOSE_GAP, pair_close, pair_jobs);
          if (pair_close < a) fail($sformatf("program line %0d: fewer than %0d jobs with code blocks unloaded back to back", line_no, a));
        end
        "bound": begin
          need($sscanf(text, "%s %d %d", command, a, b), 3, line_no);
          bound_fixed = a;
          bound_per_latency = b;
        end
        "check":  check_regions();
        "checkpart": begin
          string name;
          need($sscanf(text, "%s %s", command, name), 2, line_no);
          check_regions(name, 0);
        end
        "reloads": begin
          need($sscanf(text, "%s %d", command, a), 2, line_no);
          if (reloads_seen < a)
            fail($sformatf("program line %0d: %0d code blocks decoded after a reload, fewer than %0d", line_no, reloads_seen, a));
        end
        "sbcount": begin
          need($sscanf(text, "%s %h %h", command, a, b), 3, line_no);
          sb_window_lo   = a;
          sb_window_hi   = b;
          sb_read_beats  = 0;
          sb_write_beats = 0;
        end
        "sbbeats": begin
          string label;
          need($sscanf(text, "%s %s %d", command, label, a), 3, line_no);
          $display("figure sb_read_beats_%s %0d", label, sb_read_beats);
          $display("figure sb_write_beats_%s %0d", label, sb_write_beats);
          sb_beats_kept[label][0] = sb_read_beats;
          sb_beats_kept[label][1] = sb_write_beats;
          if (sb_write_beats != a) fail($sformatf("program line %0d: %0d soft-buffer beats written, expected %0d", line_no, sb_write_beats, a));
        end
        "sbhalf": begin
          string full;
          string half;
          need($sscanf(text, "%s %s %s", command, full, half), 3, line_no);
          if (!sb_beats_kept.exists(full) || !sb_beats_kept.exists(half)) fail($sformatf("program line %0d: no beat counts %s and %s", line_no, full, half));
          else
            for (int k = 0; k < 2; k++) begin
              $display("soft-buffer %s beats: %0d in %s, %0d in %s (at most %0d)", k ? "write" : "read", sb_beats_kept[full][k], full,
                       sb_beats_kept[half][k], half, (sb_beats_kept[full][k] + 1) / 2);
              if (sb_beats_kept[full][k] == 0 || sb_beats_kept[half][k] == 0 || sb_beats_kept[half][k] > (sb_beats_kept[full][k] + 1) / 2)
                fail($sformatf("program line %0d: %s does not take at most half the %s beats of %s", line_no, half, k ? "write" : "read", full));
            end
        end
        "order": begin
          need($sscanf(text, "%s %h %d", command, a, b), 3, line_no);
          report_record_order(a, int'(b));
        end
        "llrrate_start": begin
          llr_rate_beats = 0;
          llr_rate_first = -1;
          llr_rate_last  = -1;
          llr_rate_bursts = 0;
          llr_rate_first_beat = -1;
          llr_latency_sum = 0;
          llr_latency_max = 0;
        end
        "llrrate": begin
          string label;
          need($sscanf(text, "%s %s", command, label), 2, line_no);
          report_llr_rate(label, line_no);
        end
        "llrratio": begin
          string with_uci, without_uci;
          need($sscanf(text, "%s %s %s %d", command, with_uci, without_uci, a), 4, line_no);
          report_llr_ratio(with_uci, without_uci, int'(a), line_no);
        end
        "print":  $display("%s", text.substr(6, text.len() - 2));
        default:  fail($sformatf("program line %0d: unknown command %s", line_no, command));
      endcase
    end
    $fclose(fd);
  endtask

  // Watchdog in cycles
  always @(posedge clk) begin
    if (!finished && cycle >= watchdog) begin
      $display("%0t ERROR watchdog: %0d cycles without the program finishing", $time, cycle);
      for (int ue = 0; ue < UE_MAX; ue++)
      if (ring_written[ue] != 0 || next_expected(ue) >= 0) $display("  UE %0d: %0d entries written, %0d read", ue, ring_written[ue], consumed[ue]);
      $display("what was written so far, against the expected end state:");
      check_regions();
      $display("FAIL: watchdog");
      $fatal(1, "watchdog");
    end
  end

  initial begin
    string name;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b0;
    irq_enable = 0;
    for (int ue = 0; ue < UE_MAX; ue++) begin
      cpl_base[ue] = 0;
      cpl_size[ue] = 0;
      ue_enabled[ue] = 0;
      ue_held[ue] = 0;
      sw_read[ue] = 0;
      consumed[ue] = 0;
      acked[ue] = 0;
      ring_written[ue] = 0;
      bits_done[ue] = 0;
      last_done[ue] = 0;
      share_weight[ue] = 1;
    end
    void'($value$plusargs("watchdog=%d", watchdog));
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = ".";
    if ($value$plusargs("case=%s", name)) case_dir = {case_dir, "/", name};
    $display("case %s", case_dir);

    load_memory();
    load_completions();
    if (errors != 0) begin
      $display("FAIL: case files missing");
      $fatal(1, "case files missing");
    end

    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    in_reset = 0;
    fork
      completion_service();
    join_none
    run_program();
    finished = 1;

    $display("cycles %0d, largest memory latency %0d", cycle, u_mem.latency_seen);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "errors");
    end
  end

  // Requests of the memory port after a reset and before CTRL.enable. This
  // process comes last in the module, so that the random streams of the
  // processes above it stay as they were.
  always @(posedge clk) begin
    if (!rst_n) begin
      axil_aw_seen.delete();
      axil_w_seen.delete();
    end else begin
      if (s_axil_awvalid && s_axil_awready) axil_aw_seen.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) axil_w_seen.push_back(s_axil_wstrb[0] ? s_axil_wdata : 32'h0);
      if (s_axil_bvalid && axil_aw_seen.size() > 0 && axil_w_seen.size() > 0 && int'(axil_aw_seen[0]) == REG_CTRL && axil_w_seen[0][0])
        quiet_until_enable = 0;
      if (quiet_until_enable && (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)) begin
        fail($sformatf("memory request after reset before CTRL.enable was written: arvalid %b (ID %0d, 0x%010h) awvalid %b (ID %0d, 0x%010h) wvalid %b",
                       m_axi_arvalid, m_axi_arid, m_axi_araddr, m_axi_awvalid, m_axi_awid, m_axi_awaddr, m_axi_wvalid));
        quiet_until_enable = 0;
      end
      if (!fetch_seen && m_axi_arvalid && m_axi_arid == DESC_ID) begin
        $display("%0d: first descriptor read request %0d cycles after the reset", cycle, cycle - released_cycle);
        fetch_seen = 1;
      end
      if (s_axil_bvalid && s_axil_bready && axil_aw_seen.size() > 0 && axil_w_seen.size() > 0) begin
        void'(axil_aw_seen.pop_front());
        void'(axil_w_seen.pop_front());
      end
    end
  end

endmodule
