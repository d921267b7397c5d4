// Assertions for ly_term_unload: payload beats always find room
module ly_term_unload_chk (
    input logic clk,
    input logic rst_n,
    input logic hd_push,
    input logic hd_in_ready
);

  payload_fifo_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) hd_push |-> hd_in_ready);

endmodule

bind ly_term_unload ly_term_unload_chk u_ly_term_unload_chk (
    .clk(clk),
    .rst_n(rst_n),
    .hd_push(hd_push),
    .hd_in_ready(hd_in_ready)
);
