// Assertions for ly_ctx: every bank has exactly one owner and only the owner reaches it
module ly_ctx_chk
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input owner_e owner[CONTEXTS],
    input logic load_we,
    input logic load_done,
    input logic [CTX_W-1:0] load_ctx,
    input logic engine_app_rd_en,
    input logic [CTX_W-1:0] engine_app_rd_ctx,
    input logic engine_app_wr_en,
    input logic [CTX_W-1:0] engine_app_wr_ctx,
    input logic engine_cn_rd_en,
    input logic [CTX_W-1:0] engine_cn_rd_ctx,
    input logic engine_cn_wr_en,
    input logic [CTX_W-1:0] engine_cn_wr_ctx,
    input logic engine_done,
    input logic [CTX_W-1:0] engine_done_ctx,
    input logic unload_rd_en,
    input logic [CTX_W-1:0] unload_rd_ctx,
    input logic release_valid,
    input logic [CTX_W-1:0] release_ctx
);

  loader_owns_written_bank :
  assert property (@(posedge clk) disable iff (!rst_n) load_we |-> owner[load_ctx] == OWN_LOADER);
  loader_owns_done_bank :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> owner[load_ctx] == OWN_LOADER);
  engine_owns_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) engine_app_rd_en |-> owner[engine_app_rd_ctx] == OWN_ENGINE);
  engine_owns_written_bank :
  assert property (@(posedge clk) disable iff (!rst_n) engine_app_wr_en |-> owner[engine_app_wr_ctx] == OWN_ENGINE);
  engine_owns_cn_read :
  assert property (@(posedge clk) disable iff (!rst_n) engine_cn_rd_en |-> owner[engine_cn_rd_ctx] == OWN_ENGINE);
  engine_owns_cn_write :
  assert property (@(posedge clk) disable iff (!rst_n) engine_cn_wr_en |-> owner[engine_cn_wr_ctx] == OWN_ENGINE);
  engine_ends_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n) engine_done |-> owner[engine_done_ctx] == OWN_ENGINE);
  unloader_owns_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) unload_rd_en |-> owner[unload_rd_ctx] == OWN_UNLOADER);
  unloader_releases_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> owner[release_ctx] == OWN_UNLOADER);

  logic owner_legal;
  always_comb begin
    owner_legal = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (owner[c] != OWN_LOADER && owner[c] != OWN_ENGINE && owner[c] != OWN_UNLOADER) owner_legal = 1'b0;
    end
  end
  one_owner_each :
  assert property (@(posedge clk) disable iff (!rst_n) owner_legal);

endmodule

bind ly_ctx ly_ctx_chk u_ly_ctx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .owner(owner),
    .load_we(load.we),
    .load_done(load.done),
    .load_ctx(load_bank),
    .engine_app_rd_en(engine.app_rd_en),
    .engine_app_rd_ctx(engine.app_rd_ctx),
    .engine_app_wr_en(engine.app_wr_en),
    .engine_app_wr_ctx(engine.app_wr_ctx),
    .engine_cn_rd_en(engine.cn_rd_en),
    .engine_cn_rd_ctx(engine.cn_rd_ctx),
    .engine_cn_wr_en(engine.cn_wr_en),
    .engine_cn_wr_ctx(engine.cn_wr_ctx),
    .engine_done(engine.done),
    .engine_done_ctx(engine.done_ctx),
    .unload_rd_en(unload.rd_en),
    .unload_rd_ctx(unload.rd_ctx),
    .release_valid(unload.release_valid),
    .release_ctx(unload.release_ctx)
);
