// Proof harness: ly_ctx hands every bank to exactly one owner at a time and gives back what was saved in it
module ctx_formal
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,

    // Free choices of the loader, engine, unloader and scheduler, new in every cycle
    input logic load_we,
    input logic [CTX_W-1:0] load_ctx,
    input logic [APP_ADDR_W-1:0] load_addr,
    input logic [LANES-1:0][APP_W-1:0] load_data,
    input logic load_done,
    input dec_cfg_t load_cfg,
    input cb_t load_cb,
    input logic app_rd_en,
    input logic [CTX_W-1:0] app_rd_ctx,
    input logic [APP_ADDR_W-1:0] app_rd_addr,
    input logic app_wr_en,
    input logic [CTX_W-1:0] app_wr_ctx,
    input logic [APP_ADDR_W-1:0] app_wr_addr,
    input logic [LANES-1:0][APP_W-1:0] app_wr_data,
    input logic cn_rd_en,
    input logic [CTX_W-1:0] cn_rd_ctx,
    input logic [CN_ADDR_W-1:0] cn_rd_addr,
    input logic cn_wr_en,
    input logic [CTX_W-1:0] cn_wr_ctx,
    input logic [CN_ADDR_W-1:0] cn_wr_addr,
    input cn_rec_t [LANES-1:0] cn_wr_data,
    input logic engine_done,
    input logic [CTX_W-1:0] engine_done_ctx,
    input logic unload_rd_en,
    input logic [CTX_W-1:0] unload_rd_ctx,
    input logic [APP_ADDR_W-1:0] unload_rd_addr,
    input logic release_valid,
    input logic [CTX_W-1:0] release_ctx,
    input logic release_evicted,
    input logic abort[CONTEXTS],
    input logic evict[CONTEXTS],
    input logic [CTX_W-1:0] watch_pick,
    input logic [APP_ADDR_W-1:0] watch_app_pick,
    input logic [CN_ADDR_W-1:0] watch_cn_pick
);

  localparam int unsigned APP_DEPTH = COLS_MAX * FOLD_MAX;
  localparam int unsigned CN_DEPTH = ROWS_MAX * FOLD_MAX;

  ly_load_if load ();
  ly_slice_ctl_if ctl ();
  ly_core_bank_if engine ();
  ly_core_unload_if unload ();

  logic rst_n;

  ly_ctx dut (
      .clk(clk),
      .rst_n(rst_n),
      .load(load),
      .ctl(ctl),
      .engine(engine),
      .unload(unload)
  );

  // Reset in the first cycle only
  logic [1:0] cycle = '0;
  assign rst_n = cycle != '0;

  always_ff @(posedge clk) begin
    if (cycle != '1) cycle <= cycle + 1'b1;
  end

  always_comb begin
    load.we = load_we;
    load.ctx = load_ctx;
    load.addr = load_addr;
    load.data = load_data;
    load.done = load_done;
    load.cfg = load_cfg;
    load.cb = load_cb;
    engine.app_rd_en = app_rd_en;
    engine.app_rd_ctx = app_rd_ctx;
    engine.app_rd_addr = app_rd_addr;
    engine.app_wr_en = app_wr_en;
    engine.app_wr_ctx = app_wr_ctx;
    engine.app_wr_addr = app_wr_addr;
    engine.app_wr_data = app_wr_data;
    engine.cn_rd_en = cn_rd_en;
    engine.cn_rd_ctx = cn_rd_ctx;
    engine.cn_rd_addr = cn_rd_addr;
    engine.cn_wr_en = cn_wr_en;
    engine.cn_wr_ctx = cn_wr_ctx;
    engine.cn_wr_addr = cn_wr_addr;
    engine.cn_wr_data = cn_wr_data;
    engine.done = engine_done;
    engine.done_ctx = engine_done_ctx;
    unload.rd_en = unload_rd_en;
    unload.rd_ctx = unload_rd_ctx;
    unload.rd_addr = unload_rd_addr;
    unload.release_valid = release_valid;
    unload.release_ctx = release_ctx;
    unload.release_evicted = release_evicted;
    for (int b = 0; b < CONTEXTS; b++) begin
      ctl.abort[b] = abort[b];
      ctl.evict[b] = evict[b];
    end
  end

  // Who holds each bank, from the hand-over events alone
  owner_e holder[CONTEXTS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < CONTEXTS; b++) begin
      if (!rst_n) holder[b] <= OWN_LOADER;
      else if (load_done && load_ctx == CTX_W'(b)) holder[b] <= OWN_ENGINE;
      else if (engine_done && engine_done_ctx == CTX_W'(b)) holder[b] <= OWN_UNLOADER;
      else if (release_valid && release_ctx == CTX_W'(b)) holder[b] <= OWN_LOADER;
    end
  end

  // Neighbour rules. Reads and writes may still name any bank at any time, so the gating by owner is what
  // keeps a bank's words.
  always_comb begin
    if (!rst_n) assume (!load_done && !engine_done && !release_valid);
    if (load_done) assume (holder[load_ctx] == OWN_LOADER);
    if (engine_done) assume (holder[engine_done_ctx] == OWN_ENGINE);
    if (release_valid) assume (holder[release_ctx] == OWN_UNLOADER);
    assume (32'(load_addr) < APP_DEPTH);
    assume (32'(app_rd_addr) < APP_DEPTH);
    assume (32'(app_wr_addr) < APP_DEPTH);
    assume (32'(unload_rd_addr) < APP_DEPTH);
    assume (32'(cn_rd_addr) < CN_DEPTH);
    assume (32'(cn_wr_addr) < CN_DEPTH);
  end

  // The engine's own rules for the CN write queue, which the bound checker asserts
  // in simulation: the queue never overflows, and no read meets a queued write of
  // its own word
  always_comb begin
    if (rst_n) begin
      assume (!(dut.cn_queue_load && dut.cn_queued_q && !dut.cn_queue_drain));
      if (cn_rd_en && dut.cn_queued_q && cn_rd_ctx == dut.cn_queue_ctx_q) assume (cn_rd_addr != dut.cn_queue_addr_q);
    end
  end

  // One watched bank and address, picked by the solver in reset and held
  logic [CTX_W-1:0] watch;
  logic [APP_ADDR_W-1:0] watch_app;
  logic [CN_ADDR_W-1:0] watch_cn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= watch_pick;
      watch_app <= watch_app_pick;
      watch_cn <= watch_cn_pick;
    end
  end

  // The RAM stand-ins keep the watched addresses
  for (genvar b = 0; b < CONTEXTS; b++) begin : g_watch
    always_comb begin
      assume (dut.g_bank[b].u_app.watch_addr == watch_app);
      assume (dut.g_bank[b].u_cn.watch_addr == watch_cn);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (32'(watch) < CONTEXTS);
      assume (32'(watch_app) < APP_DEPTH);
      assume (32'(watch_cn) < CN_DEPTH);
    end
  end

  // Last words the holder wrote at the watched addresses
  logic app_known;
  logic [LANES-1:0][APP_W-1:0] app_word;
  logic cn_known;
  cn_rec_t [LANES-1:0] cn_word;
  logic loader_writes;
  logic engine_app_writes;
  logic engine_cn_writes;

  assign loader_writes = load_we && load_ctx == watch && load_addr == watch_app && holder[watch] == OWN_LOADER;
  assign engine_app_writes = app_wr_en && app_wr_ctx == watch && app_wr_addr == watch_app && holder[watch] == OWN_ENGINE;
  assign engine_cn_writes = cn_wr_en && cn_wr_ctx == watch && cn_wr_addr == watch_cn && holder[watch] == OWN_ENGINE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      app_known <= 1'b0;
      cn_known  <= 1'b0;
    end else begin
      if (loader_writes) begin
        app_known <= 1'b1;
        app_word  <= load_data;
      end else if (engine_app_writes) begin
        app_known <= 1'b1;
        app_word  <= app_wr_data;
      end
      if (engine_cn_writes) begin
        cn_known <= 1'b1;
        cn_word  <= cn_wr_data;
      end
    end
  end

  // The watched CN word waits in the write queue
  logic cn_watch_queued;

  assign cn_watch_queued = dut.cn_queued_q && dut.cn_queue_ctx_q == watch && dut.cn_queue_addr_q == watch_cn;

  // Cover context
  logic app_by_loader;
  logic switched;
  logic reloaded;
  logic cn_via_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      app_by_loader <= 1'b0;
      switched <= 1'b0;
      reloaded <= 1'b0;
      cn_via_queue <= 1'b0;
    end else begin
      if (cn_watch_queued) cn_via_queue <= 1'b1;
      if (loader_writes) app_by_loader <= 1'b1;
      else if (engine_app_writes) app_by_loader <= 1'b0;
      if (loader_writes || engine_app_writes || engine_cn_writes) switched <= 1'b0;
      else if ((app_wr_en && app_wr_ctx != watch) || (cn_wr_en && cn_wr_ctx != watch)) switched <= 1'b1;
      if (release_valid && release_ctx == watch) reloaded <= 1'b1;
    end
  end

  // Reads of the watched words by the holder, checked when the data returns
  logic engine_app_check;
  logic engine_cn_check;
  logic unload_check;
  logic [LANES-1:0][APP_W-1:0] app_expect;
  cn_rec_t [LANES-1:0] cn_expect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_app_check <= 1'b0;
      engine_cn_check <= 1'b0;
      unload_check <= 1'b0;
    end else begin
      engine_app_check <= app_rd_en && app_rd_ctx == watch && app_rd_addr == watch_app && holder[watch] == OWN_ENGINE && app_known;
      engine_cn_check <= cn_rd_en && cn_rd_ctx == watch && cn_rd_addr == watch_cn && holder[watch] == OWN_ENGINE && cn_known;
      unload_check <= unload_rd_en && unload_rd_ctx == watch && unload_rd_addr == watch_app && holder[watch] == OWN_UNLOADER && app_known;
    end
    app_expect <= app_word;
    cn_expect  <= cn_word;
  end

  // Fields saved at load done, and the hand-overs that should follow one cycle later
  cb_t saved_cb[CONTEXTS];
  dec_cfg_t saved_cfg[CONTEXTS];
  logic start_due;
  logic [CTX_W-1:0] start_ctx_due;
  dec_cfg_t start_cfg_due;
  logic release_due;
  logic [CTX_W-1:0] release_ctx_due;
  logic release_evicted_due;

  always_ff @(posedge clk) begin
    for (int b = 0; b < CONTEXTS; b++) begin
      if (load_done && load_ctx == CTX_W'(b)) begin
        saved_cb[b]  <= load_cb;
        saved_cfg[b] <= load_cfg;
      end
    end
    if (!rst_n) begin
      start_due   <= 1'b0;
      release_due <= 1'b0;
    end else begin
      start_due   <= load_done;
      release_due <= release_valid;
    end
    start_ctx_due <= load_ctx;
    start_cfg_due <= load_cfg;
    release_ctx_due <= release_ctx;
    release_evicted_due <= release_evicted;
  end

  // Induction invariants: the watched words match what the holder wrote, and a
  // CN word still in the write queue matches there

  for (genvar b = 0; b < CONTEXTS; b++) begin : g_word
    always @(posedge clk) begin
      if (rst_n && watch == CTX_W'(b)) begin
        if (app_known) assert (dut.g_bank[b].u_app.word == app_word);
        if (cn_known && cn_watch_queued) assert (dut.cn_queue_data_q == cn_word);
        else if (cn_known) assert (dut.g_bank[b].u_cn.word == cn_word);
      end
    end
  end

  // The properties
  always @(posedge clk) begin
    if (rst_n) begin
      // Exactly one owner per bank, the one the hand-overs name
      for (int b = 0; b < CONTEXTS; b++) begin
        assert (dut.owner[b] == holder[b]);
        assert (ctl.resident[b] == (holder[b] == OWN_ENGINE));
      end

      // Each load starts the engine once, and each release is passed on once
      assert (engine.start == start_due);
      if (start_due) begin
        assert (engine.start_ctx == start_ctx_due);
        assert (engine.start_cfg == start_cfg_due);
      end
      assert (ctl.release_valid == release_due);
      if (release_due) begin
        assert (ctl.release_ctx == release_ctx_due);
        assert (ctl.release_evicted == release_evicted_due);
      end

      // Saved fields come back unchanged until the bank is released
      for (int b = 0; b < CONTEXTS; b++) begin
        if (holder[b] != OWN_LOADER) begin
          assert (unload.cb[b] == saved_cb[b]);
          assert (unload.cfg[b] == saved_cfg[b]);
        end
      end

      // Words come back as their owner last wrote them
      if (engine_app_check) assert (engine.app_rd_data == app_expect);
      if (engine_cn_check) assert (engine.cn_rd_data == cn_expect);
      if (unload_check) assert (unload.rd_data == app_expect);

      cover (engine_app_check && app_by_loader && switched);
      cover (unload_check && !app_by_loader);
      cover (engine_cn_check && switched);
      cover (engine_cn_check && cn_via_queue && !cn_watch_queued);
      cover (engine_app_check && app_by_loader && reloaded);
    end
  end

endmodule
