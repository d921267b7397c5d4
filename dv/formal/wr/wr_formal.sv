// Proof harness: ly_wr_track writes the completion entries of a UE in the order its jobs came in, with the
// result arbiter of two slices in front of its status records
module wr_formal
  import ly_pkg::*;
  import ly_wr_pkg::*;
#(
    parameter int unsigned ACTIVE_UES   = 2,
    parameter int unsigned ACTIVE_TAGS  = JOBS,
    parameter int unsigned RETIRE_DEPTH = QUOTA_WR_RESULT,
    parameter int unsigned SLICES = 2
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
    input logic job_uci,
    input logic uci_drained,
    input logic uci_complete,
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
    input logic [ACTIVE_UES-1:0][15:0] ring_size_pick,

    // Free choices of the two slices' unloaders and of the result path's sinks
    input logic res_valid[SLICES],
    input logic [TAG_W-1:0] res_tag[SLICES],
    input logic [UE_W-1:0] res_ue[SLICES],
    input logic [C_W-1:0] res_cb[SLICES],
    input logic res_loaded[SLICES],
    input cb_result_t res_result[SLICES],
    input logic hd_valid[SLICES],
    input logic [TAG_W-1:0] hd_tag[SLICES],
    input logic [UE_W-1:0] hd_ue[SLICES],
    input logic [C_W-1:0] hd_cb[SLICES],
    input logic [BEAT_BYTES-1:0][7:0] hd_data[SLICES],
    input logic [$clog2(BEAT_BYTES+1)-1:0] hd_bytes[SLICES],
    input logic hd_last[SLICES],
    input logic pcrc_valid[SLICES],
    input logic [TAG_W-1:0] pcrc_tag[SLICES],
    input logic [C_W-1:0] pcrc_cb[SLICES],
    input logic [C_W-1:0] pcrc_c[SLICES],
    input logic [K_W-1:0] pcrc_payload_bits[SLICES],
    input logic pcrc_tbcrc24[SLICES],
    input logic [23:0] pcrc_crc[SLICES],
    input logic [UE_W-1:0] open_ue[SLICES],
    input logic result_ready,
    input logic hd_ready,
    input logic pcrc_ready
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
  ly_result_if result ();
  ly_hd_if hd ();
  ly_pcrc_if pcrc ();
  ly_ucitag_if uci_tag ();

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
  logic record_in_valid;
  record_t record_in;
  logic res_ready[SLICES];
  logic hd_ready_slice[SLICES];
  logic pcrc_ready_slice[SLICES];

  // Decoded results reach the tracker through the arbiter. Records from the
  // scheduler's fail path stay free in the other cycles.
  ly_result_mux #(
      .SLICES(SLICES)
  ) u_mux (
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
      .hd_ready(hd_ready_slice),
      .hd_tag(hd_tag),
      .hd_ue(hd_ue),
      .hd_cb(hd_cb),
      .hd_data(hd_data),
      .hd_bytes(hd_bytes),
      .hd_last(hd_last),
      .pcrc_valid(pcrc_valid),
      .pcrc_ready(pcrc_ready_slice),
      .pcrc_tag(pcrc_tag),
      .pcrc_cb(pcrc_cb),
      .pcrc_c(pcrc_c),
      .pcrc_payload_bits(pcrc_payload_bits),
      .pcrc_tbcrc24(pcrc_tbcrc24),
      .pcrc_crc(pcrc_crc),
      .result(result),
      .hd(hd),
      .pcrc(pcrc)
  );

  assign result.ready = result_ready;
  assign hd.ready = hd_ready;
  assign pcrc.ready = pcrc_ready;

  always_comb begin
    record_in_valid = record_valid || (result.valid && result.ready);
    record_in = record;
    if (result.valid && result.ready) begin
      record_in = '0;
      record_in.tag = result.tag;
      record_in.cb = result.cb;
      record_in.decoded = result.loaded;
      record_in.pass = result.result.pass;
      record_in.crc24b_ok = result.result.crc24b_ok;
      record_in.combined = result.result.combined;
      record_in.flush_warn = result.result.flush_warn;
      record_in.iterations = result.result.iterations;
      record_in.syndrome = result.result.syndrome;
      record_in.error = result.result.error;
    end
  end

  ly_wr_track dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .stat(stat),
      .job(job),
      .verdict(verdict),
      .tag_free(tag_free),
      .uci_tag(uci_tag),
      .end_valid(end_valid),
      .end_tag(end_tag),
      .end_ue(end_ue),
      .end_harq(end_harq),
      .end_clean(end_clean),
      .record_valid(record_in_valid),
      .record(record_in),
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
    job.job.desc.uci = job_uci;
  end

  // The UCI unit's answers are free, so a UCI job's build can be given up in any cycle
  assign uci_tag.drained = uci_drained;
  assign uci_tag.complete = uci_complete;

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
    if (record_in_valid) assume (32'(record_in.tag) < ACTIVE_TAGS);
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
      cover (dut.uci_retry && dut.is_head[dut.picked]);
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

  // Result arbiter. Each slice sends one code block at a time as its unloader
  // does: items hold until taken, every item of a block carries the block's tag,
  // CB and UE, each stream ends once (the data at its last beat), and the next
  // block starts only after all three have gone.
  localparam int unsigned SELECT_W = (SLICES > 1) ? $clog2(SLICES) : 1;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [C_W-1:0] cb;
    logic loaded;
    cb_result_t result;
  } res_item_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [C_W-1:0] cb;
    logic [BEAT_BYTES-1:0][7:0] data;
    logic [$clog2(BEAT_BYTES+1)-1:0] bytes;
    logic last;
  } hd_item_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [C_W-1:0] cb;
    logic [C_W-1:0] c;
    logic [K_W-1:0] payload_bits;
    logic tbcrc24;
    logic [23:0] crc;
  } pcrc_item_t;

  res_item_t res_in[SLICES];
  hd_item_t hd_in[SLICES];
  pcrc_item_t pcrc_in[SLICES];
  res_item_t res_out;
  hd_item_t hd_out;
  pcrc_item_t pcrc_out;
  logic [SLICES-1:0] res_fire;
  logic [SLICES-1:0] hd_fire;
  logic [SLICES-1:0] pcrc_fire;
  logic [SLICES-1:0] any_fire;
  logic [SLICES-1:0] shows;
  logic res_out_fire;
  logic hd_out_fire;
  logic pcrc_out_fire;

  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      res_in[s] = '{res_tag[s], res_ue[s], res_cb[s], res_loaded[s], res_result[s]};
      hd_in[s] = '{hd_tag[s], hd_ue[s], hd_cb[s], hd_data[s], hd_bytes[s], hd_last[s]};
      pcrc_in[s] = '{pcrc_tag[s], pcrc_cb[s], pcrc_c[s], pcrc_payload_bits[s], pcrc_tbcrc24[s], pcrc_crc[s]};
      res_fire[s] = res_valid[s] && res_ready[s];
      hd_fire[s] = hd_valid[s] && hd_ready_slice[s];
      pcrc_fire[s] = pcrc_valid[s] && pcrc_ready_slice[s];
      any_fire[s] = res_fire[s] || hd_fire[s] || pcrc_fire[s];
      shows[s] = res_valid[s] || hd_valid[s] || pcrc_valid[s];
    end
    res_out = '{result.tag, result.ue, result.cb, result.loaded, result.result};
    hd_out = '{hd.tag, hd.ue, hd.cb, hd.data, hd.bytes, hd.last};
    pcrc_out = '{pcrc.tag, pcrc.cb, pcrc.c, pcrc.payload_bits, pcrc.tbcrc24, pcrc.crc};
  end

  assign res_out_fire = result.valid && result.ready;
  assign hd_out_fire = hd.valid && hd.ready;
  assign pcrc_out_fire = pcrc.valid && pcrc.ready;

  // Each slice's block and its items waiting to be taken
  logic slice_open[SLICES];
  logic [TAG_W-1:0] slice_tag[SLICES];
  logic [UE_W-1:0] slice_ue[SLICES];
  logic [C_W-1:0] slice_cb[SLICES];
  logic slice_hd_done[SLICES];
  logic slice_res_done[SLICES];
  logic slice_pcrc_done[SLICES];
  logic slice_end[SLICES];
  logic res_held[SLICES];
  logic hd_held[SLICES];
  logic pcrc_held[SLICES];
  res_item_t res_kept[SLICES];
  hd_item_t hd_kept[SLICES];
  pcrc_item_t pcrc_kept[SLICES];

  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      slice_end[s] = (slice_hd_done[s] || (hd_fire[s] && hd_last[s])) && (slice_res_done[s] || res_fire[s])
          && (slice_pcrc_done[s] || pcrc_fire[s]);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLICES; s++) begin
      if (!rst_n) begin
        slice_open[s] <= 1'b0;
        slice_hd_done[s] <= 1'b0;
        slice_res_done[s] <= 1'b0;
        slice_pcrc_done[s] <= 1'b0;
        res_held[s] <= 1'b0;
        hd_held[s] <= 1'b0;
        pcrc_held[s] <= 1'b0;
      end else begin
        if (slice_end[s]) begin
          slice_open[s] <= 1'b0;
          slice_hd_done[s] <= 1'b0;
          slice_res_done[s] <= 1'b0;
          slice_pcrc_done[s] <= 1'b0;
        end else if (shows[s]) begin
          slice_open[s] <= 1'b1;
          if (hd_fire[s] && hd_last[s]) slice_hd_done[s] <= 1'b1;
          if (res_fire[s]) slice_res_done[s] <= 1'b1;
          if (pcrc_fire[s]) slice_pcrc_done[s] <= 1'b1;
        end
        res_held[s] <= res_valid[s] && !res_ready[s];
        hd_held[s] <= hd_valid[s] && !hd_ready_slice[s];
        pcrc_held[s] <= pcrc_valid[s] && !pcrc_ready_slice[s];
      end
      if (!slice_open[s] && shows[s]) begin
        slice_tag[s] <= res_valid[s] ? res_tag[s] : (hd_valid[s] ? hd_tag[s] : pcrc_tag[s]);
        slice_cb[s] <= res_valid[s] ? res_cb[s] : (hd_valid[s] ? hd_cb[s] : pcrc_cb[s]);
        slice_ue[s] <= open_ue[s];
      end
      res_kept[s]  <= res_in[s];
      hd_kept[s]   <= hd_in[s];
      pcrc_kept[s] <= pcrc_in[s];
    end
  end

  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      logic [TAG_W-1:0] tag;
      logic [UE_W-1:0] ue;
      logic [C_W-1:0] cb;
      tag = slice_open[s] ? slice_tag[s] : (res_valid[s] ? res_tag[s] : (hd_valid[s] ? hd_tag[s] : pcrc_tag[s]));
      cb = slice_open[s] ? slice_cb[s] : (res_valid[s] ? res_cb[s] : (hd_valid[s] ? hd_cb[s] : pcrc_cb[s]));
      ue = slice_open[s] ? slice_ue[s] : open_ue[s];
      if (!rst_n) assume (!shows[s]);
      if (res_held[s]) assume (res_valid[s] && res_in[s] == res_kept[s]);
      if (hd_held[s]) assume (hd_valid[s] && hd_in[s] == hd_kept[s]);
      if (pcrc_held[s]) assume (pcrc_valid[s] && pcrc_in[s] == pcrc_kept[s]);
      if (res_valid[s]) assume (!slice_res_done[s] && res_tag[s] == tag && res_cb[s] == cb && res_ue[s] == ue && 32'(res_tag[s]) < ACTIVE_TAGS);
      if (hd_valid[s]) assume (!slice_hd_done[s] && hd_tag[s] == tag && hd_cb[s] == cb && hd_ue[s] == ue);
      if (pcrc_valid[s]) assume (!slice_pcrc_done[s] && pcrc_tag[s] == tag && pcrc_cb[s] == cb);
    end
  end

  // Code block on the output, from its first item taken to its last
  logic block_active;
  logic [SELECT_W-1:0] block_slice;
  logic [TAG_W-1:0] block_tag;
  logic [C_W-1:0] block_cb;
  logic block_hd_done;
  logic block_res_done;
  logic block_pcrc_done;
  logic block_start;
  logic block_end;
  logic [SELECT_W-1:0] fire_slice;
  logic [SELECT_W-1:0] last_slice;
  logic [1:0] passed_over[SLICES];
  logic out_res_held;
  logic out_hd_held;
  logic out_pcrc_held;
  res_item_t out_res_kept;
  hd_item_t out_hd_kept;
  pcrc_item_t out_pcrc_kept;

  always_comb begin
    fire_slice = '0;
    for (int s = 0; s < SLICES; s++) if (any_fire[s]) fire_slice = SELECT_W'(s);
  end

  assign block_start = !block_active && any_fire != '0;
  assign block_end = (block_active || block_start) && (block_hd_done || (hd_out_fire && hd.last)) && (block_res_done || res_out_fire)
      && (block_pcrc_done || pcrc_out_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_active <= 1'b0;
      block_hd_done <= 1'b0;
      block_res_done <= 1'b0;
      block_pcrc_done <= 1'b0;
      last_slice <= SELECT_W'(SLICES - 1);
      out_res_held <= 1'b0;
      out_hd_held <= 1'b0;
      out_pcrc_held <= 1'b0;
      for (int s = 0; s < SLICES; s++) passed_over[s] <= '0;
    end else begin
      if (block_end) begin
        block_active <= 1'b0;
        block_hd_done <= 1'b0;
        block_res_done <= 1'b0;
        block_pcrc_done <= 1'b0;
        last_slice <= block_start ? fire_slice : block_slice;
      end else begin
        if (block_start) block_active <= 1'b1;
        if (hd_out_fire && hd.last) block_hd_done <= 1'b1;
        if (res_out_fire) block_res_done <= 1'b1;
        if (pcrc_out_fire) block_pcrc_done <= 1'b1;
      end
      for (int s = 0; s < SLICES; s++) begin
        if (block_start && fire_slice == SELECT_W'(s)) passed_over[s] <= '0;
        else if (block_end && block_slice != SELECT_W'(s) && shows[s] && passed_over[s] != '1) passed_over[s] <= passed_over[s] + 1'b1;
      end
      out_res_held <= result.valid && !result.ready;
      out_hd_held <= hd.valid && !hd.ready;
      out_pcrc_held <= pcrc.valid && !pcrc.ready;
    end
    if (block_start) begin
      block_slice <= fire_slice;
      block_tag <= res_out_fire ? result.tag : (hd_out_fire ? hd.tag : pcrc.tag);
      block_cb <= res_out_fire ? result.cb : (hd_out_fire ? hd.cb : pcrc.cb);
    end
    out_res_kept <= res_out;
    out_hd_kept <= hd_out;
    out_pcrc_kept <= pcrc_out;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Items move one for one and whole
      assert ((res_fire & (res_fire - 1'b1)) == '0 && res_out_fire == (res_fire != '0));
      assert ((hd_fire & (hd_fire - 1'b1)) == '0 && hd_out_fire == (hd_fire != '0));
      assert ((pcrc_fire & (pcrc_fire - 1'b1)) == '0 && pcrc_out_fire == (pcrc_fire != '0));
      for (int s = 0; s < SLICES; s++) begin
        if (res_fire[s]) assert (res_out == res_in[s]);
        if (hd_fire[s]) assert (hd_out == hd_in[s]);
        if (pcrc_fire[s]) assert (pcrc_out == pcrc_in[s]);
      end

      // An offered item stays until taken
      if (out_res_held) assert (result.valid && res_out == out_res_kept);
      if (out_hd_held) assert (hd.valid && hd_out == out_hd_kept);
      if (out_pcrc_held) assert (pcrc.valid && pcrc_out == out_pcrc_kept);

      // Whole blocks: while one holds the output, only its slice moves and only its items show
      if (block_active) begin
        assert (any_fire == '0 || any_fire == (SLICES'(1) << block_slice));
        if (result.valid) assert (!block_res_done && result.tag == block_tag && result.cb == block_cb);
        if (hd.valid) assert (!block_hd_done && hd.tag == block_tag && hd.cb == block_cb);
        if (pcrc.valid) assert (!block_pcrc_done && pcrc.tag == block_tag && pcrc.cb == block_cb);
      end

      // Round-robin: a waiting slice is served after at most one block of another
      for (int s = 0; s < SLICES; s++) assert (32'(passed_over[s]) < SLICES);

      cover (block_start && passed_over[fire_slice] != '0 && shows[~fire_slice]);
    end
  end

  // Induction invariants of the arbiter against the blocks above
  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_mux.g_arbiter.previous == last_slice);
      if (block_active) begin
        assert (u_mux.g_arbiter.active && u_mux.g_arbiter.owner == block_slice);
        assert (slice_open[block_slice] && slice_tag[block_slice] == block_tag && slice_cb[block_slice] == block_cb);
        assert (u_mux.g_arbiter.hd_done == block_hd_done && slice_hd_done[block_slice] == block_hd_done);
        assert (u_mux.g_arbiter.result_done == block_res_done && slice_res_done[block_slice] == block_res_done);
        assert (u_mux.g_arbiter.pcrc_done == block_pcrc_done && slice_pcrc_done[block_slice] == block_pcrc_done);
      end else begin
        assert (!u_mux.g_arbiter.hd_done && !u_mux.g_arbiter.result_done && !u_mux.g_arbiter.pcrc_done);
        assert (!block_hd_done && !block_res_done && !block_pcrc_done);
        if (u_mux.g_arbiter.active) assert (shows[u_mux.g_arbiter.owner]);
      end
      for (int s = 0; s < SLICES; s++) begin
        if (!(block_active && block_slice == SELECT_W'(s))) begin
          assert (!slice_hd_done[s] && !slice_res_done[s] && !slice_pcrc_done[s]);
        end
        if (res_held[s] || hd_held[s] || pcrc_held[s]) assert (slice_open[s]);
        if (passed_over[s] != '0) begin
          assert (last_slice != SELECT_W'(s) && shows[s] && !block_active);
          assert (!u_mux.g_arbiter.active || u_mux.g_arbiter.owner == SELECT_W'(s));
        end
      end
      if (out_res_held || out_hd_held || out_pcrc_held) assert (u_mux.g_arbiter.active);
    end
  end

endmodule
