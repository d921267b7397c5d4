// Longyan-LDPC shared widths, records and codes
package ly_pkg;

  // Build
// An engine slice is one decoder, its CONTEXTS context banks and its unload.
// The large build ships with two slices; LY_ONE_ENGINE builds it with one, as
// the reference of the second slice's throughput. LY_REDUCED shrinks the small
// build to one context and four UEs for a layout of the whole top. Its lanes
// stay at 96, because a layer folds into at most four passes and Zc reaches 384.
`ifdef LY_SMALL
  localparam int unsigned LANES = 96;
  localparam int unsigned ENGINES = 1;
`ifdef LY_REDUCED
  localparam int unsigned CONTEXTS = 1;
  localparam int unsigned UES = 4;
  localparam int unsigned JOBS = 8;
`else
  localparam int unsigned CONTEXTS = 2;
  localparam int unsigned UES = 16;
  localparam int unsigned JOBS = 32;
`endif
  localparam int unsigned FOLD_MAX = 4;
  localparam int unsigned STAGE_BUFFERS = 2;
`else
  localparam int unsigned LANES = 384;
`ifdef LY_ONE_ENGINE
  localparam int unsigned ENGINES = 1;
`else
  localparam int unsigned ENGINES = 2;
`endif
  localparam int unsigned CONTEXTS = 4;
  localparam int unsigned UES = 64;
  localparam int unsigned JOBS = 128;
  localparam int unsigned FOLD_MAX = 1;
  localparam int unsigned STAGE_BUFFERS = 3;
`endif

  localparam int unsigned UE_W = $clog2(UES);
  localparam int unsigned TAG_W = $clog2(JOBS);
  // Contexts of one slice, indexed locally inside the slice
  localparam int unsigned CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  // Contexts of every slice, indexed globally (slice * CONTEXTS + bank) between
  // the scheduler, the load path and the slices
  localparam int unsigned CTX_ALL = ENGINES * CONTEXTS;
  localparam int unsigned GCTX_W = (CTX_ALL > 1) ? $clog2(CTX_ALL) : 1;
  localparam int unsigned SLICE_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam int unsigned FOLD_W = 2;
  localparam int unsigned TAGS_PER_UE = 4;
  localparam int unsigned BUF_W = (STAGE_BUFFERS > 1) ? $clog2(STAGE_BUFFERS) : 1;

  // Memory port
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned ID_W = 4;
  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned READS_MAX = 32;
  localparam int unsigned WRITES_MAX = 16;

  // Register port
  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_DATA_W = 32;

  // Requester IDs on the manager
  localparam logic [ID_W-1:0] ID_DESC = 4'd0;
  localparam logic [ID_W-1:0] ID_LLR = 4'd1;
  localparam logic [ID_W-1:0] ID_SB_RD = 4'd2;
  localparam logic [ID_W-1:0] ID_SB_WR = 4'd3;
  localparam logic [ID_W-1:0] ID_RESULT = 4'd4;
  localparam logic [ID_W-1:0] ID_UCI = 4'd5;

  // Outstanding quotas
  localparam int unsigned QUOTA_RD_LLR = 16;
  localparam int unsigned QUOTA_RD_SB = 12;
  localparam int unsigned QUOTA_RD_DESC = 4;
  localparam int unsigned QUOTA_WR_SB = 8;
  localparam int unsigned QUOTA_WR_RESULT = 4;
  localparam int unsigned QUOTA_WR_UCI = 4;

  // Code limits
  localparam int unsigned ZC_MAX = 384;
  localparam int unsigned ZC_W = 9;
  localparam int unsigned K_W = 14;
  localparam int unsigned C_MAX = 152;
  localparam int unsigned C_W = 8;
  localparam int unsigned E_W = 16;
  localparam int unsigned NCB_W = 15;
  localparam int unsigned ITER_W = 5;
  localparam int unsigned HARQ_PROCS = 16;
  localparam int unsigned HARQ_W = 4;
  localparam int unsigned SYND_W = 16;
  localparam int unsigned CYCLE_W = 64;
  localparam int unsigned DEADLINE_W = 32;

  // Base graphs
  localparam int unsigned BG1_COLS = 68;
  localparam int unsigned BG1_ROWS = 46;
  localparam int unsigned BG1_INFO_COLS = 22;
  localparam int unsigned BG2_COLS = 52;
  localparam int unsigned BG2_ROWS = 42;
  localparam int unsigned BG2_INFO_COLS = 10;
  localparam int unsigned COLS_MAX = BG1_COLS;
  localparam int unsigned ROWS_MAX = BG1_ROWS;
  localparam int unsigned COL_W = 7;
  localparam int unsigned ROW_W = 6;
  localparam int unsigned ROW_DEGREE_MAX = 19;
  localparam int unsigned EDGE_W = 5;
  localparam int unsigned LAYERS_MIN = 4;

  // Soft values
  localparam int unsigned LLR_IN_W = 8;
  localparam int unsigned CH_W = 6;
  localparam int unsigned APP_W = 8;
  localparam int unsigned CN_W = 6;
  localparam int unsigned CN_MAG_W = CN_W - 1;
  localparam int signed CH_MAX = 31;
  localparam int signed APP_MAX = 127;
  localparam int signed CN_MAX = 31;
  localparam int unsigned CN_OFFSET = 1;
  localparam int unsigned LLRS_PER_CYCLE = 32;
  localparam int unsigned SCALE_W = 3;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned LAYER_COST_W = $clog2(ROW_DEGREE_MAX * (1 << FOLD_W) + 1);

  // Soft-buffer formats
  localparam logic SB_FORMAT_8 = 1'b0;
  localparam logic SB_FORMAT_4 = 1'b1;

  // 4-bit soft-buffer quantizer: an index is the number of thresholds at or
  // below the magnitude, and it reads back as its level
  localparam int unsigned SB_NIBBLE_W = 4;
  localparam int unsigned SB_MAG_W = 7;
  localparam logic [SB_MAG_W-1:0] SB_THRESHOLD_1 = 7'd1;
  localparam logic [SB_MAG_W-1:0] SB_THRESHOLD_2 = 7'd4;
  localparam logic [SB_MAG_W-1:0] SB_THRESHOLD_3 = 7'd7;
  localparam logic [SB_MAG_W-1:0] SB_THRESHOLD_4 = 7'd10;
  localparam logic [SB_MAG_W-1:0] SB_THRESHOLD_5 = 7'd15;
  localparam logic [SB_MAG_W-1:0] SB_THRESHOLD_6 = 7'd21;
  localparam logic [SB_MAG_W-1:0] SB_THRESHOLD_7 = 7'd29;
  localparam logic [SB_MAG_W-1:0] SB_LEVEL_0 = 7'd0;
  localparam logic [SB_MAG_W-1:0] SB_LEVEL_1 = 7'd2;
  localparam logic [SB_MAG_W-1:0] SB_LEVEL_2 = 7'd5;
  localparam logic [SB_MAG_W-1:0] SB_LEVEL_3 = 7'd8;
  localparam logic [SB_MAG_W-1:0] SB_LEVEL_4 = 7'd12;
  localparam logic [SB_MAG_W-1:0] SB_LEVEL_5 = 7'd17;
  localparam logic [SB_MAG_W-1:0] SB_LEVEL_6 = 7'd24;
  localparam logic [SB_MAG_W-1:0] SB_LEVEL_7 = 7'd34;

  // Compressed check-node record
  typedef struct packed {
    logic [ROW_DEGREE_MAX-1:0] signs;
    logic [EDGE_W-1:0] index;
    logic [CN_MAG_W-1:0] min2;
    logic [CN_MAG_W-1:0] min1;
  } cn_rec_t;
  localparam int unsigned CN_REC_W = $bits(cn_rec_t);

  // Error codes of CB status records and completions
  typedef enum logic [7:0] {
    ERR_NONE = 8'h00,
    ERR_DESC_READ = 8'h01,
    ERR_GRAPH = 8'h02,
    ERR_RATE = 8'h03,
    ERR_SIZE = 8'h04,
    ERR_ITER = 8'h06,
    ERR_SB_RANGE = 8'h07,
    ERR_RESULT_RANGE = 8'h08,
    ERR_DEADLINE_RANGE = 8'h09,
    ERR_UCI_READ = 8'h0A,
    ERR_NO_ULSCH = 8'h0B,
    ERR_UCI_RANGE = 8'h0C,
    ERR_UCI_FIT = 8'h0D,
    ERR_UCI_ULSCH = 8'h0E,
    ERR_UCI_OUT_RANGE = 8'h0F,
    ERR_LLR_READ = 8'h10,
    ERR_SB_READ = 8'h11,
    ERR_SB_WRITE = 8'h12,
    ERR_SB_WINDOW = 8'h13,
    ERR_RESULT_WRITE = 8'h14,
    ERR_DEADLINE = 8'h20,
    ERR_CB_FAIL = 8'h30,
    ERR_TB_CRC = 8'h31
  } err_e;

  // Descriptor as fetched (64 bytes, see the interface specification)
  typedef struct packed {
    logic [ADDR_W-1:0] uci_addr;
    logic uci;
    logic [31:0] sb_offset;
    logic [ADDR_W-1:0] status_addr;
    logic [ADDR_W-1:0] out_addr;
    logic [ADDR_W-1:0] llr_addr;
    logic [31:0] sw_tag;
    logic [DEADLINE_W-1:0] deadline;
    logic [E_W-1:0] e_rest;
    logic [E_W-1:0] e_first;
    logic [NCB_W-1:0] ncb;
    logic [ITER_W-1:0] iter_cap;
    logic ndi;
    logic [HARQ_W-1:0] harq;
    logic [C_W-1:0] c_first;
    logic [C_W-1:0] c;
    logic [K_W-1:0] filler;
    logic [K_W-1:0] kp;
    logic tbcrc24;
    logic [2:0] layers;
    logic [3:0] qm;
    logic [1:0] rv;
    logic bg2;
    logic [ZC_W-1:0] zc;
  } desc_t;

  // Per-UE settings snapshot taken at descriptor fetch
  typedef struct packed {
    logic [ADDR_W-1:0]  sb_base;
    logic [ADDR_W-1:0]  sb_limit;
    logic [ADDR_W-1:0]  res_base;
    logic [ADDR_W-1:0]  res_limit;
    logic [SCALE_W-1:0] scale;
    logic sb_format;
  } ue_snap_t;

  // Accepted job, handed from the job queue to the scheduler and writer
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [15:0] slot;
    desc_t desc;
    ue_snap_t snap;
  } job_t;

  // What the HARQ pointer table compares of a job, as the scheduler sends it
  // at the job's start. The two start fields are the soft buffer's window base
  // and offset in 32-byte units, added by the HARQ unit.
  typedef struct packed {
    logic ndi;
    logic bg2;
    logic [ZC_W-1:0] zc;
    logic [C_W-1:0] c;
    logic [NCB_W-1:0] ncb;
    logic [ADDR_W-6:0] sb_base;
    logic [26:0] sb_offset;
    logic sb_format;
  } harq_shape_t;

  // One code block on its way through the load path and the engine
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [C_W-1:0] cb;
    logic last;
    logic reload;
    // UCI on this PUSCH: llr_addr is the grid's start for every block of the job
    logic uci;
    logic bg2;
    logic [ZC_W-1:0] zc;
    logic [FOLD_W-1:0] fold;
    logic [K_W-1:0] kp;
    logic [K_W-1:0] filler;
    logic [NCB_W-1:0] ncb;
    logic [1:0] rv;
    logic [3:0] qm;
    logic [2:0] layers;
    logic [C_W-1:0] c;
    logic [E_W-1:0] e;
    logic [E_W-1:0] e_max;
    logic [NCB_W-1:0] fill_end;
    logic [ADDR_W-1:0] llr_addr;
    logic [ADDR_W-1:0] sb_addr;
    logic [31:0] sb_offset;
    logic [ADDR_W-1:0] sb_base;
    logic [ADDR_W-1:0] sb_limit;
    logic sb_format;
    logic [HARQ_W-1:0] harq;
    logic ndi;
    logic [ITER_W-1:0] iter_cap;
    logic crc24b;
    logic tbcrc24;
    logic [SCALE_W-1:0] scale;
    // Filled in by the second load phase
    logic combined;
    logic flush_warn;
    logic reloaded;
    // Set by the scheduler once a soft-buffer write of the first load has failed
    logic sb_lost;
  } cb_t;

  // Decoder parameters saved in a context bank
  typedef struct packed {
    logic bg2;
    logic [ZC_W-1:0] zc;
    logic [FOLD_W-1:0] fold;
    logic [ROW_W-1:0] layers;
    logic [ITER_W-1:0] iter_cap;
  } dec_cfg_t;

  // Result of one decoded code block
  typedef struct packed {
    logic pass;
    logic crc24b_ok;
    logic combined;
    logic flush_warn;
    logic reloaded;
    logic [ITER_W-1:0] iterations;
    logic [SYND_W-1:0] syndrome;
    err_e error;
  } cb_result_t;

  // CB status record flags (byte 0)
  localparam int unsigned REC_PASS = 0;
  localparam int unsigned REC_CRC24B_OK = 1;
  localparam int unsigned REC_COMBINED = 2;
  localparam int unsigned REC_FLUSH_WARN = 3;
  localparam int unsigned REC_RELOADED = 4;
  localparam int unsigned REC_BYTES = 8;
  localparam int unsigned CPL_BYTES = 32;
  localparam int unsigned DESC_BYTES = 64;

  // Completion entry flags (word 1)
  localparam int unsigned CPL_PHASE = 0;
  localparam int unsigned CPL_TB_PASS = 1;
  localparam int unsigned CPL_TB_CRC_OK = 2;
  localparam int unsigned CPL_REJECTED = 3;
  localparam int unsigned CPL_UCI_PRESENT = 4;
  localparam int unsigned CPL_UCI_COMPLETE = 5;

  // 4-bit soft-buffer nibble of a combined value; zero keeps sign 0
  function automatic logic [SB_NIBBLE_W-1:0] sb_quantize(input logic [APP_W-1:0] value);
    logic [SB_MAG_W-1:0] magnitude;
    logic [2:0] index;
    magnitude = value[APP_W-1] ? SB_MAG_W'(-value) : value[SB_MAG_W-1:0];
    index = 3'(magnitude >= SB_THRESHOLD_1) + 3'(magnitude >= SB_THRESHOLD_2) + 3'(magnitude >= SB_THRESHOLD_3)
        + 3'(magnitude >= SB_THRESHOLD_4) + 3'(magnitude >= SB_THRESHOLD_5) + 3'(magnitude >= SB_THRESHOLD_6)
        + 3'(magnitude >= SB_THRESHOLD_7);
    return {value[APP_W-1] && index != '0, index};
  endfunction

  // Level of a 4-bit soft-buffer nibble, as a combined value
  function automatic logic [APP_W-1:0] sb_dequantize(input logic [SB_NIBBLE_W-1:0] nibble);
    logic [SB_MAG_W-1:0] level;
    case (nibble[2:0])
      3'd0: level = SB_LEVEL_0;
      3'd1: level = SB_LEVEL_1;
      3'd2: level = SB_LEVEL_2;
      3'd3: level = SB_LEVEL_3;
      3'd4: level = SB_LEVEL_4;
      3'd5: level = SB_LEVEL_5;
      3'd6: level = SB_LEVEL_6;
      default: level = SB_LEVEL_7;
    endcase
    return nibble[3] ? -APP_W'(level) : APP_W'(level);
  endfunction

  // Lifting size a * 2^j split; zero when Zc is not a legal size
  function automatic logic [2:0] zc_set(input logic [ZC_W-1:0] zc);
    localparam int unsigned SET_BASE[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
    logic [2:0] set_index;
    set_index = 3'd0;
    // Compare at full width, a narrow cast of base << j would wrap
    for (int j = 0; j < 8; j++) begin
      for (int s = 0; s < 8; s++) begin
        if (int'(zc) == (SET_BASE[s] << j)) set_index = 3'(s);
      end
    end
    return set_index;
  endfunction

  function automatic logic zc_legal(input logic [ZC_W-1:0] zc);
    localparam int unsigned SET_BASE[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
    logic legal;
    legal = 1'b0;
    for (int j = 0; j < 8; j++) begin
      for (int s = 0; s < 8; s++) begin
        if ((SET_BASE[s] << j) <= ZC_MAX && zc == ZC_W'(SET_BASE[s] << j)) legal = 1'b1;
      end
    end
    return legal;
  endfunction

  // Passes per layer on this build's lanes. Every legal Zc above 96 is even,
  // and the multiples of 3 are the sets a = 3, 9 and 15.
  function automatic logic [FOLD_W-1:0] fold_of(input logic [ZC_W-1:0] zc);
    logic [2:0] set_index;
    logic [FOLD_W-1:0] fold;
    set_index = zc_set(zc);
    fold = '0;
    if (zc > ZC_W'(LANES)) begin
      if (zc <= ZC_W'(2 * LANES)) fold = FOLD_W'(1);
      else if (zc <= ZC_W'(3 * LANES) && (set_index == 3'd1 || set_index == 3'd4 || set_index == 3'd7)) fold = FOLD_W'(2);
      else fold = FOLD_W'(3);
    end
    return fold;
  endfunction

endpackage
