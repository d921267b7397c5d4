// UCI walker unit test: byte classes of every beat, end cursors and symbol plans against the model
module tb_uci;
  import ly_uci_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned STALL_CYCLES = 20_000;
  localparam int unsigned BLOCKS_MAX = 64;
  localparam int unsigned WALKS_MAX = 128;
  localparam int unsigned RECORD_WORDS = 16;
  localparam int unsigned CLASS_DIGITS_W = 4 * BEAT_BYTES;

  typedef struct {
    int walk;
    int beat;
    logic [CLASS_DIGITS_W-1:0] classes;
    int uci_bytes;
    int ulsch_bytes;
    int cb_end;
    int cb_end_byte;
    int walk_end;
    int grid_end;
  } beat_t;

  logic clk;
  logic rst_n;
  longint cycle;

  // Walker ports
  logic req_valid;
  logic req_ready;
  uci_record_t req_record;
  logic [QBYTES_W-1:0] req_qbytes;
  logic req_first;
  logic [BYTE_W-1:0] req_origin;
  uci_cursor_t req_cursor;
  logic [COUNT_W-1:0] req_ulsch;
  logic req_last;
  logic beat_valid;
  logic beat_ready;
  logic [BEAT_W-1:0] beat_index;
  byte_class_e [BEAT_BYTES-1:0] beat_class;
  logic [UCI_BYTES_W-1:0] beat_uci_bytes;
  logic [ULSCH_BYTES_W-1:0] beat_ulsch_bytes;
  logic beat_cb_end;
  logic [BYTE_W-1:0] beat_cb_end_byte;
  logic beat_walk_end;
  logic beat_grid_end;
  logic cursor_valid;
  uci_cursor_t cursor;

  ly_uci_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_record(req_record),
      .req_qbytes(req_qbytes),
      .req_first(req_first),
      .req_origin(req_origin),
      .req_cursor(req_cursor),
      .req_ulsch(req_ulsch),
      .req_last(req_last),
      .stop(1'b0),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_index(beat_index),
      .beat_class(beat_class),
      .beat_uci_bytes(beat_uci_bytes),
      .beat_ulsch_bytes(beat_ulsch_bytes),
      .beat_cb_end(beat_cb_end),
      .beat_cb_end_byte(beat_cb_end_byte),
      .beat_walk_end(beat_walk_end),
      .beat_grid_end(beat_grid_end),
      .cursor_valid(cursor_valid),
      .cursor(cursor)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Case being run
  string case_dir;
  int case_index;
  int case_q;
  int case_origin;
  int case_blocks;
  int case_walks;
  int case_ready;
  int case_reset_beats;
  int case_pace;
  logic [RECORD_WORDS-1:0][31:0] case_words;
  uci_record_t case_record;
  int block_size[BLOCKS_MAX];
  int walk_block[WALKS_MAX];
  int cursor_next_re[BLOCKS_MAX];
  int cursor_hop[BLOCKS_MAX];
  int cursor_on_uci[BLOCKS_MAX];
  uci_cursor_t saved_cursor[BLOCKS_MAX];
  logic [BLOCKS_MAX-1:0] cursor_saved;
  beat_t expected[$];
  int plan_count[SYMBOLS_MAX][CLASSES][HOPS];
  int plan_step[SYMBOLS_MAX][CLASSES][HOPS];
  logic [SYMBOLS_MAX-1:0] plan_listed;
  logic [SYMBOLS_MAX-1:0] plan_seen;

  // Progress of the run
  int current_walk;
  int current_block;
  logic walk_done;
  logic cursor_seen;
  int beats_seen;
  longint last_progress;
  int total_beats;
  int total_walks;
  int total_plans;
  int total_cursors;
  int total_resets;
  longint walk_start;
  longint full_rate_cycles;
  int full_rate_beats;
  int seen_q[int];
  logic seen_hop_cursor;
  logic seen_uci_cursor;
  logic seen_mixed_cursor;

  task automatic fail(input string reason);
    $display("FAIL: case %0d: %s (cycle %0d)", case_index, reason, cycle);
    $error("FAIL");
    $finish;
  endtask

  // Case file
  task automatic read_case(input string path, output int found);
    int fd;
    int code;
    string tag;
    int a;
    int b;
    int c;
    int d;
    int e;
    int f;
    int g;
    int h;
    int symbol;
    int hop;
    int pairs[2*CLASSES*HOPS];
    logic [CLASS_DIGITS_W-1:0] digits;
    beat_t item;
    found = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    expected.delete();
    plan_listed = '0;
    code = $fscanf(fd, "%s", tag);
    if (code != 1 || tag != "P") fail($sformatf("%s: no parameter line", path));
    code = $fscanf(fd, "%d %d %d %d %d %d %d %d", a, case_q, case_origin, case_blocks, case_walks, case_ready, case_reset_beats, case_pace);
    if (code != 8 || a != case_index) fail($sformatf("%s: bad parameter line", path));
    if (case_blocks > BLOCKS_MAX || case_walks > WALKS_MAX) fail($sformatf("%s: too many blocks or walks", path));
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1) break;
      if (tag == "R") begin
        for (int w = 0; w < RECORD_WORDS; w++) begin
          code = $fscanf(fd, "%h", case_words[w]);
          if (code != 1) fail($sformatf("%s: bad record line", path));
        end
      end else if (tag == "B") begin
        code = $fscanf(fd, "%d %d", a, b);
        if (code != 2 || a >= case_blocks) fail($sformatf("%s: bad block line", path));
        block_size[a] = b;
      end else if (tag == "W") begin
        code = $fscanf(fd, "%d %d", a, b);
        if (code != 2 || a >= case_walks || b >= case_blocks) fail($sformatf("%s: bad walk line", path));
        walk_block[a] = b;
      end else if (tag == "E") begin
        code = $fscanf(fd, "%d %d %h %d %d %d %d %d %d", a, b, digits, c, d, e, f, g, h);
        if (code != 9) fail($sformatf("%s: bad beat line", path));
        item.walk = a;
        item.beat = b;
        item.classes = digits;
        item.uci_bytes = c;
        item.ulsch_bytes = d;
        item.cb_end = e;
        item.cb_end_byte = f;
        item.walk_end = g;
        item.grid_end = h;
        expected.push_back(item);
      end else if (tag == "C") begin
        code = $fscanf(fd, "%d %d %d %d", a, b, c, d);
        if (code != 4 || a >= case_blocks) fail($sformatf("%s: bad cursor line", path));
        cursor_next_re[a] = b;
        cursor_hop[a] = c;
        cursor_on_uci[a] = d;
      end else if (tag == "L") begin
        code = $fscanf(fd, "%d %d", hop, symbol);
        for (int k = 0; k < 2 * CLASSES * HOPS; k++) code += $fscanf(fd, "%d", pairs[k]);
        if (code != 2 + 2 * CLASSES * HOPS || symbol >= SYMBOLS_MAX) fail($sformatf("%s: bad plan line", path));
        for (int k = 0; k < CLASSES; k++) begin
          for (int h = 0; h < HOPS; h++) begin
            plan_count[symbol][k][h] = pairs[2*(HOPS*k+h)];
            plan_step[symbol][k][h]  = pairs[2*(HOPS*k+h)+1];
          end
        end
        plan_listed[symbol] = 1'b1;
      end else begin
        fail($sformatf("%s: unknown tag %s", path, tag));
      end
    end
    $fclose(fd);
    case_record = record_from_words(case_words);
    found = 1;
  endtask

  // REs of the grid ahead of a cursor's next RE
  function automatic int cursor_re(input uci_cursor_t at);
    int res;
    res = 0;
    for (int l = 0; l < SYMBOLS_MAX; l++) begin
      if (l < int'(at.symbol)) res += int'(case_record.data_res[l]);
    end
    return res + int'(at.re);
  endfunction

  // Beats out
  always @(posedge clk) begin
    beat_t item;
    logic [CLASS_DIGITS_W-1:0] digits;
    if (rst_n && beat_valid && beat_ready) begin
      if (expected.size() == 0) fail($sformatf("beat %0d with none expected", beat_index));
      item = expected.pop_front();
      for (int b = 0; b < BEAT_BYTES; b++) digits[4*b+:4] = beat_class[b];
      if (item.walk != current_walk) fail($sformatf("beat %0d of walk %0d expected in walk %0d", beat_index, item.walk, current_walk));
      if (int'(beat_index) != item.beat) fail($sformatf("walk %0d: beat %0d where %0d expected", current_walk, beat_index, item.beat));
      if (digits != item.classes) fail($sformatf("walk %0d beat %0d: classes %032h, expected %032h", current_walk, beat_index, digits, item.classes));
      if (int'(beat_uci_bytes) != item.uci_bytes || int'(beat_ulsch_bytes) != item.ulsch_bytes)
        fail($sformatf(
             "walk %0d beat %0d: %0d UCI and %0d UL-SCH bytes, expected %0d and %0d",
             current_walk,
             beat_index,
             beat_uci_bytes,
             beat_ulsch_bytes,
             item.uci_bytes,
             item.ulsch_bytes
             ));
      if (int'(beat_cb_end) != item.cb_end || (item.cb_end != 0 && int'(beat_cb_end_byte) != item.cb_end_byte))
        fail($sformatf(
             "walk %0d beat %0d: block end %0d at byte %0d, expected %0d at %0d",
             current_walk,
             beat_index,
             beat_cb_end,
             beat_cb_end_byte,
             item.cb_end,
             item.cb_end_byte
             ));
      if (int'(beat_walk_end) != item.walk_end || int'(beat_grid_end) != item.grid_end)
        fail($sformatf(
             "walk %0d beat %0d: walk end %0d grid end %0d, expected %0d and %0d",
             current_walk,
             beat_index,
             beat_walk_end,
             beat_grid_end,
             item.walk_end,
             item.grid_end
             ));
      beats_seen++;
      total_beats++;
      last_progress <= cycle;
      if (beat_walk_end) walk_done = 1'b1;
    end
  end

  // Cursors
  always @(posedge clk) begin
    int next_re;
    if (rst_n && cursor_valid) begin
      if (cursor_seen) fail("two cursors in one walk");
      if (current_block >= case_blocks - 1) fail("cursor from the last block");
      next_re = cursor_re(cursor);
      if (next_re != cursor_next_re[current_block])
        fail($sformatf("block %0d ends before RE %0d, expected %0d", current_block, next_re, cursor_next_re[current_block]));
      if (int'(cursor.beat) * BEAT_BYTES + int'(cursor.offset) != case_origin + next_re * case_q)
        fail($sformatf("block %0d cursor at beat %0d byte %0d", current_block, cursor.beat, cursor.offset));
      if (cursor.re != case_record.data_res[cursor.symbol] && int'(cursor.hop) != cursor_hop[current_block])
        fail($sformatf("block %0d cursor in hop %0d", current_block, cursor.hop));
      if (cursor_saved[current_block] && cursor != saved_cursor[current_block])
        fail($sformatf("block %0d ends at another cursor on reload", current_block));
      if (cursor.hop) seen_hop_cursor = 1'b1;
      if (cursor_on_uci[current_block] != 0) seen_uci_cursor = 1'b1;
      if (cursor.re != '0 && cursor.re != case_record.data_res[cursor.symbol]) seen_mixed_cursor = 1'b1;
      saved_cursor[current_block] = cursor;
      cursor_saved[current_block] = 1'b1;
      cursor_seen = 1'b1;
      total_cursors++;
    end
  end

  // Plans as the planner queues them
  always @(posedge clk) begin
    uci_plan_t entry;
    if (rst_n && u_walk.u_plan.push) begin
      entry = u_walk.u_plan.entry;
      if (!plan_listed[entry.symbol]) fail($sformatf("plan for symbol %0d, which has no data REs", entry.symbol));
      for (int k = 0; k < CLASSES; k++) begin
        for (int h = 0; h < HOPS; h++) begin
          if (int'(entry.classes[k][h].count) != plan_count[entry.symbol][k][h]
              || (plan_count[entry.symbol][k][h] != 0 && int'(entry.classes[k][h].step) != plan_step[entry.symbol][k][h]))
            fail($sformatf(
                 "symbol %0d class %0d hop-%0d count: m %0d d %0d, expected m %0d d %0d",
                 entry.symbol,
                 k,
                 h,
                 entry.classes[k][h].count,
                 entry.classes[k][h].step,
                 plan_count[entry.symbol][k][h],
                 plan_step[entry.symbol][k][h]
                 ));
        end
      end
      plan_seen[entry.symbol] = 1'b1;
      total_plans++;
    end
  end

  // Backpressure
  always @(posedge clk) begin
    beat_ready <= ($urandom_range(99) < case_ready);
  end

  task automatic reset_walker();
    rst_n <= 1'b0;
    req_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // One walk; returns 0 when the reset of the case cut it short
  task automatic run_walk(input int walk, input int reset_beats, output logic cut_short);
    int block;
    int walk_first_beat;
    block = walk_block[walk];
    cut_short = 1'b0;
    walk_first_beat = beats_seen;
    current_walk = walk;
    current_block = block;
    walk_done = 1'b0;
    cursor_seen = 1'b0;
    if (block > 0 && !cursor_saved[block-1]) fail($sformatf("walk %0d needs the cursor of block %0d", walk, block - 1));
    repeat ($urandom_range(3)) @(posedge clk);
    req_valid  <= 1'b1;
    req_record <= case_record;
    req_qbytes <= QBYTES_W'(case_q);
    req_first  <= (block == 0);
    req_origin <= BYTE_W'(case_origin);
    req_cursor <= (block == 0) ? $urandom() : saved_cursor[block-1];
    req_ulsch  <= COUNT_W'(block_size[block]);
    req_last   <= (block == case_blocks - 1);
    @(posedge clk);
    while (!req_ready) @(posedge clk);
    req_valid <= 1'b0;
    walk_start = cycle;
    while (!walk_done) begin
      @(posedge clk);
      if (reset_beats > 0 && beats_seen >= reset_beats) begin
        cut_short = 1'b1;
        return;
      end
    end
    if (block < case_blocks - 1 && !cursor_seen) begin
      repeat (2) @(posedge clk);
      if (!cursor_seen) fail($sformatf("block %0d left no cursor", block));
    end
    if (block == case_blocks - 1 && cursor_seen) fail("the last block left a cursor");
    if (case_ready == 100) begin
      full_rate_cycles += cycle - walk_start;
      full_rate_beats += beats_seen - walk_first_beat;
    end
    while (!req_ready) @(posedge clk);
    total_walks++;
  endtask

  task automatic run_case();
    logic cut_short;
    int reset_beats;
    int found;
    longint case_start;
    reset_beats = case_reset_beats;
    case_start  = cycle;
    forever begin
      cursor_saved = '0;
      plan_seen = '0;
      beats_seen = 0;
      cut_short = 1'b0;
      for (int w = 0; w < case_walks; w++) begin
        run_walk(w, reset_beats, cut_short);
        if (cut_short) break;
      end
      if (!cut_short) break;
      // Reset in mid-walk, then the whole case again
      reset_walker();
      total_resets++;
      reset_beats = 0;
      read_case($sformatf("%s/case_%03d.txt", case_dir, case_index), found);
      if (found == 0) fail("case file gone");
    end
    if (expected.size() != 0) fail($sformatf("%0d beats never came", expected.size()));
    if ((plan_listed & ~plan_seen) != '0) fail($sformatf("symbols %b never planned", plan_listed & ~plan_seen));
    seen_q[case_q] = 1;
    if (case_pace != 0)
      $display(
          "case %0d, NL*Qm %0d, %0d blocks without backpressure: %0d beats in %0d cycles, %0.3f beats a cycle",
          case_index,
          case_q,
          case_blocks,
          beats_seen,
          cycle - case_start,
          real'(beats_seen) / real'(cycle - case_start)
      );
  endtask

  // Sequence, watchdog and summary
  initial begin
    int found;
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = ".";
    rst_n = 1'b0;
    cycle = 0;
    req_valid = 1'b0;
    req_record = '0;
    req_qbytes = '0;
    req_first = 1'b0;
    req_origin = '0;
    req_cursor = '0;
    req_ulsch = '0;
    req_last = 1'b0;
    case_ready = 100;
    current_walk = 0;
    current_block = 0;
    total_beats = 0;
    total_walks = 0;
    total_plans = 0;
    total_cursors = 0;
    total_resets = 0;
    full_rate_cycles = 0;
    full_rate_beats = 0;
    seen_hop_cursor = 1'b0;
    seen_uci_cursor = 1'b0;
    seen_mixed_cursor = 1'b0;
    last_progress = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case_index = 0;
    forever begin
      read_case($sformatf("%s/case_%03d.txt", case_dir, case_index), found);
      if (found == 0) break;
      run_case();
      case_index++;
    end
    if (case_index == 0) fail("no cases found");
    foreach (seen_q[q]) $display("Q %0d run", q);
    if (!seen_hop_cursor) fail("no cursor in the second hop");
    if (!seen_mixed_cursor) fail("no cursor inside a symbol");
    if (!seen_uci_cursor) fail("no cursor ahead of a UCI RE");
    if (total_resets == 0) fail("no reset in mid-walk");
    // Walks without backpressure, from the request to the last beat, with
    // the planner's first symbol and the pipeline's fill in every walk
    $display("walks without backpressure: %0d beats in %0d cycles, %0.3f beats a cycle", full_rate_beats, full_rate_cycles,
             real'(full_rate_beats) / real'(full_rate_cycles));
    $display("%0d walks, %0d beats, %0d cursors, %0d plans checked, %0d resets in mid-walk", total_walks, total_beats, total_cursors, total_plans,
             total_resets);
    $display("PASS: %0d UCI walker cases", case_index);
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) fail("watchdog: the run did not finish");
    if (rst_n && cycle - last_progress > longint'(STALL_CYCLES)) fail("watchdog: no beat for too long");
  end

endmodule
