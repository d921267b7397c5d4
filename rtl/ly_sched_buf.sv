// Scheduler staging buffers: state and record of the code block in each
// buffer, from dispatch through both load phases, and the order in which the
// staged blocks finished their first phase. A buffer in phase 2 is freed when
// the context it loads reports the end of the load. Beside each record we keep
// the start cursor of a UCI block, from the walker for a fresh block and from
// the pool entry for a refill.
module ly_sched_buf
  import ly_pkg::*;
  import ly_uci_pkg::uci_cursor_t;
(
    input logic clk,
    input logic rst_n,
    input logic tag_expired[JOBS],

    input logic commit,
    input logic [UE_W-1:0] commit_ue,
    input logic [TAG_W-1:0] commit_tag,
    input logic [C_W-1:0] commit_cb,
    input logic build_valid,
    input cb_t build_cb,
    input logic [BUF_W-1:0] build_buf,
    input logic dispatch_take,
    input logic [BUF_W-1:0] dispatch_buf,
    input uci_cursor_t build_cursor,
    input logic start_valid,
    input logic [BUF_W-1:0] start_buffer,
    input uci_cursor_t start_cursor,

    input logic staged_take,
    input logic [BUF_W-1:0] staged_buffer,
    input err_e staged_err,
    input logic [NCB_W-1:0] staged_fill_end,
    input logic stale_drop,
    input logic [BUF_W-1:0] stale_buf,

    input logic phase2_go,
    input logic [BUF_W-1:0] phase2_buf,
    input logic [GCTX_W-1:0] phase2_ctx,
    input logic loaded_take,
    input logic [GCTX_W-1:0] loaded_ctx,

    output logic [2:0] buf_state_bits[STAGE_BUFFERS],
    output logic [2:0] buf_next_bits[STAGE_BUFFERS],
    output logic [UE_W-1:0] buf_ue[STAGE_BUFFERS],
    output cb_t buf_rec[STAGE_BUFFERS],
    output uci_cursor_t buf_cursor[STAGE_BUFFERS],
    output logic buf_expired[STAGE_BUFFERS],
    output logic buf_newer[STAGE_BUFFERS][STAGE_BUFFERS],
    output logic any_free_buf,
    output logic [BUF_W-1:0] free_buf,
    output logic abort_stage[STAGE_BUFFERS]
);

  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_DISPATCH,
    BUF_PHASE1,
    BUF_STAGED,
    BUF_PHASE2
  } buf_state_e;

  buf_state_e buf_state[STAGE_BUFFERS];
  logic [GCTX_W-1:0] buf_ctx[STAGE_BUFFERS];
  logic staged_expired;

  // Lowest free buffer
  always_comb begin
    any_free_buf = 1'b0;
    free_buf = '0;
    for (int b = STAGE_BUFFERS - 1; b >= 0; b--) begin
      if (buf_state[b] == BUF_FREE) begin
        any_free_buf = 1'b1;
        free_buf = BUF_W'(b);
      end
    end
  end

  // Expiry of the staged buffer, read by compare since a two-bit number can
  // name a fourth buffer
  always_comb begin
    staged_expired = 1'b0;
    for (int b = 0; b < STAGE_BUFFERS; b++) if (staged_buffer == BUF_W'(b)) staged_expired = buf_expired[b];
  end

  // Next state from every change but a commit. The dispatch checks its commit
  // against this state from the pick cycle, in which no commit can come, to keep
  // the state compares off the commit's path.
  buf_state_e buf_next[STAGE_BUFFERS];

  always_comb begin
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      buf_next[b] = buf_state[b];
      if (dispatch_take && dispatch_buf == BUF_W'(b)) buf_next[b] = BUF_PHASE1;

      // End of phase 1
      if (staged_take && staged_buffer == BUF_W'(b)) buf_next[b] = (staged_err != ERR_NONE || staged_expired) ? BUF_FREE : BUF_STAGED;
      if (stale_drop && stale_buf == BUF_W'(b)) buf_next[b] = BUF_FREE;

      // Phase 2
      if (phase2_go && phase2_buf == BUF_W'(b)) buf_next[b] = BUF_PHASE2;
      if (loaded_take && buf_state[b] == BUF_PHASE2 && buf_ctx[b] == loaded_ctx) buf_next[b] = BUF_FREE;
    end
  end

  // A commit takes a free buffer, which no other change names
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        buf_state[b] <= BUF_FREE;
        for (int c = 0; c < STAGE_BUFFERS; c++) buf_newer[b][c] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < STAGE_BUFFERS; b++) buf_state[b] <= (commit && free_buf == BUF_W'(b)) ? BUF_DISPATCH : buf_next[b];

      // The buffer staged last is newer than every other
      if (staged_take) begin
        if (staged_err == ERR_NONE && !staged_expired) begin
          for (int c = 0; c < STAGE_BUFFERS; c++) begin
            buf_newer[staged_buffer][c] <= (BUF_W'(c) != staged_buffer);
            buf_newer[c][staged_buffer] <= 1'b0;
          end
        end
      end
    end
  end

  // Records
  always_ff @(posedge clk) begin
    if (commit) begin
      buf_rec[free_buf].ue  <= commit_ue;
      buf_rec[free_buf].tag <= commit_tag;
      buf_rec[free_buf].cb  <= commit_cb;
    end
    if (build_valid) buf_rec[build_buf] <= build_cb;
    if (staged_take && staged_err == ERR_NONE) buf_rec[staged_buffer].fill_end <= staged_fill_end;
    if (phase2_go) buf_ctx[phase2_buf] <= phase2_ctx;
  end

  // Start cursors. A fresh block's cursor comes while the block is in phase 1,
  // and a refill's with its record, so the two writes never name one buffer.
  always_ff @(posedge clk) begin
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (build_valid && build_cb.reload && build_buf == BUF_W'(b)) buf_cursor[b] <= build_cursor;
      if (start_valid && start_buffer == BUF_W'(b)) buf_cursor[b] <= start_cursor;
    end
  end

  always_comb begin
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      buf_state_bits[b] = buf_state[b];
      buf_next_bits[b] = buf_next[b];
      buf_ue[b] = buf_rec[b].ue;
      buf_expired[b] = tag_expired[buf_rec[b].tag];
      abort_stage[b] = (buf_state[b] == BUF_PHASE1 || buf_state[b] == BUF_PHASE2) && buf_expired[b];
    end
  end

endmodule
