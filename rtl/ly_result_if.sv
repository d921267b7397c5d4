// Status of one code block on its way to the writer
interface ly_result_if;
  import ly_pkg::*;

  logic valid;
  logic ready;
  logic [TAG_W-1:0] tag;
  logic [UE_W-1:0] ue;
  logic [C_W-1:0] cb;
  // Phase 2 started, so a soft-buffer done report follows from the loader
  logic loaded;
  cb_result_t result;

  modport src(output valid, output tag, output ue, output cb, output loaded, output result, input ready);
  modport dst(input valid, input tag, input ue, input cb, input loaded, input result, output ready);
endinterface
