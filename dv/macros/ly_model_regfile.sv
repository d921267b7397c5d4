// Simulation model of a 1R1W register-file macro with separate read and write clocks
//
// Undefined cases read as x: a cycle without a read, a read of the word written on
// the same edge, and unknown enables or addresses, which also spoil the whole array.
// The read and write clocks are the same net in this design, so a read and a write
// are taken as one edge when they meet.
module ly_model_regfile #(
    parameter int unsigned WIDTH = 46,
    parameter int unsigned DEPTH = 32
) (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out,
    input logic wen_in,
    input logic [$clog2(DEPTH)-1:0] waddr_in,
    input logic [WIDTH-1:0] wdata_in,
    input logic [WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int i = 0; i < DEPTH; i++) mem[i] <= 'x;
    end else if (wen_in && waddr_in < DEPTH) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read
  always @(posedge rclk) begin
    if (ren_in !== 1'b1 || $isunknown(raddr_in) || raddr_in >= DEPTH) rdata_out <= 'x;
    else if (wen_in !== 1'b0 && (waddr_in === raddr_in || $isunknown(waddr_in))) rdata_out <= 'x;
    else rdata_out <= mem[raddr_in];
  end

endmodule
