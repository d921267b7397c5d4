// Decoding core reset in mid-traffic, against the model's results
module tb_core_mut;
  import ly_pkg::*;
  import ly_ldpc_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int ERRORS_MAX = 20;
  localparam int ROUNDS = 6;

  typedef struct {
    int id;
    bit bg2;
    int zc;
    int fold;
    int layers;
    int cap;
    int kp;
    int filler;
    int c;
    bit crc24b;
    bit tbcrc24;
    int words;
    bit terminated;
  } case_t;

  typedef struct {
    bit busy;
    case_t cb;
    int tag;
    bit result_seen;
    cb_result_t result;
    bit pcrc_seen;
    logic [23:0] crc;
    int payload_bits;
    bit hd_done;
    byte unsigned data[$];
    bit combined;
    bit flush_warn;
  } slot_t;

  typedef enum {
    LOAD_IDLE,
    LOAD_WORDS,
    LOAD_DONE
  } load_state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  ly_load_if load ();
  ly_slice_ctl_if ctl ();
  ly_result_if result ();
  ly_hd_if hd ();
  ly_pcrc_if pcrc ();
  ly_core_bank_if bank ();
  ly_core_unload_if unload ();
  ly_core_synd_if synd ();

  ly_ctx u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .load(load),
      .ctl(ctl),
      .engine(bank),
      .unload(unload)
  );

  ly_ldpc u_ldpc (
      .clk  (clk),
      .rst_n(rst_n),
      .bank (bank),
      .synd (synd),
      .ctl  (ctl),
      .ev_busy(),
      .ev_issue(),
      .ev_multi(),
      .ev_multi_issue()
  );

  ly_term u_term (
      .clk(clk),
      .rst_n(rst_n),
      .synd(synd),
      .unload(unload),
      .result(result),
      .hd(hd),
      .pcrc(pcrc)
  );

  string dir;
  slot_t slots[CONTEXTS];
  case_t pending[$];
  int errors = 0;
  int finished = 0;
  int tag_next = 0;
  longint cycle = 0;

  // Loader state
  load_state_e load_state = LOAD_IDLE;
  case_t load_item;
  int load_ctx;
  int load_word;
  bit load_gaps = 1'b1;
  int forced_ctx = -1;
  logic [LANES*APP_W-1:0] image[COLS_MAX*FOLD_MAX];

  task automatic fail(input string message);
    $display("FAIL %s", message);
    errors++;
    if (errors >= ERRORS_MAX) $fatal(1, "FAIL too many errors");
  endtask

  task automatic read_cases(input string name, output case_t list[$]);
    int handle;
    int count;
    handle = $fopen({dir, "/", name}, "r");
    if (handle == 0) begin
      $display("FAIL cannot open %s", name);
      $fatal(1);
    end
    void'($fscanf(handle, "%d", count));
    for (int n = 0; n < count; n++) begin
      case_t item;
      int bg2;
      int crc24b;
      int tbcrc24;
      int terminated;
      int fields;
      fields = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d",
          item.id,
          bg2,
          item.zc,
          item.fold,
          item.layers,
          item.cap,
          item.kp,
          item.filler,
          item.c,
          crc24b,
          tbcrc24,
          item.words,
          terminated
      );
      if (fields != 13) begin
        $display("FAIL %s: line %0d has %0d fields", name, n + 2, fields);
        $fatal(1);
      end
      item.bg2 = bit'(bg2);
      item.crc24b = bit'(crc24b);
      item.tbcrc24 = bit'(tbcrc24);
      item.terminated = bit'(terminated);
      list.push_back(item);
    end
    $fclose(handle);
  endtask

  function automatic bit context_free(input int ctx);
    return !slots[ctx].busy && !(load_state != LOAD_IDLE && load_ctx == ctx);
  endfunction

  // Loader, one step a falling edge
  task automatic drive_word();
    load.we   = 1'b1;
    load.ctx  = CTX_W'(load_ctx);
    load.addr = APP_ADDR_W'((load_word / (load_item.fold + 1)) * FOLD_MAX + load_word % (load_item.fold + 1));
    load.data = image[load_word];
    load_word++;
    if (load_word == load_item.words) load_state = LOAD_DONE;
  endtask

  task automatic start_load(input case_t item, input int ctx);
    $readmemh($sformatf("%s/app_%0d.hex", dir, item.id), image, 0, item.words - 1);
    load_item  = item;
    load_ctx   = ctx;
    load_word  = 0;
    load_state = LOAD_WORDS;
    drive_word();
  endtask

  task automatic finish_load();
    int c;
    c = load_ctx;
    slots[c].busy = 1'b1;
    slots[c].cb = load_item;
    slots[c].tag = tag_next;
    slots[c].result_seen = 1'b0;
    slots[c].pcrc_seen = 1'b0;
    slots[c].hd_done = 1'b0;
    slots[c].data.delete();
    slots[c].combined = 1'($urandom_range(1));
    slots[c].flush_warn = 1'($urandom_range(1));
    load.done = 1'b1;
    load.ctx = CTX_W'(c);
    load.cfg = '{
        bg2: load_item.bg2,
        zc: ZC_W'(load_item.zc),
        fold: FOLD_W'(load_item.fold),
        layers: ROW_W'(load_item.layers),
        iter_cap: ITER_W'(load_item.cap)
    };
    load.cb = '0;
    load.cb.tag = TAG_W'(tag_next);
    load.cb.ue = UE_W'(load_item.id);
    load.cb.cb = C_W'(load_item.id);
    load.cb.bg2 = load_item.bg2;
    load.cb.zc = ZC_W'(load_item.zc);
    load.cb.fold = FOLD_W'(load_item.fold);
    load.cb.kp = K_W'(load_item.kp);
    load.cb.filler = K_W'(load_item.filler);
    load.cb.c = C_W'(load_item.c);
    load.cb.iter_cap = ITER_W'(load_item.cap);
    load.cb.crc24b = load_item.crc24b;
    load.cb.tbcrc24 = load_item.tbcrc24;
    load.cb.combined = slots[c].combined;
    load.cb.flush_warn = slots[c].flush_warn;
    tag_next = (tag_next + 1) % JOBS;
    load_state = LOAD_IDLE;
  endtask

  task automatic loader_step();
    load.we   = 1'b0;
    load.done = 1'b0;
    if (load_state == LOAD_WORDS) begin
      if (!(load_gaps && $urandom_range(3) == 0)) drive_word();
    end else if (load_state == LOAD_DONE) begin
      finish_load();
    end else if (pending.size() != 0) begin
      int free_list[$];
      for (int c = 0; c < CONTEXTS; c++) if (context_free(c) && (forced_ctx < 0 || forced_ctx == c)) free_list.push_back(c);
      if (free_list.size() != 0) begin
        forced_ctx = -1;
        start_load(pending.pop_front(), free_list[$urandom_range(free_list.size()-1)]);
      end
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles, %0d blocks finished", cycle, finished);
      $fatal(1);
    end
  end

  // Random backpressure
  always @(negedge clk) begin
    result.ready = $urandom_range(3) != 0;
    hd.ready = $urandom_range(4) != 0;
    pcrc.ready = $urandom_range(2) != 0;
  end

  function automatic int slot_of_tag(input int tag);
    for (int c = 0; c < CONTEXTS; c++) if (slots[c].busy && slots[c].tag == tag) return c;
    return -1;
  endfunction

  // Outputs of each block
  always @(posedge clk) begin
    if (rst_n && result.valid && result.ready) begin
      int c;
      c = slot_of_tag(int'(result.tag));
      if (c < 0 || slots[c].result_seen) fail($sformatf("unexpected result for tag %0d", result.tag));
      else begin
        slots[c].result_seen = 1'b1;
        slots[c].result = result.result;
        if (!result.loaded) fail("result without loaded");
      end
    end
    if (rst_n && pcrc.valid && pcrc.ready) begin
      int c;
      c = slot_of_tag(int'(pcrc.tag));
      if (c < 0 || slots[c].pcrc_seen) fail($sformatf("unexpected partial CRC for tag %0d", pcrc.tag));
      else begin
        slots[c].pcrc_seen = 1'b1;
        slots[c].crc = pcrc.crc;
        slots[c].payload_bits = int'(pcrc.payload_bits);
      end
    end
    if (rst_n && hd.valid && hd.ready) begin
      int c;
      c = slot_of_tag(int'(hd.tag));
      if (c < 0 || slots[c].hd_done) fail($sformatf("unexpected payload beat for tag %0d", hd.tag));
      else begin
        for (int b = 0; b < int'(hd.bytes); b++) slots[c].data.push_back(hd.data[b]);
        if (hd.last) slots[c].hd_done = 1'b1;
      end
    end
  end

  // Release: compare every result field with the model
  always @(posedge clk) begin
    if (rst_n && ctl.release_valid) begin
      int c;
      c = int'(ctl.release_ctx);
      if (!slots[c].busy) fail($sformatf("release of idle context %0d", c));
      else begin
        if (ctl.release_evicted) fail($sformatf("context %0d released as evicted, unasked", c));
        check_block(c);
        slots[c].busy = 1'b0;
        finished++;
      end
    end
  end

  task automatic check_block(input int c);
    string name;
    int handle;
    int pass_bit;
    int crc_ok;
    int iterations;
    int weight;
    int error;
    int partial;
    int bytes;
    int value;
    case_t item;
    item   = slots[c].cb;
    name   = $sformatf("%s/exp_%0d.txt", dir, item.id);
    handle = $fopen(name, "r");
    if (handle == 0) begin
      fail($sformatf("case %0d: no expected results in %s", item.id, name));
      return;
    end
    void'($fscanf(handle, "%d %d %d %d %d %d %d", pass_bit, crc_ok, iterations, weight, error, partial, bytes));
    if (!slots[c].result_seen || !slots[c].pcrc_seen || !slots[c].hd_done) fail($sformatf("case %0d released before all output", item.id));
    if (slots[c].result.pass != pass_bit[0] || slots[c].result.crc24b_ok != crc_ok[0] || int'(slots[c].result.iterations) != iterations ||
        int'(slots[c].result.syndrome) != weight || int'(slots[c].result.error) != error) begin
      fail($sformatf(
           "case %0d in context %0d result pass %0d crc %0d iter %0d weight %0d err %0h, model %0d %0d %0d %0d %0h",
           item.id,
           c,
           slots[c].result.pass,
           slots[c].result.crc24b_ok,
           slots[c].result.iterations,
           slots[c].result.syndrome,
           slots[c].result.error,
           pass_bit,
           crc_ok,
           iterations,
           weight,
           error
           ));
    end
    if (slots[c].result.combined != slots[c].combined || slots[c].result.flush_warn != slots[c].flush_warn)
      fail($sformatf(
           "case %0d combined %0d flush %0d, loaded with %0d %0d",
           item.id,
           slots[c].result.combined,
           slots[c].result.flush_warn,
           slots[c].combined,
           slots[c].flush_warn
           ));
    if (int'(slots[c].crc) != partial) fail($sformatf("case %0d partial CRC %06h, model %06h", item.id, slots[c].crc, partial));
    if (slots[c].payload_bits != item.kp - (item.crc24b ? 24 : 0)) fail($sformatf("case %0d payload bits %0d", item.id, slots[c].payload_bits));
    if (slots[c].data.size() != bytes) fail($sformatf("case %0d gave %0d payload bytes, model %0d", item.id, slots[c].data.size(), bytes));
    else begin
      int wrong;
      wrong = 0;
      for (int b = 0; b < bytes; b++) begin
        void'($fscanf(handle, "%h", value));
        if (slots[c].data[b] != byte'(value)) wrong++;
      end
      if (wrong != 0) fail($sformatf("case %0d: %0d payload bytes differ", item.id, wrong));
    end
    $fclose(handle);
  endtask

  // Traffic until a read-only pass that ends its layer, then a reset a few
  // cycles later, with the engine's pass fields frozen as that reset left them
  task automatic run_round(input int round_index, input case_t leading[$], input case_t trailing[$], output bit came_about);
    int delay;
    int length;
    int frozen_ctx;
    bit frozen_readonly;
    bit frozen_last;
    int frozen_unsat;
    int target;
    int started;
    bit armed;

    foreach (leading[n]) pending.push_back(leading[n]);
    started = finished;
    armed   = 1'b0;
    delay   = -1;
    forever begin
      @(negedge clk);
      if (!armed && pending.size() == 0 && load_state == LOAD_IDLE) armed = 1'b1;
      if (armed && delay < 0 && synd.pass_valid && synd.pass_readonly && synd.pass_last) delay = $urandom_range(2);
      if (delay == 0) break;
      if (delay > 0) delay--;
      if (finished - started == leading.size()) begin
        fail($sformatf("round %0d: every block finished before a read-only pass was seen", round_index));
        break;
      end
      loader_step();
    end

    // Reset
    rst_n = 1'b0;
    load.we = 1'b0;
    load.done = 1'b0;
    load_state = LOAD_IDLE;
    pending.delete();
    for (int c = 0; c < CONTEXTS; c++) slots[c].busy = 1'b0;
    length = 2 + $urandom_range(3);
    for (int n = 0; n < length; n++) begin
      @(negedge clk);
      if (result.valid || hd.valid || pcrc.valid || ctl.release_valid || synd.pass_valid)
        fail($sformatf("round %0d: an output is valid in reset", round_index));
    end
    frozen_ctx = int'(synd.pass_ctx);
    frozen_readonly = synd.pass_readonly;
    frozen_last = synd.pass_last;
    frozen_unsat = $countones(synd.pass_unsat);
    came_about = frozen_readonly && frozen_last && frozen_unsat != 0;
    target = came_about ? frozen_ctx : $urandom_range(CONTEXTS - 1);
    $display("round %0d: reset of %0d cycles with the engine's last pass in context %0d (read-only %0d, last %0d, %0d unsatisfied rows)",
             round_index, length, frozen_ctx, frozen_readonly, frozen_last, frozen_unsat);

    // A capped block goes into that context from the first cycle after the reset
    rst_n   = 1'b1;
    started = finished;
    foreach (trailing[n]) pending.push_back(trailing[n]);
    forced_ctx = target;
    loader_step();
    if (load_state != LOAD_WORDS || load_ctx != target) fail($sformatf("round %0d: the load did not start in the first cycle", round_index));
    while (finished - started < trailing.size()) begin
      @(negedge clk);
      loader_step();
    end
    for (int c = 0; c < CONTEXTS; c++) if (slots[c].busy) fail($sformatf("round %0d: context %0d still busy", round_index, c));
  endtask

  initial begin
    case_t leading[$];
    case_t trailing[$];
    int rounds_hit;
    if (!$value$plusargs("cases=%s", dir)) begin
      $display("FAIL no +cases directory");
      $fatal(1);
    end
    read_cases("before.txt", leading);
    read_cases("after.txt", trailing);
    if (leading.size() != ROUNDS * CONTEXTS || trailing.size() != ROUNDS * CONTEXTS) begin
      $display("FAIL case lists hold %0d and %0d blocks, expected %0d each", leading.size(), trailing.size(), ROUNDS * CONTEXTS);
      $fatal(1);
    end
    for (int n = 0; n < trailing.size(); n += CONTEXTS) begin
      if (trailing[n].terminated) begin
        $display("FAIL case %0d should run to its cap in the model", trailing[n].id);
        $fatal(1);
      end
    end
    load.we   = 1'b0;
    load.done = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctl.abort[c] = 1'b0;
      ctl.hold[c] = 1'b0;
      ctl.evict[c] = 1'b0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    rounds_hit = 0;
    for (int r = 0; r < ROUNDS; r++) begin
      case_t round_leading[$];
      case_t round_trailing[$];
      bit came_about;
      round_leading.delete();
      round_trailing.delete();
      for (int n = 0; n < CONTEXTS; n++) begin
        round_leading.push_back(leading[r*CONTEXTS+n]);
        round_trailing.push_back(trailing[r*CONTEXTS+n]);
      end
      run_round(r, round_leading, round_trailing, came_about);
      if (came_about) rounds_hit++;
    end

    // Most rounds must leave a read-only pass with a weight in the engine, or
    // the capped block after the reset checks nothing
    $display("%0d of %0d resets left a read-only pass with unsatisfied rows as the engine's last", rounds_hit, ROUNDS);
    if (rounds_hit < ROUNDS / 2) fail("too few resets came right after a read-only pass");
    if (errors == 0) $display("PASS tb_core_mut: %0d blocks released around %0d resets, %0d cycles", finished, ROUNDS, cycle);
    else begin
      $display("FAIL tb_core_mut: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
