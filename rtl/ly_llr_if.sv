// Scaled 6-bit LLRs of one code block in rate-matching order, 32 a beat
interface ly_llr_if;
  import ly_pkg::*;

  logic valid;
  logic ready;
  logic first;
  logic last;
  cb_t cb;
  logic [BUF_W-1:0] buffer;
  logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] llr;
  logic [$clog2(LLRS_PER_CYCLE+1)-1:0] count;
  // Read error seen on this code block, reported with its last beat
  logic err;

  modport src(output valid, output first, output last, output cb, output buffer, output llr, output count, output err, input ready);
  modport dst(input valid, input first, input last, input cb, input buffer, input llr, input count, input err, output ready);
endinterface
