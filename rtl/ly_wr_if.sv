// Write requester port of the memory arbiter
interface ly_wr_if;
  import ly_pkg::*;

  logic aw_valid;
  logic aw_ready;
  logic [ADDR_W-1:0] aw_addr;
  logic [LEN_W-1:0] aw_len;

  logic w_valid;
  logic w_ready;
  logic [DATA_W-1:0] w_data;
  logic [STRB_W-1:0] w_strb;
  logic w_last;

  // No ready: responses are always taken
  logic b_valid;
  logic b_err;

  modport req(
      output aw_valid,
      output aw_addr,
      output aw_len,
      input aw_ready,
      output w_valid,
      output w_data,
      output w_strb,
      output w_last,
      input w_ready,
      input b_valid,
      input b_err
  );
  modport mem(
      input aw_valid,
      input aw_addr,
      input aw_len,
      output aw_ready,
      input w_valid,
      input w_data,
      input w_strb,
      input w_last,
      output w_ready,
      output b_valid,
      output b_err
  );
  modport mon(
      input aw_valid,
      input aw_addr,
      input aw_len,
      input aw_ready,
      input w_valid,
      input w_data,
      input w_strb,
      input w_last,
      input w_ready,
      input b_valid,
      input b_err
  );
endinterface
