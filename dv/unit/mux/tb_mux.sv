// Result arbiter testbench: slices that stream code blocks as the unloader does, and a random sink
module tb_mux;
  import ly_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned BLOCKS = 800;
  localparam int unsigned BEATS_MAX = 7;
  // Beats that the unloader's payload FIFO can still hold once its status and partial CRC show
  localparam int unsigned HD_FIFO_DEPTH = 4;
  localparam int unsigned PHASE_CYCLES = 700;
  localparam int unsigned BYTE_W = $clog2(BEAT_BYTES + 1);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [C_W-1:0] cb;
    logic loaded;
    cb_result_t result;
  } res_item_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [C_W-1:0] cb;
    logic [BEAT_BYTES-1:0][7:0] data;
    logic [BYTE_W-1:0] bytes;
    logic last;
  } hd_item_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [C_W-1:0] cb;
    logic [C_W-1:0] c;
    logic [K_W-1:0] payload_bits;
    logic tbcrc24;
    logic [23:0] crc;
  } pcrc_item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Slice side
  logic res_valid[ENGINES];
  logic res_ready[ENGINES];
  res_item_t res_item[ENGINES];
  logic [TAG_W-1:0] res_tag[ENGINES];
  logic [UE_W-1:0] res_ue[ENGINES];
  logic [C_W-1:0] res_cb[ENGINES];
  logic res_loaded[ENGINES];
  cb_result_t res_result[ENGINES];
  logic hd_valid[ENGINES];
  logic hd_ready[ENGINES];
  hd_item_t hd_item[ENGINES];
  logic [TAG_W-1:0] hd_tag[ENGINES];
  logic [UE_W-1:0] hd_ue[ENGINES];
  logic [C_W-1:0] hd_cb[ENGINES];
  logic [BEAT_BYTES-1:0][7:0] hd_data[ENGINES];
  logic [BYTE_W-1:0] hd_bytes[ENGINES];
  logic hd_last[ENGINES];
  logic pcrc_valid[ENGINES];
  logic pcrc_ready[ENGINES];
  pcrc_item_t pcrc_item[ENGINES];
  logic [TAG_W-1:0] pcrc_tag[ENGINES];
  logic [C_W-1:0] pcrc_cb[ENGINES];
  logic [C_W-1:0] pcrc_c[ENGINES];
  logic [K_W-1:0] pcrc_payload_bits[ENGINES];
  logic pcrc_tbcrc24[ENGINES];
  logic [23:0] pcrc_crc[ENGINES];

  always_comb begin
    for (int s = 0; s < ENGINES; s++) begin
      res_tag[s] = res_item[s].tag;
      res_ue[s] = res_item[s].ue;
      res_cb[s] = res_item[s].cb;
      res_loaded[s] = res_item[s].loaded;
      res_result[s] = res_item[s].result;
      hd_tag[s] = hd_item[s].tag;
      hd_ue[s] = hd_item[s].ue;
      hd_cb[s] = hd_item[s].cb;
      hd_data[s] = hd_item[s].data;
      hd_bytes[s] = hd_item[s].bytes;
      hd_last[s] = hd_item[s].last;
      pcrc_tag[s] = pcrc_item[s].tag;
      pcrc_cb[s] = pcrc_item[s].cb;
      pcrc_c[s] = pcrc_item[s].c;
      pcrc_payload_bits[s] = pcrc_item[s].payload_bits;
      pcrc_tbcrc24[s] = pcrc_item[s].tbcrc24;
      pcrc_crc[s] = pcrc_item[s].crc;
    end
  end

  ly_result_if result_bus ();
  ly_hd_if hd_bus ();
  ly_pcrc_if pcrc_bus ();

  ly_result_mux dut (
      .clk(clk),
      .rst_n(rst_n),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_tag(res_tag),
      .res_ue(res_ue),
      .res_cb(res_cb),
      .res_loaded(res_loaded),
      .res_result(res_result),
      .hd_valid(hd_valid),
      .hd_ready(hd_ready),
      .hd_tag(hd_tag),
      .hd_ue(hd_ue),
      .hd_cb(hd_cb),
      .hd_data(hd_data),
      .hd_bytes(hd_bytes),
      .hd_last(hd_last),
      .pcrc_valid(pcrc_valid),
      .pcrc_ready(pcrc_ready),
      .pcrc_tag(pcrc_tag),
      .pcrc_cb(pcrc_cb),
      .pcrc_c(pcrc_c),
      .pcrc_payload_bits(pcrc_payload_bits),
      .pcrc_tbcrc24(pcrc_tbcrc24),
      .pcrc_crc(pcrc_crc),
      .result(result_bus.src),
      .hd(hd_bus.src),
      .pcrc(pcrc_bus.src)
  );

  // Cycle count, watchdog and errors
  longint cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // Reference queues, one per slice and stream, filled as each block is made
  res_item_t res_expect[ENGINES][$];
  hd_item_t hd_expect[ENGINES][$];
  pcrc_item_t pcrc_expect[ENGINES][$];

  // Block being sent by each slice
  hd_item_t hd_todo[ENGINES][$];
  res_item_t res_next[ENGINES];
  pcrc_item_t pcrc_next[ENGINES];
  bit res_sent[ENGINES];
  bit pcrc_sent[ENGINES];
  bit block_open[ENGINES];
  int gap[ENGINES];
  int blocks_made[ENGINES];
  int serial = 0;

  // Offer rates of the slices and ready rates of the sink, in percent, changed every phase
  int offer_rate[ENGINES];
  int hd_rate;
  int res_rate;
  int pcrc_rate;
  int gap_max;
  bit sink_stall = 1'b0;

  function automatic int pick_rate();
    int roll;
    roll = $urandom_range(0, 9);
    if (roll < 3) return 100;
    if (roll < 6) return 70;
    if (roll < 8) return 30;
    return 5;
  endfunction

  task automatic new_phase();
    for (int s = 0; s < ENGINES; s++) offer_rate[s] = pick_rate();
    hd_rate = pick_rate();
    res_rate = pick_rate();
    pcrc_rate = pick_rate();
    gap_max = ($urandom_range(0, 2) == 0) ? 20 : 2;
  endtask

  function automatic logic [127:0] random_bits(input int width);
    logic [127:0] value;
    value = {$urandom, $urandom, $urandom, $urandom};
    return value & ((128'd1 << width) - 1);
  endfunction

  // A block with a unique tag and CB, so that its items can be told apart from every other block's
  task automatic make_block(input int s);
    int beats;
    int bytes_left;
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [C_W-1:0] cb;
    tag = TAG_W'(serial % JOBS);
    cb = C_W'(serial / JOBS);
    ue = UE_W'($urandom);
    serial++;
    beats = ($urandom_range(0, 3) == 0) ? 1 : $urandom_range(1, BEATS_MAX);
    bytes_left = (beats - 1) * BEAT_BYTES + $urandom_range(1, BEAT_BYTES);
    for (int b = 0; b < beats; b++) begin
      hd_item_t beat;
      beat.tag = tag;
      beat.ue = ue;
      beat.cb = cb;
      for (int i = 0; i < BEAT_BYTES; i++) beat.data[i] = 8'($urandom);
      beat.bytes = BYTE_W'((bytes_left > BEAT_BYTES) ? BEAT_BYTES : bytes_left);
      beat.last = b == beats - 1;
      bytes_left -= BEAT_BYTES;
      hd_todo[s].push_back(beat);
      hd_expect[s].push_back(beat);
    end
    res_next[s] = $bits(res_item_t)'(random_bits($bits(res_item_t)));
    res_next[s].tag = tag;
    res_next[s].ue = ue;
    res_next[s].cb = cb;
    res_next[s].loaded = 1'b1;
    res_expect[s].push_back(res_next[s]);
    pcrc_next[s] = $bits(pcrc_item_t)'(random_bits($bits(pcrc_item_t)));
    pcrc_next[s].tag = tag;
    pcrc_next[s].cb = cb;
    pcrc_expect[s].push_back(pcrc_next[s]);
    res_sent[s] = 1'b0;
    pcrc_sent[s] = 1'b0;
    block_open[s] = 1'b1;
    blocks_made[s]++;
  endtask

  // Handshakes as they were in the cycle that just ended
  bit res_taken[ENGINES];
  bit hd_taken[ENGINES];
  bit pcrc_taken[ENGINES];

  always @(posedge clk) begin
    for (int s = 0; s < ENGINES; s++) begin
      res_taken[s] = res_valid[s] && res_ready[s];
      hd_taken[s] = hd_valid[s] && hd_ready[s];
      pcrc_taken[s] = pcrc_valid[s] && pcrc_ready[s];
    end
  end

  // One slice's unloader. The status and the partial CRC show only once the
  // remaining beats fit in the payload FIFO, and the next block starts after
  // all three streams of the last one have gone. An offered item stays until taken.
  task automatic slice_step(input int s);
    if (hd_taken[s]) begin
      hd_valid[s] = 1'b0;
      void'(hd_todo[s].pop_front());
    end
    if (res_taken[s]) begin
      res_valid[s] = 1'b0;
      res_sent[s]  = 1'b1;
    end
    if (pcrc_taken[s]) begin
      pcrc_valid[s] = 1'b0;
      pcrc_sent[s]  = 1'b1;
    end
    if (block_open[s] && hd_todo[s].size() == 0 && res_sent[s] && pcrc_sent[s]) begin
      block_open[s] = 1'b0;
      gap[s] = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, gap_max);
    end
    if (!block_open[s] && blocks_made[s] < BLOCKS) begin
      if (gap[s] > 0) gap[s]--;
      else make_block(s);
    end
    if (!block_open[s]) return;
    if (!hd_valid[s] && hd_todo[s].size() != 0 && $urandom_range(1, 100) <= offer_rate[s]) begin
      hd_valid[s] = 1'b1;
      hd_item[s]  = hd_todo[s][0];
    end
    if (hd_todo[s].size() <= HD_FIFO_DEPTH) begin
      if (!res_valid[s] && !res_sent[s] && $urandom_range(1, 100) <= offer_rate[s]) begin
        res_valid[s] = 1'b1;
        res_item[s]  = res_next[s];
      end
      if (!pcrc_valid[s] && !pcrc_sent[s] && $urandom_range(1, 100) <= offer_rate[s]) begin
        pcrc_valid[s] = 1'b1;
        pcrc_item[s]  = pcrc_next[s];
      end
    end
  endtask

  // Sink, with stretches of full stall that let every slice fill up behind it
  task automatic sink_step();
    if (cycle % PHASE_CYCLES == 0) begin
      new_phase();
      sink_stall = $urandom_range(0, 3) == 0;
    end
    if (sink_stall && cycle % PHASE_CYCLES == PHASE_CYCLES / 4) sink_stall = 1'b0;
    hd_bus.ready = !sink_stall && $urandom_range(1, 100) <= hd_rate;
    result_bus.ready = !sink_stall && $urandom_range(1, 100) <= res_rate;
    pcrc_bus.ready = !sink_stall && $urandom_range(1, 100) <= pcrc_rate;
  endtask

  // Output monitor: each item is the next one of the slice whose block holds the output
  bit block_active = 1'b0;
  int block_slice;
  logic [TAG_W-1:0] block_tag;
  logic [C_W-1:0] block_cb;
  bit block_hd_done;
  bit block_res_done;
  bit block_pcrc_done;
  int passed_over[ENGINES];
  int blocks_seen[ENGINES];
  int handovers_both_waiting = 0;
  int blocks_after_wait = 0;
  int previous_slice = -1;
  bit output_held = 1'b0;

  function automatic int owner_of(input logic [TAG_W-1:0] tag, input logic [C_W-1:0] cb, input int stream);
    for (int s = 0; s < ENGINES; s++) begin
      unique case (stream)
        0: if (hd_expect[s].size() != 0 && hd_expect[s][0].tag == tag && hd_expect[s][0].cb == cb) return s;
        1: if (res_expect[s].size() != 0 && res_expect[s][0].tag == tag && res_expect[s][0].cb == cb) return s;
        default: if (pcrc_expect[s].size() != 0 && pcrc_expect[s][0].tag == tag && pcrc_expect[s][0].cb == cb) return s;
      endcase
    end
    return -1;
  endfunction

  function automatic bit slice_shows(input int s);
    return res_valid[s] || hd_valid[s] || pcrc_valid[s];
  endfunction

  // The first item of a block names its slice; later items must belong to it
  function automatic bit take_item(input logic [TAG_W-1:0] tag, input logic [C_W-1:0] cb, input int stream, output int s);
    if (!block_active) begin
      s = owner_of(tag, cb, stream);
      if (s < 0) begin
        check(1'b0, $sformatf("item of tag %0d CB %0d is no slice's next block", tag, cb));
        return 1'b0;
      end
      if (ENGINES > 1 && previous_slice >= 0 && s == previous_slice) begin
        for (int t = 0; t < ENGINES; t++) begin
          if (t != s) check(passed_over[t] == 0, $sformatf("slice %0d passed over again while it waited", t));
        end
      end
      if (passed_over[s] != 0) begin
        blocks_after_wait++;
        for (int t = 0; t < ENGINES; t++) if (t != s && slice_shows(t)) handovers_both_waiting++;
      end
      passed_over[s] = 0;
      block_active = 1'b1;
      block_slice = s;
      block_tag = tag;
      block_cb = cb;
      block_hd_done = 1'b0;
      block_res_done = 1'b0;
      block_pcrc_done = 1'b0;
      return 1'b1;
    end
    s = block_slice;
    check(tag == block_tag && cb == block_cb, $sformatf("item of tag %0d CB %0d inside the block of tag %0d CB %0d from slice %0d", tag, cb,
                                                        block_tag, block_cb, block_slice));
    return tag == block_tag && cb == block_cb;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int s;
      bit any_shown;
      bit any_out;
      any_shown = 1'b0;
      for (int t = 0; t < ENGINES; t++) any_shown |= slice_shows(t);
      any_out = hd_bus.valid || result_bus.valid || pcrc_bus.valid;

      // No cycle is lost at a block boundary
      if (!block_active && !output_held && any_shown) check(any_out, "a slice shows an item and the idle output shows none");

      if (hd_bus.valid && hd_bus.ready) begin
        hd_item_t seen;
        seen = '{hd_bus.tag, hd_bus.ue, hd_bus.cb, hd_bus.data, hd_bus.bytes, hd_bus.last};
        if (take_item(hd_bus.tag, hd_bus.cb, 0, s)) begin
          check(!block_hd_done, "data beat after the block's last beat");
          if (hd_expect[s].size() == 0) check(1'b0, "data beat with none expected");
          else check(seen == hd_expect[s].pop_front(), $sformatf("data beat of slice %0d differs", s));
          if (hd_bus.last) block_hd_done = 1'b1;
        end
      end
      if (result_bus.valid && result_bus.ready) begin
        res_item_t seen;
        seen = '{result_bus.tag, result_bus.ue, result_bus.cb, result_bus.loaded, result_bus.result};
        if (take_item(result_bus.tag, result_bus.cb, 1, s)) begin
          check(!block_res_done, "second status in one block");
          if (res_expect[s].size() == 0) check(1'b0, "status with none expected");
          else check(seen == res_expect[s].pop_front(), $sformatf("status of slice %0d differs", s));
          block_res_done = 1'b1;
        end
      end
      if (pcrc_bus.valid && pcrc_bus.ready) begin
        pcrc_item_t seen;
        seen = '{pcrc_bus.tag, pcrc_bus.cb, pcrc_bus.c, pcrc_bus.payload_bits, pcrc_bus.tbcrc24, pcrc_bus.crc};
        if (take_item(pcrc_bus.tag, pcrc_bus.cb, 2, s)) begin
          check(!block_pcrc_done, "second partial CRC in one block");
          if (pcrc_expect[s].size() == 0) check(1'b0, "partial CRC with none expected");
          else check(seen == pcrc_expect[s].pop_front(), $sformatf("partial CRC of slice %0d differs", s));
          block_pcrc_done = 1'b1;
        end
      end

      // Block end, and the slices that waited through it
      if (block_active && block_hd_done && block_res_done && block_pcrc_done) begin
        for (int t = 0; t < ENGINES; t++) begin
          if (t != block_slice && slice_shows(t)) passed_over[t]++;
          check(passed_over[t] <= 1, $sformatf("slice %0d waited through %0d blocks", t, passed_over[t]));
        end
        blocks_seen[block_slice]++;
        previous_slice = block_slice;
        block_active = 1'b0;
      end

      output_held = (hd_bus.valid && !hd_bus.ready) || (result_bus.valid && !result_bus.ready) || (pcrc_bus.valid && !pcrc_bus.ready);
    end
  end

  // Drive at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      sink_step();
      for (int s = 0; s < ENGINES; s++) slice_step(s);
    end
  end

  initial begin
    int seed;
    int done;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int s = 0; s < ENGINES; s++) begin
      res_valid[s] = 1'b0;
      hd_valid[s] = 1'b0;
      pcrc_valid[s] = 1'b0;
      res_item[s] = '0;
      hd_item[s] = '0;
      pcrc_item[s] = '0;
      block_open[s] = 1'b0;
      gap[s] = 0;
      blocks_made[s] = 0;
      blocks_seen[s] = 0;
      passed_over[s] = 0;
    end
    result_bus.ready = 1'b0;
    hd_bus.ready = 1'b0;
    pcrc_bus.ready = 1'b0;
    new_phase();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    do begin
      @(negedge clk);
      done = 0;
      for (int s = 0; s < ENGINES; s++) done += blocks_seen[s];
    end while (done < ENGINES * BLOCKS);
    repeat (20) @(negedge clk);

    for (int s = 0; s < ENGINES; s++) begin
      check(hd_expect[s].size() == 0 && res_expect[s].size() == 0 && pcrc_expect[s].size() == 0, $sformatf("slice %0d has items left", s));
      check(!hd_valid[s] && !res_valid[s] && !pcrc_valid[s], $sformatf("slice %0d still offers an item", s));
      check(blocks_seen[s] == BLOCKS, $sformatf("slice %0d: %0d of %0d blocks came out", s, blocks_seen[s], BLOCKS));
    end
    check(!hd_bus.valid && !result_bus.valid && !pcrc_bus.valid, "output shows an item after the last block");
    if (ENGINES > 1) check(handovers_both_waiting != 0, "no block started after a wait while another slice waited");

    if (errors != 0) begin
      $display("FAIL: %0d of %0d checks failed", errors, checks);
      $fatal(1, "result arbiter test failed");
    end
    $display("PASS: %0d slices, %0d blocks, %0d checks, %0d blocks after a wait, %0d of them with another slice waiting, %0d cycles", ENGINES,
             ENGINES * BLOCKS, checks, blocks_after_wait, handovers_both_waiting, cycle);
    $finish;
  end

endmodule
