// Scheduler view per UE, registered one cycle behind the state of the staging
// buffers, contexts and reload pool: what each UE holds, whether it waits,
// its dispatch key, and the UE holding the most contexts over every slice.
// A UE waits only when it has a block that could take a context and none is
// free to it, or has no buffer while every buffer is stuck. Every decision
// taken from this view checks the current state of what it touches, so the
// lag costs a cycle at most.
module ly_sched_view
  import ly_pkg::*;
#(
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned KEY_W = COUNT_W + 1,
    parameter int unsigned RELOADS = CTX_ALL,
    parameter int unsigned EVICT_AGE = 400
) (
    input logic clk,
    input logic rst_n,

    input logic head_ready[UES],
    input logic has_job[UES],
    input logic in_credit[UES],
    input logic owed_q,

    input logic [2:0] buf_state_bits[STAGE_BUFFERS],
    input logic [UE_W-1:0] buf_ue[STAGE_BUFFERS],
    input logic buf_expired[STAGE_BUFFERS],
    input logic [1:0] ctx_state_bits[CTX_ALL],
    input logic [UE_W-1:0] ctx_ue[CTX_ALL],
    input logic ctx_pinned[CTX_ALL],
    input logic pool_valid[RELOADS],
    input logic [UE_W-1:0] pool_ue[RELOADS],
    input logic pool_expired[RELOADS],
    input logic pool_refill[RELOADS],

    output logic [KEY_W-1:0] key_q[UES],
    output logic eligible_q[UES],
    output logic waiting_q[UES],
    output logic pending_q[UES],
    output logic reservable_q[UES],
    output logic claim_q[UES],
    output logic fresh_q[UES],
    output logic work_q[UES],
    output logic starved_q[UES],
    output logic backlogged_q[UES],
    output logic any_unplaced_q,
    output logic any_unserved_q,
    output logic any_claim_q,
    output logic any_starved_q,
    output logic any_old_wait_q,
    output logic [UE_W-1:0] victim_ue_q,
    output logic [COUNT_W-1:0] victim_count_q,
    output logic wait_aged
);

  localparam logic [2:0] BUF_FREE = 3'd0;
  localparam logic [2:0] BUF_STAGED = 3'd3;
  localparam logic [2:0] BUF_PHASE2 = 3'd4;
  localparam logic [1:0] CTX_FREE = 2'd0;
  localparam logic [1:0] CTX_RESERVED = 2'd1;
  localparam logic [1:0] CTX_LOADING = 2'd2;
  localparam logic [1:0] CTX_RESIDENT = 2'd3;
  localparam int unsigned AGE_W = $clog2(EVICT_AGE + 1);

  // With two slices a context is nearly always free, and a reservation lets
  // a UE out of credit be dispatched past the UEs in credit each time their
  // own staging buffers are busy. There we reserve for a UE out of credit
  // with only a code block ready just while no UE in credit has one ready.
  localparam bit DEBT_RESERVE_STRICT = ENGINES > 1;

  // Wait ages in ticks of 128 cycles. A stuck buffer is only moved while no
  // wait has seen two ticks, so every wait is younger than 256 cycles and the
  // eviction of the extra context, at most EVICT_AGE later, still falls in
  // the window of every wait.
  localparam int unsigned TICK_W = 7;
  localparam logic [1:0] YOUNG_TICKS = 2'd2;

  logic any_waiting_q;
  logic any_credit_fresh_q;
  logic any_credit_waiting_q;
  logic [TICK_W-1:0] tick_count;
  logic [1:0] wait_ticks[UES];

  // Every staging buffer holds a staged block of a UE that holds a context
  logic all_stuck;
  logic any_free;

  always_comb begin
    any_free = 1'b0;
    for (int k = 0; k < CTX_ALL; k++) if (ctx_state_bits[k] == CTX_FREE) any_free = 1'b1;
    all_stuck = 1'b1;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      logic held;
      held = 1'b0;
      for (int k = 0; k < CTX_ALL; k++) if (ctx_state_bits[k] != CTX_FREE && ctx_ue[k] == buf_ue[b]) held = 1'b1;
      if (buf_state_bits[b] != BUF_STAGED || buf_expired[b] || !held) all_stuck = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) begin
        key_q[u] <= '0;
        eligible_q[u] <= 1'b0;
        waiting_q[u] <= 1'b0;
        pending_q[u] <= 1'b0;
        reservable_q[u] <= 1'b0;
        claim_q[u] <= 1'b0;
        fresh_q[u] <= 1'b0;
        work_q[u] <= 1'b0;
        starved_q[u] <= 1'b0;
        backlogged_q[u] <= 1'b0;
        wait_ticks[u] <= '0;
      end
      tick_count <= '0;
      any_waiting_q <= 1'b0;
      any_unplaced_q <= 1'b0;
      any_unserved_q <= 1'b0;
      any_claim_q <= 1'b0;
      any_credit_fresh_q <= 1'b0;
      any_credit_waiting_q <= 1'b0;
      any_starved_q <= 1'b0;
      any_old_wait_q <= 1'b0;
    end else begin
      logic any_waiting;
      logic any_unplaced;
      logic any_unserved;
      logic any_claim;
      logic any_credit_fresh;
      logic any_credit_waiting;
      logic any_starved;
      logic any_old_wait;
      any_waiting = 1'b0;
      any_unplaced = 1'b0;
      any_unserved = 1'b0;
      any_claim = 1'b0;
      any_credit_fresh = 1'b0;
      any_credit_waiting = 1'b0;
      any_starved = 1'b0;
      any_old_wait = 1'b0;
      tick_count <= tick_count + 1'b1;
      for (int u = 0; u < UES; u++) begin
        logic [COUNT_W-1:0] holds;
        logic [COUNT_W-1:0] loaded_holds;
        logic [COUNT_W-1:0] buffers;
        logic phase2_only;
        logic reserved;
        logic reload;
        logic refill;
        logic pooled;
        logic staged_here;
        logic fresh;
        logic free_here;
        logic unplaced;
        logic waiting;
        logic loading;
        logic starved;
        holds = '0;
        loaded_holds = '0;
        buffers = '0;
        phase2_only = 1'b1;
        reserved = 1'b0;
        reload = 1'b0;
        refill = 1'b0;
        pooled = 1'b0;
        staged_here = 1'b0;
        for (int k = 0; k < CTX_ALL; k++) begin
          if (ctx_state_bits[k] != CTX_FREE && ctx_ue[k] == UE_W'(u)) holds = holds + 1'b1;
          if ((ctx_state_bits[k] == CTX_LOADING || ctx_state_bits[k] == CTX_RESIDENT) && ctx_ue[k] == UE_W'(u)) loaded_holds = loaded_holds + 1'b1;
          if (ctx_state_bits[k] == CTX_RESERVED && ctx_ue[k] == UE_W'(u)) reserved = 1'b1;
        end
        for (int b = 0; b < STAGE_BUFFERS; b++) begin
          if (buf_state_bits[b] != BUF_FREE && buf_ue[b] == UE_W'(u)) begin
            buffers = buffers + 1'b1;
            if (buf_state_bits[b] != BUF_PHASE2) phase2_only = 1'b0;
            if (buf_state_bits[b] == BUF_STAGED && !buf_expired[b]) staged_here = 1'b1;
          end
        end
        for (int r = 0; r < RELOADS; r++) begin
          if (pool_valid[r] && pool_ue[r] == UE_W'(u)) begin
            pooled = 1'b1;
            if (!pool_expired[r] && pool_refill[r]) refill = 1'b1;
            else if (!pool_expired[r]) reload = 1'b1;
          end
        end
        // A refill needs a staging buffer like the next code block
        fresh = (head_ready[u] || refill) && !reload;
        loading = reload || (buffers != '0 && !phase2_only);
        starved = fresh && (buffers == '0) && (loaded_holds == '0);

        // A block in its first load phase can't use a context yet, so its UE
        // does not wait, but it still keeps holders from taking a second one.
        // A reservation is not a context, so a UE without a buffer still waits.
        free_here = reserved || (any_free && (in_credit[u] || !any_claim_q));
        unplaced = (fresh || reload || staged_here) && (loaded_holds == '0);
        waiting = (loaded_holds == '0) && (((reload || staged_here) && !free_here) || (starved && all_stuck));
        key_q[u] <= {!in_credit[u], reserved ? (KEY_W - 1)'(0) : (KEY_W - 1)'(COUNT_W'(1) + holds + buffers)};
        if (owed_q) eligible_q[u] <= starved;
        else eligible_q[u] <= fresh && (buffers == '0 || (buffers == COUNT_W'(1) && phase2_only)) && (in_credit[u] || reserved || !any_credit_fresh_q);
        waiting_q[u] <= waiting;
        pending_q[u] <= (fresh || loading) && (holds == '0);
        reservable_q[u] <= (fresh || loading) && (holds == '0) && (in_credit[u] || loading || (!any_credit_fresh_q && !any_credit_waiting_q) ||
            (!DEBT_RESERVE_STRICT && (!any_credit_fresh_q || !any_credit_waiting_q)));
        claim_q[u] <= loading && (holds == '0) && in_credit[u];
        fresh_q[u] <= fresh;
        work_q[u] <= fresh || loading;
        starved_q[u] <= starved;
        backlogged_q[u] <= has_job[u] || (loaded_holds != '0) || (buffers != '0) || pooled;
        any_waiting = any_waiting || waiting;
        any_unplaced = any_unplaced || unplaced;
        any_unserved = any_unserved || (waiting && !reserved);
        any_claim = any_claim || (loading && (holds == '0) && in_credit[u]);
        any_credit_fresh = any_credit_fresh || (fresh && in_credit[u]);
        any_credit_waiting = any_credit_waiting || (waiting && in_credit[u]);
        any_starved = any_starved || starved;
        any_old_wait = any_old_wait || (waiting && wait_ticks[u] >= YOUNG_TICKS);
        if (!waiting_q[u]) wait_ticks[u] <= '0;
        else if (tick_count == '1 && wait_ticks[u] != '1) wait_ticks[u] <= wait_ticks[u] + 1'b1;
      end
      any_waiting_q <= any_waiting;
      any_unplaced_q <= any_unplaced;
      any_unserved_q <= any_unserved;
      any_claim_q <= any_claim;
      any_credit_fresh_q <= any_credit_fresh;
      any_credit_waiting_q <= any_credit_waiting;
      any_starved_q <= any_starved;
      any_old_wait_q <= any_old_wait;
    end
  end

  // UE holding the most contexts on all slices, of those with one that is not
  // pinned. Only owners of contexts can hold any, so we count per context
  // rather than search the UEs, and then take the largest count in a tree in
  // which the lower context wins a tie. A compare chain through the contexts
  // was too slow with two slices. A pinned context still counts towards its
  // UE's holding, because evicting the other one leaves the UE with it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_ue_q <= '0;
      victim_count_q <= '0;
    end else begin
      logic [UE_W-1:0] best_ue[CTX_ALL];
      logic [COUNT_W-1:0] best_count[CTX_ALL];
      for (int k = 0; k < CTX_ALL; k++) begin
        best_count[k] = '0;
        best_ue[k] = '0;
        if ((ctx_state_bits[k] == CTX_LOADING || ctx_state_bits[k] == CTX_RESIDENT) && !ctx_pinned[k]) begin
          best_ue[k] = ctx_ue[k];
          for (int j = 0; j < CTX_ALL; j++) begin
            if ((ctx_state_bits[j] == CTX_LOADING || ctx_state_bits[j] == CTX_RESIDENT) && ctx_ue[j] == ctx_ue[k]) best_count[k] = best_count[k] + 1'b1;
          end
        end
      end
      for (int step = 1; step < CTX_ALL; step = step * 2) begin
        for (int k = 0; k + step < CTX_ALL; k = k + 2 * step) begin
          if (best_count[k+step] > best_count[k]) begin
            best_count[k] = best_count[k+step];
            best_ue[k] = best_ue[k+step];
          end
        end
      end
      victim_ue_q <= best_ue[0];
      victim_count_q <= best_count[0];
    end
  end

  // Age of the current wait while some UE holds several contexts
  logic [AGE_W-1:0] wait_age;

  always_ff @(posedge clk) begin
    if (!rst_n) wait_age <= '0;
    else if (!any_waiting_q || victim_count_q <= COUNT_W'(1)) wait_age <= '0;
    else if (wait_age != AGE_W'(EVICT_AGE)) wait_age <= wait_age + 1'b1;
  end

  assign wait_aged = wait_age == AGE_W'(EVICT_AGE);

endmodule
