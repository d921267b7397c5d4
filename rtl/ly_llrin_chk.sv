// Assertions for ly_llrin
module ly_llrin_chk
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dispatch_valid,
    input logic dispatch_ready,
    input cb_t dispatch_cb,
    input logic ar_valid,
    input logic ar_ready,
    input logic [ADDR_W-1:0] ar_addr,
    input logic [LEN_W-1:0] ar_len,
    input logic r_valid,
    input logic llr_valid,
    input logic llr_ready,
    input logic llr_first,
    input logic llr_last,
    input logic llr_err,
    input logic [$clog2(LLRS_PER_CYCLE+1)-1:0] llr_count,
    input logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] llr_llr,
    input logic [$clog2(QUOTA_RD_LLR+1)-1:0] outstanding,
    input logic [$clog2(QUOTA_RD_LLR*BURST_MAX+1)-1:0] credit,
    input logic rbuf_full_write,
    input logic rbuf_out_overflow
);

  localparam int unsigned COUNT_W = $clog2(LLRS_PER_CYCLE + 1);

  // Symmetric saturation never gives -32
  function automatic logic has_minus_32(input logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] values);
    logic found;
    found = 1'b0;
    for (int i = 0; i < LLRS_PER_CYCLE; i++) found = found || (values[i] == {1'b1, (CH_W - 1)'(0)});
    return found;
  endfunction

  // Read requests
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> ar_valid && $stable(ar_addr) && $stable(ar_len));
  ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_addr[4:0] == '0);
  ar_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> (int'(ar_addr[11:0]) + (int'(ar_len) + 1) * BEAT_BYTES) <= 4096);
  ar_length :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> int'(ar_len) < BURST_MAX);
  quota :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding) <= QUOTA_RD_LLR);
  data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> outstanding != '0);
  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(credit) <= QUOTA_RD_LLR * BURST_MAX);
  return_space :
  assert property (@(posedge clk) disable iff (!rst_n) !rbuf_full_write);
  read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) !rbuf_out_overflow);

  // Dispatch
  nonzero_e :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid && dispatch_ready |-> dispatch_cb.e != '0);

  // LLR stream
  llr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && !llr_ready |=> llr_valid && $stable(
      llr_llr
  ) && $stable(
      llr_count
  ) && $stable(
      llr_first
  ) && $stable(
      llr_last
  ) && $stable(
      llr_err
  ));
  full_beats :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && !llr_last |-> llr_count == COUNT_W'(LLRS_PER_CYCLE));
  empty_only_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_count == '0 |-> llr_last && llr_err);
  err_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_err |-> llr_last);
  saturated :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> !has_minus_32(llr_llr));
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ar_valid && !llr_valid && !dispatch_ready);

  // Coverage of the stream's shapes
  cover_first_last :
  cover property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_ready && llr_first && llr_last);
  cover_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_ready && llr_count == '0);

endmodule

bind ly_llrin ly_llrin_chk u_ly_llrin_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dispatch_valid(dispatch.valid),
    .dispatch_ready(dispatch.ready),
    .dispatch_cb(dispatch.cb),
    .ar_valid(rd.ar_valid),
    .ar_ready(rd.ar_ready),
    .ar_addr(rd.ar_addr),
    .ar_len(rd.ar_len),
    .r_valid(rd.r_valid),
    .llr_valid(llr.valid),
    .llr_ready(llr.ready),
    .llr_first(llr.first),
    .llr_last(llr.last),
    .llr_err(llr.err),
    .llr_count(llr.count),
    .llr_llr(llr.llr),
    .outstanding(outstanding),
    .credit(credit),
    .rbuf_full_write(u_rbuf.in_valid && u_rbuf.stored == ($clog2(QUOTA_RD_LLR * BURST_MAX + 1))'(QUOTA_RD_LLR * BURST_MAX)),
    .rbuf_out_overflow(u_rbuf.read_inflight && !u_rbuf.out_in_ready)
);
