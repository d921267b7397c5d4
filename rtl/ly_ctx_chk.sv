// Assertions for ly_ctx: one owner per bank, only the owner reaches it, and the CN write queue holds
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
    input logic [CTX_W-1:0] release_ctx,
    input logic [CN_ADDR_W-1:0] engine_cn_rd_addr,
    input logic cn_queue_load,
    input logic cn_queue_drain,
    input logic cn_queued,
    input logic [CTX_W-1:0] cn_queue_ctx,
    input logic [CN_ADDR_W-1:0] cn_queue_addr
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

  // CN write queue
  cn_queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) cn_queue_load && cn_queued |-> cn_queue_drain);
  cn_read_misses_queued_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_cn_rd_en && cn_queued && engine_cn_rd_ctx == cn_queue_ctx |-> engine_cn_rd_addr != cn_queue_addr);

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
    .release_ctx(unload.release_ctx),
    .engine_cn_rd_addr(engine.cn_rd_addr),
    .cn_queue_load(cn_queue_load),
    .cn_queue_drain(cn_queue_drain),
    .cn_queued(cn_queued_q),
    .cn_queue_ctx(cn_queue_ctx_q),
    .cn_queue_addr(cn_queue_addr_q)
);
