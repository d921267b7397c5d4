// Queue of memory beats for the result writer, split in three narrow FIFOs that move together
// so that no single store passes the synthesizer's limit for an inferred memory.
module ly_wr_beat_fifo
  import ly_pkg::*;
  import ly_wr_pkg::*;
#(
    parameter int unsigned DEPTH = BURST_MAX
) (
    input logic clk,
    input logic rst_n,

    input  logic  in_valid,
    output logic  in_ready,
    input  beat_t in_beat,
    output logic  out_valid,
    input  logic  out_ready,
    output beat_t out_beat
);

  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic [2:0] in_ready_part;
  logic [2:0] out_valid_part;
  logic [LEVEL_W-1:0] level_unused[3];

  ly_fifo #(
      .WIDTH(HALF_W),
      .DEPTH(DEPTH)
  ) u_low_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid && in_ready),
      .in_ready(in_ready_part[0]),
      .in_data(in_beat.data[HALF_W-1:0]),
      .out_valid(out_valid_part[0]),
      .out_ready(out_ready && out_valid),
      .out_data(out_beat.data[HALF_W-1:0]),
      .level(level_unused[0])
  );

  ly_fifo #(
      .WIDTH(HALF_W),
      .DEPTH(DEPTH)
  ) u_high_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid && in_ready),
      .in_ready(in_ready_part[1]),
      .in_data(in_beat.data[DATA_W-1:HALF_W]),
      .out_valid(out_valid_part[1]),
      .out_ready(out_ready && out_valid),
      .out_data(out_beat.data[DATA_W-1:HALF_W]),
      .level(level_unused[1])
  );

  ly_fifo #(
      .WIDTH(STRB_W + 1),
      .DEPTH(DEPTH)
  ) u_strobe_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid && in_ready),
      .in_ready(in_ready_part[2]),
      .in_data({in_beat.strb, in_beat.last}),
      .out_valid(out_valid_part[2]),
      .out_ready(out_ready && out_valid),
      .out_data({out_beat.strb, out_beat.last}),
      .level(level_unused[2])
  );

  assign in_ready  = &in_ready_part;
  assign out_valid = &out_valid_part;

endmodule
