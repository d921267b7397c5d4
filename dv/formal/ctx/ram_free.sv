// Stands in for the RAM wrapper in the two-slice proof. It keeps no word and reads free values, because the
// proof looks only at the write ports.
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
endmodule

// The one-port form, for the check-node banks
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
endmodule
