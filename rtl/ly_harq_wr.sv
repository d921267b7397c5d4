// Soft-buffer write-back of phase 2. Combined words queue here, and an AW is
// raised only once its whole burst is queued. The end of each code block
// leaves a mark that comes out once every write of that block has its
// response. The bursts in flight also answer whether a read would overlap.
module ly_harq_wr
  import ly_pkg::*;
#(
    parameter int unsigned MARK_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    // Soft-buffer start and window in 32-byte beats
    input logic [ADDR_W-6:0] base,
    input logic [NCB_W-1:0] words,
    input logic [ADDR_W-6:0] window_lo,
    input logic [ADDR_W-6:0] window_hi,
    input logic stop,

    input logic push,
    input logic [DATA_W-1:0] push_data,
    input logic [STRB_W-1:0] push_strb,
    output logic [5:0] free,

    input logic [ADDR_W-6:0] check_lo,
    input logic [ADDR_W-6:0] check_end,
    input logic check_cut,
    output logic overlap,

    ly_wr_if.req wr,

    input logic mark,
    input logic [MARK_W-1:0] mark_data,
    output logic mark_room,

    output logic done_valid,
    output logic [MARK_W-1:0] done_data,
    output logic done_write_err,
    input logic done_ready,

    output logic err_window,
    output logic decided,
    output logic idle
);

  localparam int unsigned QUEUE = 32;
  localparam int unsigned LIST = 16;
  localparam int unsigned LIST_W = $clog2(LIST);
  localparam int unsigned MARKS = 16;
  localparam int unsigned BEAT_ADDR_W = ADDR_W - 5;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
  } beat_t;

  // Data queue
  //
  // The queue is split into two data halves and the strobes, moving together,
  // so that no inferred store passes the 4,096-bit limit of the synthesis flow.
  localparam int unsigned HALF_W = DATA_W / 2;

  logic [2:0] queue_room_unused;
  logic [1:0] queue_valid_unused;
  logic queue_valid;
  beat_t queue_head;
  logic queue_pop;
  logic [$clog2(QUEUE+1)-1:0] queue_level;
  logic [$clog2(QUEUE+1)-1:0] queue_level_unused[2];

  ly_fifo #(
      .WIDTH(HALF_W),
      .DEPTH(QUEUE)
  ) u_queue_low (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(queue_room_unused[0]),
      .in_data(push_data[HALF_W-1:0]),
      .out_valid(queue_valid_unused[0]),
      .out_ready(queue_pop),
      .out_data(queue_head.data[HALF_W-1:0]),
      .level(queue_level_unused[0])
  );

  ly_fifo #(
      .WIDTH(HALF_W),
      .DEPTH(QUEUE)
  ) u_queue_high (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(queue_room_unused[1]),
      .in_data(push_data[DATA_W-1:HALF_W]),
      .out_valid(queue_valid_unused[1]),
      .out_ready(queue_pop),
      .out_data(queue_head.data[DATA_W-1:HALF_W]),
      .level(queue_level_unused[1])
  );

  ly_fifo #(
      .WIDTH(STRB_W),
      .DEPTH(QUEUE)
  ) u_queue_strobe (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(queue_room_unused[2]),
      .in_data(push_strb),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_head.strb),
      .level(queue_level)
  );

  assign free = 6'(QUEUE) - queue_level;

  // Burst cutting. As on the read side, the burst is planned a cycle ahead
  // and registered, and the plan is stale for one cycle after start or issue.
  logic [NCB_W-1:0] left;
  logic [6:0] unassigned;
  logic [BEAT_ADDR_W-1:0] next_beat;
  logic [BEAT_ADDR_W-1:0] window_lo_beat;
  logic [BEAT_ADDR_W-1:0] window_hi_beat;
  logic [BEAT_ADDR_W:0] last_beat;
  logic [4:0] to_boundary;
  logic to_boundary_only;
  logic [4:0] plan_beats;
  logic [BEAT_ADDR_W:0] plan_last;
  logic [4:0] burst_beats;
  logic [BEAT_ADDR_W:0] burst_last;
  logic burst_planned;
  logic in_window;
  logic want;
  logic issue;
  logic list_full;
  logic sends_full;
  logic aw_pending;

  assign to_boundary = 5'd16 - {1'b0, next_beat[3:0]};
  assign to_boundary_only = NCB_W'(to_boundary) < left;
  assign plan_beats = to_boundary_only ? to_boundary : 5'(left);
  assign plan_last = to_boundary_only ? {1'b0, next_beat[BEAT_ADDR_W-1:4], 4'hf} : last_beat;
  assign in_window = (next_beat >= window_lo_beat) && (burst_last < {1'b0, window_hi_beat});
  assign want = burst_planned && !aw_pending && !start && (left != '0) && !stop && !err_window && (unassigned >= 7'(burst_beats)) && !list_full && !sends_full;
  assign issue = want && in_window;

  always_ff @(posedge clk) begin
    burst_beats <= plan_beats;
    burst_last  <= plan_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) burst_planned <= 1'b0;
    else burst_planned <= !start && !issue;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
      left <= '0;
      err_window <= 1'b0;
    end else begin
      if (start) begin
        left <= words;
        err_window <= 1'b0;
      end else if (wr.aw_valid && wr.aw_ready) begin
        aw_pending <= 1'b0;
      end else if (want && !in_window) begin
        err_window <= 1'b1;
      end else if (issue) begin
        aw_pending <= 1'b1;
        left <= left - NCB_W'(burst_beats);
      end

      // As on the read side, a stopped block drops the bursts it has not issued
      if (stop && !start) left <= '0;
    end
  end

  assign wr.aw_valid = rst_n && aw_pending;

  // The planned end of a burst goes with its request, so the list of bursts in flight takes it
  // without an adder
  logic [BEAT_ADDR_W-1:0] aw_last;

  always_ff @(posedge clk) begin
    if (start) begin
      next_beat <= base;
      last_beat <= {1'b0, base} + (BEAT_ADDR_W + 1)'(words) - 1'b1;
      window_lo_beat <= window_lo;
      window_hi_beat <= window_hi;
    end else if (issue) begin
      wr.aw_addr <= {next_beat, 5'd0};
      wr.aw_len  <= LEN_W'(burst_beats - 1'b1);
      aw_last    <= burst_last[BEAT_ADDR_W-1:0];
      next_beat  <= next_beat + BEAT_ADDR_W'(burst_beats);
    end
  end

  // Bursts granted and not yet sent, in order
  logic aw_take;
  logic send_valid;
  logic [LEN_W-1:0] send_len;
  logic send_pop;
  logic [LEN_W-1:0] beat;
  logic [2:0] sends_level;
  logic sends_room_unused;
  logic discard;

  // Taken without the reset gate of aw_valid, so that the reset reaches the list's valid bits only
  assign aw_take = aw_pending && wr.aw_ready;
  assign sends_full = (sends_level >= 3'd3);

  ly_fifo #(
      .WIDTH(LEN_W),
      .DEPTH(4)
  ) u_sends (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_take),
      .in_ready(sends_room_unused),
      .in_data(wr.aw_len),
      .out_valid(send_valid),
      .out_ready(send_pop),
      .out_data(send_len),
      .level(sends_level)
  );

  assign wr.w_valid = rst_n && send_valid && queue_valid;
  assign wr.w_data = queue_head.data;
  assign wr.w_strb = queue_head.strb;
  assign wr.w_last = (beat == send_len);
  assign send_pop = wr.w_valid && wr.w_ready && wr.w_last;

  // After a stop, words that no burst took are dropped
  assign discard = stop && !aw_pending && !send_valid && queue_valid && (unassigned != '0);
  assign queue_pop = (wr.w_valid && wr.w_ready) || discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
      unassigned <= '0;
    end else begin
      if (wr.w_valid && wr.w_ready) beat <= wr.w_last ? '0 : beat + 1'b1;
      unassigned <= unassigned + (push ? 7'd1 : 7'd0) - (issue ? 7'(burst_beats) : 7'd0) - (discard ? 7'd1 : 7'd0);
    end
  end

  // Bursts awaiting B, in order. Each carries the group of its code block,
  // and a group's mark is done once no burst of that group is left. Groups in
  // use never exceed the marks plus the open one, so 32 names are enough.
  localparam int unsigned GROUP_W = 5;

  typedef struct packed {
    logic [MARK_W-1:0]  data;
    logic [GROUP_W-1:0] group;
  } mark_t;

  logic list_valid[LIST];
  logic [GROUP_W-1:0] list_group[LIST];
  logic [BEAT_ADDR_W-1:0] list_lo[LIST];
  logic [BEAT_ADDR_W-1:0] list_hi[LIST];
  logic [LIST_W-1:0] head;
  logic [LIST_W-1:0] tail;
  logic [LIST_W:0] count;
  logic [GROUP_W-1:0] group;
  logic [(1<<GROUP_W)-1:0] group_err;

  assign list_full = (count >= (LIST_W + 1)'(LIST - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      count <= '0;
      group <= '0;
      group_err <= '0;
      for (int unsigned i = 0; i < LIST; i++) list_valid[i] <= 1'b0;
    end else begin
      if (aw_take) begin
        list_valid[tail] <= 1'b1;
        tail <= tail + 1'b1;
      end
      if (wr.b_valid) begin
        list_valid[head] <= 1'b0;
        head <= head + 1'b1;
        if (wr.b_err) group_err[list_group[head]] <= 1'b1;
      end
      count <= count + ((LIST_W + 1)'(aw_take)) - ((LIST_W + 1)'(wr.b_valid));

      // The next group starts with a clean error bit; no burst of it exists yet
      if (mark) begin
        group <= group + 1'b1;
        group_err[group+1'b1] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      list_group[tail] <= group;
      list_lo[tail] <= wr.aw_addr[ADDR_W-1:5];
      list_hi[tail] <= aw_last;
    end
  end

  // A read must not pass a write to the same beats. The answer is registered, so it misses a burst
  // whose AW is taken in the same cycle, and such a cycle answers yes to stay safe. The reader's
  // plan does not change in the cycle after it asked.
  //
  // The read's last beat is either the 16-beat boundary after check_lo or check_end, and the choice
  // comes late. Each entry is compared with both from flops, and the choice only selects, so that
  // no long compare waits for it.
  logic overlap_now;

  always_comb begin
    overlap_now = 1'b0;
    for (int unsigned i = 0; i < LIST; i++) begin
      logic below_cut;
      logic below_end;
      below_cut = list_lo[i][BEAT_ADDR_W-1:4] <= check_lo[BEAT_ADDR_W-1:4];
      below_end = list_lo[i] <= check_end;
      if (list_valid[i] && (check_cut ? below_cut : below_end) && check_lo <= list_hi[i]) overlap_now = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) overlap <= 1'b0;
    else overlap <= overlap_now || aw_take;
  end

  // Marks
  logic marks_in_ready;
  logic marks_valid;
  mark_t marks_head;
  logic [$clog2(MARKS+1)-1:0] marks_level_unused;

  ly_fifo #(
      .WIDTH($bits(mark_t)),
      .DEPTH(MARKS)
  ) u_marks (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mark),
      .in_ready(marks_in_ready),
      .in_data({mark_data, group}),
      .out_valid(marks_valid),
      .out_ready(done_valid && done_ready),
      .out_data(marks_head),
      .level(marks_level_unused)
  );

  assign mark_room = marks_in_ready;

  // The head mark waits while a burst of its group has no response
  logic head_waits;

  always_comb begin
    head_waits = 1'b0;
    for (int unsigned i = 0; i < LIST; i++) begin
      if (list_valid[i] && list_group[i] == marks_head.group) head_waits = 1'b1;
    end
  end

  assign done_valid = marks_valid && !head_waits;
  assign done_data = marks_head.data;
  assign done_write_err = group_err[marks_head.group];
  assign decided = (left == '0) && !aw_pending;
  assign idle = !aw_pending && !send_valid && (unassigned == '0) && !queue_valid;

endmodule
