// Test-plan cover point of every FIFO: full while a push waits
module ly_fifo_cov (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready
);

  fifo_full_push_held :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

endmodule

bind ly_fifo ly_fifo_cov u_ly_fifo_cov (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready)
);
