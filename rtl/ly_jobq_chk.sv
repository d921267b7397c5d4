// Assertions for ly_jobq
module ly_jobq_chk
  import ly_pkg::*;
  import ly_uci_pkg::uci_record_t;
(
    input logic clk,
    input logic rst_n,
    input logic ar_valid,
    input logic ar_ready,
    input logic [ADDR_W-1:0] ar_addr,
    input logic r_valid,
    input logic r_last,
    input logic beat_second,
    input logic data_push,
    input logic data_ready,
    input logic info_ready,
    input logic pick_q,
    input logic pick,
    input logic [TAG_W-1:0] free_tag,
    input logic [UE_W-1:0] pick_ue,
    input logic tag_busy[JOBS],
    input logic [TAG_W:0] unused_tags,
    input logic [$clog2(JOBS+1)-1:0] free_fifo_level,
    input logic free_fifo_ready,
    input logic [2:0] tags_held[UES],
    input logic [$clog2(JOBS-UES+1)-1:0] shared_used,
    input logic [$clog2(QUOTA_RD_DESC+1)-1:0] slots_used,
    input logic [$clog2(QUOTA_RD_DESC+1)-1:0] data_level,
    input logic [$clog2(QUOTA_RD_DESC+1)-1:0] info_level,
    input logic tag_free_valid,
    input logic [TAG_W-1:0] tag_free_tag,
    input logic [UE_W-1:0] tag_free_ue,
    input logic wr_valid,
    input logic wr_ready,
    input job_t wr_job,
    input err_e wr_err,
    input logic sched_valid,
    input logic sched_ready,
    input job_t sched_job,
    input err_e sched_err,
    input logic s1_valid,
    input logic s2_valid,
    input logic s3_valid,
    input logic s4_valid,
    input logic desc_ar_pending,
    input logic rec_asking,
    input logic rec_waiting,
    input logic rec_full,
    input logic rec_held,
    input logic rec_done,
    input uci_record_t rec_record,
    input logic head_needs_record,
    input logic pop,
    input logic kind_ready,
    input logic record_write,
    input logic commit_valid,
    input logic commit_record,
    input logic [TAG_W-1:0] commit_tag,
    input logic uci_start,
    input logic uci_busy,
    input logic s1_uci
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  // Beats still to come and owner of every tag, tracked here
  int beats_due;
  logic [UE_W-1:0] owner[JOBS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_due <= 0;
    end else begin
      beats_due <= beats_due + ((ar_valid && ar_ready) ? 2 : 0) - (r_valid ? 1 : 0);
      if (pick) owner[free_tag] <= pick_ue;
    end
  end

  // Read port
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) ar_valid && !ar_ready |=> ar_valid && $stable(ar_addr));
  ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_addr[5:0] == 6'd0);
  no_unasked_beat :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> beats_due > 0);
  last_on_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> (r_last == beat_second));
  return_room :
  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> data_ready);
  info_room :
  assert property (@(posedge clk) disable iff (!rst_n) pick_q |-> info_ready);
  slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= ($clog2(QUOTA_RD_DESC + 1))'(QUOTA_RD_DESC));
  return_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n) data_level <= slots_used && info_level <= slots_used);

  // Tags
  // Every tag is either busy, never used since reset, or queued as free
  int busy_tags;

  always_comb begin
    busy_tags = 0;
    for (int t = 0; t < JOBS; t++) if (tag_busy[t]) busy_tags++;
  end

  free_tags_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_free_valid || free_fifo_ready);
  free_tags_counted :
  assert property (@(posedge clk) disable iff (!rst_n) busy_tags + int'(JOBS) - int'(unused_tags) + int'(free_fifo_level) == int'(JOBS));

  pick_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> !tag_busy[free_tag]);
  pick_under_cap :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> tags_held[pick_ue] < 3'(TAGS_PER_UE));
  shared_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) shared_used <= ($clog2(JOBS - UES + 1))'(JOBS - UES));
  free_busy_tag :
  assert property (@(posedge clk) disable iff (!rst_n) tag_free_valid |-> tag_busy[tag_free_tag]);
  free_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n) tag_free_valid |-> owner[tag_free_tag] == tag_free_ue);

  generate
    for (genvar u = 0; u < UES; u++) begin : g_ue
      cap_held :
      assert property (@(posedge clk) disable iff (!rst_n) tags_held[u] <= 3'(TAGS_PER_UE));
    end
  endgenerate

  // Validation keeps a gap between descriptors
  pipeline_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !(s1_valid && s2_valid) && !(s2_valid && s3_valid) && !(s3_valid && s4_valid));

  // Record fetch
  // The record shares the descriptor requester and its quota
  requests_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(desc_ar_pending && rec_asking));
  within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) beats_due <= 2 * int'(QUOTA_RD_DESC));
  kinds_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && ar_ready |-> kind_ready);
  record_beats_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) rec_done |-> rec_waiting);
  record_before_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop && head_needs_record |-> rec_full);

  // The checker reads the record buffer until the job's commit, so it must not change meanwhile
  uci_record_t record_seen;
  logic record_arrived;

  always_ff @(posedge clk) begin
    record_arrived <= rec_done;
    if (record_arrived) record_seen <= rec_record;
  end

  record_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (rec_full || rec_held) && !record_arrived |-> rec_record === record_seen);
  rules_from_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) uci_start |-> pop && rec_full);
  rules_in_stage_1 :
  assert property (@(posedge clk) disable iff (!rst_n) uci_busy |-> s1_valid && s1_uci);
  commit_of_held_record :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid && commit_record |-> rec_held);

  // Stored records: one write for every tag allocation, ahead of the job's handshakes
  logic stored[JOBS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < JOBS; t++) stored[t] <= 1'b0;
    end else begin
      if (pick) stored[free_tag] <= 1'b0;
      if (record_write) stored[commit_tag] <= 1'b1;
    end
  end

  record_written_once :
  assert property (@(posedge clk) disable iff (!rst_n) record_write |-> !stored[commit_tag]);
  record_before_scheduler :
  assert property (@(posedge clk) disable iff (!rst_n) sched_valid && sched_job.desc.uci |-> stored[sched_job.tag]);
  record_before_writer :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && wr_err == ERR_NONE && wr_job.desc.uci |-> stored[wr_job.tag]);
  no_record_of_rejected :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && wr_err != ERR_NONE |-> !stored[wr_job.tag]);

  // Job outputs
  wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) wr_valid && !wr_ready |=> wr_valid && $stable(wr_job) && $stable(wr_err));
  sched_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) sched_valid && !sched_ready |=> sched_valid && $stable(sched_job));
  sched_accepted_only :
  assert property (@(posedge clk) disable iff (!rst_n) sched_valid |-> sched_err == ERR_NONE);
  idle_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !ar_valid && !wr_valid && !sched_valid);

endmodule

bind ly_jobq ly_jobq_chk u_ly_jobq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ar_valid(rd.ar_valid),
    .ar_ready(rd.ar_ready),
    .ar_addr(rd.ar_addr),
    .r_valid(rd.r_valid),
    .r_last(rd.r_last),
    .beat_second(beat_second),
    .data_push(data_push),
    .data_ready(data_ready),
    .info_ready(info_ready),
    .pick_q(pick_q),
    .pick(pick),
    .free_tag(free_tag),
    .pick_ue(pick_ue),
    .tag_busy(tag_busy),
    .unused_tags(unused_tags),
    .free_fifo_level(free_fifo_level),
    .free_fifo_ready(free_fifo_ready),
    .tags_held(tags_held),
    .shared_used(shared_used),
    .slots_used(slots_used),
    .data_level(data_level),
    .info_level(info_level),
    .tag_free_valid(tag_free.valid),
    .tag_free_tag(tag_free.tag),
    .tag_free_ue(tag_free.ue),
    .wr_valid(wr_job.valid),
    .wr_ready(wr_job.ready),
    .wr_job(wr_job.job),
    .wr_err(wr_job.err),
    .sched_valid(sched_job.valid),
    .sched_ready(sched_job.ready),
    .sched_job(sched_job.job),
    .sched_err(sched_job.err),
    .s1_valid(u_check.s1_valid),
    .s2_valid(u_check.s2_valid),
    .s3_valid(u_check.s3_valid),
    .s4_valid(u_check.s4_valid),
    .desc_ar_pending(ar_valid_q),
    .rec_asking(rec_state == REC_ASK),
    .rec_waiting(rec_state == REC_WAIT),
    .rec_full(rec_state == REC_FULL),
    .rec_held(rec_state == REC_HELD),
    .rec_done(rec_done),
    .rec_record(rec_record),
    .head_needs_record(head_needs_record),
    .pop(pop),
    .kind_ready(kind_ready),
    .record_write(record_write),
    .commit_valid(commit_valid),
    .commit_record(commit_record),
    .commit_tag(commit_tag),
    .uci_start(u_check.uci_start),
    .uci_busy(u_check.uci_busy),
    .s1_uci(u_check.s1.desc.uci)
);
