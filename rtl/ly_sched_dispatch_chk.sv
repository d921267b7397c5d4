// Assertions for ly_sched_dispatch
module ly_sched_dispatch_chk
  import ly_pkg::*;
#(
    parameter int unsigned KEY_W = 4,
    parameter int unsigned RELOADS = CTX_ALL
) (
    input logic clk,
    input logic rst_n,
    input logic [KEY_W-1:0] key_q[UES],
    input logic [KEY_W-1:0] best_key_q,
    input logic eligible_q[UES],
    input logic any_free_buf,
    input logic pick,
    input logic [UE_W-1:0] pick_ue,
    input logic [UE_W-1:0] rr_next,
    input logic commit_q,
    input logic commit,
    input logic commit_refill,
    input logic [GCTX_W-1:0] refill_pool,
    input logic pool_valid[RELOADS],
    input logic [UE_W-1:0] pool_ue[RELOADS],
    input logic pool_refill[RELOADS],
    input logic pool_expired[RELOADS],
    input logic [UE_W-1:0] commit_ue,
    input logic hold_q,
    input logic buffers_ok_q,
    input logic [2:0] buf_state_bits[STAGE_BUFFERS],
    input logic [UE_W-1:0] buf_ue[STAGE_BUFFERS],
    input logic read_q,
    input logic build_busy[3],
    input logic build_valid,
    input logic dispatch_valid,
    input logic dispatch_ready,
    input cb_t dispatch_cb
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  // One code block between pick and handoff at a time
  single_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({commit_q, read_q, build_busy[0], build_busy[1], build_busy[2], dispatch_valid}));
  build_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) build_valid |-> $past(read_q, 3));
  dispatch_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) dispatch_valid && !dispatch_ready |=> dispatch_valid && $stable(dispatch_cb));

  // The pick takes an eligible UE with the lowest key present, and the commit
  // checks it again. A refill commits the UE's evicted 4-bit block of new data instead of its next one.
  pick_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> eligible_q[pick_ue] && key_q[pick_ue] == best_key_q && any_free_buf);
  // The pick's tree search against the plain round-robin scan
  logic [UE_W-1:0] scan_ue;

  always_comb begin
    logic found_high;
    logic [UE_W-1:0] high_ue;
    logic [UE_W-1:0] low_ue;
    found_high = 1'b0;
    high_ue = '0;
    low_ue = '0;
    for (int u = UES - 1; u >= 0; u--) begin
      if (eligible_q[u] && key_q[u] == best_key_q) begin
        low_ue = UE_W'(u);
        if (UE_W'(u) >= rr_next) begin
          found_high = 1'b1;
          high_ue = UE_W'(u);
        end
      end
    end
    scan_ue = found_high ? high_ue : low_ue;
  end

  pick_matches_scan :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> pick_ue == scan_ue);
  commit_checked :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> commit_q && any_free_buf);
  refill_from_pool :
  assert property (@(posedge clk) disable iff (!rst_n) commit && commit_refill |->
      pool_valid[refill_pool] && pool_refill[refill_pool] && !pool_expired[refill_pool] && pool_ue[refill_pool] == commit_ue);
  refill_dispatched_as_reload :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid && dispatch_cb.reload |->
      (dispatch_cb.sb_format == SB_FORMAT_4 || dispatch_cb.sb_lost) && !dispatch_cb.combined);

  // The commit decides on a pool summary and a buffer check registered at the
  // pick. Whenever it commits, a search of the current pool and buffers must
  // agree: no entry of the UE that holds it back, the same refill entry, and
  // at most one buffer of the UE, in phase 2.
  logic now_reload;
  logic now_refill;
  logic [GCTX_W-1:0] now_refill_pool;
  logic now_buffers_ok;

  always_comb begin
    int busy;
    logic phase2_only;
    now_reload = 1'b0;
    now_refill = 1'b0;
    now_refill_pool = '0;
    for (int r = RELOADS - 1; r >= 0; r--) begin
      if (pool_valid[r] && pool_ue[r] == commit_ue) begin
        if (pool_refill[r] && !pool_expired[r]) begin
          now_refill = 1'b1;
          now_refill_pool = GCTX_W'(r);
        end else begin
          now_reload = 1'b1;
        end
      end
    end
    busy = 0;
    phase2_only = 1'b1;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (buf_state_bits[b] != 3'd0 && buf_ue[b] == commit_ue) begin
        busy++;
        if (buf_state_bits[b] != 3'd4) phase2_only = 1'b0;
      end
    end
    now_buffers_ok = (busy == 0) || (busy == 1 && phase2_only);
  end

  commit_pool_exact :
  assert property (@(posedge clk) disable iff (!rst_n) commit |->
      !now_reload && now_refill == commit_refill && (!commit_refill || now_refill_pool == refill_pool));
  commit_buffers_exact :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> now_buffers_ok);
  fresh_not_past_pool :
  assert property (@(posedge clk) disable iff (!rst_n) commit_q && !hold_q && !commit_refill |-> !now_reload && !now_refill);
  buffers_ok_exact :
  assert property (@(posedge clk) disable iff (!rst_n) commit_q |-> buffers_ok_q == now_buffers_ok);

  // One-block rule: a UE has at most one code block in its first load phase,
  // refills included, because the walker hands a UE's cursor from one block to
  // the next. A commit finds none of its UE's buffers there, and no two buffers
  // of one UE are ever there together.
  logic commit_phase1_other;
  logic phase1_pair;

  always_comb begin
    commit_phase1_other = 1'b0;
    phase1_pair = 1'b0;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if ((buf_state_bits[b] == 3'd1 || buf_state_bits[b] == 3'd2) && buf_ue[b] == commit_ue) commit_phase1_other = 1'b1;
      for (int c = 0; c < STAGE_BUFFERS; c++) begin
        if (b != c && (buf_state_bits[b] == 3'd1 || buf_state_bits[b] == 3'd2) && (buf_state_bits[c] == 3'd1 || buf_state_bits[c] == 3'd2) &&
            buf_ue[b] == buf_ue[c])
          phase1_pair = 1'b1;
      end
    end
  end

  one_block_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !commit_phase1_other);
  one_block_in_phase1 :
  assert property (@(posedge clk) disable iff (!rst_n) !phase1_pair);

  // The builder adds each code block's offsets to those of the UE's previous
  // one, so a UE's code blocks must leave in order with none left out. A refill
  // carries its own record and does not count.
  logic [TAG_W-1:0] sent_tag[UES];
  logic [C_W-1:0] sent_cb[UES];
  logic sent_any[UES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) sent_any[u] <= 1'b0;
    end else if (dispatch_valid && dispatch_ready && !dispatch_cb.reload) begin
      sent_any[dispatch_cb.ue] <= 1'b1;
      sent_tag[dispatch_cb.ue] <= dispatch_cb.tag;
      sent_cb[dispatch_cb.ue] <= dispatch_cb.cb;
    end
  end

  offsets_follow :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid && dispatch_ready && !dispatch_cb.reload && dispatch_cb.cb != '0 |->
    sent_any[dispatch_cb.ue] && sent_tag[dispatch_cb.ue] == dispatch_cb.tag && sent_cb[dispatch_cb.ue] + 1'b1 == dispatch_cb.cb);

  // Out of reset at the previous edge too. A reset can last a single cycle,
  // so the registers below may still hold values from before it.
  logic history;

  always_ff @(posedge clk) history <= rst_n;

  generate
    for (genvar u = 0; u < UES; u++) begin : g_ue
      logic eligible_last;
      logic [KEY_W-1:0] key_last;

      always_ff @(posedge clk) begin
        eligible_last <= eligible_q[u];
        key_last <= key_q[u];
      end

      best_is_lowest :
      assert property (@(posedge clk) disable iff (!rst_n) history && eligible_last |-> best_key_q <= key_last);
    end
  endgenerate

endmodule

bind ly_sched_dispatch ly_sched_dispatch_chk #(
    .KEY_W(KEY_W),
    .RELOADS(RELOADS)
) u_ly_sched_dispatch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .key_q(key_q),
    .best_key_q(best_key_q),
    .eligible_q(eligible_q),
    .any_free_buf(any_free_buf),
    .pick(pick),
    .pick_ue(pick_ue),
    .rr_next(rr_next),
    .commit_q(commit_q),
    .commit(commit),
    .commit_refill(commit_refill),
    .refill_pool(refill_pool),
    .pool_valid(pool_valid),
    .pool_ue(pool_ue),
    .pool_refill(pool_refill),
    .pool_expired(pool_expired),
    .commit_ue(commit_ue),
    .hold_q(hold_q),
    .buffers_ok_q(buffers_ok_q),
    .buf_state_bits(buf_state_bits),
    .buf_ue(buf_ue),
    .read_q(read_q),
    .build_busy(build_busy),
    .build_valid(build_valid),
    .dispatch_valid(dispatch.valid),
    .dispatch_ready(dispatch.ready),
    .dispatch_cb(dispatch.cb)
);
