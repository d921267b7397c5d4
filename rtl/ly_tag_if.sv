// Release of a job tag after its completion is written
interface ly_tag_if;
  import ly_pkg::*;

  logic valid;
  logic [TAG_W-1:0] tag;
  logic [UE_W-1:0] ue;

  modport src(output valid, output tag, output ue);
  modport dst(input valid, input tag, input ue);
endinterface
