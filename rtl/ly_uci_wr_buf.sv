// UCI write buffer and its write requester. Finished beats wait in a 64-entry
// RAM, linked into one list per region and cut into runs of consecutive beats
// of one job inside a 4 KB page as they arrive. Whenever one of the four write
// slots is free, the region whose head beat is oldest sends its head run as one
// burst, so AW never waits on W, and the W side walks the run's links and
// frees each entry as it reads it.
module ly_uci_wr_buf
  import ly_pkg::TAG_W;
  import ly_pkg::LEN_W;
  import ly_pkg::BURST_MAX;
  import ly_uci_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    output logic in_ready,
    input logic [CLASS_W-1:0] in_class,
    input logic [TAG_W-1:0] in_tag,
    input uci_out_beat_t in_beat,

    ly_wr_if.req wr,

    output logic freed,
    output logic done_valid,
    output logic [TAG_W-1:0] done_tag,
    output logic [RUN_W-1:0] done_beats,
    output logic done_err
);

  localparam int unsigned STAMP_W = 12;
  localparam int unsigned QUOTA_W = $clog2(UCI_QUOTA + 1);
  localparam int unsigned RAM_W = BEAT_BYTES + BEAT_BYTES * UCI_W;
  localparam int unsigned WDATA_DEPTH = 4;
  localparam int unsigned WLEVEL_W = $clog2(WDATA_DEPTH + 1);

  typedef struct packed {
    logic [ENTRY_W-1:0] first;
    logic [RUN_W-1:0]   beats;
  } run_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [RUN_W-1:0] beats;
  } burst_t;

  typedef struct packed {
    logic [BEAT_BYTES-1:0] strb;
    logic [BEAT_BYTES-1:0][UCI_W-1:0] data;
    logic last;
  } w_beat_t;

  // Entries
  logic [BUFFER_BEATS-1:0] free;
  logic [BEAT_ADDR_W-1:0] entry_addr[BUFFER_BEATS];
  logic [TAG_W-1:0] entry_tag[BUFFER_BEATS];
  logic [STAMP_W-1:0] entry_stamp[BUFFER_BEATS];
  logic [ENTRY_W-1:0] entry_next[BUFFER_BEATS];
  logic [RUN_W-1:0] run_beats[BUFFER_BEATS];
  logic [ENTRY_W-1:0] run_last[BUFFER_BEATS];
  logic [STAMP_W-1:0] stamp;

  // Class lists
  logic [OUT_CLASSES-1:0][ENTRY_W-1:0] head;
  logic [OUT_CLASSES-1:0][ENTRY_W-1:0] tail;
  logic [OUT_CLASSES-1:0][ROOM_W-1:0] count;
  logic [OUT_CLASSES-1:0][ENTRY_W-1:0] tail_start;
  logic [OUT_CLASSES-1:0][RUN_W-1:0] tail_beats;
  logic [OUT_CLASSES-1:0] tail_open;
  logic [OUT_CLASSES-1:0][BEAT_ADDR_W-1:0] tail_follow;
  logic [OUT_CLASSES-1:0][TAG_W-1:0] tail_tag;

  // Append
  logic append;
  logic [ENTRY_W-1:0] alloc;
  logic joins;
  logic [OUT_CLASSES-1:0] issued;
  logic [OUT_CLASSES-1:0] appended;

  // Issue
  logic [QUOTA_W-1:0] outstanding;
  logic [OUT_CLASSES-1:0] waiting;
  logic [OUT_CLASSES-1:0][STAMP_W-1:0] head_stamp;
  logic [CLASS_W-1:0] pick;
  logic pick_any;
  logic [CLASS_W-1:0] pick_q;
  logic pick_valid_q;
  logic issue;
  logic [ENTRY_W-1:0] issue_entry;
  logic [RUN_W-1:0] issue_beats;
  logic issue_empties;
  logic [ENTRY_W-1:0] issue_after;
  logic aw_pending;
  logic aw_free;
  logic run_ready;
  logic burst_ready;

  // W side
  logic run_valid;
  run_t run_head;
  logic run_pop;
  logic [WLEVEL_W-1:0] wdata_level;
  logic walk_busy;
  logic [ENTRY_W-1:0] walk_entry;
  logic [RUN_W-1:0] walk_left;
  logic [ENTRY_W-1:0] read_entry;
  logic [RUN_W-1:0] read_left;
  logic read;
  logic read_pending;
  logic read_last;
  logic [RAM_W-1:0] read_data;
  logic wdata_room_unused;
  logic wdata_valid;
  w_beat_t wdata_out;
  logic burst_valid_unused;
  burst_t burst_head;
  logic [QUOTA_W-1:0] burst_level_unused;
  logic [QUOTA_W-1:0] run_level_unused;

  // Lowest free entry
  always_comb begin
    alloc = '0;
    for (int e = BUFFER_BEATS - 1; e >= 0; e--) begin
      if (free[e]) alloc = ENTRY_W'(e);
    end
  end

  assign in_ready = rst_n && (|free);
  assign append   = in_valid && in_ready;

  // Oldest head among the classes with beats waiting
  always_comb begin
    for (int c = 0; c < OUT_CLASSES; c++) begin
      waiting[c] = (count[c] != '0);
      head_stamp[c] = entry_stamp[head[c]];
    end
    pick_any = 1'b0;
    pick = '0;
    for (int c = OUT_CLASSES - 1; c >= 0; c--) begin
      logic older;
      older = 1'b1;
      for (int other = 0; other < OUT_CLASSES; other++) begin
        if (other != c && waiting[other]) begin
          if (other < c) older = older && signed'(head_stamp[c] - head_stamp[other]) < 0;
          else older = older && signed'(head_stamp[c] - head_stamp[other]) <= 0;
        end
      end
      if (waiting[c] && older) begin
        pick_any = 1'b1;
        pick = CLASS_W'(c);
      end
    end
  end

  // The pick is registered, and a cycle that issues picks nothing, so the next
  // pick sees the lists after the burst has left them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_q <= '0;
    end else begin
      pick_valid_q <= pick_any && !issue;
      pick_q <= pick;
    end
  end

  assign aw_free = !aw_pending || wr.aw_ready;
  assign issue = pick_valid_q && aw_free && (outstanding < QUOTA_W'(UCI_QUOTA)) && run_ready && burst_ready;
  assign issue_entry = head[pick_q];
  assign issue_beats = run_beats[issue_entry];
  assign issue_empties = (count[pick_q] == ROOM_W'(issue_beats));
  assign issue_after = entry_next[run_last[issue_entry]];

  // A beat joins the tail run when it follows it in memory, in the same job
  // and page. It never joins a run that leaves in the same cycle.
  assign joins = (count[in_class] != '0) && tail_open[in_class] && (in_beat.addr == tail_follow[in_class]) &&
      (in_tag == tail_tag[in_class]) && (in_beat.addr[PAGE_BEATS_W-1:0] != '0) &&
      (tail_beats[in_class] < RUN_W'(BURST_MAX)) && !(issue && (pick_q == in_class));

  // Entry tables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free  <= '1;
      stamp <= '0;
    end else begin
      if (append) begin
        free[alloc] <= 1'b0;
        stamp <= stamp + 1'b1;
      end
      if (read) free[read_entry] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (append) begin
      entry_addr[alloc]  <= in_beat.addr;
      entry_tag[alloc]   <= in_tag;
      entry_stamp[alloc] <= stamp;
      if (count[in_class] != '0) entry_next[tail[in_class]] <= alloc;
      if (joins) begin
        run_beats[tail_start[in_class]] <= tail_beats[in_class] + 1'b1;
        run_last[tail_start[in_class]]  <= alloc;
      end else begin
        run_beats[alloc] <= RUN_W'(1);
        run_last[alloc]  <= alloc;
      end
    end
  end

  // Class lists
  always_comb begin
    for (int c = 0; c < OUT_CLASSES; c++) begin
      issued[c]   = issue && (pick_q == CLASS_W'(c));
      appended[c] = append && (in_class == CLASS_W'(c));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      count <= '0;
      tail_start <= '0;
      tail_beats <= '0;
      tail_open <= '0;
      tail_follow <= '0;
      tail_tag <= '0;
    end else begin
      for (int c = 0; c < OUT_CLASSES; c++) begin
        count[c] <= count[c] - (issued[c] ? ROOM_W'(issue_beats) : '0) + ROOM_W'(appended[c]);

        if (issued[c] && !issue_empties) head[c] <= issue_after;
        else if (appended[c] && ((count[c] == '0) || (issued[c] && issue_empties))) head[c] <= alloc;

        if (issued[c] && issue_empties) tail_open[c] <= 1'b0;

        if (appended[c]) begin
          tail[c] <= alloc;
          tail_open[c] <= 1'b1;
          tail_follow[c] <= in_beat.addr + 1'b1;
          tail_tag[c] <= in_tag;
          if (joins) begin
            tail_beats[c] <= tail_beats[c] + 1'b1;
          end else begin
            tail_start[c] <= alloc;
            tail_beats[c] <= RUN_W'(1);
          end
        end
      end
    end
  end

  // Address channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending  <= 1'b0;
      wr.aw_addr  <= '0;
      wr.aw_len   <= '0;
      outstanding <= '0;
    end else begin
      if (aw_pending && wr.aw_ready) aw_pending <= 1'b0;
      if (issue) begin
        aw_pending <= 1'b1;
        wr.aw_addr <= {entry_addr[issue_entry], BYTE_W'(0)};
        wr.aw_len  <= LEN_W'(issue_beats - 1'b1);
      end
      outstanding <= outstanding + QUOTA_W'(issue) - QUOTA_W'(wr.b_valid);
    end
  end

  // Runs for the W side and bursts for the responses, one each per slot
  ly_fifo #(
      .WIDTH($bits(run_t)),
      .DEPTH(UCI_QUOTA)
  ) u_runs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_ready(run_ready),
      .in_data({issue_entry, issue_beats}),
      .out_valid(run_valid),
      .out_ready(run_pop),
      .out_data(run_head),
      .level(run_level_unused)
  );

  ly_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(UCI_QUOTA)
  ) u_bursts (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_ready(burst_ready),
      .in_data({entry_tag[issue_entry], issue_beats}),
      .out_valid(burst_valid_unused),
      .out_ready(wr.b_valid),
      .out_data(burst_head),
      .level(burst_level_unused)
  );

  // W side: one RAM read a cycle while the data queue has room for it
  assign read_entry = walk_busy ? walk_entry : run_head.first;
  assign read_left = walk_busy ? walk_left : run_head.beats;
  assign read = run_valid && ((WLEVEL_W + 1)'(wdata_level) + (WLEVEL_W + 1)'(read_pending) < (WLEVEL_W + 1)'(WDATA_DEPTH));
  assign run_pop = read && (read_left == RUN_W'(1));
  assign freed = read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_busy <= 1'b0;
      walk_entry <= '0;
      walk_left <= '0;
      read_pending <= 1'b0;
      read_last <= 1'b0;
    end else begin
      read_pending <= read;
      if (read) begin
        read_last  <= (read_left == RUN_W'(1));
        walk_busy  <= (read_left != RUN_W'(1));
        walk_entry <= entry_next[read_entry];
        walk_left  <= read_left - 1'b1;
      end
    end
  end

  ly_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(BUFFER_BEATS),
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_ram (
      .clk(clk),
      .rd_en(read),
      .rd_addr(read_entry),
      .rd_data(read_data),
      .wr_en(append),
      .wr_addr(alloc),
      .wr_data({in_beat.strb, in_beat.data})
  );

  ly_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(WDATA_DEPTH)
  ) u_wdata (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending),
      .in_ready(wdata_room_unused),
      .in_data({read_data, read_last}),
      .out_valid(wdata_valid),
      .out_ready(wr.w_ready),
      .out_data(wdata_out),
      .level(wdata_level)
  );

  // Both channels are quiet while in reset
  assign wr.aw_valid = rst_n && aw_pending;
  assign wr.w_valid = rst_n && wdata_valid;
  assign wr.w_data = wdata_out.data;
  assign wr.w_strb = wdata_out.strb;
  assign wr.w_last = wdata_out.last;

  // Responses
  assign done_valid = wr.b_valid;
  assign done_tag = burst_head.tag;
  assign done_beats = burst_head.beats;
  assign done_err = wr.b_err;

endmodule
