// Read requester port of the memory arbiter
interface ly_rd_if;
  import ly_pkg::*;

  logic ar_valid;
  logic ar_ready;
  logic [ADDR_W-1:0] ar_addr;
  logic [LEN_W-1:0] ar_len;

  // No ready: a requester only asks for what it can take at once
  logic r_valid;
  logic [DATA_W-1:0] r_data;
  logic r_last;
  logic r_err;

  modport req(output ar_valid, output ar_addr, output ar_len, input ar_ready, input r_valid, input r_data, input r_last, input r_err);
  modport mem(input ar_valid, input ar_addr, input ar_len, output ar_ready, output r_valid, output r_data, output r_last, output r_err);
  modport mon(input ar_valid, input ar_addr, input ar_len, input ar_ready, input r_valid, input r_data, input r_last, input r_err);
endinterface
