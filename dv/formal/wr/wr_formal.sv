// Proof harness: ly_wr_track writes the completion entries of a UE in the order its jobs came in
module wr_formal
  import ly_pkg::*;
  import ly_wr_pkg::*;
#(
    parameter int unsigned ACTIVE_UES   = 2,
    parameter int unsigned ACTIVE_TAGS  = JOBS,
    parameter int unsigned RETIRE_DEPTH = QUOTA_WR_RESULT
) (
    input logic clk,

    // Free choices of the job queue, the result sources and the port, new in every cycle
    input logic job_offer,
    input logic [UE_W-1:0] job_ue,
    input logic [TAG_W-1:0] job_tag,
    input logic [15:0] job_slot,
    input logic [31:0] job_sw_tag,
    input logic [HARQ_W-1:0] job_harq,
    input logic job_reject,
    input logic [C_W-1:0] job_c,
    input logic record_valid,
    input record_t record,
    input logic verdict_valid,
    input logic [TAG_W-1:0] verdict_tag,
    input logic verdict_ok,
    input logic other_retire,
    input retire_t other,
    input logic cpl_retire,
    input logic cpl_err,
    input logic burst_ready,
    input logic beat_ready,
    input logic [ACTIVE_UES-1:0][ADDR_W-6:0] ring_base_pick,
    input logic [ACTIVE_UES-1:0][15:0] ring_size_pick
);

  localparam int unsigned ACTIVE_W = (ACTIVE_UES > 1) ? $clog2(ACTIVE_UES) : 1;
  localparam int unsigned COUNT_W = $clog2(TAGS_PER_UE + 1);
  localparam int unsigned RETIRE_W = $clog2(RETIRE_DEPTH + 1);
  localparam int unsigned RETIRE_INDEX_W = (RETIRE_DEPTH > 1) ? $clog2(RETIRE_DEPTH) : 1;

  ly_cfg_if cfg ();
  ly_stat_if stat ();
  ly_job_if job ();
  ly_verdict_if verdict ();
  ly_tag_if tag_free ();

  logic rst_n;
  logic retire_valid;
  retire_t retire;
  logic burst_valid;
  burst_t burst;
  logic beat_valid;
  beat_t beat;
  logic end_valid;
  logic [TAG_W-1:0] end_tag;
  logic [UE_W-1:0] end_ue;
  logic [HARQ_W-1:0] end_harq;
  logic end_clean;

  ly_wr_track dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .stat(stat),
      .job(job),
      .verdict(verdict),
      .tag_free(tag_free),
      .end_valid(end_valid),
      .end_tag(end_tag),
      .end_ue(end_ue),
      .end_harq(end_harq),
      .end_clean(end_clean),
      .record_valid(record_valid),
      .record(record),
      .retire_valid(retire_valid),
      .retire(retire),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst(burst),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat(beat)
  );

  // Reset in the first cycle only
  logic [1:0] cycle = '0;
  assign rst_n = cycle != '0;

  always_ff @(posedge clk) begin
    if (cycle != '1) cycle <= cycle + 1'b1;
  end

  // Ring bases and sizes, picked by the solver in reset and held
  logic [ACTIVE_UES-1:0][ADDR_W-6:0] ring_base;
  logic [ACTIVE_UES-1:0][15:0] ring_size;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_base <= ring_base_pick;
      ring_size <= ring_size_pick;
    end
  end

  always_comb begin
    cfg.enable = 1'b1;
    cfg.cycle = '0;
    cfg.deadline_horizon = '0;
    for (int u = 0; u < UES; u++) begin
      cfg.ue_enable[u] = 1'b1;
      cfg.desc_base[u] = '0;
      cfg.desc_size[u] = '0;
      cfg.desc_prod[u] = '0;
      cfg.cpl_base[u] = (u < ACTIVE_UES) ? {ring_base[u], 5'd0} : '0;
      cfg.cpl_size[u] = (u < ACTIVE_UES) ? ring_size[u] : 16'd2;
      cfg.cpl_read[u] = '0;
      cfg.scale[u] = '0;
      cfg.weight[u] = '0;
      cfg.sb_base[u] = '0;
      cfg.sb_limit[u] = '0;
      cfg.res_base[u] = '0;
      cfg.res_limit[u] = '0;
    end
  end

  // Jobs
  always_comb begin
    job.valid = rst_n && job_offer;
    job.err = job_reject ? ERR_GRAPH : ERR_NONE;
    job.job = '0;
    job.job.tag = job_tag;
    job.job.ue = job_ue;
    job.job.slot = job_slot;
    job.job.desc.sw_tag = job_sw_tag;
    job.job.desc.harq = job_harq;
    job.job.desc.c = job_c;
  end

  assign verdict.valid = verdict_valid;
  assign verdict.tag = verdict_tag;
  assign verdict.ok = verdict_ok;

  // Port model. A completion retires only after both its burst and its beat have gone, and in the order
  // of the entries. Other retirements come at will.
  logic [TAG_W-1:0] retire_tag[RETIRE_DEPTH];
  logic [UE_W-1:0] retire_ue[RETIRE_DEPTH];
  logic [15:0] retire_slot[RETIRE_DEPTH];
  logic [RETIRE_W-1:0] retire_count;
  logic burst_take;
  logic beat_take;
  logic entry_done;
  burst_t entry_burst;
  logic cpl_go;
  logic [RETIRE_INDEX_W-1:0] retire_slot_next;

  assign burst_take = burst_valid && burst_ready;
  assign beat_take = beat_valid && beat_ready;
  assign cpl_go = cpl_retire && (retire_count != '0);
  assign retire_slot_next = RETIRE_INDEX_W'(retire_count - RETIRE_W'(cpl_go));

  always_comb begin
    retire = other;
    retire_valid = rst_n && (cpl_go || other_retire);
    if (cpl_go) begin
      retire = '0;
      retire.src = SRC_CPL;
      retire.tag = retire_tag[0];
      retire.ue = retire_ue[0];
      retire.slot = retire_slot[0];
      retire.err = cpl_err;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_count <= '0;
    end else begin
      if (cpl_go) begin
        for (int i = 0; i + 1 < RETIRE_DEPTH; i++) begin
          retire_tag[i]  <= retire_tag[i+1];
          retire_ue[i]   <= retire_ue[i+1];
          retire_slot[i] <= retire_slot[i+1];
        end
      end
      if (entry_done) begin
        retire_tag[retire_slot_next]  <= entry_burst.tag;
        retire_ue[retire_slot_next]   <= entry_burst.ue;
        retire_slot[retire_slot_next] <= entry_burst.slot;
      end
      retire_count <= retire_count + RETIRE_W'(entry_done) - RETIRE_W'(cpl_go);
    end
  end

  // Job queue rules
  logic [JOBS-1:0] held;
  logic [COUNT_W-1:0] held_count[ACTIVE_UES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      for (int u = 0; u < ACTIVE_UES; u++) held_count[u] <= '0;
    end else begin
      for (int t = 0; t < JOBS; t++) begin
        if (job.valid && job.ready && job_tag == TAG_W'(t)) held[t] <= 1'b1;
        else if (tag_free.valid && tag_free.tag == TAG_W'(t)) held[t] <= 1'b0;
      end
      for (int u = 0; u < ACTIVE_UES; u++) begin
        held_count[u] <= held_count[u] + COUNT_W'(job.valid && job.ready && job_ue == UE_W'(u)) - COUNT_W'(tag_free.valid && tag_free.ue == UE_W'(u));
      end
    end
  end

  always_comb begin
    if (job_offer) begin
      assume (32'(job_ue) < ACTIVE_UES);
      assume (32'(job_tag) < ACTIVE_TAGS);
      assume (!held[job_tag]);
      assume (!(tag_free.valid && tag_free.tag == job_tag));
      assume (held_count[job_ue] < COUNT_W'(TAGS_PER_UE));
      assume (job_c != '0);
    end
    for (int u = 0; u < ACTIVE_UES; u++) if (rst_n) assume (ring_size[u] >= 16'd2);
    if (burst_ready || beat_ready) assume (retire_count < RETIRE_W'(RETIRE_DEPTH));
    if (other_retire) assume (other.src != SRC_CPL && 32'(other.tag) < ACTIVE_TAGS);
    if (record_valid) assume (32'(record.tag) < ACTIVE_TAGS);
    if (verdict_valid) assume (32'(verdict_tag) < ACTIVE_TAGS);
  end

  // Per tag, the job's own fields as the job queue gave them
  logic [UE_W-1:0] tag_ue[JOBS];
  logic [15:0] tag_slot[JOBS];
  logic [31:0] tag_sw_tag[JOBS];
  logic [HARQ_W-1:0] tag_harq[JOBS];

  always_ff @(posedge clk) begin
    if (job.valid && job.ready) begin
      tag_harq[job_tag] <= job_harq;
      tag_ue[job_tag] <= job_ue;
      tag_slot[job_tag] <= job_slot;
      tag_sw_tag[job_tag] <= job_sw_tag;
    end
  end

  // Expected completions: tags per UE in arrival order, and each ring's next entry
  logic [TAG_W-1:0] expect_tag[ACTIVE_UES][TAGS_PER_UE];
  logic [COUNT_W-1:0] expect_count[ACTIVE_UES];
  logic [15:0] ring_index[ACTIVE_UES];

  // Rejected jobs queued behind another job of their UE, ready before their turn
  logic early[JOBS];

  always_ff @(posedge clk) begin
    if (job.valid && job.ready) early[job_tag] <= job_reject && expect_count[ACTIVE_W'(job_ue)] != '0;
  end

  // Burst and beat of the entry being written, held until both have gone
  logic burst_seen;
  burst_t burst_held;
  logic beat_seen;
  beat_t beat_held;
  beat_t entry_beat;
  logic [UE_W-1:0] entry_ue;

  assign entry_burst = burst_take ? burst : burst_held;
  assign entry_beat = beat_take ? beat : beat_held;
  assign entry_done = rst_n && (burst_seen || burst_take) && (beat_seen || beat_take);
  assign entry_ue = entry_burst.ue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_seen <= 1'b0;
      beat_seen  <= 1'b0;
      for (int u = 0; u < ACTIVE_UES; u++) begin
        expect_count[u] <= '0;
        ring_index[u]   <= '0;
      end
    end else begin
      if (entry_done) begin
        burst_seen <= 1'b0;
        beat_seen  <= 1'b0;
      end else begin
        if (burst_take) begin
          burst_seen <= 1'b1;
          burst_held <= burst;
        end
        if (beat_take) begin
          beat_seen <= 1'b1;
          beat_held <= beat;
        end
      end

      for (int u = 0; u < ACTIVE_UES; u++) begin
        logic push;
        logic pop;
        logic [COUNT_W-1:0] count;
        push  = job.valid && job.ready && job_ue == UE_W'(u);
        pop   = entry_done && entry_ue == UE_W'(u);
        count = expect_count[u];
        if (pop) begin
          for (int i = 0; i + 1 < TAGS_PER_UE; i++) expect_tag[u][i] <= expect_tag[u][i+1];
          count = count - 1'b1;
          ring_index[u] <= (ring_index[u] + 16'd1 >= ring_size[u]) ? '0 : ring_index[u] + 16'd1;
        end
        if (push) begin
          expect_tag[u][count[1:0]] <= job_tag;
          count = count + 1'b1;
        end
        expect_count[u] <= count;
      end
    end
  end

  // Every entry is the next job of its UE, at the UE's next ring position
  logic [ TAG_W-1:0] head_tag;
  logic [ADDR_W-1:0] expect_addr;

  assign head_tag = expect_tag[ACTIVE_W'(entry_ue)][0];
  assign expect_addr = {ring_base[ACTIVE_W'(entry_ue)] + (ADDR_W - 5)'(ring_index[ACTIVE_W'(entry_ue)]), 5'd0};

  always @(posedge clk) begin
    if (rst_n) begin
      assert (!(burst_seen && burst_take));
      assert (!(beat_seen && beat_take));
      if (entry_done) begin
        assert (32'(entry_ue) < ACTIVE_UES);
        assert (expect_count[ACTIVE_W'(entry_ue)] != '0);
        assert (entry_burst.tag == head_tag);
        assert (entry_burst.slot == tag_slot[head_tag]);
        assert (entry_burst.addr == expect_addr);
        assert (entry_beat.data[31:0] == tag_sw_tag[head_tag]);
        assert (entry_beat.data[63:48] == tag_slot[head_tag]);
      end
      cover (entry_done && entry_ue == 1 && ring_index[1] == 16'd1);
      cover (entry_done && entry_ue == 1 && expect_count[0] == 3'd3);
      cover (entry_done && early[head_tag]);
    end
  end

  // Induction invariants. They tie the tracker's order queues, tag flags, job RAM and entry build to
  // the expected queues above, so that k-induction closes.
  localparam int unsigned ORDER_W = $clog2(TAGS_PER_UE);

  // States of the tracker's entry build
  localparam logic [2:0] BUILD_IDLE = 3'd0;
  localparam logic [2:0] BUILD_FETCH = 3'd1;
  localparam logic [2:0] BUILD_READ = 3'd2;
  localparam logic [2:0] BUILD_ADDRESS = 3'd3;
  localparam logic [2:0] BUILD_SEND = 3'd4;

  function automatic logic [15:0] ring_next(input logic [15:0] index, input logic [15:0] size);
    return (index + 16'd1 >= size) ? '0 : index + 16'd1;
  endfunction

  logic [RETIRE_W-1:0] retire_of[ACTIVE_UES];
  logic [RETIRE_INDEX_W-1:0] retire_at[ACTIVE_UES];
  logic queued[JOBS];
  logic retiring[JOBS];
  logic building;
  logic [2:0] build_state;

  assign build_state = 3'(dut.build_state);
  assign building = build_state != BUILD_IDLE;

  always_comb begin
    for (int u = 0; u < ACTIVE_UES; u++) begin
      retire_of[u] = '0;
      retire_at[u] = '0;
      for (int i = 0; i < RETIRE_DEPTH; i++) begin
        if (RETIRE_W'(i) < retire_count && retire_ue[i] == UE_W'(u)) begin
          retire_of[u] = retire_of[u] + 1'b1;
          retire_at[u] = RETIRE_INDEX_W'(i);
        end
      end
    end
    for (int t = 0; t < JOBS; t++) begin
      queued[t]   = 1'b0;
      retiring[t] = 1'b0;
      for (int u = 0; u < ACTIVE_UES; u++) begin
        for (int k = 0; k < TAGS_PER_UE; k++) begin
          if (COUNT_W'(k) < expect_count[u] && expect_tag[u][k] == TAG_W'(t)) queued[t] = 1'b1;
        end
      end
      for (int i = 0; i < RETIRE_DEPTH; i++) begin
        if (RETIRE_W'(i) < retire_count && retire_tag[i] == TAG_W'(t)) retiring[t] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (retire_count <= RETIRE_W'(RETIRE_DEPTH));
      for (int u = ACTIVE_UES; u < UES; u++) assert (dut.order_count[u] == '0);

      // Order queues against the expected ones, with at most one entry of a UE awaiting retirement
      for (int u = 0; u < ACTIVE_UES; u++) begin
        assert (retire_of[u] <= 1);
        assert (32'(expect_count[u]) + 32'(retire_of[u]) <= TAGS_PER_UE);
        assert (32'(dut.order_count[u]) == 32'(expect_count[u]) + 32'(retire_of[u]));
        assert (32'(held_count[u]) == 32'(dut.order_count[u]) + 32'(tag_free.valid && tag_free.ue == UE_W'(u)));
        if (retire_of[u] != '0) begin
          assert (dut.order[u][dut.order_head[u]] == retire_tag[retire_at[u]]);
          for (int k = 0; k + 1 < TAGS_PER_UE; k++) begin
            if (COUNT_W'(k) < expect_count[u]) assert (dut.order[u][ORDER_W'(dut.order_head[u]+ORDER_W'(k+1))] == expect_tag[u][k]);
          end
          assert (ring_index[u] == ring_next(dut.cpl_idx[u], ring_size[u]));
        end else begin
          for (int k = 0; k < TAGS_PER_UE; k++) begin
            if (COUNT_W'(k) < expect_count[u]) assert (dut.order[u][ORDER_W'(dut.order_head[u]+ORDER_W'(k))] == expect_tag[u][k]);
          end
          assert (ring_index[u] == dut.cpl_idx[u]);
        end
        assert (ring_index[u] < ring_size[u]);
        assert (dut.cpl_idx[u] < ring_size[u]);
        for (int k = 0; k < TAGS_PER_UE; k++) begin
          if (COUNT_W'(k) < expect_count[u]) assert (tag_ue[expect_tag[u][k]] == UE_W'(u));
        end
      end

      // Each tag sits in one place at most
      for (int u = 0; u < ACTIVE_UES; u++) begin
        for (int k = 0; k < TAGS_PER_UE; k++) begin
          for (int v = 0; v < ACTIVE_UES; v++) begin
            for (int j = 0; j < TAGS_PER_UE; j++) begin
              if ((u != v || k != j) && COUNT_W'(k) < expect_count[u] && COUNT_W'(j) < expect_count[v]) assert (expect_tag[u][k] != expect_tag[v][j]);
            end
          end
          for (int i = 0; i < RETIRE_DEPTH; i++) begin
            if (COUNT_W'(k) < expect_count[u] && RETIRE_W'(i) < retire_count) assert (expect_tag[u][k] != retire_tag[i]);
          end
        end
      end
      for (int i = 0; i < RETIRE_DEPTH; i++) begin
        for (int j = i + 1; j < RETIRE_DEPTH; j++) begin
          if (RETIRE_W'(j) < retire_count) assert (retire_tag[i] != retire_tag[j]);
        end
      end
      for (int i = 0; i < RETIRE_DEPTH; i++) begin
        if (RETIRE_W'(i) < retire_count) begin
          assert (retire_ue[i] == tag_ue[retire_tag[i]]);
          assert (retire_slot[i] == tag_slot[retire_tag[i]]);
          assert (32'(retire_ue[i]) < ACTIVE_UES);
        end
      end

      // Tag flags
      if (tag_free.valid) begin
        assert (32'(tag_free.tag) < ACTIVE_TAGS);
        assert (!dut.live[tag_free.tag]);
        assert (tag_free.ue == tag_ue[tag_free.tag]);
        assert (32'(tag_free.ue) < ACTIVE_UES);
      end
      for (int t = 0; t < JOBS; t++) begin
        logic head;
        head = dut.order[tag_ue[t]][dut.order_head[tag_ue[t]]] == TAG_W'(t);
        assert (dut.live[t] == (queued[t] || retiring[t]));
        assert (held[t] == (dut.live[t] || (tag_free.valid && tag_free.tag == TAG_W'(t))));
        assert (dut.is_head[t] == (dut.live[t] && head));
        assert ((dut.live[t] && dut.issued[t]) == ((building && dut.picked == TAG_W'(t)) || retiring[t]));
        if (dut.ready_tags[t]) begin
          assert (dut.live[t] && dut.is_head[t]);
          assert (!dut.issued[t] || (build_state == BUILD_FETCH && dut.picked == TAG_W'(t)));
        end
        if (dut.live[t]) assert (dut.u_job_ram.mem[t] == {tag_sw_tag[t], tag_slot[t], tag_harq[t], tag_ue[t]});
        if (t >= ACTIVE_TAGS) assert (!held[t]);
      end

      // Entry build
      if (building) begin
        assert (32'(dut.picked) < ACTIVE_TAGS);
        assert (dut.live[dut.picked] && dut.is_head[dut.picked] && !retiring[dut.picked]);
        assert (32'(tag_ue[dut.picked]) < ACTIVE_UES);
        assert (expect_count[ACTIVE_W'(tag_ue[dut.picked])] != '0);
        assert (expect_tag[ACTIVE_W'(tag_ue[dut.picked])][0] == dut.picked);
      end
      if (build_state == BUILD_READ) assert (dut.fields == {tag_sw_tag[dut.picked], tag_slot[dut.picked], tag_harq[dut.picked], tag_ue[dut.picked]});
      if (build_state == BUILD_ADDRESS || build_state == BUILD_SEND) begin
        assert (dut.build_ue == tag_ue[dut.picked]);
        assert (dut.build_slot == tag_slot[dut.picked]);
        assert (dut.entry[31:0] == tag_sw_tag[dut.picked]);
        assert (dut.entry[63:48] == tag_slot[dut.picked]);
      end
      // The job end names the job being built, with its own UE and process
      assert (end_valid == (build_state == BUILD_ADDRESS && !dut.rejected[dut.picked]));
      if (end_valid) assert (end_tag == dut.picked && end_ue == tag_ue[end_tag] && end_harq == tag_harq[end_tag]);
      if (build_state == BUILD_SEND) begin
        assert (dut.burst_pending || dut.beat_pending);
        assert (dut.entry_addr == {ring_base[ACTIVE_W'(dut.build_ue)] + (ADDR_W - 5)'(dut.cpl_idx[ACTIVE_W'(dut.build_ue)]), 5'd0});
      end
      assert (burst_seen == (build_state == BUILD_SEND && !dut.burst_pending));
      assert (beat_seen == (build_state == BUILD_SEND && !dut.beat_pending));
      if (burst_seen) assert (burst_held == burst);
      if (beat_seen) assert (beat_held == beat);
    end
  end

endmodule
