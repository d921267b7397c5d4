// UCI state of a job tag, asked for by the writer before it builds the job's
// completion. Both answers follow query_tag by one cycle. drained is set when
// no UCI byte of the tag is still in the UCI writer and no block of the tag is
// between the walker and the UCI writer. complete is set when exactly C blocks
// of the tag brought their whole range through the extractor and no UCI byte
// of the tag was lost to a read error, a deadline stop or a write error. A
// clear resets the tag's state for its next job.
interface ly_ucitag_if;
  import ly_pkg::*;

  logic [TAG_W-1:0] query_tag;
  logic [C_W-1:0] query_c;
  logic drained;
  logic complete;
  logic clear_valid;
  logic [TAG_W-1:0] clear_tag;

  modport wr(output query_tag, output query_c, input drained, input complete, output clear_valid, output clear_tag);
  modport uci(input query_tag, input query_c, output drained, output complete, input clear_valid, input clear_tag);
endinterface
