// Column writes of phase 2 into a context bank
interface ly_load_if;
  import ly_pkg::*;

  localparam int unsigned APP_ADDR_W = $clog2(COLS_MAX * FOLD_MAX);

  logic we;
  logic [GCTX_W-1:0] ctx;
  logic [APP_ADDR_W-1:0] addr;
  logic [LANES-1:0][APP_W-1:0] data;

  // Load done: the context starts decoding with these parameters
  logic done;
  dec_cfg_t cfg;
  cb_t cb;

  modport src(output we, output ctx, output addr, output data, output done, output cfg, output cb);
  modport dst(input we, input ctx, input addr, input data, input done, input cfg, input cb);
endinterface
