// UCI walker: classifies every byte of a code block's share of the grid on
// positions alone, ahead of the LLR data. A request walks from a cursor (or the
// grid's first byte) until the block's UL-SCH REs run out, or to the grid's end
// for the last block, and the cursor where the block ended leaves before its
// last beat does. The front cuts the grid into chunks of at most 16 REs of one
// symbol that start in one beat, so a beat takes one cycle for NL*Qm of 2 or
// more and two at NL*Qm = 1, plus a cycle for every further symbol it holds.
// Eight count stages mark the hop-0 and hop-1 counts of R, CSI part 1, CSI
// part 2 and HARQ-ACK in the standard's order, the rank stage classes each RE
// and ranks the UL-SCH REs, the cut stage ends the block at them, and the beat
// stage spreads the RE classes over bytes.
module ly_uci_walk
  import ly_uci_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    output logic req_ready,
    input uci_record_t req_record,
    input logic [QBYTES_W-1:0] req_qbytes,
    input logic req_first,
    input logic [BYTE_W-1:0] req_origin,
    input uci_cursor_t req_cursor,
    input logic [COUNT_W-1:0] req_ulsch,
    input logic req_last,
    input logic stop,
    output logic beat_valid,
    input logic beat_ready,
    output logic [BEAT_W-1:0] beat_index,
    output byte_class_e [BEAT_BYTES-1:0] beat_class,
    output logic [UCI_BYTES_W-1:0] beat_uci_bytes,
    output logic [ULSCH_BYTES_W-1:0] beat_ulsch_bytes,
    output logic beat_cb_end,
    output logic [BYTE_W-1:0] beat_cb_end_byte,
    output logic beat_walk_end,
    output logic beat_grid_end,
    output logic cursor_valid,
    output uci_cursor_t cursor
);

  localparam int unsigned STAGES = CLASSES * HOPS;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_LOAD,
    WALK_RUN
  } walk_state_e;

  walk_state_e state;

  // Request
  uci_record_t record;
  logic [QBYTES_W-1:0] qbytes;
  uci_cursor_t start_cursor;
  logic last_block;
  logic load;
  logic flush;
  logic walk_over;
  logic [CHUNK_RES:0][START_W-1:0] step_bytes;

  // Planner
  logic plan_valid;
  logic plan_ready;
  uci_plan_t plan;

  // Front
  logic front_on;
  logic [RE_W-1:0] front_re;
  logic [BEAT_W-1:0] front_beat;
  logic [BYTE_W-1:0] front_offset;
  logic [CHUNK_RES-1:0] fits;
  logic fits_more;
  logic beat_advance;
  logic [RANK_W-1:0] fit_res;
  logic [RE_W-1:0] symbol_left;
  logic [RANK_W-1:0] chunk_res;
  logic [BYTE_W-1:0] next_offset;
  logic symbol_end;
  logic at_symbol_end;
  logic issue;
  logic skip;
  uci_chunk_t chunk;

  // Count stages, R first
  logic advance;
  logic [STAGES:0] stage_valid;
  uci_chunk_t stage_chunk[STAGES+1];
  count_marks_t [STAGES:0] stage_marks;
  count_marks_t [STAGES:0] stage_space;
  count_index_t [STAGES:0] stage_index;
  count_index_t [STAGES:0] stage_phase;

  // Rank stage
  logic [CLASSES-1:0][CHUNK_RES-1:0] class_marks;
  byte_class_e [CHUNK_RES-1:0] re_class;
  logic [CHUNK_RES-1:0] present;
  logic [CHUNK_RES-1:0] ulsch;
  logic [CHUNK_RES-1:0][RANK_W-1:0] ulsch_rank;
  logic [RANK_W-1:0] ulsch_count;

  // Cut stage
  logic cut_full;
  uci_chunk_t cut_chunk;
  // The marks travel on for the checkers alone
  /* verilator lint_off UNUSEDSIGNAL */
  count_marks_t cut_marks;
  /* verilator lint_on UNUSEDSIGNAL */
  count_marks_t cut_space;
  count_index_t cut_index;
  count_index_t cut_phase;
  byte_class_e [CHUNK_RES-1:0] cut_class;
  logic [CHUNK_RES-1:0] cut_ulsch;
  logic [CHUNK_RES-1:0][RANK_W-1:0] cut_rank;
  logic [RANK_W-1:0] cut_count;
  logic [COUNT_W-1:0] ulsch_left;
  logic block_end;
  logic [RANK_W-2:0] end_re;
  logic cut;
  logic [RANK_W-1:0] kept_res;
  logic finished;
  logic cut_valid;
  logic cut_take;
  logic end_pending;
  // The cursor reads the position and plan fields of the chunk kept here
  /* verilator lint_off UNUSEDSIGNAL */
  uci_chunk_t end_chunk;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RANK_W-1:0] end_res;
  count_marks_t end_space;
  count_index_t end_index;
  count_index_t end_phase;
  uci_cursor_t end_cursor;

  // Beat stage
  logic out_valid;
  logic [BEAT_W-1:0] out_beat;
  logic [BYTE_W-1:0] out_offset;
  logic [RANK_W-1:0] out_res;
  byte_class_e [CHUNK_RES-1:0] out_class;
  logic out_beat_done;
  logic out_walk_last;
  logic out_grid_last;
  logic out_cb_end;
  logic [RANK_W-2:0] out_cb_end_re;
  logic beat_busy;
  logic pipe_busy;

  // Request and load
  assign req_ready = (state == WALK_IDLE) && rst_n;
  assign load = (state == WALK_LOAD);
  assign flush = load || stop;
  assign walk_over = (state == WALK_RUN) && !front_on && !pipe_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
    end else if (stop) begin
      state <= WALK_IDLE;
    end else begin
      case (state)
        WALK_IDLE: if (req_valid) state <= WALK_LOAD;
        WALK_LOAD: state <= WALK_RUN;
        WALK_RUN:  if (walk_over) state <= WALK_IDLE;
        default:   state <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      record <= req_record;
      qbytes <= req_qbytes;
      start_cursor <= req_first ? cursor_at_start(req_record, req_origin) : req_cursor;
      last_block <= req_last;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int j = 0; j <= CHUNK_RES; j++) step_bytes[j] <= START_W'(j) * START_W'(qbytes);
    end
  end

  ly_uci_plan u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .start(load),
      .stop(walk_over || stop),
      .record(record),
      .start_hop(start_cursor.hop),
      .start_symbol(start_cursor.symbol),
      .start_remaining(start_cursor.remaining),
      .plan_valid(plan_valid),
      .plan_ready(plan_ready),
      .plan(plan)
  );

  // Front: the REs of the current symbol that start in the current beat, at
  // most 16. A restored cursor can sit at its symbol's end, which we pass over.
  always_comb begin
    for (int j = 0; j < CHUNK_RES; j++) fits[j] = (START_W'(front_offset) + step_bytes[j]) < START_W'(BEAT_BYTES);
  end
  assign fits_more = (START_W'(front_offset) + step_bytes[CHUNK_RES]) < START_W'(BEAT_BYTES);
  assign fit_res = count_res(fits);
  assign symbol_left = plan.data_res - front_re;
  assign chunk_res = (symbol_left < RE_W'(fit_res)) ? RANK_W'(symbol_left) : fit_res;
  assign next_offset = BYTE_W'(START_W'(front_offset) + start_of(step_bytes, chunk_res));

  // The beat is done when the beat, not the symbol or the chunk size, ended
  // the chunk. This skips the sum above, which sits on the front's longest path.
  assign beat_advance = (symbol_left >= RE_W'(fit_res)) && !((fit_res == RANK_W'(CHUNK_RES)) && fits_more);
  assign symbol_end = (symbol_left == RE_W'(chunk_res));
  assign at_symbol_end = (front_re == plan.data_res);
  assign issue = advance && front_on && plan_valid && !at_symbol_end;
  assign skip = advance && front_on && plan_valid && at_symbol_end;
  assign plan_ready = (issue && symbol_end) || skip;

  always_comb begin
    chunk.plan = plan;
    chunk.re = front_re;
    chunk.res = chunk_res;
    chunk.beat = front_beat;
    chunk.offset = front_offset;
    chunk.grid_last = symbol_end && plan.last;
    chunk.beat_done = beat_advance || (symbol_end && plan.last);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_on <= 1'b0;
      front_re <= '0;
      front_beat <= '0;
      front_offset <= '0;
    end else if (stop) begin
      front_on <= 1'b0;
    end else if (load) begin
      front_on <= 1'b1;
      front_re <= start_cursor.re;
      front_beat <= start_cursor.beat;
      front_offset <= start_cursor.offset;
    end else begin
      if (cut || (skip && plan.last) || (issue && symbol_end && plan.last)) front_on <= 1'b0;
      if (skip) front_re <= '0;
      if (issue) begin
        front_re <= symbol_end ? '0 : front_re + RE_W'(chunk_res);
        front_beat <= front_beat + BEAT_W'(beat_advance);
        front_offset <= next_offset;
      end
    end
  end

  // Chunk register ahead of the class stages
  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid[0] <= 1'b0;
    else if (flush) stage_valid[0] <= 1'b0;
    else if (advance) stage_valid[0] <= issue;
  end

  always_ff @(posedge clk) begin
    if (advance) stage_chunk[0] <= chunk;
  end

  // Count stages
  assign stage_marks[0] = '0;
  assign stage_space[0] = '0;
  assign stage_index[0] = '0;
  assign stage_phase[0] = '0;

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    for (genvar h = 0; h < HOPS; h++) begin : g_hop
      ly_uci_class #(
          .CLASS(c),
          .HOP  (h)
      ) u_class (
          .clk(clk),
          .rst_n(rst_n),
          .advance(advance),
          .ack_small(record.ack_small),
          .load(flush),
          .load_index(start_cursor.index[c][h]),
          .load_phase(start_cursor.phase[c][h]),
          .in_valid(stage_valid[c*HOPS+h]),
          .in_chunk(stage_chunk[c*HOPS+h]),
          .in_marks(stage_marks[c*HOPS+h]),
          .in_space(stage_space[c*HOPS+h]),
          .in_index(stage_index[c*HOPS+h]),
          .in_phase(stage_phase[c*HOPS+h]),
          .out_valid(stage_valid[c*HOPS+h+1]),
          .out_chunk(stage_chunk[c*HOPS+h+1]),
          .out_marks(stage_marks[c*HOPS+h+1]),
          .out_space(stage_space[c*HOPS+h+1]),
          .out_index(stage_index[c*HOPS+h+1]),
          .out_phase(stage_phase[c*HOPS+h+1])
      );
    end
  end

  // Class of each RE
  assign present = res_below(stage_chunk[STAGES].res);

  always_comb begin
    for (int c = 0; c < CLASSES; c++) class_marks[c] = stage_marks[STAGES][c][0] | stage_marks[STAGES][c][1];
  end

  always_comb begin
    logic ack_late;
    logic csi2_late;
    for (int j = 0; j < CHUNK_RES; j++) begin
      ack_late  = stage_marks[STAGES][CLASS_ACK][1][j];
      csi2_late = stage_marks[STAGES][CLASS_CSI2][1][j];
      if (!present[j]) begin
        re_class[j] = BYTE_NONE;
      end else if (record.ack_small && class_marks[CLASS_ACK][j]) begin
        if (!class_marks[CLASS_CSI2][j]) re_class[j] = ack_late ? BYTE_ULSCH_PUNCT_ACK1 : BYTE_ULSCH_PUNCT;
        else if (ack_late) re_class[j] = csi2_late ? BYTE_PUNCT_ACK1_CSI2_1 : BYTE_PUNCT_ACK1_CSI2_0;
        else re_class[j] = csi2_late ? BYTE_PUNCT_ACK0_CSI2_1 : BYTE_CSI2_PUNCT;
      end else if (!record.ack_small && class_marks[CLASS_R][j]) begin
        re_class[j] = stage_marks[STAGES][CLASS_R][1][j] ? BYTE_ACK1 : BYTE_ACK;
      end else if (class_marks[CLASS_CSI1][j]) begin
        re_class[j] = stage_marks[STAGES][CLASS_CSI1][1][j] ? BYTE_CSI1_HOP1 : BYTE_CSI1;
      end else if (class_marks[CLASS_CSI2][j]) begin
        re_class[j] = csi2_late ? BYTE_CSI2_HOP1 : BYTE_CSI2;
      end else begin
        re_class[j] = BYTE_ULSCH;
      end
      ulsch[j] = is_ulsch_byte(re_class[j]);
    end
  end

  // UL-SCH REs and their ranks
  always_comb begin
    for (int j = 0; j < CHUNK_RES; j++) ulsch_rank[j] = count_res(ulsch & res_below(RANK_W'(j)));
  end
  assign ulsch_count = count_res(ulsch);

  // Register ahead of the cut stage. The classes and ranks are worked out a
  // stage early to leave only the compares with ulsch_left on its loop.
  always_ff @(posedge clk) begin
    if (!rst_n) cut_full <= 1'b0;
    else if (flush) cut_full <= 1'b0;
    else if (advance) cut_full <= stage_valid[STAGES];
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      cut_chunk <= stage_chunk[STAGES];
      cut_marks <= stage_marks[STAGES];
      cut_space <= stage_space[STAGES];
      cut_index <= stage_index[STAGES];
      cut_phase <= stage_phase[STAGES];
      cut_class <= re_class;
      cut_ulsch <= ulsch;
      cut_rank  <= ulsch_rank;
      cut_count <= ulsch_count;
    end
  end

  // The block ends at its last UL-SCH RE. Every block but the last stops there.
  assign block_end = (ulsch_left != '0) && (COUNT_W'(cut_count) >= ulsch_left);

  always_comb begin
    end_re = '0;
    for (int j = 0; j < CHUNK_RES; j++) begin
      if (cut_ulsch[j] && (COUNT_W'(cut_rank[j]) == ulsch_left - 1'b1)) end_re = (RANK_W - 1)'(j);
    end
  end

  assign cut_valid = cut_full && !finished;
  assign cut_take = advance && cut_valid;
  assign cut = cut_take && block_end && !last_block;
  assign kept_res = (block_end && !last_block) ? RANK_W'(end_re) + 1'b1 : cut_chunk.res;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ulsch_left <= '0;
      finished   <= 1'b0;
    end else if (req_valid && req_ready) begin
      ulsch_left <= req_ulsch;
      finished   <= 1'b0;
    end else if (cut_take) begin
      ulsch_left <= block_end ? '0 : ulsch_left - COUNT_W'(cut_count);
      if (cut) finished <= 1'b1;
    end
  end

  // Cursor after the block's last UL-SCH RE. We take the cut chunk's state
  // first and work out the cursor a cycle later, which still leaves it ahead of
  // the block's last beat.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending  <= 1'b0;
      cursor_valid <= 1'b0;
    end else begin
      end_pending  <= cut && !stop;
      cursor_valid <= end_pending && !stop;
    end
  end

  always_ff @(posedge clk) begin
    if (cut) begin
      end_chunk <= cut_chunk;
      end_res   <= kept_res;
      end_space <= cut_space;
      end_index <= cut_index;
      end_phase <= cut_phase;
    end
  end

  always_comb begin
    logic [RANK_W-1:0] passed;
    logic [RE_W-1:0] phase_sum;
    logic [START_W-1:0] next;
    end_cursor.hop = end_chunk.plan.hop;
    end_cursor.symbol = end_chunk.plan.symbol;
    end_cursor.re = end_chunk.re + RE_W'(end_res);
    end_cursor.origin = start_cursor.origin;
    next = START_W'(end_chunk.offset) + start_of(step_bytes, end_res);
    end_cursor.beat = end_chunk.beat + BEAT_W'(next[START_W-1:BYTE_W]);
    end_cursor.offset = next[BYTE_W-1:0];
    for (int c = 0; c < CLASSES; c++) begin
      for (int h = 0; h < HOPS; h++) begin
        passed = count_res(end_space[c][h] & res_below(end_res));
        phase_sum = end_phase[c][h] + RE_W'(passed);
        end_cursor.remaining[c][h] = end_chunk.plan.classes[c][h].remaining;
        end_cursor.index[c][h] = end_index[c][h] + RE_W'(passed);
        end_cursor.phase[c][h] = (phase_sum >= end_chunk.plan.classes[c][h].period) ? phase_sum - end_chunk.plan.classes[c][h].period : phase_sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_pending) cursor <= end_cursor;
  end

  // Beat stage
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (flush) out_valid <= 1'b0;
    else if (advance) out_valid <= cut_valid;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_beat <= cut_chunk.beat;
      out_offset <= cut_chunk.offset;
      out_res <= kept_res;
      out_class <= cut_class;
      out_beat_done <= cut_chunk.beat_done;
      out_walk_last <= (block_end && !last_block) || cut_chunk.grid_last;
      out_grid_last <= cut_chunk.grid_last && !(block_end && !last_block);
      out_cb_end <= block_end;
      out_cb_end_re <= end_re;
    end
  end

  ly_uci_beat u_beat (
      .clk(clk),
      .rst_n(rst_n),
      .start(flush),
      .start_beat(start_cursor.beat),
      .step_bytes(step_bytes),
      .advance(advance),
      .busy(beat_busy),
      .in_valid(out_valid),
      .in_beat(out_beat),
      .in_offset(out_offset),
      .in_res(out_res),
      .in_class(out_class),
      .in_beat_done(out_beat_done),
      .in_walk_last(out_walk_last),
      .in_grid_last(out_grid_last),
      .in_cb_end(out_cb_end),
      .in_cb_end_re(out_cb_end_re),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_index(beat_index),
      .beat_class(beat_class),
      .beat_uci_bytes(beat_uci_bytes),
      .beat_ulsch_bytes(beat_ulsch_bytes),
      .beat_cb_end(beat_cb_end),
      .beat_cb_end_byte(beat_cb_end_byte),
      .beat_walk_end(beat_walk_end),
      .beat_grid_end(beat_grid_end)
  );

  assign pipe_busy = (|stage_valid) || cut_full || out_valid || beat_busy;

endmodule
