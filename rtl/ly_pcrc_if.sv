// Partial transport-block CRC of one decoded code block
interface ly_pcrc_if;
  import ly_pkg::*;

  logic valid;
  logic ready;
  logic [TAG_W-1:0] tag;
  logic [C_W-1:0] cb;
  logic [C_W-1:0] c;
  logic [K_W-1:0] payload_bits;
  logic tbcrc24;
  logic [23:0] crc;

  modport src(output valid, output tag, output cb, output c, output payload_bits, output tbcrc24, output crc, input ready);
  modport dst(input valid, input tag, input cb, input c, input payload_bits, input tbcrc24, input crc, output ready);
endinterface
