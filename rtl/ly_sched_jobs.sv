// Scheduler jobs: per-UE queues of accepted jobs in descriptor order, the head
// job of every UE with its code-block cursor, the job table, and the deadline
// scan. A head moves on when its last code block is dispatched or failed, and
// the next queued tag refills it a cycle later.
module ly_sched_jobs
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [DEADLINE_W-1:0] cycle,
    ly_job_if.dst job,
    ly_tag_if.dst tag_free,

    input logic commit_try,
    input logic commit,
    input logic [UE_W-1:0] commit_ue,
    output logic [TAG_W-1:0] commit_tag,
    output logic [C_W-1:0] commit_cb,
    output desc_t table_desc,
    output ue_snap_t table_snap,
    output logic [TAG_W-1:0] table_tag,
    output logic [UE_W-1:0] table_ue,

    input logic step,
    output logic step_request,
    output logic [UE_W-1:0] step_ue,
    output logic [TAG_W-1:0] step_tag,
    output logic [C_W-1:0] step_cb,

    output logic head_ready[UES],
    output logic head_scan[UES],
    output logic head_expire_q,
    output logic has_job[UES],
    output logic tag_expired[JOBS],
    output logic expire_valid,
    output logic [TAG_W-1:0] expire_tag,
    output logic tag_take_valid,
    output logic [TAG_W-1:0] tag_take,
    output logic tag_freed_valid,
    output logic [TAG_W-1:0] tag_freed,

    output logic lookup_valid,
    output logic [TAG_W-1:0] lookup_tag,
    output logic [UE_W-1:0] lookup_ue,
    output logic [HARQ_W-1:0] lookup_harq,
    output harq_shape_t lookup_shape
);

  localparam int unsigned QUEUE_W = $clog2(TAGS_PER_UE);
  localparam int unsigned COUNT_W = 3;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    desc_t desc;
    ue_snap_t snap;
  } table_t;

  // Per-tag state
  logic tag_live[JOBS];
  logic tag_started[JOBS];
  logic [UE_W-1:0] tag_ue[JOBS];
  logic [HARQ_W-1:0] tag_harq[JOBS];
  logic [C_W-1:0] tag_c[JOBS];
  logic [DEADLINE_W-1:0] tag_deadline[JOBS];
  logic [TAG_W-1:0] scan_tag;

  // Per-UE queues and head cache
  logic [TAG_W-1:0] queue_tag[UES][TAGS_PER_UE];
  logic [QUEUE_W-1:0] queue_rd[UES];
  logic [COUNT_W-1:0] queue_count[UES];
  logic [TAG_W-1:0] head_tag[UES];
  logic [C_W-1:0] head_c[UES];
  logic [HARQ_W-1:0] head_harq[UES];
  logic head_expired[UES];
  logic head_started[UES];
  logic [C_W-1:0] cursor[UES];
  logic [HARQ_PROCS-1:0] harq_busy[UES];
  logic head_stale[UES];
  logic head_startable[UES];
  logic head_expired_ready[UES];
  logic head_last[UES];

  always_comb begin
    for (int u = 0; u < UES; u++) begin
      head_startable[u] = (queue_count[u] != '0) && !head_stale[u] && (head_started[u] || !harq_busy[u][head_harq[u]]);
      head_ready[u] = head_startable[u] && !head_expired[u];
      head_expired_ready[u] = head_startable[u] && head_expired[u];
      head_last[u] = (cursor[u] + 1'b1 == head_c[u]);
      has_job[u] = (queue_count[u] != '0);
    end
  end

  assign commit_tag = head_tag[commit_ue];
  assign commit_cb  = cursor[commit_ue];

  // Deadline fail steps of a head job, searched a cycle ahead
  logic step_found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_found <= 1'b0;
      step_ue <= '0;
    end else begin
      step_found <= 1'b0;
      for (int u = UES - 1; u >= 0; u--) begin
        if (head_expired_ready[u]) begin
          step_found <= 1'b1;
          step_ue <= UE_W'(u);
        end
      end
    end
  end

  // A fail step waits out every commit try, also one that is dropped, so that
  // it never depends on the commit's own checks
  assign step_request = step_found && head_expired_ready[step_ue] && !commit_try;
  assign step_tag = head_tag[step_ue];
  assign step_cb = cursor[step_ue];

  // Job table
  table_t table_data;
  table_t table_in;

  ly_ram_1r1w #(
      .WIDTH($bits(table_t)),
      .DEPTH(JOBS),
      // A tag is written while free and read only once it heads its queue
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_job_table (
      .clk(clk),
      .rd_en(commit),
      .rd_addr(head_tag[commit_ue]),
      .rd_data(table_data),
      .wr_en(job.valid && job.ready),
      .wr_addr(job.job.tag),
      .wr_data(table_in)
  );

  assign table_in.tag = job.job.tag;
  assign table_in.ue = job.job.ue;
  assign table_in.desc = job.job.desc;
  assign table_in.snap = job.job.snap;
  assign table_desc = table_data.desc;
  assign table_snap = table_data.snap;
  assign table_tag = table_data.tag;
  assign table_ue = table_data.ue;

  //--------------------------------------------------------------------------
  // Queues, heads and deadlines
  //--------------------------------------------------------------------------
  logic job_ready_q;
  logic job_take;
  logic head_act[UES];
  logic head_pop[UES];
  logic action_refill;
  logic [UE_W-1:0] action_ue;
  logic [TAG_W-1:0] commit_refill_tag;
  logic [TAG_W-1:0] step_refill_tag;
  logic scan_hit;
  logic head_scanned;
  logic head_expire;
  logic started_q;
  logic [TAG_W-1:0] started_tag_q;
  logic refill_q;
  logic [UE_W-1:0] refill_ue_q;
  logic [TAG_W-1:0] refill_tag_q;

  assign job.ready = job_ready_q;
  assign job_take = job.valid && job.ready;
  assign action_ue = commit_try ? commit_ue : step_ue;

  // Head action: a dispatch, or else a deadline fail step. Commit comes late,
  // so everything it selects is worked out per UE and per tag for both
  // candidates and picked by commit last. A step never comes with a commit
  // try, so the try alone picks what only an action uses.
  always_comb begin
    action_refill = 1'b0;
    for (int u = 0; u < UES; u++) begin
      head_act[u] = commit ? (commit_ue == UE_W'(u)) : (step && step_ue == UE_W'(u));
      head_pop[u] = head_act[u] && head_last[u];
      if (head_pop[u] && queue_count[u] > COUNT_W'(1)) action_refill = 1'b1;
    end
  end

  assign commit_refill_tag = queue_tag[commit_ue][queue_rd[commit_ue]+1'b1];
  assign step_refill_tag = queue_tag[step_ue][queue_rd[step_ue]+1'b1];

  // Deadline scan, one tag a cycle over two stages. A tag freed or taken while
  // in the scan is dropped, so an old deadline never marks a new job.
  logic scan_valid_q;
  logic [TAG_W-1:0] scan_tag_q;
  logic [UE_W-1:0] scan_ue_q;
  logic [DEADLINE_W-1:0] scan_deadline_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_valid_q <= 1'b0;
    end else begin
      scan_valid_q <= tag_live[scan_tag] && !tag_expired[scan_tag] && !(tag_free.valid && tag_free.tag == scan_tag) && !(job_take && job.job.tag == scan_tag);
    end
  end

  always_ff @(posedge clk) begin
    scan_tag_q <= scan_tag;
    scan_ue_q <= tag_ue[scan_tag];
    scan_deadline_q <= tag_deadline[scan_tag];
  end

  assign scan_hit = scan_valid_q && !(tag_free.valid && tag_free.tag == scan_tag_q) && ($signed(scan_deadline_q - cycle) < 0);
  assign head_scanned = scan_valid_q && queue_count[scan_ue_q] != '0 && head_tag[scan_ue_q] == scan_tag_q;
  assign head_expire = scan_hit && head_scanned;

  // A ready head stays ready into the next cycle unless it moves or the scan
  // expires it now. The dispatch registers head_ready and head_scan at its
  // pick, when no head moves, and checks head_expire_q at its commit, which
  // keeps the deadline compare off both.
  always_comb begin
    for (int u = 0; u < UES; u++) head_scan[u] = head_scanned && scan_ue_q == UE_W'(u);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) head_expire_q <= 1'b0;
    else head_expire_q <= head_expire;
  end

  // Changes of the expired flags, for the copies kept with the contexts and the pool
  assign expire_valid = scan_hit;
  assign expire_tag = scan_tag_q;
  assign tag_take_valid = job_take;
  assign tag_take = job.job.tag;
  assign tag_freed_valid = tag_free.valid;
  assign tag_freed = tag_free.tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_ready_q <= 1'b0;
      scan_tag <= '0;
      for (int t = 0; t < JOBS; t++) begin
        tag_live[t] <= 1'b0;
        tag_expired[t] <= 1'b0;
        tag_started[t] <= 1'b0;
      end
      for (int u = 0; u < UES; u++) begin
        queue_rd[u] <= '0;
        queue_count[u] <= '0;
        cursor[u] <= '0;
        head_expired[u] <= 1'b0;
        head_started[u] <= 1'b0;
        head_stale[u] <= 1'b0;
        harq_busy[u] <= '0;
      end
      started_q <= 1'b0;
      refill_q  <= 1'b0;
    end else begin
      job_ready_q <= 1'b1;
      scan_tag <= (scan_tag == TAG_W'(JOBS - 1)) ? '0 : scan_tag + 1'b1;

      // Completion frees the tag and its HARQ process
      if (tag_free.valid) begin
        tag_live[tag_free.tag] <= 1'b0;
        tag_expired[tag_free.tag] <= 1'b0;
        tag_started[tag_free.tag] <= 1'b0;
        if (tag_started[tag_free.tag]) harq_busy[tag_free.ue][tag_harq[tag_free.tag]] <= 1'b0;
      end

      // Deadline scan
      if (scan_hit) begin
        tag_expired[scan_tag_q] <= 1'b1;
        if (head_expire) head_expired[scan_ue_q] <= 1'b1;
      end

      // Head action. A tag is marked started a cycle after its first action,
      // which keeps the per-tag decode off the commit. Its completion and a new
      // take of the tag both come later than that.
      started_q <= commit || step;
      started_tag_q <= commit_try ? commit_tag : step_tag;
      if (started_q) tag_started[started_tag_q] <= 1'b1;
      for (int u = 0; u < UES; u++) begin
        if (head_act[u]) begin
          cursor[u] <= head_last[u] ? '0 : cursor[u] + 1'b1;
          head_started[u] <= 1'b1;
          harq_busy[u][head_harq[u]] <= 1'b1;
        end
      end

      // Queue push and pop; the head cache follows the queue
      for (int u = 0; u < UES; u++) begin
        logic push;
        logic pop;
        push = job_take && (job.job.ue == UE_W'(u));
        pop  = head_pop[u];
        if (push) queue_tag[u][QUEUE_W'(queue_rd[u]+QUEUE_W'(queue_count[u]))] <= job.job.tag;
        if (pop) queue_rd[u] <= queue_rd[u] + 1'b1;
        queue_count[u] <= queue_count[u] + (push ? COUNT_W'(1) : '0) - (pop ? COUNT_W'(1) : '0);
        if (push && (queue_count[u] == '0 || (pop && queue_count[u] == COUNT_W'(1)))) begin
          head_tag[u] <= job.job.tag;
          head_c[u] <= job.job.desc.c;
          head_harq[u] <= job.job.desc.harq;
          head_expired[u] <= 1'b0;
          head_started[u] <= 1'b0;
        end else if (pop && queue_count[u] > COUNT_W'(1)) begin
          head_stale[u] <= 1'b1;
        end
      end

      // Refill of a popped head from the next queued tag, a cycle later
      refill_q <= action_refill;
      refill_ue_q <= action_ue;
      refill_tag_q <= commit_try ? commit_refill_tag : step_refill_tag;
      if (refill_q) begin
        head_stale[refill_ue_q] <= 1'b0;
        head_tag[refill_ue_q] <= refill_tag_q;
        head_c[refill_ue_q] <= tag_c[refill_tag_q];
        head_harq[refill_ue_q] <= tag_harq[refill_tag_q];
        head_expired[refill_ue_q] <= tag_expired[refill_tag_q] || (scan_hit && scan_tag_q == refill_tag_q);
        head_started[refill_ue_q] <= 1'b0;
      end

      if (job_take) begin
        tag_live[job.job.tag] <= 1'b1;
        tag_expired[job.job.tag] <= 1'b0;
        tag_started[job.job.tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      tag_ue[job.job.tag] <= job.job.ue;
      tag_harq[job.job.tag] <= job.job.desc.harq;
      tag_c[job.job.tag] <= job.job.desc.c;
      tag_deadline[job.job.tag] <= job.job.desc.deadline;
    end
  end

  // HARQ lookup at a job's first head action. A head is startable only once
  // the earlier job on its process has completed, so the stored entry is
  // final by then, and every fail record of the job is formed after this
  // action.
  logic lookup_go;
  harq_shape_t shape_in;

  ly_ram_1r1w #(
      .WIDTH($bits(harq_shape_t)),
      .DEPTH(JOBS),
      // Written while the tag is free, read once it has started
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_shape_table (
      .clk(clk),
      .rd_en(lookup_go),
      .rd_addr(started_tag_q),
      .rd_data(lookup_shape),
      .wr_en(job.valid && job.ready),
      .wr_addr(job.job.tag),
      .wr_data(shape_in)
  );

  assign shape_in.ndi = job.job.desc.ndi;
  assign shape_in.bg2 = job.job.desc.bg2;
  assign shape_in.zc = job.job.desc.zc;
  assign shape_in.c = job.job.desc.c;
  assign shape_in.ncb = job.job.desc.ncb;
  assign shape_in.sb_base = job.job.snap.sb_base[ADDR_W-1:5];
  assign shape_in.sb_offset = job.job.desc.sb_offset[31:5];
  assign shape_in.sb_format = job.job.snap.sb_format;

  assign lookup_go = started_q && !tag_started[started_tag_q];

  always_ff @(posedge clk) begin
    if (!rst_n) lookup_valid <= 1'b0;
    else lookup_valid <= lookup_go;
  end

  always_ff @(posedge clk) begin
    if (lookup_go) begin
      lookup_tag  <= started_tag_q;
      lookup_ue   <= tag_ue[started_tag_q];
      lookup_harq <= tag_harq[started_tag_q];
    end
  end

endmodule
