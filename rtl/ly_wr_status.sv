// CB status record writer. Each first load that the loader starts opens an entry in a small
// associative table, and the CB's result from the core or the scheduler meets the loader's
// soft-buffer done report there, in either order. A result whose CB has no entry never reached
// phase 2 and forms its record at once. The loader starts a first load only while the table has
// room, so the table never overflows. Records are formed one a cycle, and records that are
// contiguous in the job's status buffer are packed into one burst. A burst closes at a 512-byte
// block boundary, at a record that does not follow on, or when no record arrives in a cycle.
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

  // One entry per open CB, from the start of its first phase 2 to its record. The loader starts
  // no first load while PENDING CBs are open. The only open CBs that need the loader to make
  // progress are evicted ones waiting for a reload, at most one per context, so holding back
  // first loads never stalls the table.
  localparam int unsigned PENDING = 32;
  localparam int unsigned OPEN_W = $clog2(PENDING + 1);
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
  logic pend_has_result[PENDING];
  logic pend_has_report[PENDING];
  logic pend_decoded[PENDING];
  cb_result_t pend_result[PENDING];
  err_e pend_sb_err[PENDING];

  // Results from the scheduler and the core pass a two-entry queue each, so that no ready
  // crosses back into those units' queues and a batch of fail results still comes one a cycle
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [C_W-1:0] cb;
    logic loaded;
    cb_result_t result;
  } result_t;

  logic fail_valid;
  logic fail_room;
  result_t fail_head;
  logic dec_valid;
  logic dec_room;
  result_t dec_head;
  logic fail_take;
  logic dec_take;
  logic [1:0] fail_level_unused;
  logic [1:0] dec_level_unused;

  assign fail_result.ready = rst_n && fail_room;
  assign dec_result.ready  = rst_n && dec_room;

  ly_fifo #(
      .WIDTH($bits(result_t)),
      .DEPTH(2)
  ) u_fail_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fail_result.valid),
      .in_ready(fail_room),
      .in_data({fail_result.tag, fail_result.cb, fail_result.loaded, fail_result.result}),
      .out_valid(fail_valid),
      .out_ready(fail_take),
      .out_data(fail_head),
      .level(fail_level_unused)
  );

  // A decoded code block always had a phase 2, so its result always pairs
  ly_fifo #(
      .WIDTH($bits(result_t)),
      .DEPTH(2)
  ) u_dec_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dec_result.valid),
      .in_ready(dec_room),
      .in_data({dec_result.tag, dec_result.cb, 1'b1, dec_result.result}),
      .out_valid(dec_valid),
      .out_ready(dec_take),
      .out_data(dec_head),
      .level(dec_level_unused)
  );

  // Inputs side by side
  logic in_valid[INPUT_SLOTS];
  logic [TAG_W-1:0] in_tag[INPUT_SLOTS];
  logic [C_W-1:0] in_cb[INPUT_SLOTS];
  logic in_loaded[INPUT_SLOTS];

  assign in_valid[IN_FAIL] = fail_valid;
  assign in_tag[IN_FAIL] = fail_head.tag;
  assign in_cb[IN_FAIL] = fail_head.cb;
  assign in_loaded[IN_FAIL] = fail_head.loaded;
  assign in_valid[IN_DEC] = dec_valid;
  assign in_tag[IN_DEC] = dec_head.tag;
  assign in_cb[IN_DEC] = dec_head.cb;
  assign in_loaded[IN_DEC] = dec_head.loaded;
  assign in_valid[IN_SB] = sbdone.valid;
  assign in_tag[IN_SB] = sbdone.tag;
  assign in_cb[IN_SB] = sbdone.cb;
  assign in_loaded[IN_SB] = 1'b1;
  assign in_valid[INPUT_SLOTS-1] = 1'b0;
  assign in_tag[INPUT_SLOTS-1] = '0;
  assign in_cb[INPUT_SLOTS-1] = '0;
  assign in_loaded[INPUT_SLOTS-1] = 1'b0;

  // Round-robin choice of one event a cycle. Every event can go on at once, because its entry,
  // if it has one, was opened when its first load started.
  logic [1:0] last_pick;
  logic [1:0] pick;
  logic pick_valid;
  logic pick_fire;
  logic event_room;

  always_comb begin
    pick = last_pick;
    pick_valid = 1'b0;
    for (int step = INPUTS; step >= 1; step--) begin
      logic [1:0] k;
      k = rotate(last_pick, 2'(step), 3'(INPUTS));
      if (in_valid[k]) begin
        pick = k;
        pick_valid = 1'b1;
      end
    end
  end

  assign pick_fire = rst_n && pick_valid && event_room;
  assign fail_take = pick_fire && (pick == 2'(IN_FAIL));
  assign dec_take = pick_fire && (pick == 2'(IN_DEC));
  assign sbdone.ready = pick_fire && (pick == 2'(IN_SB));

  always_ff @(posedge clk) begin
    if (!rst_n) last_pick <= 2'(INPUTS - 1);
    else if (pick_fire) last_pick <= pick;
  end

  // Picked event, matched against the table in the next cycle
  logic event_valid;
  logic [TAG_W-1:0] event_tag;
  logic [C_W-1:0] event_cb;
  // The scheduler's view of whether the CB reached phase 2, read by the checker only, which
  // asserts that it agrees with the table
  /* verilator lint_off UNUSEDSIGNAL */
  logic event_loaded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic event_is_sb;
  logic event_decoded;
  cb_result_t event_result;
  err_e event_sb_err;
  logic match_fire;
  logic s1_ready;

  assign event_room = !event_valid || match_fire;
  assign match_fire = event_valid && s1_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) event_valid <= 1'b0;
    else if (event_room) event_valid <= pick_fire;
  end

  always_ff @(posedge clk) begin
    if (pick_fire) begin
      event_tag <= in_tag[pick];
      event_cb <= in_cb[pick];
      event_loaded <= in_loaded[pick];
      event_is_sb <= (pick == 2'(IN_SB));
      event_decoded <= (pick == 2'(IN_DEC));
      event_result <= (pick == 2'(IN_DEC)) ? dec_head.result : fail_head.result;
      event_sb_err <= sbdone.err;
    end
  end

  // Entries opened by the loader's starts, a cycle after the start
  logic opening;
  logic [TAG_W-1:0] opening_tag;
  logic [C_W-1:0] opening_cb;

  always_ff @(posedge clk) begin
    if (!rst_n) opening <= 1'b0;
    else opening <= sbdone.start;
  end

  always_ff @(posedge clk) begin
    if (sbdone.start) begin
      opening_tag <= sbdone.start_tag;
      opening_cb  <= sbdone.start_cb;
    end
  end

  // Lookup. The checker asserts that no opening finds its code block open
  // already, so at most one entry matches. The match is kept one-hot and the
  // entry read and written through it, because encoding it to an index, then
  // muxing and decoding that, ran past the clock in the large build.
  logic hit;
  logic [PENDING-1:0] hit_entry;
  logic hit_has_result;
  logic hit_has_report;
  logic hit_decoded;
  cb_result_t hit_result;
  err_e hit_sb_err;
  logic [PENDING_W-1:0] free_index;
  // Read by the checker only, which asserts that an opening always finds a free entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_found;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    hit_has_result = 1'b0;
    hit_has_report = 1'b0;
    hit_decoded = 1'b0;
    hit_result = '0;
    hit_sb_err = ERR_NONE;
    for (int e = 0; e < PENDING; e++) begin
      hit_entry[e] = pend_valid[e] && pend_tag[e] == event_tag && pend_cb[e] == event_cb;
      if (hit_entry[e]) begin
        hit_has_result = hit_has_result | pend_has_result[e];
        hit_has_report = hit_has_report | pend_has_report[e];
        hit_decoded = hit_decoded | pend_decoded[e];
        hit_result = hit_result | pend_result[e];
        hit_sb_err = err_e'(hit_sb_err | pend_sb_err[e]);
      end
    end
    hit = |hit_entry;
    free_found = 1'b0;
    free_index = '0;
    for (int e = PENDING - 1; e >= 0; e--) begin
      if (!pend_valid[e]) begin
        free_found = 1'b1;
        free_index = PENDING_W'(e);
      end
    end
  end

  // Pairing. A result without an entry forms its record at once. A result or a report with an
  // entry completes it when the entry holds the other half, and is kept there otherwise.
  logic completes;
  cb_result_t match_result;
  logic match_decoded;
  err_e match_sb_err;
  record_t formed;

  assign completes = event_is_sb ? hit_has_result : (!hit || hit_has_report);

  always_comb begin
    if (event_is_sb) begin
      match_result  = hit_result;
      match_decoded = hit_decoded;
      match_sb_err  = event_sb_err;
    end else begin
      match_result  = event_result;
      match_decoded = event_decoded;
      match_sb_err  = hit_sb_err;
    end
  end

  always_comb begin
    formed = '0;
    formed.tag = event_tag;
    formed.cb = event_cb;
    formed.decoded = match_decoded;
    formed.error = (match_result.error != ERR_NONE) ? match_result.error : match_sb_err;
    formed.pass = match_result.pass && (formed.error == ERR_NONE);
    formed.crc24b_ok = match_result.crc24b_ok;
    formed.combined = match_result.combined;
    formed.flush_warn = match_result.flush_warn;
    formed.reloaded = match_result.reloaded;
    formed.iterations = match_result.iterations;
    formed.syndrome = match_result.syndrome;
  end

  // Open CBs and the loader's room. A start counts at once and a closed entry a cycle late,
  // which only ever holds a first load back a cycle longer.
  logic [OPEN_W-1:0] blocks_open;
  logic [OPEN_W-1:0] blocks_open_next;
  logic pair_close;
  logic pair_done;

  assign pair_close = match_fire && hit && completes;
  assign blocks_open_next = blocks_open + OPEN_W'(sbdone.start) - OPEN_W'(pair_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_done   <= 1'b0;
      blocks_open <= '0;
      sbdone.room <= 1'b1;
    end else begin
      pair_done   <= pair_close;
      blocks_open <= blocks_open_next;
      sbdone.room <= (blocks_open_next < OPEN_W'(PENDING));
    end
  end

  // An opening takes a free entry and an event only ever changes a valid one, so the two never
  // meet on one entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < PENDING; e++) pend_valid[e] <= 1'b0;
    end else begin
      if (opening) pend_valid[free_index] <= 1'b1;
      for (int e = 0; e < PENDING; e++) begin
        if (pair_close && hit_entry[e]) pend_valid[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (opening) begin
      pend_tag[free_index] <= opening_tag;
      pend_cb[free_index] <= opening_cb;
      pend_has_result[free_index] <= 1'b0;
      pend_has_report[free_index] <= 1'b0;
    end
    for (int e = 0; e < PENDING; e++) begin
      if (match_fire && hit_entry[e] && !completes) begin
        if (event_is_sb) begin
          pend_has_report[e] <= 1'b1;
          pend_sb_err[e] <= event_sb_err;
        end else begin
          pend_has_result[e] <= 1'b1;
          pend_result[e] <= event_result;
          pend_decoded[e] <= event_decoded;
        end
      end
    end
  end

  // Stage 1: record with its job fields
  job_fields_t fields;
  logic s1_valid;
  record_t s1_record;
  logic s2_ready;

  ly_ram_1r1w #(
      .WIDTH($bits(job_fields_t)),
      .DEPTH(JOBS),
      // Stage 2 takes the fields as long as stage 1 stalls
      .HOLD_READ(1'b1),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_job_ram (
      .clk(clk),
      .rd_en(match_fire),
      .rd_addr(event_tag),
      .rd_data(fields),
      .wr_en(job_write),
      .wr_addr(job_tag),
      .wr_data({job_status_addr, job_res_base, job_res_limit})
  );

  assign s1_ready = !s1_valid || s2_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (s1_ready) s1_valid <= match_fire && completes;
  end

  always_ff @(posedge clk) begin
    if (match_fire) s1_record <= formed;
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
