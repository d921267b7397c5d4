// Longyan-LDPC multi-user NR uplink shared-channel decoder.
// Software posts descriptors in per-UE rings; the block fetches and validates
// them, loads each code block through rate recovery and HARQ combining into a
// context bank of one of the engine slices, decodes the resident blocks on the
// slice's layered engine, and writes decoded data, status records and per-UE
// completions back to memory.
module ly_top
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [REG_DATA_W-1:0] s_axil_wdata,
    input logic [REG_DATA_W/8-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [REG_ADDR_W-1:0] s_axil_araddr,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,

    // Memory port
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
    input logic m_axi_rlast,

    output logic irq
);

  // Unit interfaces
  ly_cfg_if cfg ();
  ly_stat_if stat ();
  ly_rd_if desc_rd ();
  ly_rd_if llr_rd ();
  ly_rd_if sb_rd ();
  ly_wr_if sb_wr ();
  ly_wr_if res_wr ();
  ly_wr_if uci_wr ();
  ly_ucitag_if uci_tag ();
  ly_job_if sched_job ();
  ly_job_if wr_job ();
  ly_tag_if tag_free ();
  ly_ucirec_if uci_rec ();
  ly_cb_if dispatch ();
  ly_cb_if staged ();
  ly_cb_if phase2 ();
  ly_cb_if loaded ();
  ly_ctl_if ctl ();
  ly_llr_if grid_llr ();
  ly_llr_if llr ();
  ly_stage_if stage ();
  ly_load_if load ();
  ly_sbdone_if sbdone ();
  ly_harq_lookup_if harq_lookup ();
  ly_result_if dec_result ();
  ly_result_if fail_result ();
  ly_hd_if hd ();
  ly_pcrc_if pcrc ();
  ly_verdict_if verdict ();
  ly_cursor_if start_cursor ();
  ly_walk_if walk ();
  ly_cursor_if reload_cursor ();

  // Registers and interrupt
  ly_reg u_reg (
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
      .s_axil_rresp(s_axil_rresp),
      .cfg(cfg.reg_side),
      .stat(stat.reg_side),
      .irq(irq)
  );

  // Memory arbiter
  ly_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .desc_rd(desc_rd.mem),
      .llr_rd(llr_rd.mem),
      .sb_rd(sb_rd.mem),
      .sb_wr(sb_wr.mem),
      .res_wr(res_wr.mem),
      .uci_wr(uci_wr.mem),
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
      .m_axi_bresp(m_axi_bresp),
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
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

  // Descriptor fetch and validation
  ly_jobq u_jobq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .stat(stat.jobq),
      .rd(desc_rd.req),
      .sched_job(sched_job.src),
      .wr_job(wr_job.src),
      .tag_free(tag_free.dst),
      .uci_rec(uci_rec.store)
  );

  // Code-block dispatch, contexts and deadlines
  ly_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .stat(stat.sched),
      .job(sched_job.dst),
      .tag_free(tag_free.dst),
      .dispatch(dispatch.src),
      .staged(staged.dst),
      .phase2(phase2.src),
      .loaded(loaded.dst),
      .ctl(ctl.sched),
      .fail(fail_result.src),
      .start_cursor(start_cursor.dst),
      .reload_cursor(reload_cursor.src),
      .sbdone(sbdone.mon),
      .lookup(harq_lookup.sched)
  );

  // Load phase 1
  ly_llrin u_llrin (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch(dispatch.dst),
      .rd(llr_rd.req),
      .llr(grid_llr.src),
      .ctl(ctl.load),
      .walk(walk.load),
      .reload_cursor(reload_cursor.dst)
  );

  // UCI demultiplexing ahead of rate recovery
  ly_uci u_uci (
      .clk(clk),
      .rst_n(rst_n),
      .walk(walk.walk),
      .llr_in(grid_llr.dst),
      .llr_out(llr.src),
      .ctl(ctl.load),
      .rec(uci_rec.reader),
      .start_cursor(start_cursor.src),
      .tag(uci_tag.uci),
      .wr(uci_wr.req),
      .stat(stat.uci)
  );

  ly_ratercv u_ratercv (
      .clk(clk),
      .rst_n(rst_n),
      .llr(llr.dst),
      .staged(staged.src),
      .stage(stage.ram),
      .ctl(ctl.load)
  );

  // Load phase 2 and soft buffers
  ly_harq u_harq (
      .clk(clk),
      .rst_n(rst_n),
      .phase2(phase2.dst),
      .loaded(loaded.src),
      .stage(stage.rd),
      .rd(sb_rd.req),
      .wr(sb_wr.req),
      .load(load.src),
      .sbdone(sbdone.src),
      .lookup(harq_lookup.harq),
      .ctl(ctl.load)
  );

  // Engine slices
  logic slice_abort[ENGINES][CONTEXTS];
  logic slice_evict[ENGINES][CONTEXTS];
  logic slice_hold[ENGINES][CONTEXTS];
  logic slice_resident[ENGINES][CONTEXTS];
  logic slice_release_valid[ENGINES];
  logic [GCTX_W-1:0] slice_release_ctx[ENGINES];
  logic slice_release_evicted[ENGINES];
  logic slice_layer_valid[ENGINES];
  logic [GCTX_W-1:0] slice_layer_ctx[ENGINES];
  logic [LAYER_COST_W-1:0] slice_layer_cost[ENGINES];
  logic slice_busy[ENGINES];
  logic slice_issue[ENGINES];
  logic slice_multi[ENGINES];
  logic slice_multi_issue[ENGINES];

  // Slice streams into the result arbiter
  logic res_valid[ENGINES];
  logic res_ready[ENGINES];
  logic [TAG_W-1:0] res_tag[ENGINES];
  logic [UE_W-1:0] res_ue[ENGINES];
  logic [C_W-1:0] res_cb[ENGINES];
  logic res_loaded[ENGINES];
  cb_result_t res_result[ENGINES];
  logic hd_valid[ENGINES];
  logic hd_ready[ENGINES];
  logic [TAG_W-1:0] hd_tag[ENGINES];
  logic [UE_W-1:0] hd_ue[ENGINES];
  logic [C_W-1:0] hd_cb[ENGINES];
  logic [BEAT_BYTES-1:0][7:0] hd_data[ENGINES];
  logic [$clog2(BEAT_BYTES+1)-1:0] hd_bytes[ENGINES];
  logic hd_last[ENGINES];
  logic pcrc_valid[ENGINES];
  logic pcrc_ready[ENGINES];
  logic [TAG_W-1:0] pcrc_tag[ENGINES];
  logic [C_W-1:0] pcrc_cb[ENGINES];
  logic [C_W-1:0] pcrc_c[ENGINES];
  logic [K_W-1:0] pcrc_payload_bits[ENGINES];
  logic pcrc_tbcrc24[ENGINES];
  logic [23:0] pcrc_crc[ENGINES];

  // Global control into the slices
  always_comb begin
    for (int s = 0; s < ENGINES; s++) begin
      for (int b = 0; b < CONTEXTS; b++) begin
        slice_abort[s][b] = ctl.abort[s*CONTEXTS+b];
        slice_evict[s][b] = ctl.evict[s*CONTEXTS+b];
        slice_hold[s][b]  = ctl.hold[s*CONTEXTS+b];
      end
    end
  end

  // Slice reports into the global control and the counters
  always_comb begin
    for (int s = 0; s < ENGINES; s++) begin
      for (int b = 0; b < CONTEXTS; b++) ctl.resident[s*CONTEXTS+b] = slice_resident[s][b];
      ctl.release_valid[s] = slice_release_valid[s];
      ctl.release_ctx[s] = slice_release_ctx[s];
      ctl.release_evicted[s] = slice_release_evicted[s];
      ctl.layer_valid[s] = slice_layer_valid[s];
      ctl.layer_ctx[s] = slice_layer_ctx[s];
      ctl.layer_cost[s] = slice_layer_cost[s];
      stat.ev_engine_busy[s] = slice_busy[s];
      stat.ev_engine_issue[s] = slice_issue[s];
      stat.ev_engine_multi[s] = slice_multi[s];
      stat.ev_engine_multi_issue[s] = slice_multi_issue[s];
    end
  end

  for (genvar s = 0; s < ENGINES; s++) begin : g_slice
    ly_result_if slice_result ();
    ly_hd_if slice_hd ();
    ly_pcrc_if slice_pcrc ();

    ly_slice #(
        .SLICE(s)
    ) u_slice (
        .clk(clk),
        .rst_n(rst_n),
        .load(load.dst),
        .ctx_abort(slice_abort[s]),
        .ctx_evict(slice_evict[s]),
        .ctx_hold(slice_hold[s]),
        .ctx_resident(slice_resident[s]),
        .release_valid(slice_release_valid[s]),
        .release_ctx(slice_release_ctx[s]),
        .release_evicted(slice_release_evicted[s]),
        .layer_valid(slice_layer_valid[s]),
        .layer_ctx(slice_layer_ctx[s]),
        .layer_cost(slice_layer_cost[s]),
        .ev_busy(slice_busy[s]),
        .ev_issue(slice_issue[s]),
        .ev_multi(slice_multi[s]),
        .ev_multi_issue(slice_multi_issue[s]),
        .result(slice_result.src),
        .hd(slice_hd.src),
        .pcrc(slice_pcrc.src)
    );

    assign res_valid[s] = slice_result.valid;
    assign slice_result.ready = res_ready[s];
    assign res_tag[s] = slice_result.tag;
    assign res_ue[s] = slice_result.ue;
    assign res_cb[s] = slice_result.cb;
    assign res_loaded[s] = slice_result.loaded;
    assign res_result[s] = slice_result.result;
    assign hd_valid[s] = slice_hd.valid;
    assign slice_hd.ready = hd_ready[s];
    assign hd_tag[s] = slice_hd.tag;
    assign hd_ue[s] = slice_hd.ue;
    assign hd_cb[s] = slice_hd.cb;
    assign hd_data[s] = slice_hd.data;
    assign hd_bytes[s] = slice_hd.bytes;
    assign hd_last[s] = slice_hd.last;
    assign pcrc_valid[s] = slice_pcrc.valid;
    assign slice_pcrc.ready = pcrc_ready[s];
    assign pcrc_tag[s] = slice_pcrc.tag;
    assign pcrc_cb[s] = slice_pcrc.cb;
    assign pcrc_c[s] = slice_pcrc.c;
    assign pcrc_payload_bits[s] = slice_pcrc.payload_bits;
    assign pcrc_tbcrc24[s] = slice_pcrc.tbcrc24;
    assign pcrc_crc[s] = slice_pcrc.crc;
  end

  // One code block at a time from the slices to the TB CRC and the writer
  ly_result_mux u_result_mux (
      .clk(clk),
      .rst_n(rst_n),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_tag(res_tag),
      .res_ue(res_ue),
      .res_cb(res_cb),
      .res_loaded(res_loaded),
      .res_result(res_result),
      .hd_valid(hd_valid),
      .hd_ready(hd_ready),
      .hd_tag(hd_tag),
      .hd_ue(hd_ue),
      .hd_cb(hd_cb),
      .hd_data(hd_data),
      .hd_bytes(hd_bytes),
      .hd_last(hd_last),
      .pcrc_valid(pcrc_valid),
      .pcrc_ready(pcrc_ready),
      .pcrc_tag(pcrc_tag),
      .pcrc_cb(pcrc_cb),
      .pcrc_c(pcrc_c),
      .pcrc_payload_bits(pcrc_payload_bits),
      .pcrc_tbcrc24(pcrc_tbcrc24),
      .pcrc_crc(pcrc_crc),
      .result(dec_result.src),
      .hd(hd.src),
      .pcrc(pcrc.src)
  );

  // Transport-block CRC
  ly_tbcrc u_tbcrc (
      .clk(clk),
      .rst_n(rst_n),
      .pcrc(pcrc.dst),
      .tag_free(tag_free.dst),
      .verdict(verdict.src)
  );

  // Results and completions
  ly_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .stat(stat.wr),
      .job(wr_job.dst),
      .dec_result(dec_result.dst),
      .fail_result(fail_result.dst),
      .hd(hd.dst),
      .sbdone(sbdone.dst),
      .verdict(verdict.dst),
      .wr(res_wr.req),
      .uci_tag(uci_tag.wr),
      .tag_free(tag_free.src)
  );

endmodule
