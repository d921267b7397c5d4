// Proof harness: every soft-buffer write burst of ly_harq_wr lies inside the window of its block, and a
// stopped block raises none
module harq_wr_formal
  import ly_pkg::*;
(
    input logic clk,

    // Free choices of the loader and the memory, new in every cycle
    input logic start,
    input logic [ADDR_W-6:0] base,
    input logic [NCB_W-1:0] words,
    input logic [ADDR_W-6:0] window_lo,
    input logic [ADDR_W-6:0] window_hi,
    input logic stop,
    input logic push,
    input logic [ADDR_W-6:0] check_lo,
    input logic [ADDR_W-6:0] check_end,
    input logic check_cut,
    input logic aw_ready,
    input logic w_ready,
    input logic b_valid,
    input logic b_err,
    input logic mark,
    input logic done_ready
);

  localparam int unsigned BEAT_ADDR_W = ADDR_W - 5;
  localparam int unsigned MARK_W = 8;

  ly_wr_if wr ();

  logic rst_n;
  logic [5:0] free;
  logic overlap;
  logic mark_room;
  logic done_valid;
  logic [MARK_W-1:0] done_data;
  logic done_write_err;
  logic err_window;
  logic decided;
  logic idle;

  ly_harq_wr #(
      .MARK_W(MARK_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .base(base),
      .words(words),
      .window_lo(window_lo),
      .window_hi(window_hi),
      .stop(stop),
      .push(push),
      .push_data('0),
      .push_strb('0),
      .free(free),
      .check_lo(check_lo),
      .check_end(check_end),
      .check_cut(check_cut),
      .overlap(overlap),
      .wr(wr),
      .mark(mark),
      .mark_data('0),
      .mark_room(mark_room),
      .done_valid(done_valid),
      .done_data(done_data),
      .done_write_err(done_write_err),
      .done_ready(done_ready),
      .err_window(err_window),
      .decided(decided),
      .idle(idle)
  );

  // Reset in the first cycle only
  logic [1:0] cycle = '0;
  assign rst_n = cycle != '0;

  always_ff @(posedge clk) begin
    if (cycle != '1) cycle <= cycle + 1'b1;
  end

  // Memory gives one response per burst taken
  logic [5:0] owed;

  assign wr.aw_ready = aw_ready;
  assign wr.w_ready = w_ready;
  assign wr.b_valid = b_valid;
  assign wr.b_err = b_err;

  always_ff @(posedge clk) begin
    if (!rst_n) owed <= '0;
    else owed <= owed + 6'(wr.aw_valid && wr.aw_ready) - 6'(b_valid);
  end

  // Window of the block, taken as the loader starts it
  logic started;
  logic [BEAT_ADDR_W-1:0] block_lo;
  logic [BEAT_ADDR_W-1:0] block_hi;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b0;
    else if (start) started <= 1'b1;
    if (start) begin
      block_lo <= window_lo;
      block_hi <= window_hi;
    end
  end

  // Loader rules
  always_comb begin
    if (!rst_n) assume (!start);
    if (start) assume (idle);
    if (push) assume (free != '0);
    if (mark) assume (mark_room);
    if (b_valid) assume (owed != '0);
  end

  // Stopped from the cycle after a stop until the next start
  logic stopped;
  logic aw_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped <= 1'b0;
      aw_held <= 1'b0;
    end else begin
      if (start) stopped <= 1'b0;
      else if (stop) stopped <= 1'b1;
      aw_held <= wr.aw_valid && !wr.aw_ready;
    end
  end

  // The property
  logic [BEAT_ADDR_W-1:0] first_beat;
  logic [  BEAT_ADDR_W:0] end_beat;

  assign first_beat = wr.aw_addr[ADDR_W-1:5];
  assign end_beat   = {1'b0, first_beat} + (BEAT_ADDR_W + 1)'(wr.aw_len) + 1'b1;

  always @(posedge clk) begin
    if (rst_n && wr.aw_valid) begin
      assert (wr.aw_addr[4:0] == '0);
      assert (first_beat >= block_lo);
      assert (end_beat <= {1'b0, block_hi});
    end

    // A stopped block raises no burst, other than one offered before the stop
    if (rst_n && stopped && wr.aw_valid) assert (aw_held);

    // Induction invariants on the writer's own state
    if (rst_n) begin
      assert (started || (!dut.aw_pending && dut.left == '0));
      assert (!started || (dut.window_lo_beat == block_lo && dut.window_hi_beat == block_hi));
      assert (!stopped || dut.left == '0);
      assert (dut.left == '0 || {1'b0, dut.next_beat} + (BEAT_ADDR_W + 1)'(dut.left) == dut.last_beat + 1'b1);
    end

    if (rst_n) begin
      cover (wr.aw_valid && wr.aw_ready && wr.aw_len == 8'd15);
      cover (err_window);
      cover (done_valid && done_ready);
    end
  end

endmodule
