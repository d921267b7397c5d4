// Context banks: per context an APP RAM (two-port) and a check-node RAM (one-port,
// behind a shared write queue), the saved code-block fields and the bank's owner. A bank belongs to the loader until load done, then
// to the engine until decoding ends, then to the unloader until it is released.
// Every RAM port is routed to the current owner only, by the context tag of each access.
module ly_ctx
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ly_load_if.dst load,
    ly_slice_ctl_if.core ctl,
    ly_core_bank_if.banks engine,
    ly_core_unload_if.banks unload
);

  localparam int unsigned APP_DEPTH = COLS_MAX * FOLD_MAX;
  localparam int unsigned CN_DEPTH = ROWS_MAX * FOLD_MAX;

  owner_e owner[CONTEXTS];
  logic stop_request[CONTEXTS];
  logic evict_request[CONTEXTS];
  cb_t saved_cb[CONTEXTS];
  dec_cfg_t saved_cfg[CONTEXTS];

  logic [LANES-1:0][APP_W-1:0] app_rd_data[CONTEXTS];
  cn_rec_t [LANES-1:0] cn_rd_data[CONTEXTS];
  logic [CTX_W-1:0] engine_app_ctx_q;
  logic [CTX_W-1:0] engine_cn_ctx_q;
  logic [CTX_W-1:0] unload_ctx_q;

  logic [CONTEXTS-1:0] cn_wait;
  logic [CONTEXTS-1:0] cn_drained;
  logic cn_queue_load;
  logic cn_queue_drain;
  logic cn_queued_q;
  logic [CTX_W-1:0] cn_queue_ctx_q;
  logic [CN_ADDR_W-1:0] cn_queue_addr_q;
  cn_rec_t [LANES-1:0] cn_queue_data_q;

  logic release_valid_q;
  logic [CTX_W-1:0] release_ctx_q;
  logic release_evicted_q;

  // The slice hands us its local bank index in the low bits of the load's context
  logic [CTX_W-1:0] load_bank;

  assign load_bank = CTX_W'(load.ctx);

  // Banks
  for (genvar bank = 0; bank < CONTEXTS; bank++) begin : g_bank
    logic app_rd_en;
    logic [APP_ADDR_W-1:0] app_rd_addr;
    logic app_wr_en;
    logic [APP_ADDR_W-1:0] app_wr_addr;
    logic [LANES-1:0][APP_W-1:0] app_wr_data;
    logic loader_write;
    logic engine_write;
    logic engine_read;
    logic unload_read;
    logic cn_read;
    logic cn_write;
    logic cn_drain;
    logic cn_en;
    logic cn_we;
    logic [CN_ADDR_W-1:0] cn_addr;
    cn_rec_t [LANES-1:0] cn_wr_data;

    assign loader_write = load.we && load_bank == CTX_W'(bank) && owner[bank] == OWN_LOADER;
    assign engine_write = engine.app_wr_en && engine.app_wr_ctx == CTX_W'(bank) && owner[bank] == OWN_ENGINE;
    assign engine_read = engine.app_rd_en && engine.app_rd_ctx == CTX_W'(bank) && owner[bank] == OWN_ENGINE;
    assign unload_read = unload.rd_en && unload.rd_ctx == CTX_W'(bank) && owner[bank] == OWN_UNLOADER;

    assign app_wr_en = loader_write || engine_write;
    assign app_wr_addr = loader_write ? load.addr : engine.app_wr_addr;
    assign app_wr_data = loader_write ? load.data : engine.app_wr_data;
    assign app_rd_en = engine_read || unload_read;
    assign app_rd_addr = unload_read ? unload.rd_addr : engine.app_rd_addr;

    ly_ram_1r1w #(
        .WIDTH(LANES * APP_W),
        .DEPTH(APP_DEPTH),
        // The engine never reads a word with a write-back still owed
        .HOLD_READ(1'b0),
        .READ_OLD(1'b0),
        .COLLIDE(1'b0)
    ) u_app (
        .clk(clk),
        .rd_en(app_rd_en),
        .rd_addr(app_rd_addr),
        .rd_data(app_rd_data[bank]),
        .wr_en(app_wr_en),
        .wr_addr(app_wr_addr),
        .wr_data(app_wr_data)
    );

    // The queued write goes in once its bank is free, and a new write meeting a
    // read or the queued write takes the queue
    assign cn_read = engine.cn_rd_en && engine.cn_rd_ctx == CTX_W'(bank) && owner[bank] == OWN_ENGINE;
    assign cn_write = engine.cn_wr_en && engine.cn_wr_ctx == CTX_W'(bank) && owner[bank] == OWN_ENGINE;
    assign cn_drain = cn_queued_q && cn_queue_ctx_q == CTX_W'(bank) && !cn_read;
    assign cn_wait[bank] = cn_write && (cn_read || cn_drain);
    assign cn_drained[bank] = cn_drain;

    assign cn_en = cn_read || cn_drain || cn_write;
    assign cn_we = !cn_read;
    assign cn_addr = cn_read ? engine.cn_rd_addr : cn_drain ? cn_queue_addr_q : engine.cn_wr_addr;
    assign cn_wr_data = cn_drain ? cn_queue_data_q : engine.cn_wr_data;

    ly_ram_1rw #(
        .WIDTH(LANES * CN_REC_W),
        .DEPTH(CN_DEPTH),
        .HOLD_READ(1'b0)
    ) u_cn (
        .clk(clk),
        .en(cn_en),
        .we(cn_we),
        .addr(cn_addr),
        .wr_data(cn_wr_data),
        .rd_data(cn_rd_data[bank])
    );
  end

  // Check-node write queue
  //
  // The CN RAMs are one-port and a read always goes first, so a write that meets
  // a read of its bank waits here for the bank's next free cycle. One record serves
  // every bank, because a bank's reads are at least a pass apart, and the checker
  // asserts that it never overflows.
  assign cn_queue_load = |cn_wait;
  assign cn_queue_drain = |cn_drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cn_queued_q <= 1'b0;
    end else if (cn_queue_load) begin
      cn_queued_q <= 1'b1;
    end else if (cn_queue_drain) begin
      cn_queued_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cn_queue_load) begin
      cn_queue_ctx_q  <= engine.cn_wr_ctx;
      cn_queue_addr_q <= engine.cn_wr_addr;
      cn_queue_data_q <= engine.cn_wr_data;
    end
  end

  // Read data back to whoever asked, one cycle later
  always_ff @(posedge clk) begin
    if (engine.app_rd_en) engine_app_ctx_q <= engine.app_rd_ctx;
    if (engine.cn_rd_en) engine_cn_ctx_q <= engine.cn_rd_ctx;
    if (unload.rd_en) unload_ctx_q <= unload.rd_ctx;
  end

  assign engine.app_rd_data = app_rd_data[engine_app_ctx_q];
  assign engine.cn_rd_data = cn_rd_data[engine_cn_ctx_q];
  assign unload.rd_data = app_rd_data[unload_ctx_q];

  // Owners and stop requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < CONTEXTS; bank++) begin
        owner[bank] <= OWN_LOADER;
        stop_request[bank] <= 1'b0;
        evict_request[bank] <= 1'b0;
      end
    end else begin
      for (int bank = 0; bank < CONTEXTS; bank++) begin
        if (load.done && load_bank == CTX_W'(bank)) begin
          owner[bank] <= OWN_ENGINE;
          stop_request[bank] <= 1'b0;
          evict_request[bank] <= 1'b0;
        end else if (owner[bank] == OWN_ENGINE) begin
          // A deadline abort outranks an eviction, because its code block fails either way
          if (ctl.abort[bank] || ctl.evict[bank]) stop_request[bank] <= 1'b1;
          if (ctl.abort[bank]) evict_request[bank] <= 1'b0;
          else if (ctl.evict[bank] && !stop_request[bank]) evict_request[bank] <= 1'b1;
        end
        if (engine.done && engine.done_ctx == CTX_W'(bank)) owner[bank] <= OWN_UNLOADER;
        if (unload.release_valid && unload.release_ctx == CTX_W'(bank)) owner[bank] <= OWN_LOADER;
      end
    end
  end

  // Saved code-block fields, needed from load done until release
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < CONTEXTS; bank++) begin
      if (load.done && load_bank == CTX_W'(bank)) begin
        saved_cb[bank]  <= load.cb;
        saved_cfg[bank] <= load.cfg;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine.start <= 1'b0;
    end else begin
      engine.start <= load.done;
    end
  end

  always_ff @(posedge clk) begin
    if (load.done) begin
      engine.start_ctx <= load_bank;
      engine.start_cfg <= load.cfg;
    end
  end

  always_comb begin
    for (int bank = 0; bank < CONTEXTS; bank++) begin
      engine.stop[bank] = stop_request[bank];
      engine.evict[bank] = evict_request[bank];
      unload.cb[bank] = saved_cb[bank];
      unload.cfg[bank] = saved_cfg[bank];
      ctl.resident[bank] = owner[bank] == OWN_ENGINE;
    end
  end

  // Release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_ctx_q <= '0;
      release_evicted_q <= 1'b0;
    end else begin
      release_valid_q <= unload.release_valid;
      release_ctx_q <= unload.release_ctx;
      release_evicted_q <= unload.release_evicted;
    end
  end

  assign ctl.release_valid = release_valid_q;
  assign ctl.release_ctx = release_ctx_q;
  assign ctl.release_evicted = release_evicted_q;

endmodule
