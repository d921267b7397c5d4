// Soft-buffer window of the HARQ reader and writer, as proved on each, and the loader rules the proofs take as given
module ly_harq_fv_chk
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic [ADDR_W-6:0] window_lo,
    input logic [ADDR_W-6:0] window_hi,
    input logic idle,

    input logic addr_valid,
    input logic [ADDR_W-1:0] addr,
    input logic [LEN_W-1:0] len,

    // Loader rules
    input logic push,
    input logic push_room,
    input logic pop,
    input logic pop_held
);

  localparam int unsigned BEAT_ADDR_W = ADDR_W - 5;

  // Window of the block, taken at its start
  logic [BEAT_ADDR_W-1:0] block_lo;
  logic [BEAT_ADDR_W-1:0] block_hi;

  always_ff @(posedge clk) begin
    if (start) begin
      block_lo <= window_lo;
      block_hi <= window_hi;
    end
  end

  logic [BEAT_ADDR_W:0] end_beat;

  assign end_beat = {1'b0, addr[ADDR_W-1:5]} + (BEAT_ADDR_W + 1)'(len) + 1'b1;

  burst_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) addr_valid |-> addr[4:0] == '0);
  burst_above_base :
  assert property (@(posedge clk) disable iff (!rst_n) addr_valid |-> addr[ADDR_W-1:5] >= block_lo);
  burst_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) addr_valid |-> end_beat <= {1'b0, block_hi});

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle);
  push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_room);
  pop_has_word :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_held);

endmodule

bind ly_harq_rd ly_harq_fv_chk u_ly_harq_fv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .window_lo(window_lo),
    .window_hi(window_hi),
    .idle(idle),
    .addr_valid(rd.ar_valid),
    .addr(rd.ar_addr),
    .len(rd.ar_len),
    .push(1'b0),
    .push_room(1'b1),
    .pop(pop),
    .pop_held(ready_beats != '0)
);

bind ly_harq_wr ly_harq_fv_chk u_ly_harq_fv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .window_lo(window_lo),
    .window_hi(window_hi),
    .idle(idle),
    .addr_valid(wr.aw_valid),
    .addr(wr.aw_addr),
    .len(wr.aw_len),
    .push(push || mark),
    .push_room((!push || free != '0) && (!mark || mark_room)),
    .pop(1'b0),
    .pop_held(1'b1)
);
