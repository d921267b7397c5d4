// Assertions for ly_sched_buf
module ly_sched_buf_chk
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [2:0] buf_state_bits[STAGE_BUFFERS],
    input logic [GCTX_W-1:0] buf_ctx[STAGE_BUFFERS],
    input logic buf_newer[STAGE_BUFFERS][STAGE_BUFFERS],
    input logic commit,
    input logic any_free_buf,
    input logic dispatch_take,
    input logic [BUF_W-1:0] dispatch_buf,
    input logic phase2_go,
    input logic [BUF_W-1:0] phase2_buf,
    input cb_t buf_rec[STAGE_BUFFERS],
    input logic buf_expired[STAGE_BUFFERS],
    input logic build_valid,
    input cb_t build_cb,
    input logic [BUF_W-1:0] build_buf,
    input logic start_valid,
    input logic [BUF_W-1:0] start_buffer,
    input logic staged_take,
    input logic [BUF_W-1:0] staged_buffer,
    input err_e staged_err
);

  localparam logic [2:0] BUF_DISPATCH = 3'd1;
  localparam logic [2:0] BUF_PHASE1 = 3'd2;
  localparam logic [2:0] BUF_STAGED = 3'd3;
  localparam logic [2:0] BUF_PHASE2 = 3'd4;

  // Staged blocks in a strict order, and one buffer per context in phase 2
  logic order_broken;
  logic shared_ctx;

  always_comb begin
    order_broken = 1'b0;
    shared_ctx = 1'b0;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      for (int c = 0; c < STAGE_BUFFERS; c++) begin
        if (b != c && buf_state_bits[b] == BUF_STAGED && buf_state_bits[c] == BUF_STAGED && buf_newer[b][c] == buf_newer[c][b]) order_broken = 1'b1;
        if (b != c && buf_state_bits[b] == BUF_PHASE2 && buf_state_bits[c] == BUF_PHASE2 && buf_ctx[b] == buf_ctx[c]) shared_ctx = 1'b1;
      end
    end
  end

  staged_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_broken);

  // The order against the cycles in which the buffers were staged. One buffer
  // stages at most each cycle, and a pair is compared from the cycle after the
  // later one staged.
  logic [2:0] state_last[STAGE_BUFFERS];
  int unsigned staged_count;
  int unsigned staged_stamp[STAGE_BUFFERS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_count <= 0;
      for (int b = 0; b < STAGE_BUFFERS; b++) state_last[b] <= '0;
    end else begin
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        state_last[b] <= buf_state_bits[b];
        if (buf_state_bits[b] == BUF_STAGED && state_last[b] != BUF_STAGED) begin
          staged_stamp[b] <= staged_count;
          staged_count <= staged_count + 1;
        end
      end
    end
  end

  for (genvar b = 0; b < STAGE_BUFFERS; b++) begin : g_order
    for (genvar c = 0; c < STAGE_BUFFERS; c++) begin : g_pair
      if (b != c) begin : g_other
        staged_order_exact :
        assert property (@(posedge clk) disable iff (!rst_n)
            buf_state_bits[b] == BUF_STAGED && state_last[b] == BUF_STAGED && buf_state_bits[c] == BUF_STAGED && state_last[c] == BUF_STAGED
            |-> buf_newer[b][c] == (staged_stamp[b] > staged_stamp[c]));
      end
    end
  end
  one_buffer_per_context :
  assert property (@(posedge clk) disable iff (!rst_n) !shared_ctx);

  // Moves only from the state before
  commit_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> any_free_buf);
  dispatch_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_take |-> buf_state_bits[dispatch_buf] == BUF_DISPATCH);
  phase2_from_staged :
  assert property (@(posedge clk) disable iff (!rst_n) phase2_go |-> buf_state_bits[phase2_buf] == BUF_STAGED);

  // A start cursor comes once for a fresh UCI block in phase 1, and a block
  // that stages without error has its cursor, from the walker or from its
  // refill's pool entry
  logic cursor_held[STAGE_BUFFERS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < STAGE_BUFFERS; b++) cursor_held[b] <= 1'b0;
    end else begin
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        if (buf_state_bits[b] == '0) cursor_held[b] <= 1'b0;
        if (build_valid && build_cb.reload && build_buf == BUF_W'(b)) cursor_held[b] <= 1'b1;
        if (start_valid && start_buffer == BUF_W'(b)) cursor_held[b] <= 1'b1;
      end
    end
  end

  cursor_for_fresh_block :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |->
      buf_state_bits[start_buffer] == BUF_PHASE1 && buf_rec[start_buffer].uci && !buf_rec[start_buffer].reload && !cursor_held[start_buffer]);
  cursor_before_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      staged_take && staged_err == ERR_NONE && !buf_expired[staged_buffer] && buf_rec[staged_buffer].uci |-> cursor_held[staged_buffer]);

endmodule

bind ly_sched_buf ly_sched_buf_chk u_ly_sched_buf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .buf_state_bits(buf_state_bits),
    .buf_ctx(buf_ctx),
    .buf_newer(buf_newer),
    .commit(commit),
    .any_free_buf(any_free_buf),
    .dispatch_take(dispatch_take),
    .dispatch_buf(dispatch_buf),
    .phase2_go(phase2_go),
    .phase2_buf(phase2_buf),
    .buf_rec(buf_rec),
    .buf_expired(buf_expired),
    .build_valid(build_valid),
    .build_cb(build_cb),
    .build_buf(build_buf),
    .start_valid(start_valid),
    .start_buffer(start_buffer),
    .staged_take(staged_take),
    .staged_buffer(staged_buffer),
    .staged_err(staged_err)
);
