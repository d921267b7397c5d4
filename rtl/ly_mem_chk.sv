// Assertions for ly_mem, bound to every instance
module ly_mem_chk
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requester side
    input logic desc_ar_valid,
    input logic desc_ar_ready,
    input logic [ADDR_W-1:0] desc_ar_addr,
    input logic [LEN_W-1:0] desc_ar_len,
    input logic desc_r_valid,
    input logic llr_ar_valid,
    input logic llr_ar_ready,
    input logic [ADDR_W-1:0] llr_ar_addr,
    input logic [LEN_W-1:0] llr_ar_len,
    input logic llr_r_valid,
    input logic sb_ar_valid,
    input logic sb_ar_ready,
    input logic [ADDR_W-1:0] sb_ar_addr,
    input logic [LEN_W-1:0] sb_ar_len,
    input logic sb_r_valid,
    input logic sb_aw_valid,
    input logic sb_aw_ready,
    input logic [ADDR_W-1:0] sb_aw_addr,
    input logic [LEN_W-1:0] sb_aw_len,
    input logic sb_w_valid,
    input logic sb_w_ready,
    input logic [DATA_W-1:0] sb_w_data,
    input logic [STRB_W-1:0] sb_w_strb,
    input logic sb_w_last,
    input logic sb_b_valid,
    input logic res_aw_valid,
    input logic res_aw_ready,
    input logic [ADDR_W-1:0] res_aw_addr,
    input logic [LEN_W-1:0] res_aw_len,
    input logic res_w_valid,
    input logic res_w_ready,
    input logic [DATA_W-1:0] res_w_data,
    input logic [STRB_W-1:0] res_w_strb,
    input logic res_w_last,
    input logic res_b_valid,
    input logic uci_aw_valid,
    input logic uci_aw_ready,
    input logic [ADDR_W-1:0] uci_aw_addr,
    input logic [LEN_W-1:0] uci_aw_len,
    input logic uci_w_valid,
    input logic uci_w_ready,
    input logic [DATA_W-1:0] uci_w_data,
    input logic [STRB_W-1:0] uci_w_strb,
    input logic uci_w_last,
    input logic uci_b_valid,

    // W turn inside the arbiter
    input logic order_valid,
    input logic [1:0] order_sel,
    input logic [$clog2(BURST_MAX)-1:0] order_len,
    input logic [$clog2(BURST_MAX)-1:0] beat,

    // FIFO outputs behind the port's valids
    input logic ar_fifo_valid,
    input logic aw_fifo_valid,
    input logic w_fifo_valid,

    // Manager port
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [ID_W-1:0] m_axi_awid,
    input logic [ADDR_W-1:0] m_axi_awaddr,
    input logic [LEN_W-1:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [DATA_W-1:0] m_axi_wdata,
    input logic [STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [ID_W-1:0] m_axi_bid,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [ID_W-1:0] m_axi_arid,
    input logic [ADDR_W-1:0] m_axi_araddr,
    input logic [LEN_W-1:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [ID_W-1:0] m_axi_rid,
    input logic m_axi_rlast
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned W_WAIT_MAX = 4;
  localparam int unsigned COUNT_W = 8;

  // A burst stays inside one 4 KB page and one 16-beat limit
  function automatic logic burst_legal(input logic [11:5] page_beat, input logic [LEN_W-1:0] len);
    logic [12:0] first;
    logic [12:0] last;
    first = {1'b0, page_beat, 5'd0};
    last  = first + ((13'(len) + 13'd1) << 5) - 13'd1;
    return (len < LEN_W'(BURST_MAX)) && (last < 13'(PAGE_BYTES));
  endfunction

  // Reset: no valid or ready is high
  reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !(m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready
                   || desc_ar_ready || llr_ar_ready || sb_ar_ready || sb_aw_ready || res_aw_ready
                   || uci_aw_ready || sb_w_ready || res_w_ready || uci_w_ready || desc_r_valid
                   || llr_r_valid || sb_r_valid || sb_b_valid || res_b_valid || uci_b_valid));

  // Each port valid is its own flag, which follows its FIFO. The port valids
  // are gated by rst_n and the flags are not, and the edge that ends a reset of
  // one cycle samples flags still set from before it. The sampled rst_n in the
  // antecedent skips that edge alone, because disable iff reads the current one.
  ar_valid_flag :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> m_axi_arvalid == ar_fifo_valid);
  aw_valid_flag :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> m_axi_awvalid == aw_fifo_valid);
  w_valid_flag :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> m_axi_wvalid == w_fifo_valid);

  responses_always_taken :
  assert property (@(posedge clk) rst_n |-> (m_axi_rready && m_axi_bready));

  // Manager handshakes hold until taken
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (m_axi_arvalid && !m_axi_arready) |=> (m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  )));
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (m_axi_awvalid && !m_axi_awready) |=> (m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  )));
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (m_axi_wvalid && !m_axi_wready) |=> (m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  )));

  // Requesters hold their requests until granted
  desc_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (desc_ar_valid && !desc_ar_ready) |=> (desc_ar_valid && $stable({desc_ar_addr, desc_ar_len})));
  llr_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (llr_ar_valid && !llr_ar_ready) |=> (llr_ar_valid && $stable({llr_ar_addr, llr_ar_len})));
  sb_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (sb_ar_valid && !sb_ar_ready) |=> (sb_ar_valid && $stable({sb_ar_addr, sb_ar_len})));
  sb_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (sb_aw_valid && !sb_aw_ready) |=> (sb_aw_valid && $stable({sb_aw_addr, sb_aw_len})));
  res_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (res_aw_valid && !res_aw_ready) |=> (res_aw_valid && $stable({res_aw_addr, res_aw_len})));
  uci_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (uci_aw_valid && !uci_aw_ready) |=> (uci_aw_valid && $stable({uci_aw_addr, uci_aw_len})));
  sb_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (sb_w_valid && !sb_w_ready) |=> (sb_w_valid && $stable({sb_w_data, sb_w_strb, sb_w_last})));
  res_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (res_w_valid && !res_w_ready) |=> (res_w_valid && $stable(
      {res_w_data, res_w_strb, res_w_last}
  )));
  uci_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) (uci_w_valid && !uci_w_ready) |=> (uci_w_valid && $stable(
      {uci_w_data, uci_w_strb, uci_w_last}
  )));

  // Burst shape
  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> (m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 && burst_legal(
      m_axi_araddr[11:5], m_axi_arlen
  )));
  aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> (m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 && burst_legal(
      m_axi_awaddr[11:5], m_axi_awlen
  )));
  desc_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ar_valid |-> burst_legal(desc_ar_addr[11:5], desc_ar_len));
  llr_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) llr_ar_valid |-> burst_legal(llr_ar_addr[11:5], llr_ar_len));
  sb_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) sb_ar_valid |-> burst_legal(sb_ar_addr[11:5], sb_ar_len));
  sb_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) sb_aw_valid |-> burst_legal(sb_aw_addr[11:5], sb_aw_len));
  res_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) res_aw_valid |-> burst_legal(res_aw_addr[11:5], res_aw_len));
  uci_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) uci_aw_valid |-> burst_legal(uci_aw_addr[11:5], uci_aw_len));

  // Requester W data is in its buffer once its AW is out, and its last flag
  // agrees with the burst length the arbiter counts
  localparam logic [1:0] TURN_SB = 2'd0;
  localparam logic [1:0] TURN_RES = 2'd1;
  localparam logic [1:0] TURN_UCI = 2'd2;

  logic w_turn;
  logic w_turn_valid;
  logic w_turn_ready;
  logic w_turn_last;
  logic [2:0] w_wait;

  always_comb begin
    w_turn_valid = 1'b0;
    w_turn_ready = 1'b0;
    w_turn_last  = 1'b0;
    case (order_sel)
      TURN_SB:  {w_turn_valid, w_turn_ready, w_turn_last} = {sb_w_valid, sb_w_ready, sb_w_last};
      TURN_RES: {w_turn_valid, w_turn_ready, w_turn_last} = {res_w_valid, res_w_ready, res_w_last};
      TURN_UCI: {w_turn_valid, w_turn_ready, w_turn_last} = {uci_w_valid, uci_w_ready, uci_w_last};
      default:  ;
    endcase
  end

  assign w_turn = order_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || !w_turn || w_turn_valid) w_wait <= '0;
    else if (w_wait != 3'(W_WAIT_MAX)) w_wait <= w_wait + 1'b1;
  end

  w_data_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) w_wait < 3'(W_WAIT_MAX));
  w_turn_known :
  assert property (@(posedge clk) disable iff (!rst_n) w_turn |-> (order_sel == TURN_SB || order_sel == TURN_RES || order_sel == TURN_UCI));
  w_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n) (w_turn && w_turn_valid && w_turn_ready) |-> (w_turn_last == (beat == order_len)));
  no_w_out_of_turn :
  assert property (@(posedge clk) disable iff (!rst_n) (!w_turn || order_sel != TURN_SB) |-> !sb_w_ready);
  no_w_out_of_turn_res :
  assert property (@(posedge clk) disable iff (!rst_n) (!w_turn || order_sel != TURN_RES) |-> !res_w_ready);
  no_w_out_of_turn_uci :
  assert property (@(posedge clk) disable iff (!rst_n) (!w_turn || order_sel != TURN_UCI) |-> !uci_w_ready);

  // Outstanding bursts seen on the port, counted for every ID value
  localparam int unsigned IDS = 1 << ID_W;
  logic [COUNT_W-1:0] rd_out[IDS];
  logic [COUNT_W-1:0] wr_out[IDS];
  logic [COUNT_W-1:0] rd_total;
  logic [COUNT_W-1:0] wr_total;
  logic [COUNT_W-1:0] w_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned id = 0; id < IDS; id++) begin
        rd_out[id] <= '0;
        wr_out[id] <= '0;
      end
      w_pending <= '0;
    end else begin
      for (int unsigned id = 0; id < IDS; id++) begin
        rd_out[id] <= rd_out[id] + COUNT_W'(m_axi_arvalid && m_axi_arready && m_axi_arid == ID_W'(id))
            - COUNT_W'(m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == ID_W'(id));
      end
      for (int unsigned id = 0; id < IDS; id++) begin
        wr_out[id] <= wr_out[id] + COUNT_W'(m_axi_awvalid && m_axi_awready && m_axi_awid == ID_W'(id))
            - COUNT_W'(m_axi_bvalid && m_axi_bready && m_axi_bid == ID_W'(id));
      end
      w_pending <= w_pending + COUNT_W'(m_axi_awvalid && m_axi_awready) - COUNT_W'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
    end
  end

  always_comb begin
    rd_total = '0;
    wr_total = '0;
    for (int unsigned id = 0; id < IDS; id++) begin
      rd_total = rd_total + rd_out[id];
      wr_total = wr_total + wr_out[id];
    end
  end

  quota_rd_desc :
  assert property (@(posedge clk) disable iff (!rst_n) rd_out[int'(ID_DESC)] <= COUNT_W'(QUOTA_RD_DESC));
  quota_rd_llr :
  assert property (@(posedge clk) disable iff (!rst_n) rd_out[int'(ID_LLR)] <= COUNT_W'(QUOTA_RD_LLR));
  quota_rd_sb :
  assert property (@(posedge clk) disable iff (!rst_n) rd_out[int'(ID_SB_RD)] <= COUNT_W'(QUOTA_RD_SB));
  quota_wr_sb :
  assert property (@(posedge clk) disable iff (!rst_n) wr_out[int'(ID_SB_WR)] <= COUNT_W'(QUOTA_WR_SB));
  quota_wr_res :
  assert property (@(posedge clk) disable iff (!rst_n) wr_out[int'(ID_RESULT)] <= COUNT_W'(QUOTA_WR_RESULT));
  quota_wr_uci :
  assert property (@(posedge clk) disable iff (!rst_n) wr_out[int'(ID_UCI)] <= COUNT_W'(QUOTA_WR_UCI));
  quota_rd_total :
  assert property (@(posedge clk) disable iff (!rst_n) rd_total <= COUNT_W'(READS_MAX));
  quota_wr_total :
  assert property (@(posedge clk) disable iff (!rst_n) wr_total <= COUNT_W'(WRITES_MAX));

  // Only IDs in use come back, and only for bursts that were asked for
  r_id_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> (m_axi_rid <= ID_SB_RD && rd_out[m_axi_rid] != '0));
  b_id_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> (m_axi_bid >= ID_SB_WR && m_axi_bid <= ID_UCI && wr_out[m_axi_bid] != '0));
  ar_id_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid <= ID_SB_RD);
  aw_id_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> (m_axi_awid == ID_SB_WR || m_axi_awid == ID_RESULT || m_axi_awid == ID_UCI));

  // W follows its AW
  w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_pending != '0);

endmodule

bind ly_mem ly_mem_chk u_ly_mem_chk (
    .clk(clk),
    .rst_n(rst_n),
    .desc_ar_valid(desc_rd.ar_valid),
    .desc_ar_ready(desc_rd.ar_ready),
    .desc_ar_addr(desc_rd.ar_addr),
    .desc_ar_len(desc_rd.ar_len),
    .desc_r_valid(desc_rd.r_valid),
    .llr_ar_valid(llr_rd.ar_valid),
    .llr_ar_ready(llr_rd.ar_ready),
    .llr_ar_addr(llr_rd.ar_addr),
    .llr_ar_len(llr_rd.ar_len),
    .llr_r_valid(llr_rd.r_valid),
    .sb_ar_valid(sb_rd.ar_valid),
    .sb_ar_ready(sb_rd.ar_ready),
    .sb_ar_addr(sb_rd.ar_addr),
    .sb_ar_len(sb_rd.ar_len),
    .sb_r_valid(sb_rd.r_valid),
    .sb_aw_valid(sb_wr.aw_valid),
    .sb_aw_ready(sb_wr.aw_ready),
    .sb_aw_addr(sb_wr.aw_addr),
    .sb_aw_len(sb_wr.aw_len),
    .sb_w_valid(sb_wr.w_valid),
    .sb_w_ready(sb_wr.w_ready),
    .sb_w_data(sb_wr.w_data),
    .sb_w_strb(sb_wr.w_strb),
    .sb_w_last(sb_wr.w_last),
    .sb_b_valid(sb_wr.b_valid),
    .res_aw_valid(res_wr.aw_valid),
    .res_aw_ready(res_wr.aw_ready),
    .res_aw_addr(res_wr.aw_addr),
    .res_aw_len(res_wr.aw_len),
    .res_w_valid(res_wr.w_valid),
    .res_w_ready(res_wr.w_ready),
    .res_w_data(res_wr.w_data),
    .res_w_strb(res_wr.w_strb),
    .res_w_last(res_wr.w_last),
    .res_b_valid(res_wr.b_valid),
    .uci_aw_valid(uci_wr.aw_valid),
    .uci_aw_ready(uci_wr.aw_ready),
    .uci_aw_addr(uci_wr.aw_addr),
    .uci_aw_len(uci_wr.aw_len),
    .uci_w_valid(uci_wr.w_valid),
    .uci_w_ready(uci_wr.w_ready),
    .uci_w_data(uci_wr.w_data),
    .uci_w_strb(uci_wr.w_strb),
    .uci_w_last(uci_wr.w_last),
    .uci_b_valid(uci_wr.b_valid),
    .order_valid(order_valid),
    .order_sel(order_head.sel),
    .order_len(order_head.len),
    .beat(beat),
    .ar_fifo_valid(ar_fifo_valid_unused),
    .aw_fifo_valid(aw_fifo_valid_unused),
    .w_fifo_valid(w_fifo_valid_unused),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast)
);
