// Assertions for ly_sched_share
module ly_sched_share_chk
  import ly_pkg::*;
#(
    parameter int unsigned QUANTUM_SHIFT = 9 + $clog2(FOLD_MAX),
    parameter int unsigned CREDIT_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [WEIGHT_W-1:0] weight[UES],
    input logic [UES-1:0][CREDIT_W-1:0] credit,
    input logic in_credit[UES],
    input logic backlogged_q[UES],
    input logic refill_q,
    input logic layer_valid[ENGINES],
    input logic [GCTX_W-1:0] layer_ctx[ENGINES],
    input logic [LAYER_COST_W-1:0] charge_cost_q[ENGINES],
    input logic hold[CTX_ALL],
    input logic [1:0] ctx_state_bits[CTX_ALL],
    input logic [UE_W-1:0] ctx_ue[CTX_ALL],
    input logic ctx_abort[CTX_ALL],
    input logic ctx_evict[CTX_ALL],
    input logic ctx_expired[CTX_ALL]
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  localparam logic [1:0] CTX_RESIDENT = 2'd3;

  function automatic int quantum_of(input logic [WEIGHT_W-1:0] w);
    return ((w == '0) ? 1 : int'(w)) << QUANTUM_SHIFT;
  endfunction

  // Layer charges of every slice, as the counters see them two cycles after
  // the reports
  logic report_q[ENGINES];
  logic [UE_W-1:0] report_ue_q[ENGINES];
  logic charge_q[ENGINES];
  logic [UE_W-1:0] charge_ue_q[ENGINES];
  logic [LAYER_COST_W-1:0] charge_cost_late_q[ENGINES];

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      report_q[e] <= rst_n && layer_valid[e];
      report_ue_q[e] <= ctx_ue[layer_ctx[e]];
      charge_q[e] <= rst_n && report_q[e];
      charge_ue_q[e] <= report_ue_q[e];
      charge_cost_late_q[e] <= charge_cost_q[e];
    end
  end

  // Refills
  logic any_backlogged;
  logic any_in_credit;

  always_comb begin
    any_backlogged = 1'b0;
    any_in_credit  = 1'b0;
    for (int u = 0; u < UES; u++) begin
      any_backlogged = any_backlogged || backlogged_q[u];
      any_in_credit  = any_in_credit || (backlogged_q[u] && in_credit[u]);
    end
  end

  refill_only_when_spent :
  assert property (@(posedge clk) disable iff (!rst_n) refill_q |-> $past(any_backlogged && !any_in_credit));
  refill_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) any_backlogged && !any_in_credit && !refill_q |=> refill_q);
  refill_spaced :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) refill_q |=> !refill_q);

  // Counters
  generate
    for (genvar u = 0; u < UES; u++) begin : g_ue
      logic charged;
      int charge_sum;
      logic [1:0] dry_refills;
      logic [WEIGHT_W-1:0] weight_u;
      logic [CREDIT_W-1:0] credit_u;
      logic [WEIGHT_W-1:0] weight_last;
      logic [WEIGHT_W-1:0] weight_before;
      logic [CREDIT_W-1:0] credit_last;
      int cost_last;
      logic weight_steady;
      assign weight_u = weight[u];
      assign credit_u = credit[u];

      // Registers of our own rather than $past and $stable, which the two
      // simulators sample differently for a wire of a generate block. The
      // counter follows a weight change two cycles later, through the
      // registered quantum.
      always_comb begin
        charged = 1'b0;
        charge_sum = 0;
        for (int e = 0; e < ENGINES; e++) begin
          if (charge_q[e] && charge_ue_q[e] == UE_W'(u)) begin
            charged = 1'b1;
            charge_sum += int'(charge_cost_late_q[e]);
          end
        end
      end

      always_ff @(posedge clk) begin
        weight_last <= weight_u;
        weight_before <= weight_last;
        credit_last <= credit_u;
        cost_last <= charge_sum;
      end

      assign weight_steady = weight_u == weight_last && weight_last == weight_before;

      // Refills seen while out of credit without a charge
      always_ff @(posedge clk) begin
        if (!rst_n || in_credit[u] || charged) dry_refills <= '0;
        else if (refill_q && dry_refills != '1) dry_refills <= dry_refills + 1'b1;
      end

      credit_in_range :
      assert property (@(posedge clk) disable iff (!rst_n) weight_steady |->
        int'($signed(credit_u)) <= quantum_of(weight_u) && int'($signed(credit_u)) >= -2 * quantum_of(weight_u));
      idle_without_credit :
      assert property (@(posedge clk) disable iff (!rst_n || !settled) !backlogged_q[u] |=> $signed(credit_u) <= 0);
      unchanged_without_cause :
      assert property (@(posedge clk) disable iff (!rst_n || !settled) !refill_q && !charged && backlogged_q[u] && weight_steady |=> credit_u == credit_last);
      // Charges of both slices in one cycle land together
      charge_takes_cost :
      assert property (@(posedge clk) disable iff (!rst_n || !settled)
        charged && !refill_q && backlogged_q[u] && weight_steady
          && int'($signed(credit_u)) - charge_sum >= -2 * quantum_of(weight_u)
        |=> int'($signed(credit_u)) == int'($signed(credit_last)) - cost_last);
      back_in_credit :
      assert property (@(posedge clk) disable iff (!rst_n) dry_refills <= 2'd2);
    end
  endgenerate

  // Holds
  generate
    for (genvar k = 0; k < CTX_ALL; k++) begin : g_ctx
      logic due;
      logic stopping;
      logic due_last;
      logic stopping_last;
      assign due = ctx_state_bits[k] == CTX_RESIDENT && !in_credit[ctx_ue[k]];
      assign stopping = ctx_abort[k] || ctx_evict[k] || ctx_expired[k];

      always_ff @(posedge clk) begin
        due_last <= due;
        stopping_last <= stopping;
      end

      hold_out_of_credit :
      assert property (@(posedge clk) disable iff (!rst_n) hold[k] |-> due_last);
      hold_never_stopping :
      assert property (@(posedge clk) disable iff (!rst_n) hold[k] |-> !stopping_last);
      hold_when_due :
      assert property (@(posedge clk) disable iff (!rst_n || !settled)
        ctx_state_bits[k] == CTX_RESIDENT && !in_credit[ctx_ue[k]] && !ctx_abort[k] && !ctx_evict[k] && !ctx_expired[k] |=> hold[k]);
    end
  endgenerate

endmodule

bind ly_sched_share ly_sched_share_chk #(
    .QUANTUM_SHIFT(QUANTUM_SHIFT),
    .CREDIT_W(CREDIT_W)
) u_ly_sched_share_chk (
    .clk(clk),
    .rst_n(rst_n),
    .weight(weight),
    .credit(credit),
    .in_credit(in_credit),
    .backlogged_q(backlogged_q),
    .refill_q(refill_q),
    .layer_valid(layer_valid),
    .layer_ctx(layer_ctx),
    .charge_cost_q(charge_cost_q),
    .hold(hold),
    .ctx_state_bits(ctx_state_bits),
    .ctx_ue(ctx_ue),
    .ctx_abort(ctx_abort),
    .ctx_evict(ctx_evict),
    .ctx_expired(ctx_expired)
);
