// Context hand-over and bank contents, as proved on ly_ctx, and the neighbour rules the proof takes as given
module ly_ctx_fv_chk
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input owner_e owner[CONTEXTS],
    input logic resident[CONTEXTS],

    input logic load_we,
    input logic [CTX_W-1:0] load_ctx,
    input logic [APP_ADDR_W-1:0] load_addr,
    input logic [LANES-1:0][APP_W-1:0] load_data,
    input logic load_done,
    input dec_cfg_t load_cfg,
    input cb_t load_cb,

    input logic engine_start,
    input logic [CTX_W-1:0] engine_start_ctx,
    input dec_cfg_t engine_start_cfg,
    input logic engine_app_rd_en,
    input logic [CTX_W-1:0] engine_app_rd_ctx,
    input logic [APP_ADDR_W-1:0] engine_app_rd_addr,
    input logic [LANES-1:0][APP_W-1:0] engine_app_rd_data,
    input logic engine_app_wr_en,
    input logic [CTX_W-1:0] engine_app_wr_ctx,
    input logic [APP_ADDR_W-1:0] engine_app_wr_addr,
    input logic [LANES-1:0][APP_W-1:0] engine_app_wr_data,
    input logic engine_cn_rd_en,
    input logic [CTX_W-1:0] engine_cn_rd_ctx,
    input logic [CN_ADDR_W-1:0] engine_cn_rd_addr,
    input cn_rec_t [LANES-1:0] engine_cn_rd_data,
    input logic engine_cn_wr_en,
    input logic [CTX_W-1:0] engine_cn_wr_ctx,
    input logic [CN_ADDR_W-1:0] engine_cn_wr_addr,
    input cn_rec_t [LANES-1:0] engine_cn_wr_data,
    input logic engine_done,
    input logic [CTX_W-1:0] engine_done_ctx,

    input logic unload_rd_en,
    input logic [CTX_W-1:0] unload_rd_ctx,
    input logic [APP_ADDR_W-1:0] unload_rd_addr,
    input logic [LANES-1:0][APP_W-1:0] unload_rd_data,
    input cb_t unload_cb[CONTEXTS],
    input dec_cfg_t unload_cfg[CONTEXTS],
    input logic unload_release_valid,
    input logic [CTX_W-1:0] unload_release_ctx,
    input logic unload_release_evicted,

    input logic release_valid,
    input logic [CTX_W-1:0] release_ctx,
    input logic release_evicted
);

  localparam int unsigned APP_DEPTH = COLS_MAX * FOLD_MAX;
  localparam int unsigned CN_DEPTH = ROWS_MAX * FOLD_MAX;

  // Holder of each bank, from the hand-over events alone
  owner_e holder[CONTEXTS];
  cb_t saved_cb[CONTEXTS];
  dec_cfg_t saved_cfg[CONTEXTS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < CONTEXTS; b++) begin
      if (!rst_n) holder[b] <= OWN_LOADER;
      else if (load_done && load_ctx == CTX_W'(b)) holder[b] <= OWN_ENGINE;
      else if (engine_done && engine_done_ctx == CTX_W'(b)) holder[b] <= OWN_UNLOADER;
      else if (unload_release_valid && unload_release_ctx == CTX_W'(b)) holder[b] <= OWN_LOADER;
      if (load_done && load_ctx == CTX_W'(b)) begin
        saved_cb[b]  <= load_cb;
        saved_cfg[b] <= load_cfg;
      end
    end
  end

  // Neighbour rules
  load_done_from_loader :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> holder[load_ctx] == OWN_LOADER);
  engine_done_from_engine :
  assert property (@(posedge clk) disable iff (!rst_n) engine_done |-> holder[engine_done_ctx] == OWN_ENGINE);
  release_from_unloader :
  assert property (@(posedge clk) disable iff (!rst_n) unload_release_valid |-> holder[unload_release_ctx] == OWN_UNLOADER);

  // One owner per bank, the one the hand-overs name, and the fields saved with it
  for (genvar b = 0; b < CONTEXTS; b++) begin : g_bank
    owner_is_holder :
    assert property (@(posedge clk) disable iff (!rst_n) owner[b] == holder[b]);
    resident_is_engine :
    assert property (@(posedge clk) disable iff (!rst_n) resident[b] == (holder[b] == OWN_ENGINE));
    saved_cb_kept :
    assert property (@(posedge clk) disable iff (!rst_n) holder[b] != OWN_LOADER |-> unload_cb[b] == saved_cb[b]);
    saved_cfg_kept :
    assert property (@(posedge clk) disable iff (!rst_n) holder[b] != OWN_LOADER |-> unload_cfg[b] == saved_cfg[b]);
  end

  // Each load starts the engine once and each release is passed on once. A
  // load done sampled at the edge that ends a one-cycle reset is dropped by the
  // reset of the start register, so the sampled rst_n skips that edge.
  start_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && load_done |=> engine_start && engine_start_ctx == $past(
      load_ctx
  ) && engine_start_cfg == $past(
      load_cfg
  ));
  start_only_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) !load_done |=> !engine_start);
  release_passed_on :
  assert property (@(posedge clk) disable iff (!rst_n) unload_release_valid |=> release_valid && release_ctx == $past(
      unload_release_ctx
  ) && release_evicted == $past(
      unload_release_evicted
  ));
  release_only_once :
  assert property (@(posedge clk) disable iff (!rst_n) !unload_release_valid |=> !release_valid);

  // Words the holder last wrote, per bank and address
  logic app_known[CONTEXTS][APP_DEPTH];
  logic [LANES-1:0][APP_W-1:0] app_word[CONTEXTS][APP_DEPTH];
  logic cn_known[CONTEXTS][CN_DEPTH];
  cn_rec_t [LANES-1:0] cn_word[CONTEXTS][CN_DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < CONTEXTS; b++) begin
        for (int a = 0; a < APP_DEPTH; a++) app_known[b][a] <= 1'b0;
        for (int a = 0; a < CN_DEPTH; a++) cn_known[b][a] <= 1'b0;
      end
    end else begin
      if (load_we && holder[load_ctx] == OWN_LOADER && 32'(load_addr) < APP_DEPTH) begin
        app_known[load_ctx][load_addr] <= 1'b1;
        app_word[load_ctx][load_addr]  <= load_data;
      end
      if (engine_app_wr_en && holder[engine_app_wr_ctx] == OWN_ENGINE && 32'(engine_app_wr_addr) < APP_DEPTH) begin
        app_known[engine_app_wr_ctx][engine_app_wr_addr] <= 1'b1;
        app_word[engine_app_wr_ctx][engine_app_wr_addr]  <= engine_app_wr_data;
      end
      if (engine_cn_wr_en && holder[engine_cn_wr_ctx] == OWN_ENGINE && 32'(engine_cn_wr_addr) < CN_DEPTH) begin
        cn_known[engine_cn_wr_ctx][engine_cn_wr_addr] <= 1'b1;
        cn_word[engine_cn_wr_ctx][engine_cn_wr_addr]  <= engine_cn_wr_data;
      end
    end
  end

  // Reads by the holder of words it knows, checked when the data returns
  logic engine_app_check;
  logic engine_cn_check;
  logic unload_check;
  logic [LANES-1:0][APP_W-1:0] engine_app_expect;
  cn_rec_t [LANES-1:0] engine_cn_expect;
  logic [LANES-1:0][APP_W-1:0] unload_expect;

  // Known bits and words at the read addresses, by compare over the bank's
  // depth, since an address can pass it
  logic engine_app_known;
  logic engine_cn_known;
  logic unload_known;
  logic [LANES-1:0][APP_W-1:0] engine_app_word;
  cn_rec_t [LANES-1:0] engine_cn_word;
  logic [LANES-1:0][APP_W-1:0] unload_word;

  always_comb begin
    engine_app_known = 1'b0;
    engine_cn_known = 1'b0;
    unload_known = 1'b0;
    engine_app_word = '0;
    for (int l = 0; l < LANES; l++) engine_cn_word[l] = '0;
    unload_word = '0;
    for (int a = 0; a < APP_DEPTH; a++) begin
      if (engine_app_rd_addr == APP_ADDR_W'(a)) begin
        engine_app_known = app_known[engine_app_rd_ctx][a];
        engine_app_word = app_word[engine_app_rd_ctx][a];
      end
      if (unload_rd_addr == APP_ADDR_W'(a)) begin
        unload_known = app_known[unload_rd_ctx][a];
        unload_word = app_word[unload_rd_ctx][a];
      end
    end
    for (int a = 0; a < CN_DEPTH; a++) begin
      if (engine_cn_rd_addr == CN_ADDR_W'(a)) begin
        engine_cn_known = cn_known[engine_cn_rd_ctx][a];
        engine_cn_word = cn_word[engine_cn_rd_ctx][a];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_app_check <= 1'b0;
      engine_cn_check <= 1'b0;
      unload_check <= 1'b0;
    end else begin
      engine_app_check <= engine_app_rd_en && 32'(engine_app_rd_addr) < APP_DEPTH && holder[engine_app_rd_ctx] == OWN_ENGINE
          && engine_app_known;
      engine_cn_check <= engine_cn_rd_en && 32'(engine_cn_rd_addr) < CN_DEPTH && holder[engine_cn_rd_ctx] == OWN_ENGINE
          && engine_cn_known;
      unload_check <= unload_rd_en && 32'(unload_rd_addr) < APP_DEPTH && holder[unload_rd_ctx] == OWN_UNLOADER
          && unload_known;
    end
    if (engine_app_rd_en && 32'(engine_app_rd_addr) < APP_DEPTH) engine_app_expect <= engine_app_word;
    if (engine_cn_rd_en && 32'(engine_cn_rd_addr) < CN_DEPTH) engine_cn_expect <= engine_cn_word;
    if (unload_rd_en && 32'(unload_rd_addr) < APP_DEPTH) unload_expect <= unload_word;
  end

  engine_gets_app_word :
  assert property (@(posedge clk) disable iff (!rst_n) engine_app_check |-> engine_app_rd_data == engine_app_expect);
  engine_gets_cn_word :
  assert property (@(posedge clk) disable iff (!rst_n) engine_cn_check |-> engine_cn_rd_data == engine_cn_expect);
  unloader_gets_app_word :
  assert property (@(posedge clk) disable iff (!rst_n) unload_check |-> unload_rd_data == unload_expect);

endmodule

bind ly_ctx ly_ctx_fv_chk u_ly_ctx_fv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .owner(owner),
    .resident(ctl.resident),
    .load_we(load.we),
    .load_ctx(load_bank),
    .load_addr(load.addr),
    .load_data(load.data),
    .load_done(load.done),
    .load_cfg(load.cfg),
    .load_cb(load.cb),
    .engine_start(engine.start),
    .engine_start_ctx(engine.start_ctx),
    .engine_start_cfg(engine.start_cfg),
    .engine_app_rd_en(engine.app_rd_en),
    .engine_app_rd_ctx(engine.app_rd_ctx),
    .engine_app_rd_addr(engine.app_rd_addr),
    .engine_app_rd_data(engine.app_rd_data),
    .engine_app_wr_en(engine.app_wr_en),
    .engine_app_wr_ctx(engine.app_wr_ctx),
    .engine_app_wr_addr(engine.app_wr_addr),
    .engine_app_wr_data(engine.app_wr_data),
    .engine_cn_rd_en(engine.cn_rd_en),
    .engine_cn_rd_ctx(engine.cn_rd_ctx),
    .engine_cn_rd_addr(engine.cn_rd_addr),
    .engine_cn_rd_data(engine.cn_rd_data),
    .engine_cn_wr_en(engine.cn_wr_en),
    .engine_cn_wr_ctx(engine.cn_wr_ctx),
    .engine_cn_wr_addr(engine.cn_wr_addr),
    .engine_cn_wr_data(engine.cn_wr_data),
    .engine_done(engine.done),
    .engine_done_ctx(engine.done_ctx),
    .unload_rd_en(unload.rd_en),
    .unload_rd_ctx(unload.rd_ctx),
    .unload_rd_addr(unload.rd_addr),
    .unload_rd_data(unload.rd_data),
    .unload_cb(unload.cb),
    .unload_cfg(unload.cfg),
    .unload_release_valid(unload.release_valid),
    .unload_release_ctx(unload.release_ctx),
    .unload_release_evicted(unload.release_evicted),
    .release_valid(ctl.release_valid),
    .release_ctx(ctl.release_ctx),
    .release_evicted(ctl.release_evicted)
);
