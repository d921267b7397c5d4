// Assertions for ly_ldpc_cnu: v2c saturation
module ly_ldpc_cnu_chk
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic t4_valid,
    input logic [LANES-1:0][APP_W-1:0] rotated,
    input logic [LANES-1:0][APP_W-1:0] v2c,
    input logic [LANES-1:0] lane_mask
);

  logic wrapped;

  always_comb begin
    wrapped = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      if (lane_mask[i] && (rotated[i] == 8'h80 || v2c[i] == 8'h80)) wrapped = 1'b1;
    end
  end

  v2c_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) t4_valid |-> !wrapped);

endmodule

bind ly_ldpc_cnu ly_ldpc_cnu_chk u_ly_ldpc_cnu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .t4_valid(t4_valid),
    .rotated(rotated),
    .v2c(v2c),
    .lane_mask(lane_mask[t4_tag.ctx])
);
