// Decoded payload bytes of one code block, first bit in the MSB of byte 0
interface ly_hd_if;
  import ly_pkg::*;

  logic valid;
  logic ready;
  logic [TAG_W-1:0] tag;
  logic [UE_W-1:0] ue;
  logic [C_W-1:0] cb;
  logic [BEAT_BYTES-1:0][7:0] data;
  logic [$clog2(BEAT_BYTES+1)-1:0] bytes;
  logic last;

  modport src(output valid, output tag, output ue, output cb, output data, output bytes, output last, input ready);
  modport dst(input valid, input tag, input ue, input cb, input data, input bytes, input last, output ready);
endinterface
