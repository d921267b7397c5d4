// Job queue: descriptor fetch, job tags and validation.
// Each cycle we work out which UEs may fetch (posted work, enabled, a tag for them and
// room in their completion ring) and pick one round-robin, at most every other cycle so
// that the eligibility flops always see the previous pick. The pick takes a tag and a
// return buffer slot at once, the 64-byte read follows, and the returned descriptor runs
// through the validation pipeline before it goes to the writer and, if accepted, the
// scheduler. A descriptor with UCI present reads its record once it is next in line,
// and an accepted record is stored under the job's tag before the scheduler sees the job.
module ly_jobq
  import ly_pkg::*;
  import ly_uci_pkg::uci_record_t;
  import ly_uci_pkg::record_from_words;
(
    input logic clk,
    input logic rst_n,
    ly_cfg_if.unit cfg,
    ly_stat_if.jobq stat,
    ly_rd_if.req rd,
    ly_job_if.src sched_job,
    ly_job_if.src wr_job,
    ly_tag_if.dst tag_free,
    ly_ucirec_if.store uci_rec
);

  localparam int unsigned SHARED_TAGS = JOBS - UES;
  localparam int unsigned SHARED_W = $clog2(SHARED_TAGS + 1);
  localparam int unsigned SLOTS = QUOTA_RD_DESC;
  localparam int unsigned SLOT_W = $clog2(SLOTS + 1);
  localparam int unsigned HELD_W = 3;
  localparam int unsigned RING_W = 16;

  typedef struct packed {
    logic [UE_W-1:0] ue;
    logic [TAG_W-1:0] tag;
    logic [15:0] slot;
    ue_snap_t snap;
  } fetch_info_t;

  typedef struct packed {
    logic read_err;
    logic [DATA_W-1:0] beat1;
    logic [DATA_W-1:0] beat0;
  } fetch_data_t;

  // Per-UE state
  logic [RING_W-1:0] fetch_next[UES];
  logic [RING_W-1:0] desc_cons[UES];
  logic [RING_W-1:0] cpl_shadow[UES];
  logic [HELD_W-1:0] tags_held[UES];
  logic [HELD_W-1:0] accepted_held[UES];
  logic [DEADLINE_W-1:0] latest_deadline[UES];
  logic eligible[UES];

  // Tag state
  logic tag_accepted[JOBS];
  logic [SHARED_W-1:0] shared_used;
  logic [TAG_W-1:0] free_tag;
  logic [TAG_W:0] unused_tags;
  logic free_fifo_valid;
  logic [TAG_W-1:0] free_fifo_tag;
  logic free_tag_valid;

  // Busy flags and the free queue's level are only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic tag_busy[JOBS];
  logic [$clog2(JOBS+1)-1:0] free_fifo_level;
  logic free_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick and request
  logic [UE_W-1:0] rr_next;
  logic pick;
  logic [UE_W-1:0] pick_ue;
  logic pick_q;
  logic [UE_W-1:0] pick_ue_q;
  logic [TAG_W-1:0] pick_tag_q;
  logic [15:0] pick_slot_q;
  logic [SLOT_W-1:0] slots_used;
  logic ar_valid_q;
  logic [ADDR_W-1:0] ar_addr_q;

  // Return path
  logic beat_second;
  logic [DATA_W-1:0] beat0_q;
  logic beat0_err_q;
  logic burst_end;
  fetch_info_t info_in;
  fetch_info_t info_out;
  logic info_valid;
  fetch_data_t data_in;
  fetch_data_t data_out;
  logic data_valid;
  logic data_push;
  logic pop;

  // Return buffers have room by reservation, so only the checker watches these
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SLOTS+1)-1:0] info_level;
  logic [$clog2(SLOTS+1)-1:0] data_level;
  logic info_ready;
  logic data_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // UCI record: fetched for the descriptor at the head, then held by the
  // checker until that job's decision
  typedef enum logic [2:0] {
    REC_IDLE,
    REC_ASK,
    REC_WAIT,
    REC_FULL,
    REC_HELD
  } rec_state_e;

  rec_state_e rec_state;
  logic head_needs_record;
  logic rec_block;
  logic rec_start;
  logic [ADDR_W-1:0] rec_addr;
  logic rec_done;
  uci_record_t rec_record;
  logic rec_err;
  logic kind_record;
  logic record_write;

  // Burst kinds are bounded by the read quota, so only the checker watches these
  /* verilator lint_off UNUSEDSIGNAL */
  logic kind_valid;
  logic kind_ready;
  logic [$clog2(SLOTS+1)-1:0] kind_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Validation
  logic advance;
  logic check_in_valid;
  logic check_s1_busy;
  logic check_hold;
  logic commit_record;
  desc_t check_desc;
  logic [UE_W-1:0] lookup_ue;
  logic commit_valid;
  logic commit_accept;
  logic [UE_W-1:0] commit_ue;
  logic [TAG_W-1:0] commit_tag;
  logic [DEADLINE_W-1:0] commit_deadline;
  logic out_valid;
  job_t out_job;
  err_e out_err;
  logic wr_sent;
  logic sched_sent;

  // Eligibility, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) eligible[u] <= 1'b0;
    end else begin
      for (int u = 0; u < UES; u++) begin
        logic [RING_W+1:0] need;
        logic room;
        logic tag_ok;
        need = (RING_W + 2)'(cpl_shadow[u]) + (RING_W + 2)'(tags_held[u]) + (RING_W + 2)'(2);
        if (cpl_shadow[u] >= cfg.cpl_read[u]) room = need <= (RING_W + 2)'(cfg.cpl_size[u]) + (RING_W + 2)'(cfg.cpl_read[u]);
        else room = need <= (RING_W + 2)'(cfg.cpl_read[u]);
        tag_ok = (tags_held[u] == '0) || (shared_used < SHARED_W'(SHARED_TAGS));
        eligible[u] <= cfg.ue_enable[u] && (cfg.desc_prod[u] != fetch_next[u]) && (tags_held[u] < HELD_W'(TAGS_PER_UE)) && tag_ok && room;
      end
    end
  end

  // Lowest set bit of a UE vector, found by a tree of pairs
  function automatic logic [UE_W:0] lowest(input logic [UES-1:0] bits);
    logic [ UES-1:0] node_found;
    logic [UE_W-1:0] node_index [UES];
    for (int u = 0; u < UES; u++) begin
      node_found[u] = bits[u];
      node_index[u] = UE_W'(u);
    end
    for (int level = 1; level <= UE_W; level++) begin
      for (int n = 0; n < (UES >> level); n++) begin
        node_index[n] = node_found[2*n] ? node_index[2*n] : node_index[2*n+1];
        node_found[n] = node_found[2*n] || node_found[2*n+1];
      end
    end
    return {node_found[0], node_index[0]};
  endfunction

  // Round-robin pick: the lowest candidate from rr_next up, else the lowest one
  always_comb begin
    logic [UES-1:0] candidates;
    logic [UES-1:0] upper;
    logic found_high;
    logic found_low;
    logic [UE_W-1:0] high_ue;
    logic [UE_W-1:0] low_ue;
    for (int u = 0; u < UES; u++) begin
      candidates[u] = eligible[u] && cfg.ue_enable[u];
      upper[u] = candidates[u] && UE_W'(u) >= rr_next;
    end
    {found_high, high_ue} = lowest(upper);
    {found_low, low_ue} = lowest(candidates);
    pick_ue = found_high ? high_ue : low_ue;
    pick = cfg.enable && (found_high || found_low) && !pick_q && !ar_valid_q && (slots_used < SLOT_W'(SLOTS)) && free_tag_valid && !rec_block;
  end

  // Free tags: every tag once in order after reset, then the released ones
  // in release order, so no search over the tags is needed
  always_ff @(posedge clk) begin
    if (!rst_n) unused_tags <= '0;
    else if (pick && unused_tags != (TAG_W + 1)'(JOBS)) unused_tags <= unused_tags + 1'b1;
  end

  assign free_tag_valid = (unused_tags != (TAG_W + 1)'(JOBS)) || free_fifo_valid;
  assign free_tag = (unused_tags != (TAG_W + 1)'(JOBS)) ? TAG_W'(unused_tags) : free_fifo_tag;

  ly_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(JOBS)
  ) u_free_tags (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tag_free.valid),
      .in_ready(free_fifo_ready),
      .in_data(tag_free.tag),
      .out_valid(free_fifo_valid),
      .out_ready(pick && (unused_tags == (TAG_W + 1)'(JOBS))),
      .out_data(free_fifo_tag),
      .level(free_fifo_level)
  );

  // Tags, indices and ring shadows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) begin
        fetch_next[u] <= '0;
        desc_cons[u] <= '0;
        cpl_shadow[u] <= '0;
        tags_held[u] <= '0;
        accepted_held[u] <= '0;
        latest_deadline[u] <= '0;
      end
      for (int t = 0; t < JOBS; t++) begin
        tag_busy[t] <= 1'b0;
        tag_accepted[t] <= 1'b0;
      end
      shared_used <= '0;
      rr_next <= '0;
    end else begin
      logic [SHARED_W-1:0] shared_next;
      shared_next = shared_used;

      // Release
      if (tag_free.valid) begin
        tag_busy[tag_free.tag] <= 1'b0;
        tag_accepted[tag_free.tag] <= 1'b0;
        cpl_shadow[tag_free.ue] <= (cpl_shadow[tag_free.ue] + 1'b1 == cfg.cpl_size[tag_free.ue]) ? '0 : cpl_shadow[tag_free.ue] + 1'b1;
        if (tags_held[tag_free.ue] > HELD_W'(1)) shared_next = shared_next - 1'b1;
      end

      // Allocation. The ring index and the round-robin pointer move a cycle
      // after the pick, from its registered UE and slot, to keep them off the
      // search. Neither is read before the next pick, which pick_q and the
      // pending AR hold off for at least two cycles.
      if (pick_q) begin
        fetch_next[pick_ue_q] <= (pick_slot_q + 1'b1 == cfg.desc_size[pick_ue_q]) ? '0 : pick_slot_q + 1'b1;
        rr_next <= pick_ue_q + 1'b1;
      end
      if (pick) begin
        tag_busy[free_tag] <= 1'b1;
        if (tags_held[pick_ue] - ((tag_free.valid && tag_free.ue == pick_ue) ? HELD_W'(1) : HELD_W'(0)) != '0) shared_next = shared_next + 1'b1;
      end
      shared_used <= shared_next;

      for (int u = 0; u < UES; u++) begin
        logic take;
        logic give;
        logic accept;
        logic finish;
        take   = pick && (pick_ue == UE_W'(u));
        give   = tag_free.valid && (tag_free.ue == UE_W'(u));
        accept = commit_valid && commit_accept && (commit_ue == UE_W'(u));
        finish = give && tag_accepted[tag_free.tag];
        // The late pick and check results only select between counts formed ahead
        if (take && !give) tags_held[u] <= tags_held[u] + 1'b1;
        else if (give && !take) tags_held[u] <= tags_held[u] - 1'b1;
        if (accept && !finish) accepted_held[u] <= accepted_held[u] + 1'b1;
        else if (finish && !accept) accepted_held[u] <= accepted_held[u] - 1'b1;
        if (accept) latest_deadline[u] <= commit_deadline;
      end

      if (commit_valid && commit_accept) tag_accepted[commit_tag] <= 1'b1;

      // Software may reuse a ring entry once its descriptor has been read
      if (pop) desc_cons[info_out.ue] <= (info_out.slot + 1'b1 == cfg.desc_size[info_out.ue]) ? '0 : info_out.slot + 1'b1;
    end
  end

  // Descriptor address, base plus 64 bytes a slot. The slot is added to the
  // low part while both values of the high part are formed beside it, so the
  // carry only picks one.
  logic [ADDR_W-1:0] ring_base;
  logic ring_carry;
  logic [RING_W-1:0] ring_low;
  logic [ADDR_W-RING_W-7:0] ring_high;

  always_comb begin
    ring_base = cfg.desc_base[pick_ue_q];
    {ring_carry, ring_low} = (RING_W + 1)'(ring_base[RING_W+5:6]) + (RING_W + 1)'(pick_slot_q);
    ring_high = ring_carry ? ring_base[ADDR_W-1:RING_W+6] + 1'b1 : ring_base[ADDR_W-1:RING_W+6];
  end

  // Read request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_q <= 1'b0;
      ar_valid_q <= 1'b0;
    end else begin
      pick_q <= pick;
      if (pick_q) ar_valid_q <= 1'b1;
      else if (rd.ar_ready) ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      pick_ue_q   <= pick_ue;
      pick_tag_q  <= free_tag;
      pick_slot_q <= fetch_next[pick_ue];
    end
    if (pick_q) ar_addr_q <= {ring_high, ring_low, ring_base[5:0]};
  end

  // The record read takes the port only between descriptor reads, and picks
  // wait while it is due, so the two requests never overlap
  assign rd.ar_valid = ar_valid_q || (rec_state == REC_ASK);
  assign rd.ar_addr  = (rec_state == REC_ASK) ? rec_addr : ar_addr_q;
  assign rd.ar_len   = LEN_W'(DESC_BYTES / BEAT_BYTES - 1);

  // Return slots are reserved at the pick, so the data buffer always has room
  always_ff @(posedge clk) begin
    if (!rst_n) slots_used <= '0;
    else slots_used <= slots_used + (pick ? SLOT_W'(1) : '0) - (pop ? SLOT_W'(1) : '0);
  end

  assign info_in.ue = pick_ue_q;
  assign info_in.tag = pick_tag_q;
  assign info_in.slot = pick_slot_q;
  assign info_in.snap.sb_base = cfg.sb_base[pick_ue_q];
  assign info_in.snap.sb_limit = cfg.sb_limit[pick_ue_q];
  assign info_in.snap.res_base = cfg.res_base[pick_ue_q];
  assign info_in.snap.res_limit = cfg.res_limit[pick_ue_q];
  assign info_in.snap.scale = cfg.scale[pick_ue_q];
  assign info_in.snap.sb_format = cfg.sb_format[pick_ue_q];

  ly_fifo #(
      .WIDTH($bits(fetch_info_t)),
      .DEPTH(SLOTS)
  ) u_info (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pick_q),
      .in_ready(info_ready),
      .in_data(info_in),
      .out_valid(info_valid),
      .out_ready(pop),
      .out_data(info_out),
      .level(info_level)
  );

  // Beat assembly
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_second <= 1'b0;
      beat0_err_q <= 1'b0;
    end else if (rd.r_valid) begin
      beat_second <= !beat_second;
      beat0_err_q <= rd.r_err;
    end
  end

  always_ff @(posedge clk) begin
    if (rd.r_valid && !beat_second) beat0_q <= rd.r_data;
  end

  // Kind of every burst in flight, record or descriptor, as the returns come in order
  ly_fifo #(
      .WIDTH(1),
      .DEPTH(SLOTS)
  ) u_kinds (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd.ar_valid && rd.ar_ready),
      .in_ready(kind_ready),
      .in_data(rec_state == REC_ASK),
      .out_valid(kind_valid),
      .out_ready(burst_end),
      .out_data(kind_record),
      .level(kind_level)
  );

  assign burst_end = rd.r_valid && beat_second;
  assign data_push = burst_end && !kind_record;
  assign rec_done = burst_end && kind_record;
  assign data_in.read_err = beat0_err_q || rd.r_err;
  assign data_in.beat1 = rd.r_data;
  assign data_in.beat0 = beat0_q;

  ly_fifo #(
      .WIDTH($bits(fetch_data_t)),
      .DEPTH(SLOTS)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_push),
      .in_ready(data_ready),
      .in_data(data_in),
      .out_valid(data_valid),
      .out_ready(pop),
      .out_data(data_out),
      .level(data_level)
  );

  // Descriptor words
  always_comb begin
    logic [31:0] word[16];
    for (int w = 0; w < 8; w++) begin
      word[w]   = data_out.beat0[32*w+:32];
      word[w+8] = data_out.beat1[32*w+:32];
    end
    check_desc.zc = word[0][8:0];
    check_desc.bg2 = word[0][12];
    check_desc.rv = word[0][17:16];
    check_desc.qm = word[0][23:20];
    check_desc.layers = word[0][26:24];
    check_desc.tbcrc24 = word[0][28];
    check_desc.kp = word[1][13:0];
    check_desc.filler = word[1][29:16];
    check_desc.c = word[2][7:0];
    check_desc.c_first = word[2][15:8];
    check_desc.harq = word[2][19:16];
    check_desc.ndi = word[2][20];
    check_desc.iter_cap = word[2][28:24];
    check_desc.ncb = word[3][14:0];
    check_desc.e_first = word[4][15:0];
    check_desc.e_rest = word[4][31:16];
    check_desc.deadline = word[5];
    check_desc.sw_tag = word[6];
    check_desc.sb_offset = word[7];
    check_desc.llr_addr = {word[9][7:0], word[8]};
    check_desc.out_addr = {word[11][7:0], word[10]};
    check_desc.status_addr = {word[13][7:0], word[12]};
    check_desc.uci = word[14][0];
    check_desc.uci_addr = {word[15][7:0], word[14][31:6], 6'd0};
  end

  // Record fetch
  assign head_needs_record = data_valid && info_valid && check_desc.uci && !data_out.read_err;
  assign rec_block = (rec_state == REC_ASK) || (rec_state == REC_IDLE && head_needs_record);
  assign rec_start = (rec_state == REC_IDLE) && head_needs_record && !pick_q && !ar_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_state <= REC_IDLE;
    end else begin
      case (rec_state)
        REC_IDLE: if (rec_start) rec_state <= REC_ASK;
        REC_ASK:  if (rd.ar_ready) rec_state <= REC_WAIT;
        REC_WAIT: if (rec_done) rec_state <= REC_FULL;
        REC_FULL: if (pop) rec_state <= REC_HELD;
        default:  if (commit_valid && commit_record) rec_state <= REC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rec_start) rec_addr <= check_desc.uci_addr;
    if (rec_done) begin
      rec_record <= record_from_words({rd.r_data, beat0_q});
      rec_err <= beat0_err_q || rd.r_err;
    end
  end

  // One descriptor enters every other cycle at most, and one with a record
  // only once both record beats are in
  assign check_in_valid = data_valid && info_valid && !check_s1_busy && (!head_needs_record || rec_state == REC_FULL);
  assign pop = check_in_valid && advance;

  always_ff @(posedge clk) begin
    if (!rst_n) check_s1_busy <= 1'b0;
    else if (advance) check_s1_busy <= check_in_valid || check_hold;
  end

  ly_jobq_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(check_in_valid),
      .in_desc(check_desc),
      .in_snap(info_out.snap),
      .in_ue(info_out.ue),
      .in_tag(info_out.tag),
      .in_slot(info_out.slot),
      .in_read_err(data_out.read_err),
      .in_uci_read_err(head_needs_record && rec_err),
      .record(rec_record),
      .advance(advance),
      .hold(check_hold),
      .cycle_low(cfg.cycle[DEADLINE_W-1:0]),
      .horizon(cfg.deadline_horizon),
      .lookup_ue(lookup_ue),
      .lookup_latest(latest_deadline[lookup_ue]),
      .lookup_pending(accepted_held[lookup_ue] != '0),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .commit_ue(commit_ue),
      .commit_tag(commit_tag),
      .commit_deadline(commit_deadline),
      .commit_record(commit_record),
      .out_valid(out_valid),
      .out_job(out_job),
      .out_err(out_err)
  );

  // Stored records, written in the commit cycle so that the entry is in place
  // before the job leaves for the scheduler. A read never meets a write of its
  // tag, because the reader only asks for jobs the scheduler already has.
  assign record_write = commit_valid && commit_accept && commit_record;

  ly_ram_1r1w #(
      .WIDTH($bits(uci_record_t)),
      .DEPTH(JOBS),
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_records (
      .clk(clk),
      .rd_en(uci_rec.rd_valid),
      .rd_addr(uci_rec.rd_tag),
      .rd_data(uci_rec.rd_record),
      .wr_en(record_write),
      .wr_addr(commit_tag),
      .wr_data(rec_record)
  );

  // Output to the writer and the scheduler
  logic wr_done;
  logic sched_done;
  assign wr_done = wr_sent || wr_job.ready;
  assign sched_done = sched_sent || (out_err != ERR_NONE) || sched_job.ready;
  assign advance = !out_valid || (wr_done && sched_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_sent <= 1'b0;
      sched_sent <= 1'b0;
    end else if (advance) begin
      wr_sent <= 1'b0;
      sched_sent <= 1'b0;
    end else begin
      if (wr_job.valid && wr_job.ready) wr_sent <= 1'b1;
      if (sched_job.valid && sched_job.ready) sched_sent <= 1'b1;
    end
  end

  assign wr_job.valid = out_valid && !wr_sent;
  assign wr_job.job = out_job;
  assign wr_job.err = out_err;
  assign sched_job.valid = out_valid && !sched_sent && (out_err == ERR_NONE);
  assign sched_job.job = out_job;
  assign sched_job.err = out_err;

  // Status
  assign stat.ev_job_accepted = commit_valid && commit_accept;
  assign stat.ev_job_rejected = commit_valid && !commit_accept;
  always_comb begin
    for (int u = 0; u < UES; u++) begin
      stat.desc_cons[u] = desc_cons[u];
      stat.tags_held[u] = tags_held[u];
    end
  end

endmodule
