// Completion order of the result writer, as proved on ly_wr_track, and the job queue rules the proof takes as given
module ly_wr_fv_chk
  import ly_pkg::*;
  import ly_wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic job_valid,
    input logic job_ready,
    input logic [TAG_W-1:0] job_tag,
    input logic [UE_W-1:0] job_ue,
    input logic [15:0] job_slot,
    input logic [31:0] job_sw_tag,
    input logic [HARQ_W-1:0] job_harq,

    input logic end_valid,
    input logic [TAG_W-1:0] end_tag,
    input logic [UE_W-1:0] end_ue,
    input logic [HARQ_W-1:0] end_harq,

    input logic free_valid,
    input logic [TAG_W-1:0] free_tag,

    input logic   burst_valid,
    input logic   burst_ready,
    input burst_t burst,
    input logic   beat_valid,
    input logic   beat_ready,
    input beat_t  beat,

    input logic [ADDR_W-1:0] cpl_base[UES],
    input logic [15:0] cpl_size[UES]
);

  localparam int unsigned COUNT_W = $clog2(TAGS_PER_UE + 1);
  localparam int unsigned SLOT_W = $clog2(TAGS_PER_UE);

  logic job_take;
  logic burst_take;
  logic beat_take;

  assign job_take   = job_valid && job_ready;
  assign burst_take = burst_valid && burst_ready;
  assign beat_take  = beat_valid && beat_ready;

  // Tags held, for the job queue rules
  logic [JOBS-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int t = 0; t < JOBS; t++) begin
        if (job_take && job_tag == TAG_W'(t)) held[t] <= 1'b1;
        else if (free_valid && free_tag == TAG_W'(t)) held[t] <= 1'b0;
      end
    end
  end

  tag_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> !held[job_tag]);

  // Burst and beat of the entry being written
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [15:0] slot;
  } entry_burst_t;

  typedef struct packed {
    logic [15:0] slot;
    logic [31:0] sw_tag;
  } entry_beat_t;

  logic burst_seen;
  entry_burst_t burst_held;
  entry_burst_t burst_now;
  logic beat_seen;
  entry_beat_t beat_held;
  entry_beat_t beat_now;
  logic entry_done;
  entry_burst_t entry_burst;
  entry_beat_t entry_beat;
  logic [UE_W-1:0] entry_ue;
  logic unused_beat_fields;

  assign burst_now = '{addr: burst.addr, tag: burst.tag, ue: burst.ue, slot: burst.slot};
  assign beat_now = '{slot: beat.data[63:48], sw_tag: beat.data[31:0]};
  assign unused_beat_fields = ^{burst.len, burst.drop, burst.cb_end, burst.records, beat.data[DATA_W-1:64], beat.data[47:32], beat.strb, beat.last};
  assign entry_burst = burst_take ? burst_now : burst_held;
  assign entry_beat = beat_take ? beat_now : beat_held;
  assign entry_done = (burst_seen || burst_take) && (beat_seen || beat_take);
  assign entry_ue = entry_burst.ue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_seen <= 1'b0;
      beat_seen  <= 1'b0;
    end else if (entry_done) begin
      burst_seen <= 1'b0;
      beat_seen  <= 1'b0;
    end else begin
      if (burst_take) begin
        burst_seen <= 1'b1;
        burst_held <= burst_now;
      end
      if (beat_take) begin
        beat_seen <= 1'b1;
        beat_held <= beat_now;
      end
    end
  end

  one_burst_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) burst_take |-> !burst_seen);
  one_beat_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> !beat_seen);

  // Jobs of each UE in arrival order, and each ring's next entry
  logic [TAG_W-1:0] expect_tag[UES][TAGS_PER_UE];
  logic [15:0] expect_slot[UES][TAGS_PER_UE];
  logic [31:0] expect_sw_tag[UES][TAGS_PER_UE];
  logic [SLOT_W-1:0] expect_head[UES];
  logic [COUNT_W-1:0] expect_count[UES];
  logic [15:0] ring_index[UES];

  always_ff @(posedge clk) begin
    if (job_take) begin
      expect_tag[job_ue][SLOT_W'(expect_head[job_ue]+SLOT_W'(expect_count[job_ue]))] <= job_tag;
      expect_slot[job_ue][SLOT_W'(expect_head[job_ue]+SLOT_W'(expect_count[job_ue]))] <= job_slot;
      expect_sw_tag[job_ue][SLOT_W'(expect_head[job_ue]+SLOT_W'(expect_count[job_ue]))] <= job_sw_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) begin
        expect_head[u]  <= '0;
        expect_count[u] <= '0;
        ring_index[u]   <= '0;
      end
    end else begin
      for (int u = 0; u < UES; u++) begin
        logic push;
        logic pop;
        push = job_take && job_ue == UE_W'(u);
        pop  = entry_done && entry_ue == UE_W'(u);
        expect_count[u] <= expect_count[u] + COUNT_W'(push) - COUNT_W'(pop);
        if (pop) begin
          expect_head[u] <= expect_head[u] + 1'b1;
          ring_index[u]  <= (ring_index[u] + 16'd1 >= cpl_size[u]) ? '0 : ring_index[u] + 16'd1;
        end
      end
    end
  end

  tags_per_ue :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> expect_count[job_ue] < COUNT_W'(TAGS_PER_UE));

  // Every entry is the next job of its UE, at the UE's next ring position
  logic [TAG_W-1:0] head_tag;
  logic [15:0] head_slot;
  logic [31:0] head_sw_tag;
  logic [ADDR_W-1:0] head_addr;

  assign head_tag = expect_tag[entry_ue][expect_head[entry_ue]];
  assign head_slot = expect_slot[entry_ue][expect_head[entry_ue]];
  assign head_sw_tag = expect_sw_tag[entry_ue][expect_head[entry_ue]];
  assign head_addr = cpl_base[entry_ue] + ADDR_W'({ring_index[entry_ue], 5'd0});

  entry_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) entry_done |-> expect_count[entry_ue] != '0);
  entry_in_job_order :
  assert property (@(posedge clk) disable iff (!rst_n) entry_done |-> entry_burst.tag == head_tag);
  entry_slot :
  assert property (@(posedge clk) disable iff (!rst_n) entry_done |-> entry_burst.slot == head_slot && entry_beat.slot == head_slot);
  entry_software_tag :
  assert property (@(posedge clk) disable iff (!rst_n) entry_done |-> entry_beat.sw_tag == head_sw_tag);
  entry_ring_position :
  assert property (@(posedge clk) disable iff (!rst_n) entry_done |-> entry_burst.addr == head_addr);

  // A job end names the job's own UE and process
  logic [  UE_W-1:0] tag_ue  [JOBS];
  logic [HARQ_W-1:0] tag_harq[JOBS];

  always_ff @(posedge clk) begin
    if (job_take) begin
      tag_ue[job_tag]   <= job_ue;
      tag_harq[job_tag] <= job_harq;
    end
  end

  end_names_job :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> end_ue == tag_ue[end_tag] && end_harq == tag_harq[end_tag]);

endmodule

bind ly_wr_track ly_wr_fv_chk u_ly_wr_fv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_tag(job.job.tag),
    .job_ue(job.job.ue),
    .job_slot(job.job.slot),
    .job_sw_tag(job.job.desc.sw_tag),
    .job_harq(job.job.desc.harq),
    .end_valid(end_valid),
    .end_tag(end_tag),
    .end_ue(end_ue),
    .end_harq(end_harq),
    .free_valid(tag_free.valid),
    .free_tag(tag_free.tag),
    .burst_valid(burst_valid),
    .burst_ready(burst_ready),
    .burst(burst),
    .beat_valid(beat_valid),
    .beat_ready(beat_ready),
    .beat(beat),
    .cpl_base(cfg.cpl_base),
    .cpl_size(cfg.cpl_size)
);
