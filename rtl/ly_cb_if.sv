// Code-block handoff between load-path stages
interface ly_cb_if;
  import ly_pkg::*;

  logic valid;
  logic ready;
  cb_t cb;
  logic [BUF_W-1:0] buffer;
  logic [GCTX_W-1:0] ctx;
  err_e err;

  modport src(output valid, output cb, output buffer, output ctx, output err, input ready);
  modport dst(input valid, input cb, input buffer, input ctx, input err, output ready);
endinterface
