// Load path unit test: ly_llrin and ly_ratercv behind the memory arbiter, against a behavioral AXI memory
module tb_load;
  import ly_pkg::*;

  localparam int unsigned MAX_CASES = 256;
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned STALL_CYCLES = 40_000;
  // 600 ns at 3.0 ns a cycle
  localparam int unsigned LATENCY_MAX = 200;
  localparam int unsigned STAGE_WORDS = (COLS_MAX * ZC_MAX + LLRS_PER_CYCLE - 1) / LLRS_PER_CYCLE;
  // Loader pace a block near rate 0.9 that the throughput cases must meet
  // with three staging buffers, with our margin. Two buffers have no target.
  localparam int unsigned PACE_TARGET = 350;
  localparam int unsigned PACE_MARGIN_PCT = 5;

  // Deadline stop triggers and read responses, as the case files give them
  localparam int ABORT_DELAY = 0;
  localparam int ABORT_OWN_BEATS = 1;
  localparam int ABORT_AHEAD_BEATS = 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic   clk;
  logic   rst_n;
  longint cycle;

  ly_cb_if dispatch ();
  ly_cb_if staged ();
  ly_rd_if rd ();
  ly_llr_if llr ();
  ly_ctl_if ctl ();
  ly_stage_if stage ();
  ly_rd_if desc_rd ();
  ly_rd_if sb_rd ();
  ly_wr_if sb_wr ();
  ly_wr_if res_wr ();
  ly_wr_if uci_wr ();
  ly_walk_if walk ();
  ly_cursor_if reload_cursor ();

  // No UCI block here, so the walker side stays idle
  assign walk.req_ready = 1'b0;
  assign walk.fetch_valid = 1'b0;
  assign walk.fetch_beat = '0;
  assign walk.fetch_beats = '0;
  assign walk.fetch_last = 1'b0;
  assign reload_cursor.valid = 1'b0;
  assign reload_cursor.buffer = '0;
  assign reload_cursor.cursor = '0;

  ly_llrin u_llrin (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch(dispatch),
      .rd(rd),
      .llr(llr),
      .ctl(ctl),
      .walk(walk),
      .reload_cursor(reload_cursor)
  );

  ly_ratercv u_ratercv (
      .clk(clk),
      .rst_n(rst_n),
      .llr(llr),
      .staged(staged),
      .stage(stage),
      .ctl(ctl)
  );

  // Memory arbiter with only the LLR reader active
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
  assign sb_rd.ar_valid = 1'b0;
  assign sb_rd.ar_addr = '0;
  assign sb_rd.ar_len = '0;
  assign sb_wr.aw_valid = 1'b0;
  assign sb_wr.aw_addr = '0;
  assign sb_wr.aw_len = '0;
  assign sb_wr.w_valid = 1'b0;
  assign sb_wr.w_data = '0;
  assign sb_wr.w_strb = '0;
  assign sb_wr.w_last = 1'b0;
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
  assign m_axi_awready = 1'b0;
  assign m_axi_wready = 1'b0;
  assign m_axi_bvalid = 1'b0;
  assign m_axi_bid = '0;
  assign m_axi_bresp = '0;

  ly_mem u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .desc_rd(desc_rd),
      .llr_rd(rd),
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

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Cases
  int case_count;
  int case_bg2[MAX_CASES];
  int case_zc[MAX_CASES];
  int case_kp[MAX_CASES];
  int case_filler[MAX_CASES];
  int case_ncb[MAX_CASES];
  int case_rv[MAX_CASES];
  int case_qm[MAX_CASES];
  int case_e[MAX_CASES];
  int case_e_max[MAX_CASES];
  int case_shift[MAX_CASES];
  logic [ADDR_W-1:0] case_addr[MAX_CASES];
  int case_fill_end[MAX_CASES];
  logic [ADDR_W-1:0] case_err_low[MAX_CASES];
  logic [ADDR_W-1:0] case_err_high[MAX_CASES];
  int case_response[MAX_CASES];
  int case_abort[MAX_CASES];
  int case_abort_on[MAX_CASES];
  int case_abort_beats[MAX_CASES];
  int case_reset_beats[MAX_CASES];
  int case_barrier[MAX_CASES];
  int case_hold_staged[MAX_CASES];
  int case_check_stage[MAX_CASES];
  int case_throughput[MAX_CASES];
  int case_err[MAX_CASES];
  int case_stream_base[MAX_CASES];
  int case_stream_beats[MAX_CASES];
  int case_stage_base[MAX_CASES];
  bit case_done[MAX_CASES];

  // Per run of a case: its buffer, where it is, and when
  int case_buffer[MAX_CASES];
  bit case_dispatched[MAX_CASES];
  bit case_staged[MAX_CASES];
  int case_beats[MAX_CASES];
  bit case_aborted[MAX_CASES];
  bit abort_armed[MAX_CASES];
  longint abort_cycle[MAX_CASES];
  longint dispatch_cycle[MAX_CASES];
  longint first_beat_cycle[MAX_CASES];
  longint last_beat_cycle[MAX_CASES];
  longint staged_cycle[MAX_CASES];
  longint finish_cycle[MAX_CASES];

  logic [LLRS_PER_CYCLE*CH_W-1:0] stream_data[$];
  int stream_count[$];
  logic [LLRS_PER_CYCLE*APP_W-1:0] stage_data[$];
  logic [DATA_W-1:0] memory[logic [ADDR_W-6:0]];

  string case_dir;

  task automatic fail(input string reason);
    $display("FAIL: %s (cycle %0d)", reason, cycle);
    $error("FAIL");
    $finish;
  endtask

  task automatic read_cases();
    int fd;
    int code;
    int lines;
    string tag;
    string path;
    int id;
    logic [ADDR_W-6:0] line;
    logic [DATA_W-1:0] data;
    int count;
    logic [LLRS_PER_CYCLE*CH_W-1:0] beat;
    logic [LLRS_PER_CYCLE*APP_W-1:0] word;
    case_count = 0;
    forever begin
      path = $sformatf("%s/case_%03d.txt", case_dir, case_count);
      fd   = $fopen(path, "r");
      if (fd == 0) break;
      if (case_count == MAX_CASES) fail("too many cases");
      id = case_count;
      case_stream_base[id] = stream_data.size();
      case_stage_base[id] = stage_data.size();
      case_stream_beats[id] = 0;
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag != "P") fail($sformatf("%s: no parameter line", path));
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %h %d %h %h %d %d %d %d %d %d %d %d %d %d %d",
          id,
          case_bg2[id],
          case_zc[id],
          case_kp[id],
          case_filler[id],
          case_ncb[id],
          case_rv[id],
          case_qm[id],
          case_e[id],
          case_e_max[id],
          case_shift[id],
          case_addr[id],
          case_fill_end[id],
          case_err_low[id],
          case_err_high[id],
          case_response[id],
          case_abort[id],
          case_abort_on[id],
          case_abort_beats[id],
          case_reset_beats[id],
          case_barrier[id],
          case_hold_staged[id],
          case_check_stage[id],
          case_throughput[id],
          case_err[id],
          lines
      );
      if (code != 26 || id != case_count) fail($sformatf("%s: bad parameter line", path));
      forever begin
        code = $fscanf(fd, "%s", tag);
        if (code != 1) break;
        if (tag == "M") begin
          code = $fscanf(fd, "%h %h", line, data);
          if (code != 2) fail($sformatf("%s: bad memory line", path));
          memory[line] = data;
        end else if (tag == "S") begin
          code = $fscanf(fd, "%d %h", count, beat);
          if (code != 2) fail($sformatf("%s: bad stream line", path));
          stream_data.push_back(beat);
          stream_count.push_back(count);
          case_stream_beats[id]++;
        end else if (tag == "W") begin
          code = $fscanf(fd, "%h", word);
          if (code != 1) fail($sformatf("%s: bad stage line", path));
          stage_data.push_back(word);
        end else begin
          fail($sformatf("%s: unknown tag %s", path, tag));
        end
      end
      $fclose(fd);
      if (case_stream_beats[id] != (case_e[id] + 31) / 32) fail($sformatf("%s: stream length", path));
      if (case_check_stage[id] != 0 && stage_data.size() - case_stage_base[id] != (case_ncb[id] + 31) / 32) fail($sformatf("%s: stage length", path));
      if (case_err_high[id] > case_err_low[id] && case_response[id] != 2 && case_response[id] != 3) fail($sformatf("%s: bad read response", path));
      case_done[id] = 1'b0;
      case_count++;
    end
    if (case_count == 0) fail("no cases found");
    $display("%0d cases read", case_count);
  endtask

  function automatic cb_t case_cb(input int id);
    cb_t cb;
    cb = '0;
    cb.tag = TAG_W'(id * 7 + 3);
    cb.ue = UE_W'(id * 5 + 1);
    cb.cb = C_W'(id);
    cb.bg2 = case_bg2[id][0];
    cb.zc = ZC_W'(case_zc[id]);
    cb.kp = K_W'(case_kp[id]);
    cb.filler = K_W'(case_filler[id]);
    cb.ncb = NCB_W'(case_ncb[id]);
    cb.rv = 2'(case_rv[id]);
    cb.qm = 4'(case_qm[id]);
    cb.layers = 3'd1;
    cb.c = C_W'(1);
    cb.e = E_W'(case_e[id]);
    cb.e_max = E_W'(case_e_max[id]);
    cb.llr_addr = case_addr[id];
    cb.sb_addr = ADDR_W'(id) << 12;
    cb.iter_cap = ITER_W'(8);
    cb.scale = SCALE_W'(case_shift[id]);
    return cb;
  endfunction

  // Corner cases to cover
  function automatic bit rv3_wraps_into_filler(input int id);
    int cols;
    int factor;
    int k0;
    int filler_start;
    if (case_rv[id] != 3 || case_filler[id] == 0) return 1'b0;

    // k0 of redundancy version 3, NR Multiplexing and channel coding, section 5.4.2.1
    cols = case_bg2[id] != 0 ? 50 : 66;
    factor = case_bg2[id] != 0 ? 43 : 56;
    k0 = (factor * case_ncb[id] / (cols * case_zc[id])) * case_zc[id];
    filler_start = (case_kp[id] > 2 * case_zc[id]) ? case_kp[id] - 2 * case_zc[id] : 0;
    return case_e[id] > case_ncb[id] - k0 + filler_start;
  endfunction

  function automatic bit filler_from_zero(input int id);
    return case_filler[id] != 0 && case_kp[id] == 2 * case_zc[id];
  endfunction

  function automatic bit clipped(input logic [7:0] raw, input int shift);
    int value;
    value = int'($signed(raw));
    if (shift != 0) value = (value + (1 << (shift - 1))) >>> shift;
    return value > CH_MAX || value < -CH_MAX;
  endfunction

  // Pulsed once a case of the kind has been checked
  logic seen_rv3_filler_wrap;
  logic seen_filler_from_zero;
  logic seen_llr_clipped;
  logic seen_sum_saturated;

  cover_rv3_filler_wrap :
  cover property (@(posedge clk) seen_rv3_filler_wrap);
  cover_filler_from_zero :
  cover property (@(posedge clk) seen_filler_from_zero);
  cover_llr_clipped :
  cover property (@(posedge clk) seen_llr_clipped);
  cover_sum_saturated :
  cover property (@(posedge clk) seen_sum_saturated);

  // Run state
  int next_case;
  bit buffer_busy[STAGE_BUFFERS];
  int buffer_case[STAGE_BUFFERS];
  int ar_cases[$];
  int llr_cases[$];
  int staged_cases[$];
  int done_count;
  int in_phase1;
  int in_phase1_max;
  int throughput_phase1_max;
  longint last_progress;
  bit directed;
  bit fast_memory;
  longint fast_start;
  bit reset_done;
  bit reset_request;
  int reset_blocks;
  bit restart;
  int restart_case;
  int beat_aborts;
  longint staged_hold_end;

  // Throughput record
  longint stream_cycles;
  longint stream_beats;
  longint memory_beats;

  function automatic bit all_done_before(input int id);
    for (int i = 0; i < id; i++) begin
      if (!case_done[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A free staging buffer: the lowest in the directed part, any at random before it
  function automatic int free_buffer();
    int free[$];
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (!buffer_busy[b]) free.push_back(b);
    end
    if (free.size() == 0) return -1;
    return directed ? free[0] : free[$urandom_range(0, free.size() - 1)];
  endfunction

  // Dispatch, in case order, each into a free buffer. A barrier case waits
  // for every case before it, so that it starts on an idle load path.
  always @(posedge clk) begin
    if (!rst_n) begin
      // Held through a reset, so the first cycle after it carries a request
      if (dispatch.valid && dispatch.ready) fail("dispatch accepted in reset");
      dispatch.err <= ERR_NONE;
      dispatch.ctx <= '0;
      if (restart) begin
        next_case <= restart_case;
        case_buffer[restart_case] = 0;
        dispatch.valid <= 1'b1;
        dispatch.buffer <= '0;
        dispatch.cb <= case_cb(restart_case);
      end else begin
        dispatch.valid <= 1'b0;
      end
    end else if (dispatch.valid && dispatch.ready) begin
      if (buffer_busy[dispatch.buffer]) fail("dispatch into a busy buffer");
      buffer_busy[dispatch.buffer] = 1'b1;
      buffer_case[dispatch.buffer] = next_case;
      ar_cases.push_back(next_case);
      llr_cases.push_back(next_case);
      staged_cases.push_back(next_case);
      dispatch_cycle[next_case] = cycle;
      case_dispatched[next_case] = 1'b1;
      case_staged[next_case] = 1'b0;
      case_beats[next_case] = 0;
      case_aborted[next_case] = 1'b0;
      abort_armed[next_case] = case_abort_on[next_case] == ABORT_DELAY && case_abort[next_case] != 0;
      abort_cycle[next_case] = cycle + longint'(case_abort[next_case]);
      if (case_hold_staged[next_case] != 0) staged_hold_end = cycle + longint'(case_hold_staged[next_case]);
      in_phase1++;
      if (in_phase1 > in_phase1_max) in_phase1_max = in_phase1;
      if (case_throughput[next_case] != 0) begin
        if (!fast_memory) begin
          fast_memory <= 1'b1;
          fast_start  <= cycle;
        end
        if (in_phase1 > throughput_phase1_max) throughput_phase1_max = in_phase1;
      end
      next_case <= next_case + 1;
      dispatch.valid <= 1'b0;
    end else if (!dispatch.valid && next_case < case_count) begin
      int buffer;
      buffer = free_buffer();
      if (case_barrier[next_case] != 0) directed = 1'b1;
      if (buffer >= 0 && (case_barrier[next_case] == 0 || all_done_before(next_case)) && (directed || $urandom_range(0, 3) != 0)) begin
        case_buffer[next_case] = buffer;
        dispatch.valid <= 1'b1;
        dispatch.buffer <= BUF_W'(buffer);
        dispatch.cb <= case_cb(next_case);
        dispatch.err <= ERR_NONE;
        dispatch.ctx <= '0;
      end
    end
  end

  // Deadline stops, one-cycle pulses: at a delay after dispatch, or at a
  // delay after a count of beats has streamed
  always @(posedge clk) begin
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      int id;
      id = buffer_case[b];
      ctl.abort_stage[b] <= 1'b0;
      if (rst_n && buffer_busy[b] && abort_armed[id] && cycle == abort_cycle[id]) begin
        if (case_staged[id]) fail($sformatf("case %0d: staged before its deadline stop", id));
        ctl.abort_stage[b] <= 1'b1;
        abort_armed[id] = 1'b0;
        case_aborted[id] = 1'b1;
      end
    end
  end

  // AR checks on the LLR reader's port
  logic [ADDR_W-6:0] ar_next_line;
  bit ar_open;
  int llr_outstanding;

  function automatic logic [ADDR_W-6:0] first_line(input int id);
    return case_addr[id][ADDR_W-1:5];
  endfunction

  function automatic logic [ADDR_W-6:0] last_line(input int id);
    logic [ADDR_W-1:0] last_byte;
    last_byte = case_addr[id] + ADDR_W'(case_e[id] - 1);
    return last_byte[ADDR_W-1:5];
  endfunction

  always @(posedge clk) begin
    if (rst_n && rd.r_valid && rd.r_last) llr_outstanding--;
    if (rst_n && rd.ar_valid && rd.ar_ready) begin
      logic [ADDR_W-6:0] line;
      line = rd.ar_addr[ADDR_W-1:5];
      llr_outstanding++;
      if (rd.ar_addr[4:0] != '0) fail("unaligned AR");
      if (int'(rd.ar_len) >= BURST_MAX) fail("burst over 16 beats");
      if (int'(rd.ar_addr[11:0]) + (int'(rd.ar_len) + 1) * BEAT_BYTES > 4096) fail($sformatf("burst at %h crosses 4 KB", rd.ar_addr));
      if (llr_outstanding > int'(QUOTA_RD_LLR)) fail("more than 16 bursts outstanding");
      if (!ar_open || line != ar_next_line) begin
        // Start of the next code block's reads
        while (ar_cases.size() > 0 && line != first_line(ar_cases[0])) void'(ar_cases.pop_front());
        if (ar_cases.size() == 0) fail($sformatf("AR at %h belongs to no code block", rd.ar_addr));
        ar_open = 1'b1;
      end
      if (line + (ADDR_W - 5)'(rd.ar_len) > last_line(ar_cases[0])) fail("AR past the code block");
      ar_next_line = line + (ADDR_W - 5)'(rd.ar_len) + 1'b1;
      if (ar_next_line > last_line(ar_cases[0])) begin
        void'(ar_cases.pop_front());
        ar_open = 1'b0;
      end
    end
  end

  // Memory: bursts in order, random latency and gaps, or a fixed 600 ns and
  // a beat every cycle once the throughput cases run. Errored lines answer
  // with their case's SLVERR or DECERR.
  typedef struct {
    logic [ADDR_W-1:0] addr;
    int beats;
    longint due;
  } burst_t;
  burst_t bursts[$];
  int burst_beat;

  always @(posedge clk) begin
    m_axi_arready <= fast_memory || ($urandom_range(0, 3) != 0);
    if (rst_n && m_axi_arvalid && m_axi_arready) begin
      burst_t burst;
      if (m_axi_arid != ID_LLR || m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01) fail("AR with another ID, size or burst type");
      burst.addr  = m_axi_araddr;
      burst.beats = int'(m_axi_arlen) + 1;
      burst.due   = cycle + (fast_memory ? longint'(LATENCY_MAX) : longint'($urandom_range(1, LATENCY_MAX)));
      bursts.push_back(burst);
    end
  end

  always @(posedge clk) begin
    if (rst_n && m_axi_rvalid && !m_axi_rready) fail("R not taken");
    m_axi_rvalid <= 1'b0;
    m_axi_rlast  <= 1'b0;
    m_axi_rresp  <= RESP_OKAY;
    m_axi_rid    <= ID_LLR;
    if (rst_n && bursts.size() > 0 && bursts[0].due <= cycle && (fast_memory || $urandom_range(0, 7) != 0)) begin
      logic [ADDR_W-6:0] line;
      line = bursts[0].addr[ADDR_W-1:5] + (ADDR_W - 5)'(burst_beat);
      m_axi_rvalid <= 1'b1;
      m_axi_rdata  <= memory.exists(line) ? memory[line] : {8{$urandom()}};
      for (int i = 0; i < case_count; i++) begin
        if (line >= case_err_low[i][ADDR_W-6:0] && line < case_err_high[i][ADDR_W-6:0]) begin
          m_axi_rresp <= 2'(case_response[i]);
          m_axi_rdata <= {8{$urandom()}};
        end
      end
      if (fast_memory) memory_beats <= memory_beats + 1;
      if (burst_beat + 1 == bursts[0].beats) begin
        m_axi_rlast <= 1'b1;
        burst_beat  <= 0;
        void'(bursts.pop_front());
      end else begin
        burst_beat <= burst_beat + 1;
      end
    end
  end

  // A beat-counted trigger of a case, checked as each beat of its block or of
  // the block ahead is taken. It needs the block behind or ahead in phase 1 too.
  task automatic beat_trigger(input int id, input int beats);
    for (int other = id; other <= id + 1 && other < case_count; other++) begin
      int partner;
      bit own;
      own = case_abort_on[other] == ABORT_OWN_BEATS && other == id;
      if ((own || (case_abort_on[other] == ABORT_AHEAD_BEATS && other == id + 1)) && case_abort_beats[other] == beats) begin
        partner = own ? id + 1 : id;
        if (!case_dispatched[other] || case_staged[other] || !case_dispatched[partner] || case_staged[partner])
          fail($sformatf("case %0d: the deadline stop did not find two blocks in phase 1", other));
        $display("deadline stop of case %0d (buffer %0d) %0d cycles after case %0d streams its beat %0d, %0d blocks in phase 1", other,
                 case_buffer[other], case_abort[other] + 1, id, beats, in_phase1);
        abort_armed[other] = 1'b1;
        abort_cycle[other] = cycle + 1 + longint'(case_abort[other]);
        beat_aborts++;
      end
    end
    if (case_reset_beats[id] == beats && !reset_done) begin
      if (in_phase1 < 2) fail($sformatf("case %0d: reset with %0d blocks in phase 1", id, in_phase1));
      reset_blocks  = in_phase1;
      reset_request = 1'b1;
    end
  endtask

  // LLR stream against the expected scaled values
  int llr_beat;
  always @(posedge clk) begin
    seen_llr_clipped <= 1'b0;
    if (rst_n && llr.valid && llr.ready) begin
      int id;
      int index;
      if (llr_cases.size() == 0) fail("LLR beat without a code block");
      id = llr_cases[0];
      last_progress <= cycle;
      if (llr.cb !== case_cb(id) || int'(llr.buffer) != case_buffer[id]) fail($sformatf("case %0d: beat carries another code block", id));
      if (llr.first != (llr_beat == 0)) fail($sformatf("case %0d: first flag on beat %0d", id, llr_beat));
      if (llr_beat == 0) first_beat_cycle[id] = cycle;
      if (llr.last) last_beat_cycle[id] = cycle;
      if (case_throughput[id] != 0) begin
        stream_beats++;
        if (llr.last) stream_cycles += cycle - first_beat_cycle[id] + 1;
      end
      case_beats[id]++;
      beat_trigger(id, case_beats[id]);
      if (case_err[id] == int'(ERR_DEADLINE) && llr.count == '0) begin
        if (!llr.last || !llr.err) fail($sformatf("case %0d: empty beat that does not end an aborted stream", id));
        void'(llr_cases.pop_front());
        llr_beat = 0;
      end else begin
        index = case_stream_base[id] + llr_beat;
        if (llr_beat >= case_stream_beats[id]) fail($sformatf("case %0d: too many beats", id));
        if (int'(llr.count) != stream_count[index])
          fail($sformatf("case %0d beat %0d: count %0d, expected %0d", id, llr_beat, llr.count, stream_count[index]));
        for (int j = 0; j < stream_count[index]; j++) begin
          logic [ADDR_W-1:0] byte_addr;
          logic [ADDR_W-6:0] byte_line;
          if (llr.llr[j] !== stream_data[index][j*CH_W+:CH_W])
            fail($sformatf(
                 "case %0d beat %0d LLR %0d: %0d, expected %0d", id, llr_beat, j, $signed(llr.llr[j]), $signed(stream_data[index][j*CH_W+:CH_W])));
          byte_addr = case_addr[id] + ADDR_W'(llr_beat * LLRS_PER_CYCLE + j);
          byte_line = byte_addr[ADDR_W-1:5];
          if (case_err[id] == int'(ERR_NONE) && memory.exists(byte_line) && clipped(memory[byte_line][8*byte_addr[4:0]+:8], case_shift[id]))
            seen_llr_clipped <= 1'b1;
        end
        if (llr.last != (llr_beat + 1 == case_stream_beats[id])) fail($sformatf("case %0d: last flag on beat %0d", id, llr_beat));
        if (llr.last && llr.err != (case_err_high[id] > case_err_low[id])) fail($sformatf("case %0d: err %0d on the last beat", id, llr.err));
        if (!llr.last && llr.err) fail($sformatf("case %0d: err before the last beat", id));
        if (llr.last) begin
          void'(llr_cases.pop_front());
          llr_beat = 0;
        end else begin
          llr_beat++;
        end
      end
    end
  end

  // Staged reports, not taken for a while after the dispatch of a case that asks for a stall
  int readback_cases[$];
  always @(posedge clk) begin
    staged.ready <= cycle >= staged_hold_end && (fast_memory || ($urandom_range(0, 7) != 0));
    if (rst_n && staged.valid && staged.ready) begin
      int  id;
      cb_t expected;
      if (staged_cases.size() == 0) fail("staged report without a code block");
      id = staged_cases.pop_front();
      last_progress <= cycle;
      staged_cycle[id] = cycle;
      case_staged[id] = 1'b1;
      in_phase1--;
      expected = case_cb(id);
      expected.fill_end = staged.cb.fill_end;
      if (staged.cb !== expected) fail($sformatf("case %0d: staged report carries another code block", id));
      if (int'(staged.buffer) != case_buffer[id]) fail($sformatf("case %0d: staged buffer %0d, expected %0d", id, staged.buffer, case_buffer[id]));
      if (int'(staged.err) != case_err[id]) fail($sformatf("case %0d: staged err %h, expected %h", id, staged.err, case_err[id]));
      if (case_err[id] == int'(ERR_DEADLINE) && !case_aborted[id]) fail($sformatf("case %0d: staged before its deadline stop", id));
      if (case_err[id] == int'(ERR_NONE) && int'(staged.cb.fill_end) != case_fill_end[id])
        fail($sformatf("case %0d: fill end %0d, expected %0d", id, staged.cb.fill_end, case_fill_end[id]));
      if (case_check_stage[id] != 0) readback_cases.push_back(id);
      else finish_case(id);
    end
  end

  task automatic finish_case(input int id);
    buffer_busy[case_buffer[id]] = 1'b0;
    finish_cycle[id] = cycle;
    if (!case_done[id]) done_count++;
    case_done[id] = 1'b1;
  endtask

  // Phase 2 stand-in, one buffer at a time. Other cases read the whole
  // buffer back at random; the throughput cases read positions 0 to the fill
  // end at one word a cycle, as phase 2 of a first transmission streams them.
  int read_case;
  int read_word;
  int read_words;
  bit reading;
  int pipe_word  [3];
  bit pipe_valid [3];
  always @(posedge clk) begin
    stage.rd_en <= 1'b0;
    seen_rv3_filler_wrap <= 1'b0;
    seen_filler_from_zero <= 1'b0;
    seen_sum_saturated <= 1'b0;
    if (!rst_n) begin
      reading = 1'b0;
      for (int i = 0; i < 3; i++) pipe_valid[i] = 1'b0;
    end else begin
      // Data of a request in cycle c is there in cycle c + 2
      if (pipe_valid[2]) begin
        logic [LLRS_PER_CYCLE*APP_W-1:0] expected;
        expected = (pipe_word[2] * 32 < case_ncb[read_case]) ? stage_data[case_stage_base[read_case]+pipe_word[2]] : '0;
        if (stage.data !== expected) begin
          for (int j = 0; j < LLRS_PER_CYCLE; j++) begin
            if (stage.data[j] !== expected[j*APP_W+:APP_W])
              fail($sformatf(
                   "case %0d: staged position %0d is %0d, expected %0d",
                   read_case,
                   pipe_word[2] * 32 + j,
                   $signed(
                       stage.data[j]
                   ),
                   $signed(
                       expected[j*APP_W+:APP_W]
                   )
                   ));
          end
        end
        for (int j = 0; j < LLRS_PER_CYCLE; j++) begin
          if (pipe_word[2] * 32 < case_ncb[read_case] && (expected[j*APP_W+:APP_W] == APP_W'(APP_MAX) || expected[j*APP_W+:APP_W] == APP_W'(-APP_MAX)))
            seen_sum_saturated <= 1'b1;
        end
        if (pipe_word[2] + 1 == read_words) begin
          reading = 1'b0;
          last_progress <= cycle;
          seen_rv3_filler_wrap <= rv3_wraps_into_filler(read_case);
          seen_filler_from_zero <= filler_from_zero(read_case);
          finish_case(read_case);
        end
      end
      pipe_valid[2] = pipe_valid[1];
      pipe_word[2]  = pipe_word[1];
      pipe_valid[1] = pipe_valid[0];
      pipe_word[1]  = pipe_word[0];
      pipe_valid[0] = 1'b0;

      if (!reading && readback_cases.size() > 0) begin
        read_case = readback_cases.pop_front();
        read_word = 0;
        reading   = 1'b1;
        if (case_throughput[read_case] != 0) begin
          read_words = (case_fill_end[read_case] + 31) / 32;
        end else begin
          read_words = (case_ncb[read_case] + 31) / 32;
          if (read_words < STAGE_WORDS) read_words++;
        end
      end
      if (reading && read_word < read_words && (case_throughput[read_case] != 0 || $urandom_range(0, 7) != 0)) begin
        stage.rd_en  <= 1'b1;
        stage.buffer <= BUF_W'(case_buffer[read_case]);
        stage.addr   <= $clog2(STAGE_WORDS)'(read_word);
        pipe_valid[0] = 1'b1;
        pipe_word[0]  = read_word;
        read_word++;
      end
    end
  end

  // Reset in mid-traffic: everything in flight is dropped and run again
  task automatic mid_reset();
    int earliest;
    $display("reset in mid-traffic at cycle %0d with %0d blocks in phase 1", cycle, reset_blocks);
    earliest = next_case;
    for (int i = 0; i < case_count; i++) begin
      if (!case_done[i] && i < earliest) earliest = i;
    end
    restart_case = earliest;
    restart = 1'b1;
    rst_n <= 1'b0;
    repeat (6) begin
      @(posedge clk);
      if (rd.ar_valid || llr.valid || staged.valid || dispatch.ready || llr.ready || m_axi_arvalid) fail("a port is active in reset");
    end
    bursts.delete();
    burst_beat = 0;
    ar_cases.delete();
    ar_open = 1'b0;
    llr_outstanding = 0;
    llr_cases.delete();
    llr_beat = 0;
    staged_cases.delete();
    readback_cases.delete();
    for (int b = 0; b < STAGE_BUFFERS; b++) buffer_busy[b] = 1'b0;
    in_phase1 = 0;
    rst_n <= 1'b1;
  endtask

  // Loader pace over the throughput cases, which run last and in order
  task automatic report_pace();
    int first;
    int last;
    int blocks;
    longint gaps;
    real staged_pace;
    real loader_pace;
    real pace_limit;
    first = -1;
    last = -1;
    gaps = 0;
    for (int i = 0; i < case_count; i++) begin
      if (case_throughput[i] != 0) begin
        if (first < 0) first = i;
        else gaps += first_beat_cycle[i] - last_beat_cycle[last] - 1;
        last = i;
      end
    end
    blocks = last - first + 1;
    if (first < 0 || blocks < 4) fail("too few throughput cases");
    for (int i = first; i <= last; i++) begin
      if (case_throughput[i] == 0) fail("the throughput cases are not one run");
    end
    staged_pace = real'(staged_cycle[last] - staged_cycle[first]) / real'(blocks - 1);
    loader_pace = real'(finish_cycle[last] - finish_cycle[first]) / real'(blocks - 1);
    pace_limit  = real'(PACE_TARGET) * (100.0 + real'(PACE_MARGIN_PCT)) / 100.0;
    $display("first three blocks from an idle load path: dispatched at +0, +%0d, +%0d cycles, staged at +%0d, +%0d, +%0d",
             dispatch_cycle[first+1] - dispatch_cycle[first], dispatch_cycle[first+2] - dispatch_cycle[first],
             staged_cycle[first] - dispatch_cycle[first], staged_cycle[first+1] - dispatch_cycle[first],
             staged_cycle[first+2] - dispatch_cycle[first]);
    $display("at most %0d blocks in phase 1 at once over the throughput cases, %0d over the run, %0d staging buffers", throughput_phase1_max,
             in_phase1_max, STAGE_BUFFERS);
    $display("LLR stream at 600 ns latency: %0d beats in %0d cycles of its blocks, %0.3f beats a cycle, %0.1f idle cycles between blocks",
             stream_beats, stream_cycles, real'(stream_beats) / real'(stream_cycles), real'(gaps) / real'(blocks - 1));
    if (STAGE_BUFFERS >= 3)
      $display("loader pace at 600 ns latency, BG1 Zc 384 rate near 0.9, %0d blocks, phase 2 stand-in at one word a cycle: %0.1f cycles a block between staged reports, %0.1f between phase-2 ends (limit %0.1f)",
               blocks, staged_pace, loader_pace, pace_limit);
    else
      $display("loader pace at 600 ns latency, BG1 Zc 384 rate near 0.9, %0d blocks, phase 2 stand-in at one word a cycle: %0.1f cycles a block between staged reports, %0.1f between phase-2 ends (no limit with two buffers)",
               blocks, staged_pace, loader_pace);
    $display("memory while the throughput cases ran: %0d beats in %0d cycles, %0.3f beats a cycle", memory_beats, cycle - fast_start,
             real'(memory_beats) / real'(cycle - fast_start));
    if (in_phase1_max != STAGE_BUFFERS) fail($sformatf("the run had at most %0d blocks in phase 1", in_phase1_max));
    if (STAGE_BUFFERS >= 3 && (staged_pace > pace_limit || loader_pace > pace_limit)) fail("loader pace over its limit");
  endtask

  // Sequence, watchdog and summary
  initial begin
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = ".";
    rst_n = 1'b0;
    cycle = 0;
    next_case = 0;
    done_count = 0;
    in_phase1 = 0;
    in_phase1_max = 0;
    throughput_phase1_max = 0;
    directed = 1'b0;
    fast_memory = 1'b0;
    reset_done = 1'b0;
    reset_request = 1'b0;
    reset_blocks = 0;
    beat_aborts = 0;
    stream_cycles = 0;
    stream_beats = 0;
    memory_beats = 0;
    burst_beat = 0;
    ar_open = 1'b0;
    llr_outstanding = 0;
    llr_beat = 0;
    reading = 1'b0;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      buffer_busy[b] = 1'b0;
      buffer_case[b] = 0;
      ctl.abort_stage[b] = 1'b0;
    end
    restart = 1'b0;
    restart_case = 0;
    seen_rv3_filler_wrap = 1'b0;
    seen_filler_from_zero = 1'b0;
    seen_llr_clipped = 1'b0;
    seen_sum_saturated = 1'b0;
    staged.ready = 1'b0;
    stage.rd_en = 1'b0;
    stage.buffer = '0;
    stage.addr = '0;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_rlast = 1'b0;
    m_axi_rresp = RESP_OKAY;
    m_axi_rid = ID_LLR;
    m_axi_rdata = '0;
    read_cases();
    staged_hold_end = 0;
    for (int i = 0; i < case_count; i++) begin
      case_dispatched[i] = 1'b0;
      case_staged[i] = 1'b0;
      case_beats[i] = 0;
      case_aborted[i] = 1'b0;
      abort_armed[i] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    last_progress = 0;
    forever begin
      @(posedge clk);
      if (reset_request && !reset_done) begin
        reset_done = 1'b1;
        mid_reset();
      end
      if (done_count == case_count) break;
      if (cycle > longint'(WATCHDOG_CYCLES)) fail("watchdog: the run did not finish");
      if (cycle - last_progress > longint'(STALL_CYCLES)) fail($sformatf("watchdog: no progress, %0d of %0d cases done", done_count, case_count));
    end
    if (!reset_done) fail("the mid-traffic reset never ran");
    if (beat_aborts == 0) fail("no deadline stop met two blocks in phase 1");
    report_pace();
    $display("PASS: %0d load-path cases", case_count);
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (done_count == case_count && case_count != 0) last_progress <= cycle;
  end

endmodule
