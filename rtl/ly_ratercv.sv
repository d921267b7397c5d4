// Rate recovery of phase 1: de-interleaving, circular-buffer placement and
// repetition accumulation into the code block's staging buffer. A beat of 32
// LLRs is split into its Qm sub-streams, each lane places its share at its own
// write pointer, and full line-buffer words are added into the even or odd bank
// of the buffer, one read-modify-write per bank and cycle. Code blocks arrive
// back to back: the first beat of the next one starts its setup as it enters
// the input queue, and it starts streaming while the block ahead still drains
// its last words and waits to be reported as staged.
module ly_ratercv
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ly_llr_if.dst llr,
    ly_cb_if.src staged,
    ly_stage_if.ram stage,
    ly_ctl_if.load ctl
);

  localparam int unsigned STREAMS = 8;
  localparam int unsigned STAGE_WORDS = (COLS_MAX * ZC_MAX + LLRS_PER_CYCLE - 1) / LLRS_PER_CYCLE;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_WORDS);
  localparam int unsigned BANK_ROWS = (STAGE_WORDS + 1) / 2;
  localparam int unsigned BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned WORD_W = NCB_W - 5;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned COUNT_W = $clog2(LLRS_PER_CYCLE + 1);
  localparam int unsigned PENDING_W = 7;
  localparam int unsigned INPUT_DEPTH = 16;
  localparam int unsigned INPUT_LEVEL_W = $clog2(INPUT_DEPTH + 1);
  localparam int unsigned BEAT_W = LLRS_PER_CYCLE * CH_W + COUNT_W + 3;
  localparam int unsigned BUFFER_SLOTS = 1 << BUF_W;

  typedef enum logic {
    IDLE,
    STREAM
  } state_e;

  typedef struct packed {
    logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] llr;
    logic [COUNT_W-1:0] count;
    logic first;
    logic last;
    logic err;
  } beat_t;

  state_e state;

  // Input beats
  logic head_valid;
  logic head_pop;
  beat_t head;
  beat_t head_raw;
  // Level is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INPUT_LEVEL_W-1:0] input_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tail;
  logic input_ready;
  logic report_valid;

  // Next code block, taken from its first beat as it enters the queue
  logic next_valid;
  cb_t next_cb;
  logic [BUF_W-1:0] next_buffer;
  logic next_tail;
  logic next_abort;
  logic next_setup;
  logic capture;

  // Active code block
  cb_t active_cb;
  logic [BUF_W-1:0] active_buffer;
  logic abort_seen;
  logic [3:0] qm;
  logic [2:0] phase;
  logic [2:0] phase_next;

  // Setup results
  logic setup_start;
  logic setup_done;
  logic [NCB_W-1:0] start_position[STREAMS];
  logic [NCB_W-1:0] start_distance[STREAMS];
  logic [STREAMS-1:0] start_in_head;
  logic [E_W-1:0] stream_count;
  logic [NCB_W-1:0] setup_filler_end;
  logic [NCB_W-1:0] setup_filler_distance;
  logic [NCB_W-1:0] setup_wrap_position;
  logic [NCB_W-1:0] setup_wrap_distance;
  logic setup_wrap_in_head;
  logic [NCB_W-1:0] setup_fill_end;

  // Constants of the active code block
  logic [NCB_W-1:0] filler_end;
  logic [NCB_W-1:0] filler_distance;
  logic [NCB_W-1:0] wrap_position;
  logic [NCB_W-1:0] wrap_distance;
  logic wrap_in_head;
  logic [NCB_W-1:0] fill_end;

  // Lanes
  logic load;
  logic step;
  logic beat_done;
  logic [STREAMS-1:0] lane_done;
  logic [STREAMS-1:0] push_valid;
  logic [WORD_W-1:0] push_word[STREAMS];
  logic [STREAMS-1:0][LLRS_PER_CYCLE-1:0][CH_W-1:0] push_data;
  logic [2:0] first_lane[STREAMS];
  logic [STREAMS-1:0][5:0] share_next;

  // Banks
  logic [1:0][STREAMS-1:0] bank_push;
  logic [BANK_ROW_W-1:0] push_row[STREAMS];
  logic [1:0][STREAMS-1:0] bank_full;
  logic [1:0] commit_valid;
  logic [BUF_W-1:0] commit_buffer[2];
  logic [1:0][LLRS_PER_CYCLE-1:0][APP_W-1:0] bank_read_data;
  logic [1:0] bank_read;
  logic read_bank;

  // Words pushed and not yet written, per buffer
  logic [PENDING_W-1:0] in_flight[STAGE_BUFFERS];
  logic report_drained;

  // Abort bits over every buffer number. In the large build a two-bit number
  // can name a fourth buffer, which reads as not aborted.
  logic [BUFFER_SLOTS-1:0] stage_abort;

  // Report waiting for its buffer to drain
  logic report_pending;
  cb_t report_cb;
  logic [BUF_W-1:0] report_buffer;
  err_e report_err;
  err_e end_err;

  always_comb begin
    stage_abort = '0;
    for (int b = 0; b < STAGE_BUFFERS; b++) stage_abort[b] = ctl.abort_stage[b];
  end

  // Input queue. A first beat waits outside while the next slot is taken.
  assign llr.ready = rst_n && input_ready && !(llr.first && next_valid);
  assign capture   = llr.valid && llr.ready && llr.first;

  ly_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(INPUT_DEPTH)
  ) u_input (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(llr.valid && llr.ready),
      .in_ready(input_ready),
      .in_data({llr.llr, llr.count, llr.first, llr.last, llr.err}),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head_raw),
      .level(input_level)
  );
  assign head = head_raw;

  // An aborted stream ends with an empty beat
  assign tail = head.last && (head.count == '0);

  // Control. The next block may start while the report of the one ahead is
  // pending, on its own buffer, but its last beat waits for the report slot.
  assign setup_start = next_valid && !next_tail && !next_setup;
  assign load = (state == IDLE) && head_valid && head.first && !tail && next_setup && setup_done && !setup_start;
  assign step = (state == STREAM) && head_valid && !tail && !(|bank_full) && !(head.last && report_pending);
  assign beat_done = step && (&lane_done);

  always_comb begin
    head_pop = 1'b0;
    if (head_valid && tail && !report_pending) head_pop = 1'b1;
    if (beat_done) head_pop = 1'b1;
  end

  // Sub-stream order of the next beat, which rotates only for Qm 6
  assign phase_next = (qm == 4'd6) ? ((phase >= 3'd4) ? phase - 3'd4 : phase + 3'd2) : '0;

  always_comb begin
    if (abort_seen || tail || stage_abort[active_buffer]) end_err = ERR_DEADLINE;
    else if (head.err) end_err = ERR_LLR_READ;
    else end_err = ERR_NONE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      active_cb <= '0;
      active_buffer <= '0;
      abort_seen <= 1'b0;
      qm <= '0;
      phase <= '0;
      report_pending <= 1'b0;
      report_cb <= '0;
      report_buffer <= '0;
      report_err <= ERR_NONE;
      next_valid <= 1'b0;
      next_cb <= '0;
      next_buffer <= '0;
      next_tail <= 1'b0;
      next_abort <= 1'b0;
      next_setup <= 1'b0;
      filler_end <= '0;
      filler_distance <= '0;
      wrap_position <= '0;
      wrap_distance <= '0;
      wrap_in_head <= 1'b0;
      fill_end <= '0;
    end else begin
      if (state == STREAM && stage_abort[active_buffer]) abort_seen <= 1'b1;

      // Next slot
      if (next_valid && stage_abort[next_buffer]) next_abort <= 1'b1;
      if (setup_start) next_setup <= 1'b1;
      if (load || (state == IDLE && head_pop)) next_valid <= 1'b0;
      if (capture) begin
        next_valid <= 1'b1;
        next_cb <= llr.cb;
        next_buffer <= llr.buffer;
        next_tail <= llr.last && (llr.count == '0);
        next_abort <= stage_abort[llr.buffer];
        next_setup <= 1'b0;
      end

      if (load) begin
        state <= STREAM;
        phase <= '0;
        active_cb <= next_cb;
        active_buffer <= next_buffer;
        abort_seen <= next_abort;
        qm <= next_cb.qm;
        filler_end <= setup_filler_end;
        filler_distance <= setup_filler_distance;
        wrap_position <= setup_wrap_position;
        wrap_distance <= setup_wrap_distance;
        wrap_in_head <= setup_wrap_in_head;
        fill_end <= setup_fill_end;
      end else if (beat_done) begin
        phase <= phase_next;
      end

      // End of the code block's stream
      if (head_pop && head.last) begin
        state <= IDLE;
        report_pending <= 1'b1;
        report_cb <= (state == STREAM) ? active_cb : next_cb;
        report_cb.fill_end <= (state == STREAM) ? fill_end : '0;
        report_buffer <= (state == STREAM) ? active_buffer : next_buffer;
        report_err <= (state == STREAM) ? end_err : ERR_DEADLINE;
      end

      if (report_pending && report_drained && !(report_valid && !staged.ready)) report_pending <= 1'b0;
    end
  end

  // Staged report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
      staged.cb <= '0;
      staged.buffer <= '0;
      staged.err <= ERR_NONE;
    end else begin
      if (report_valid && staged.ready) report_valid <= 1'b0;
      if (report_pending && report_drained && !(report_valid && !staged.ready)) begin
        report_valid <= 1'b1;
        staged.cb <= report_cb;
        staged.buffer <= report_buffer;
        staged.err <= report_err;
      end
    end
  end
  assign staged.valid = rst_n && report_valid;
  assign staged.ctx   = '0;

  ly_ratercv_setup #(
      .STREAMS(STREAMS)
  ) u_setup (
      .clk(clk),
      .rst_n(rst_n),
      .start(setup_start),
      .cb_bg2(next_cb.bg2),
      .cb_zc(next_cb.zc),
      .cb_filler(next_cb.filler),
      .cb_ncb(next_cb.ncb),
      .cb_rv(next_cb.rv),
      .cb_qm(next_cb.qm),
      .cb_e(next_cb.e),
      .cb_e_max(next_cb.e_max),
      .done(setup_done),
      .start_position(start_position),
      .start_distance(start_distance),
      .start_in_head(start_in_head),
      .count(stream_count),
      .filler_end(setup_filler_end),
      .filler_distance(setup_filler_distance),
      .wrap_position(setup_wrap_position),
      .wrap_distance(setup_wrap_distance),
      .wrap_in_head(setup_wrap_in_head),
      .fill_end(setup_fill_end)
  );

  // First lane of each sub-stream in the beat
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      first_lane[s] = 3'(s);
      if (qm == 4'd6 && s < 6) first_lane[s] = (3'(s) >= phase) ? 3'(s) - phase : 3'(s) + 3'd6 - phase;
    end
  end

  // Share of a full beat per lane, which each lane loads at the start of the
  // code block and at the end of every beat. The lanes' end-of-beat test then
  // starts from a flop instead of the Qm decode, which is too slow on the path
  // into the input queue.
  function automatic logic [5:0] full_share(input logic [3:0] order, input logic [2:0] beat_phase, input int unsigned lane);
    logic [2:0] first;
    full_share = '0;
    case (order)
      4'd1: if (lane == 0) full_share = 6'd32;
      4'd2: if (lane < 2) full_share = 6'd16;
      4'd4: if (lane < 4) full_share = 6'd8;
      4'd8: full_share = 6'd4;
      4'd6: begin
        if (lane < 6) begin
          first = (3'(lane) >= beat_phase) ? 3'(lane) - beat_phase : 3'(lane) + 3'd6 - beat_phase;
          full_share = (first < 3'd2) ? 6'd6 : 6'd5;
        end
      end
      default: full_share = '0;
    endcase
  endfunction

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      share_next[s] = load ? full_share(next_cb.qm, '0, s) : full_share(qm, phase_next, s);
    end
  end

  // Lanes, each with the widest share its sub-stream can get
  for (genvar s = 0; s < STREAMS; s++) begin : g_lane
    localparam int unsigned SHARE_MAX = (s == 0) ? 32 : (s == 1) ? 16 : (s < 4) ? 8 : (s < 6) ? 6 : 4;
    logic [SHARE_MAX-1:0][CH_W-1:0] lane_llr;

    always_comb begin
      lane_llr = '0;
      for (int j = 0; j < SHARE_MAX; j++) begin
        case (qm)
          4'd1: lane_llr[j] = head.llr[j];
          4'd2: if (2 * j + s < LLRS_PER_CYCLE) lane_llr[j] = head.llr[2*j+s];
          4'd4: if (4 * j + s < LLRS_PER_CYCLE) lane_llr[j] = head.llr[4*j+s];
          4'd8: if (8 * j + s < LLRS_PER_CYCLE) lane_llr[j] = head.llr[8*j+s];
          4'd6: begin
            for (int f = 0; f < 6; f++) begin
              if (first_lane[s] == 3'(f) && 6 * j + f < LLRS_PER_CYCLE) lane_llr[j] = head.llr[6*j+f];
            end
          end
          default: lane_llr[j] = '0;
        endcase
      end
    end

    ly_ratercv_lane #(
        .SHARE_MAX(SHARE_MAX)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .load(load),
        .start_position(start_position[s]),
        .start_distance(start_distance[s]),
        .start_in_head(start_in_head[s]),
        .start_count((s < int'(next_cb.qm)) ? stream_count : '0),
        .filler_end(filler_end),
        .filler_distance(filler_distance),
        .wrap_position(wrap_position),
        .wrap_distance(wrap_distance),
        .wrap_in_head(wrap_in_head),
        .beat_llr(lane_llr),
        .next_share(share_next[s]),
        .step(step),
        .beat_done(beat_done),
        .lane_done(lane_done[s]),
        .push_valid(push_valid[s]),
        .push_word(push_word[s]),
        .push_data(push_data[s])
    );

    assign bank_push[0][s] = push_valid[s] && !push_word[s][0];
    assign bank_push[1][s] = push_valid[s] && push_word[s][0];
    assign push_row[s] = BANK_ROW_W'(push_word[s] >> 1);
  end

  // Stage read port
  assign bank_read[0] = stage.rd_en && !stage.addr[0];
  assign bank_read[1] = stage.rd_en && stage.addr[0];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    ly_ratercv_bank #(
        .STREAMS(STREAMS),
        .ROWS(BANK_ROWS),
        .AGE_W(AGE_W)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(bank_push[b]),
        .push_row(push_row),
        .push_data(push_data),
        .push_buffer(active_buffer),
        .step(step),
        .full(bank_full[b]),
        .clear(load),
        .clear_buffer(next_buffer),
        .read_en(bank_read[b]),
        .read_buffer(stage.buffer),
        .read_row(stage.addr[STAGE_ADDR_W-1:1]),
        .read_data(bank_read_data[b]),
        .commit_valid(commit_valid[b]),
        .commit_buffer(commit_buffer[b])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_bank  <= 1'b0;
      stage.data <= '0;
    end else begin
      if (stage.rd_en) read_bank <= stage.addr[0];
      stage.data <= bank_read_data[read_bank];
    end
  end

  // Drain count per buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < STAGE_BUFFERS; b++) in_flight[b] <= '0;
    end else begin
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        logic [PENDING_W-1:0] pushes;
        pushes = '0;
        if (active_buffer == BUF_W'(b)) begin
          for (int s = 0; s < STREAMS; s++) pushes = pushes + PENDING_W'(push_valid[s]);
        end
        in_flight[b] <= in_flight[b] + pushes - PENDING_W'(commit_valid[0] && commit_buffer[0] == BUF_W'(b)) -
            PENDING_W'(commit_valid[1] && commit_buffer[1] == BUF_W'(b));
      end
    end
  end

  // Drain of the reported buffer, read by compare
  always_comb begin
    report_drained = 1'b1;
    for (int b = 0; b < STAGE_BUFFERS; b++) if (report_buffer == BUF_W'(b)) report_drained = (in_flight[b] == '0);
  end

endmodule
