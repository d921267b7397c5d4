// Assertions for ly_slice: loader traffic reaches only banks that the loader owns
module ly_slice_chk
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
#(
    parameter int unsigned SLICE = 0
) (
    input logic clk,
    input logic rst_n,
    input owner_e owner[CONTEXTS],
    input logic load_we,
    input logic load_done,
    input logic [GCTX_W-1:0] load_ctx,
    input logic [APP_ADDR_W-1:0] load_addr,
    input logic [LANES-1:0][APP_W-1:0] load_data,
    input logic bank_we,
    input logic bank_done,
    input logic [CTX_W-1:0] bank,
    input logic [APP_ADDR_W-1:0] bank_addr,
    input logic [LANES-1:0][APP_W-1:0] bank_data
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  logic ours;
  logic [CTX_W-1:0] local_bank;

  assign ours = int'(load_ctx) >= int'(SLICE * CONTEXTS) && int'(load_ctx) < int'((SLICE + 1) * CONTEXTS);
  assign local_bank = CTX_W'(int'(load_ctx) - int'(SLICE * CONTEXTS));

  // The slice takes its bank from the low bits of the global index
  initial begin
    contexts_power_of_two : assert (CONTEXTS == 1 << $clog2(CONTEXTS));
  end

  // Columns and markers past the register stage
  column_into_loading_bank :
  assert property (@(posedge clk) disable iff (!rst_n) bank_we |-> owner[bank] == OWN_LOADER);
  marker_for_loading_bank :
  assert property (@(posedge clk) disable iff (!rst_n) bank_done |-> owner[bank] == OWN_LOADER);

  // Every column and marker for our banks arrives one cycle later, and no other
  column_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) load_we && ours |=> bank_we && bank == $past(local_bank)
      && bank_addr == $past(load_addr) && bank_data == $past(load_data));
  marker_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) load_done && ours |=> bank_done && bank == $past(local_bank));
  others_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) !(load_we && ours) |=> !bank_we);
  other_markers_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) !(load_done && ours) |=> !bank_done);

endmodule

bind ly_slice ly_slice_chk #(
    .SLICE(SLICE)
) u_ly_slice_chk (
    .clk(clk),
    .rst_n(rst_n),
    .owner(u_ctx.owner),
    .load_we(load.we),
    .load_done(load.done),
    .load_ctx(load.ctx),
    .load_addr(load.addr),
    .load_data(load.data),
    .bank_we(bank_load.we),
    .bank_done(bank_load.done),
    .bank(u_ctx.load_bank),
    .bank_addr(bank_load.addr),
    .bank_data(bank_load.data)
);
