// Assertions for ly_ram_1r1w
module ly_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 64,
    parameter bit COLLIDE = 1'b1
) (
    input logic clk,
    input logic rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr
);

  // The wrapper has no reset, so enables that are still unknown before reset are let through
  if (!COLLIDE) begin : g_apart
    no_read_of_written_word :
    assert property (@(posedge clk) rd_en === 1'b1 && wr_en === 1'b1 |-> rd_addr != wr_addr);
  end

endmodule

bind ly_ram_1r1w ly_ram_1r1w_chk #(
    .DEPTH  (DEPTH),
    .COLLIDE(COLLIDE)
) u_ly_ram_1r1w_chk (
    .clk(clk),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .wr_en(wr_en),
    .wr_addr(wr_addr)
);
