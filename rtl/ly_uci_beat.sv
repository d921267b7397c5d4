// Beat assembly of the UCI walker. We spread each chunk's RE classes over the
// bytes of its beat and merge the chunks of one beat, then send the beat once
// the next RE starts in a later one. An RE that runs past the beat's end lends
// its class to the head of the next beat, and at the end of a walk that tail
// leaves as a beat of its own.
module ly_uci_beat
  import ly_uci_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [BEAT_W-1:0] start_beat,
    input logic [CHUNK_RES:0][START_W-1:0] step_bytes,
    output logic advance,
    output logic busy,
    input logic in_valid,
    input logic [BEAT_W-1:0] in_beat,
    input logic [BYTE_W-1:0] in_offset,
    input logic [RANK_W-1:0] in_res,
    input byte_class_e [CHUNK_RES-1:0] in_class,
    input logic in_beat_done,
    input logic in_walk_last,
    input logic in_grid_last,
    input logic in_cb_end,
    input logic [RANK_W-2:0] in_cb_end_re,
    output logic beat_valid,
    input logic beat_ready,
    output logic [BEAT_W-1:0] beat_index,
    output byte_class_e [BEAT_BYTES-1:0] beat_class,
    output logic [UCI_BYTES_W-1:0] beat_uci_bytes,
    output logic [ULSCH_BYTES_W-1:0] beat_ulsch_bytes,
    output logic beat_cb_end,
    output logic [BYTE_W-1:0] beat_cb_end_byte,
    output logic beat_walk_end,
    output logic beat_grid_end
);

  // Beat being filled
  logic [BEAT_W-1:0] fill_beat;
  byte_class_e [BEAT_BYTES-1:0] fill_class;
  logic fill_cb_end;
  logic [BYTE_W-1:0] fill_cb_end_byte;
  logic tail_pending;
  logic tail_grid_end;

  // Chunk spread over the beat
  logic [CHUNK_RES-1:0][START_W-1:0] start_byte;
  logic [START_W-1:0] end_byte;
  logic [START_W-1:0] cb_end_next;
  byte_class_e [BEAT_BYTES-1:0] merged;
  byte_class_e [BEAT_BYTES-1:0] carried;
  logic spill;
  logic cb_end_spills;
  logic send;
  logic send_tail;

  always_comb begin
    for (int j = 0; j < CHUNK_RES; j++) start_byte[j] = START_W'(in_offset) + step_bytes[j];
  end
  assign end_byte = START_W'(in_offset) + start_of(step_bytes, in_res);
  assign cb_end_next = START_W'(in_offset) + start_of(step_bytes, RANK_W'(in_cb_end_re) + 1'b1);
  assign spill = (end_byte > START_W'(BEAT_BYTES));
  assign cb_end_spills = (cb_end_next > START_W'(BEAT_BYTES));

  // Class of every byte: the RE with the last start at or below it
  always_comb begin
    logic [RANK_W-2:0] owner;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      owner = '0;
      for (int j = 1; j < CHUNK_RES; j++) begin
        if ((RANK_W'(j) < in_res) && (start_byte[j] <= START_W'(b))) owner = (RANK_W - 1)'(j);
      end
      if ((START_W'(b) >= START_W'(in_offset)) && (START_W'(b) < end_byte)) merged[b] = in_class[owner];
      else merged[b] = fill_class[b];
    end
  end

  // Head of the next beat
  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      carried[b] = (spill && (START_W'(b) < end_byte - START_W'(BEAT_BYTES))) ? in_class[(RANK_W-1)'(in_res-1'b1)] : BYTE_NONE;
    end
  end

  assign advance = !beat_valid || beat_ready;
  assign send = advance && in_valid && (in_beat_done || in_walk_last);
  assign send_tail = advance && !in_valid && tail_pending;
  assign busy = beat_valid || tail_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_pending <= 1'b0;
      beat_valid   <= 1'b0;
    end else if (start) begin
      tail_pending <= 1'b0;
      beat_valid   <= 1'b0;
    end else begin
      if (send) tail_pending <= in_walk_last && spill;
      else if (send_tail) tail_pending <= 1'b0;
      if (advance) beat_valid <= send || send_tail;
    end
  end

  // Fill
  always_ff @(posedge clk) begin
    if (start) begin
      fill_beat <= start_beat;
      fill_class <= {BEAT_BYTES{BYTE_NONE}};
      fill_cb_end <= 1'b0;
      fill_cb_end_byte <= '0;
      tail_grid_end <= 1'b0;
    end else if (send) begin
      fill_beat <= in_beat + 1'b1;
      fill_class <= carried;
      fill_cb_end <= in_cb_end && cb_end_spills;
      fill_cb_end_byte <= BYTE_W'(cb_end_next - START_W'(1));
      tail_grid_end <= in_grid_last;
    end else if (advance && in_valid) begin
      fill_class <= merged;
      if (in_cb_end) begin
        fill_cb_end <= 1'b1;
        fill_cb_end_byte <= BYTE_W'(cb_end_next - START_W'(1));
      end
    end
  end

  // Beat out
  always_ff @(posedge clk) begin
    if (send) begin
      beat_index <= in_beat;
      beat_class <= merged;
      beat_cb_end <= fill_cb_end || (in_cb_end && !cb_end_spills);
      beat_cb_end_byte <= (in_cb_end && !cb_end_spills) ? BYTE_W'(cb_end_next - START_W'(1)) : fill_cb_end_byte;
      beat_walk_end <= in_walk_last && !spill;
      beat_grid_end <= in_grid_last && !spill;
    end else if (send_tail) begin
      beat_index <= fill_beat;
      beat_class <= fill_class;
      beat_cb_end <= fill_cb_end;
      beat_cb_end_byte <= fill_cb_end_byte;
      beat_walk_end <= 1'b1;
      beat_grid_end <= tail_grid_end;
    end
  end

  // Byte counts. A CSI part 2 byte punctured by HARQ-ACK gives two UCI bytes,
  // the HARQ-ACK LLR and a zero in CSI part 2.
  always_comb begin
    logic [BEAT_BYTES-1:0] ulsch;
    logic [BEAT_BYTES-1:0] uci;
    logic [BEAT_BYTES-1:0] doubled;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      ulsch[b] = is_ulsch_byte(beat_class[b]);
      uci[b] = (beat_class[b] != BYTE_NONE) && (beat_class[b] != BYTE_ULSCH);
      doubled[b] = is_punct_csi2_byte(beat_class[b]);
    end
    beat_ulsch_bytes = ULSCH_BYTES_W'(count_res(ulsch[CHUNK_RES-1:0])) + ULSCH_BYTES_W'(count_res(ulsch[BEAT_BYTES-1:CHUNK_RES]));
    beat_uci_bytes = UCI_BYTES_W'(count_res(uci[CHUNK_RES-1:0])) + UCI_BYTES_W'(count_res(uci[BEAT_BYTES-1:CHUNK_RES])) +
        UCI_BYTES_W'(count_res(doubled[CHUNK_RES-1:0])) + UCI_BYTES_W'(count_res(doubled[BEAT_BYTES-1:CHUNK_RES]));
  end

endmodule
