// Assertions for ly_term: the engine's layer flags against the pass vectors, and end slots
module ly_term_chk
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pass_valid,
    input logic [CTX_W-1:0] pass_ctx,
    input logic pass_first,
    input logic pass_last,
    input logic pass_readonly,
    input logic [LANES-1:0] pass_unsat,
    input logic layer_valid,
    input logic [CTX_W-1:0] layer_ctx,
    input logic layer_satisfied,
    input logic end_now,
    input logic [CTX_W-1:0] end_ctx,
    input logic [CONTEXTS-1:0] end_waiting
);

  // Layers in read order, written back in the same order
  int unsigned read_ctx[$];
  bit read_satisfied[$];
  bit layer_any;
  bit layer_missing;
  bit layer_wrong;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ctx.delete();
      read_satisfied.delete();
      layer_any <= 1'b0;
    end else begin
      if (layer_valid && read_ctx.size() != 0) begin
        void'(read_ctx.pop_front());
        void'(read_satisfied.pop_front());
      end
      if (pass_valid && !pass_readonly) begin
        bit any;
        any = (pass_first ? 1'b0 : layer_any) || pass_unsat != '0;
        layer_any <= any;
        if (pass_last) begin
          read_ctx.push_back(int'(pass_ctx));
          read_satisfied.push_back(!any);
        end
      end
    end
  end

  always_comb begin
    layer_missing = layer_valid && read_ctx.size() == 0;
    layer_wrong   = layer_valid && read_ctx.size() != 0 && (read_ctx[0] != int'(layer_ctx) || read_satisfied[0] != layer_satisfied);
  end

  read_result_before_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) !layer_missing);
  layer_flags_match_read :
  assert property (@(posedge clk) disable iff (!rst_n) !layer_wrong);
  one_end_per_context :
  assert property (@(posedge clk) disable iff (!rst_n) end_now |-> !end_waiting[end_ctx]);

endmodule

bind ly_term ly_term_chk u_ly_term_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pass_valid(synd.pass_valid),
    .pass_ctx(synd.pass_ctx),
    .pass_first(synd.pass_first),
    .pass_last(synd.pass_last),
    .pass_readonly(synd.pass_readonly),
    .pass_unsat(synd.pass_unsat),
    .layer_valid(synd.layer_valid),
    .layer_ctx(synd.layer_ctx),
    .layer_satisfied(synd.layer_satisfied),
    .end_now(end_now),
    .end_ctx(end_ctx),
    .end_waiting(end_waiting)
);
