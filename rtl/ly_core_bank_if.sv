// Engine access to the context banks and the hand-over of a context to the engine
interface ly_core_bank_if;
  import ly_pkg::*;
  import ly_ldpc_pkg::*;

  // APP words
  logic app_rd_en;
  logic [CTX_W-1:0] app_rd_ctx;
  logic [APP_ADDR_W-1:0] app_rd_addr;
  logic [LANES-1:0][APP_W-1:0] app_rd_data;
  logic app_wr_en;
  logic [CTX_W-1:0] app_wr_ctx;
  logic [APP_ADDR_W-1:0] app_wr_addr;
  logic [LANES-1:0][APP_W-1:0] app_wr_data;

  // Check-node records
  logic cn_rd_en;
  logic [CTX_W-1:0] cn_rd_ctx;
  logic [CN_ADDR_W-1:0] cn_rd_addr;
  cn_rec_t [LANES-1:0] cn_rd_data;
  logic cn_wr_en;
  logic [CTX_W-1:0] cn_wr_ctx;
  logic [CN_ADDR_W-1:0] cn_wr_addr;
  cn_rec_t [LANES-1:0] cn_wr_data;

  // Start of decoding, stop requests and end of decoding
  logic start;
  logic [CTX_W-1:0] start_ctx;
  dec_cfg_t start_cfg;
  logic stop[CONTEXTS];
  logic evict[CONTEXTS];
  logic done;
  logic [CTX_W-1:0] done_ctx;

  modport banks(
      input app_rd_en,
      input app_rd_ctx,
      input app_rd_addr,
      output app_rd_data,
      input app_wr_en,
      input app_wr_ctx,
      input app_wr_addr,
      input app_wr_data,
      input cn_rd_en,
      input cn_rd_ctx,
      input cn_rd_addr,
      output cn_rd_data,
      input cn_wr_en,
      input cn_wr_ctx,
      input cn_wr_addr,
      input cn_wr_data,
      output start,
      output start_ctx,
      output start_cfg,
      output stop,
      output evict,
      input done,
      input done_ctx
  );
  modport engine(
      output app_rd_en,
      output app_rd_ctx,
      output app_rd_addr,
      input app_rd_data,
      output app_wr_en,
      output app_wr_ctx,
      output app_wr_addr,
      output app_wr_data,
      output cn_rd_en,
      output cn_rd_ctx,
      output cn_rd_addr,
      input cn_rd_data,
      output cn_wr_en,
      output cn_wr_ctx,
      output cn_wr_addr,
      output cn_wr_data,
      input start,
      input start_ctx,
      input start_cfg,
      input stop,
      input evict,
      output done,
      output done_ctx
  );
endinterface
