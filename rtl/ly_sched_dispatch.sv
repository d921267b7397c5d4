// Scheduler dispatch: picks the next UE for a free staging buffer, commits it
// a cycle later after checking it again, reads the job table and builds the
// code-block record. The pick takes the lowest key present, UEs in credit and
// then those holding the least, and round-robin among the UEs with that key.
// An evicted 4-bit block of new data goes ahead of its UE's next code block,
// with its pool record, so that it is loaded again from its LLRs.
module ly_sched_dispatch
  import ly_pkg::*;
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
    input logic [2:0] buf_state_bits[STAGE_BUFFERS],
    input logic [UE_W-1:0] buf_ue[STAGE_BUFFERS],
    input logic pool_valid[RELOADS],
    input logic [UE_W-1:0] pool_ue[RELOADS],
    input logic pool_refill[RELOADS],
    input logic pool_expired[RELOADS],
    input cb_t pool_rec[RELOADS],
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

  always_comb begin
    logic [UES-1:0] match;
    logic found_high;
    logic found_low;
    logic [UE_W-1:0] high_ue;
    logic [UE_W-1:0] low_ue;
    for (int u = 0; u < UES; u++) match[u] = eligible_q[u] && (key_q[u] == best_key_q);
    found_high = 1'b0;
    found_low = 1'b0;
    high_ue = '0;
    low_ue = '0;
    for (int u = UES - 1; u >= 0; u--) begin
      if (match[u]) begin
        found_low = 1'b1;
        low_ue = UE_W'(u);
        if (UE_W'(u) >= rr_next) begin
          found_high = 1'b1;
          high_ue = UE_W'(u);
        end
      end
    end
    pick_ue = found_high ? high_ue : low_ue;
    pick = (found_high || found_low) && !dispatch_busy && any_free_buf;
  end

  //--------------------------------------------------------------------------
  // Commit, one cycle after the pick
  //--------------------------------------------------------------------------
  logic commit_q;
  logic commit_reload;
  logic [COUNT_W-1:0] commit_buffers;
  logic commit_phase2_only;
  logic read_q;
  logic [C_W-1:0] read_cb_q;
  logic [BUF_W-1:0] read_buf_q;
  logic [BUF_W-1:0] build_stage_buf[BUILD_STAGES];
  logic build_busy[BUILD_STAGES];
  logic dispatch_valid_q;
  cb_t dispatch_cb_q;
  logic [BUF_W-1:0] dispatch_buf_q;

  // A pool entry that reloads from its soft buffer holds the UE back, a refill goes first
  logic refill_here;

  always_comb begin
    commit_reload = 1'b0;
    refill_here = 1'b0;
    refill_pool = '0;
    for (int r = RELOADS - 1; r >= 0; r--) begin
      if (pool_valid[r] && pool_ue[r] == commit_ue) begin
        if (pool_refill[r] && !pool_expired[r]) begin
          refill_here = 1'b1;
          refill_pool = GCTX_W'(r);
        end else begin
          commit_reload = 1'b1;
        end
      end
    end
    commit_buffers = '0;
    commit_phase2_only = 1'b1;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (buf_state_bits[b] != BUF_FREE && buf_ue[b] == commit_ue) begin
        commit_buffers = commit_buffers + 1'b1;
        if (buf_state_bits[b] != BUF_PHASE2) commit_phase2_only = 1'b0;
      end
    end
    commit = commit_q && (head_ready[commit_ue] || refill_here) && !commit_reload && any_free_buf &&
        (commit_buffers == '0 || (commit_buffers == COUNT_W'(1) && commit_phase2_only));
    commit_refill = refill_here;
  end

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
      if (commit_q) rr_next <= commit_ue + 1'b1;
    end
  end

  // The refill's record waits beside the build's stages, one dispatch at a time.
  // The build must not see a refill, because it keeps each UE's next offsets.
  logic refill_q;
  cb_t refill_rec;
  cb_t table_cb;
  logic table_valid;

  always_ff @(posedge clk) begin
    if (pick) commit_ue <= pick_ue;
    if (commit) begin
      read_cb_q  <= commit_cb;
      read_buf_q <= free_buf;
      refill_q   <= commit_refill;
      refill_rec <= pool_rec[refill_pool];
      refill_rec.reload <= 1'b1;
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
