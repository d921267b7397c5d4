// Result writer and completion rings. Decoded data, CB status records and completion entries
// come from three sources that share the results port; the tracker counts each job's writes
// and responses and releases completions per UE in descriptor order.
module ly_wr
  import ly_pkg::*;
  import ly_wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ly_cfg_if.unit    cfg,
    ly_stat_if.wr     stat,
    ly_job_if.dst     job,
    ly_result_if.dst  dec_result,
    ly_result_if.dst  fail_result,
    ly_hd_if.dst      hd,
    ly_sbdone_if.dst  sbdone,
    ly_verdict_if.dst verdict,
    ly_wr_if.req      wr,
    ly_ucitag_if.wr   uci_tag,
    ly_tag_if.src     tag_free
);

  // Job fields for the data and status writers
  logic job_write;
  logic [K_W-1:0] payload_bits;
  logic [PAYLOAD_W-1:0] payload_bytes;
  logic unused_payload_bits;

  assign job_write = job.valid && job.ready && (job.err == ERR_NONE);
  assign payload_bits = job.job.desc.kp - ((job.job.desc.c > C_W'(1)) ? K_W'(24) : K_W'(0));
  assign payload_bytes = payload_bits[K_W-1:3];
  assign unused_payload_bits = ^payload_bits[2:0];

  // Soft-buffer write errors reach the registers through the writer
  always_ff @(posedge clk) begin
    if (!rst_n) stat.ev_sb_write_err <= 1'b0;
    else stat.ev_sb_write_err <= sbdone.valid && sbdone.ready && (sbdone.err != ERR_NONE);
  end

  // Sources of the results port
  logic burst_valid[SOURCES];
  logic burst_ready[SOURCES];
  burst_t burst[SOURCES];
  logic beat_valid[SOURCES];
  logic beat_ready[SOURCES];
  beat_t beat[SOURCES];
  logic record_valid;
  record_t record;
  logic retire_valid;
  retire_t retire;

  ly_wr_data u_data (
      .clk(clk),
      .rst_n(rst_n),
      .job_write(job_write),
      .job_tag(job.job.tag),
      .job_out_addr(job.job.desc.out_addr),
      .job_payload_bytes(payload_bytes),
      .job_res_base(job.job.snap.res_base),
      .job_res_limit(job.job.snap.res_limit),
      .hd(hd),
      .burst_valid(burst_valid[SRC_DATA]),
      .burst_ready(burst_ready[SRC_DATA]),
      .burst(burst[SRC_DATA]),
      .beat_valid(beat_valid[SRC_DATA]),
      .beat_ready(beat_ready[SRC_DATA]),
      .beat(beat[SRC_DATA])
  );

  ly_wr_status u_status (
      .clk(clk),
      .rst_n(rst_n),
      .job_write(job_write),
      .job_tag(job.job.tag),
      .job_status_addr(job.job.desc.status_addr),
      .job_res_base(job.job.snap.res_base),
      .job_res_limit(job.job.snap.res_limit),
      .dec_result(dec_result),
      .fail_result(fail_result),
      .sbdone(sbdone),
      .record_valid(record_valid),
      .record(record),
      .burst_valid(burst_valid[SRC_STATUS]),
      .burst_ready(burst_ready[SRC_STATUS]),
      .burst(burst[SRC_STATUS]),
      .beat_valid(beat_valid[SRC_STATUS]),
      .beat_ready(beat_ready[SRC_STATUS]),
      .beat(beat[SRC_STATUS])
  );

  ly_wr_track u_track (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .stat(stat),
      .job(job),
      .verdict(verdict),
      .tag_free(tag_free),
      .uci_tag(uci_tag),
      .end_valid(sbdone.end_valid),
      .end_tag(sbdone.end_tag),
      .end_ue(sbdone.end_ue),
      .end_harq(sbdone.end_harq),
      .end_clean(sbdone.end_clean),
      .record_valid(record_valid),
      .record(record),
      .retire_valid(retire_valid),
      .retire(retire),
      .burst_valid(burst_valid[SRC_CPL]),
      .burst_ready(burst_ready[SRC_CPL]),
      .burst(burst[SRC_CPL]),
      .beat_valid(beat_valid[SRC_CPL]),
      .beat_ready(beat_ready[SRC_CPL]),
      .beat(beat[SRC_CPL])
  );

  ly_wr_port u_port (
      .clk(clk),
      .rst_n(rst_n),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst(burst),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat(beat),
      .wr(wr),
      .retire_valid(retire_valid),
      .retire(retire)
  );

endmodule
