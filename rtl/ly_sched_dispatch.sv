// Scheduler dispatch: picks the next UE for a free staging buffer, commits it
// a cycle later after checking it again, reads the job table and builds the
// code-block record. The pick takes the lowest key present, UEs in credit and
// then those holding the least, and round-robin among the UEs with that key.
// An evicted 4-bit block of new data goes ahead of its UE's next code block,
// with its pool record and start cursor, so that it is loaded again from its
// LLRs.
module ly_sched_dispatch
  import ly_pkg::*;
  import ly_uci_pkg::uci_cursor_t;
#(
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned KEY_W = COUNT_W + 1,
    parameter int unsigned RELOADS = CTX_ALL
) (
    input logic clk,
    input logic rst_n,

    input logic [KEY_W-1:0] key_q[UES],
    input logic eligible_q[UES],
    input logic head_ready[UES],
    input logic head_scan[UES],
    input logic head_expire_q,
    // Only the checker reads the current states
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] buf_state_bits[STAGE_BUFFERS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [2:0] buf_next_bits[STAGE_BUFFERS],
    input logic [UE_W-1:0] buf_ue[STAGE_BUFFERS],
    input logic pool_valid[RELOADS],
    input logic [UE_W-1:0] pool_ue[RELOADS],
    input logic pool_refill[RELOADS],
    input logic pool_expired[RELOADS],
    input cb_t pool_rec[RELOADS],
    input uci_cursor_t pool_cursor[RELOADS],
    input logic release_valid[ENGINES],
    input logic release_evicted[ENGINES],
    input logic [UE_W-1:0] release_ue[ENGINES],
    input logic any_free_buf,
    input logic [BUF_W-1:0] free_buf,

    output logic commit_try,
    output logic commit,
    output logic commit_refill,
    output logic [GCTX_W-1:0] refill_pool,
    output logic [UE_W-1:0] commit_ue,
    input logic [C_W-1:0] commit_cb,
    input desc_t table_desc,
    input ue_snap_t table_snap,
    input logic [TAG_W-1:0] table_tag,
    input logic [UE_W-1:0] table_ue,

    output logic build_valid,
    output cb_t build_cb,
    output logic [BUF_W-1:0] build_buf,
    output uci_cursor_t refill_cursor,
    output logic dispatch_take,
    ly_cb_if.src dispatch
);

  localparam int unsigned BUILD_STAGES = 3;
  localparam logic [2:0] BUF_FREE = 3'd0;
  localparam logic [2:0] BUF_PHASE2 = 3'd4;

  //--------------------------------------------------------------------------
  // Pick over two cycles: the lowest key present, then a round-robin scan of
  // the UEs with that key
  //--------------------------------------------------------------------------
  logic [UE_W-1:0] rr_next;
  logic [KEY_W-1:0] best_key_q;
  logic pick;
  logic [UE_W-1:0] pick_ue;
  logic dispatch_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_key_q <= '1;
    end else begin
      logic [(1<<KEY_W)-1:0] present;
      present = '0;
      for (int u = 0; u < UES; u++) if (eligible_q[u]) present[key_q[u]] = 1'b1;
      best_key_q <= '1;
      for (int k = (1 << KEY_W) - 1; k >= 0; k--) if (present[k]) best_key_q <= KEY_W'(k);
    end
  end

  // Lowest set bit of a UE vector, searched as a tree so that the pick's depth
  // grows with the log of the UE count, not with the count
  localparam int unsigned LEAVES = 1 << UE_W;

  function automatic logic [UE_W:0] lowest_set(input logic [UES-1:0] bits);
    logic [LEAVES-1:0] padded;
    logic found[1:2*LEAVES-1];
    logic [UE_W-1:0] index[1:2*LEAVES-1];
    padded = LEAVES'(bits);
    for (int n = 0; n < LEAVES; n++) begin
      found[LEAVES+n] = padded[n];
      index[LEAVES+n] = UE_W'(n);
    end
    for (int n = LEAVES - 1; n >= 1; n--) begin
      found[n] = found[2*n] || found[2*n+1];
      index[n] = found[2*n] ? index[2*n] : index[2*n+1];
    end
    return {found[1], index[1]};
  endfunction

  always_comb begin
    logic [UES-1:0] match;
    logic [UES-1:0] upper;
    logic found_high;
    logic found_low;
    logic [UE_W-1:0] high_ue;
    logic [UE_W-1:0] low_ue;
    for (int u = 0; u < UES; u++) begin
      match[u] = eligible_q[u] && (key_q[u] == best_key_q);
      upper[u] = match[u] && (UE_W'(u) >= rr_next);
    end
    {found_high, high_ue} = lowest_set(upper);
    {found_low, low_ue} = lowest_set(match);
    pick_ue = found_high ? high_ue : low_ue;
    pick = found_low && !dispatch_busy && any_free_buf;
  end

  //--------------------------------------------------------------------------
  // Commit, one cycle after the pick
  //--------------------------------------------------------------------------
  logic commit_q;
  logic read_q;
  logic [C_W-1:0] read_cb_q;
  logic [BUF_W-1:0] read_buf_q;
  logic [BUF_W-1:0] build_stage_buf[BUILD_STAGES];
  logic build_busy[BUILD_STAGES];
  logic dispatch_valid_q;
  cb_t dispatch_cb_q;
  logic [BUF_W-1:0] dispatch_buf_q;

  // Pool summary of the picked UE, worked out in the pick cycle. A pool entry
  // that reloads from its soft buffer holds the UE back, and a refill goes
  // first. An eviction that writes the pool in the pick cycle holds the UE
  // too, so the commit sees the same pool as a search of its own cycle would.
  // The buffer check reads the buffers' states of the commit cycle, which the
  // pick cycle already knows, because no commit can change them in between.
  // It allows at most one buffer of the UE, in phase 2.
  logic pick_refill;
  logic [RELOADS-1:0] pick_refill_sel;
  logic [RELOADS-1:0] pick_refill_other;
  logic [GCTX_W-1:0] pick_refill_pool;
  logic pick_hold;
  logic pick_buffers_ok;

  always_comb begin
    pick_refill = 1'b0;
    pick_refill_sel = '0;
    pick_refill_other = '0;
    pick_refill_pool = '0;
    pick_hold = 1'b0;
    for (int r = RELOADS - 1; r >= 0; r--) begin
      if (pool_valid[r] && pool_ue[r] == pick_ue) begin
        if (pool_refill[r] && !pool_expired[r]) begin
          pick_refill_other = pick_refill_other | pick_refill_sel;
          pick_refill = 1'b1;
          pick_refill_sel = RELOADS'(1) << r;
          pick_refill_pool = GCTX_W'(r);
        end else begin
          pick_hold = 1'b1;
        end
      end
    end
    for (int e = 0; e < ENGINES; e++) if (release_valid[e] && release_evicted[e] && release_ue[e] == pick_ue) pick_hold = 1'b1;
  end

  always_comb begin
    logic busy_other;
    logic phase2_seen;
    busy_other  = 1'b0;
    phase2_seen = 1'b0;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (buf_ue[b] == pick_ue && buf_next_bits[b] != BUF_FREE) begin
        if (buf_next_bits[b] == BUF_PHASE2 && !phase2_seen) phase2_seen = 1'b1;
        else busy_other = 1'b1;
      end
    end
    pick_buffers_ok = !busy_other;
  end

  logic refill_found_q;
  logic [RELOADS-1:0] refill_sel_q;
  logic [RELOADS-1:0] refill_other_q;
  logic [GCTX_W-1:0] refill_pool_q;
  logic hold_q;
  logic ready_q;
  logic scan_q;
  logic buffers_ok_q;

  always_ff @(posedge clk) begin
    if (pick) begin
      refill_found_q <= pick_refill;
      refill_sel_q <= pick_refill_sel;
      refill_other_q <= pick_refill_other;
      refill_pool_q <= pick_refill_pool;
      hold_q <= pick_hold;
      ready_q <= head_ready[pick_ue];
      scan_q <= head_scan[pick_ue];
      buffers_ok_q <= pick_buffers_ok;
    end
  end

  // Commit checks on registered state only. A refill whose entry was taken,
  // flushed or expired since the pick, or beside another entry of its UE that
  // expired, waits for the next pick. A buffer that was free at the pick is
  // still free, since only a commit takes one.
  logic refill_ok;

  always_comb begin
    refill_ok = 1'b0;
    for (int r = 0; r < RELOADS; r++) if (refill_sel_q[r] && pool_valid[r] && !pool_expired[r]) refill_ok = 1'b1;
    for (int r = 0; r < RELOADS; r++) if (refill_other_q[r] && pool_valid[r] && pool_expired[r]) refill_ok = 1'b0;
    commit = commit_q && !hold_q && (refill_found_q ? refill_ok : ready_q && !(scan_q && head_expire_q)) && buffers_ok_q;
  end

  assign commit_refill = refill_found_q;
  assign refill_pool = refill_pool_q;

  assign commit_try = commit_q;
  assign dispatch_busy = commit_q || read_q || build_busy[0] || build_busy[1] || build_busy[2] || dispatch_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      read_q   <= 1'b0;
      for (int i = 0; i < BUILD_STAGES; i++) build_busy[i] <= 1'b0;
      dispatch_valid_q <= 1'b0;
      rr_next <= '0;
    end else begin
      commit_q <= pick;
      read_q <= commit;
      build_busy[0] <= read_q;
      build_busy[1] <= build_busy[0];
      build_busy[2] <= build_busy[1];
      if (build_valid) dispatch_valid_q <= 1'b1;
      else if (dispatch.ready) dispatch_valid_q <= 1'b0;
      // The pointer moves on commits only, so a dropped commit keeps its UE's
      // turn. It is loaded a cycle late from read_q, while dispatch_busy still
      // holds the next pick and commit_ue still names the committed UE.
      if (read_q) rr_next <= commit_ue + 1'b1;
    end
  end

  // The refill's record waits beside the build's stages, one dispatch at a time.
  // The build must not see a refill, because it keeps each UE's next offsets.
  // The records are loaded on every commit try, not on the commit, which keeps
  // several hundred enables off the commit. A dropped try leaves them unread,
  // because only read_q and the stages after it use them. The refill's cursor
  // is not copied into the dispatch register, since no new try can come until
  // the dispatch is taken.
  logic refill_q;
  cb_t refill_rec;
  cb_t table_cb;
  logic table_valid;

  always_ff @(posedge clk) begin
    if (pick) commit_ue <= pick_ue;
    if (commit_q) begin
      read_cb_q  <= commit_cb;
      read_buf_q <= free_buf;
      refill_q   <= commit_refill;
      refill_rec <= pool_rec[refill_pool];
      refill_rec.reload <= 1'b1;
      refill_cursor <= pool_cursor[refill_pool];
    end
    build_stage_buf[0] <= read_buf_q;
    build_stage_buf[1] <= build_stage_buf[0];
    build_stage_buf[2] <= build_stage_buf[1];
    if (build_valid) begin
      dispatch_cb_q  <= build_cb;
      dispatch_buf_q <= build_stage_buf[2];
    end
  end

  assign build_buf = build_stage_buf[2];

  ly_sched_build u_build (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_q && !refill_q),
      .in_tag(table_tag),
      .in_ue(table_ue),
      .in_desc(table_desc),
      .in_snap(table_snap),
      .in_cb(read_cb_q),
      .out_valid(table_valid),
      .out_cb(table_cb)
  );

  assign build_valid = table_valid || (build_busy[2] && refill_q);
  assign build_cb = refill_q ? refill_rec : table_cb;

  assign dispatch.valid = dispatch_valid_q;
  assign dispatch.cb = dispatch_cb_q;
  assign dispatch.buffer = dispatch_buf_q;
  assign dispatch.ctx = '0;
  assign dispatch.err = ERR_NONE;
  assign dispatch_take = dispatch.valid && dispatch.ready;

endmodule
