// Context control inside one engine slice, with contexts indexed locally
// (bank 0 to CONTEXTS-1). The slice maps it to and from the global control.
interface ly_slice_ctl_if;
  import ly_pkg::*;

  // Stop at the next layer boundary; evicted blocks are released without a result
  logic abort[CONTEXTS];
  logic evict[CONTEXTS];

  // One pulse per context as it becomes free again
  logic release_valid;
  logic [CTX_W-1:0] release_ctx;
  logic release_evicted;
  logic resident[CONTEXTS];

  // Engine share. A held context gives its layer turn to any ready context that
  // is not held, unless that context would only wait for its own write-back.
  // The engine reports each layer it starts with its cost in circulants, the
  // row's edges times the passes.
  logic hold[CONTEXTS];
  logic layer_valid;
  logic [CTX_W-1:0] layer_ctx;
  logic [LAYER_COST_W-1:0] layer_cost;

  modport slice(
      output abort,
      output evict,
      output hold,
      input release_valid,
      input release_ctx,
      input release_evicted,
      input resident,
      input layer_valid,
      input layer_ctx,
      input layer_cost
  );
  modport engine(input hold, output layer_valid, output layer_ctx, output layer_cost);
  modport core(input abort, input evict, output release_valid, output release_ctx, output release_evicted, output resident);
endinterface
