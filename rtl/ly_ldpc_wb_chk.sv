// Assertions for ly_ldpc_wb: the saturating add never wraps, and stored records stay in bounds
module ly_ldpc_wb_chk
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic w1_valid,
    // verilator lint_off UNUSEDSIGNAL
    input wb_edge_t w1_edge,
    // verilator lint_on UNUSEDSIGNAL
    input logic [LANES-1:0][APP_W:0] v2c_data,
    input wb_rec_t [LANES-1:0] record_data,
    input logic [LANES-1:0][APP_W-1:0] updated,
    input logic [PASS_PTR_W:0] records,
    input logic record_push
);

  logic wrapped;

  always_comb begin
    wrapped = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      int value;
      int size;
      int sum;
      int expected;
      value = int'($signed(v2c_data[i][APP_W-1:0]));
      size = (w1_edge.pos == record_data[i].index) ? int'(record_data[i].mag2) : int'(record_data[i].mag1);
      sum = (record_data[i].sign ^ v2c_data[i][APP_W-1]) ? value - size : value + size;
      expected = (sum > APP_MAX) ? APP_MAX : (sum < -APP_MAX) ? -APP_MAX : sum;
      if (value == -128 || int'($signed(updated[i])) != expected) wrapped = 1'b1;
    end
  end

  records_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) records <= (PASS_PTR_W + 1)'(PASS_DEPTH));
  no_record_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) records == (PASS_PTR_W + 1)'(PASS_DEPTH) |-> !record_push);
  app_update_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) w1_valid |-> !wrapped);

endmodule

bind ly_ldpc_wb ly_ldpc_wb_chk u_ly_ldpc_wb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .w1_valid(w1_valid),
    .w1_edge(w1_edge),
    .v2c_data(v2c_data),
    .record_data(record_data),
    .updated(updated),
    .records(records),
    .record_push(record_push)
);
