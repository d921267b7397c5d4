// Assertions for ly_ldpc: hazards, write-back accounting and saturation
module ly_ldpc_chk
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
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
    input logic [V2C_PTR_W:0] edges_outstanding,
    input logic [PASS_PTR_W:0] passes_outstanding
);

  localparam int unsigned APP_DEPTH = COLS_MAX * FOLD_MAX;

  // Reads whose write-back is still owed, kept apart from the engine's own scoreboard
  logic [1:0] owed[CONTEXTS][APP_DEPTH];
  logic read_pending;
  logic write_unowed;
  logic done_with_owed;

  always_comb begin
    read_pending   = issue && owed[d_tag.ctx][d_addr] != '0;
    write_unowed   = app_wr_en && owed[app_wr_ctx][app_wr_addr] != 2'd1;
    done_with_owed = 1'b0;
    if (done) begin
      for (int a = 0; a < APP_DEPTH; a++) if (owed[done_ctx][a] != '0) done_with_owed = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) for (int a = 0; a < APP_DEPTH; a++) owed[c][a] <= '0;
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
  v2c_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) edges_outstanding <= (V2C_PTR_W + 1)'(V2C_DEPTH));
  passes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) passes_outstanding <= (PASS_PTR_W + 1)'(PASS_DEPTH));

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
    .edges_outstanding(edges_outstanding),
    .passes_outstanding(passes_outstanding)
);
