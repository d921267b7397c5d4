// Unit test of the UCI extractor and writer, with the writer's requester
// through the memory arbiter into a behavioral AXI memory
module tb_uci_out;
  import ly_pkg::*;
  import tb_axi_pkg::*;
  import ly_uci_pkg::byte_class_e;

  localparam longint WATCHDOG = 2000000;
  localparam int ERRORS_MAX = 20;
  localparam int unsigned CLASSES = ly_uci_out_pkg::OUT_CLASSES;
  localparam int unsigned CREDIT_W = ly_uci_out_pkg::CREDIT_W;
  localparam int unsigned ROOM_W = ly_uci_out_pkg::ROOM_W;
  localparam int unsigned HELD_W = ly_uci_out_pkg::HELD_W;
  localparam int unsigned COUNT_W = ly_uci_out_pkg::COUNT_W;
  localparam int unsigned LANES_W = BEAT_BYTES * CH_W;
  localparam int unsigned CLASS_BITS = BEAT_BYTES * $bits(byte_class_e);
  localparam int unsigned TAGS = 128;

  typedef byte_class_e [BEAT_BYTES-1:0] class_beat_t;

  int unsigned fed_beats = 0;
  int unsigned llr_beats = 0;
  int unsigned closed_count = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned failures = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d, beats fed %0d, LLR beats %0d, blocks closed %0d", cycle, fed_beats, llr_beats, closed_count);
      $fatal(1, "watchdog");
    end
    if (failures >= ERRORS_MAX) $fatal(1, "FAIL: too many errors");
  end

  task automatic fail(string message);
    $display("FAIL: %s (cycle %0d)", message, cycle);
    failures++;
  endtask

  // Cases
  typedef struct {
    logic [LANES_W-1:0] llr;
    logic [CLASS_BITS-1:0] classes;
    bit error;
    bit last;
    bit burst_end;
    int unsigned credit;
  } beat_t;

  typedef struct {
    int unsigned tag;
    longint unsigned start[CLASSES];
    longint unsigned next[CLASSES];
    int unsigned beats;
    int unsigned first_beat;
    int unsigned llr_words;
    int unsigned first_word;
    int unsigned llrs;
    bit err;
  } block_t;

  typedef struct {
    int unsigned tag;
    longint unsigned base;
    longint unsigned area_end;
    longint unsigned limit[CLASSES];
    bit lost;
    int unsigned bytes;
    int unsigned first_word;
  } job_t;

  typedef struct {
    int unsigned lat_min;
    int unsigned lat_max;
    int unsigned ready;
    int unsigned resp_gap;
    int unsigned wr_err;
    int unsigned out_ready;
    int unsigned in_gap;
    bit stall;
    int unsigned reset_at;
  } knobs_t;

  knobs_t knobs;
  job_t jobs[$];
  block_t blocks[$];
  beat_t beats[$];
  logic [255:0] area_words[$];
  logic [LANES_W-1:0] llr_words[$];

  // DUT and memory side
  logic in_valid;
  logic in_ready;
  logic [BEAT_BYTES-1:0][CH_W-1:0] in_llr;
  byte_class_e [BEAT_BYTES-1:0] in_class;
  logic in_error;
  logic in_last;
  logic in_burst_end;
  logic [CREDIT_W-1:0] in_credit;
  logic out_valid;
  logic out_ready;
  logic [BEAT_BYTES-1:0][CH_W-1:0] out_llr;
  logic [COUNT_W-1:0] out_count;
  logic out_first;
  logic out_last;
  logic out_err;
  logic uci_valid;
  logic uci_ready;
  ly_uci_out_pkg::uci_beat_t uci;

  logic blk_valid = 1'b0;
  logic blk_ready;
  ly_uci_out_pkg::uci_block_t blk = '0;
  logic reserve_valid;
  logic [CREDIT_W-1:0] reserve_entries;
  logic [ROOM_W-1:0] room;
  logic closed_valid;
  logic [TAG_W-1:0] closed_tag;
  logic [CLASSES-1:0][ADDR_W-1:0] closed_next;
  logic [TAG_W-1:0] query_tag;
  logic [HELD_W-1:0] query_held;
  logic query_lost;
  logic query_write_err;
  logic clear_valid;
  logic [TAG_W-1:0] clear_tag;
  logic write_error;

  ly_wr_if uci_wr ();
  ly_wr_if sb_wr ();
  ly_wr_if res_wr ();
  ly_rd_if desc_rd ();
  ly_rd_if llr_rd ();
  ly_rd_if sb_rd ();

  ly_uci_extract u_extract (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_llr(in_llr),
      .in_class(in_class),
      .in_error(in_error),
      .in_last(in_last),
      .in_burst_end(in_burst_end),
      .in_credit(in_credit),
      .in_stop(1'b0),
      .in_drop_uci(1'b0),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_llr(out_llr),
      .out_count(out_count),
      .out_first(out_first),
      .out_last(out_last),
      .out_err(out_err),
      .uci_valid(uci_valid),
      .uci_ready(uci_ready),
      .uci(uci)
  );

  ly_uci_wr u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .blk_valid(blk_valid),
      .blk_ready(blk_ready),
      .blk(blk),
      .in_valid(uci_valid),
      .in_ready(uci_ready),
      .in_beat(uci),
      .wr(uci_wr),
      .reserve_valid(reserve_valid),
      .reserve_entries(reserve_entries),
      .room(room),
      .closed_valid(closed_valid),
      .closed_tag(closed_tag),
      .closed_next(closed_next),
      .query_tag(query_tag),
      .query_held(query_held),
      .query_lost(query_lost),
      .query_write_err(query_write_err),
      .clear_valid(clear_valid),
      .clear_tag(clear_tag),
      .write_error(write_error)
  );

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

  // Only the UCI requester is driven
  assign desc_rd.ar_valid = 1'b0;
  assign desc_rd.ar_addr = '0;
  assign desc_rd.ar_len = '0;
  assign llr_rd.ar_valid = 1'b0;
  assign llr_rd.ar_addr = '0;
  assign llr_rd.ar_len = '0;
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

  ly_mem u_mem (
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

  tb_axi_mem u_axi (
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

  // Bus monitor: every strobed byte of every UCI write, and the bursts that failed
  typedef struct {
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
  } aw_t;

  aw_t aw_seen[$];
  aw_t b_wait[$];
  int unsigned written[longint unsigned];
  logic [7:0] written_value[longint unsigned];
  bit tag_write_err[TAGS];
  int unsigned write_errors = 0;
  int unsigned bursts = 0;
  int unsigned burst_beats = 0;
  int unsigned long_bursts = 0;

  function automatic int job_of(longint unsigned addr);
    foreach (jobs[j]) if (addr >= jobs[j].base && addr < jobs[j].area_end) return j;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_t item;
        if (m_axi_awid != ID_UCI) fail($sformatf("AW on ID %0d", m_axi_awid));
        item.addr = longint'(m_axi_awaddr);
        item.len  = int'(m_axi_awlen) + 1;
        item.beat = 0;
        if ((item.addr % 4096) + 32 * item.len > 4096) fail($sformatf("burst at %h of %0d beats crosses 4 KB", item.addr, item.len));
        aw_seen.push_back(item);
        bursts++;
        burst_beats += item.len;
        if (item.len > 1) long_bursts++;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_seen.size() == 0) begin
          fail("W beat without an address");
        end else begin
          longint unsigned beat_addr;
          beat_addr = aw_seen[0].addr + 32 * aw_seen[0].beat;
          for (int b = 0; b < 32; b++) begin
            if (m_axi_wstrb[b]) begin
              longint unsigned byte_addr;
              byte_addr = beat_addr + b;
              if (job_of(byte_addr) < 0) fail($sformatf("UCI byte written at %h, outside every area", byte_addr));
              if (written.exists(byte_addr)) written[byte_addr]++;
              else written[byte_addr] = 1;
              written_value[byte_addr] = m_axi_wdata[8*b+:8];
            end
          end
          if (m_axi_wlast) b_wait.push_back(aw_seen.pop_front());
          else aw_seen[0].beat++;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (b_wait.size() == 0) begin
          fail("B without a burst");
        end else begin
          aw_t done;
          int  j;
          done = b_wait.pop_front();
          j = job_of(done.addr);
          if (m_axi_bresp != 2'b00) begin
            write_errors++;
            if (j >= 0) tag_write_err[jobs[j].tag] = 1'b1;
          end
        end
      end
    end
  end

  // The writer's error event follows every failed response
  int unsigned error_events = 0;

  always @(posedge clk) begin
    if (rst_n && write_error) error_events++;
  end

  // LLR sink with backpressure
  int unsigned llr_block = 0;
  int unsigned llr_word = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= ($urandom % 100) < knobs.out_ready;
      if (out_valid && out_ready) begin
        llr_beats++;
        if (llr_block >= blocks.size()) begin
          fail("LLR beat after the last code block");
        end else begin
          block_t blk_now;
          int unsigned expect_count;
          logic [LANES_W-1:0] expect_word;
          logic signed [CH_W-1:0] got_llr;
          logic signed [CH_W-1:0] want_llr;
          blk_now = blocks[llr_block];
          expect_count = (llr_word == blk_now.llr_words - 1) ? blk_now.llrs - 32 * llr_word : 32;
          expect_word = llr_words[blk_now.first_word+llr_word];
          if (int'(out_count) != expect_count)
            fail($sformatf("block %0d beat %0d: %0d LLRs, %0d expected", llr_block, llr_word, out_count, expect_count));
          for (int j = 0; j < 32; j++) begin
            got_llr  = out_llr[j];
            want_llr = expect_word[CH_W*j+:CH_W];
            if (j < expect_count && got_llr != want_llr)
              fail($sformatf("block %0d beat %0d LLR %0d: %0d, %0d expected", llr_block, llr_word, j, got_llr, want_llr));
          end
          if (out_first != (llr_word == 0)) fail($sformatf("block %0d beat %0d: first flag %0b", llr_block, llr_word, out_first));
          if (out_last != (llr_word == blk_now.llr_words - 1)) fail($sformatf("block %0d beat %0d: last flag %0b", llr_block, llr_word, out_last));
          if (out_last && out_err != blk_now.err) fail($sformatf("block %0d: read error %0b, %0b expected", llr_block, out_err, blk_now.err));
          if (out_last) begin
            llr_block++;
            llr_word = 0;
          end else begin
            llr_word++;
          end
        end
      end
    end
  end

  // Closed blocks hand back where each class goes on
  always @(posedge clk) begin
    if (rst_n && closed_valid) begin
      if (closed_count >= blocks.size()) begin
        fail("block closed twice");
      end else begin
        block_t blk_now;
        blk_now = blocks[closed_count];
        if (int'(closed_tag) != blk_now.tag) fail($sformatf("block %0d closed with tag %0d", closed_count, closed_tag));
        for (int c = 0; c < CLASSES; c++) begin
          if (longint'(closed_next[c]) != blk_now.next[c])
            fail($sformatf("block %0d class %0d goes on at %h, %h expected", closed_count, c, closed_next[c], blk_now.next[c]));
        end
      end
      closed_count++;
    end
  end

  // Drivers. Each runs on the clock edge with the values that the edge
  // samples, so a handshake is seen in the cycle it happens.
  bit feeding = 1'b0;
  int unsigned block_next = 0;
  int unsigned beat_next = 0;
  int unsigned burst_next = 0;
  int unsigned burst_credits[$];
  int unsigned reserved_bursts = 0;
  int unsigned fed_bursts = 0;
  int unsigned wait_cycles = 0;
  int unsigned least_room = 64;
  longint first_in_cycle = 0;
  longint last_in_cycle = 0;

  function automatic int job_index(int unsigned tag);
    foreach (jobs[j]) if (jobs[j].tag == tag) return j;
    return 0;
  endfunction

  // Block records, in the order of the beats. The port's ready is low in
  // reset, so a record may wait there through a reset.
  always @(posedge clk) begin
    if (rst_n && blk_valid && blk_ready) block_next++;
    if (!rst_n || !blk_valid || blk_ready) begin
      if (feeding && block_next < blocks.size()) begin
        int j;
        j = job_index(blocks[block_next].tag);
        blk_valid <= 1'b1;
        blk.tag   <= TAG_W'(blocks[block_next].tag);
        for (int c = 0; c < CLASSES; c++) begin
          blk.start[c] <= ADDR_W'(blocks[block_next].start[c]);
          blk.limit[c] <= ADDR_W'(jobs[j].limit[c]);
        end
        blk.area_base <= ADDR_W'(jobs[j].base);
        blk.area_end  <= ADDR_W'(jobs[j].area_end);
      end else begin
        blk_valid <= 1'b0;
      end
    end
  end

  // Reservations run up to four bursts ahead of the beats, each waiting for
  // room. The room seen at the edge after a reservation does not show it yet,
  // so that edge reserves nothing.
  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_valid   <= 1'b0;
      reserve_entries <= '0;
    end else begin
      if (reserve_valid) reserved_bursts++;
      reserve_valid <= 1'b0;
      if (feeding && !reserve_valid && burst_next < burst_credits.size() && reserved_bursts < fed_bursts + 4) begin
        if (int'(room) >= burst_credits[burst_next]) begin
          reserve_valid   <= 1'b1;
          reserve_entries <= CREDIT_W'(burst_credits[burst_next]);
          burst_next++;
        end else begin
          wait_cycles++;
        end
      end
      if (int'(room) < least_room) least_room = int'(room);
    end
  end

  // Beats, each once its burst is reserved, with random gaps
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_llr <= '0;
      in_class <= class_beat_t'(0);
      in_error <= 1'b0;
      in_last <= 1'b0;
      in_burst_end <= 1'b0;
      in_credit <= '0;
    end else begin
      if (in_valid && in_ready) begin
        if (fed_beats == 0) first_in_cycle = cycle;
        last_in_cycle = cycle;
        fed_beats++;
        if (beats[beat_next].burst_end) fed_bursts++;
        beat_next++;
      end
      if (!in_valid || in_ready) begin
        if (feeding && beat_next < beats.size() && fed_bursts < reserved_bursts && ($urandom % 100) >= knobs.in_gap) begin
          in_valid <= 1'b1;
          in_llr <= beats[beat_next].llr;
          in_class <= class_beat_t'(beats[beat_next].classes);
          in_error <= beats[beat_next].error;
          in_last <= beats[beat_next].last;
          in_burst_end <= beats[beat_next].burst_end;
          in_credit <= CREDIT_W'(beats[beat_next].credit);
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // Reading the cases
  int fd;

  function automatic bit read_section();
    string label;
    int unsigned count;
    longint unsigned v0;
    longint unsigned v1;
    longint unsigned v2;
    longint unsigned v3;
    longint unsigned v4;
    longint unsigned v5;
    longint unsigned v6;
    longint unsigned v7;
    longint unsigned v8;
    longint unsigned v9;
    longint unsigned v10;
    logic [255:0] area_word;
    logic [LANES_W-1:0] lanes;
    logic [CLASS_BITS-1:0] classes;
    jobs.delete();
    blocks.delete();
    beats.delete();
    area_words.delete();
    llr_words.delete();
    if ($fscanf(fd, "%s", label) != 1) return 1'b0;
    if (label != "section") begin
      $display("FAIL: %s where a section starts", label);
      return 1'b0;
    end
    void'($fscanf(fd, "%d %d %d %d %d %d %d %d %d", v0, v1, v2, v3, v4, v5, v6, v7, v8));
    knobs.lat_min = int'(v0);
    knobs.lat_max = int'(v1);
    knobs.ready = int'(v2);
    knobs.resp_gap = int'(v3);
    knobs.wr_err = int'(v4);
    knobs.out_ready = int'(v5);
    knobs.in_gap = int'(v6);
    knobs.stall = v7 != 0;
    knobs.reset_at = int'(v8);
    forever begin
      void'($fscanf(fd, "%s", label));
      if (label == "end") return 1'b1;
      if (label == "job") begin
        job_t job;
        void'($fscanf(fd, "%h %h %h", v0, v1, v2));
        job.tag = int'(v0);
        job.base = v1;
        job.area_end = v2;
        for (int c = 0; c < CLASSES; c++) void'($fscanf(fd, "%h", job.limit[c]));
        void'($fscanf(fd, "%d", v6));
        job.lost = v6 != 0;
        void'($fscanf(fd, "%s %h %h", label, v0, v1));
        job.bytes = int'(v0);
        count = int'(v1);
        job.first_word = area_words.size();
        for (int i = 0; i < count; i++) begin
          void'($fscanf(fd, "%h", area_word));
          area_words.push_back(area_word);
        end
        jobs.push_back(job);
      end else if (label == "block") begin
        block_t block;
        void'($fscanf(fd, "%h", v0));
        block.tag = int'(v0);
        for (int c = 0; c < CLASSES; c++) void'($fscanf(fd, "%h", block.start[c]));
        for (int c = 0; c < CLASSES; c++) void'($fscanf(fd, "%h", block.next[c]));
        void'($fscanf(fd, "%h %h %h %h", v7, v8, v9, v10));
        block.beats = int'(v7);
        block.llr_words = int'(v8);
        block.llrs = int'(v9);
        block.err = v10 != 0;
        block.first_beat = beats.size();
        block.first_word = llr_words.size();
        for (int i = 0; i < block.beats; i++) begin
          beat_t beat;
          void'($fscanf(fd, "%s %h %h %h %h %h %h", label, lanes, classes, v0, v1, v2, v3));
          beat.llr = lanes;
          beat.classes = classes;
          beat.error = v0 != 0;
          beat.last = v1 != 0;
          beat.burst_end = v2 != 0;
          beat.credit = int'(v3);
          beats.push_back(beat);
        end
        for (int i = 0; i < block.llr_words; i++) begin
          void'($fscanf(fd, "%s %h", label, lanes));
          llr_words.push_back(lanes);
        end
        blocks.push_back(block);
      end else begin
        $display("FAIL: unknown line %s", label);
        return 1'b0;
      end
    end
  endfunction

  // Checks at the end of a section, once every write has its response
  task automatic check_section(int unsigned section);
    int unsigned outside;
    if (llr_block != blocks.size()) fail($sformatf("%0d of %0d code blocks left rate recovery's side", llr_block, blocks.size()));
    if (closed_count != blocks.size()) fail($sformatf("%0d of %0d code blocks closed", closed_count, blocks.size()));
    foreach (jobs[j]) begin
      int unsigned missing;
      int unsigned twice;
      int unsigned wrong;
      missing = 0;
      twice   = 0;
      wrong   = 0;
      query_tag <= TAG_W'(jobs[j].tag);
      repeat (2) @(posedge clk);
      if (query_held != 0) fail($sformatf("tag %0d still holds %0d beats", jobs[j].tag, query_held));
      if (query_lost != jobs[j].lost) fail($sformatf("tag %0d lost flag %0b, %0b expected", jobs[j].tag, query_lost, jobs[j].lost));
      if (query_write_err != tag_write_err[jobs[j].tag])
        fail($sformatf("tag %0d write error flag %0b, %0b seen on the bus", jobs[j].tag, query_write_err, tag_write_err[jobs[j].tag]));
      for (int unsigned i = 0; i < jobs[j].bytes; i++) begin
        longint unsigned addr;
        logic [7:0] expect_byte;
        addr = jobs[j].base + i;
        expect_byte = area_words[jobs[j].first_word+i/32][8*(i%32)+:8];
        if (!written.exists(addr)) missing++;
        else if (written[addr] != 1) twice++;
        else if (written_value[addr] != expect_byte) begin
          wrong++;
          if (wrong <= 4) fail($sformatf("tag %0d byte %0d: %h, %h expected", jobs[j].tag, i, written_value[addr], expect_byte));
        end
      end
      if (missing || twice || wrong)
        fail($sformatf("tag %0d area of %0d bytes: %0d missing, %0d written twice, %0d wrong", jobs[j].tag, jobs[j].bytes, missing, twice, wrong));
    end
    outside = 0;
    foreach (written[addr]) if (job_of(addr) < 0) outside++;
    if (outside) fail($sformatf("%0d bytes written outside the areas", outside));
    if (error_events != write_errors) fail($sformatf("%0d write error events for %0d failed bursts", error_events, write_errors));
    if (knobs.stall && wait_cycles == 0) fail("no reservation waited for room in the stall case");
    $display(
        "section %0d: %0d jobs, %0d blocks, %0d beats in %0d cycles, %0d bursts of %0d beats (%0d longer than one), %0d failed, least room %0d, %0d cycles waited for room",
        section, jobs.size(), blocks.size(), beats.size(), last_in_cycle - first_in_cycle + 1, bursts, burst_beats, long_bursts, write_errors,
        least_room, wait_cycles);

    // Clear the flags of the section's tags and the written bytes for the next one
    written.delete();
    written_value.delete();
    foreach (jobs[j]) begin
      clear_valid <= 1'b1;
      clear_tag   <= TAG_W'(jobs[j].tag);
      @(posedge clk);
    end
    clear_valid <= 1'b0;
  endtask

  // Section setup: counters, knobs and the bursts' reservations
  task automatic start_section();
    latency_min = knobs.lat_min;
    latency_max = knobs.lat_max;
    ready_pct = knobs.ready;
    resp_gap_pct = knobs.resp_gap;
    wr_err_permille = knobs.wr_err;
    llr_block = 0;
    llr_word = 0;
    closed_count = 0;
    reserved_bursts = 0;
    fed_bursts = 0;
    fed_beats = 0;
    wait_cycles = 0;
    least_room = 64;
    bursts = 0;
    burst_beats = 0;
    long_bursts = 0;
    write_errors = 0;
    error_events = 0;
    foreach (tag_write_err[t]) tag_write_err[t] = 1'b0;
    block_next = 0;
    beat_next  = 0;
    burst_next = 0;
    burst_credits.delete();
    foreach (beats[i]) if (beats[i].burst_end) burst_credits.push_back(beats[i].credit);
    feeding = 1'b1;
  endtask

  // Reset in mid-traffic. The section's writes are abandoned, and the next
  // section is read during the reset, so its first block record waits at the
  // port and must be taken in the first cycle after the reset ends.
  task automatic reset_section(int unsigned section, output bit more);
    int unsigned outstanding;
    int unsigned fed;
    repeat (knobs.reset_at) @(posedge clk);
    outstanding = u_writer.u_buf.outstanding;
    fed = fed_beats;
    feeding = 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    aw_seen.delete();
    b_wait.delete();
    written.delete();
    written_value.delete();
    if (fed == 0 || outstanding == 0) fail($sformatf("reset with %0d beats fed and %0d bursts outstanding, not in mid-traffic", fed, outstanding));
    $display("section %0d: reset after %0d cycles with %0d of %0d beats fed and %0d bursts outstanding", section, knobs.reset_at, fed, beats.size(),
             outstanding);
    more = read_section();
    if (more) start_section();
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (!blk_ready || !in_ready || room != 64 || out_valid || uci_valid || uci_wr.aw_valid || uci_wr.w_valid)
      fail($sformatf(
           "first cycle after reset: block ready %0b, beat ready %0b, room %0d, LLR valid %0b, UCI valid %0b, AW %0b, W %0b",
           blk_ready,
           in_ready,
           room,
           out_valid,
           uci_valid,
           uci_wr.aw_valid,
           uci_wr.w_valid
           ));
    if (more && !blk_valid) fail("no block record waiting in the first cycle after reset");
    for (int t = 0; t < JOBS; t++) if (u_writer.held[t] != 0) fail($sformatf("tag %0d holds %0d beats after reset", t, u_writer.held[t]));
  endtask

  initial begin
    string cases;
    int unsigned section;
    bit more;
    clear_valid = 1'b0;
    clear_tag = '0;
    query_tag = '0;
    knobs.out_ready = 100;
    if (!$value$plusargs("cases=%s", cases)) begin
      $display("FAIL: no +cases");
      $finish;
    end
    fd = $fopen({cases, "/uci_out_cases.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open the cases in %s", cases);
      $finish;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    section = 0;
    more = read_section();
    if (more) start_section();
    while (more) begin
      if (knobs.reset_at != 0) begin
        reset_section(section, more);
        section++;
        continue;
      end
      while (beat_next < beats.size() || block_next < blocks.size()) @(posedge clk);
      feeding = 1'b0;
      while (closed_count < blocks.size() || llr_block < blocks.size() || aw_seen.size() != 0 || b_wait.size() != 0 ||
             u_writer.u_buf.outstanding != 0 || room != 64)
      @(posedge clk);
      repeat (20) @(posedge clk);
      check_section(section);
      section++;
      more = read_section();
      if (more) start_section();
    end
    if (section == 0) fail("no section ran");
    if (failures == 0) $display("PASS: %0d sections", section);
    else $display("FAIL: %0d errors", failures);
    $finish;
  end

endmodule
