// Protocol checks on the register port and interrupt of ly_top
`timescale 1ns / 1ps

module ly_tb_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        irq
);

  // Requests taken but not yet answered
  int aw_taken;
  int w_taken;
  int b_given;
  int ar_taken;
  int r_given;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_taken <= 0;
      w_taken  <= 0;
      b_given  <= 0;
      ar_taken <= 0;
      r_given  <= 0;
    end else begin
      aw_taken <= aw_taken + int'(s_axil_awvalid && s_axil_awready);
      w_taken  <= w_taken + int'(s_axil_wvalid && s_axil_wready);
      b_given  <= b_given + int'(s_axil_bvalid && s_axil_bready);
      ar_taken <= ar_taken + int'(s_axil_arvalid && s_axil_arready);
      r_given  <= r_given + int'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Responses hold until taken
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp}));

  // Every response is OKAY and follows its request
  b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00);
  r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00);
  b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> b_given < aw_taken && b_given < w_taken);
  r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> r_given < ar_taken);

  // No unknown bits on controls, read data or the interrupt
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq}
  ));
  r_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !$isunknown({s_axil_rdata, s_axil_rresp}));

  // Nothing accepted or answered in reset, and no interrupt
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);
  reset_no_irq :
  assert property (@(posedge clk) !rst_n && !$past(rst_n) |-> !irq);

endmodule

bind ly_top ly_tb_axil_chk u_tb_axil_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .irq           (irq)
);
