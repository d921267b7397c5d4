// Assertions for ly_sched_view
module ly_sched_view_chk
  import ly_pkg::*;
#(
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned KEY_W   = 4
) (
    input logic clk,
    input logic rst_n,
    input logic in_credit[UES],
    input logic fresh_q[UES],
    input logic eligible_q[UES],
    input logic [KEY_W-1:0] key_q[UES],
    input logic [1:0] ctx_state_bits[CTX_ALL],
    input logic [UE_W-1:0] ctx_ue[CTX_ALL],
    input logic ctx_pinned[CTX_ALL],
    input logic [UE_W-1:0] victim_ue_q,
    input logic [COUNT_W-1:0] victim_count_q
);

  localparam logic [1:0] CTX_LOADING = 2'd2;
  localparam logic [1:0] CTX_RESIDENT = 2'd3;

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

  // Victim model from the contexts a cycle earlier. Only a UE with a loaded
  // context that is not pinned may be the victim, and its count is every
  // loaded context it holds.
  int held_q[UES];
  logic movable_q[UES];
  int most_q;

  always_ff @(posedge clk) begin
    int most;
    most = 0;
    for (int u = 0; u < UES; u++) begin
      int   held;
      logic movable;
      held = 0;
      movable = 1'b0;
      for (int k = 0; k < CTX_ALL; k++) begin
        if ((ctx_state_bits[k] == CTX_LOADING || ctx_state_bits[k] == CTX_RESIDENT) && ctx_ue[k] == UE_W'(u)) begin
          held++;
          if (!ctx_pinned[k]) movable = 1'b1;
        end
      end
      held_q[u] <= held;
      movable_q[u] <= movable;
      if (movable && held > most) most = held;
    end
    most_q <= most;
  end

  victim_most :
  assert property (@(posedge clk) disable iff (!rst_n) history |-> int'(victim_count_q) == most_q);
  victim_movable :
  assert property (@(posedge clk) disable iff (!rst_n) history && victim_count_q != '0 |-> movable_q[victim_ue_q] && held_q[victim_ue_q] == int'(victim_count_q));

endmodule

bind ly_sched_view ly_sched_view_chk #(
    .COUNT_W(COUNT_W),
    .KEY_W  (KEY_W)
) u_ly_sched_view_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_credit(in_credit),
    .fresh_q(fresh_q),
    .eligible_q(eligible_q),
    .key_q(key_q),
    .ctx_state_bits(ctx_state_bits),
    .ctx_ue(ctx_ue),
    .ctx_pinned(ctx_pinned),
    .victim_ue_q(victim_ue_q),
    .victim_count_q(victim_count_q)
);
