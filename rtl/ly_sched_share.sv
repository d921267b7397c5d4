// Scheduler engine share: deficit round-robin over engine cycles. Every UE
// has a signed credit counter that the layer reports of every slice charge
// with the layer's circulants, and when no backlogged UE has credit left every
// counter gains the UE's weight times the quantum. The contexts of UEs out of
// credit are held, so each slice gives them only the turns that no other
// context of that slice can use.
module ly_sched_share
  import ly_pkg::*;
#(
    // Quantum per unit of weight of 512 circulants times the widest fold,
    // about 32 of the densest layers at the largest lifting size
    parameter int unsigned QUANTUM_SHIFT = 9 + $clog2(FOLD_MAX)
) (
    input logic clk,
    input logic rst_n,
    input logic [WEIGHT_W-1:0] weight[UES],
    input logic layer_valid[ENGINES],
    input logic [GCTX_W-1:0] layer_ctx[ENGINES],
    input logic [LAYER_COST_W-1:0] layer_cost[ENGINES],
    input logic [1:0] ctx_state_bits[CTX_ALL],
    input logic [UE_W-1:0] ctx_ue[CTX_ALL],
    input logic ctx_abort[CTX_ALL],
    input logic ctx_evict[CTX_ALL],
    input logic ctx_expired[CTX_ALL],
    input logic backlogged_q[UES],
    output logic in_credit[UES],
    output logic hold[CTX_ALL]
);

  localparam int unsigned CREDIT_W = WEIGHT_W + QUANTUM_SHIFT + 3;
  localparam logic [1:0] CTX_RESIDENT = 2'd3;

  // Packed, so that every tool keeps the counters as plain registers
  logic [UES-1:0][CREDIT_W-1:0] credit;
  logic [LAYER_COST_W-1:0] charge_cost_q[ENGINES];
  logic charge_hit[ENGINES][UES];
  logic [CREDIT_W-1:0] quantum_q[UES];
  logic [CREDIT_W-1:0] step_q[UES];
  logic refill_q;

  always_comb begin
    for (int u = 0; u < UES; u++) in_credit[u] = !credit[u][CREDIT_W-1];
  end

  // Charge of a layer to the UE that holds its context, one a slice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENGINES; e++) charge_cost_q[e] <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) charge_cost_q[e] <= layer_cost[e];
    end
  end

  // Owner compare and quantum, registered beside the cost
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENGINES; e++) for (int u = 0; u < UES; u++) charge_hit[e][u] <= 1'b0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        for (int u = 0; u < UES; u++) charge_hit[e][u] <= layer_valid[e] && ctx_ue[layer_ctx[e]] == UE_W'(u);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < UES; u++) begin
      quantum_q[u] <= CREDIT_W'((weight[u] == '0) ? WEIGHT_W'(1) : weight[u]) << QUANTUM_SHIFT;
    end
  end

  // Refill once no backlogged UE is in credit. The refill takes a cycle to
  // show in the counters, so two never come back to back.
  logic refill_next;

  always_comb begin
    logic any_backlogged;
    logic any_in_credit;
    any_backlogged = 1'b0;
    any_in_credit  = 1'b0;
    for (int u = 0; u < UES; u++) begin
      any_backlogged = any_backlogged || backlogged_q[u];
      any_in_credit  = any_in_credit || (backlogged_q[u] && in_credit[u]);
    end
    refill_next = any_backlogged && !any_in_credit && !refill_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) refill_q <= 1'b0;
    else refill_q <= refill_next;
  end

  // The refill and the charges of both slices go into one registered step per
  // UE, so the counter update below is a single add and its clamp. This puts
  // a charge into the counter two cycles after its layer report.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) step_q[u] <= '0;
    end else begin
      for (int u = 0; u < UES; u++) begin
        logic [CREDIT_W-1:0] step;
        step = refill_next ? quantum_q[u] : '0;
        for (int e = 0; e < ENGINES; e++) if (charge_hit[e][u]) step = step - CREDIT_W'(charge_cost_q[e]);
        step_q[u] <= step;
      end
    end
  end

  // Counters, between minus two quanta and one quantum, and never above zero
  // while the UE has nothing in the block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit <= '0;
    end else begin
      for (int u = 0; u < UES; u++) begin
        logic signed [CREDIT_W-1:0] quantum;
        logic signed [CREDIT_W-1:0] lowest;
        logic signed [CREDIT_W-1:0] next;
        quantum = $signed(quantum_q[u]);
        lowest = -(quantum <<< 1);
        next = $signed(credit[u]) + $signed(step_q[u]);
        if (next > quantum) next = quantum;
        else if (next < lowest) next = lowest;
        if (!backlogged_q[u] && next > $signed(CREDIT_W'(0))) next = '0;
        credit[u] <= next;
      end
    end
  end

  // Hold of the resident contexts of UEs out of credit, except while they stop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < CTX_ALL; k++) hold[k] <= 1'b0;
    end else begin
      for (int k = 0; k < CTX_ALL; k++) begin
        hold[k] <= (ctx_state_bits[k] == CTX_RESIDENT) && !in_credit[ctx_ue[k]] && !ctx_abort[k] && !ctx_evict[k] && !ctx_expired[k];
      end
    end
  end

endmodule
