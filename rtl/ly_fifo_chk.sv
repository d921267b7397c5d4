// Assertions for ly_fifo, bound to every instance
module ly_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [$clog2(DEPTH+1)-1:0] level
);

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) level <= ($clog2(DEPTH + 1))'(DEPTH));
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (level == ($clog2(DEPTH + 1))'(DEPTH)) |-> !in_ready);
  no_valid_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (level == '0) |-> !out_valid);
  empty_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> (level == '0));

endmodule

bind ly_fifo ly_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ly_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .level(level)
);
