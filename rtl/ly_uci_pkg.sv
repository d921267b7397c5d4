// UCI-on-PUSCH demultiplexing: record, plan, cursor and byte classes
package ly_uci_pkg;

  // Grid limits
  localparam int unsigned SYMBOLS_MAX = 14;
  localparam int unsigned SYMBOL_W = 4;
  localparam int unsigned RE_W = 12;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned HOPS = 2;
  localparam int unsigned QBYTES_W = 6;
  localparam int unsigned ADDR_W = ly_pkg::ADDR_W;

  // Beats of the grid. The longest grid is 14 * 3276 REs of 32 bytes, 45,864 beats.
  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned BYTE_W = 5;
  localparam int unsigned BEAT_W = 16;
  localparam int unsigned UCI_BYTES_W = 7;
  localparam int unsigned ULSCH_BYTES_W = 6;

  // REs classified in one cycle, and the widths of counts over them
  localparam int unsigned CHUNK_RES = 16;
  localparam int unsigned RANK_W = 5;
  localparam int unsigned START_W = 10;

  // Steps below SHORT_STEP repeat inside a period of at least SHORT_STEP REs
  localparam int unsigned SHORT_STEP = 16;
  localparam int unsigned PATTERN_W = 32;

  // Placed classes in the standard's order
  localparam int unsigned CLASSES = 4;
  localparam int unsigned CLASS_R = 0;
  localparam int unsigned CLASS_CSI1 = 1;
  localparam int unsigned CLASS_CSI2 = 2;
  localparam int unsigned CLASS_ACK = 3;

  // Class of a grid byte. A UCI byte also names the hop of the count that
  // placed it, since each count has a region of its own in the output area.
  // A punctured CSI part 2 byte names both, HARQ-ACK's first (ACK1_CSI2_0 is
  // HARQ-ACK of the hop-1 count over CSI part 2 of the hop-0 count).
  typedef enum logic [3:0] {
    BYTE_NONE = 4'd0,
    BYTE_ULSCH = 4'd1,
    BYTE_ULSCH_PUNCT = 4'd2,
    BYTE_ACK = 4'd3,
    BYTE_CSI1 = 4'd4,
    BYTE_CSI2 = 4'd5,
    BYTE_CSI2_PUNCT = 4'd6,
    BYTE_ULSCH_PUNCT_ACK1 = 4'd7,
    BYTE_ACK1 = 4'd8,
    BYTE_CSI1_HOP1 = 4'd9,
    BYTE_CSI2_HOP1 = 4'd10,
    BYTE_PUNCT_ACK0_CSI2_1 = 4'd11,
    BYTE_PUNCT_ACK1_CSI2_0 = 4'd12,
    BYTE_PUNCT_ACK1_CSI2_1 = 4'd13
  } byte_class_e;

  function automatic logic is_ulsch_byte(input byte_class_e class_of);
    return (class_of == BYTE_ULSCH) || (class_of == BYTE_ULSCH_PUNCT) || (class_of == BYTE_ULSCH_PUNCT_ACK1);
  endfunction

  function automatic logic is_punct_csi2_byte(input byte_class_e class_of);
    return (class_of == BYTE_CSI2_PUNCT) || (class_of == BYTE_PUNCT_ACK0_CSI2_1) || (class_of == BYTE_PUNCT_ACK1_CSI2_0) ||
        (class_of == BYTE_PUNCT_ACK1_CSI2_1);
  endfunction

  // Stored UCI record
  typedef struct packed {
    logic [ADDR_W-1:0] out_addr;
    logic [HOPS-1:0][COUNT_W-1:0] csi2;
    logic [HOPS-1:0][COUNT_W-1:0] csi1;
    logic [HOPS-1:0][COUNT_W-1:0] ack;
    logic [HOPS-1:0][COUNT_W-1:0] reserved;
    logic [SYMBOLS_MAX-1:0][RE_W-1:0] data_res;
    logic [SYMBOLS_MAX-1:0] dmrs;
    logic ack_small;
    logic hopping;
    logic [SYMBOL_W-1:0] symbols;
  } uci_record_t;

  // One count of one class in one symbol. Each class places the count of
  // either hop, and the second count takes its REs from what the first left.
  // A count takes the REs of its index space whose index is below span and a
  // multiple of step. The walker tests that against the index modulo period,
  // with pattern marking the multiples of a short step.
  typedef struct packed {
    logic [COUNT_W-1:0] remaining;
    logic [RE_W-1:0] count;
    logic [RE_W-1:0] step;
    logic [RE_W-1:0] span;
    logic [RE_W-1:0] period;
    logic [PATTERN_W-1:0] pattern;
    logic short_step;
  } class_plan_t;

  typedef struct packed {
    class_plan_t [CLASSES-1:0][HOPS-1:0] classes;
    logic [RE_W-1:0] data_res;
    logic [SYMBOL_W-1:0] symbol;
    logic hop;
    logic last;
  } uci_plan_t;

  // Walker state between REs. remaining is each count still to place at the
  // start of the symbol, so the symbol's plan can be made again. index counts
  // the REs of each count's index space already passed in the symbol, and
  // phase is index modulo the count's period there. beat and offset give the
  // next RE's first byte, counted from the beat that holds the grid's first
  // byte, which sits at origin.
  typedef struct packed {
    logic [CLASSES-1:0][HOPS-1:0][COUNT_W-1:0] remaining;
    logic [CLASSES-1:0][HOPS-1:0][RE_W-1:0] index;
    logic [CLASSES-1:0][HOPS-1:0][RE_W-1:0] phase;
    logic [BEAT_W-1:0] beat;
    logic [BYTE_W-1:0] offset;
    logic [BYTE_W-1:0] origin;
    logic [RE_W-1:0] re;
    logic [SYMBOL_W-1:0] symbol;
    logic hop;
  } uci_cursor_t;

  // Marks, index spaces and positions of every count on a chunk
  typedef logic [CLASSES-1:0][HOPS-1:0][CHUNK_RES-1:0] count_marks_t;
  typedef logic [CLASSES-1:0][HOPS-1:0][RE_W-1:0] count_index_t;

  // REs of one symbol that start in one beat, on their way through the walker
  typedef struct packed {
    uci_plan_t plan;
    logic [RE_W-1:0] re;
    logic [RANK_W-1:0] res;
    logic [BEAT_W-1:0] beat;
    logic [BYTE_W-1:0] offset;
    logic beat_done;
    logic grid_last;
  } uci_chunk_t;

  // Ones of a chunk's RE mask, as an adder tree
  function automatic logic [RANK_W-1:0] count_res(input logic [CHUNK_RES-1:0] mask);
    logic [7:0][1:0] pairs;
    logic [3:0][2:0] quads;
    logic [1:0][3:0] octets;
    for (int i = 0; i < 8; i++) pairs[i] = {1'b0, mask[2*i]} + {1'b0, mask[2*i+1]};
    for (int i = 0; i < 4; i++) quads[i] = {1'b0, pairs[2*i]} + {1'b0, pairs[2*i+1]};
    for (int i = 0; i < 2; i++) octets[i] = {1'b0, quads[2*i]} + {1'b0, quads[2*i+1]};
    return {1'b0, octets[0]} + {1'b0, octets[1]};
  endfunction

  // REs of a chunk below a position
  function automatic logic [CHUNK_RES-1:0] res_below(input logic [RANK_W-1:0] position);
    logic [CHUNK_RES-1:0] mask;
    for (int j = 0; j < CHUNK_RES; j++) mask[j] = (RANK_W'(j) < position);
    return mask;
  endfunction

  // First byte of RE n of a chunk, from the table of multiples of NL*Qm
  function automatic logic [START_W-1:0] start_of(input logic [CHUNK_RES:0][START_W-1:0] step_bytes, input logic [RANK_W-1:0] n);
    logic [START_W-1:0] start;
    start = '0;
    for (int j = 0; j <= CHUNK_RES; j++) begin
      if (n == RANK_W'(j)) start = step_bytes[j];
    end
    return start;
  endfunction

  // Symbol fields of the record, none past its last symbol
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RE_W-1:0] data_res_of(input uci_record_t record, input logic [SYMBOL_W-1:0] symbol);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RE_W-1:0] res;
    res = '0;
    for (int l = 0; l < SYMBOLS_MAX; l++) begin
      if (symbol == SYMBOL_W'(l)) res = record.data_res[l];
    end
    return res;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic dmrs_of(input uci_record_t record, input logic [SYMBOL_W-1:0] symbol);
    /* verilator lint_on UNUSEDSIGNAL */
    logic dmrs;
    dmrs = 1'b0;
    for (int l = 0; l < SYMBOLS_MAX; l++) begin
      if (symbol == SYMBOL_W'(l)) dmrs = record.dmrs[l];
    end
    return dmrs;
  endfunction

  // Record fields from its 16 little-endian words
  function automatic uci_record_t record_from_words(input logic [15:0][31:0] words);
    uci_record_t record;
    record.symbols = words[0][3:0];
    record.hopping = words[0][4];
    record.ack_small = words[0][5];
    record.dmrs = words[0][29:16];
    for (int l = 0; l < SYMBOLS_MAX; l++) begin
      record.data_res[l] = (l % 2 == 0) ? words[1+l/2][11:0] : words[1+l/2][27:16];
    end
    for (int h = 0; h < HOPS; h++) begin
      record.reserved[h] = words[8+2*h][15:0];
      record.ack[h] = words[8+2*h][31:16];
      record.csi1[h] = words[9+2*h][15:0];
      record.csi2[h] = words[9+2*h][31:16];
    end
    record.out_addr = ADDR_W'({words[13], words[12]});
    return record;
  endfunction

  // Fresh cursor at the grid's first byte
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic uci_cursor_t cursor_at_start(input uci_record_t record, input logic [BYTE_W-1:0] origin);
    /* verilator lint_on UNUSEDSIGNAL */
    uci_cursor_t cursor;
    cursor = '0;
    for (int h = 0; h < HOPS; h++) begin
      cursor.remaining[CLASS_R][h] = record.reserved[h];
      cursor.remaining[CLASS_CSI1][h] = record.csi1[h];
      cursor.remaining[CLASS_CSI2][h] = record.csi2[h];
      cursor.remaining[CLASS_ACK][h] = record.ack_small ? record.ack[h] : '0;
    end
    cursor.offset = origin;
    cursor.origin = origin;
    return cursor;
  endfunction

endpackage
