// HARQ soft combining and phase 2 of the load path. The first code block of a
// job looks up its process in the pointer table, then every block streams its
// positions 32 a cycle: staged values are added to the stored soft buffer,
// written back, and cut into context columns. In the 4-bit format a beat holds
// two stream words, expanded to levels on the way in and quantized and packed
// on the way out. A reloaded block streams from its soft buffer alone, except a
// block of new data that is 4-bit or lost a soft-buffer write, which streams
// its staged values again. The table
// takes the new fill length once the job's last block and every soft-buffer
// write of the job came back clean, and the writer's end of the job empties
// the entry when any record of it has an error. The scheduler also looks up
// the process when a job starts, for the flush flag of its fail records.
module ly_harq
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ly_cb_if.dst phase2,
    ly_cb_if.src loaded,
    ly_stage_if.rd stage,
    ly_rd_if.req rd,
    ly_wr_if.req wr,
    ly_load_if.src load,
    ly_sbdone_if.src sbdone,
    ly_harq_lookup_if.harq lookup,
    ly_ctl_if.load ctl
);

  localparam int unsigned WORD = LLRS_PER_CYCLE;
  localparam int unsigned WORD_SHIFT = $clog2(WORD);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned INDEX_W = UE_W + HARQ_W;
  localparam int unsigned WORDS_W = NCB_W;
  localparam int unsigned APP_ADDR_W = $clog2(COLS_MAX * FOLD_MAX);
  localparam int unsigned STAGE_ADDR_W = $clog2((COLS_MAX * ZC_MAX + WORD - 1) / WORD);
  localparam int unsigned QUOTIENT_BITS = 7;

  typedef logic [LLRS_PER_CYCLE-1:0][APP_W-1:0] word_t;

  typedef struct packed {
    logic ndi;
    logic bg2;
    logic [ZC_W-1:0] zc;
    logic [C_W-1:0] c;
    logic [NCB_W-1:0] ncb;
    logic [ADDR_W-6:0] sb_start;
    logic sb_format;
    logic [NCB_W-1:0] fill;
  } entry_t;

  typedef struct packed {
    logic last;
    logic ok;
    logic [TAG_W-1:0] tag;
    logic [C_W-1:0] cb;
    logic [INDEX_W-1:0] index;
    entry_t entry;
  } mark_t;

  typedef enum logic [3:0] {
    IDLE,
    LOOKUP,
    LOOKUP_HOLD,
    LOOKUP_DATA,
    SIZE,
    LAYERS,
    EXTENT,
    START,
    STREAM,
    DRAIN,
    DONE,
    REPORT,
    MARK
  } state_e;

  state_e state;
  cb_t cb;

  // The block is taken inside on phase2_take, which leaves out the reset gate of
  // phase2.ready, so that the reset port reaches only the registers that reset
  logic phase2_take;
  logic [BUF_W-1:0] buffer;
  logic [GCTX_W-1:0] ctx;
  err_e err;
  logic first;
  logic gap;
  logic paired;
  logic combined_flag;
  logic flush_flag;

  // The shape holds where the soft buffer starts, window base included, so a window moved
  // between two jobs of a process makes the later one new data
  logic [ADDR_W-6:0] sb_start;

  // Job state, indexed by tag. A job is open from its first block in phase 2
  // to its last one or to its end from the writer, whichever comes first; next
  // is the block index expected after the latest.
  logic job_open[JOBS];
  logic [C_W-1:0] job_next[JOBS];
  logic job_ok[JOBS];
  logic [NCB_W-1:0] job_old[JOBS];
  logic [NCB_W-1:0] job_new[JOBS];
  logic job_combined[JOBS];
  logic job_flush[JOBS];

  // Sizes of the block
  logic [NCB_W-1:0] fill_old;
  logic [NCB_W-1:0] fill_new;
  logic [15:0] remainder;
  logic [16:0] divisor;
  logic [QUOTIENT_BITS-1:0] quotient;
  logic [2:0] bit_index;
  logic [ROW_W-1:0] layers;
  logic [COL_W-1:0] cols;
  logic [NCB_W-1:0] app_positions;
  logic [NCB_W-1:0] filler_lo;
  logic [NCB_W-1:0] filler_hi;
  logic [WORDS_W-1:0] words_read;
  logic [WORDS_W-1:0] words_stage;
  logic [WORDS_W-1:0] words_write;
  logic [WORDS_W-1:0] words_app;
  logic [WORDS_W-1:0] beats_read;
  logic [WORDS_W-1:0] beats_write;
  logic [WORDS_W-1:0] issue_word;

  // Format of the block, and a reload of new data that the scheduler sends
  // through phase 1 again, because its soft buffer holds only the quantized
  // copy or missed a write of the first load
  logic nibbles;
  logic from_llr;

  assign nibbles  = (cb.sb_format == SB_FORMAT_4);
  assign from_llr = cb.reload && !cb.combined && (nibbles || cb.sb_lost);

  // A reload from the pool owns no staging buffer, so the deadline stop of the buffer it names is another block's
  logic stage_abort;
  logic buffer_abort;

  // Read by compare, because in the large build a two-bit buffer number can
  // name a fourth buffer, which reads as not aborted
  always_comb begin
    buffer_abort = 1'b0;
    for (int b = 0; b < STAGE_BUFFERS; b++) if (buffer == BUF_W'(b)) buffer_abort = ctl.abort_stage[b];
  end

  assign stage_abort = buffer_abort && (!cb.reload || from_llr);

  logic [COL_W-1:0] info_cols;
  logic [ROW_W-1:0] graph_rows;

  assign info_cols  = cb.bg2 ? COL_W'(BG2_INFO_COLS) : COL_W'(BG1_INFO_COLS);
  assign graph_rows = cb.bg2 ? ROW_W'(BG2_ROWS) : ROW_W'(BG1_ROWS);

  // Pointer table
  logic table_rd;
  logic table_valid;
  entry_t table_entry;
  logic table_clear;
  logic table_wr;
  logic [INDEX_W-1:0] table_wr_index;
  entry_t table_wr_entry;
  logic [INDEX_W-1:0] cb_index;

  assign cb_index = {cb.ue, cb.harq};
  assign table_rd = (state == LOOKUP) && first;
  assign table_clear = (state == LOOKUP_DATA) && first;

  logic start_rd;
  logic [INDEX_W-1:0] start_index;
  logic start_table_valid;
  harq_key_t start_table_key;

  // Job ends from the writer
  logic end_valid;
  logic [TAG_W-1:0] end_tag;
  logic [INDEX_W-1:0] end_index;
  logic end_clean;

  always_ff @(posedge clk) begin
    if (!rst_n) end_valid <= 1'b0;
    else end_valid <= sbdone.end_valid;
  end

  always_ff @(posedge clk) begin
    end_tag   <= sbdone.end_tag;
    end_index <= {sbdone.end_ue, sbdone.end_harq};
    end_clean <= sbdone.end_clean;
  end

  ly_harq_table #(
      .ENTRY_W($bits(entry_t)),
      .START_W($bits(harq_key_t))
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(table_rd),
      .rd_index(cb_index),
      .rd_valid(table_valid),
      .rd_entry(table_entry),
      .start_rd_en(start_rd),
      .start_rd_index(start_index),
      .start_rd_valid(start_table_valid),
      .start_rd_entry(start_table_key),
      .clear(table_clear),
      .clear_index(cb_index),
      .drop(end_valid && !end_clean),
      .drop_index(end_index),
      .wr_en(table_wr),
      .wr_index(table_wr_index),
      .wr_entry(table_wr_entry)
  );

  // New data or retransmission
  logic same_shape;
  logic same_format;
  logic retransmission;
  logic shape_flush;
  logic [NCB_W-1:0] lookup_old;

  // The entry is registered as it leaves the RAM, whose read data comes late in the cycle
  logic stored_valid;
  entry_t stored_entry;

  always_ff @(posedge clk) begin
    if (state == LOOKUP_HOLD) begin
      stored_valid <= table_valid;
      stored_entry <= table_entry;
    end
  end

  assign same_shape = (stored_entry.bg2 == cb.bg2) && (stored_entry.zc == cb.zc) && (stored_entry.c == cb.c) && (stored_entry.ncb == cb.ncb)
      && (stored_entry.sb_start == sb_start);
  assign same_format = (stored_entry.sb_format == cb.sb_format);
  assign retransmission = stored_valid && (stored_entry.ndi == cb.ndi) && same_shape && same_format;
  assign shape_flush = stored_valid && (stored_entry.ndi == cb.ndi) && !(same_shape && same_format);
  assign lookup_old = retransmission ? stored_entry.fill : '0;

  // Lookup at a job's start
  ly_harq_start u_start (
      .clk(clk),
      .rst_n(rst_n),
      .lookup(lookup),
      .table_rd(start_rd),
      .table_index(start_index),
      .table_valid(start_table_valid),
      .table_key(start_table_key)
  );

  logic [NCB_W-1:0] lookup_new;

  logic [1:0] lookup_pick;

  always_comb begin
    if (!first) lookup_pick = 2'd0;
    else if (lookup_old > cb.fill_end) lookup_pick = 2'd1;
    else lookup_pick = 2'd2;
  end

  always_comb begin
    case (lookup_pick)
      2'd0: lookup_new = job_new[cb.tag];
      2'd1: lookup_new = lookup_old;
      default: lookup_new = cb.fill_end;
    endcase
  end

  // Engines
  logic stop;
  logic engines_start;
  logic [ADDR_W-6:0] window_lo;
  logic [ADDR_W-6:0] window_hi;
  logic [ADDR_W-6:0] check_lo;
  logic [ADDR_W-6:0] check_end;
  logic check_cut;
  logic overlap;
  logic [8:0] ready_beats;
  logic sb_pop;
  logic [DATA_W-1:0] sb_data;
  logic rd_err_read;
  logic rd_err_window;
  logic rd_idle;
  logic wr_push;
  logic [DATA_W-1:0] wr_push_data;
  logic [STRB_W-1:0] wr_push_strb;
  logic [5:0] wr_free;
  logic mark;
  mark_t mark_data;
  logic mark_room;
  logic done_valid;
  mark_t done_data;
  logic done_write_err;
  logic done_ready;
  logic wr_err_window;
  logic wr_idle;
  logic wr_decided;
  logic col_busy;

  // Windows are 32-byte aligned
  assign window_lo = cb.sb_base[ADDR_W-1:5];
  assign window_hi = cb.sb_limit[ADDR_W-1:5];
  assign stop = (err != ERR_NONE);
  assign engines_start = (state == START) && !stage_abort && rd_idle && wr_idle && !col_busy;

  ly_harq_rd u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .start(engines_start),
      .base(cb.sb_addr[ADDR_W-1:5]),
      .words(beats_read),
      .window_lo(window_lo),
      .window_hi(window_hi),
      .stop(stop),
      .check_lo(check_lo),
      .check_end(check_end),
      .check_cut(check_cut),
      .overlap(overlap),
      .rd(rd),
      .ready_beats(ready_beats),
      .pop(sb_pop),
      .pop_data(sb_data),
      .err_read(rd_err_read),
      .err_window(rd_err_window),
      .idle(rd_idle)
  );

  ly_harq_wr #(
      .MARK_W($bits(mark_t))
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .start(engines_start),
      .base(cb.sb_addr[ADDR_W-1:5]),
      .words(beats_write),
      .window_lo(window_lo),
      .window_hi(window_hi),
      .stop(stop),
      .push(wr_push),
      .push_data(wr_push_data),
      .push_strb(wr_push_strb),
      .free(wr_free),
      .check_lo(check_lo),
      .check_end(check_end),
      .check_cut(check_cut),
      .overlap(overlap),
      .wr(wr),
      .mark(mark),
      .mark_data(mark_data),
      .mark_room(mark_room),
      .done_valid(done_valid),
      .done_data(done_data),
      .done_write_err(done_write_err),
      .done_ready(done_ready),
      .err_window(wr_err_window),
      .decided(wr_decided),
      .idle(wr_idle)
  );

  // Column words for the assembler
  localparam int unsigned COL_QUEUE = 8;
  logic col_push;
  logic [WORD-1:0][APP_W-1:0] col_push_data;
  logic col_word_valid;
  logic [DATA_W-1:0] col_word_bits;
  logic [WORD-1:0][APP_W-1:0] col_word;
  logic col_pop;
  logic [$clog2(COL_QUEUE+1)-1:0] col_level;
  logic col_room_unused;
  logic stream_end;

  ly_fifo #(
      .WIDTH(WORD * APP_W),
      .DEPTH(COL_QUEUE)
  ) u_col_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(col_push),
      .in_ready(col_room_unused),
      .in_data(DATA_W'(col_push_data)),
      .out_valid(col_word_valid),
      .out_ready(col_pop),
      .out_data(col_word_bits),
      .level(col_level)
  );

  assign col_word = word_t'(col_word_bits);

  ly_harq_col #(
      .APP_ADDR_W(APP_ADDR_W)
  ) u_col (
      .clk(clk),
      .rst_n(rst_n),
      .start(engines_start),
      .zc(cb.zc),
      .fold(cb.fold),
      .cols(cols),
      .abort(stop),
      .stream_end(stream_end),
      .word_valid(col_word_valid),
      .word_data(col_word),
      .word_pop(col_pop),
      .we(load.we),
      .addr(load.addr),
      .data(load.data),
      .busy(col_busy)
  );

  // Stream issue
  logic issue;
  logic need_sb;
  logic need_beat;
  logic need_stage;
  logic need_write;
  logic [1:0] in_flight;
  logic [1:0] write_in_flight;
  logic valid1;
  logic valid2;
  logic valid3;

  // A 4-bit beat is popped for the even word of its pair and serves both
  assign need_sb = (issue_word < words_read);
  assign need_beat = need_sb && (!nibbles || !issue_word[0]);
  assign need_stage = (issue_word < words_stage);
  assign need_write = (issue_word < words_write);
  assign in_flight = 2'(valid1) + 2'(valid2);
  assign write_in_flight = 2'(valid1) + 2'(valid2) + 2'(valid3);
  assign issue = (state == STREAM) && !stop && (issue_word < words_app) && (!need_beat || ready_beats != '0)
      && ((COL_QUEUE - 32'(col_level)) > 32'(in_flight)) && (32'(wr_free) > 32'(write_in_flight));
  assign sb_pop = issue && need_beat;
  assign stream_end = (state == DRAIN) && !valid1 && !valid2;

  assign stage.rd_en = issue && need_stage;
  assign stage.buffer = buffer;
  assign stage.addr = STAGE_ADDR_W'(issue_word);

  // Combining and write-back
  ly_harq_combine u_combine (
      .clk(clk),
      .rst_n(rst_n),
      .nibbles(nibbles),
      .reload(cb.reload),
      .issue(issue),
      .issue_word(issue_word),
      .need_sb(need_sb),
      .need_stage(need_stage),
      .need_write(need_write),
      .sb_data(sb_data),
      .stage_data(stage.data),
      .fill_old(fill_old),
      .fill_new(fill_new),
      .filler_lo(filler_lo),
      .filler_hi(filler_hi),
      .words_write(words_write),
      .app_word(col_push_data),
      .valid3(valid3),
      .wr_push(wr_push),
      .wr_push_data(wr_push_data),
      .wr_push_strb(wr_push_strb),
      .valid1(valid1),
      .valid2(valid2)
  );

  assign col_push = valid2;

  // Block control
  err_e abort_err;

  always_comb begin
    abort_err = ERR_NONE;
    if (stage_abort) abort_err = ERR_DEADLINE;
    else if (rd_err_read) abort_err = ERR_SB_READ;
    else if (rd_err_window || wr_err_window) abort_err = ERR_SB_WINDOW;
  end

  logic drained;
  assign drained = !valid1 && !valid2 && !valid3 && !col_busy && rd_idle && (stop ? wr_idle : wr_decided);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      err   <= ERR_NONE;
      for (int unsigned t = 0; t < JOBS; t++) begin
        job_ok[t]   <= 1'b0;
        job_open[t] <= 1'b0;
      end
    end else begin
      if (end_valid) job_open[end_tag] <= 1'b0;

      case (state)
        IDLE: begin
          if (phase2_take) begin
            state <= LOOKUP;
            err   <= phase2.err;
          end
        end

        LOOKUP: state <= LOOKUP_HOLD;

        LOOKUP_HOLD: state <= LOOKUP_DATA;

        LOOKUP_DATA: begin
          if (first) job_ok[cb.tag] <= !gap;
          else if (gap) job_ok[cb.tag] <= 1'b0;
          if (!cb.reload) job_open[cb.tag] <= !cb.last;
          state <= (err != ERR_NONE) ? DONE : SIZE;
        end

        SIZE: begin
          if (bit_index == '0) state <= LAYERS;
        end

        LAYERS: state <= EXTENT;

        EXTENT: state <= START;

        START: begin
          if (stage_abort) begin
            err   <= ERR_DEADLINE;
            state <= DONE;
          end else if (engines_start) begin
            state <= STREAM;
          end
        end

        STREAM: begin
          if (err == ERR_NONE && abort_err != ERR_NONE) err <= abort_err;
          if (stop || (issue && issue_word == words_app - 1'b1)) state <= DRAIN;
        end

        DRAIN: begin
          if (err == ERR_NONE && abort_err != ERR_NONE) err <= abort_err;
          else if (drained) state <= DONE;
        end

        DONE: state <= REPORT;

        REPORT: begin
          if (loaded.ready) state <= (paired ? MARK : IDLE);
        end

        MARK: begin
          if (mark) state <= IDLE;
        end

        default: state <= IDLE;
      endcase

      // Job end: the table takes the block's entry only if every block of the job came back clean
      if (done_valid && done_ready) begin
        if (!done_data.ok || done_write_err) job_ok[done_data.tag] <= 1'b0;
      end
    end
  end

  // A first load waits for room in the writer's pairing table, a reload never does.
  // Every first load opens a pairing entry, and the entry's report is sent from the
  // same bit (paired), so an error carried in from phase 1 can't leave it open.
  assign phase2_take = phase2.valid && (state == IDLE) && (phase2.cb.reload || sbdone.room);
  assign phase2.ready = rst_n && (state == IDLE) && (phase2.cb.reload || sbdone.room);
  assign sbdone.start = phase2.valid && phase2.ready && !phase2.cb.reload;
  assign sbdone.start_tag = phase2.cb.tag;
  assign sbdone.start_cb = phase2.cb.cb;

  // A block starts a new job unless its tag has a job open. Blocks of a job
  // arrive in index order and those lost in phase 1 never arrive, so a skipped
  // index means the job can't be stored. A job that lost its last block stays
  // open until the writer ends it, which is before its tag can be reused.
  logic arrive_first;

  assign arrive_first = !job_open[phase2.cb.tag];

  always_ff @(posedge clk) begin
    if (phase2_take) begin
      cb <= phase2.cb;
      buffer <= phase2.buffer;
      ctx <= phase2.ctx;
      first <= arrive_first && !phase2.cb.reload;
      gap <= !phase2.cb.reload && (phase2.cb.cb != (arrive_first ? '0 : job_next[phase2.cb.tag]));
      paired <= !phase2.cb.reload;
    end
  end

  // Job fields are read only while the tag's job is open, or after its first block wrote them
  always_ff @(posedge clk) begin
    if (state == LOOKUP_DATA) begin
      if (first) begin
        job_old[cb.tag] <= lookup_old;
        job_new[cb.tag] <= lookup_new;
        job_combined[cb.tag] <= (lookup_old != '0);
        job_flush[cb.tag] <= shape_flush;
      end
      if (!cb.reload) job_next[cb.tag] <= cb.cb + 1'b1;
    end
  end

  // The buffer's start is added from the registered block, for timing. It is
  // first compared in LOOKUP_DATA.
  always_ff @(posedge clk) begin
    if (state == LOOKUP) sb_start <= cb.sb_base[ADDR_W-1:5] + (ADDR_W - 5)'(cb.sb_offset[31:5]);
  end

  // Job flags for the status records
  always_ff @(posedge clk) begin
    if (state == LOOKUP_DATA) begin
      combined_flag <= first ? (lookup_old != '0) : job_combined[cb.tag];
      flush_flag <= first ? shape_flush : job_flush[cb.tag];
    end
  end

  cb_t cb_out;

  always_comb begin
    cb_out = cb;
    cb_out.combined = combined_flag;
    cb_out.flush_warn = flush_flag;
    cb_out.reloaded = cb.reload && nibbles && !from_llr;
  end

  // Sizes: fill lengths, then ceil(L_new / Zc) by restoring division. The
  // dividend is added for every fill candidate and picked after the compare.
  // The sums are kept apart, because one shared adder behind the pick would
  // sit on the compare's path again. The old fill only wins on a
  // retransmission, so its sum is taken from the stored entry directly.
  (* keep *) logic [15:0] sum_job;
  (* keep *) logic [15:0] sum_stored;
  (* keep *) logic [15:0] sum_fill;
  logic [15:0] remainder_start;

  assign sum_job = 16'(job_new[cb.tag]) + 16'(cb.zc) - 16'd1;
  assign sum_stored = 16'(stored_entry.fill) + 16'(cb.zc) - 16'd1;
  assign sum_fill = 16'(cb.fill_end) + 16'(cb.zc) - 16'd1;

  always_comb begin
    case (lookup_pick)
      2'd0: remainder_start = sum_job;
      2'd1: remainder_start = sum_stored;
      default: remainder_start = sum_fill;
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == LOOKUP_DATA) begin
      fill_old  <= first ? lookup_old : job_old[cb.tag];
      fill_new  <= lookup_new;
      remainder <= remainder_start;
      divisor   <= 17'(cb.zc) << (QUOTIENT_BITS - 1);
      bit_index <= 3'(QUOTIENT_BITS - 1);
      quotient  <= '0;
    end

    if (state == SIZE) begin
      if (17'(remainder) >= divisor) begin
        remainder <= remainder - 16'(divisor);
        quotient[bit_index] <= 1'b1;
      end
      divisor   <= divisor >> 1;
      bit_index <= bit_index - 1'b1;
    end

    // Columns past the information part, clipped to the graph's rows
    if (state == LAYERS) begin
      logic [8:0] wanted;
      wanted = 9'(quotient) + 9'd2;
      if (wanted < 9'(info_cols) + 9'(LAYERS_MIN)) layers <= ROW_W'(LAYERS_MIN);
      else if (wanted - 9'(info_cols) > 9'(graph_rows)) layers <= graph_rows;
      else layers <= ROW_W'(wanted - 9'(info_cols));
    end

    if (state == EXTENT) begin
      cols <= info_cols + COL_W'(layers);
      app_positions <= NCB_W'((32'(info_cols) + 32'(layers) - 2) * 32'(cb.zc));
      filler_lo <= NCB_W'(cb.kp) - NCB_W'(2 * 32'(cb.zc));
      filler_hi <= NCB_W'((32'(info_cols) - 2) * 32'(cb.zc));
      // A reload reads its whole new fill and writes nothing. A reload of new
      // data through phase 1 reads no soft buffer and streams its staged values again.
      words_read <= from_llr ? '0 : WORDS_W'((32'(cb.reload ? fill_new : fill_old) + WORD - 1) >> WORD_SHIFT);
      words_stage <= (cb.reload && !from_llr) ? '0 : WORDS_W'((32'(fill_new) + WORD - 1) >> WORD_SHIFT);
      words_write <= cb.reload ? '0 : WORDS_W'((32'(fill_new) + WORD - 1) >> WORD_SHIFT);
      beats_read <= from_llr ? '0 : WORDS_W'((32'(cb.reload ? fill_new : fill_old) + (nibbles ? 2 * BEAT_BYTES - 1 : BEAT_BYTES - 1)) >> (nibbles ? BEAT_SHIFT + 1 : BEAT_SHIFT));
      beats_write <= cb.reload ? '0 : WORDS_W'((32'(fill_new) + (nibbles ? 2 * BEAT_BYTES - 1 : BEAT_BYTES - 1)) >> (nibbles ? BEAT_SHIFT + 1 : BEAT_SHIFT));
    end
    if (state == START) words_app <= WORDS_W'((32'(app_positions) + WORD - 1) >> WORD_SHIFT);
    if (engines_start) issue_word <= '0;
    else if (issue) issue_word <= issue_word + 1'b1;
  end

  // Load done and the handoff back to the scheduler
  assign load.ctx = ctx;
  assign load.done = rst_n && (state == DONE) && (err == ERR_NONE);
  assign load.cfg = '{bg2: cb.bg2, zc: cb.zc, fold: cb.fold, layers: layers, iter_cap: cb.iter_cap};
  assign load.cb = cb_out;

  assign loaded.valid = rst_n && (state == REPORT);
  assign loaded.cb = cb_out;
  assign loaded.buffer = buffer;
  assign loaded.ctx = ctx;
  assign loaded.err = err;

  // End mark, after the block's last AW
  assign mark = (state == MARK) && wr_idle && mark_room;
  assign mark_data = '{
          last: cb.last,
          ok: (err == ERR_NONE),
          tag: cb.tag,
          cb: cb.cb,
          index: cb_index,
          entry: '{ndi: cb.ndi, bg2: cb.bg2, zc: cb.zc, c: cb.c, ncb: cb.ncb, sb_start: sb_start, sb_format: cb.sb_format, fill: fill_new}
      };

  // Soft-buffer done reports and table updates, in block order, one report for every mark. The
  // report is registered and takes no new one in the cycle it is taken, so that neither the writer's
  // pairing nor the table store sees the other's logic. Reports come at most one per block, so the
  // lost cycle is free.
  logic report_valid;
  logic report_room;

  assign report_room  = !report_valid;
  assign done_ready   = report_room;
  assign sbdone.valid = rst_n && report_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) report_valid <= 1'b0;
    else if (report_room) report_valid <= done_valid;
    else if (sbdone.ready) report_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (report_room && done_valid) begin
      sbdone.tag <= done_data.tag;
      sbdone.cb  <= done_data.cb;
      sbdone.err <= done_write_err ? ERR_SB_WRITE : ERR_NONE;
    end
  end

  // The table stores a cycle after the job's last report leaves the write-back
  logic store;

  assign store = done_valid && done_ready && done_data.last && done_data.ok && !done_write_err && job_ok[done_data.tag];

  always_ff @(posedge clk) begin
    if (!rst_n) table_wr <= 1'b0;
    else table_wr <= store;
  end

  always_ff @(posedge clk) begin
    if (store) begin
      table_wr_index <= done_data.index;
      table_wr_entry <= done_data.entry;
    end
  end

endmodule
