// Protocol checks on the memory port of ly_top
`timescale 1ns / 1ps

module ly_tb_axi_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  3:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_bid,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  3:0] m_axi_rid,
    input logic         m_axi_rlast
);

  localparam int READS_MAX = 32;
  localparam int WRITES_MAX = 16;
  localparam int BEATS_MAX = 16;
  localparam logic [2:0] SIZE_32B = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] ID_SB_READ = 4'd2;
  localparam logic [3:0] ID_SB_WRITE = 4'd3;

  // Outstanding bursts and W beat accounting
  int reads_open;
  int writes_open;
  int reads_by_id[16];
  int writes_by_id[16];
  int id_limit[16];
  int w_beats;
  int aw_lengths[$];
  int w_lengths[$];

  // Soft-buffer writes from AW to B, oldest first
  logic [39:0] sb_write_start[$];
  logic [39:0] sb_write_end[$];

  function automatic logic [39:0] burst_end(logic [39:0] addr, logic [7:0] len);
    return {addr[39:5], 5'b0} + 40'((int'(len) + 1) * 32);
  endfunction

  // Last byte of the burst stays in the 4 KB page of its first line
  function automatic bit crosses_4k(logic [39:0] addr, logic [7:0] len);
    logic [12:0] end_offset;
    end_offset = {1'b0, addr[11:5], 5'b0} + 13'((int'(len) + 1) * 32);
    return end_offset > 13'd4096;
  endfunction

  initial begin
    foreach (id_limit[i]) id_limit[i] = 0;
    id_limit[0] = 4;
    id_limit[1] = 16;
    id_limit[2] = 12;
    id_limit[3] = 8;
    id_limit[4] = 4;
    id_limit[5] = 4;
  end

  function automatic bit strobed_known(logic [255:0] data, logic [31:0] strobe);
    for (int b = 0; b < 32; b++) if (strobe[b] === 1'b1 && $isunknown(data[8*b+:8])) return 0;
    return 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (reads_by_id[i]) reads_by_id[i] = 0;
      foreach (writes_by_id[i]) writes_by_id[i] = 0;
      reads_open  <= 0;
      writes_open <= 0;
      w_beats = 0;
      aw_lengths.delete();
      w_lengths.delete();
      sb_write_start.delete();
      sb_write_end.delete();
    end else begin
      reads_open  <= reads_open + int'(m_axi_arvalid && m_axi_arready) - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open <= writes_open + int'(m_axi_awvalid && m_axi_awready) - int'(m_axi_bvalid && m_axi_bready);
      if (m_axi_arvalid && m_axi_arready) begin
        reads_by_id[m_axi_arid]++;
        if (reads_by_id[m_axi_arid] > id_limit[m_axi_arid])
          $error("memory port: %0d reads outstanding on ID %0d, at most %0d", reads_by_id[m_axi_arid], m_axi_arid, id_limit[m_axi_arid]);
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) reads_by_id[m_axi_rid]--;
      if (m_axi_awvalid && m_axi_awready) begin
        aw_lengths.push_back(int'(m_axi_awlen) + 1);
        writes_by_id[m_axi_awid]++;
        if (writes_by_id[m_axi_awid] > id_limit[m_axi_awid])
          $error("memory port: %0d writes outstanding on ID %0d, at most %0d", writes_by_id[m_axi_awid], m_axi_awid, id_limit[m_axi_awid]);
      end
      if (m_axi_bvalid && m_axi_bready) writes_by_id[m_axi_bid]--;
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats++;
        if (m_axi_wlast) begin
          w_lengths.push_back(w_beats);
          w_beats = 0;
        end else if (aw_lengths.size() > w_lengths.size() && w_beats >= aw_lengths[w_lengths.size()]) begin
          $error("memory port: W burst runs past AWLEN + 1 = %0d beats without WLAST", aw_lengths[w_lengths.size()]);
        end
      end

      // A soft-buffer read waits for the response of every write it overlaps
      // Retire this cycle's response before the compare, because a read may be issued with the response it waited for.
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == ID_SB_WRITE && sb_write_start.size() > 0) begin
        void'(sb_write_start.pop_front());
        void'(sb_write_end.pop_front());
      end
      if (m_axi_arvalid && m_axi_arid == ID_SB_READ) begin
        foreach (sb_write_start[i]) begin
          if (m_axi_araddr < sb_write_end[i] && sb_write_start[i] < burst_end(m_axi_araddr, m_axi_arlen))
            $error("memory port: soft-buffer read of %0d beats at 0x%0h overlaps the write at 0x%0h to 0x%0h, which has no response yet",
                   int'(m_axi_arlen) + 1, m_axi_araddr, sb_write_start[i], sb_write_end[i]);
        end
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == ID_SB_WRITE) begin
        sb_write_start.push_back(m_axi_awaddr);
        sb_write_end.push_back(burst_end(m_axi_awaddr, m_axi_awlen));
      end

      while (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
        if (aw_lengths[0] != w_lengths[0]) $error("memory port: W burst of %0d beats for AWLEN + 1 = %0d", w_lengths[0], aw_lengths[0]);
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
    end
  end

  // Handshakes hold until accepted
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // Burst shape
  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arburst == BURST_INCR && m_axi_arsize == SIZE_32B && m_axi_arlen < BEATS_MAX);
  aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awburst == BURST_INCR && m_axi_awsize == SIZE_32B && m_axi_awlen < BEATS_MAX);
  ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !crosses_4k(m_axi_araddr, m_axi_arlen));
  aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !crosses_4k(m_axi_awaddr, m_axi_awlen));

  // Outstanding limits
  reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= READS_MAX);
  writes_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= WRITES_MAX);
  read_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready |-> reads_open > 0);
  write_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready |-> writes_open > 0);

  // Responses are always taken. The sampled rst_n is in the antecedent because a reset of one cycle
  // rises in the time step of its only edge, which leaves that edge's attempt enabled.
  r_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(rst_n) |-> m_axi_rready);
  b_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(rst_n) |-> m_axi_bready);

  // No unknown bits on controls, on a burst's address or on strobed data
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready}));
  ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !$isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen}));
  aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !$isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen}));
  w_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> !$isunknown(
      {m_axi_wstrb, m_axi_wlast}
  ) && strobed_known(
      m_axi_wdata, m_axi_wstrb
  ));

  // Nothing issued or accepted in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready);

endmodule

bind ly_top ly_tb_axi_chk u_tb_axi_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast)
);
