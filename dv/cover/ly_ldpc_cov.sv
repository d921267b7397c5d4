// Test-plan cover points of the decoding engine
module ly_ldpc_cov
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic [CTX_W-1:0] pick,
    input logic layer_valid,
    input logic [CTX_W-1:0] layer_ctx,
    input logic early
);

  // The layer that completes a context's run is checked while the engine picks
  // another context, and the early-termination flag follows a cycle later.
  ctx_switch_at_zero_syndrome :
  cover property (@(posedge clk) disable iff (!rst_n) (layer_valid && decide && pick != layer_ctx) ##1 early);

endmodule

bind ly_ldpc ly_ldpc_cov u_ly_ldpc_cov (
    .clk(clk),
    .rst_n(rst_n),
    .decide(decide),
    .pick(pick),
    .layer_valid(synd.layer_valid),
    .layer_ctx(synd.layer_ctx),
    .early(synd.early)
);
