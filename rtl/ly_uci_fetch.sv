// Fetch side of ly_uci. We queue the walker's classified beats for the
// extractor and group them into LLR read commands of up to 16 consecutive beats
// inside one 4 KB page. A command of a first load waits until the UCI write
// buffer has room for its UCI bytes, and that room is reserved before the
// command is offered. A reload queues and asks only for the beats that hold
// UL-SCH bytes, and reserves nothing.
//
// The first command of a first load also reserves one entry per class for the
// partial beats that a deadline stop flushes. The block keeps those entries
// until its last beat or its stop beat hands them back, because a stop can
// come when no command of the block is left to pay for the flush.
module ly_uci_fetch
  import ly_pkg::BURST_MAX;
  import ly_uci_pkg::*;
  import ly_uci_out_pkg::CREDIT_W;
  import ly_uci_out_pkg::ROOM_W;
  import ly_uci_out_pkg::REGION_W;
  import ly_uci_out_pkg::credit_spare;
#(
    parameter int unsigned SEQ_W = 2,
    parameter int unsigned QUEUE_DEPTH = 256,
    parameter int unsigned COMMANDS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [SEQ_W-1:0] walk_seq,
    input logic walk_new,
    input logic walk_reload,
    input logic [REGION_W-1:0] walk_regions,
    input logic walk_drop,
    input logic [6:0] page_beat,

    input logic beat_valid,
    output logic beat_ready,
    input logic [BEAT_W-1:0] beat_index,
    input byte_class_e [BEAT_BYTES-1:0] beat_class,
    input logic [UCI_BYTES_W-1:0] beat_uci_bytes,
    input logic [ULSCH_BYTES_W-1:0] beat_ulsch_bytes,
    input logic beat_walk_end,

    input logic [(1<<SEQ_W)-1:0] seq_aborted,
    output logic fetch_valid,
    input logic fetch_ready,
    output logic [BEAT_W-1:0] fetch_beat,
    output logic [$clog2(BURST_MAX+1)-1:0] fetch_beats,
    output logic fetch_last,
    output logic [SEQ_W-1:0] fetch_seq,

    input logic [ROOM_W-1:0] room,
    output logic reserve_valid,
    output logic [CREDIT_W-1:0] reserve_entries,
    output logic [SEQ_W-1:0] reserve_seq,

    output logic queue_valid,
    input logic queue_ready,
    output logic [SEQ_W-1:0] queue_seq,
    output byte_class_e [BEAT_BYTES-1:0] queue_class,
    output logic queue_burst_end,
    output logic [CREDIT_W-1:0] queue_credit,
    output logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_level
);

  localparam int unsigned RUN_W = $clog2(BURST_MAX + 1);
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned NEED_W = UCI_BYTES_W + 4;
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_W = $clog2(HEAD_DEPTH);

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    byte_class_e [BEAT_BYTES-1:0] classes;
    logic burst_end;
    logic [CREDIT_W-1:0] credit;
  } entry_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [BEAT_W-1:0] beat;
    logic [RUN_W-1:0] beats;
    logic last;
    logic [CREDIT_W-1:0] credit;
  } command_t;

  // Command being grouped
  logic open;
  logic [BEAT_W-1:0] open_beat;
  logic [RUN_W-1:0] open_beats;
  logic [NEED_W-1:0] open_bytes;
  logic take;
  logic keep;
  logic skip_close;
  logic [RUN_W-1:0] run_beats;
  logic [BEAT_W-1:0] run_beat;
  logic [NEED_W-1:0] run_bytes;
  logic page_end;
  logic close;
  logic [CREDIT_W-1:0] credit;
  logic walk_first;
  command_t command;
  logic command_push;

  // Commands waiting for room and for the LLR fetch
  logic cmd_in_ready;
  logic cmd_valid;
  command_t cmd_head;
  logic cmd_pop;
  logic head_reserved;
  logic head_aborted;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(COMMANDS+1)-1:0] cmd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue
  entry_t push_entry;
  logic push;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [LEVEL_W-1:0] ram_level;
  logic ram_read;
  logic read_pending;
  logic [$bits(entry_t)-1:0] ram_data;
  entry_t head_store[HEAD_DEPTH];
  logic [HEAD_W-1:0] head_wr;
  logic [HEAD_W-1:0] head_rd;
  logic [HEAD_W:0] head_level;
  logic head_pop;
  entry_t queue_head;

  // Grouping. The beats of a first load always follow each other, and a
  // reload's run ends at the first beat without UL-SCH bytes.
  assign beat_ready = walk_drop || ((ram_level < LEVEL_W'(QUEUE_DEPTH)) && cmd_in_ready);
  assign take = beat_valid && beat_ready && !walk_drop;
  assign keep = !walk_reload || (beat_ulsch_bytes != '0);
  assign skip_close = take && !keep && open;

  assign run_beats = open ? open_beats + 1'b1 : RUN_W'(1);
  assign run_beat = open ? open_beat : beat_index;
  assign run_bytes = (open ? open_bytes : '0) + (walk_reload ? '0 : NEED_W'(beat_uci_bytes));
  assign page_end = ((page_beat + beat_index[6:0]) == 7'h7f);
  assign close = take && keep && (beat_walk_end || page_end || (run_beats == RUN_W'(BURST_MAX)));
  assign credit = walk_reload ? '0 : CREDIT_W'((run_bytes + NEED_W'(BEAT_BYTES - 1)) >> BYTE_W) + CREDIT_W'(credit_spare(walk_regions));

  always_ff @(posedge clk) begin
    if (!rst_n || walk_drop) begin
      open <= 1'b0;
      open_beat <= '0;
      open_beats <= '0;
      open_bytes <= '0;
    end else if (skip_close) begin
      open <= 1'b0;
    end else if (take && keep) begin
      open <= !close;
      open_beat <= run_beat;
      open_beats <= run_beats;
      open_bytes <= run_bytes;
    end
  end

  always_comb begin
    command.seq = walk_seq;
    if (skip_close) begin
      command.beat   = open_beat;
      command.beats  = open_beats;
      command.last   = beat_walk_end;
      command.credit = '0;
    end else begin
      command.beat   = run_beat;
      command.beats  = run_beats;
      command.last   = beat_walk_end;
      command.credit = credit + ((walk_first && !walk_reload) ? CREDIT_W'(walk_regions) : '0);
    end
  end
  assign command_push = close || skip_close;

  always_ff @(posedge clk) begin
    if (!rst_n) walk_first <= 1'b0;
    else if (walk_new) walk_first <= 1'b1;
    else if (command_push) walk_first <= 1'b0;
  end

  ly_fifo #(
      .WIDTH($bits(command_t)),
      .DEPTH(COMMANDS)
  ) u_commands (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(command_push),
      .in_ready(cmd_in_ready),
      .in_data(command),
      .out_valid(cmd_valid),
      .out_ready(cmd_pop),
      .out_data(cmd_head),
      .level(cmd_level)
  );

  // Reservation, then the offer. A command of a stopped block is dropped, and
  // what it reserved goes back with the block's stop beat.
  assign head_aborted = seq_aborted[cmd_head.seq];
  assign reserve_valid = cmd_valid && !head_reserved && !head_aborted && (room >= ROOM_W'(cmd_head.credit)) && (cmd_head.credit != '0);
  assign reserve_entries = cmd_head.credit;
  assign reserve_seq = cmd_head.seq;
  assign fetch_valid = cmd_valid && head_reserved && !head_aborted;
  assign fetch_beat = cmd_head.beat;
  assign fetch_beats = cmd_head.beats;
  assign fetch_last = cmd_head.last;
  assign fetch_seq = cmd_head.seq;
  assign cmd_pop = cmd_valid && (head_aborted || (fetch_valid && fetch_ready));

  always_ff @(posedge clk) begin
    if (!rst_n || cmd_pop) head_reserved <= 1'b0;
    else if (reserve_valid || (cmd_valid && !head_aborted && (cmd_head.credit == '0))) head_reserved <= 1'b1;
  end

  // Classification queue
  always_comb begin
    push_entry.seq = walk_seq;
    push_entry.classes = beat_class;
    push_entry.burst_end = close && !walk_reload;
    push_entry.credit = credit;
  end
  assign push = take && keep;

  ly_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_DEPTH),
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_queue (
      .clk(clk),
      .rd_en(ram_read),
      .rd_addr(rd_ptr),
      .rd_data(ram_data),
      .wr_en(push),
      .wr_addr(wr_ptr),
      .wr_data(push_entry)
  );

  // A read is started only while the head registers have room for it
  assign ram_read = (ram_level != '0) && ((head_level + (HEAD_W + 1)'(read_pending)) < (HEAD_W + 1)'(HEAD_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      ram_level <= '0;
      read_pending <= 1'b0;
    end else begin
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (ram_read) rd_ptr <= rd_ptr + 1'b1;
      ram_level <= ram_level + LEVEL_W'(push) - LEVEL_W'(ram_read);
      read_pending <= ram_read;
    end
  end

  // Head registers
  assign queue_valid = (head_level != '0);
  assign queue_head = head_store[head_rd];
  assign head_pop = queue_valid && queue_ready;
  assign queue_seq = queue_head.seq;
  assign queue_class = queue_head.classes;
  assign queue_burst_end = queue_head.burst_end;
  assign queue_credit = queue_head.credit;
  assign queue_level = ram_level + LEVEL_W'(head_level) + LEVEL_W'(read_pending);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_wr <= '0;
      head_rd <= '0;
      head_level <= '0;
    end else begin
      if (read_pending) head_wr <= head_wr + 1'b1;
      if (head_pop) head_rd <= head_rd + 1'b1;
      head_level <= head_level + (HEAD_W + 1)'(read_pending) - (HEAD_W + 1)'(head_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) head_store[head_wr] <= ram_data;
  end

endmodule
