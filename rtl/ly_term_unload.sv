// Unloader: reads the sign bits of the information columns of a finished context,
// undoes the fold interleave, drops the filler and packs the K' hard decisions into
// 256-bit beats. The packed stream starts with leading zeros so that it ends on a
// beat boundary, which lets every CRC step take whole beats; the payload beats for
// the writer are shifted back to start at the first decoded bit. The CRCs run two
// cycles behind the beats, as a data term per beat and then a state update.
module ly_term_unload
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_valid,
    input logic [CTX_W-1:0] job_ctx,
    input end_e job_reason,
    input logic [ITER_W-1:0] job_iterations,
    input logic [SYND_W-1:0] job_weight,
    output logic job_pop,
    ly_core_unload_if.term unload,
    ly_result_if.src result,
    ly_hd_if.src hd,
    ly_pcrc_if.src pcrc
);

  localparam int unsigned BEAT_W = DATA_W;
  localparam int unsigned COLUMN_W = FOLD_MAX * LANES;
  localparam int unsigned PACK_W = BEAT_W + COLUMN_W;
  localparam int unsigned FILL_W = $clog2(PACK_W + 1);
  localparam int unsigned BYTE_W = $clog2(BEAT_BYTES + 1);
  localparam int unsigned HD_FIFO_DEPTH = 4;
  localparam logic [23:0] POLY_24A = 24'h864CFB;
  localparam logic [23:0] POLY_24B = 24'h800063;
  localparam logic [15:0] POLY_16 = 16'h1021;

  typedef enum logic [2:0] {
    IDLE,
    READ,
    CAPTURE,
    APPEND,
    DRAIN,
    FLUSH,
    REPORT,
    FREE
  } state_e;

  typedef struct packed {
    logic [BEAT_BYTES-1:0][7:0] data;
    logic [BYTE_W-1:0] bytes;
    logic last;
  } hd_beat_t;

  // CRC matrices, built at elaboration. A CRC of width r sits in the low r bits
  // of a 24-bit vector. Beat bit i is followed by i more bits, so its column of
  // the data matrix is the generator advanced by i steps.
  typedef logic [23:0] crc_t;
  typedef logic [23:0][BEAT_W-1:0] data_rows_t;
  typedef logic [23:0][23:0] state_rows_t;

  function automatic crc_t crc_step(input crc_t value, input crc_t poly, input int width);
    crc_t mask;
    mask = crc_t'((32'd1 << width) - 1);
    return ((value << 1) & mask) ^ (value[width-1] ? poly : '0);
  endfunction

  // One step back. Every generator here has a constant term, so the bit that a
  // step shifts out is left in bit 0.
  function automatic crc_t crc_unstep(input crc_t value, input crc_t poly, input int width);
    crc_t top;
    top = value[0] ? poly : '0;
    return ((value ^ top) >> 1) | (crc_t'(value[0]) << (width - 1));
  endfunction

  function automatic data_rows_t data_rows(input crc_t poly, input int width);
    data_rows_t rows;
    crc_t vector;
    rows   = '0;
    vector = poly;
    for (int j = 0; j < BEAT_W; j++) begin
      for (int i = 0; i < width; i++) rows[i][j] = vector[i];
      vector = crc_step(vector, poly, width);
    end
    return rows;
  endfunction

  // Advance by a number of steps, or go back by it when the count is negative
  function automatic state_rows_t state_rows(input crc_t poly, input int width, input int steps);
    state_rows_t rows;
    crc_t vector;
    rows = '0;
    for (int k = 0; k < width; k++) begin
      vector = crc_t'(1) << k;
      for (int n = 0; n < steps; n++) vector = crc_step(vector, poly, width);
      for (int n = 0; n < -steps; n++) vector = crc_unstep(vector, poly, width);
      for (int i = 0; i < width; i++) rows[i][k] = vector[i];
    end
    return rows;
  endfunction

  function automatic crc_t apply_data(input data_rows_t rows, input logic [BEAT_W-1:0] data);
    crc_t value;
    for (int i = 0; i < 24; i++) value[i] = ^(data & rows[i]);
    return value;
  endfunction

  function automatic crc_t apply_state(input state_rows_t rows, input crc_t data);
    crc_t value;
    for (int i = 0; i < 24; i++) value[i] = ^(data & rows[i]);
    return value;
  endfunction

  localparam data_rows_t DATA_24B = data_rows(crc_t'(POLY_24B), 24);
  localparam data_rows_t DATA_24A = data_rows(crc_t'(POLY_24A), 24);
  localparam data_rows_t DATA_16 = data_rows(crc_t'(POLY_16), 16);
  localparam state_rows_t BEAT_24B = state_rows(crc_t'(POLY_24B), 24, BEAT_W);
  localparam state_rows_t BEAT_24A = state_rows(crc_t'(POLY_24A), 24, BEAT_W);
  localparam state_rows_t BEAT_16 = state_rows(crc_t'(POLY_16), 16, BEAT_W);
  localparam state_rows_t HEAD_24A = state_rows(crc_t'(POLY_24A), 24, BEAT_W - 24);
  localparam state_rows_t HEAD_16 = state_rows(crc_t'(POLY_16), 16, BEAT_W - 24);
  localparam state_rows_t BACK_24A = state_rows(crc_t'(POLY_24A), 24, -24);
  localparam state_rows_t BACK_16 = state_rows(crc_t'(POLY_16), 16, -24);

  state_e state;

  // Code block in progress
  logic [CTX_W-1:0] ctx;
  end_e reason;
  logic [ITER_W-1:0] iterations;
  logic [SYND_W-1:0] weight;
  logic [ZC_W-1:0] zc;
  logic [FOLD_W-1:0] fold;
  logic [ZC_W-1:0] lanes_used;
  logic [K_W-1:0] kp;
  logic [K_W-1:0] payload_bytes;
  logic [7:0] pad;
  logic [K_W-1:0] beats_total;
  // verilator lint_off UNUSEDSIGNAL
  cb_t cb;
  // verilator lint_on UNUSEDSIGNAL

  // Column reads
  logic [COL_W-1:0] column;
  logic [FOLD_W-1:0] part;
  logic capture_valid;
  logic [FOLD_W-1:0] capture_part;
  logic [FOLD_MAX-1:0][LANES-1:0] gathered;
  logic [K_W-1:0] bits_left;

  // Packing
  logic [PACK_W-1:0] packed_bits;
  logic [FILL_W-1:0] fill;
  logic [K_W-1:0] beats_sent;
  logic [BEAT_W-1:0] previous;
  logic [K_W-1:0] bytes_sent;
  logic [23:0] crc_24b;
  logic [23:0] crc_24a;
  logic [15:0] crc_16;

  // CRC pipeline
  logic crc_beat_valid;
  logic crc_beat_head;
  logic [BEAT_W-1:0] crc_beat;
  logic crc_term_valid;
  logic crc_term_head;
  crc_t term_24b;
  crc_t term_24a;
  crc_t term_16;
  logic crc_busy;

  // Payload beat FIFO
  logic hd_push;
  hd_beat_t hd_in;
  hd_beat_t hd_out;
  logic hd_in_ready;
  logic [$clog2(HD_FIFO_DEPTH+1)-1:0] hd_level;

  logic result_done;
  logic pcrc_done;

  // Column bits in stream order, first bit at the top
  logic [COLUMN_W-1:0] column_bits;
  logic [K_W-1:0] column_count;

  always_comb begin
    logic [COLUMN_W-1:0] natural;
    natural = '0;
    for (int q = 0; q < COLUMN_W; q++) begin
      unique case (fold)
        2'd0: natural[q] = (q < LANES) ? gathered[0][q%LANES] : 1'b0;
        2'd1: natural[q] = (q / 2 < LANES) ? gathered[q%2][(q/2)%LANES] : 1'b0;
        2'd2: natural[q] = (q / 3 < LANES && FOLD_MAX > 2) ? gathered[(q%3)%FOLD_MAX][(q/3)%LANES] : 1'b0;
        default: natural[q] = (q / 4 < LANES && FOLD_MAX > 3) ? gathered[(q%4)%FOLD_MAX][(q/4)%LANES] : 1'b0;
      endcase
    end
    column_count = (bits_left < K_W'(zc)) ? bits_left : K_W'(zc);
    for (int q = 0; q < COLUMN_W; q++) column_bits[COLUMN_W-1-q] = (K_W'(q) < column_count) ? natural[q] : 1'b0;
  end

  // Beat emission and append
  logic emit;
  logic append;
  logic [FILL_W-1:0] fill_after_emit;
  logic [BEAT_W-1:0] beat;
  logic last_beat;

  assign beat = packed_bits[PACK_W-1-:BEAT_W];
  assign emit = (state == APPEND || state == READ || state == CAPTURE || state == DRAIN) && fill >= FILL_W'(BEAT_W) && hd_in_ready;
  assign fill_after_emit = emit ? fill - FILL_W'(BEAT_W) : fill;
  assign append = state == APPEND && fill_after_emit <= FILL_W'(BEAT_W);
  assign last_beat = beats_sent + 1'b1 == beats_total;

  // Payload beat k starts pad bits into packed beat k
  logic [BEAT_W-1:0] aligned;
  logic [BEAT_W-1:0] aligned_tail;
  assign aligned = BEAT_W'({previous, beat} << pad >> BEAT_W);
  assign aligned_tail = BEAT_W'({previous, {BEAT_W{1'b0}}} << pad >> BEAT_W);

  function automatic hd_beat_t payload_beat(input logic [BEAT_W-1:0] bits, input logic [K_W-1:0] sent, input logic [K_W-1:0] total);
    hd_beat_t value;
    logic [K_W-1:0] left;
    for (int b = 0; b < BEAT_BYTES; b++) value.data[b] = bits[BEAT_W-1-8*b-:8];
    left = total - sent;
    value.bytes = (left < K_W'(BEAT_BYTES)) ? BYTE_W'(left) : BYTE_W'(BEAT_BYTES);
    value.last = left <= K_W'(BEAT_BYTES);
    return value;
  endfunction

  always_comb begin
    hd_push = 1'b0;
    hd_in   = payload_beat(aligned, bytes_sent, payload_bytes);
    if (emit && beats_sent != '0 && bytes_sent < payload_bytes) begin
      hd_push = 1'b1;
    end else if (state == FLUSH && bytes_sent < payload_bytes && hd_in_ready) begin
      hd_push = 1'b1;
      hd_in   = payload_beat(aligned_tail, bytes_sent, payload_bytes);
    end
  end

  ly_fifo #(
      .WIDTH($bits(hd_beat_t)),
      .DEPTH(HD_FIFO_DEPTH)
  ) u_hd (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(hd_push),
      .in_ready(hd_in_ready),
      .in_data(hd_in),
      .out_valid(hd.valid),
      .out_ready(hd.ready),
      .out_data(hd_out),
      .level(hd_level)
  );

  assign hd.data = hd_out.data;
  assign hd.bytes = hd_out.bytes;
  assign hd.last = hd_out.last;
  assign hd.tag = cb.tag;
  assign hd.ue = cb.ue;
  assign hd.cb = cb.cb;

  // APP reads
  assign unload.rd_en = state == READ;
  assign unload.rd_ctx = ctx;
  assign unload.rd_addr = APP_ADDR_W'(column) * APP_ADDR_W'(FOLD_MAX) + APP_ADDR_W'(part);
  assign job_pop = state == IDLE && job_valid;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      capture_valid <= 1'b0;
      unload.release_valid <= 1'b0;
      result.valid <= 1'b0;
      pcrc.valid <= 1'b0;
      result_done <= 1'b0;
      pcrc_done <= 1'b0;
    end else begin
      unload.release_valid <= 1'b0;
      capture_valid <= state == READ;
      unique case (state)
        IDLE: begin
          if (job_valid) state <= (job_reason == END_EVICT) ? FREE : READ;
        end
        READ: begin
          if (part == fold) state <= CAPTURE;
        end
        CAPTURE: state <= APPEND;
        APPEND: begin
          if (append) state <= (column_count == bits_left) ? DRAIN : READ;
        end
        DRAIN: begin
          if (fill_after_emit == '0) state <= FLUSH;
        end
        FLUSH: begin
          if ((!(bytes_sent < payload_bytes) || hd_in_ready) && !crc_busy) begin
            state <= REPORT;
            result.valid <= 1'b1;
            pcrc.valid <= 1'b1;
            result_done <= 1'b0;
            pcrc_done <= 1'b0;
          end
        end
        REPORT: begin
          if (result.valid && result.ready) begin
            result.valid <= 1'b0;
            result_done  <= 1'b1;
          end
          if (pcrc.valid && pcrc.ready) begin
            pcrc.valid <= 1'b0;
            pcrc_done  <= 1'b1;
          end
          if ((result_done || (result.valid && result.ready)) && (pcrc_done || (pcrc.valid && pcrc.ready)) && hd_level == '0) begin
            state <= FREE;
          end
        end
        default: begin
          state <= IDLE;
          unload.release_valid <= 1'b1;
        end
      endcase
    end
  end

  // Datapath registers
  always_ff @(posedge clk) begin
    if (state == IDLE && job_valid) begin
      cb <= unload.cb[job_ctx];
      ctx <= job_ctx;
      reason <= job_reason;
      iterations <= job_iterations;
      weight <= job_weight;
      zc <= unload.cfg[job_ctx].zc;
      fold <= unload.cfg[job_ctx].fold;
      kp <= unload.cb[job_ctx].kp;
      payload_bytes <= (unload.cb[job_ctx].kp >> 3) - (unload.cb[job_ctx].crc24b ? K_W'(3) : K_W'(0));
      pad <= 8'(-unload.cb[job_ctx].kp);
      beats_total <= (K_W'(8'(-unload.cb[job_ctx].kp)) + unload.cb[job_ctx].kp) >> 8;
      column <= '0;
      part <= '0;
      bits_left <= unload.cb[job_ctx].kp;
      packed_bits <= '0;
      fill <= FILL_W'(8'(-unload.cb[job_ctx].kp));
      beats_sent <= '0;
      bytes_sent <= '0;
      crc_24b <= '0;
      crc_24a <= '0;
      crc_16 <= '0;
    end else begin
      if (crc_term_valid) begin
        crc_24b <= apply_state(BEAT_24B, crc_24b) ^ term_24b;
        if (crc_term_head) begin
          crc_24a <= apply_state(HEAD_24A, crc_24a) ^ apply_state(BACK_24A, term_24a);
          crc_16  <= 16'(apply_state(HEAD_16, crc_t'(crc_16)) ^ apply_state(BACK_16, term_16));
        end else begin
          crc_24a <= apply_state(BEAT_24A, crc_24a) ^ term_24a;
          crc_16  <= 16'(apply_state(BEAT_16, crc_t'(crc_16)) ^ term_16);
        end
      end
      if (state == READ) part <= (part == fold) ? '0 : part + 1'b1;
      if (capture_valid) begin
        for (int i = 0; i < LANES; i++) gathered[capture_part][i] <= unload.rd_data[i][APP_W-1] && ZC_W'(i) < lanes_used;
      end
      if (emit || append) begin
        logic [PACK_W-1:0] next;
        next = emit ? packed_bits << BEAT_W : packed_bits;
        if (append) next = next | ({column_bits, {BEAT_W{1'b0}}} >> fill_after_emit);
        packed_bits <= next;
        fill <= fill_after_emit + (append ? FILL_W'(column_count) : '0);
      end
      if (append) begin
        bits_left <= bits_left - column_count;
        column <= column + 1'b1;
      end
      if (emit) begin
        beats_sent <= beats_sent + 1'b1;
        previous   <= beat;
      end
      if (hd_push) bytes_sent <= bytes_sent + K_W'(hd_in.bytes);
    end
  end

  // CRC data terms. On the last beat of a block with CRC24B, the partial CRC
  // must stop before the last 24 bits. We zero them here and take the state 24
  // steps back in the update, which keeps one data matrix per generator.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_beat_valid <= 1'b0;
      crc_term_valid <= 1'b0;
    end else begin
      crc_beat_valid <= emit;
      crc_term_valid <= crc_beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      crc_beat <= beat;
      crc_beat_head <= last_beat && cb.crc24b;
    end
    if (crc_beat_valid) begin
      logic [BEAT_W-1:0] head;
      head = crc_beat_head ? {crc_beat[BEAT_W-1:24], 24'd0} : crc_beat;
      term_24b <= apply_data(DATA_24B, crc_beat);
      term_24a <= apply_data(DATA_24A, head);
      term_16 <= apply_data(DATA_16, head);
      crc_term_head <= crc_beat_head;
    end
  end

  assign crc_busy = crc_beat_valid || crc_term_valid;

  always_ff @(posedge clk) begin
    if (state == READ) capture_part <= part;
    // From the job's registered fields, in time for the first capture
    if (state == READ) begin
      unique case (fold)
        2'd0: lanes_used <= zc;
        2'd1: lanes_used <= zc >> 1;
        2'd2: lanes_used <= ZC_W'((20'(zc) * 20'd683) >> 11);
        default: lanes_used <= zc >> 2;
      endcase
    end
  end

  // Status and partial TB CRC. A block stopped before its first iteration since
  // its last load was never decoded, so its record keeps only the flush flag.
  logic decoded;
  logic crc24b_ok;
  logic syndrome_ok;
  assign decoded = iterations != '0;
  assign crc24b_ok = decoded && cb.crc24b && crc_24b == '0;
  assign syndrome_ok = decoded && (reason == END_EARLY || (reason == END_CAP && weight == '0));

  assign result.tag = cb.tag;
  assign result.ue = cb.ue;
  assign result.cb = cb.cb;
  assign result.loaded = 1'b1;
  assign result.result.pass = syndrome_ok && (!cb.crc24b || crc24b_ok);
  assign result.result.crc24b_ok = crc24b_ok;
  assign result.result.combined = decoded && cb.combined;
  assign result.result.flush_warn = cb.flush_warn;
  assign result.result.reloaded = decoded && cb.reloaded;
  assign result.result.iterations = iterations;
  assign result.result.syndrome = weight;
  assign result.result.error = (reason == END_ABORT) ? ERR_DEADLINE : ERR_NONE;

  assign pcrc.tag = cb.tag;
  assign pcrc.cb = cb.cb;
  assign pcrc.c = cb.c;
  assign pcrc.payload_bits = kp - (cb.crc24b ? K_W'(24) : K_W'(0));
  assign pcrc.tbcrc24 = cb.tbcrc24;
  assign pcrc.crc = cb.tbcrc24 ? crc_24a : {8'h00, crc_16};

  assign unload.release_ctx = ctx;
  assign unload.release_evicted = reason == END_EVICT;

endmodule
