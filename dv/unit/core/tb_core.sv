// Decoding-core testbench: one engine slice (ly_ctx, ly_ldpc and ly_term behind the
// slice's load stage and control mapping) against the model's results
module tb_core;
  import ly_pkg::*;
  import ly_ldpc_pkg::*;

  longint watchdog_cycles = 3_000_000;
  localparam int ERRORS_MAX = 20;
  localparam int unsigned KIND_ABORT = 1;
  localparam int unsigned KIND_EVICT = 2;
  localparam int unsigned KIND_FIRST = 3;
  localparam int unsigned KIND_CAP_FLIP = 4;
  localparam int unsigned KIND_ABORT_FIRST = 5;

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
    int kind;
    int trigger;
    int words;
    int layers_run;
  } case_t;

  typedef struct {
    bit busy;
    case_t cb;
    int tag;
    bit stop_sent;
    int stop_at;
    bit result_seen;
    cb_result_t result;
    bit pcrc_seen;
    logic [23:0] crc;
    int payload_bits;
    bit hd_done;
    byte unsigned data[$];
    bit combined;
    bit flush_warn;
    bit reloaded;
    bit zero_switch;
    bit ended_early;
    int last_layer;
  } slot_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // The large build tests its last slice, so that the global indices do not
  // start at zero, and sends the other slices' loads past it in the gaps.
  localparam int unsigned SLICE = ENGINES - 1;
  localparam int unsigned FIRST_CTX = SLICE * CONTEXTS;

  ly_load_if load ();
  ly_result_if result ();
  ly_hd_if hd ();
  ly_pcrc_if pcrc ();

  logic ctx_abort[CONTEXTS];
  logic ctx_evict[CONTEXTS];
  logic ctx_hold[CONTEXTS];
  logic ctx_resident[CONTEXTS];
  logic release_valid;
  logic [GCTX_W-1:0] release_ctx;
  logic release_evicted;
  logic layer_valid;
  logic [GCTX_W-1:0] layer_ctx;
  logic [LAYER_COST_W-1:0] layer_cost;
  logic ev_busy;
  logic ev_issue;
  logic ev_multi;
  logic ev_multi_issue;

  ly_slice #(
      .SLICE(SLICE)
  ) u_slice (
      .clk(clk),
      .rst_n(rst_n),
      .load(load),
      .ctx_abort(ctx_abort),
      .ctx_evict(ctx_evict),
      .ctx_hold(ctx_hold),
      .ctx_resident(ctx_resident),
      .release_valid(release_valid),
      .release_ctx(release_ctx),
      .release_evicted(release_evicted),
      .layer_valid(layer_valid),
      .layer_ctx(layer_ctx),
      .layer_cost(layer_cost),
      .ev_busy(ev_busy),
      .ev_issue(ev_issue),
      .ev_multi(ev_multi),
      .ev_multi_issue(ev_multi_issue),
      .result(result),
      .hd(hd),
      .pcrc(pcrc)
  );

  string dir;
  case_t pending[$];
  slot_t slots[CONTEXTS];
  int decisions[CONTEXTS];
  int errors = 0;
  int finished = 0;
  int expected_total = 0;
  int tag_next = 0;
  int residents_max = CONTEXTS;
  bit loading_busy = 1'b0;
  longint cycle = 0;
  longint multi_cycles = 0;
  longint multi_issue_cycles = 0;
  int early_switches = 0;
  int zero_switches = 0;
  int zero_switch_blocks = 0;
  int first_blocks = 0;
  int cap_flip_blocks = 0;
  int zero_switch_try = -1;
  int unflagged_blocks = 0;
  int abort_first_tries = 0;
  bit hold_watch = 1'b0;
  bit hold_random = 1'b0;
  int free_turns = 0;
  int held_turns = 0;
  localparam int unsigned ZERO_SWITCH_TRIES = 32;
  localparam int unsigned ZERO_SWITCH_STEP = 3;
  bit trace_on = $test$plusargs("trace");

  task automatic fail(input string message);
    $display("FAIL %s", message);
    errors++;
    if (errors >= ERRORS_MAX) $fatal(1, "FAIL too many errors");
  endtask

  // Case lists
  task automatic read_cases(input string name, output case_t list[$]);
    int handle;
    int count;
    handle = $fopen({dir, "/", name}, "r");
    if (handle == 0) begin
      $display("FAIL cannot open %s", name);
      $fatal(1);
    end
    void'($fscanf(handle, "%d", count));
    read_rows(handle, count, list);
    $fclose(handle);
  endtask

  task automatic read_rows(input int handle, input int count, output case_t list[$]);
    for (int n = 0; n < count; n++) begin
      case_t item;
      int bg2;
      int crc24b;
      int tbcrc24;
      void'($fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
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
          item.kind,
          item.trigger,
          item.words,
          item.layers_run
      ));
      item.bg2 = bit'(bg2);
      item.crc24b = bit'(crc24b);
      item.tbcrc24 = bit'(tbcrc24);
      list.push_back(item);
    end
  endtask

  // A gap cycle of the loader. In the large build half of them carry a column
  // or a marker for a bank of the other slice, which ours must drop.
  int other_loads = 0;
  int markers_with_last = 0;

  task automatic other_slice_load();
    int other;
    load.we   = 1'b0;
    load.done = 1'b0;
    if (ENGINES == 1 || $urandom_range(1) == 0) return;
    other = (int'(FIRST_CTX) + int'(CONTEXTS) + int'($urandom_range(CONTEXTS - 1))) % int'(CTX_ALL);
    load.ctx = GCTX_W'(other);
    if ($urandom_range(7) == 0) begin
      load.done = 1'b1;
      load.cfg = '{bg2: 1'b0, zc: ZC_W'(8), fold: '0, layers: ROW_W'(4), iter_cap: ITER_W'(1)};
      load.cb = '0;
    end else begin
      load.we   = 1'b1;
      load.addr = APP_ADDR_W'($urandom_range(COLS_MAX * FOLD_MAX - 1));
      for (int lane = 0; lane < LANES; lane++) load.data[lane] = APP_W'($urandom);
    end
    other_loads++;
  endtask

  // Load one code block into a context
  task automatic load_block(input case_t item, input int ctx, input bit gaps);
    logic [LANES*APP_W-1:0] image[COLS_MAX*FOLD_MAX];
    bit marker_with_last;
    $readmemh($sformatf("%s/app_%0d.hex", dir, item.id), image, 0, item.words - 1);
    // Inputs change on the falling edge, away from the sampling edge
    for (int n = 0; n < item.words; n++) begin
      @(negedge clk);
      if (gaps) begin
        while ($urandom_range(3) == 0) begin
          other_slice_load();
          @(negedge clk);
        end
        load.done = 1'b0;
      end
      load.we   = 1'b1;
      load.ctx  = GCTX_W'(FIRST_CTX + ctx);
      load.addr = APP_ADDR_W'((n / (item.fold + 1)) * FOLD_MAX + n % (item.fold + 1));
      load.data = image[n];
    end
    // With gaps the marker comes either with the last column or a cycle after it
    marker_with_last = gaps && $urandom_range(1) == 0;
    if (marker_with_last) markers_with_last++;
    else begin
      @(negedge clk);
      load.we = 1'b0;
    end
    if (trace_on) $display("%0d loaded case %0d into context %0d", cycle, item.id, ctx);
    slots[ctx].busy = 1'b1;
    slots[ctx].cb = item;
    slots[ctx].tag = tag_next;
    slots[ctx].stop_sent = 1'b0;
    slots[ctx].result_seen = 1'b0;
    slots[ctx].pcrc_seen = 1'b0;
    slots[ctx].hd_done = 1'b0;
    slots[ctx].data.delete();
    slots[ctx].combined = 1'($urandom_range(1));
    slots[ctx].flush_warn = 1'($urandom_range(1));
    slots[ctx].reloaded = 1'($urandom_range(1));
    if (item.kind == KIND_ABORT_FIRST) begin
      slots[ctx].combined = 1'b1;
      slots[ctx].reloaded = 1'b1;
    end
    slots[ctx].zero_switch = 1'b0;
    slots[ctx].ended_early = 1'b0;
    slots[ctx].last_layer = -1;
    report_layer[ctx] = 0;
    load.done = 1'b1;
    load.ctx = GCTX_W'(FIRST_CTX + ctx);
    load.cfg = '{bg2: item.bg2, zc: ZC_W'(item.zc), fold: FOLD_W'(item.fold), layers: ROW_W'(item.layers), iter_cap: ITER_W'(item.cap)};
    load.cb = '0;
    load.cb.tag = TAG_W'(tag_next);
    load.cb.ue = UE_W'(item.id);
    load.cb.cb = C_W'(item.id);
    load.cb.bg2 = item.bg2;
    load.cb.zc = ZC_W'(item.zc);
    load.cb.fold = FOLD_W'(item.fold);
    load.cb.kp = K_W'(item.kp);
    load.cb.filler = K_W'(item.filler);
    load.cb.c = C_W'(item.c);
    load.cb.iter_cap = ITER_W'(item.cap);
    load.cb.crc24b = item.crc24b;
    load.cb.tbcrc24 = item.tbcrc24;
    load.cb.combined = slots[ctx].combined;
    load.cb.flush_warn = slots[ctx].flush_warn;
    load.cb.reloaded = slots[ctx].reloaded;
    decisions[ctx] = 0;
    tag_next = (tag_next + 1) % JOBS;
    @(negedge clk);
    load.we   = 1'b0;
    load.done = 1'b0;
    if (item.kind == KIND_ABORT || item.kind == KIND_EVICT) begin
      fork
        stop_block(ctx, item);
      join_none
    end
    if (item.kind == KIND_ABORT_FIRST) begin
      fork
        first_stop(ctx);
      join_none
    end
  endtask

  // Deadline stop in the first cycle the context is resident
  task automatic first_stop(input int ctx);
    for (int n = 0; n < 4 && !ctx_resident[ctx]; n++) @(negedge clk);
    if (!ctx_resident[ctx]) return;
    slots[ctx].stop_sent = 1'b1;
    slots[ctx].stop_at   = decisions[ctx];
    ctx_abort[ctx] = 1'b1;
    @(negedge clk);
    ctx_abort[ctx] = 1'b0;
  endtask

  // Deadline abort or eviction once the context has taken its trigger layer
  task automatic stop_block(input int ctx, input case_t item);
    int tag;
    tag = slots[ctx].tag;
    while (slots[ctx].busy && slots[ctx].tag == tag && decisions[ctx] < item.trigger) @(posedge clk);
    repeat ($urandom_range(6)) @(posedge clk);
    if (!slots[ctx].busy || slots[ctx].tag != tag || !ctx_resident[ctx]) return;
    @(negedge clk);
    if (!slots[ctx].busy || slots[ctx].tag != tag || !ctx_resident[ctx]) return;
    slots[ctx].stop_sent = 1'b1;
    slots[ctx].stop_at   = decisions[ctx];
    if (item.kind == KIND_ABORT) ctx_abort[ctx] = 1'b1;
    else ctx_evict[ctx] = 1'b1;
    @(negedge clk);
    ctx_abort[ctx] = 1'b0;
    ctx_evict[ctx] = 1'b0;
  endtask

  // Context switch in the cycle a syndrome reaches zero. Block A terminates at
  // the first possible layer while block B runs its read-only pass, whose layers
  // never stall. A's layers fall in between B's, so where A's last write-back
  // lands against B's layer starts depends on which of B's rows are running.
  // Each try loads A a few cycles later into B's pass, until the engine switches
  // to B in the cycle of A's last write-back. Nothing here is random, so every
  // run hits at the same try.
  task automatic zero_switch_case(input case_t pair[$]);
    for (int delay = 0; delay < ZERO_SWITCH_TRIES * ZERO_SWITCH_STEP; delay += ZERO_SWITCH_STEP) begin
      residents_max = 2;
      expected_total += 2;
      load_block(pair[1], 1, 1'b0);
      while (decisions[1] < pair[1].layers) @(posedge clk);
      repeat (delay) @(negedge clk);
      load_block(pair[0], 0, 1'b0);
      while (finished < expected_total) @(posedge clk);
      if (slots[0].zero_switch) begin
        zero_switch_try = delay / ZERO_SWITCH_STEP;
        return;
      end
    end
  endtask

  // Deadline stop before the first layer. A long block takes the engine, then
  // a block loaded as combined and reloaded is stopped before its first turn,
  // and its record must carry neither flag. Each try starts the stopped block
  // a little later into the long block's layers.
  task automatic abort_first_case(input case_t pair[$]);
    residents_max = 2;
    for (int delay = 0; delay < 8 && unflagged_blocks == 0; delay++) begin
      abort_first_tries++;
      expected_total += 2;
      load_block(pair[0], 0, 1'b0);
      while (decisions[0] < 2) @(posedge clk);
      repeat (delay) @(negedge clk);
      load_block(pair[1], 1, 1'b0);
      while (finished < expected_total) @(posedge clk);
    end
  endtask

  // Engine share. Context 0 is held while both blocks decode, so context 1 must
  // take every layer turn at which it is ready and would not wait for its own
  // write-back, and context 0 fills the gaps where it would.
  task automatic hold_case(input case_t pair[$]);
    residents_max = 2;
    expected_total += 2;
    @(negedge clk);
    ctx_hold[0] = 1'b1;
    hold_watch  = 1'b1;
    load_block(pair[0], 0, 1'b0);
    load_block(pair[1], 1, 1'b0);
    while (finished < expected_total) @(posedge clk);
    hold_watch = 1'b0;
    @(negedge clk);
    ctx_hold[0] = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && hold_watch && u_slice.u_ldpc.decide) begin
      if (u_slice.u_ldpc.ready[1] && !u_slice.u_ldpc.waits[1]) begin
        free_turns++;
        if (u_slice.u_ldpc.pick != 1) fail($sformatf("held context %0d took a layer turn while context 1 was ready", u_slice.u_ldpc.pick));
      end else if (u_slice.u_ldpc.pick == 0 && u_slice.u_ldpc.active[1]) begin
        held_turns++;
      end
      if (u_slice.u_ldpc.pick == 1 && u_slice.u_ldpc.waits[1] && u_slice.u_ldpc.ready[0] && !u_slice.u_ldpc.waits[0])
        fail("context 1 took a turn to wait for its write-back while the held context could go");
    end
  end

  // Loader: one block at a time into a free context, at most residents_max in use
  task automatic run_phase(input case_t list[$], input bit gaps);
    int in_use;
    foreach (list[n]) pending.push_back(list[n]);
    expected_total += list.size();
    while (finished < expected_total) begin
      in_use = 0;
      for (int c = 0; c < CONTEXTS; c++) in_use += int'(slots[c].busy);
      if (pending.size() != 0 && in_use < residents_max) begin
        int choice;
        int free_list[$];
        for (int c = 0; c < CONTEXTS; c++) if (!slots[c].busy) free_list.push_back(c);
        choice = free_list[$urandom_range(free_list.size()-1)];
        load_block(pending.pop_front(), choice, gaps);
        if (gaps) repeat ($urandom_range(40)) @(posedge clk);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // Layer costs for the share accounting, against the model's row sizes
  int row_size[2][$];
  int report_layer[CONTEXTS];
  longint reports = 0;
  longint decides = 0;

  task automatic read_row_sizes();
    int handle;
    handle = $fopen({dir, "/row_sizes.txt"}, "r");
    if (handle == 0) begin
      $display("FAIL cannot open row_sizes.txt");
      $fatal(1);
    end
    for (int graph = 0; graph < 2; graph++) begin
      int rows;
      void'($fscanf(handle, "%d", rows));
      for (int row = 0; row < rows; row++) begin
        int size;
        void'($fscanf(handle, "%d", size));
        row_size[graph].push_back(size);
      end
    end
    $fclose(handle);
  endtask

  always @(posedge clk) begin
    if (rst_n && u_slice.u_ldpc.decide) decides++;
    if (rst_n && layer_valid) begin
      int c;
      int expected;
      c = int'(layer_ctx) - int'(FIRST_CTX);
      reports++;
      if (c < 0 || c >= int'(CONTEXTS)) begin
        fail($sformatf("layer report for context %0d, outside slice %0d", layer_ctx, SLICE));
      end else if (!slots[c].busy) begin
        fail($sformatf("layer report for context %0d, which holds no block", c));
      end else begin
        expected = row_size[int'(slots[c].cb.bg2)][report_layer[c]] * (slots[c].cb.fold + 1);
        if (int'(layer_cost) != expected)
          fail($sformatf("case %0d layer %0d: cost %0d, the row has %0d circulants in %0d passes", slots[c].cb.id, report_layer[c],
                         layer_cost, expected, slots[c].cb.fold + 1));
        report_layer[c] = (report_layer[c] + 1) % slots[c].cb.layers;
      end
    end
  end

  // Layer decisions per context, as the model counts layer boundaries
  always @(posedge clk) begin
    cycle++;
    if (rst_n && u_slice.u_ldpc.decide) begin
      decisions[int'(u_slice.u_ldpc.pick)]++;
      slots[int'(u_slice.u_ldpc.pick)].last_layer = int'(u_slice.u_ldpc.layer[u_slice.u_ldpc.pick]);
    end
    if (rst_n && u_slice.core_synd.early) slots[int'(u_slice.core_synd.early_ctx)].ended_early = 1'b1;
    // The write-back that completes a run, so the syndrome is zero, while the engine switches to another context
    if (rst_n && u_slice.core_synd.layer_valid && u_slice.u_term.good && u_slice.u_term.run_next == u_slice.core_unload.cfg[u_slice.core_synd.layer_ctx].layers && u_slice.u_ldpc.decide
        && u_slice.u_ldpc.pick != u_slice.core_synd.layer_ctx) begin
      zero_switches++;
      slots[int'(u_slice.core_synd.layer_ctx)].zero_switch = 1'b1;
    end
    if (rst_n && ev_multi) multi_cycles++;
    if (rst_n && ev_multi_issue) multi_issue_cycles++;
    if (rst_n && u_slice.core_synd.layer_valid && u_slice.u_ldpc.decide && u_slice.u_ldpc.pick != u_slice.core_synd.layer_ctx) early_switches++;
    if (cycle > watchdog_cycles) begin
      $display("FAIL watchdog after %0d cycles, %0d of %0d blocks finished", cycle, finished, expected_total);
      $fatal(1);
    end
  end

  // Stall prediction of each layer: whether its flag was clear when it was
  // picked, whether every tracked layer had an exact count then, and whether it
  // stalled in stage D. The checker asserts that a clear flag from exact counts
  // never stalls, and here we count how often one from an estimate does.
  localparam int unsigned LAYER_SLOTS = 1 << ROW_W;
  bit picked_clear[CONTEXTS][LAYER_SLOTS];
  bit picked_exact[CONTEXTS][LAYER_SLOTS];
  bit layer_stalled[CONTEXTS][LAYER_SLOTS];
  bit picked_deep[CONTEXTS][LAYER_SLOTS];
  bit deep_watch = 1'b0;
  int deep_picks = 0;
  int deep_stalls = 0;
  int clear_layers[2] = '{0, 0};
  int clear_stalled[2] = '{0, 0};
  int repeated_picks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      int c;
      int l;
      c = int'(u_slice.u_ldpc.d_tag.ctx);
      l = int'(u_slice.u_ldpc.d_tag.layer);
      if (u_slice.u_ldpc.d_valid && !u_slice.u_ldpc.advance) layer_stalled[c][l] = 1'b1;
      if (u_slice.u_ldpc.issue && u_slice.u_ldpc.d_tag.pass_last && u_slice.u_ldpc.d_tag.edge_last && picked_clear[c][l]) begin
        clear_layers[picked_exact[c][l]]++;
        if (layer_stalled[c][l]) clear_stalled[picked_exact[c][l]]++;
      end
      if (u_slice.u_ldpc.issue && u_slice.u_ldpc.d_tag.pass_last && u_slice.u_ldpc.d_tag.edge_last && picked_deep[c][l] && layer_stalled[c][l])
        deep_stalls++;
      if (u_slice.u_ldpc.decide) begin
        c = int'(u_slice.u_ldpc.pick);
        l = int'(u_slice.u_ldpc.layer[c]);
        picked_clear[c][l] = !u_slice.u_ldpc.waits[c];
        picked_exact[c][l] = u_slice.u_ldpc.u_stall.lag_known[c] && u_slice.u_ldpc.u_stall.lag2_known[c] && u_slice.u_ldpc.u_stall.lag3_known[c];
        layer_stalled[c][l] = 1'b0;
        picked_deep[c][l] = deep_watch && u_slice.u_ldpc.inflight_wb[c] == 3;
        if (picked_deep[c][l]) deep_picks++;
        if (u_slice.u_ldpc.pick_again) repeated_picks++;
      end
    end
  end

  zero_switch_seen :
  cover property (@(posedge clk) rst_n && u_slice.core_synd.layer_valid && u_slice.u_term.good && u_slice.u_term.run_next == u_slice.core_unload.cfg[u_slice.core_synd.layer_ctx].layers
      && u_slice.u_ldpc.decide && u_slice.u_ldpc.pick != u_slice.core_synd.layer_ctx);

  // Event trace for debugging, +trace
  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (u_slice.u_ldpc.decide) $display("%0d decide ctx %0d layer %0d ro %0d", cycle, u_slice.u_ldpc.pick, u_slice.u_ldpc.layer[u_slice.u_ldpc.pick], u_slice.u_ldpc.readonly[u_slice.u_ldpc.pick]);
      if (u_slice.core_synd.layer_valid) $display("%0d layer done ctx %0d changed %0d", cycle, u_slice.core_synd.layer_ctx, u_slice.core_synd.layer_changed);
      if (u_slice.core_synd.pass_valid)
        $display("%0d pass ctx %0d ro %0d last %0d unsat %0d", cycle, u_slice.core_synd.pass_ctx, u_slice.core_synd.pass_readonly, u_slice.core_synd.pass_last, $countones(u_slice.core_synd.pass_unsat));
      if (u_slice.core_synd.end_valid) $display("%0d end ctx %0d reason %0d iter %0d", cycle, u_slice.core_synd.end_ctx, u_slice.core_synd.end_reason, u_slice.core_synd.end_iterations);
      if (u_slice.core_synd.early) $display("%0d early ctx %0d", cycle, u_slice.core_synd.early_ctx);
      if (release_valid) $display("%0d release ctx %0d", cycle, release_ctx);
    end
  end

  // Random holds while the mixed blocks run
  always @(negedge clk) begin
    if (hold_random) for (int c = 0; c < CONTEXTS; c++) if ($urandom_range(63) == 0) ctx_hold[c] = !ctx_hold[c];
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

  // Release: compare everything the block produced
  always @(posedge clk) begin
    if (rst_n && release_valid) begin
      int c;
      c = int'(release_ctx) - int'(FIRST_CTX);
      if (c < 0 || c >= int'(CONTEXTS)) fail($sformatf("release of context %0d, outside slice %0d", release_ctx, SLICE));
      else if (!slots[c].busy) fail($sformatf("release of idle context %0d", c));
      else if (release_evicted) begin
        if (slots[c].cb.kind != KIND_EVICT || !slots[c].stop_sent) fail($sformatf("context %0d evicted unasked", c));
        if (slots[c].result_seen || slots[c].pcrc_seen || slots[c].data.size() != 0) fail("evicted block produced output");
        slots[c].cb.kind = 0;
        pending.push_back(slots[c].cb);
        slots[c].busy = 1'b0;
      end else begin
        check_block(c);
        slots[c].busy = 1'b0;
        finished++;
      end
    end
  end

  task automatic check_block(input int c);
    int errors_before;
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
    item = slots[c].cb;
    errors_before = errors;
    if (slots[c].stop_sent && (item.kind == KIND_ABORT || item.kind == KIND_ABORT_FIRST)) begin
      if (decisions[c] > slots[c].stop_at + 1)
        fail($sformatf("case %0d ran %0d layers after an abort at %0d", item.id, decisions[c], slots[c].stop_at));
      name = $sformatf("%s/exp_%0d_%0d.txt", dir, item.id, decisions[c]);
    end else begin
      name = $sformatf("%s/exp_%0d.txt", dir, item.id);
      if (decisions[c] != item.layers_run) fail($sformatf("case %0d ran %0d layers, model %0d", item.id, decisions[c], item.layers_run));
    end
    handle = $fopen(name, "r");
    if (handle == 0) begin
      fail($sformatf("case %0d: no expected results in %s", item.id, name));
      return;
    end
    void'($fscanf(handle, "%d %d %d %d %d %d %d", pass_bit, crc_ok, iterations, weight, error, partial, bytes));
    if (!slots[c].result_seen || !slots[c].pcrc_seen || !slots[c].hd_done) fail($sformatf("case %0d released before all output", item.id));
    if (slots[c].result.pass != pass_bit[0] || slots[c].result.crc24b_ok != crc_ok[0]
        || int'(slots[c].result.iterations) != iterations || int'(slots[c].result.syndrome) != weight
        || int'(slots[c].result.error) != error) begin
      fail($sformatf(
           "case %0d result pass %0d crc %0d iter %0d weight %0d err %0h, model %0d %0d %0d %0d %0h",
           item.id,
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
    // A block with no iteration since its load reports neither the combined nor the reload flag
    begin
      bit decoded;
      decoded = slots[c].result.iterations != '0;
      if (slots[c].result.combined != (slots[c].combined && decoded) || slots[c].result.flush_warn != slots[c].flush_warn
          || slots[c].result.reloaded != (slots[c].reloaded && decoded))
        fail($sformatf(
             "case %0d iterations %0d combined %0d flush %0d reloaded %0d, loaded with %0d %0d %0d",
             item.id,
             slots[c].result.iterations,
             slots[c].result.combined,
             slots[c].result.flush_warn,
             slots[c].result.reloaded,
             slots[c].combined,
             slots[c].flush_warn,
             slots[c].reloaded
             ));
      else if (!decoded && slots[c].combined && slots[c].reloaded) unflagged_blocks++;
    end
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

    // Directed cases
    if (item.kind == KIND_FIRST) begin
      if (!slots[c].ended_early || slots[c].result.iterations != ITER_W'(2) || decisions[c] != item.layers + 3 || slots[c].last_layer != 2)
        fail($sformatf(
             "case %0d should end early at layer 2 of iteration 2: early %0d, iteration %0d, %0d layers, last layer %0d",
             item.id,
             slots[c].ended_early,
             slots[c].result.iterations,
             decisions[c],
             slots[c].last_layer
             ));
      if (errors == errors_before) first_blocks++;
    end
    if (item.kind == KIND_CAP_FLIP) begin
      if (slots[c].ended_early || slots[c].result.pass || slots[c].result.syndrome == '0 || int'(slots[c].result.iterations) != item.cap)
        fail($sformatf("case %0d should fail at its cap with a non-zero syndrome", item.id));
      if (errors == errors_before) cap_flip_blocks++;
    end
    if (slots[c].zero_switch && errors == errors_before) zero_switch_blocks++;
  endtask

  initial begin
    case_t functional[$];
    case_t utilization[$];
    case_t short_layers[$];
    real ratio;
    int only;
    int table_handle;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    if (!$value$plusargs("cases=%s", dir)) begin
      $display("FAIL no +cases directory");
      $fatal(1);
    end
    read_cases("cases.txt", functional);
    read_row_sizes();
    read_cases("util.txt", utilization);
    read_cases("util_short.txt", short_layers);
    if ($value$plusargs("only=%d", only)) begin
      case_t picked[$];
      foreach (functional[n]) if (functional[n].id == only) picked.push_back(functional[n]);
      functional = picked;
      utilization.delete();
      short_layers.delete();
    end
    load.we   = 1'b0;
    load.done = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_abort[c] = 1'b0;
      ctx_hold[c]  = 1'b0;
      ctx_evict[c] = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Mixed blocks arriving and leaving at random
    hold_random = 1'b1;
    run_phase(functional, 1'b1);
    hold_random = 1'b0;
    @(negedge clk);
    for (int c = 0; c < CONTEXTS; c++) ctx_hold[c] = 1'b0;
    $display("functional blocks %0d done, errors %0d, cycle %0d", functional.size(), errors, cycle);
    $display("loads for the other slice's banks in the gaps: %0d, markers with the last column: %0d", other_loads, markers_with_last);
    if (!$test$plusargs("only=") && markers_with_last == 0) fail("no block had its marker with its last column");
    if (ENGINES > 1 && functional.size() != 0 && other_loads == 0) fail("no load for the other slice went past this one");

    // Utilization with two, then with every context resident
    for (int target = 2; target <= CONTEXTS && utilization.size() != 0; target += 2) begin
      case_t part[$];
      residents_max = target;
      for (int n = 0; n < utilization.size(); n++) if (n % (CONTEXTS / 2) == target / 2 - 1) part.push_back(utilization[n]);
      multi_cycles = 0;
      multi_issue_cycles = 0;
      run_phase(part, 1'b0);
      ratio = (multi_cycles == 0) ? 0.0 : 100.0 * real'(multi_issue_cycles) / real'(multi_cycles);
      $display("utilization with %0d resident: %0.1f%% (%0d of %0d cycles with two or more resident), target 85%%", target, ratio,
               multi_issue_cycles, multi_cycles);
      if (multi_cycles == 0) fail("no cycles with two resident contexts");
      else if (ratio < 85.0) fail($sformatf("utilization %0.1f%% with %0d resident is below the 85%% target", ratio, target));
    end

    // Utilization table, two resident, measured only
    table_handle = $fopen({dir, "/util_table.txt"}, "r");
    if (table_handle == 0) fail("cannot open util_table.txt");
    else begin
      int groups;
      void'($fscanf(table_handle, "%d", groups));
      for (int g = 0; g < groups && !$test$plusargs("only="); g++) begin
        int graph;
        int zc;
        int rate;
        int count;
        case_t group[$];
        void'($fscanf(table_handle, "%d %d %d %d", graph, zc, rate, count));
        read_rows(table_handle, count, group);
        residents_max = 2;
        multi_cycles = 0;
        multi_issue_cycles = 0;
        run_phase(group, 1'b0);
        ratio = (multi_cycles == 0) ? 0.0 : 100.0 * real'(multi_issue_cycles) / real'(multi_cycles);
        $display("utilization table: BG%0d Zc %0d rate 0.%03d, 2 resident: %0.1f%% (%0d of %0d cycles)%s", graph, zc, rate, ratio,
                 multi_issue_cycles, multi_cycles, ratio < 85.0 ? ", below 85%" : "");
        if (multi_cycles == 0) fail($sformatf("no cycles with two resident blocks of BG%0d Zc %0d", graph, zc));
      end
      $fclose(table_handle);
    end

    // Directed switch as a syndrome reaches zero
    if (!$test$plusargs("only=")) begin
      case_t pair[$];
      read_cases("zero_switch.txt", pair);
      zero_switch_case(pair);
      $display("context switch as the syndrome reached zero: directed case hit at try %0d", zero_switch_try);
      if (zero_switch_try < 0)
        fail($sformatf("the directed case saw no context switch as the syndrome reached zero in %0d tries", ZERO_SWITCH_TRIES));
    end

    // Deadline stop before the first layer
    if (!$test$plusargs("only=")) begin
      case_t pair[$];
      read_cases("abort_first.txt", pair);
      abort_first_case(pair);
      $display("deadline stop before the first layer: %0d blocks loaded as combined and reloaded reported neither flag, in %0d tries",
               unflagged_blocks, abort_first_tries);
      if (unflagged_blocks == 0) fail("no block loaded as combined and reloaded was stopped before its first layer with both flags clear");
    end

    // Held context
    if (!$test$plusargs("only=")) begin
      case_t pair[$];
      read_cases("hold.txt", pair);
      multi_cycles = 0;
      multi_issue_cycles = 0;
      hold_case(pair);
      ratio = (multi_cycles == 0) ? 0.0 : 100.0 * real'(multi_issue_cycles) / real'(multi_cycles);
      $display("utilization with one of 2 resident held: %0.1f%% (%0d of %0d cycles), no target", ratio, multi_issue_cycles, multi_cycles);
      $display("hold: %0d turns to the free context while it was ready, %0d to the held context while the free one was busy", free_turns, held_turns);
      if (free_turns == 0 || held_turns == 0) fail("the hold case gave no turns to one of its contexts while both were resident");
    end

    // Three layers in flight, where the write-back of the third one back
    // can still hold up the next layer
    if (!$test$plusargs("only=")) begin
      case_t deep[$];
      read_cases("deep.txt", deep);
      residents_max = CONTEXTS;
      deep_watch = 1'b1;
      hold_random = 1'b1;
      run_phase(deep, 1'b0);
      hold_random = 1'b0;
      deep_watch = 1'b0;
      @(negedge clk);
      for (int c = 0; c < CONTEXTS; c++) ctx_hold[c] = 1'b0;
      $display("three layers in flight: %0d picks with three earlier layers of the context in flight, %0d of them stalled", deep_picks,
               deep_stalls);
      if (deep_picks == 0) fail("no layer was picked with three earlier layers of its context in flight");
    end

    // Short BG2 layers, measured only
    if (short_layers.size() != 0) begin
      residents_max = 2;
      multi_cycles = 0;
      multi_issue_cycles = 0;
      run_phase(short_layers, 1'b0);
      ratio = (multi_cycles == 0) ? 0.0 : 100.0 * real'(multi_issue_cycles) / real'(multi_cycles);
      $display("utilization of BG2 Zc 96 at rate 1/3 with 2 resident: %0.1f%% (%0d of %0d cycles), no target", ratio, multi_issue_cycles,
               multi_cycles);
      if (multi_cycles == 0) fail("no cycles with two resident BG2 blocks");
    end

    // Reports lag the decision by two cycles, and every block has ended by now
    $display("layer cost reports: %0d checked against the model's rows, %0d layer decisions", reports, decides);
    if (reports == 0 || reports != decides) fail($sformatf("%0d layer reports for %0d layer decisions", reports, decides));
    $display("layer boundaries that switched context as a layer finished: %0d", early_switches);
    $display("context switches in the cycle a syndrome reached zero: %0d, in %0d blocks that matched the model", zero_switches, zero_switch_blocks);
    $display("blocks ending at the first possible layer: %0d, blocks failing at the cap after a late flip: %0d", first_blocks, cap_flip_blocks);
    $display("layers picked with a clear stall flag that stalled: %0d of %0d with exact counts, %0d of %0d with an estimate (no target)",
             clear_stalled[1], clear_layers[1], clear_stalled[0], clear_layers[0]);
    $display("layers taken by a context that kept the engine: %0d", repeated_picks);
    // Every directed case has run unless a single case was picked
    if (!$test$plusargs("only=")) begin
      if (zero_switch_blocks == 0) fail("no block saw a context switch in the cycle its syndrome reached zero");
      if (first_blocks == 0) fail("no block ended at the first possible layer");
      if (cap_flip_blocks == 0) fail("no block failed at the cap after a late flip");
      if (clear_layers[1] == 0) fail("no layer was picked with a clear stall flag from exact counts");
      if (clear_stalled[1] != 0) fail($sformatf("%0d layers picked with a clear stall flag from exact counts stalled", clear_stalled[1]));
      if (repeated_picks == 0) fail("no context kept the engine for a second layer");
    end
    if (errors == 0) $display("PASS tb_core: %0d blocks, %0d cycles", finished, cycle);
    else begin
      $display("FAIL tb_core: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
