// Read port of a staging buffer, 32 positions a word, two cycles of latency
interface ly_stage_if;
  import ly_pkg::*;

  localparam int unsigned STAGE_WORDS = (COLS_MAX * ZC_MAX + LLRS_PER_CYCLE - 1) / LLRS_PER_CYCLE;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_WORDS);

  logic rd_en;
  logic [BUF_W-1:0] buffer;
  logic [STAGE_ADDR_W-1:0] addr;
  logic [LLRS_PER_CYCLE-1:0][APP_W-1:0] data;

  modport rd(output rd_en, output buffer, output addr, input data);
  modport ram(input rd_en, input buffer, input addr, output data);
endinterface
