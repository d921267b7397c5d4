// Arbiter of the AXI4 manager. Three read requesters and three write requesters
// share the port, each on its own AXI ID, so responses of one requester come
// back in order and are routed by ID. AR and AW are granted round-robin among
// requesters under their quotas, a burst holds its slot from the address grant
// to its last R beat or its B, and W beats follow the order of the AW handshakes.
// The port's valids come from flags of their own, set with the level of the FIFO
// behind each, so only rst_n gates them on the way out.
module ly_mem
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ly_rd_if.mem desc_rd,
    ly_rd_if.mem llr_rd,
    ly_rd_if.mem sb_rd,
    ly_wr_if.mem sb_wr,
    ly_wr_if.mem res_wr,
    ly_wr_if.mem uci_wr,

    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [LEN_W-1:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [DATA_W-1:0] m_axi_wdata,
    output logic [STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [LEN_W-1:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [ID_W-1:0] m_axi_rid,
    input logic [DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast
);

  localparam int unsigned READERS = 3;
  localparam int unsigned WRITERS = 3;
  localparam int unsigned RD_SEL_W = $clog2(READERS);
  localparam int unsigned WR_SEL_W = $clog2(WRITERS);
  localparam int unsigned RD_SLOTS = 1 << RD_SEL_W;
  localparam int unsigned WR_SLOTS = 1 << WR_SEL_W;
  localparam int unsigned RD_COUNT_W = $clog2(READS_MAX + 1);
  localparam int unsigned WR_COUNT_W = $clog2(WRITES_MAX + 1);
  localparam int unsigned BEAT_W = $clog2(BURST_MAX);
  localparam logic [2:0] SIZE_BEAT = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Requester order: reads desc, LLR, soft buffer; writes soft buffer, results, UCI.
  // Arrays read through a select have an entry for every value of the select, so no
  // read goes past an array. The fourth read and write slots have no requester and are
  // never eligible.
  localparam logic [ID_W-1:0] RD_ID[RD_SLOTS] = '{ID_DESC, ID_LLR, ID_SB_RD, ID_DESC};
  localparam logic [ID_W-1:0] WR_ID[WR_SLOTS] = '{ID_SB_WR, ID_RESULT, ID_UCI, ID_SB_WR};
  localparam logic [RD_COUNT_W-1:0] RD_QUOTA[READERS] = '{RD_COUNT_W'(QUOTA_RD_DESC), RD_COUNT_W'(QUOTA_RD_LLR), RD_COUNT_W'(QUOTA_RD_SB)};
  localparam logic [WR_COUNT_W-1:0] WR_QUOTA[WRITERS] = '{WR_COUNT_W'(QUOTA_WR_SB), WR_COUNT_W'(QUOTA_WR_RESULT), WR_COUNT_W'(QUOTA_WR_UCI)};

  typedef struct packed {
    logic [RD_SEL_W-1:0] sel;
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0] len;
  } rd_cmd_t;

  typedef struct packed {
    logic [WR_SEL_W-1:0] sel;
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0] len;
  } wr_cmd_t;

  typedef struct packed {
    logic [WR_SEL_W-1:0] sel;
    logic [BEAT_W-1:0]   len;
  } wr_order_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic last;
  } wr_beat_t;

  // Requester ports as arrays
  logic rd_req_valid[READERS];
  logic [ADDR_W-1:0] rd_req_addr[RD_SLOTS];
  logic [LEN_W-1:0] rd_req_len[RD_SLOTS];
  logic rd_grant[READERS];

  logic wr_req_valid[WRITERS];
  logic [ADDR_W-1:0] wr_req_addr[WR_SLOTS];
  logic [LEN_W-1:0] wr_req_len[WR_SLOTS];
  logic wr_grant[WRITERS];
  logic wr_data_valid[WR_SLOTS];
  wr_beat_t wr_data_beat[WR_SLOTS];
  logic wr_data_take[WRITERS];

  assign rd_req_valid[0] = desc_rd.ar_valid;
  assign rd_req_addr[0] = desc_rd.ar_addr;
  assign rd_req_len[0] = desc_rd.ar_len;
  assign rd_req_valid[1] = llr_rd.ar_valid;
  assign rd_req_addr[1] = llr_rd.ar_addr;
  assign rd_req_len[1] = llr_rd.ar_len;
  assign rd_req_valid[2] = sb_rd.ar_valid;
  assign rd_req_addr[2] = sb_rd.ar_addr;
  assign rd_req_len[2] = sb_rd.ar_len;
  assign rd_req_addr[3] = '0;
  assign rd_req_len[3] = '0;

  assign wr_req_valid[0] = sb_wr.aw_valid;
  assign wr_req_addr[0] = sb_wr.aw_addr;
  assign wr_req_len[0] = sb_wr.aw_len;
  assign wr_data_valid[0] = sb_wr.w_valid;
  assign wr_data_beat[0] = '{data: sb_wr.w_data, strb: sb_wr.w_strb, last: sb_wr.w_last};
  assign wr_req_valid[1] = res_wr.aw_valid;
  assign wr_req_addr[1] = res_wr.aw_addr;
  assign wr_req_len[1] = res_wr.aw_len;
  assign wr_data_valid[1] = res_wr.w_valid;
  assign wr_data_beat[1] = '{data: res_wr.w_data, strb: res_wr.w_strb, last: res_wr.w_last};
  assign wr_req_valid[2] = uci_wr.aw_valid;
  assign wr_req_addr[2] = uci_wr.aw_addr;
  assign wr_req_len[2] = uci_wr.aw_len;
  assign wr_data_valid[2] = uci_wr.w_valid;
  assign wr_data_beat[2] = '{data: uci_wr.w_data, strb: uci_wr.w_strb, last: uci_wr.w_last};
  assign wr_req_addr[3] = '0;
  assign wr_req_len[3] = '0;
  assign wr_data_valid[3] = 1'b0;
  assign wr_data_beat[3] = '0;

  // Outstanding bursts per requester
  logic [RD_COUNT_W-1:0] rd_count[READERS];
  logic [WR_COUNT_W-1:0] wr_count[WRITERS];
  logic rd_done[READERS];
  logic wr_done[WRITERS];

  // AR arbitration, round-robin over the slots
  logic [RD_SEL_W-1:0] rd_last_sel;
  logic [RD_SLOTS-1:0] rd_eligible;
  logic rd_any;
  logic [RD_SEL_W-1:0] rd_sel;
  logic ar_fifo_in_ready;
  logic ar_fifo_valid_unused;
  rd_cmd_t ar_fifo_out;
  logic [1:0] ar_level;
  logic ar_valid_q;

  always_comb begin
    rd_eligible = '0;
    for (int unsigned i = 0; i < READERS; i++) rd_eligible[i] = rd_req_valid[i] && (rd_count[i] < RD_QUOTA[i]);
    rd_any = 1'b0;
    rd_sel = '0;
    for (int unsigned step = 1; step <= RD_SLOTS; step++) begin
      logic [RD_SEL_W-1:0] candidate;
      candidate = rd_last_sel + RD_SEL_W'(step);
      if (!rd_any && rd_eligible[candidate]) begin
        rd_any = 1'b1;
        rd_sel = candidate;
      end
    end
    for (int unsigned i = 0; i < READERS; i++) rd_grant[i] = rst_n && ar_fifo_in_ready && rd_any && (rd_sel == RD_SEL_W'(i));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) rd_last_sel <= RD_SEL_W'(READERS - 1);
    else if (rd_any && ar_fifo_in_ready) rd_last_sel <= rd_sel;
  end

  ly_fifo #(
      .WIDTH($bits(rd_cmd_t)),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_any),
      .in_ready(ar_fifo_in_ready),
      .in_data({rd_sel, rd_req_addr[rd_sel], rd_req_len[rd_sel]}),
      .out_valid(ar_fifo_valid_unused),
      .out_ready(m_axi_arready),
      .out_data(ar_fifo_out),
      .level(ar_level)
  );

  // AR valid flag, set while the FIFO holds a command after this edge
  always_ff @(posedge clk) begin
    if (!rst_n) ar_valid_q <= 1'b0;
    else ar_valid_q <= (rd_any && ar_fifo_in_ready) || (ar_level > 2'(m_axi_arvalid && m_axi_arready));
  end

  assign m_axi_arvalid = rst_n && ar_valid_q;
  assign m_axi_arid = RD_ID[ar_fifo_out.sel];
  assign m_axi_araddr = ar_fifo_out.addr;
  assign m_axi_arlen = ar_fifo_out.len;
  assign m_axi_arsize = SIZE_BEAT;
  assign m_axi_arburst = BURST_INCR;

  assign desc_rd.ar_ready = rd_grant[0];
  assign llr_rd.ar_ready = rd_grant[1];
  assign sb_rd.ar_ready = rd_grant[2];

  // R is registered once and routed by ID
  logic r_valid_q;
  logic [ID_W-1:0] r_id_q;
  logic [DATA_W-1:0] r_data_q;
  logic r_last_q;
  logic r_err_q;

  assign m_axi_rready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) r_valid_q <= 1'b0;
    else r_valid_q <= m_axi_rvalid;
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      r_id_q   <= m_axi_rid;
      r_data_q <= m_axi_rdata;
      r_last_q <= m_axi_rlast;
      r_err_q  <= (m_axi_rresp == RESP_SLVERR) || (m_axi_rresp == RESP_DECERR);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < READERS; i++) rd_done[i] = r_valid_q && r_last_q && (r_id_q == RD_ID[i]);
  end

  assign desc_rd.r_valid = rst_n && r_valid_q && (r_id_q == ID_DESC);
  assign llr_rd.r_valid = rst_n && r_valid_q && (r_id_q == ID_LLR);
  assign sb_rd.r_valid = rst_n && r_valid_q && (r_id_q == ID_SB_RD);
  assign desc_rd.r_data = r_data_q;
  assign llr_rd.r_data = r_data_q;
  assign sb_rd.r_data = r_data_q;
  assign desc_rd.r_last = r_last_q;
  assign llr_rd.r_last = r_last_q;
  assign sb_rd.r_last = r_last_q;
  assign desc_rd.r_err = r_err_q;
  assign llr_rd.r_err = r_err_q;
  assign sb_rd.r_err = r_err_q;

  // Read quotas
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < READERS; i++) begin
      if (!rst_n) rd_count[i] <= '0;
      else rd_count[i] <= rd_count[i] + RD_COUNT_W'(rd_grant[i]) - RD_COUNT_W'(rd_done[i]);
    end
  end

  // AW arbitration, round-robin over the slots
  logic [WR_SEL_W-1:0] wr_last_sel;
  logic [WR_SLOTS-1:0] wr_eligible;
  logic wr_any;
  logic [WR_SEL_W-1:0] wr_sel;
  logic aw_fifo_in_ready;
  logic aw_fifo_valid_unused;
  wr_cmd_t aw_fifo_out;
  logic [1:0] aw_level;
  logic aw_valid_q;

  always_comb begin
    wr_eligible = '0;
    for (int unsigned i = 0; i < WRITERS; i++) wr_eligible[i] = wr_req_valid[i] && (wr_count[i] < WR_QUOTA[i]);
    wr_any = 1'b0;
    wr_sel = '0;
    for (int unsigned step = 1; step <= WR_SLOTS; step++) begin
      logic [WR_SEL_W-1:0] candidate;
      candidate = wr_last_sel + WR_SEL_W'(step);
      if (!wr_any && wr_eligible[candidate]) begin
        wr_any = 1'b1;
        wr_sel = candidate;
      end
    end
    for (int unsigned i = 0; i < WRITERS; i++) wr_grant[i] = rst_n && aw_fifo_in_ready && wr_any && (wr_sel == WR_SEL_W'(i));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) wr_last_sel <= WR_SEL_W'(WRITERS - 1);
    else if (wr_any && aw_fifo_in_ready) wr_last_sel <= wr_sel;
  end

  ly_fifo #(
      .WIDTH($bits(wr_cmd_t)),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wr_any),
      .in_ready(aw_fifo_in_ready),
      .in_data({wr_sel, wr_req_addr[wr_sel], wr_req_len[wr_sel]}),
      .out_valid(aw_fifo_valid_unused),
      .out_ready(m_axi_awready),
      .out_data(aw_fifo_out),
      .level(aw_level)
  );

  // AW valid flag
  always_ff @(posedge clk) begin
    if (!rst_n) aw_valid_q <= 1'b0;
    else aw_valid_q <= (wr_any && aw_fifo_in_ready) || (aw_level > 2'(m_axi_awvalid && m_axi_awready));
  end

  assign m_axi_awvalid = rst_n && aw_valid_q;
  assign m_axi_awid = WR_ID[aw_fifo_out.sel];
  assign m_axi_awaddr = aw_fifo_out.addr;
  assign m_axi_awlen = aw_fifo_out.len;
  assign m_axi_awsize = SIZE_BEAT;
  assign m_axi_awburst = BURST_INCR;

  assign sb_wr.aw_ready = wr_grant[0];
  assign res_wr.aw_ready = wr_grant[1];
  assign uci_wr.aw_ready = wr_grant[2];

  // W order follows the AW handshakes on the port, so a burst's data never
  // leaves ahead of its address. Every outstanding write fits in the queue.
  logic order_valid;
  wr_order_t order_head;
  logic [$clog2(WRITES_MAX+1)-1:0] order_level_unused;
  logic [BEAT_W-1:0] beat;
  logic w_fifo_in_ready;
  logic w_fifo_valid_unused;
  wr_beat_t w_fifo_out;
  logic [1:0] w_level;
  logic w_valid_q;
  logic order_room_unused;
  logic w_take;
  wr_beat_t w_beat;
  logic w_burst_end;

  ly_fifo #(
      .WIDTH($bits(wr_order_t)),
      .DEPTH(WRITES_MAX)
  ) u_order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(m_axi_awvalid && m_axi_awready),
      .in_ready(order_room_unused),
      .in_data({aw_fifo_out.sel, aw_fifo_out.len[BEAT_W-1:0]}),
      .out_valid(order_valid),
      .out_ready(w_burst_end),
      .out_data(order_head),
      .level(order_level_unused)
  );

  always_comb begin
    for (int unsigned i = 0; i < WRITERS; i++) wr_data_take[i] = rst_n && order_valid && w_fifo_in_ready && (order_head.sel == WR_SEL_W'(i));
  end

  assign w_take = order_valid && w_fifo_in_ready && wr_data_valid[order_head.sel];
  assign w_burst_end = w_take && (beat == order_head.len);
  assign w_beat = '{data: wr_data_beat[order_head.sel].data, strb: wr_data_beat[order_head.sel].strb, last: (beat == order_head.len)};

  always_ff @(posedge clk) begin
    if (!rst_n) beat <= '0;
    else if (w_burst_end) beat <= '0;
    else if (w_take) beat <= beat + 1'b1;
  end

  ly_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(2)
  ) u_w_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w_take),
      .in_ready(w_fifo_in_ready),
      .in_data(w_beat),
      .out_valid(w_fifo_valid_unused),
      .out_ready(m_axi_wready),
      .out_data(w_fifo_out),
      .level(w_level)
  );

  // W valid flag
  always_ff @(posedge clk) begin
    if (!rst_n) w_valid_q <= 1'b0;
    else w_valid_q <= w_take || (w_level > 2'(m_axi_wvalid && m_axi_wready));
  end

  assign m_axi_wvalid = rst_n && w_valid_q;
  assign m_axi_wdata = w_fifo_out.data;
  assign m_axi_wstrb = w_fifo_out.strb;
  assign m_axi_wlast = w_fifo_out.last;

  assign sb_wr.w_ready = wr_data_take[0];
  assign res_wr.w_ready = wr_data_take[1];
  assign uci_wr.w_ready = wr_data_take[2];

  // B is registered once and routed by ID
  logic b_valid_q;
  logic [ID_W-1:0] b_id_q;
  logic b_err_q;

  assign m_axi_bready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) b_valid_q <= 1'b0;
    else b_valid_q <= m_axi_bvalid;
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid) begin
      b_id_q  <= m_axi_bid;
      b_err_q <= (m_axi_bresp == RESP_SLVERR) || (m_axi_bresp == RESP_DECERR);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < WRITERS; i++) wr_done[i] = b_valid_q && (b_id_q == WR_ID[i]);
  end

  assign sb_wr.b_valid = rst_n && wr_done[0];
  assign res_wr.b_valid = rst_n && wr_done[1];
  assign uci_wr.b_valid = rst_n && wr_done[2];
  assign sb_wr.b_err = b_err_q;
  assign res_wr.b_err = b_err_q;
  assign uci_wr.b_err = b_err_q;

  // Write quotas
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < WRITERS; i++) begin
      if (!rst_n) wr_count[i] <= '0;
      else wr_count[i] <= wr_count[i] + WR_COUNT_W'(wr_grant[i]) - WR_COUNT_W'(wr_done[i]);
    end
  end

endmodule
