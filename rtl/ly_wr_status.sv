// CB status record writer. Results from the core and the scheduler meet the loader's soft-buffer
// done reports in a small associative table, because either can come first. A record is formed
// once both halves are in (or at once for a CB that never reached phase 2), one a cycle, and
// records that are contiguous in the job's status buffer are packed into one burst. A burst
// closes at a 512-byte block boundary, at a record that does not follow on, or when no record
// arrives in a cycle.
module ly_wr_status
  import ly_pkg::*;
  import ly_wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job fields, written when the job is taken
    input logic              job_write,
    input logic [ TAG_W-1:0] job_tag,
    input logic [ADDR_W-1:0] job_status_addr,
    input logic [ADDR_W-1:0] job_res_base,
    input logic [ADDR_W-1:0] job_res_limit,

    ly_result_if.dst dec_result,
    ly_result_if.dst fail_result,
    ly_sbdone_if.dst sbdone,

    // Every record formed, to the job tracker
    output logic    record_valid,
    output record_t record,

    output logic   burst_valid,
    input  logic   burst_ready,
    output burst_t burst,
    output logic   beat_valid,
    input  logic   beat_ready,
    output beat_t  beat
);

  // Half-reported CBs are those in phase 2, resident, evicted, or with soft-buffer writes in
  // flight. The table is sized above what the contexts and the soft-buffer write quota allow.
  // When it is full, an event that needs a new entry waits.
  localparam int unsigned PENDING = 32;
  localparam int unsigned PENDING_W = $clog2(PENDING);
  localparam int unsigned BEAT_DEPTH = BURST_MAX;
  localparam int unsigned BURST_DEPTH = 4;
  localparam int unsigned INPUTS = 3;
  localparam int unsigned INPUT_SLOTS = 4;
  localparam int unsigned IN_FAIL = 0;
  localparam int unsigned IN_DEC = 1;
  localparam int unsigned IN_SB = 2;

  typedef struct packed {
    logic [ADDR_W-1:0] status_addr;
    logic [ADDR_W-1:0] res_base;
    logic [ADDR_W-1:0] res_limit;
  } job_fields_t;

  // Pending table
  logic pend_valid[PENDING];
  logic [TAG_W-1:0] pend_tag[PENDING];
  logic [C_W-1:0] pend_cb[PENDING];
  logic pend_is_sb[PENDING];
  logic pend_decoded[PENDING];
  cb_result_t pend_result[PENDING];
  err_e pend_sb_err[PENDING];

  // Inputs side by side
  logic in_valid[INPUT_SLOTS];
  logic [TAG_W-1:0] in_tag[INPUT_SLOTS];
  logic [C_W-1:0] in_cb[INPUT_SLOTS];
  logic in_needs_pair[INPUT_SLOTS];

  assign in_valid[IN_FAIL] = fail_result.valid;
  assign in_tag[IN_FAIL] = fail_result.tag;
  assign in_cb[IN_FAIL] = fail_result.cb;
  assign in_needs_pair[IN_FAIL] = fail_result.loaded;
  assign in_valid[IN_DEC] = dec_result.valid;
  assign in_tag[IN_DEC] = dec_result.tag;
  assign in_cb[IN_DEC] = dec_result.cb;
  assign in_needs_pair[IN_DEC] = 1'b1;
  assign in_valid[IN_SB] = sbdone.valid;
  assign in_tag[IN_SB] = sbdone.tag;
  assign in_cb[IN_SB] = sbdone.cb;
  assign in_needs_pair[IN_SB] = 1'b1;
  assign in_valid[INPUT_SLOTS-1] = 1'b0;
  assign in_tag[INPUT_SLOTS-1] = '0;
  assign in_cb[INPUT_SLOTS-1] = '0;
  assign in_needs_pair[INPUT_SLOTS-1] = 1'b0;

  // Lookups
  logic hit[INPUT_SLOTS];
  logic [PENDING_W-1:0] hit_index[INPUT_SLOTS];
  logic free_found;
  logic [PENDING_W-1:0] free_index;
  logic can_go[INPUT_SLOTS];

  always_comb begin
    for (int k = 0; k < INPUT_SLOTS; k++) begin
      hit[k] = 1'b0;
      hit_index[k] = '0;
      for (int e = PENDING - 1; e >= 0; e--) begin
        if (pend_valid[e] && pend_tag[e] == in_tag[k] && pend_cb[e] == in_cb[k]) begin
          hit[k] = 1'b1;
          hit_index[k] = PENDING_W'(e);
        end
      end
    end
    free_found = 1'b0;
    free_index = '0;
    for (int e = PENDING - 1; e >= 0; e--) begin
      if (!pend_valid[e]) begin
        free_found = 1'b1;
        free_index = PENDING_W'(e);
      end
    end
    for (int k = 0; k < INPUT_SLOTS; k++) can_go[k] = in_valid[k] && (!in_needs_pair[k] || hit[k] || free_found);
  end

  // Round-robin choice of one event a cycle
  logic [1:0] last_pick;
  logic [1:0] pick;
  logic pick_valid;
  logic s0_fire;
  logic s1_ready;

  always_comb begin
    pick = last_pick;
    pick_valid = 1'b0;
    for (int step = INPUTS; step >= 1; step--) begin
      logic [1:0] k;
      k = rotate(last_pick, 2'(step), 3'(INPUTS));
      if (can_go[k]) begin
        pick = k;
        pick_valid = 1'b1;
      end
    end
  end

  assign s0_fire = rst_n && pick_valid && s1_ready;
  assign fail_result.ready = s0_fire && (pick == 2'(IN_FAIL));
  assign dec_result.ready = s0_fire && (pick == 2'(IN_DEC));
  assign sbdone.ready = s0_fire && (pick == 2'(IN_SB));

  always_ff @(posedge clk) begin
    if (!rst_n) last_pick <= 2'(INPUTS - 1);
    else if (s0_fire) last_pick <= pick;
  end

  // Pairing
  logic pick_is_sb;
  logic pick_hit;
  logic [PENDING_W-1:0] pick_index;
  logic pick_pairs;
  logic pick_completes;
  cb_result_t pick_result;
  logic pick_decoded;
  err_e pick_sb_err;
  record_t formed;

  assign pick_is_sb = (pick == 2'(IN_SB));
  assign pick_hit = hit[pick];
  assign pick_index = hit_index[pick];
  assign pick_pairs = in_needs_pair[pick];
  assign pick_completes = !pick_pairs || (pick_hit && (pend_is_sb[pick_index] != pick_is_sb));

  always_comb begin
    if (pick_is_sb) begin
      pick_result  = pend_result[pick_index];
      pick_decoded = pend_decoded[pick_index];
      pick_sb_err  = sbdone.err;
    end else begin
      pick_result  = (pick == 2'(IN_DEC)) ? dec_result.result : fail_result.result;
      pick_decoded = (pick == 2'(IN_DEC));
      pick_sb_err  = (pick_pairs && pick_hit) ? pend_sb_err[pick_index] : ERR_NONE;
    end
  end

  always_comb begin
    formed = '0;
    formed.tag = in_tag[pick];
    formed.cb = in_cb[pick];
    formed.decoded = pick_decoded;
    formed.error = (pick_result.error != ERR_NONE) ? pick_result.error : pick_sb_err;
    formed.pass = pick_result.pass && (formed.error == ERR_NONE);
    formed.crc24b_ok = pick_result.crc24b_ok;
    formed.combined = pick_result.combined;
    formed.flush_warn = pick_result.flush_warn;
    formed.iterations = pick_result.iterations;
    formed.syndrome = pick_result.syndrome;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < PENDING; e++) pend_valid[e] <= 1'b0;
    end else if (s0_fire && pick_pairs) begin
      if (pick_completes) pend_valid[pick_index] <= 1'b0;
      else if (!pick_hit) pend_valid[free_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_fire && pick_pairs && !pick_hit) begin
      pend_tag[free_index] <= in_tag[pick];
      pend_cb[free_index] <= in_cb[pick];
      pend_is_sb[free_index] <= pick_is_sb;
      pend_result[free_index] <= pick_result;
      pend_decoded[free_index] <= pick_decoded;
      pend_sb_err[free_index] <= sbdone.err;
    end
  end

  // Stage 1: record with its job fields
  job_fields_t fields;
  logic s1_valid;
  record_t s1_record;
  logic s2_ready;

  ly_ram_1r1w #(
      .WIDTH($bits(job_fields_t)),
      .DEPTH(JOBS)
  ) u_job_ram (
      .clk(clk),
      .rd_en(s0_fire),
      .rd_addr(in_tag[pick]),
      .rd_data(fields),
      .wr_en(job_write),
      .wr_addr(job_tag),
      .wr_data({job_status_addr, job_res_base, job_res_limit})
  );

  assign s1_ready = !s1_valid || s2_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (s1_ready) s1_valid <= s0_fire && pick_completes;
  end

  always_ff @(posedge clk) begin
    if (s0_fire && s1_ready) s1_record <= formed;
  end

  // Stage 2: record address
  logic s2_valid;
  record_t s2_record;
  logic [ADDR_W-1:0] s2_addr;
  logic [ADDR_W-1:0] s2_base;
  logic [ADDR_W-1:0] s2_limit;
  logic s2_take;

  assign s2_ready = !s2_valid || s2_take;
  assign record_valid = s1_valid && s2_ready;
  assign record = s1_record;

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else if (s2_ready) s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_valid && s2_ready) begin
      s2_record <= s1_record;
      s2_addr   <= fields.status_addr + ADDR_W'({s1_record.cb, 3'b000});
      s2_base   <= fields.res_base;
      s2_limit  <= fields.res_limit;
    end
  end

  // Output queues
  logic beat_push;
  beat_t beat_in;
  logic beat_in_ready;
  logic burst_push;
  burst_t burst_in;
  logic burst_in_ready;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_level_unused;

  ly_wr_beat_fifo #(
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_push),
      .in_ready(beat_in_ready),
      .in_beat(beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_beat(beat)
  );

  ly_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(burst_push),
      .in_ready(burst_in_ready),
      .in_data(burst_in),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_data(burst),
      .level(burst_level_unused)
  );

  // Batching
  logic open;
  logic [TAG_W-1:0] open_tag;
  logic [ADDR_W-1:0] open_next;
  logic [ADDR_W-1:0] open_first;
  logic [ADDR_W-1:3] open_last;
  logic [ADDR_W-1:0] open_base;
  logic [ADDR_W-1:0] open_limit;
  logic [ADDR_W-1:0] open_burst_addr;
  logic [BEAT_INDEX_W-1:0] open_beats;
  logic [RECORD_COUNT_W-1:0] open_records;
  logic [DATA_W-1:0] fill_data;
  logic [STRB_W-1:0] fill_strb;
  logic room;
  logic append;
  logic new_beat;
  logic close;
  logic [1:0] lane;
  logic [DATA_W-1:0] lane_data;
  logic [STRB_W-1:0] lane_strb;

  assign room = beat_in_ready && burst_in_ready;
  assign lane = s2_addr[BEAT_SHIFT-1:3];
  assign append = open && s2_valid && (s2_record.tag == open_tag) && (s2_addr == open_next) &&
      (s2_addr[ADDR_W-1:BLOCK_SHIFT] == open_burst_addr[ADDR_W-1:BLOCK_SHIFT]);
  assign new_beat = (lane == '0);
  assign close = open && !append;
  assign s2_take = s2_valid && room;

  always_comb begin
    lane_data = '0;
    lane_strb = '0;
    lane_data[64*lane+:64] = record_bytes(s2_record);
    lane_strb[REC_BYTES*lane+:REC_BYTES] = '1;
  end

  assign beat_push = room && (close || (append && new_beat));
  assign beat_in = '{data: fill_data, strb: fill_strb, last: close};
  assign burst_push = room && close;

  always_comb begin
    burst_in = '0;
    burst_in.addr = open_burst_addr;
    burst_in.len = open_beats;
    burst_in.tag = open_tag;
    burst_in.drop = !in_window(open_first, {open_last, 3'b111}, open_base, open_limit);
    burst_in.records = open_records;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) open <= 1'b0;
    else if (room) open <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (room && s2_valid) begin
      open_next <= s2_addr + ADDR_W'(REC_BYTES);
      open_last <= s2_addr[ADDR_W-1:3];
      if (append) begin
        open_records <= open_records + 1'b1;
        if (new_beat) begin
          open_beats <= open_beats + 1'b1;
          fill_data  <= lane_data;
          fill_strb  <= lane_strb;
        end else begin
          fill_data <= fill_data | lane_data;
          fill_strb <= fill_strb | lane_strb;
        end
      end else begin
        open_tag <= s2_record.tag;
        open_first <= s2_addr;
        open_base <= s2_base;
        open_limit <= s2_limit;
        open_burst_addr <= {s2_addr[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)};
        open_beats <= '0;
        open_records <= RECORD_COUNT_W'(1);
        fill_data <= lane_data;
        fill_strb <= lane_strb;
      end
    end
  end

endmodule
