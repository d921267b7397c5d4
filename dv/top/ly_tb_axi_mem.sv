// Behavioral AXI4 memory for the top-level testbench
`timescale 1ns / 1ps

module ly_tb_axi_mem (
    input logic clk,
    input logic rst_n,

    input  logic         awvalid,
    output logic         awready,
    input  logic [  3:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         wvalid,
    output logic         wready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  3:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    output logic         rvalid,
    input  logic         rready,
    output logic [  3:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);

  localparam int IDS = 16;
  localparam int WBUF_BEATS = 64;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int ANY_ID = -1;

  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int          beats;
    int          beat;
    longint      due;
    longint      accepted;
    logic [31:0] resp;
  } burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } beat_t;

  typedef struct {
    longint       line;
    logic [255:0] data;
    logic [31:0]  strb;
    logic [3:0]   id;
    longint       cycle;
    bit           error;
  } write_rec_t;

  // Injected response on bursts that touch [lo, hi); with beat_only set, a read
  // burst carries it only on the beats whose line lies in the range
  typedef struct {
    longint     lo;
    longint     hi;
    int         count;
    logic [1:0] resp;
    int         id;
    bit         beat_only;
  } err_range_t;

  // Storage, one entry per 32-byte line
  logic       [255:0] line_data        [longint];
  logic       [ 31:0] line_valid       [longint];
  logic       [ 31:0] line_written     [longint];

  write_rec_t         write_log        [  $];
  longint             done_addr        [  $];
  int                 done_id          [  $];

  // Settings
  int                 lat_min = 0;
  int                 lat_max = 200;
  int                 id_lat_min       [IDS];
  int                 id_lat_max       [IDS];
  int                 ar_stall = 20;
  int                 aw_stall = 20;
  int                 w_stall = 20;
  int                 r_gap = 10;
  int                 b_gap = 10;
  int                 r_interleave = 1;
  bit                 verbose = 0;
  err_range_t         read_errors      [  $];
  err_range_t         write_errors     [  $];

  // State
  longint             cycle;
  longint             latency_seen;
  burst_t             rd_queue         [IDS]     [$];
  burst_t             wr_queue         [  $];
  beat_t              wbuf             [  $];
  burst_t             b_queue          [IDS]     [$];
  int                 r_current;
  int                 b_current;

  initial begin
    for (int i = 0; i < IDS; i++) begin
      id_lat_min[i] = -1;
      id_lat_max[i] = -1;
    end
    void'($value$plusargs("latency=%d", lat_max));
    void'($value$plusargs("latency_min=%d", lat_min));
    void'($value$plusargs("ar_stall=%d", ar_stall));
    void'($value$plusargs("aw_stall=%d", aw_stall));
    void'($value$plusargs("w_stall=%d", w_stall));
    void'($value$plusargs("r_gap=%d", r_gap));
    void'($value$plusargs("b_gap=%d", b_gap));
    void'($value$plusargs("r_interleave=%d", r_interleave));
    verbose = $test$plusargs("verbose");
  end

  // Control from the testbench

  function automatic void set_latency(int min_cycles, int max_cycles);
    lat_min = min_cycles;
    lat_max = max_cycles;
  endfunction

  function automatic void set_id_latency(int id, int min_cycles, int max_cycles);
    id_lat_min[id] = min_cycles;
    id_lat_max[id] = max_cycles;
  endfunction

  function automatic void set_stalls(int ar, int r, int aw, int w, int b);
    ar_stall = ar;
    r_gap = r;
    aw_stall = aw;
    w_stall = w;
    b_gap = b;
  endfunction

  function automatic void add_error(bit is_write, longint lo, longint hi, int count, logic [1:0] resp = RESP_SLVERR, int id = ANY_ID,
                                    bit beat_only = 0);
    err_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.count = count;
    range.resp = resp;
    range.id = id;
    range.beat_only = beat_only;
    if (is_write) write_errors.push_back(range);
    else read_errors.push_back(range);
  endfunction

  function automatic void clear_errors();
    read_errors.delete();
    write_errors.delete();
  endfunction

  function automatic void poke_line(longint line, logic [31:0] mask, logic [255:0] data);
    logic [255:0] old;
    logic [ 31:0] valid;
    old   = line_data.exists(line) ? line_data[line] : '0;
    valid = line_valid.exists(line) ? line_valid[line] : '0;
    for (int b = 0; b < 32; b++) if (mask[b]) old[8*b+:8] = data[8*b+:8];
    line_data[line]  = old;
    line_valid[line] = valid | mask;
  endfunction

  function automatic void poke_word(longint addr, logic [31:0] value);
    logic [255:0] data;
    logic [ 31:0] mask;
    data = '0;
    data[8*(addr%32)+:32] = value;
    mask = 32'hF << (addr % 32);
    poke_line(addr / 32, mask, data);
  endfunction

  // Unwritten bytes read as a pattern of their address, so that a stray read
  // shows up as garbage rather than as a plausible zero.
  function automatic logic [7:0] peek_byte(longint addr);
    longint line;
    int     b;
    line = addr / 32;
    b    = int'(addr % 32);
    if (line_valid.exists(line) && line_valid[line][b]) return line_data[line][8*b+:8];
    return 8'hA5 ^ addr[7:0];
  endfunction

  function automatic logic [255:0] peek_line(longint line);
    logic [255:0] data;
    for (int b = 0; b < 32; b++) data[8*b+:8] = peek_byte(line * 32 + b);
    return data;
  endfunction

  function automatic logic [31:0] peek_word(longint addr);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = peek_byte(addr + b);
    return value;
  endfunction

  function automatic bit byte_written(longint addr);
    longint line;
    line = addr / 32;
    return line_written.exists(line) && line_written[line][addr%32];
  endfunction

  // Response of each beat of a burst, two bits a beat. The first range that
  // the burst touches decides; a range with a count answers that many bursts
  // and then goes away.
  function automatic logic [31:0] burst_response(bit is_write, logic [3:0] id, longint first_line, int beats);
    err_range_t        ranges[$];
    logic       [31:0] resp;
    longint            lo;
    longint            hi;
    lo = first_line * 32;
    hi = (first_line + beats) * 32;
    ranges = is_write ? write_errors : read_errors;
    resp = '0;
    for (int i = 0; i < ranges.size(); i++) begin
      if (ranges[i].id != ANY_ID && ranges[i].id != int'(id)) continue;
      if (!(lo < ranges[i].hi && ranges[i].lo < hi)) continue;
      for (int b = 0; b < beats; b++) begin
        longint line_lo;
        line_lo = (first_line + b) * 32;
        if (!ranges[i].beat_only || is_write || (line_lo < ranges[i].hi && ranges[i].lo < line_lo + 32)) resp[2*b+:2] = ranges[i].resp;
      end
      if (verbose) $display("%0d: injected response %0d on %s burst id %0d at %010h", cycle, ranges[i].resp, is_write ? "write" : "read", id, lo);
      if (ranges[i].count > 0) begin
        ranges[i].count--;
        if (ranges[i].count == 0) ranges.delete(i);
      end
      break;
    end
    if (is_write) write_errors = ranges;
    else read_errors = ranges;
    return resp;
  endfunction

  function automatic int draw_latency(int id);
    int low;
    int high;
    low  = id_lat_min[id] >= 0 ? id_lat_min[id] : lat_min;
    high = id_lat_max[id] >= 0 ? id_lat_max[id] : lat_max;
    if (high < low) high = low;
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // Everything in flight is dropped at reset; the contents stay
  task automatic drop_all();
    for (int i = 0; i < IDS; i++) begin
      rd_queue[i].delete();
      b_queue[i].delete();
    end
    wr_queue.delete();
    wbuf.delete();
    r_current = -1;
    b_current = -1;
    awready <= 1'b0;
    wready  <= 1'b0;
    arready <= 1'b0;
    rvalid  <= 1'b0;
    bvalid  <= 1'b0;
    rlast   <= 1'b0;
    rid     <= '0;
    bid     <= '0;
    rresp   <= '0;
    bresp   <= '0;
    rdata   <= '0;
  endtask

  // A read beat and a write response that belong to no burst, which the
  // testbench presents in the last cycle of a reset; an ID below zero leaves
  // that channel out. The next clock edge in reset drops them.
  task automatic present_stray(int read_id, int write_id);
    if (read_id >= 0) begin
      rvalid <= 1'b1;
      rid    <= 4'(read_id);
      rdata  <= {8{$urandom()}};
      rresp  <= 2'b00;
      rlast  <= 1'b1;
    end
    if (write_id >= 0) begin
      bvalid <= 1'b1;
      bid    <= 4'(write_id);
      bresp  <= 2'b00;
    end
  endtask

  task automatic commit_write(burst_t burst);
    longint           first;
    logic       [1:0] resp;
    bit               error;
    write_rec_t       rec;
    beat_t            beat;
    first = burst.addr / 32;
    resp  = burst_response(1, burst.id, first, burst.beats) [1:0];
    // EXOKAY stores like OKAY
    error = resp[1];
    for (int i = 0; i < burst.beats; i++) begin
      beat = wbuf.pop_front();
      rec.line = first + i;
      rec.data = beat.data;
      rec.strb = beat.strb;
      rec.id = burst.id;
      rec.cycle = cycle;
      rec.error = error;
      write_log.push_back(rec);
      if (!error) begin
        poke_line(rec.line, beat.strb, beat.data);
        if (!line_written.exists(rec.line)) line_written[rec.line] = '0;
        line_written[rec.line] |= beat.strb;
      end
    end
    burst.resp     = 32'(resp);
    burst.accepted = cycle;
    burst.due      = cycle + draw_latency(int'(burst.id));
    b_queue[burst.id].push_back(burst);
  endtask

  // A head whose beat count disagrees with its W burst is left to the
  // checker, which reports it; here we take AWLEN as the truth.
  function automatic bit head_has_data();
    int n;
    if (wr_queue.size() == 0) return 0;
    n = wr_queue[0].beats;
    if (wbuf.size() < n) return 0;
    return 1;
  endfunction

  function automatic int pick_ready(bit is_write);
    int candidates[$];
    for (int i = 0; i < IDS; i++) begin
      if (is_write) begin
        if (b_queue[i].size() > 0 && b_queue[i][0].due <= cycle) candidates.push_back(i);
      end else begin
        if (rd_queue[i].size() > 0 && rd_queue[i][0].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  task automatic drive_r(int id);
    burst_t burst;
    longint line;
    burst = rd_queue[id][0];
    line  = burst.addr / 32 + burst.beat;
    rvalid <= 1'b1;
    rid    <= 4'(id);
    rdata  <= peek_line(line);
    rresp  <= burst.resp[2*burst.beat+:2];
    rlast  <= (burst.beat == burst.beats - 1);
  endtask

  always @(posedge clk) begin
    burst_t burst;
    beat_t  beat;
    bit     r_busy;
    bit     b_busy;
    int     id;

    cycle <= cycle + 1;
    if (!rst_n) begin
      drop_all();
    end else begin

      // Read address
      if (arvalid && arready) begin
        if (verbose) $display("%0d: AR id %0d addr %010h len %0d", cycle, arid, araddr, arlen);
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.beat = 0;
        burst.due = cycle + draw_latency(int'(arid));
        burst.accepted = cycle;
        if (rd_queue[arid].size() > 0 && rd_queue[arid][$].due > burst.due) burst.due = rd_queue[arid][$].due;
        burst.resp = burst_response(0, arid, araddr / 32, burst.beats);
        rd_queue[arid].push_back(burst);
      end
      arready <= !chance(ar_stall);

      // Read data
      r_busy = 0;
      if (rvalid && rready) begin
        if (rd_queue[rid][0].beat == 0 && cycle - rd_queue[rid][0].accepted > latency_seen) latency_seen = cycle - rd_queue[rid][0].accepted;
        rd_queue[rid][0].beat++;
        if (rd_queue[rid][0].beat == rd_queue[rid][0].beats) begin
          void'(rd_queue[rid].pop_front());
          r_current = -1;
        end
      end else if (rvalid) begin
        r_busy = 1;
      end
      if (!r_busy) begin
        rvalid <= 1'b0;
        if (!chance(r_gap)) begin
          if (r_current >= 0 && !(r_interleave != 0 && chance(30))) id = r_current;
          else id = pick_ready(0);
          if (id >= 0 && rd_queue[id].size() > 0 && rd_queue[id][0].due <= cycle) begin
            r_current = id;
            drive_r(id);
          end
        end
      end

      // Write address and data
      if (awvalid && awready) begin
        if (verbose) $display("%0d: AW id %0d addr %010h len %0d", cycle, awid, awaddr, awlen);
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.beat = 0;
        burst.due = 0;
        burst.accepted = cycle;
        burst.resp = '0;
        wr_queue.push_back(burst);
      end
      if (wvalid && wready) begin
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        wbuf.push_back(beat);
      end
      while (head_has_data()) commit_write(wr_queue.pop_front());
      awready <= !chance(aw_stall);
      wready  <= (wbuf.size() < WBUF_BEATS - 1) && !chance(w_stall);

      // Write response
      b_busy = 0;
      if (bvalid && bready) begin
        burst = b_queue[bid].pop_front();
        if (verbose) $display("%0d: B id %0d addr %010h resp %0d", cycle, bid, burst.addr, bresp);
        if (cycle - burst.accepted > latency_seen) latency_seen = cycle - burst.accepted;
        done_addr.push_back(longint'(burst.addr));
        done_id.push_back(int'(burst.id));
      end else if (bvalid) begin
        b_busy = 1;
      end
      if (!b_busy) begin
        bvalid <= 1'b0;
        if (!chance(b_gap)) begin
          id = pick_ready(1);
          if (id >= 0) begin
            bvalid <= 1'b1;
            bid    <= 4'(id);
            bresp  <= b_queue[id][0].resp[1:0];
          end
        end
      end
    end
  end

  initial begin
    cycle = 0;
    latency_seen = 0;
    r_current = -1;
    b_current = -1;
  end

endmodule
