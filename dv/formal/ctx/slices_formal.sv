// Proof harness: two engine slices behind one load bus. Each slice takes only the columns and markers of its
// own global contexts, and every column reaches its bank while the loader owns that bank.
module slices_formal
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,

    // Free choices of the loader and the scheduler, new in every cycle
    input logic load_we,
    input logic [GCTX_W-1:0] load_ctx,
    input logic [APP_ADDR_W-1:0] load_addr,
    input logic [LANES-1:0][APP_W-1:0] load_data,
    input logic load_done,
    input dec_cfg_t load_cfg,
    input cb_t load_cb,
    input logic ctx_abort[CTX_ALL],
    input logic ctx_evict[CTX_ALL],
    input logic ctx_hold[CTX_ALL]
);

  ly_load_if load ();

  logic rst_n;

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
  end

  // Slices, with their engines and unloads standing in as free sources
  logic release_valid[ENGINES];
  logic [GCTX_W-1:0] release_ctx[ENGINES];
  logic layer_valid[ENGINES];
  logic [GCTX_W-1:0] layer_ctx[ENGINES];

  for (genvar s = 0; s < ENGINES; s++) begin : g_slice
    logic abort[CONTEXTS];
    logic evict[CONTEXTS];
    logic hold[CONTEXTS];
    logic resident[CONTEXTS];
    logic release_evicted;
    logic [LAYER_COST_W-1:0] layer_cost;
    logic ev_busy;
    logic ev_issue;
    logic ev_multi;
    logic ev_multi_issue;
    ly_result_if result ();
    ly_hd_if hd ();
    ly_pcrc_if pcrc ();

    always_comb begin
      for (int b = 0; b < CONTEXTS; b++) begin
        abort[b] = ctx_abort[s*CONTEXTS+b];
        evict[b] = ctx_evict[s*CONTEXTS+b];
        hold[b]  = ctx_hold[s*CONTEXTS+b];
      end
    end

    ly_slice #(
        .SLICE(s)
    ) u_slice (
        .clk(clk),
        .rst_n(rst_n),
        .load(load),
        .ctx_abort(abort),
        .ctx_evict(evict),
        .ctx_hold(hold),
        .ctx_resident(resident),
        .release_valid(release_valid[s]),
        .release_ctx(release_ctx[s]),
        .release_evicted(release_evicted),
        .layer_valid(layer_valid[s]),
        .layer_ctx(layer_ctx[s]),
        .layer_cost(layer_cost),
        .ev_busy(ev_busy),
        .ev_issue(ev_issue),
        .ev_multi(ev_multi),
        .ev_multi_issue(ev_multi_issue),
        .result(result),
        .hd(hd),
        .pcrc(pcrc)
    );
  end

  // Contexts the loader holds, as the scheduler tells it: every one after reset, none from its load done
  // until the slice reports its release
  logic loader_holds[CTX_ALL];

  always_ff @(posedge clk) begin
    for (int g = 0; g < CTX_ALL; g++) begin
      if (!rst_n) begin
        loader_holds[g] <= 1'b1;
      end else if (load_done && load_ctx == GCTX_W'(g)) begin
        loader_holds[g] <= 1'b0;
      end else begin
        for (int s = 0; s < ENGINES; s++) begin
          if (release_valid[s] && release_ctx[s] == GCTX_W'(g)) loader_holds[g] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (!rst_n) assume (!load_we && !load_done);
    if (load_we) assume (32'(load_ctx) < CTX_ALL && loader_holds[load_ctx] && 32'(load_addr) < COLS_MAX * FOLD_MAX);
    if (load_done) assume (32'(load_ctx) < CTX_ALL && loader_holds[load_ctx]);
  end

  // The bus as it was one cycle ago
  logic bus_we;
  logic bus_done;
  logic [GCTX_W-1:0] bus_ctx;
  logic [APP_ADDR_W-1:0] bus_addr;
  logic [LANES-1:0][APP_W-1:0] bus_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_we   <= 1'b0;
      bus_done <= 1'b0;
    end else begin
      bus_we   <= load_we;
      bus_done <= load_done;
    end
    bus_ctx  <= load_ctx;
    bus_addr <= load_addr;
    bus_data <= load_data;
  end

  for (genvar s = 0; s < ENGINES; s++) begin : g_check
    // An engine reports done only for a bank it owns, and the unload releases only its own
    always_comb begin
      if (!rst_n) assume (!g_slice[s].u_slice.core_bank.done && !g_slice[s].u_slice.core_unload.release_valid);
      if (g_slice[s].u_slice.core_bank.done) assume (g_slice[s].u_slice.u_ctx.owner[g_slice[s].u_slice.core_bank.done_ctx] == OWN_ENGINE);
      if (g_slice[s].u_slice.core_unload.release_valid) begin
        assume (g_slice[s].u_slice.u_ctx.owner[g_slice[s].u_slice.core_unload.release_ctx] == OWN_UNLOADER);
      end
    end

    for (genvar b = 0; b < CONTEXTS; b++) begin : g_bank
      localparam logic [GCTX_W-1:0] GLOBAL = GCTX_W'(s * CONTEXTS + b);

      logic column_in;
      logic marker_in;
      logic bank_write;
      logic marker_due;
      logic release_due;
      owner_e owner;

      assign column_in = g_slice[s].u_slice.bank_load.we && g_slice[s].u_slice.u_ctx.load_bank == CTX_W'(b);
      assign marker_in = g_slice[s].u_slice.bank_load.done && g_slice[s].u_slice.u_ctx.load_bank == CTX_W'(b);
      assign bank_write = g_slice[s].u_slice.u_ctx.g_bank[b].loader_write;
      assign owner = g_slice[s].u_slice.u_ctx.owner[b];
      assign marker_due = marker_in;
      assign release_due = g_slice[s].u_slice.u_ctx.release_valid_q && g_slice[s].u_slice.u_ctx.release_ctx_q == CTX_W'(b);

      always @(posedge clk) begin
        if (rst_n) begin
          // Each column and marker of this global context reaches this bank one cycle later, and no other does
          assert (bank_write == (bus_we && bus_ctx == GLOBAL));
          assert (marker_in == (bus_done && bus_ctx == GLOBAL));
          if (bank_write) begin
            assert (g_slice[s].u_slice.bank_load.addr == bus_addr);
            assert (g_slice[s].u_slice.bank_load.data == bus_data);
          end

          // No column or marker reaches a bank that the loader does not own
          if (column_in) assert (owner == OWN_LOADER);
          if (marker_in) assert (owner == OWN_LOADER);

          // Induction invariants: the loader's view of the bank against its owner
          if (loader_holds[GLOBAL]) assert (owner == OWN_LOADER && !marker_due && !release_due);
          if (owner == OWN_LOADER && !loader_holds[GLOBAL]) assert (marker_due || release_due);
          if (release_due) assert (owner == OWN_LOADER);
        end
      end
    end

    // A slice reports only its own global contexts
    always @(posedge clk) begin
      if (rst_n) begin
        if (release_valid[s]) assert (32'(release_ctx[s]) / CONTEXTS == s);
        if (layer_valid[s]) assert (32'(layer_ctx[s]) / CONTEXTS == s);
      end
    end
  end

  // A context reloaded after its release, on the second slice
  logic reloaded;

  always_ff @(posedge clk) begin
    if (!rst_n) reloaded <= 1'b0;
    else if (release_valid[ENGINES-1]) reloaded <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (reloaded && bus_we && 32'(bus_ctx) / CONTEXTS == ENGINES - 1 && bus_ctx == release_ctx[ENGINES-1]);
      // A column for the second slice's last bank while its first bank is with the unload
      cover (g_check[ENGINES-1].g_bank[CONTEXTS-1].bank_write && g_slice[ENGINES-1].u_slice.u_ctx.owner[0] == OWN_UNLOADER);
    end
  end

endmodule
