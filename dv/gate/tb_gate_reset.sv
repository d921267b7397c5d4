// Reset of the synthesized top from unknown state: every control output must be known once reset ends
`timescale 1ns / 1ps

module tb_gate_reset;
  import ly_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = !clk;

  // Idle inputs
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [REG_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic m_axi_awvalid;
  logic [ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid;
  logic [DATA_W-1:0] m_axi_wdata;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bready;
  logic m_axi_arvalid;
  logic [ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rready;
  logic irq;

  ly_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr('0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata('0),
      .s_axil_wstrb('0),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr('0),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b1),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid('0),
      .m_axi_bresp('0),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid('0),
      .m_axi_rdata('0),
      .m_axi_rresp('0),
      .m_axi_rlast(1'b0),
      .irq(irq)
  );

  // Control outputs
  logic [10:0] control;
  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  int errors = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // First cycle after reset, then idle
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        errors++;
        if (errors <= 10) $display("cycle %0d after reset: control outputs %b", cycle, control);
      end
    end

    if (errors != 0)
      $error("FAIL tb_gate_reset: %0d cycles with an unknown control output", errors);
    else
      $display(
          "PASS tb_gate_reset: %0d control outputs known for %0d cycles after reset",
          $bits(
              control
          ),
          IDLE_CYCLES
      );
    $finish;
  end

endmodule
