// Proof harness: every soft-buffer read burst of ly_harq_rd lies inside the window of its block, and a
// stopped block raises none
module harq_rd_formal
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
    input logic overlap,
    input logic ar_ready,
    input logic r_valid,
    input logic r_err,
    input logic pop
);

  localparam int unsigned BEAT_ADDR_W = ADDR_W - 5;

  ly_rd_if rd ();

  logic rst_n;
  logic [ADDR_W-6:0] check_lo;
  logic [ADDR_W-6:0] check_end;
  logic check_cut;
  logic [8:0] ready_beats;
  logic [DATA_W-1:0] pop_data;
  logic err_read;
  logic err_window;
  logic idle;

  ly_harq_rd dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .base(base),
      .words(words),
      .window_lo(window_lo),
      .window_hi(window_hi),
      .stop(stop),
      .check_lo(check_lo),
      .check_end(check_end),
      .check_cut(check_cut),
      .overlap(overlap),
      .rd(rd),
      .ready_beats(ready_beats),
      .pop(pop),
      .pop_data(pop_data),
      .err_read(err_read),
      .err_window(err_window),
      .idle(idle)
  );

  // Reset in the first cycle only
  logic [1:0] cycle = '0;
  assign rst_n = cycle != '0;

  always_ff @(posedge clk) begin
    if (cycle != '1) cycle <= cycle + 1'b1;
  end

  // Memory returns only the beats it was asked for
  logic [9:0] owed;

  assign rd.ar_ready = ar_ready;
  assign rd.r_valid = r_valid;
  assign rd.r_err = r_err;
  assign rd.r_data = '0;
  assign rd.r_last = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) owed <= '0;
    else owed <= owed + ((rd.ar_valid && rd.ar_ready) ? 10'(rd.ar_len) + 10'd1 : 10'd0) - 10'(r_valid);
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
    if (pop) assume (ready_beats != '0);
    if (r_valid) assume (owed != '0);
  end

  // Stopped from the cycle after a stop until the next start
  logic stopped;
  logic ar_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped <= 1'b0;
      ar_held <= 1'b0;
    end else begin
      if (start) stopped <= 1'b0;
      else if (stop) stopped <= 1'b1;
      ar_held <= rd.ar_valid && !rd.ar_ready;
    end
  end

  // The property
  logic [BEAT_ADDR_W-1:0] first_beat;
  logic [  BEAT_ADDR_W:0] end_beat;

  assign first_beat = rd.ar_addr[ADDR_W-1:5];
  assign end_beat   = {1'b0, first_beat} + (BEAT_ADDR_W + 1)'(rd.ar_len) + 1'b1;

  always @(posedge clk) begin
    if (rst_n && rd.ar_valid) begin
      assert (rd.ar_addr[4:0] == '0);
      assert (first_beat >= block_lo);
      assert (end_beat <= {1'b0, block_hi});
    end

    // A stopped block raises no burst, other than one offered before the stop
    if (rst_n && stopped && rd.ar_valid) assert (ar_held);

    // Induction invariants on the reader's own state
    if (rst_n) begin
      assert (started || (!dut.ar_pending && dut.left == '0));
      assert (!started || (dut.window_lo_beat == block_lo && dut.window_hi_beat == block_hi));
      assert (!stopped || dut.left == '0);
      assert (dut.left == '0 || {1'b0, dut.next_beat} + (BEAT_ADDR_W + 1)'(dut.left) == dut.last_beat + 1'b1);
    end

    if (rst_n) begin
      cover (rd.ar_valid && rd.ar_ready && rd.ar_len == 8'd15);
      cover (err_window);
    end
  end

endmodule
