// Stands in for the RAM wrapper in the ly_ctx proof. It keeps only the word at one address, which
// the harness picks, and reads every other address as a free value, so the banks stay small.
module ly_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit HOLD_READ = 1'b1,
    parameter bit READ_OLD = 1'b1,
    parameter bit COLLIDE = 1'b1
) (
    input logic clk,
    input logic rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data,
    input logic wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data
);

  logic [$clog2(DEPTH)-1:0] watch_addr;
  logic [WIDTH-1:0] word;
  logic [WIDTH-1:0] other;

  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
    if (wr_en && wr_addr == watch_addr) word <= wr_data;
    if (rd_en) rd_data <= (rd_addr == watch_addr) ? word : other;
  end

endmodule

// The one-port stand-in, read first as the macros are
module ly_ram_1rw #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit HOLD_READ = 1'b1
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

  logic [$clog2(DEPTH)-1:0] watch_addr;
  logic [WIDTH-1:0] word;
  logic [WIDTH-1:0] other;

  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
    if (en && we && addr == watch_addr) word <= wr_data;
    if (en && !we) rd_data <= (addr == watch_addr) ? word : other;
  end

endmodule
