// Test-plan cover points of the memory port: error responses per requester and
// every outstanding quota reached while its requester waits
module ly_mem_cov
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [ID_W-1:0] m_axi_rid,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic desc_waits,
    input logic llr_waits,
    input logic sb_read_waits,
    input logic sb_write_waits,
    input logic result_waits
);

  logic read_err;
  logic write_err;

  assign read_err  = m_axi_rvalid && m_axi_rready && m_axi_rresp[1];
  assign write_err = m_axi_bvalid && m_axi_bready && m_axi_bresp[1];

  // Error responses
  read_err_desc :
  cover property (@(posedge clk) disable iff (!rst_n) read_err && m_axi_rid == ID_DESC);
  read_err_llr :
  cover property (@(posedge clk) disable iff (!rst_n) read_err && m_axi_rid == ID_LLR);
  read_err_sb :
  cover property (@(posedge clk) disable iff (!rst_n) read_err && m_axi_rid == ID_SB_RD);
  write_err_sb :
  cover property (@(posedge clk) disable iff (!rst_n) write_err && m_axi_bid == ID_SB_WR);
  write_err_result :
  cover property (@(posedge clk) disable iff (!rst_n) write_err && m_axi_bid == ID_RESULT);
  decode_err_response :
  cover property (@(posedge clk) disable iff (!rst_n)
    (m_axi_rvalid && m_axi_rready && m_axi_rresp == 2'b11) || (m_axi_bvalid && m_axi_bready && m_axi_bresp == 2'b11));

  // Quotas full with a request held back
  quota_full_desc :
  cover property (@(posedge clk) disable iff (!rst_n) desc_waits);
  quota_full_llr :
  cover property (@(posedge clk) disable iff (!rst_n) llr_waits);
  quota_full_sb_read :
  cover property (@(posedge clk) disable iff (!rst_n) sb_read_waits);
  quota_full_sb_write :
  cover property (@(posedge clk) disable iff (!rst_n) sb_write_waits);
  quota_full_result :
  cover property (@(posedge clk) disable iff (!rst_n) result_waits);

endmodule

bind ly_mem ly_mem_cov u_ly_mem_cov (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .desc_waits(rd_req_valid[0] && rd_count[0] == RD_QUOTA[0]),
    .llr_waits(rd_req_valid[1] && rd_count[1] == RD_QUOTA[1]),
    .sb_read_waits(rd_req_valid[2] && rd_count[2] == RD_QUOTA[2]),
    .sb_write_waits(wr_req_valid[0] && wr_count[0] == WR_QUOTA[0]),
    .result_waits(wr_req_valid[1] && wr_count[1] == WR_QUOTA[1])
);
