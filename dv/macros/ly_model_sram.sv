// Simulation model of a one-port SRAM macro without a write mask
//
// Read data is x after a write or a cycle without access, and unknown controls or
// addresses read as x and spoil the whole array.
module ly_model_sram #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256
) (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [$clog2(DEPTH)-1:0] addr_in,
    input logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      for (int i = 0; i < DEPTH; i++) mem[i] <= 'x;
      rd_out <= 'x;
    end else if (!ce_in || we_in || addr_in >= DEPTH) begin
      if (ce_in && we_in && addr_in < DEPTH) mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
