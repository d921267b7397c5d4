// Assertions for ly_uci_extract: handshakes and the shape of the LLR beats
module ly_uci_extract_chk
  import ly_pkg::CH_W;
  import ly_uci_pkg::byte_class_e;
  import ly_uci_out_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [BEAT_BYTES-1:0][CH_W-1:0] in_llr,
    input byte_class_e [BEAT_BYTES-1:0] in_class,
    input logic in_error,
    input logic in_last,
    input logic in_burst_end,
    input logic [CREDIT_W-1:0] in_credit,
    input logic out_valid,
    input logic out_ready,
    input logic [BEAT_BYTES-1:0][CH_W-1:0] out_llr,
    input logic [COUNT_W-1:0] out_count,
    input logic out_first,
    input logic out_last,
    input logic out_err,
    input logic uci_valid,
    input logic uci_ready,
    input uci_beat_t uci,
    input logic pack_take,
    input logic tail_pending,
    input logic [COUNT_W-1:0] fill
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  // Handshakes
  in_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) in_valid && !in_ready |=> in_valid && $stable(
      {in_llr, in_class, in_error, in_last, in_burst_end, in_credit}
  ));
  out_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) out_valid && !out_ready |=> out_valid && $stable(
      {out_llr, out_count, out_first, out_last, out_err}
  ));
  uci_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) uci_valid && !uci_ready |=> uci_valid && $stable(uci));

  // LLR beats: full until the block's last, and nothing past the count
  full_beats :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_last |-> (out_count == COUNT_W'(BEAT_BYTES)));
  count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_count <= COUNT_W'(BEAT_BYTES)));
  error_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_err |-> out_last);
  fill_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= COUNT_W'(BEAT_BYTES));
  no_take_with_tail :
  assert property (@(posedge clk) disable iff (!rst_n) tail_pending |-> !pack_take);

  // UCI counts
  for (genvar c = 0; c < OUT_CLASSES; c++) begin : g_count
    uci_counts_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) uci_valid |-> (uci.count[c] <= COUNT_W'(BEAT_BYTES)));
  end

endmodule

bind ly_uci_extract ly_uci_extract_chk u_ly_uci_extract_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_llr(in_llr),
    .in_class(in_class),
    .in_error(in_error),
    .in_last(in_last),
    .in_burst_end(in_burst_end),
    .in_credit(in_credit),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_llr(out_llr),
    .out_count(out_count),
    .out_first(out_first),
    .out_last(out_last),
    .out_err(out_err),
    .uci_valid(uci_valid),
    .uci_ready(uci_ready),
    .uci(uci),
    .pack_take(pack_take),
    .tail_pending(tail_pending),
    .fill(fill)
);
