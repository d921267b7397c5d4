// Transport-block CRC verdict of a job
interface ly_verdict_if;
  import ly_pkg::*;

  logic valid;
  logic [TAG_W-1:0] tag;
  logic ok;

  modport src(output valid, output tag, output ok);
  modport dst(input valid, input tag, input ok);
endinterface
