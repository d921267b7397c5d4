// Soft-buffer reads of phase 2. Bursts go out ahead of the stream as long as
// the return buffer has room for them, so R is always taken. A burst outside
// the window, or one that overlaps a soft-buffer write still waiting for its
// response, is not issued.
module ly_harq_rd
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    // Soft-buffer start and window in 32-byte beats
    input logic [ADDR_W-6:0] base,
    input logic [NCB_W-1:0] words,
    input logic [ADDR_W-6:0] window_lo,
    input logic [ADDR_W-6:0] window_hi,
    input logic stop,

    // Next burst for the writer's overlap check: its first beat, and its last
    // beat as the boundary after check_lo (check_cut) or else check_end
    output logic [ADDR_W-6:0] check_lo,
    output logic [ADDR_W-6:0] check_end,
    output logic check_cut,
    input logic overlap,

    ly_rd_if.req rd,

    output logic [8:0] ready_beats,
    input logic pop,
    output logic [DATA_W-1:0] pop_data,

    output logic err_read,
    output logic err_window,
    output logic idle
);

  localparam int unsigned DEPTH = QUOTA_RD_SB * BURST_MAX;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned BEAT_ADDR_W = ADDR_W - 5;

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [8:0] held;
  logic [8:0] reserved;
  logic [NCB_W-1:0] left;
  logic [BEAT_ADDR_W-1:0] next_beat;
  logic [BEAT_ADDR_W-1:0] window_lo_beat;
  logic [BEAT_ADDR_W-1:0] window_hi_beat;
  logic [BEAT_ADDR_W:0] last_beat;

  // Next burst, up to 16 beats and never across a 512-byte boundary. Its
  // last beat is a boundary or the block's last beat, so no adder sits in
  // front of the window and overlap compares.
  //
  // We plan the next burst a cycle ahead and register its length with the
  // answers of the window check and of the writer's overlap check, so issue
  // starts from flops. The plan is stale for one cycle after start or issue.
  // After an issue that cycle is free, since the burst's AR is still pending.
  logic [4:0] to_boundary;
  logic to_boundary_only;
  logic [4:0] plan_beats;
  logic [BEAT_ADDR_W:0] plan_last;
  logic [4:0] burst_beats;
  logic burst_planned;
  logic room;
  logic in_window;
  logic want;
  logic issue;
  logic ar_pending;

  assign to_boundary = 5'd16 - {1'b0, next_beat[3:0]};
  assign to_boundary_only = NCB_W'(to_boundary) < left;
  assign plan_beats = to_boundary_only ? to_boundary : 5'(left);
  assign plan_last = to_boundary_only ? {1'b0, next_beat[BEAT_ADDR_W-1:4], 4'hf} : last_beat;
  assign room = (9'(DEPTH) - held - reserved) >= 9'(burst_beats);
  assign want = burst_planned && !ar_pending && !start && (left != '0) && !stop && !err_window && !err_read;
  assign issue = want && in_window && room && !overlap;
  assign check_lo = next_beat;
  assign check_end = last_beat[BEAT_ADDR_W-1:0];
  assign check_cut = to_boundary_only;

  always_ff @(posedge clk) begin
    burst_beats <= plan_beats;
    in_window   <= (next_beat >= window_lo_beat) && (plan_last < {1'b0, window_hi_beat});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) burst_planned <= 1'b0;
    else burst_planned <= !start && !issue;
  end

  // Both outcomes of the reservation are summed ahead, so that issue only selects
  logic [8:0] reserved_returned;

  assign reserved_returned = reserved - (rd.r_valid ? 9'd1 : 9'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_pending <= 1'b0;
      left <= '0;
      reserved <= '0;
      err_read <= 1'b0;
      err_window <= 1'b0;
    end else begin
      if (start) begin
        left <= words;
        err_read <= 1'b0;
        err_window <= 1'b0;
      end else if (rd.ar_valid && rd.ar_ready) begin
        ar_pending <= 1'b0;
      end else if (want && !in_window) begin
        err_window <= 1'b1;
      end else if (issue) begin
        ar_pending <= 1'b1;
        left <= left - NCB_W'(burst_beats);
      end

      // A stopped block drops the bursts it has not issued. Its stop ends as
      // the next block arrives, and the rest would then go out ahead of that
      // block's start.
      if (stop && !start) left <= '0;

      if (rd.r_valid && rd.r_err) err_read <= 1'b1;
      reserved <= issue ? reserved_returned + 9'(burst_beats) : reserved_returned;
    end
  end

  assign rd.ar_valid = rst_n && ar_pending;

  // Address fields are data, qualified by ar_valid
  always_ff @(posedge clk) begin
    if (start) begin
      next_beat <= base;
      last_beat <= {1'b0, base} + (BEAT_ADDR_W + 1)'(words) - 1'b1;
      window_lo_beat <= window_lo;
      window_hi_beat <= window_hi;
    end else if (issue) begin
      rd.ar_addr <= {next_beat, 5'd0};
      rd.ar_len  <= LEN_W'(burst_beats - 1'b1);
      next_beat  <= next_beat + BEAT_ADDR_W'(burst_beats);
    end
  end

  // Return buffer, in order because the soft-buffer reads share one ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      held   <= '0;
    end else begin
      if (start) begin
        rd_ptr <= wr_ptr;
      end else if (pop) begin
        rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      if (rd.r_valid) wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      if (start) held <= '0;
      else held <= held + (rd.r_valid ? 9'd1 : 9'd0) - (pop ? 9'd1 : 9'd0);
    end
  end

  ly_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DEPTH),
      // A pop takes only a beat stored at an earlier edge
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_return (
      .clk(clk),
      .rd_en(pop),
      .rd_addr(rd_ptr),
      .rd_data(pop_data),
      .wr_en(rd.r_valid),
      .wr_addr(wr_ptr),
      .wr_data(rd.r_data)
  );

  assign ready_beats = held;
  assign idle = !ar_pending && (reserved == '0);

endmodule
