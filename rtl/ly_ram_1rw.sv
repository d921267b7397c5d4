// Single-port RAM wrapper, read data one cycle after the address
module ly_ram_1rw #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

  // Behavioral array, mapped to the PDK's SRAM macros by layout
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wr_data;
      else rd_data <= mem[addr];
    end
  end

endmodule
