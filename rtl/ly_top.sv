// Longyan-LDPC multi-user NR uplink shared-channel decoder.
// Software posts descriptors in per-UE rings; the block fetches and validates
// them, loads each code block through rate recovery and HARQ combining into a
// context bank, decodes the resident blocks on one shared layered engine, and
// writes decoded data, status records and per-UE completions back to memory.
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
  ly_job_if sched_job ();
  ly_job_if wr_job ();
  ly_tag_if tag_free ();
  ly_cb_if dispatch ();
  ly_cb_if staged ();
  ly_cb_if phase2 ();
  ly_cb_if loaded ();
  ly_ctl_if ctl ();
  ly_llr_if llr ();
  ly_stage_if stage ();
  ly_load_if load ();
  ly_sbdone_if sbdone ();
  ly_result_if dec_result ();
  ly_result_if fail_result ();
  ly_hd_if hd ();
  ly_pcrc_if pcrc ();
  ly_verdict_if verdict ();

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
      .tag_free(tag_free.dst)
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
      .fail(fail_result.src)
  );

  // Load phase 1
  ly_llrin u_llrin (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch(dispatch.dst),
      .rd(llr_rd.req),
      .llr(llr.src),
      .ctl(ctl.load)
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
      .ctl(ctl.load)
  );

  // Decoding core
  ly_core_bank_if core_bank ();
  ly_core_synd_if core_synd ();
  ly_core_unload_if core_unload ();

  ly_ctx u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .load(load.dst),
      .ctl(ctl.core),
      .engine(core_bank.banks),
      .unload(core_unload.banks)
  );

  ly_ldpc u_ldpc (
      .clk(clk),
      .rst_n(rst_n),
      .bank(core_bank.engine),
      .synd(core_synd.engine),
      .ctl(ctl.engine),
      .stat(stat.engine)
  );

  ly_term u_term (
      .clk(clk),
      .rst_n(rst_n),
      .synd(core_synd.term),
      .unload(core_unload.term),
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
      .tag_free(tag_free.src)
  );

endmodule
