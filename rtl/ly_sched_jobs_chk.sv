// Assertions for ly_sched_jobs
module ly_sched_jobs_chk
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_valid,
    input logic job_ready,
    input logic commit,
    input logic [UE_W-1:0] commit_ue,
    input logic step,
    input logic [UE_W-1:0] step_ue,
    input logic head_ready[UES],
    input logic head_scan[UES],
    input logic head_expire_q,
    input logic head_act[UES],
    input logic head_expired_ready[UES],
    input logic head_stale[UES],
    input logic has_job[UES],
    input logic [2:0] queue_count[UES],
    input logic [C_W-1:0] cursor[UES],
    input logic [C_W-1:0] head_c[UES],
    input logic tag_live[JOBS],
    input logic tag_expired[JOBS]
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  idle_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !job_ready);

  // One head moves a cycle, and only a head that can
  one_head_action :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && step));
  commit_ready_head :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> head_ready[commit_ue]);
  // A ready head that does not move stays ready unless the scan expired it at
  // the last edge. The dispatch commits on this from its pick, when no head moves.
  // The scan flag of the last edge is kept in a register, because the
  // coverage simulator takes no past value of an unpacked array's element
  for (genvar u = 0; u < UES; u++) begin : g_ready_next
    logic scan_last;
    always_ff @(posedge clk) scan_last <= head_scan[u];
    ready_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !settled) head_ready[u] && !head_act[u] |=>
        head_ready[u] == !(scan_last && head_expire_q));
  end
  step_expired_head :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> head_expired_ready[step_ue]);

  generate
    for (genvar u = 0; u < UES; u++) begin : g_ue
      queue_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) queue_count[u] <= 3'(TAGS_PER_UE));
      ready_has_job :
      assert property (@(posedge clk) disable iff (!rst_n) head_ready[u] || head_expired_ready[u] |-> has_job[u] && !head_stale[u]);
      cursor_in_job :
      assert property (@(posedge clk) disable iff (!rst_n) head_ready[u] || head_expired_ready[u] |-> cursor[u] < head_c[u]);
    end
    for (genvar t = 0; t < JOBS; t++) begin : g_tag
      expired_live :
      assert property (@(posedge clk) disable iff (!rst_n) tag_expired[t] |-> tag_live[t]);
    end
  endgenerate

endmodule

bind ly_sched_jobs ly_sched_jobs_chk u_ly_sched_jobs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .commit(commit),
    .commit_ue(commit_ue),
    .step(step),
    .step_ue(step_ue),
    .head_ready(head_ready),
    .head_scan(head_scan),
    .head_expire_q(head_expire_q),
    .head_act(head_act),
    .head_expired_ready(head_expired_ready),
    .head_stale(head_stale),
    .has_job(has_job),
    .queue_count(queue_count),
    .cursor(cursor),
    .head_c(head_c),
    .tag_live(tag_live),
    .tag_expired(tag_expired)
);
