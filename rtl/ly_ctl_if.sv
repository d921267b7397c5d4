// Context and load control between the scheduler, the load path and the engine
// slices. Contexts carry their global index, slice * CONTEXTS + bank; each
// slice drives its own entries of the per-slice arrays.
interface ly_ctl_if;
  import ly_pkg::*;

  // Stop at the next layer boundary; evicted blocks are released without a result
  logic abort[CTX_ALL];
  logic evict[CTX_ALL];

  // Deadline stop of the code block that owns a staging buffer, in phase 1 or 2
  logic abort_stage[STAGE_BUFFERS];

  // One pulse per context as it becomes free again, at most one per slice a cycle
  logic release_valid[ENGINES];
  logic [GCTX_W-1:0] release_ctx[ENGINES];
  logic release_evicted[ENGINES];
  logic resident[CTX_ALL];

  // Engine share. A held context gives its layer turn to any ready context of
  // its own slice that is not held, unless that context would only wait for its
  // own write-back. Each slice reports each layer it starts with its cost in
  // circulants, the row's edges times the passes; both slices may report in one
  // cycle.
  logic hold[CTX_ALL];
  logic layer_valid[ENGINES];
  logic [GCTX_W-1:0] layer_ctx[ENGINES];
  logic [LAYER_COST_W-1:0] layer_cost[ENGINES];

  modport sched(
      output abort,
      output evict,
      output abort_stage,
      output hold,
      input release_valid,
      input release_ctx,
      input release_evicted,
      input resident,
      input layer_valid,
      input layer_ctx,
      input layer_cost
  );
  modport slice(
      input abort,
      input evict,
      input hold,
      output release_valid,
      output release_ctx,
      output release_evicted,
      output resident,
      output layer_valid,
      output layer_ctx,
      output layer_cost
  );
  modport load(input abort_stage);
endinterface
