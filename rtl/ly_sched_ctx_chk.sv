// Assertions for ly_sched_ctx
module ly_sched_ctx_chk
  import ly_pkg::*;
#(
    parameter int unsigned KEY_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] ctx_state_bits[CONTEXTS],
    input logic [UE_W-1:0] ctx_ue[CONTEXTS],
    input logic ctx_abort[CONTEXTS],
    input logic ctx_evict[CONTEXTS],
    input logic in_credit[UES],
    input logic fresh_q[UES],
    input logic eligible_q[UES],
    input logic [KEY_W-1:0] key_q[UES],
    input logic any_claim_q,
    input logic assign_go,
    input logic [CTX_W-1:0] assign_ctx,
    input logic [UE_W-1:0] assign_ue,
    input logic reserve_go,
    input logic [UE_W-1:0] reserve_ue,
    input logic evict_go,
    input logic [CTX_W-1:0] evict_ctx,
    input logic phase2_valid,
    input logic phase2_ready
);

  localparam logic [1:0] CTX_FREE = 2'd0;
  localparam logic [1:0] CTX_RESERVED = 2'd1;
  localparam logic [1:0] CTX_LOADING = 2'd2;
  localparam logic [1:0] CTX_RESIDENT = 2'd3;

  function automatic int held(input logic [UE_W-1:0] ue, input logic loaded_only);
    int count;
    count = 0;
    for (int k = 0; k < CONTEXTS; k++) begin
      if (ctx_ue[k] == ue && (loaded_only ? (ctx_state_bits[k] == CTX_LOADING || ctx_state_bits[k] == CTX_RESIDENT) : ctx_state_bits[k] != CTX_FREE)) count++;
    end
    return count;
  endfunction

  // Counts taken before the clock edge, since the assertions sample them
  int reserve_holds;
  int assign_holds;
  int evict_holds;

  always_comb begin
    reserve_holds = held(reserve_ue, 1'b0);
    assign_holds  = held(assign_ue, 1'b0);
    evict_holds   = held(ctx_ue[evict_ctx], 1'b1);
  end

  // One decision a cycle, and none while phase 2 still holds the last one
  one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({assign_go, reserve_go, evict_go}));
  assign_after_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) assign_go |-> !phase2_valid);

  // A reservation is only made for a UE without any context, so a UE never has two
  reserve_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_go |-> reserve_holds == 0);

  // Evictions take the resident context of a UE holding several
  evict_multi_holder :
  assert property (@(posedge clk) disable iff (!rst_n) evict_go |-> ctx_state_bits[evict_ctx] == CTX_RESIDENT && !ctx_abort[evict_ctx] && evict_holds > 1);

  // A UE out of credit and without a context takes a free one only while no
  // UE in credit has a code block on its way to a context
  debt_stands_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    assign_go && ctx_state_bits[assign_ctx] == CTX_FREE && !in_credit[assign_ue] && assign_holds == 0 |-> !any_claim_q);

  generate
    for (genvar k = 0; k < CONTEXTS; k++) begin : g_ctx
      stop_only_resident :
      assert property (@(posedge clk) disable iff (!rst_n) ctx_abort[k] || ctx_evict[k] |-> ctx_state_bits[k] == CTX_RESIDENT);
    end
    for (genvar u = 0; u < UES; u++) begin : g_ue
      // A register of our own rather than $past, which the two simulators
      // sample differently for a wire of a generate block
      logic credit_q;

      always_ff @(posedge clk) credit_q <= in_credit[u];

      eligible_fresh :
      assert property (@(posedge clk) disable iff (!rst_n) eligible_q[u] |-> fresh_q[u]);
      // The key's top bit is the credit seen a cycle earlier, except for a reservation
      key_credit :
      assert property (@(posedge clk) disable iff (!rst_n) key_q[u][KEY_W-1] == !credit_q);
    end
  endgenerate

endmodule

bind ly_sched_ctx ly_sched_ctx_chk #(
    .KEY_W(KEY_W)
) u_ly_sched_ctx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_state_bits(ctx_state_bits),
    .ctx_ue(ctx_ue),
    .ctx_abort(ctx_abort),
    .ctx_evict(ctx_evict),
    .in_credit(in_credit),
    .fresh_q(fresh_q),
    .eligible_q(eligible_q),
    .key_q(key_q),
    .any_claim_q(any_claim_q),
    .assign_go(assign_go),
    .assign_ctx(assign_ctx),
    .assign_ue(assign_ue),
    .reserve_go(reserve_go),
    .reserve_ue(reserve_ue),
    .evict_go(evict_go),
    .evict_ctx(evict_ctx),
    .phase2_valid(phase2.valid),
    .phase2_ready(phase2.ready)
);
