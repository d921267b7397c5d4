// Every soft-buffer write of a code block's first load has its response
interface ly_sbdone_if;
  import ly_pkg::*;

  logic valid;
  logic ready;
  logic [TAG_W-1:0] tag;
  logic [C_W-1:0] cb;
  err_e err;

  modport src(output valid, output tag, output cb, output err, input ready);
  modport dst(input valid, input tag, input cb, input err, output ready);
endinterface
