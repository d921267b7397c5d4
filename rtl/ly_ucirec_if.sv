// Stored UCI records of accepted jobs, read by job tag. The record follows
// rd_tag by one cycle.
interface ly_ucirec_if;
  import ly_pkg::*;
  import ly_uci_pkg::*;

  logic rd_valid;
  logic [TAG_W-1:0] rd_tag;
  uci_record_t rd_record;

  modport store(input rd_valid, input rd_tag, output rd_record);
  modport reader(output rd_valid, output rd_tag, input rd_record);
endinterface
