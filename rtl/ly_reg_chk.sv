// Assertions for the register port
module ly_reg_chk
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [REG_DATA_W-1:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [REG_ADDR_W-1:0] s_axil_araddr,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [REG_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  // Requests accepted and not yet answered
  logic [1:0] aw_open;
  logic [1:0] w_open;
  logic [1:0] ar_open;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take  = s_axil_wvalid && s_axil_wready;
  assign b_take  = s_axil_bvalid && s_axil_bready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign r_take  = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= '0;
      w_open  <= '0;
      ar_open <= '0;
    end else begin
      aw_open <= aw_open + 2'(aw_take) - 2'(b_take);
      w_open  <= w_open + 2'(w_take) - 2'(b_take);
      ar_open <= ar_open + 2'(ar_take) - 2'(r_take);
    end
  end

  // Nothing is accepted or offered in reset
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // Responses hold until taken
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) rst_n && s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) rst_n && s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Requests hold until taken (the manager's side of the handshake)
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) rst_n && s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) rst_n && s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) rst_n && s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // A response only answers a request, one write and one read at a time
  b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> (aw_open != '0) && (w_open != '0));
  r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> (ar_open != '0));
  writes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) (aw_open <= 2'd2) && (w_open <= 2'd2));
  reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open <= 2'd2);
  b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00);
  r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00);

endmodule

bind ly_reg ly_reg_chk u_ly_reg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp)
);
