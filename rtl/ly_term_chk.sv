// Assertions for ly_term: layer order and queue space
module ly_term_chk
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic layer_valid,
    input logic [CTX_W-1:0] layer_ctx,
    input logic layer_head_valid,
    input logic [CTX_W-1:0] layer_head_ctx,
    input logic layer_push,
    input logic layer_push_ready,
    input logic end_now,
    input logic end_push_ready
);

  read_result_before_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) layer_valid |-> layer_head_valid);
  same_layer_order :
  assert property (@(posedge clk) disable iff (!rst_n) layer_valid |-> layer_head_ctx == layer_ctx);
  layer_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) layer_push |-> layer_push_ready);
  end_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_now |-> end_push_ready);

endmodule

bind ly_term ly_term_chk u_ly_term_chk (
    .clk(clk),
    .rst_n(rst_n),
    .layer_valid(synd.layer_valid),
    .layer_ctx(synd.layer_ctx),
    .layer_head_valid(layer_head_valid),
    .layer_head_ctx(layer_head.ctx),
    .layer_push(layer_push),
    .layer_push_ready(layer_push_ready),
    .end_now(end_now),
    .end_push_ready(end_push_ready)
);
