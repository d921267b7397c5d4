// Scheduler fail records: code blocks that end without a decode, through a
// load error or their deadline, get a record on the fail port. One record a
// cycle is taken, load reports first, then deadline steps of head jobs,
// expired reload entries and expired staged buffers. Also the eviction and
// memory-error events.
module ly_sched_fail
  import ly_pkg::*;
#(
    parameter int unsigned FAIL_DEPTH = 4,
    parameter int unsigned RELOADS = CTX_ALL
) (
    input logic clk,
    input logic rst_n,
    ly_cb_if.dst staged,
    ly_cb_if.dst loaded,
    ly_result_if.src fail,
    ly_stat_if.sched stat,

    input logic [2:0] buf_state_bits[STAGE_BUFFERS],
    input cb_t buf_rec[STAGE_BUFFERS],
    input logic buf_expired[STAGE_BUFFERS],
    input cb_t ctx_rec[CTX_ALL],
    input logic pool_valid[RELOADS],
    input cb_t pool_rec[RELOADS],
    input logic pool_expired[RELOADS],
    input logic evict_go,
    input logic tag_take_valid,
    input logic [TAG_W-1:0] tag_take,

    input logic step_request,
    input logic [UE_W-1:0] step_ue,
    input logic [TAG_W-1:0] step_tag,
    input logic [C_W-1:0] step_cb,

    input logic flush_valid,
    input logic [TAG_W-1:0] flush_tag,
    input logic flush_value,

    output logic staged_take,
    output logic loaded_take,
    output logic step,
    output logic pool_flush,
    output logic [GCTX_W-1:0] flush_index,
    output logic stale_drop,
    output logic [BUF_W-1:0] stale_buf,
    output logic [$clog2(FAIL_DEPTH+1)-1:0] fail_level
);

  localparam logic [2:0] BUF_STAGED = 3'd3;
  localparam logic [SYND_W-1:0] NO_WEIGHT = '1;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [C_W-1:0] cb;
    logic loaded;
    err_e err;
  } fail_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [C_W-1:0] cb;
    logic reload;
  } block_t;

  function automatic logic memory_error(input err_e err);
    return (err == ERR_LLR_READ) || (err == ERR_SB_READ) || (err == ERR_SB_WRITE);
  endfunction

  // Buffer records are read by compare, because in the large build a two-bit
  // buffer number can name a fourth buffer. That one reads as not expired.
  logic  staged_expired;
  block_t staged_block;
  block_t stale_block;

  logic  fail_in_ready;
  logic  fail_push;
  fail_t fail_in;
  fail_t fail_out;
  logic  fail_out_valid;
  logic  fail_pop;
  logic  out_valid;
  fail_t out_record;
  logic  out_flush;

  assign loaded.ready = fail_in_ready;
  assign staged.ready = fail_in_ready && !loaded.valid;
  assign loaded_take  = loaded.valid && loaded.ready;
  assign staged_take  = staged.valid && staged.ready;

  always_comb begin
    staged_expired = 1'b0;
    staged_block = '0;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (staged.buffer == BUF_W'(b)) begin
        staged_expired = buf_expired[b];
        staged_block = '{buf_rec[b].tag, buf_rec[b].ue, buf_rec[b].cb, buf_rec[b].reload};
      end
    end
  end

  // Flush flag of each job, from the HARQ lookup at the job's start. A
  // step record is formed in the cycle of that start, before the answer, so
  // the flag is added as a record leaves the queue, and a record waits there
  // until its job's answer is in.
  logic job_known[JOBS];
  logic job_flush[JOBS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < JOBS; t++) job_known[t] <= 1'b0;
    end else begin
      if (tag_take_valid) job_known[tag_take] <= 1'b0;
      if (flush_valid) job_known[flush_tag] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_valid) job_flush[flush_tag] <= flush_value;
  end

  always_comb begin
    logic busy;
    busy = (loaded_take && loaded.err != ERR_NONE) || (staged_take && (staged.err != ERR_NONE || staged_expired));
    step = !busy && fail_in_ready && step_request;
    busy = busy || step;
    pool_flush = 1'b0;
    flush_index = '0;
    for (int r = RELOADS - 1; r >= 0; r--) begin
      if (pool_valid[r] && pool_expired[r]) begin
        pool_flush  = 1'b1;
        flush_index = GCTX_W'(r);
      end
    end
    pool_flush = pool_flush && !busy && fail_in_ready;
    busy = busy || pool_flush;
    stale_drop = 1'b0;
    stale_buf = '0;
    stale_block = '{buf_rec[0].tag, buf_rec[0].ue, buf_rec[0].cb, buf_rec[0].reload};
    for (int b = STAGE_BUFFERS - 1; b >= 0; b--) begin
      if (buf_state_bits[b] == BUF_STAGED && buf_expired[b] && !(staged_take && staged.buffer == BUF_W'(b))) begin
        stale_drop = 1'b1;
        stale_buf  = BUF_W'(b);
        stale_block = '{buf_rec[b].tag, buf_rec[b].ue, buf_rec[b].cb, buf_rec[b].reload};
      end
    end
    stale_drop = stale_drop && !busy && fail_in_ready;

    fail_push = 1'b1;
    fail_in.loaded = 1'b0;
    fail_in.err = ERR_DEADLINE;
    if (loaded_take && loaded.err != ERR_NONE) begin
      fail_in.tag = ctx_rec[loaded.ctx].tag;
      fail_in.ue = ctx_rec[loaded.ctx].ue;
      fail_in.cb = ctx_rec[loaded.ctx].cb;
      fail_in.loaded = 1'b1;
      fail_in.err = loaded.err;
    end else if (staged_take && (staged.err != ERR_NONE || staged_expired)) begin
      fail_in.tag = staged_block.tag;
      fail_in.ue  = staged_block.ue;
      fail_in.cb  = staged_block.cb;
      fail_in.loaded = staged_block.reload;
      fail_in.err = (staged.err != ERR_NONE) ? staged.err : ERR_DEADLINE;
    end else if (step) begin
      fail_in.tag = step_tag;
      fail_in.ue  = step_ue;
      fail_in.cb  = step_cb;
    end else if (pool_flush) begin
      fail_in.tag = pool_rec[flush_index].tag;
      fail_in.ue = pool_rec[flush_index].ue;
      fail_in.cb = pool_rec[flush_index].cb;
      fail_in.loaded = 1'b1;
    end else begin
      fail_in.tag = stale_block.tag;
      fail_in.ue  = stale_block.ue;
      fail_in.cb  = stale_block.cb;
      fail_in.loaded = stale_block.reload;
      fail_push   = stale_drop;
    end
  end

  ly_fifo #(
      .WIDTH($bits(fail_t)),
      .DEPTH(FAIL_DEPTH)
  ) u_fail (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fail_push),
      .in_ready(fail_in_ready),
      .in_data(fail_in),
      .out_valid(fail_out_valid),
      .out_ready(fail_pop),
      .out_data(fail_out),
      .level(fail_level)
  );

  // Output register, filled once the head record's job has its flush flag
  assign fail_pop = fail_out_valid && job_known[fail_out.tag] && (!out_valid || fail.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (!out_valid || fail.ready) out_valid <= fail_pop;
  end

  always_ff @(posedge clk) begin
    if (fail_pop) begin
      out_record <= fail_out;
      out_flush  <= job_flush[fail_out.tag];
    end
  end

  assign fail.valid = out_valid;
  assign fail.tag = out_record.tag;
  assign fail.ue = out_record.ue;
  assign fail.cb = out_record.cb;
  assign fail.loaded = out_record.loaded;
  assign fail.result.pass = 1'b0;
  assign fail.result.crc24b_ok = 1'b0;
  assign fail.result.combined = 1'b0;
  assign fail.result.flush_warn = out_flush;
  assign fail.result.reloaded = 1'b0;
  assign fail.result.iterations = '0;
  assign fail.result.syndrome = NO_WEIGHT;
  assign fail.result.error = out_record.err;

  // Events. Deadline stops are counted by the writer, from the DEADLINE records.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.ev_eviction <= 1'b0;
      stat.ev_mem_err  <= 1'b0;
    end else begin
      stat.ev_eviction <= evict_go;
      stat.ev_mem_err  <= (loaded_take && memory_error(loaded.err)) || (staged_take && memory_error(staged.err));
    end
  end

endmodule
