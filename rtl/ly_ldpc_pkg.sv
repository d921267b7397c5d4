// Decoding-core constants shared by the context banks, the engine and the terminator
package ly_ldpc_pkg;
  import ly_pkg::*;

  localparam int unsigned APP_ADDR_W = $clog2(COLS_MAX * FOLD_MAX);
  localparam int unsigned CN_ADDR_W = $clog2(ROWS_MAX * FOLD_MAX);

  // Why a context stopped decoding
  typedef enum logic [1:0] {
    END_EARLY = 2'd0,
    END_CAP   = 2'd1,
    END_ABORT = 2'd2,
    END_EVICT = 2'd3
  } end_e;

  // Owner of a context bank
  typedef enum logic [1:0] {
    OWN_LOADER   = 2'd0,
    OWN_ENGINE   = 2'd1,
    OWN_UNLOADER = 2'd2
  } owner_e;

  localparam logic [SYND_W-1:0] WEIGHT_NONE = '1;

  // Context number as an index into a per-context array. With one context the
  // number is still one bit wide, and only 0 names a context.
  function automatic logic [CTX_W-1:0] ctx_slot(input logic [CTX_W-1:0] ctx);
    return (CONTEXTS > 1) ? ctx : '0;
  endfunction

  // Pipeline sizing
  localparam int unsigned V2C_DEPTH = 32;
  localparam int unsigned V2C_PTR_W = $clog2(V2C_DEPTH);
  localparam int unsigned PASS_DEPTH = 16;
  localparam int unsigned PASS_PTR_W = $clog2(PASS_DEPTH);
  localparam int unsigned INFLIGHT_MAX = 4;
  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT_MAX + 1);

  // Position of one circulant in the schedule, carried by every pipeline stage
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [ROW_W-1:0] layer;
    logic [FOLD_W-1:0] pass;
    logic [EDGE_W-1:0] pos;
    logic edge_first;
    logic edge_last;
    logic pass_first;
    logic pass_last;
    logic readonly;
    logic first_iter;
    logic iter_first;
    logic iter_last;
  } edge_tag_t;

  // Check message of one lane as the write-back needs it
  typedef struct packed {
    logic sign;
    logic [EDGE_W-1:0] index;
    logic [CN_MAG_W-1:0] mag2;
    logic [CN_MAG_W-1:0] mag1;
  } wb_rec_t;
  localparam int unsigned WB_REC_W = $bits(wb_rec_t);

  // Where and how one circulant is written back
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [APP_ADDR_W-1:0] addr;
    logic [ZC_W-1:0] down;
    logic [ZC_W-1:0] up;
    logic [EDGE_W-1:0] pos;
    logic layer_first;
    logic layer_last;
  } wb_edge_t;

endpackage
