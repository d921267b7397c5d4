// Assertions for ly_sched_ctx
module ly_sched_ctx_chk
  import ly_pkg::*;
#(
    parameter int unsigned CANDIDATES = CTX_ALL + STAGE_BUFFERS
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] ctx_state_bits[CTX_ALL],
    input logic [UE_W-1:0] ctx_ue[CTX_ALL],
    input logic ctx_abort[CTX_ALL],
    input logic ctx_evict[CTX_ALL],
    input logic in_credit[UES],
    input logic any_claim_q,
    input logic [CANDIDATES-1:0] cand_win,
    input logic any_free_ctx,
    input logic [GCTX_W-1:0] free_ctx,
    input logic [SLICE_W-1:0] last_slice,
    input logic start_pick,
    input logic [GCTX_W-1:0] start_ctx,
    input logic [UE_W-1:0] start_ue,
    input logic start_wait,
    input logic reserve_pick,
    input logic reserve_wait,
    input logic evict_pick,
    input logic evict_wait,
    input logic assign_go,
    input logic assign_from_pool,
    input cb_t assign_rec,
    input logic [GCTX_W-1:0] assign_ctx,
    input logic [UE_W-1:0] assign_ue,
    input logic reserve_go,
    input logic [UE_W-1:0] reserve_ue,
    input logic evict_go,
    input logic [GCTX_W-1:0] evict_ctx,
    input logic evict_pinned,
    input logic assign_report_open,
    input logic phase2_valid,
    input logic phase2_ready
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  localparam logic [1:0] CTX_FREE = 2'd0;
  localparam logic [1:0] CTX_LOADING = 2'd2;
  localparam logic [1:0] CTX_RESIDENT = 2'd3;

  function automatic int held(input logic [UE_W-1:0] ue, input logic loaded_only);
    int count;
    count = 0;
    for (int k = 0; k < CTX_ALL; k++) begin
      if (ctx_ue[k] == ue && (loaded_only ? (ctx_state_bits[k] == CTX_LOADING || ctx_state_bits[k] == CTX_RESIDENT) : ctx_state_bits[k] != CTX_FREE)) count++;
    end
    return count;
  endfunction

  function automatic int used_on(input int slice);
    int count;
    count = 0;
    for (int b = 0; b < CONTEXTS; b++) if (ctx_state_bits[slice*CONTEXTS+b] != CTX_FREE) count++;
    return count;
  endfunction

  // Counts taken before the clock edge, since the assertions sample them
  int reserve_holds;
  int start_holds;
  int evict_holds;
  int free_used;
  int other_used;

  always_comb begin
    reserve_holds = held(reserve_ue, 1'b0);
    start_holds = held(start_ue, 1'b0);
    evict_holds = held(ctx_ue[evict_ctx], 1'b1);
    free_used = used_on(int'(free_ctx >> CTX_W));
    other_used = (ENGINES > 1) ? used_on(1 - int'(free_ctx >> CTX_W)) : free_used;
  end

  // One decision a cycle, one winner among the candidates, and none while
  // phase 2 still holds the last one. A start or reservation picked in one
  // cycle waits alone for its commit in the next.
  one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({start_pick, reserve_pick, evict_pick, start_wait, reserve_wait, evict_wait}));
  commit_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n) (assign_go |-> start_wait) and (reserve_go |-> reserve_wait) and (evict_go |-> evict_wait));
  pick_waits_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) start_pick || reserve_pick || evict_pick |=> !start_pick && !reserve_pick && !evict_pick);
  one_winner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cand_win));
  assign_after_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) assign_go |-> !phase2_valid);

  // An evicted block of new data whose soft buffer can't give its values (the 4-bit copy, or a failed
  // write) comes back through a staging buffer, and no block leaves the pool before its report
  refill_not_from_pool :
  assert property (@(posedge clk) disable iff (!rst_n) assign_go && assign_from_pool |->
      !((assign_rec.sb_format == SB_FORMAT_4 || assign_rec.sb_lost) && !assign_rec.combined));
  pool_start_after_report :
  assert property (@(posedge clk) disable iff (!rst_n) assign_go && assign_from_pool |-> !assign_report_open);

  // A combined block with a failed or unreported write is never evicted
  evict_not_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) evict_go |-> !evict_pinned);

  // A free context is taken on the slice with fewer contexts in use, and on
  // a tie on the slice not picked last
  free_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) any_free_ctx |-> ctx_state_bits[free_ctx] == CTX_FREE);
  free_on_emptier_slice :
  assert property (@(posedge clk) disable iff (!rst_n) any_free_ctx |-> free_used <= other_used);
  free_alternates_on_tie :
  assert property (@(posedge clk) disable iff (!rst_n)
    any_free_ctx && ENGINES > 1 && free_used == other_used |-> int'(free_ctx >> CTX_W) != int'(last_slice));

  // A reservation is only made for a UE without any context, so a UE never has two
  reserve_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_go |-> reserve_holds == 0);

  // Evictions take the resident context of a UE holding several on all slices
  evict_multi_holder :
  assert property (@(posedge clk) disable iff (!rst_n) evict_go |-> ctx_state_bits[evict_ctx] == CTX_RESIDENT && !ctx_abort[evict_ctx] && evict_holds > 1);

  // A UE out of credit and without a context picks a free one only while no
  // UE in credit has a code block on its way to a context
  debt_stands_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_pick && ctx_state_bits[start_ctx] == CTX_FREE && !in_credit[start_ue] && start_holds == 0 |-> !any_claim_q);

  generate
    for (genvar k = 0; k < CTX_ALL; k++) begin : g_ctx
      stop_only_resident :
      assert property (@(posedge clk) disable iff (!rst_n) ctx_abort[k] || ctx_evict[k] |-> ctx_state_bits[k] == CTX_RESIDENT);
    end
  endgenerate

endmodule

bind ly_sched_ctx ly_sched_ctx_chk #(
    .CANDIDATES(CANDIDATES)
) u_ly_sched_ctx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_state_bits(ctx_state_bits),
    .ctx_ue(ctx_ue),
    .ctx_abort(ctx_abort),
    .ctx_evict(ctx_evict),
    .in_credit(in_credit),
    .any_claim_q(any_claim_q),
    .cand_win(cand_win),
    .any_free_ctx(any_free_ctx),
    .free_ctx(free_ctx),
    .last_slice(last_slice),
    .start_pick(start_pick),
    .start_ctx(start_ctx),
    .start_ue(start_ue),
    .start_wait(start_wait_q),
    .reserve_pick(reserve_pick),
    .reserve_wait(reserve_wait_q),
    .evict_pick(evict_pick),
    .evict_wait(evict_wait_q),
    .assign_go(assign_go),
    .assign_from_pool(assign_from_pool),
    .assign_rec(assign_rec),
    .assign_ctx(assign_ctx),
    .assign_ue(assign_ue),
    .reserve_go(reserve_go),
    .reserve_ue(reserve_ue),
    .evict_go(evict_go),
    .evict_ctx(evict_ctx),
    .evict_pinned(ctx_pinned[evict_ctx]),
    .assign_report_open(pool_report_open[assign_pool]),
    .phase2_valid(phase2.valid),
    .phase2_ready(phase2.ready)
);
