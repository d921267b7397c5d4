// UCI demultiplexing between the LLR fetch and rate recovery. Blocks without
// UCI pass through a register. For a block with UCI we read its record, find
// its UL-SCH RE count and start cursor, and walk its range of the grid ahead
// of the data, which gives the fetch its read commands and the extractor a
// class for every returned byte. The extractor sends the block's E LLRs on and
// the UCI bytes to the UCI writer, and we keep each UE's cursor and write
// offsets between its blocks, and each job tag's completeness for the writer.
module ly_uci
  import ly_pkg::*;
  import ly_uci_pkg::uci_record_t;
  import ly_uci_pkg::uci_cursor_t;
  import ly_uci_pkg::byte_class_e;
  import ly_uci_pkg::BYTE_NONE;
  import ly_uci_pkg::QBYTES_W;
  import ly_uci_pkg::HOPS;
  import ly_uci_pkg::cursor_at_start;
  import ly_uci_out_pkg::uci_beat_t;
  import ly_uci_out_pkg::uci_block_t;
  import ly_uci_out_pkg::CREDIT_W;
  import ly_uci_out_pkg::ROOM_W;
  import ly_uci_out_pkg::HELD_W;
  import ly_uci_out_pkg::OUT_CLASSES;
  import ly_uci_out_pkg::OUT_ACK;
  import ly_uci_out_pkg::OUT_CSI1;
  import ly_uci_out_pkg::OUT_CSI2;
  import ly_uci_out_pkg::REGION_W;
(
    input logic clk,
    input logic rst_n,
    ly_walk_if.walk walk,
    ly_llr_if.dst llr_in,
    ly_llr_if.src llr_out,
    ly_ctl_if.load ctl,
    ly_ucirec_if.reader rec,
    ly_cursor_if.src start_cursor,
    ly_ucitag_if.uci tag,
    ly_wr_if.req wr,
    ly_stat_if.uci stat
);

  localparam int unsigned SEQ_W = 2;
  localparam int unsigned SEQS = 1 << SEQ_W;
  localparam int unsigned LEVEL_W = SEQ_W + 1;
  localparam int unsigned WRITER_BLOCKS = 4;
  localparam int unsigned OUT_BLOCKS = 4;
  localparam int unsigned QUEUE_DEPTH = 256;
  localparam int unsigned DIVIDE_STEPS = E_W;
  localparam int unsigned STEP_W = $clog2(DIVIDE_STEPS + 1);
  localparam int unsigned RES_W = ly_uci_pkg::COUNT_W + 1;
  localparam int unsigned BYTES_W = RES_W + QBYTES_W;
  localparam int unsigned INFLIGHT_W = 4;
  localparam int unsigned CREDIT_SUM_W = 12;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [C_W-1:0] cb;
    uci_cursor_t cursor;
  } saved_cursor_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic first;
    logic [OUT_CLASSES-1:0][ADDR_W-1:0] start;
    logic [ADDR_W-1:0] area_end;
  } writer_block_t;

  typedef struct packed {
    cb_t cb;
    logic [BUF_W-1:0] buffer;
  } out_block_t;

  typedef struct packed {
    logic [BEAT_BYTES-1:0][CH_W-1:0] llr;
    byte_class_e [BEAT_BYTES-1:0] classes;
    logic error;
    logic last;
    logic burst_end;
    logic [CREDIT_W-1:0] credit;
    logic stop;
    logic drop_uci;
  } extract_in_t;

  typedef enum logic [2:0] {
    SET_IDLE,
    SET_RECORD,
    SET_MATH,
    SET_CURSOR,
    SET_WALK
  } set_state_e;

  typedef enum logic [1:0] {
    BLK_IDLE,
    BLK_READ,
    BLK_OFFER
  } blk_state_e;

  // Blocks between the walk request and the extractor, by sequence number
  logic [SEQ_W-1:0] in_seq;
  logic [LEVEL_W-1:0] blocks;
  logic [SEQ_W-1:0] alloc_seq;
  logic [SEQS-1:0] seq_live;
  logic [SEQS-1:0] seq_reload;
  logic [SEQS-1:0] seq_fresh;
  logic [SEQS-1:0] seq_aborted;
  logic [SEQS-1:0] seq_walked;
  logic [TAG_W-1:0] seq_tag[SEQS];
  logic [BUF_W-1:0] seq_buffer[SEQS];
  logic [CREDIT_SUM_W-1:0] credit_open[SEQS];
  logic block_alloc;
  logic block_free;

  // Request setup
  set_state_e set_state;
  logic [SEQ_W-1:0] set_seq;
  // Only the block's identity, shape and grid address are read here
  /* verilator lint_off UNUSEDSIGNAL */
  cb_t set_cb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BUF_W-1:0] set_buffer;
  uci_cursor_t set_req_cursor;
  uci_record_t set_record;
  logic set_cursor_ok;
  saved_cursor_t set_saved;
  logic [QBYTES_W-1:0] set_q;
  logic [STEP_W-1:0] set_step;
  logic [E_W-1:0] numerator;
  logic [QBYTES_W-1:0] remainder;
  logic [E_W-1:0] quotient;
  logic [QBYTES_W:0] trial;
  logic [QBYTES_W-1:0] q_bits;
  logic [OUT_CLASSES-1:0][BYTES_W-1:0] region_res;
  logic [OUT_CLASSES-1:0][BYTES_W-1:0] region_bytes;
  logic [OUT_CLASSES-1:0][ADDR_W-1:0] area_start;
  logic [ADDR_W-1:0] area_end;
  logic [OUT_CLASSES:0] area_step;
  logic set_first;
  logic set_fresh;
  logic set_matched;
  logic set_skip;
  logic set_done;
  uci_cursor_t set_cursor;
  logic request_take;
  logic writer_room;

  // Cursor RAM and the UEs whose chain of cursors holds
  logic cursor_rd;
  saved_cursor_t cursor_rd_data;
  logic cursor_wr;
  saved_cursor_t cursor_wr_data;
  logic [UES-1:0] cursor_ok;

  // Walker
  logic walk_req_valid;
  logic walk_req_ready;
  logic walk_start;
  logic walking;
  logic [SEQ_W-1:0] walk_seq;
  logic [UE_W-1:0] walk_ue;
  logic [TAG_W-1:0] walk_tag;
  logic [C_W-1:0] walk_cb;
  logic walk_fresh;
  logic walk_reload;
  logic [REGION_W-1:0] set_regions;
  logic [REGION_W-1:0] walk_regions;
  logic [6:0] walk_page_beat;
  logic walk_stop;
  logic beat_valid;
  logic beat_ready;
  logic [ly_uci_pkg::BEAT_W-1:0] beat_index;
  byte_class_e [BEAT_BYTES-1:0] beat_class;
  logic [ly_uci_pkg::UCI_BYTES_W-1:0] beat_uci_bytes;
  logic [ly_uci_pkg::ULSCH_BYTES_W-1:0] beat_ulsch_bytes;
  // Only the walker's checker reads the range ends
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_cb_end;
  logic [ly_uci_pkg::BYTE_W-1:0] beat_cb_end_byte;
  logic beat_grid_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_walk_end;
  logic walk_cursor_valid;
  uci_cursor_t walk_cursor;

  // Fetch and queue
  logic [(1<<BUF_W)-1:0] stage_abort;
  logic [SEQS-1:0] seq_aborted_now;
  // Only the checker reads the command's block
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEQ_W-1:0] fetch_seq;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROOM_W-1:0] room;
  logic reserve_valid;
  logic [CREDIT_W-1:0] reserve_entries;
  logic [SEQ_W-1:0] reserve_seq;
  logic queue_valid;
  logic queue_ready;
  logic [SEQ_W-1:0] queue_seq;
  byte_class_e [BEAT_BYTES-1:0] queue_class;
  logic queue_burst_end;
  logic [CREDIT_W-1:0] queue_credit;

  // Input side
  logic in_uci;
  logic in_tail;
  logic tail_seen;
  logic in_started;
  logic queue_clear;
  logic flush_pop;
  logic stop_ready;
  logic data_go;
  logic stop_go;
  logic pass_take;
  logic pass_valid;
  logic outq_in_ready;
  logic outq_valid;
  out_block_t outq_head;
  logic outq_pop;
  logic [$clog2(OUT_BLOCKS+1)-1:0] outq_level;

  // Extractor
  logic ext_in_valid;
  logic ext_in_ready;
  extract_in_t ext_in;
  extract_in_t skid_out;
  logic skid_valid;
  logic skid_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] skid_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ext_out_valid;
  logic ext_out_ready;
  logic [BEAT_BYTES-1:0][CH_W-1:0] ext_out_llr;
  logic [ly_uci_out_pkg::COUNT_W-1:0] ext_out_count;
  logic ext_out_first;
  logic ext_out_last;
  logic ext_out_err;
  logic uci_valid;
  logic uci_ready;
  uci_beat_t uci_beat;

  // UCI writer and its block port
  blk_state_e blk_state;
  logic wq_valid;
  // Request acceptance keeps a place free, which the checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic wq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  writer_block_t wq_head;
  writer_block_t wq_entry;
  logic wq_pop;
  logic [$clog2(WRITER_BLOCKS+1)-1:0] wq_level;
  logic blk_valid;
  logic blk_ready;
  uci_block_t blk;
  logic [UE_W-1:0] blk_ue;
  logic [OUT_CLASSES-1:0][ADDR_W-1:0] offsets_rd_data;
  logic closed_valid;
  logic [TAG_W-1:0] closed_tag;
  logic [OUT_CLASSES-1:0][ADDR_W-1:0] closed_next;
  logic [HELD_W-1:0] query_held;
  logic query_lost;
  logic query_write_err;

  // Per-tag state
  logic [C_W-1:0] done_count[JOBS];
  logic [INFLIGHT_W-1:0] inflight[JOBS];
  logic [C_W-1:0] answer_done;
  logic [INFLIGHT_W-1:0] answer_inflight;
  logic [C_W-1:0] answer_c;
  logic block_done;

  // Block sequence numbers
  assign alloc_seq   = in_seq + SEQ_W'(blocks);
  assign block_alloc = request_take;

  // Deadline stops by buffer, padded to every value of a buffer number. We act
  // on a stop from the cycle after it, which keeps the stop off every path to
  // our ports, and the LLR fetch already refuses the block's commands in that cycle.
  always_comb begin
    stage_abort = '0;
    for (int b = 0; b < STAGE_BUFFERS; b++) stage_abort[b] = ctl.abort_stage[b];
    for (int s = 0; s < SEQS; s++) seq_aborted_now[s] = seq_live[s] && seq_aborted[s];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_seq <= '0;
      blocks <= '0;
      seq_live <= '0;
      seq_aborted <= '0;
      seq_walked <= '0;
      for (int s = 0; s < SEQS; s++) credit_open[s] <= '0;
    end else begin
      blocks <= blocks + LEVEL_W'(block_alloc) - LEVEL_W'(block_free);
      if (block_free) in_seq <= in_seq + 1'b1;
      for (int s = 0; s < SEQS; s++) begin
        if ((seq_live[s] && stage_abort[seq_buffer[s]]) || (tail_seen && in_seq == SEQ_W'(s))) seq_aborted[s] <= 1'b1;
        if (set_done && set_skip && set_seq == SEQ_W'(s)) seq_walked[s] <= 1'b1;
        if (walking && walk_seq == SEQ_W'(s) && walk_req_ready) seq_walked[s] <= 1'b1;
        if (block_free && in_seq == SEQ_W'(s)) seq_live[s] <= 1'b0;
        if (block_alloc && alloc_seq == SEQ_W'(s)) begin
          seq_live[s] <= 1'b1;
          seq_aborted[s] <= 1'b0;
          seq_walked[s] <= 1'b0;
        end
      end
      // Room reserved for a block and not yet handed back through its beats
      for (int s = 0; s < SEQS; s++) begin
        credit_open[s] <= credit_open[s] + ((reserve_valid && reserve_seq == SEQ_W'(s)) ? CREDIT_SUM_W'(reserve_entries) : '0) -
            ((data_go && !llr_in.last && queue_burst_end && in_seq == SEQ_W'(s)) ? CREDIT_SUM_W'(queue_credit) : '0) -
            ((block_free && in_seq == SEQ_W'(s)) ? credit_open[s] : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_alloc) begin
      seq_tag[alloc_seq] <= walk.req_cb.tag;
      seq_buffer[alloc_seq] <= walk.req_buffer;
      seq_reload[alloc_seq] <= walk.req_cb.reload;
      seq_fresh[alloc_seq] <= !walk.req_cb.reload;
    end
  end

  // Request: the record read, then E/Q one quotient bit a cycle while the UCI
  // area's class starts are worked out by shift and add, then the UE's cursor
  assign writer_room = (wq_level < ($clog2(WRITER_BLOCKS + 1))'(WRITER_BLOCKS));
  assign walk.req_ready = rst_n && (set_state == SET_IDLE) && (blocks < LEVEL_W'(SEQS)) && writer_room;
  assign request_take = walk.req_valid && walk.req_ready;
  assign rec.rd_valid = request_take;
  assign rec.rd_tag = walk.req_cb.tag;
  // The UE's cursor is read as late as the setup allows, at its last step
  assign cursor_rd = (set_state == SET_MATH) && (set_step == STEP_W'(DIVIDE_STEPS - 1));

  assign trial = {remainder, numerator[E_W-1]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_state <= SET_IDLE;
      set_step  <= '0;
    end else begin
      case (set_state)
        SET_IDLE: if (request_take) set_state <= SET_RECORD;
        SET_RECORD: begin
          set_state <= SET_MATH;
          set_step  <= '0;
        end
        SET_MATH: begin
          set_step <= set_step + 1'b1;
          if (set_step == STEP_W'(DIVIDE_STEPS - 1)) set_state <= SET_CURSOR;
        end
        SET_CURSOR: set_state <= SET_WALK;
        SET_WALK: if (set_done) set_state <= SET_IDLE;
        default: set_state <= SET_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (request_take) begin
      set_seq <= alloc_seq;
      set_cb <= walk.req_cb;
      set_buffer <= walk.req_buffer;
      set_req_cursor <= walk.req_cursor;
    end
    if (set_state == SET_CURSOR) begin
      set_saved <= cursor_rd_data;
      set_cursor_ok <= cursor_ok[set_cb.ue];
    end
    if (set_state == SET_RECORD) begin
      set_record <= rec.rd_record;
      set_q <= QBYTES_W'(set_cb.qm * set_cb.layers);
      numerator <= set_cb.e;
      remainder <= '0;
      quotient <= '0;
      q_bits <= QBYTES_W'(set_cb.qm * set_cb.layers);
      for (int h = 0; h < HOPS; h++) begin
        region_res[OUT_ACK+h]  <= BYTES_W'(rec.rd_record.ack_small ? rec.rd_record.ack[h] : rec.rd_record.reserved[h]);
        region_res[OUT_CSI1+h] <= BYTES_W'(rec.rd_record.csi1[h]);
        region_res[OUT_CSI2+h] <= BYTES_W'(rec.rd_record.csi2[h]);
      end
      region_bytes <= '0;
    end
    if (set_state == SET_MATH) begin
      numerator <= numerator << 1;
      if (trial >= {1'b0, set_q}) begin
        remainder <= QBYTES_W'(trial - {1'b0, set_q});
        quotient  <= {quotient[E_W-2:0], 1'b1};
      end else begin
        remainder <= QBYTES_W'(trial);
        quotient  <= {quotient[E_W-2:0], 1'b0};
      end
      // Q times each region's REs, then the starts one region a step
      if ((set_step >= STEP_W'(1)) && (set_step <= STEP_W'(QBYTES_W))) begin
        q_bits <= q_bits >> 1;
        for (int r = 0; r < OUT_CLASSES; r++) begin
          region_res[r] <= region_res[r] << 1;
          if (q_bits[0]) region_bytes[r] <= region_bytes[r] + region_res[r];
        end
      end
    end
    if (area_step[0]) area_start[0] <= set_record.out_addr;
    for (int r = 1; r < OUT_CLASSES; r++) begin
      if (area_step[r]) area_start[r] <= area_start[r-1] + ADDR_W'(region_bytes[r-1]);
    end
    if (area_step[OUT_CLASSES]) area_end <= area_start[OUT_CLASSES-1] + ADDR_W'(region_bytes[OUT_CLASSES-1]);
  end

  // The area's steps run from a one-hot register of their own, because a
  // decode of the step count on every start's enable missed 3.0 ns.
  always_ff @(posedge clk) begin
    if (!rst_n) area_step <= '0;
    else area_step <= {area_step[OUT_CLASSES-1:0], (set_state == SET_MATH) && (set_step == STEP_W'(QBYTES_W))};
  end

  // Start of the walk. A fresh block after the first takes its UE's saved
  // cursor only while the UE's chain of cursors holds. A deadline stop cuts
  // the chain, and the job's later blocks are then stopped too, so such a
  // block is not walked and waits for its stop.
  assign set_fresh = !set_cb.reload;
  assign set_first = set_fresh && (set_cb.cb == '0);
  assign set_matched = set_cursor_ok && (set_saved.tag == set_cb.tag) && (set_saved.cb == set_cb.cb);
  assign set_skip = seq_aborted_now[set_seq] || (set_fresh && !set_first && !set_matched);
  assign set_cursor = set_first ? cursor_at_start(set_record, set_cb.llr_addr[4:0]) : (set_fresh ? set_saved.cursor : set_req_cursor);
  // The walker takes a request only once we have seen it idle, so a stop
  // that is still asserted for the walk before can never swallow it
  assign walk_req_valid = (set_state == SET_WALK) && !set_skip && walk_req_ready && !walking;
  assign walk_start = walk_req_valid;
  assign set_done = (set_state == SET_WALK) && (set_skip || walk_start);

  assign start_cursor.valid = set_done && set_fresh;
  assign start_cursor.buffer = set_buffer;
  assign start_cursor.cursor = set_cursor;

  // Cursor RAM, written as the walker passes a fresh block's last UL-SCH RE
  assign cursor_wr = walk_cursor_valid && walking && walk_fresh && !walk_stop;
  always_comb begin
    cursor_wr_data.tag = walk_tag;
    cursor_wr_data.cb = walk_cb + 1'b1;
    cursor_wr_data.cursor = walk_cursor;
  end

  ly_ram_1r1w #(
      .WIDTH($bits(saved_cursor_t)),
      .DEPTH(UES),
      .HOLD_READ(1'b0)
  ) u_cursors (
      .clk(clk),
      .rd_en(cursor_rd),
      .rd_addr(set_cb.ue),
      .rd_data(cursor_rd_data),
      .wr_en(cursor_wr),
      .wr_addr(walk_ue),
      .wr_data(cursor_wr_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cursor_ok <= '0;
    end else begin
      if (set_done && set_fresh && (set_first || set_skip)) cursor_ok[set_cb.ue] <= 1'b0;
      if (cursor_wr) cursor_ok[walk_ue] <= 1'b1;
      if (walk_stop && walk_fresh) cursor_ok[walk_ue] <= 1'b0;
    end
  end

  // Walker. The fetch's spare credit a burst follows the regions of the area
  // that the job's UCI uses.
  assign walk_stop = walking && seq_aborted_now[walk_seq];

  always_comb begin
    set_regions = '0;
    for (int h = 0; h < HOPS; h++) begin
      set_regions = set_regions + REGION_W'((set_record.ack_small ? set_record.ack[h] : set_record.reserved[h]) != '0);
      set_regions = set_regions + REGION_W'(set_record.csi1[h] != '0) + REGION_W'(set_record.csi2[h] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) walking <= 1'b0;
    else if (walk_start) walking <= 1'b1;
    else if (walking && walk_req_ready) walking <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      walk_seq <= set_seq;
      walk_ue <= set_cb.ue;
      walk_tag <= set_cb.tag;
      walk_cb <= set_cb.cb;
      walk_fresh <= set_fresh;
      walk_reload <= set_cb.reload;
      walk_regions <= set_regions;
      walk_page_beat <= set_cb.llr_addr[11:5];
    end
  end

  ly_uci_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(walk_req_valid),
      .req_ready(walk_req_ready),
      .req_record(set_record),
      .req_qbytes(set_q),
      .req_first(set_first),
      .req_origin(set_cb.llr_addr[4:0]),
      .req_cursor(set_cursor),
      .req_ulsch(ly_uci_pkg::COUNT_W'(quotient)),
      .req_last(set_cb.last && !set_cb.reload),
      .stop(walk_stop),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_index(beat_index),
      .beat_class(beat_class),
      .beat_uci_bytes(beat_uci_bytes),
      .beat_ulsch_bytes(beat_ulsch_bytes),
      .beat_cb_end(beat_cb_end),
      .beat_cb_end_byte(beat_cb_end_byte),
      .beat_walk_end(beat_walk_end),
      .beat_grid_end(beat_grid_end),
      .cursor_valid(walk_cursor_valid),
      .cursor(walk_cursor)
  );

  // Read commands, reservations and the classification queue
  ly_uci_fetch #(
      .SEQ_W(SEQ_W),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .walk_seq(walk_seq),
      .walk_new(walk_start),
      .walk_reload(walk_reload),
      .walk_regions(walk_regions),
      .walk_drop(walk_stop),
      .page_beat(walk_page_beat),
      .beat_valid(beat_valid && walking),
      .beat_ready(beat_ready),
      .beat_index(beat_index),
      .beat_class(beat_class),
      .beat_uci_bytes(beat_uci_bytes),
      .beat_ulsch_bytes(beat_ulsch_bytes),
      .beat_walk_end(beat_walk_end),
      .seq_aborted(seq_aborted_now),
      .fetch_valid(walk.fetch_valid),
      .fetch_ready(walk.fetch_ready),
      .fetch_beat(walk.fetch_beat),
      .fetch_beats(walk.fetch_beats),
      .fetch_last(walk.fetch_last),
      .fetch_seq(fetch_seq),
      .room(room),
      .reserve_valid(reserve_valid),
      .reserve_entries(reserve_entries),
      .reserve_seq(reserve_seq),
      .queue_valid(queue_valid),
      .queue_ready(queue_ready),
      .queue_seq(queue_seq),
      .queue_class(queue_class),
      .queue_burst_end(queue_burst_end),
      .queue_credit(queue_credit),
      .queue_level(queue_level)
  );

  // Input side. A returned beat of a UCI block takes its queue entry into the
  // extractor. The tail beat of a stopped block first drops the block's queue
  // entries, once its walk can add no more, and then leaves as a stop beat.
  // A block's last beat or stop beat hands back all the room the block still
  // holds, its flush entries included.
  assign in_uci = llr_in.valid && llr_in.cb.uci;
  assign in_tail = llr_in.last && (llr_in.count == '0);
  assign tail_seen = in_uci && in_tail && (blocks != '0);
  assign queue_clear = (queue_level == '0) || (queue_valid && (queue_seq != in_seq));
  assign flush_pop = in_uci && in_tail && (blocks != '0) && queue_valid && (queue_seq == in_seq);
  assign stop_ready = (blocks != '0) && queue_clear && seq_walked[in_seq] && ext_in_ready && (in_started || outq_in_ready);
  assign stop_go = in_uci && in_tail && stop_ready;
  assign data_go = in_uci && !in_tail && (blocks != '0) && queue_valid && ext_in_ready && (in_started || outq_in_ready);
  assign queue_ready = data_go || flush_pop;
  assign block_free = (data_go && llr_in.last) || stop_go;
  assign block_done = data_go && llr_in.last && seq_fresh[in_seq];

  assign pass_take = llr_in.valid && !llr_in.cb.uci && (outq_level == '0) && (!pass_valid || llr_out.ready);
  assign llr_in.ready = pass_take || data_go || stop_go;

  always_ff @(posedge clk) begin
    if (!rst_n) in_started <= 1'b0;
    else if (block_free) in_started <= 1'b0;
    else if (data_go) in_started <= 1'b1;
  end

  assign ext_in_valid = data_go || stop_go;
  always_comb begin
    ext_in.llr = stop_go ? '0 : llr_in.llr;
    ext_in.classes = stop_go ? {BEAT_BYTES{BYTE_NONE}} : queue_class;
    ext_in.error = llr_in.err || stop_go;
    ext_in.last = llr_in.last;
    ext_in.burst_end = stop_go || queue_burst_end;
    ext_in.credit = (stop_go || llr_in.last) ? CREDIT_W'(credit_open[in_seq]) : queue_credit;
    ext_in.stop = stop_go;
    ext_in.drop_uci = seq_reload[in_seq];
  end

  // Two beats ahead of the extractor, so that the extractor's ready chain
  // does not reach the LLR fetch's ready in the same cycle
  ly_fifo #(
      .WIDTH($bits(extract_in_t)),
      .DEPTH(2)
  ) u_extract_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ext_in_valid),
      .in_ready(ext_in_ready),
      .in_data(ext_in),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data(skid_out),
      .level(skid_level)
  );

  ly_uci_extract u_extract (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(skid_valid),
      .in_ready(skid_ready),
      .in_llr(skid_out.llr),
      .in_class(skid_out.classes),
      .in_error(skid_out.error),
      .in_last(skid_out.last),
      .in_burst_end(skid_out.burst_end),
      .in_credit(skid_out.credit),
      .in_stop(skid_out.stop),
      .in_drop_uci(skid_out.drop_uci),
      .out_valid(ext_out_valid),
      .out_ready(ext_out_ready),
      .out_llr(ext_out_llr),
      .out_count(ext_out_count),
      .out_first(ext_out_first),
      .out_last(ext_out_last),
      .out_err(ext_out_err),
      .uci_valid(uci_valid),
      .uci_ready(uci_ready),
      .uci(uci_beat)
  );

  // Blocks inside the extractor, for their code block fields on the way out
  ly_fifo #(
      .WIDTH($bits(out_block_t)),
      .DEPTH(OUT_BLOCKS)
  ) u_out_blocks (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid((data_go || stop_go) && !in_started),
      .in_ready(outq_in_ready),
      .in_data({llr_in.cb, llr_in.buffer}),
      .out_valid(outq_valid),
      .out_ready(outq_pop),
      .out_data(outq_head),
      .level(outq_level)
  );

  // Output. A beat in the pass register is always older than the extractor's.
  assign ext_out_ready = llr_out.ready && !pass_valid;
  assign outq_pop = ext_out_valid && ext_out_ready && ext_out_last;

  always_ff @(posedge clk) begin
    if (!rst_n) pass_valid <= 1'b0;
    else if (pass_take) pass_valid <= 1'b1;
    else if (llr_out.ready) pass_valid <= 1'b0;
  end

  logic [BEAT_BYTES-1:0][CH_W-1:0] pass_llr;
  logic [$clog2(LLRS_PER_CYCLE+1)-1:0] pass_count;
  logic pass_first;
  logic pass_last;
  logic pass_err;
  cb_t pass_cb;
  logic [BUF_W-1:0] pass_buffer;

  always_ff @(posedge clk) begin
    if (pass_take) begin
      pass_llr <= llr_in.llr;
      pass_count <= llr_in.count;
      pass_first <= llr_in.first;
      pass_last <= llr_in.last;
      pass_err <= llr_in.err;
      pass_cb <= llr_in.cb;
      pass_buffer <= llr_in.buffer;
    end
  end

  assign llr_out.valid = pass_valid || (ext_out_valid && outq_valid);
  assign llr_out.llr = pass_valid ? pass_llr : ext_out_llr;
  assign llr_out.count = pass_valid ? pass_count : ($clog2(LLRS_PER_CYCLE + 1))'(ext_out_count);
  assign llr_out.first = pass_valid ? pass_first : ext_out_first;
  assign llr_out.last = pass_valid ? pass_last : ext_out_last;
  assign llr_out.err = pass_valid ? pass_err : ext_out_err;
  assign llr_out.cb = pass_valid ? pass_cb : outq_head.cb;
  assign llr_out.buffer = pass_valid ? pass_buffer : outq_head.buffer;

  // Writer blocks in order. The first block of a job starts each class at its
  // place in the area, and a later one where its UE's last block closed. A
  // block that is not walked writes nothing, and takes the area's starts so
  // that its bounds stay inside the area.
  always_comb begin
    wq_entry.tag = set_cb.tag;
    wq_entry.ue = set_cb.ue;
    wq_entry.first = set_first || set_skip;
    wq_entry.start = area_start;
    wq_entry.area_end = area_end;
  end

  ly_fifo #(
      .WIDTH($bits(writer_block_t)),
      .DEPTH(WRITER_BLOCKS)
  ) u_writer_blocks (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(set_done && set_fresh),
      .in_ready(wq_in_ready),
      .in_data(wq_entry),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data(wq_head),
      .level(wq_level)
  );

  // The offsets are read only while the writer holds no block, so the UE's
  // previous block has written its own. The block waits in flops for the
  // writer, which keeps the FIFO's read mux off the writer's address adders.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_state <= BLK_IDLE;
    end else begin
      case (blk_state)
        BLK_IDLE:  if (wq_pop) blk_state <= wq_head.first ? BLK_OFFER : BLK_READ;
        BLK_READ:  blk_state <= BLK_OFFER;
        BLK_OFFER: if (blk_ready) blk_state <= BLK_IDLE;
        default:   blk_state <= BLK_IDLE;
      endcase
    end
  end

  assign wq_pop = (blk_state == BLK_IDLE) && wq_valid && blk_ready;
  assign blk_valid = (blk_state == BLK_OFFER);

  always_ff @(posedge clk) begin
    if (wq_pop) begin
      blk.tag   <= wq_head.tag;
      blk.start <= wq_head.start;
      for (int r = 0; r + 1 < OUT_CLASSES; r++) blk.limit[r] <= wq_head.start[r+1];
      blk.limit[OUT_CLASSES-1] <= wq_head.area_end;
      blk.area_base <= wq_head.start[0];
      blk.area_end <= wq_head.area_end;
      blk_ue <= wq_head.ue;
    end
    if (blk_state == BLK_READ) blk.start <= offsets_rd_data;
  end

  ly_ram_1r1w #(
      .WIDTH(OUT_CLASSES * ADDR_W),
      .DEPTH(UES),
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_offsets (
      .clk(clk),
      .rd_en(wq_pop && !wq_head.first),
      .rd_addr(wq_head.ue),
      .rd_data(offsets_rd_data),
      .wr_en(closed_valid),
      .wr_addr(blk_ue),
      .wr_data(closed_next)
  );

  ly_uci_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .blk_valid(blk_valid),
      .blk_ready(blk_ready),
      .blk(blk),
      .in_valid(uci_valid),
      .in_ready(uci_ready),
      .in_beat(uci_beat),
      .wr(wr),
      .reserve_valid(reserve_valid),
      .reserve_entries(reserve_entries),
      .room(room),
      .closed_valid(closed_valid),
      .closed_tag(closed_tag),
      .closed_next(closed_next),
      .query_tag(tag.query_tag),
      .query_held(query_held),
      .query_lost(query_lost),
      .query_write_err(query_write_err),
      .clear_valid(tag.clear_valid),
      .clear_tag(tag.clear_tag),
      .write_error(stat.ev_uci_write_err)
  );

  // Per-tag counts: blocks whose whole range came through, and fresh blocks
  // from their walk request until the writer closes them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < JOBS; t++) begin
        done_count[t] <= '0;
        inflight[t]   <= '0;
      end
    end else begin
      for (int t = 0; t < JOBS; t++) begin
        inflight[t] <= inflight[t] + INFLIGHT_W'(request_take && !walk.req_cb.reload && (walk.req_cb.tag == TAG_W'(t))) -
            INFLIGHT_W'(closed_valid && (closed_tag == TAG_W'(t)));
        if (tag.clear_valid && (tag.clear_tag == TAG_W'(t))) done_count[t] <= '0;
        else if (block_done && (seq_tag[in_seq] == TAG_W'(t))) done_count[t] <= done_count[t] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    answer_done <= done_count[tag.query_tag];
    answer_inflight <= inflight[tag.query_tag];
    answer_c <= tag.query_c;
  end

  assign tag.drained  = (query_held == '0) && (answer_inflight == '0);
  assign tag.complete = (answer_done == answer_c) && !query_lost && !query_write_err;

endmodule
