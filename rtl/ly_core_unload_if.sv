// Unloader access to the context banks, saved code-block fields and context release
interface ly_core_unload_if;
  import ly_pkg::*;
  import ly_ldpc_pkg::*;

  logic rd_en;
  logic [CTX_W-1:0] rd_ctx;
  logic [APP_ADDR_W-1:0] rd_addr;
  logic [LANES-1:0][APP_W-1:0] rd_data;

  cb_t cb[CONTEXTS];
  dec_cfg_t cfg[CONTEXTS];

  logic release_valid;
  logic [CTX_W-1:0] release_ctx;
  logic release_evicted;

  modport banks(
      input rd_en,
      input rd_ctx,
      input rd_addr,
      output rd_data,
      output cb,
      output cfg,
      input release_valid,
      input release_ctx,
      input release_evicted
  );
  modport term(
      output rd_en,
      output rd_ctx,
      output rd_addr,
      input rd_data,
      input cb,
      input cfg,
      output release_valid,
      output release_ctx,
      output release_evicted
  );
endinterface
