// RAM wrappers against a reference array: random traffic with frequent collisions
`timescale 1ns / 1ps

module tb_ram;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  int   errors = 0;

  always #1.5 clk = !clk;

  // Shapes: flip-flops, one row of tiles, several rows, a depth that is no power of two
  ram_1r1w_case #(
      .WIDTH (46),
      .DEPTH (32),
      .CYCLES(CYCLES)
  ) u_1r1w_small (
      .clk(clk)
  );
  ram_1r1w_case #(
      .WIDTH (131),
      .DEPTH (32),
      .CYCLES(CYCLES)
  ) u_1r1w_cols (
      .clk(clk)
  );
  ram_1r1w_case #(
      .WIDTH (133),
      .DEPTH (128),
      .CYCLES(CYCLES)
  ) u_1r1w_rows (
      .clk(clk)
  );
  ram_1r1w_case #(
      .WIDTH (81),
      .DEPTH (200),
      .CYCLES(CYCLES)
  ) u_1r1w_odd (
      .clk(clk)
  );
  ram_1rw_case #(
      .WIDTH (30),
      .DEPTH (100),
      .CYCLES(CYCLES)
  ) u_1rw_small (
      .clk(clk)
  );
  ram_1rw_case #(
      .WIDTH (70),
      .DEPTH (64),
      .CYCLES(CYCLES)
  ) u_1rw_cols (
      .clk(clk)
  );
  ram_1rw_case #(
      .WIDTH (66),
      .DEPTH (300),
      .CYCLES(CYCLES)
  ) u_1rw_rows (
      .clk(clk)
  );

  initial begin
    repeat (CYCLES + 10) @(posedge clk);
    errors = u_1r1w_small.errors + u_1r1w_cols.errors + u_1r1w_rows.errors + u_1r1w_odd.errors
        + u_1rw_small.errors + u_1rw_cols.errors + u_1rw_rows.errors;
    if (u_1r1w_rows.collisions == 0 || u_1r1w_odd.collisions == 0) begin
      $display("FAIL: no read met a write of its address");
      errors++;
    end
    if (errors != 0) $display("FAIL: %0d errors", errors);
    else $display("PASS");
    $finish;
  end

endmodule

// One 1R1W wrapper: a read of the address being written returns the old word,
// and read data holds while no read is issued
module ram_1r1w_case #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 32,
    parameter int CYCLES = 1000
) (
    input logic clk
);
  localparam int ADDR_W = $clog2(DEPTH);

  logic rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;
  logic wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;

  logic [WIDTH-1:0] model[DEPTH];
  logic [DEPTH-1:0] written = '0;
  logic [WIDTH-1:0] expected;
  logic expected_known = 1'b0;
  int errors = 0;
  int collisions = 0;

  ly_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // Addresses from a few hot words, so reads often meet the last writes
  function automatic logic [ADDR_W-1:0] pick();
    if ($urandom_range(3) == 0) return ADDR_W'($urandom_range(DEPTH - 1));
    return ADDR_W'(($urandom_range(3) * 37) % DEPTH);
  endfunction

  function automatic logic [WIDTH-1:0] word();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) value = {value, $urandom()};
    return value;
  endfunction

  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // Check the word read at the last edge
      if (expected_known && rd_data !== expected) begin
        errors++;
        if (errors <= 5)
          $display("FAIL: %m cycle %0d read %h, expected %h", cycle, rd_data, expected);
      end

      // The model sees this edge's read before its write
      if (rd_en) begin
        expected = model[rd_addr];
        expected_known = written[rd_addr];
        if (wr_en && wr_addr == rd_addr) collisions++;
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end

      rd_en   <= $urandom_range(2) != 0;
      rd_addr <= pick();
      wr_en   <= $urandom_range(1) != 0;
      wr_addr <= pick();
      wr_data <= word();
    end
  end

endmodule

// One single-port wrapper: read data changes only after a read
module ram_1rw_case #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 32,
    parameter int CYCLES = 1000
) (
    input logic clk
);
  localparam int ADDR_W = $clog2(DEPTH);

  logic en = 1'b0;
  logic we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] model[DEPTH];
  logic [DEPTH-1:0] written = '0;
  logic [WIDTH-1:0] expected;
  logic expected_known = 1'b0;
  int errors = 0;

  ly_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] word();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) value = {value, $urandom()};
    return value;
  endfunction

  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      if (expected_known && rd_data !== expected) begin
        errors++;
        if (errors <= 5)
          $display("FAIL: %m cycle %0d read %h, expected %h", cycle, rd_data, expected);
      end

      if (en && !we) begin
        expected = model[addr];
        expected_known = written[addr];
      end
      if (en && we) begin
        model[addr]   = wr_data;
        written[addr] = 1'b1;
      end

      en <= $urandom_range(3) != 0;
      we <= $urandom_range(1) != 0;
      addr <= ADDR_W'($urandom_range(DEPTH - 1));
      wr_data <= word();
    end
  end

endmodule
