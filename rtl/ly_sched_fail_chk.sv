// Assertions for ly_sched_fail
module ly_sched_fail_chk
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic loaded_valid,
    input err_e loaded_err,
    input logic staged_valid,
    input logic staged_ready,
    input err_e staged_err,
    input logic [BUF_W-1:0] staged_buffer,
    input logic staged_take,
    input logic loaded_take,
    input logic step,
    input logic pool_flush,
    input logic [GCTX_W-1:0] flush_index,
    input logic stale_drop,
    input logic [BUF_W-1:0] stale_buf,
    input logic [2:0] buf_state_bits[STAGE_BUFFERS],
    input logic buf_expired[STAGE_BUFFERS],
    input logic pool_valid[CTX_ALL],
    input logic pool_expired[CTX_ALL],
    input logic fail_valid,
    input logic fail_ready,
    input err_e fail_error,
    input logic fail_flush,
    input logic [TAG_W-1:0] fail_tag,
    input logic head_valid,
    input logic head_known
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  localparam logic [2:0] BUF_STAGED = 3'd3;

  logic staged_expired;
  logic stale_expired_buf;
  logic report_record;

  // A buffer number past the last buffer reads as neither staged nor expired
  always_comb begin
    staged_expired = 1'b0;
    stale_expired_buf = 1'b0;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (staged_buffer == BUF_W'(b)) staged_expired = buf_expired[b];
      if (stale_buf == BUF_W'(b)) stale_expired_buf = buf_state_bits[b] == BUF_STAGED && buf_expired[b];
    end
  end

  assign report_record = (loaded_take && loaded_err != ERR_NONE) || (staged_take && (staged_err != ERR_NONE || staged_expired));

  // Loaded reports go first, and one record enters the queue a cycle
  loaded_first :
  assert property (@(posedge clk) disable iff (!rst_n) staged_ready |-> !loaded_valid);
  one_record :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({report_record, step, pool_flush, stale_drop}));

  // Records only for what has really ended
  flush_expired :
  assert property (@(posedge clk) disable iff (!rst_n) pool_flush |-> pool_valid[flush_index] && pool_expired[flush_index]);
  stale_expired :
  assert property (@(posedge clk) disable iff (!rst_n) stale_drop |-> stale_expired_buf);
  record_has_error :
  assert property (@(posedge clk) disable iff (!rst_n) fail_valid |-> fail_error != ERR_NONE);
  fail_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) fail_valid && !fail_ready |=> fail_valid && $stable(fail_tag) && $stable(fail_error) && $stable(fail_flush));


  // The flush answer comes five cycles after a job's first head action, and
  // no record of the job is formed before that action, so a record waits
  // fewer than 8 cycles for it at the head of the queue
  localparam int unsigned ANSWER_WAIT_MAX = 8;
  logic [$clog2(ANSWER_WAIT_MAX+1)-1:0] answer_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !head_valid || head_known) answer_wait <= '0;
    else if (answer_wait != ($bits(answer_wait))'(ANSWER_WAIT_MAX)) answer_wait <= answer_wait + 1'b1;
  end

  answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) answer_wait < ($bits(answer_wait))'(ANSWER_WAIT_MAX));

endmodule

bind ly_sched_fail ly_sched_fail_chk u_ly_sched_fail_chk (
    .clk(clk),
    .rst_n(rst_n),
    .loaded_valid(loaded.valid),
    .loaded_err(loaded.err),
    .staged_valid(staged.valid),
    .staged_ready(staged.ready),
    .staged_err(staged.err),
    .staged_buffer(staged.buffer),
    .staged_take(staged_take),
    .loaded_take(loaded_take),
    .step(step),
    .pool_flush(pool_flush),
    .flush_index(flush_index),
    .stale_drop(stale_drop),
    .stale_buf(stale_buf),
    .buf_state_bits(buf_state_bits),
    .buf_expired(buf_expired),
    .pool_valid(pool_valid),
    .pool_expired(pool_expired),
    .fail_valid(fail.valid),
    .fail_ready(fail.ready),
    .fail_error(fail.result.error),
    .fail_flush(fail.result.flush_warn),
    .fail_tag(fail.tag),
    .head_valid(fail_out_valid),
    .head_known(job_known[fail_out.tag])
);
