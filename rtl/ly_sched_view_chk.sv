// Assertions for ly_sched_view
module ly_sched_view_chk
  import ly_pkg::*;
#(
    parameter int unsigned KEY_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic in_credit[UES],
    input logic fresh_q[UES],
    input logic eligible_q[UES],
    input logic [KEY_W-1:0] key_q[UES]
);

  // Out of reset at the previous edge too. A reset can last a single cycle,
  // so the registers below may still hold values from before it.
  logic history;

  always_ff @(posedge clk) history <= rst_n;

  generate
    for (genvar u = 0; u < UES; u++) begin : g_ue
      // A register of our own rather than $past, which the two simulators
      // sample differently for a wire of a generate block
      logic credit_q;

      always_ff @(posedge clk) credit_q <= in_credit[u];

      eligible_fresh :
      assert property (@(posedge clk) disable iff (!rst_n) eligible_q[u] |-> fresh_q[u]);
      // The key's top bit is the credit seen a cycle earlier
      key_credit :
      assert property (@(posedge clk) disable iff (!rst_n) history |-> key_q[u][KEY_W-1] == !credit_q);
    end
  endgenerate

endmodule

bind ly_sched_view ly_sched_view_chk #(
    .KEY_W(KEY_W)
) u_ly_sched_view_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_credit(in_credit),
    .fresh_q(fresh_q),
    .eligible_q(eligible_q),
    .key_q(key_q)
);
