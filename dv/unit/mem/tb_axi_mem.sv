// Behavioral AXI4 subordinate with random latency, backpressure and SLVERR
module tb_axi_mem
  import ly_pkg::*;
  import tb_axi_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic m_axi_awvalid,
    output logic m_axi_awready,
    input logic [ID_W-1:0] m_axi_awid,
    input logic [ADDR_W-1:0] m_axi_awaddr,
    input logic [LEN_W-1:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_wvalid,
    output logic m_axi_wready,
    input logic [DATA_W-1:0] m_axi_wdata,
    input logic [STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    output logic m_axi_bvalid,
    input logic m_axi_bready,
    output logic [ID_W-1:0] m_axi_bid,
    output logic [1:0] m_axi_bresp,
    input logic m_axi_arvalid,
    output logic m_axi_arready,
    input logic [ID_W-1:0] m_axi_arid,
    input logic [ADDR_W-1:0] m_axi_araddr,
    input logic [LEN_W-1:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    output logic m_axi_rvalid,
    input logic m_axi_rready,
    output logic [ID_W-1:0] m_axi_rid,
    output logic [DATA_W-1:0] m_axi_rdata,
    output logic [1:0] m_axi_rresp,
    output logic m_axi_rlast
);

  localparam int unsigned IDS = 1 << ID_W;

  typedef struct {
    longint addr;
    int unsigned len;
    int unsigned id;
    int unsigned beat;
    longint due;
    bit err;
  } burst_t;

  longint cycle;
  burst_t rd_q[IDS][$];
  burst_t aw_q[$];
  burst_t b_q[IDS][$];

  // Beat data kept outside the burst records, one queue per ID
  logic [DATA_W-1:0] r_data_q[IDS][$];
  logic [DATA_W-1:0] w_data_q[$];
  logic [STRB_W-1:0] w_strb_q[$];
  logic [DATA_W-1:0] b_data_q[IDS][$];
  logic [STRB_W-1:0] b_strb_q[IDS][$];
  int unsigned r_sel;
  int unsigned b_sel;
  longint w_beats;
  longint r_beats;

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int id = 0; id < IDS; id++) begin
        rd_q[id].delete();
        b_q[id].delete();
        r_data_q[id].delete();
        b_data_q[id].delete();
        b_strb_q[id].delete();
      end
      aw_q.delete();
      w_data_q.delete();
      w_strb_q.delete();
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_bvalid <= 1'b0;
      w_beats <= 0;
      r_beats <= 0;
    end else begin
      cycle <= cycle + 1;

      // Address channels
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t item;
        if (m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01) $error("FAIL: AR size %0d burst %0d", m_axi_arsize, m_axi_arburst);
        item.addr = longint'(m_axi_araddr);
        item.len  = int'(m_axi_arlen);
        item.id   = int'(m_axi_arid);
        item.beat = 0;
        item.due  = cycle + longint'($urandom_range(latency_min, latency_max));
        item.err  = burst_err(longint'(m_axi_araddr), 1'b0);
        rd_q[m_axi_arid].push_back(item);
        for (int b = 0; b <= int'(m_axi_arlen); b++) r_data_q[m_axi_arid].push_back(read_beat((longint'(m_axi_araddr) >> 5) + longint'(b)));
      end
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t item;
        if (m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01) $error("FAIL: AW size %0d burst %0d", m_axi_awsize, m_axi_awburst);
        item.addr = longint'(m_axi_awaddr);
        item.len  = int'(m_axi_awlen);
        item.id   = int'(m_axi_awid);
        item.beat = 0;
        item.due  = 0;
        item.err  = burst_err(longint'(m_axi_awaddr), 1'b1);
        aw_q.push_back(item);
      end
      m_axi_arready <= chance(ready_pct);
      m_axi_awready <= chance(ready_pct);

      // W beats belong to the oldest address whose data is not complete. They
      // reach memory only when the response is sent, so a read that does not
      // wait for B sees the old data.
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_q.size() == 0) begin
          $error("FAIL: W beat without an address");
        end else begin
          w_data_q.push_back(m_axi_wdata);
          w_strb_q.push_back(m_axi_wstrb);
          if (m_axi_wlast != (aw_q[0].beat == aw_q[0].len)) $error("FAIL: WLAST on beat %0d of a %0d-beat burst", aw_q[0].beat, aw_q[0].len + 1);
          w_beats <= w_beats + 1;
          if (m_axi_wlast) begin
            burst_t done;
            done = aw_q.pop_front();
            done.due = cycle + longint'($urandom_range(latency_min, latency_max)) + longint'(b_extra);
            for (int b = 0; b <= int'(done.len); b++) begin
              b_data_q[done.id].push_back(w_data_q.pop_front());
              b_strb_q[done.id].push_back(w_strb_q.pop_front());
            end
            b_q[done.id].push_back(done);
          end else begin
            aw_q[0].beat = aw_q[0].beat + 1;
          end
        end
      end
      m_axi_wready <= chance(ready_pct);

      // R: one beat of any ID whose head burst is due, IDs may interleave.
      // Read data is taken when the address is accepted.
      if (!m_axi_rvalid || m_axi_rready) begin
        automatic int unsigned ready_ids[$];
        if (m_axi_rvalid) begin
          r_beats <= r_beats + 1;
          void'(r_data_q[r_sel].pop_front());
          if (rd_q[r_sel][0].beat == rd_q[r_sel][0].len) void'(rd_q[r_sel].pop_front());
          else rd_q[r_sel][0].beat = rd_q[r_sel][0].beat + 1;
        end
        for (int id = 0; id < IDS; id++) if (rd_q[id].size() != 0 && rd_q[id][0].due <= cycle) ready_ids.push_back(id);
        if (ready_ids.size() != 0 && !chance(resp_gap_pct)) begin
          burst_t head;
          r_sel = ready_ids[$urandom%ready_ids.size()];
          head  = rd_q[r_sel][0];
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= ID_W'(r_sel);
          m_axi_rdata <= head.err ? {DATA_W{1'b0}} : r_data_q[r_sel][0];
          m_axi_rresp <= head.err ? 2'b10 : 2'b00;
          m_axi_rlast <= (head.beat == head.len);
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end

      // B
      if (!m_axi_bvalid || m_axi_bready) begin
        automatic int unsigned ready_ids[$];
        if (m_axi_bvalid) begin
          burst_t done;
          done = b_q[b_sel].pop_front();
          for (int i = 0; i <= int'(done.len); i++) begin
            longint beat_addr;
            logic [255:0] word;
            logic [DATA_W-1:0] data;
            logic [STRB_W-1:0] strb;
            data = b_data_q[b_sel].pop_front();
            strb = b_strb_q[b_sel].pop_front();
            beat_addr = (done.addr >> 5) + longint'(i);
            word = read_beat(beat_addr);
            for (int b = 0; b < STRB_W; b++) if (strb[b]) word[8*b+:8] = data[8*b+:8];
            if (!done.err) mem[beat_addr] = word;
          end
        end
        for (int id = 0; id < IDS; id++) if (b_q[id].size() != 0 && b_q[id][0].due <= cycle) ready_ids.push_back(id);
        if (ready_ids.size() != 0 && !chance(resp_gap_pct)) begin
          b_sel = ready_ids[$urandom%ready_ids.size()];
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= ID_W'(b_sel);
          m_axi_bresp <= b_q[b_sel][0].err ? 2'b10 : 2'b00;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
