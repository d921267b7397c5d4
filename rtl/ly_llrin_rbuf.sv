// Return buffer of the LLR reads: a RAM queue with a small prefetched output
module ly_llrin_rbuf #(
    parameter int unsigned WIDTH = 257,
    parameter int unsigned DEPTH = 256
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    output logic out_valid,
    input logic out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] stored;
  logic read_issue;
  logic read_inflight;
  logic [WIDTH-1:0] read_data;
  logic [OUT_LEVEL_W-1:0] out_level;
  // Always ready by the read-ahead rule, which the checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read ahead while the output queue has room for the read in flight
  assign read_issue = (stored != '0) && ((OUT_LEVEL_W + 1)'(out_level) + (OUT_LEVEL_W + 1)'(read_inflight) <= (OUT_LEVEL_W + 1)'(OUT_DEPTH - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      stored <= '0;
      read_inflight <= 1'b0;
    end else begin
      if (in_valid) wr_ptr <= wr_ptr + 1'b1;
      if (read_issue) rd_ptr <= rd_ptr + 1'b1;
      if (in_valid && !read_issue) stored <= stored + 1'b1;
      else if (read_issue && !in_valid) stored <= stored - 1'b1;
      read_inflight <= read_issue;
    end
  end

  ly_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_ram (
      .clk(clk),
      .rd_en(read_issue),
      .rd_addr(rd_ptr),
      .rd_data(read_data),
      .wr_en(in_valid),
      .wr_addr(wr_ptr),
      .wr_data(in_data)
  );

  ly_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_inflight),
      .in_ready(out_in_ready),
      .in_data(read_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .level(out_level)
  );

endmodule
