// Assertions for ly_ldpc: hazards, write-back accounting and saturation
module ly_ldpc_chk
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
  import ly_bg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic issue,
    // verilator lint_off UNUSEDSIGNAL
    input edge_tag_t d_tag,
    // verilator lint_on UNUSEDSIGNAL
    input logic [APP_ADDR_W-1:0] d_addr,
    input logic app_wr_en,
    input logic [CTX_W-1:0] app_wr_ctx,
    input logic [APP_ADDR_W-1:0] app_wr_addr,
    input logic [LANES-1:0][APP_W-1:0] app_wr_data,
    input logic done,
    input logic [CTX_W-1:0] done_ctx,
    input logic layer_valid,
    input logic [CTX_W-1:0] layer_ctx,
    input logic active[CONTEXTS],
    input logic decide,
    input logic [CTX_W-1:0] pick,
    input logic [CONTEXTS-1:0] ready,
    input logic [CONTEXTS-1:0] waits,
    input logic pick_again,
    input logic bg2[CONTEXTS],
    input logic [ROW_W-1:0] layers[CONTEXTS],
    input logic [ROW_W-1:0] layer[CONTEXTS],
    input logic d_valid,
    input logic advance,
    input logic [ROW_W-1:0] lag_layer[CONTEXTS],
    input logic [ROW_W-1:0] lag2_layer[CONTEXTS],
    input logic [ROW_W-1:0] lag3_layer[CONTEXTS],
    input logic lag_known[CONTEXTS],
    input logic lag2_known[CONTEXTS],
    input logic lag3_known[CONTEXTS],
    input logic hold[CONTEXTS],
    input logic record_push,
    input logic wb_edge_read,
    input logic wb_pass_read,
    input logic gen_busy,
    input logic gen_edge_last,
    input logic [ly_bg_pkg::BG_EDGE_W-1:0] gen_edge,
    input logic [ly_bg_pkg::BG_EDGE_W-1:0] gen_row_end,
    input logic gen_pass_last,
    input logic [FOLD_W-1:0] gen_pass,
    input logic [FOLD_W-1:0] gen_fold
);

  // The end search leaves the pick out, which holds only while a pick is ready
  pick_is_ready :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> ready[pick]);

  // Registered end-of-pass flags of the generator
  gen_edge_last_exact :
  assert property (@(posedge clk) disable iff (!rst_n) gen_busy |-> gen_edge_last == (gen_edge + 1'b1 == gen_row_end));
  gen_pass_last_exact :
  assert property (@(posedge clk) disable iff (!rst_n) gen_busy |-> gen_pass_last == (gen_pass == gen_fold));

  // Every value of an APP address has a count, as in the engine's scoreboard
  localparam int unsigned APP_SLOTS = 1 << APP_ADDR_W;

  // Reads whose write-back is still owed, kept apart from the engine's own scoreboard
  logic [1:0] owed[CONTEXTS][APP_SLOTS];
  logic read_pending;
  logic write_unowed;
  logic done_with_owed;

  always_comb begin
    read_pending   = issue && owed[d_tag.ctx][d_addr] != '0;
    write_unowed   = app_wr_en && owed[app_wr_ctx][app_wr_addr] != 2'd1;
    done_with_owed = 1'b0;
    if (done) begin
      for (int a = 0; a < APP_SLOTS; a++) if (owed[done_ctx][a] != '0) done_with_owed = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) for (int a = 0; a < APP_SLOTS; a++) owed[c][a] <= '0;
    end else begin
      if (issue && !d_tag.readonly) owed[d_tag.ctx][d_addr] <= owed[d_tag.ctx][d_addr] + 1'b1;
      if (app_wr_en) owed[app_wr_ctx][app_wr_addr] <= owed[app_wr_ctx][app_wr_addr] - 1'b1;
    end
  end

  no_read_of_pending_word :
  assert property (@(posedge clk) disable iff (!rst_n) !read_pending);
  write_back_exactly_once :
  assert property (@(posedge clk) disable iff (!rst_n) !write_unowed);
  nothing_owed_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) !done_with_owed);
  issue_to_active_context :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> active[d_tag.ctx]);
  layer_of_active_context :
  assert property (@(posedge clk) disable iff (!rst_n) layer_valid |-> active[layer_ctx]);
  // Write-back buffer occupancy. The engine has no credit check, because the
  // occupancy is bounded. A cycle without a write-back read has no stored pass
  // waiting, so every outstanding edge belongs to a pass whose record is not yet
  // stored. That is at most one row's edges and the edges issued during the
  // RECORD_LATENCY cycles from its last issue to its record. A cycle with a read
  // frees a slot and takes at most one. Every row has at least MIN_DEGREE edges,
  // and only the oldest and the newest pass can be partly outstanding.
  localparam int unsigned RECORD_LATENCY = 4;
  localparam int unsigned MIN_DEGREE = 3;
  localparam int unsigned EDGES_BOUND = ROW_DEGREE_MAX + RECORD_LATENCY;
  localparam int unsigned PASSES_BOUND = 2 + (EDGES_BOUND - 2) / MIN_DEGREE;

  logic [ V2C_PTR_W:0] edges_outstanding;
  logic [PASS_PTR_W:0] passes_outstanding;
  logic [PASS_PTR_W:0] records_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edges_outstanding <= '0;
      passes_outstanding <= '0;
      records_waiting <= '0;
    end else begin
      edges_outstanding <= edges_outstanding + (V2C_PTR_W + 1)'(issue && !d_tag.readonly) - (V2C_PTR_W + 1)'(wb_edge_read);
      passes_outstanding <= passes_outstanding + (PASS_PTR_W + 1)'(issue && !d_tag.readonly && d_tag.edge_first)
          - (PASS_PTR_W + 1)'(wb_pass_read);
      records_waiting <= records_waiting + (PASS_PTR_W + 1)'(record_push) - (PASS_PTR_W + 1)'(wb_pass_read);
    end
  end

  // The edge that ends a one-cycle reset samples an issue of the pipeline
  // register that this edge clears, whose record never comes. The sampled
  // rst_n in the antecedent skips that edge alone.
  record_after_last_edge :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && issue && !d_tag.readonly && d_tag.edge_last |->
      ##RECORD_LATENCY record_push);
  record_only_after_last_edge :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> $past(
      issue && !d_tag.readonly && d_tag.edge_last, RECORD_LATENCY
  ));
  stored_pass_read_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) records_waiting != '0 |-> wb_edge_read);
  v2c_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) edges_outstanding <= (V2C_PTR_W + 1)'(EDGES_BOUND));
  passes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) passes_outstanding <= (PASS_PTR_W + 1)'(PASSES_BOUND));

  // The bounds fit the buffers
  if (EDGES_BOUND > V2C_DEPTH || PASSES_BOUND > PASS_DEPTH) begin : g_bound_check
    $error("write-back buffers smaller than their occupancy bound");
  end

  // A held context takes a turn only when no context that is not held is ready,
  // or when every such context would stall on its own write-back and the held
  // one would not. A context that is not held stalls only when no held one
  // would go without a stall.
  logic free_ready;
  logic free_go;
  logic held_go;
  always_comb begin
    free_ready = 1'b0;
    free_go = 1'b0;
    held_go = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ready[c] && !hold[c]) free_ready = 1'b1;
      if (ready[c] && !hold[c] && !waits[c]) free_go = 1'b1;
      if (ready[c] && hold[c] && !waits[c]) held_go = 1'b1;
    end
  end
  held_context_yields :
  assert property (@(posedge clk) disable iff (!rst_n) decide && hold[pick] |-> !free_go && (!waits[pick] || !free_ready));
  waiting_context_yields :
  assert property (@(posedge clk) disable iff (!rst_n) decide && !hold[pick] && waits[pick] |-> !held_go);
  turn_to_ready_context :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> ready[pick]);

  // A context keeps the engine for a second layer only when that layer shares
  // no column with the one it just took. Layer 0 follows the last layer.
  function automatic logic rows_share(input logic graph, input logic [ROW_W-1:0] row, input logic [ROW_W-1:0] earlier);
    int unsigned first;
    int unsigned stop;
    int unsigned earlier_first;
    int unsigned earlier_stop;
    logic shared;
    first = graph ? int'(BG2_ROW_START[row]) : int'(BG1_ROW_START[row]);
    stop = graph ? int'(BG2_ROW_START[row+1]) : int'(BG1_ROW_START[row+1]);
    earlier_first = graph ? int'(BG2_ROW_START[earlier]) : int'(BG1_ROW_START[earlier]);
    earlier_stop = graph ? int'(BG2_ROW_START[earlier+1]) : int'(BG1_ROW_START[earlier+1]);
    shared = 1'b0;
    for (int unsigned k = first; k < stop; k++) begin
      for (int unsigned j = earlier_first; j < earlier_stop; j++) begin
        if ((graph ? BG2_COL[k] : BG1_COL[k]) == (graph ? BG2_COL[j] : BG1_COL[j])) shared = 1'b1;
      end
    end
    return shared;
  endfunction

  logic repeat_shares;
  always_comb begin
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] earlier;
    row = layer[ctx_slot(pick)];
    earlier = (row == '0) ? layers[ctx_slot(pick)] - 1'b1 : row - 1'b1;
    repeat_shares = 1'b0;
    if (decide && pick_again) repeat_shares = rows_share(bg2[ctx_slot(pick)], row, earlier);
  end

  repeat_only_independent :
  assert property (@(posedge clk) disable iff (!rst_n) !repeat_shares);

  // Stall prediction. Once the last edges of a context's three newest layers
  // have issued, the write-back's timing behind its waits flag is exact, so a
  // layer picked then with the flag clear never stalls in stage D. A flag that
  // rests on an estimate can be wrong, which costs only cycles and is not
  // checked. The flag is kept by context and layer, because a context takes at
  // least LAYERS_MIN layers of three or more edges before it repeats one, while
  // the front end holds fewer edges.
  localparam int unsigned LAYER_SLOTS = 1 << ROW_W;

  logic clear_exact[CONTEXTS][LAYER_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) for (int l = 0; l < LAYER_SLOTS; l++) clear_exact[c][l] <= 1'b0;
    end else if (decide) begin
      clear_exact[ctx_slot(pick)][layer[ctx_slot(pick)]] <=
          !waits[ctx_slot(pick)] && lag_known[ctx_slot(pick)] && lag2_known[ctx_slot(pick)] && lag3_known[ctx_slot(pick)];
    end
  end

  stall_only_where_predicted :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid && !advance |-> !clear_exact[ctx_slot(d_tag.ctx)][d_tag.layer]);

  // The exact count replaces a tracked layer's estimate once its last edge issues
  logic last_edge_issued;
  logic [CTX_W-1:0] last_edge_ctx;
  logic [ROW_W-1:0] last_edge_layer;

  always_ff @(posedge clk) begin
    if (!rst_n) last_edge_issued <= 1'b0;
    else last_edge_issued <= issue && !d_tag.readonly && d_tag.pass_last && d_tag.edge_last;
    last_edge_ctx <= ctx_slot(d_tag.ctx);
    last_edge_layer <= d_tag.layer;
  end

  lag_exact_after_last_edge :
  assert property (@(posedge clk) disable iff (!rst_n) last_edge_issued |->
      (lag_layer[last_edge_ctx] != last_edge_layer || lag_known[last_edge_ctx])
      && (lag2_layer[last_edge_ctx] != last_edge_layer || lag2_known[last_edge_ctx])
      && (lag3_layer[last_edge_ctx] != last_edge_layer || lag3_known[last_edge_ctx]));

  // Symmetric saturation never gives -128
  logic write_wrapped;
  always_comb begin
    write_wrapped = 1'b0;
    for (int i = 0; i < LANES; i++) if (app_wr_data[i] == 8'h80) write_wrapped = 1'b1;
  end
  app_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) app_wr_en |-> !write_wrapped);

endmodule

bind ly_ldpc ly_ldpc_chk u_ly_ldpc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue(issue),
    .d_tag(d_tag),
    .d_addr(d_addr),
    .app_wr_en(bank.app_wr_en),
    .app_wr_ctx(bank.app_wr_ctx),
    .app_wr_addr(bank.app_wr_addr),
    .app_wr_data(bank.app_wr_data),
    .done(bank.done),
    .done_ctx(bank.done_ctx),
    .layer_valid(synd.layer_valid),
    .layer_ctx(synd.layer_ctx),
    .active(active),
    .decide(decide),
    .pick(pick),
    .ready(ready),
    .waits(waits),
    .pick_again(pick_again),
    .bg2(bg2),
    .layers(layers),
    .layer(layer),
    .d_valid(d_valid),
    .advance(advance),
    .lag_layer(u_stall.lag_layer),
    .lag2_layer(u_stall.lag2_layer),
    .lag3_layer(u_stall.lag3_layer),
    .lag_known(u_stall.lag_known),
    .lag2_known(u_stall.lag2_known),
    .lag3_known(u_stall.lag3_known),
    .hold(ctl.hold),
    .record_push(u_cnu.record_push),
    .wb_edge_read(wb_edge_read),
    .wb_pass_read(wb_pass_read),
    .gen_busy(gen_busy),
    .gen_edge_last(gen_edge_last),
    .gen_edge(gen_edge),
    .gen_row_end(gen_row_end),
    .gen_pass_last(gen_tag.pass_last),
    .gen_pass(gen_tag.pass),
    .gen_fold(gen_fold)
);
