// Syndrome, write-back and end-of-decoding events between the engine and the terminator
interface ly_core_synd_if;
  import ly_pkg::*;
  import ly_ldpc_pkg::*;

  // One layer pass at read time
  logic pass_valid;
  logic [CTX_W-1:0] pass_ctx;
  logic pass_first;
  logic pass_last;
  logic pass_readonly;
  logic pass_iter_first;
  logic pass_iter_last;
  logic [LANES-1:0] pass_unsat;

  // One layer after its write-back
  logic layer_valid;
  logic [CTX_W-1:0] layer_ctx;
  logic layer_changed;
  logic layer_satisfied;

  // Early-termination run per context, and the termination itself
  logic [ROW_W-1:0] run[CONTEXTS];
  logic early;
  logic [CTX_W-1:0] early_ctx;

  // End of decoding
  logic end_valid;
  logic [CTX_W-1:0] end_ctx;
  end_e end_reason;
  logic [ITER_W-1:0] end_iterations;

  modport engine(
      output pass_valid,
      output pass_ctx,
      output pass_first,
      output pass_last,
      output pass_readonly,
      output pass_iter_first,
      output pass_iter_last,
      output pass_unsat,
      output layer_valid,
      output layer_ctx,
      output layer_changed,
      output layer_satisfied,
      input run,
      input early,
      input early_ctx,
      output end_valid,
      output end_ctx,
      output end_reason,
      output end_iterations
  );
  modport term(
      input pass_valid,
      input pass_ctx,
      input pass_first,
      input pass_last,
      input pass_readonly,
      input pass_iter_first,
      input pass_iter_last,
      input pass_unsat,
      input layer_valid,
      input layer_ctx,
      input layer_changed,
      input layer_satisfied,
      output run,
      output early,
      output early_ctx,
      input end_valid,
      input end_ctx,
      input end_reason,
      input end_iterations
  );
endinterface
