// RAM wrappers against a reference array: random traffic with frequent collisions
`timescale 1ns / 1ps

module tb_ram;

  localparam int CYCLES = 20000;

  // Shapes and parameters of the two-port cases: width, depth, HOLD_READ, READ_OLD, COLLIDE,
  // packed because the coverage simulator takes no unpacked array as a parameter source.
  // The shapes are flip-flops, one row of tiles, several rows, and a depth that is no power of two.
  localparam int CASES_1R1W = 12;
  localparam logic [CASES_1R1W-1:0][34:0] SETUP_1R1W = '{
      {16'd46, 16'd32, 1'b1, 1'b1, 1'b1},
      {16'd46, 16'd32, 1'b0, 1'b0, 1'b1},
      {16'd46, 16'd32, 1'b0, 1'b0, 1'b0},
      {16'd46, 16'd32, 1'b1, 1'b0, 1'b0},
      {16'd46, 16'd32, 1'b0, 1'b1, 1'b1},
      {16'd131, 16'd32, 1'b1, 1'b1, 1'b1},
      {16'd131, 16'd32, 1'b0, 1'b0, 1'b1},
      {16'd133, 16'd128, 1'b1, 1'b1, 1'b1},
      {16'd133, 16'd128, 1'b0, 1'b0, 1'b1},
      {16'd133, 16'd128, 1'b0, 1'b0, 1'b0},
      {16'd133, 16'd128, 1'b1, 1'b0, 1'b0},
      {16'd81, 16'd200, 1'b0, 1'b1, 1'b1}
  };

  // Single-port cases: width, depth, HOLD_READ. The last two take the 256-bit
  // macros, in one row and in three rows with the last one not full.
  localparam int CASES_1RW = 8;
  localparam logic [CASES_1RW-1:0][32:0] SETUP_1RW = '{
      {16'd520, 16'd46, 1'b0},
      {16'd300, 16'd184, 1'b0},
      {16'd30, 16'd100, 1'b1},
      {16'd30, 16'd100, 1'b0},
      {16'd70, 16'd64, 1'b1},
      {16'd70, 16'd64, 1'b0},
      {16'd66, 16'd300, 1'b1},
      {16'd66, 16'd300, 1'b0}
  };

  logic clk = 1'b0;
  int   errors = 0;

  // A two-state simulator never shows the x words
  logic probe = 1'bx;
  logic four_state;

  assign four_state = $isunknown(probe);

  always #1.5 clk = !clk;

  int errors_1r1w[CASES_1R1W];
  int collisions_1r1w[CASES_1R1W];
  int unknowns_1r1w[CASES_1R1W];
  int errors_1rw[CASES_1RW];
  int unknowns_1rw[CASES_1RW];

  for (genvar i = 0; i < CASES_1R1W; i++) begin : g_1r1w
    ram_1r1w_case #(
        .WIDTH(int'(SETUP_1R1W[i][34:19])),
        .DEPTH(int'(SETUP_1R1W[i][18:3])),
        .HOLD_READ(SETUP_1R1W[i][2]),
        .READ_OLD(SETUP_1R1W[i][1]),
        .COLLIDE(SETUP_1R1W[i][0]),
        .CYCLES(CYCLES)
    ) u_case (
        .clk(clk),
        .four_state(four_state),
        .errors(errors_1r1w[i]),
        .collisions(collisions_1r1w[i]),
        .unknowns(unknowns_1r1w[i])
    );
  end

  for (genvar i = 0; i < CASES_1RW; i++) begin : g_1rw
    ram_1rw_case #(
        .WIDTH(int'(SETUP_1RW[i][32:17])),
        .DEPTH(int'(SETUP_1RW[i][16:1])),
        .HOLD_READ(SETUP_1RW[i][0]),
        .CYCLES(CYCLES)
    ) u_case (
        .clk(clk),
        .four_state(four_state),
        .errors(errors_1rw[i]),
        .unknowns(unknowns_1rw[i])
    );
  end

  initial begin
    repeat (CYCLES + 10) @(posedge clk);
    for (int i = 0; i < CASES_1R1W; i++) begin
      errors += errors_1r1w[i];
      if (SETUP_1R1W[i][0] && collisions_1r1w[i] < CYCLES / 50) begin
        $display("FAIL: two-port case %0d, only %0d reads met a write of their word", i, collisions_1r1w[i]);
        errors++;
      end
      if (!SETUP_1R1W[i][0] && collisions_1r1w[i] != 0) begin
        $display("FAIL: two-port case %0d, %0d collisions although the case has none", i, collisions_1r1w[i]);
        errors++;
      end
      if (four_state && !SETUP_1R1W[i][2] && unknowns_1r1w[i] == 0) begin
        $display("FAIL: two-port case %0d never read x without a read", i);
        errors++;
      end
    end
    for (int i = 0; i < CASES_1RW; i++) begin
      errors += errors_1rw[i];
      if (four_state && !SETUP_1RW[i][0] && unknowns_1rw[i] == 0) begin
        $display("FAIL: single-port case %0d never read x without a read", i);
        errors++;
      end
    end
    if (errors != 0) $display("FAIL: %0d errors", errors);
    else $display("PASS");
    $finish;
  end

endmodule

// One 1R1W wrapper. The reference gives the old word to a read that meets a write of its
// word under READ_OLD and x otherwise, and keeps the last word while no read is issued
// under HOLD_READ and x otherwise. Where x is expected, a four-state simulator must see
// every bit x, so that a user who relies on the case fails its own tests.
module ram_1r1w_case #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 32,
    parameter bit HOLD_READ = 1'b1,
    parameter bit READ_OLD = 1'b1,
    parameter bit COLLIDE = 1'b1,
    parameter int CYCLES = 1000
) (
    input logic clk,
    input logic four_state,
    output int errors,
    output int collisions,
    output int unknowns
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
  logic expected_x = 1'b0;

  ly_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .HOLD_READ(HOLD_READ),
      .READ_OLD(READ_OLD),
      .COLLIDE(COLLIDE)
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
    logic [ADDR_W-1:0] next_rd_addr;
    logic [ADDR_W-1:0] next_wr_addr;
    logic next_rd_en;
    logic next_wr_en;

    errors = 0;
    collisions = 0;
    unknowns = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // Check the word read at the last edge
      if (expected_x) begin
        if (four_state) begin
          if (rd_data !== {WIDTH{1'bx}}) begin
            errors++;
            if (errors <= 5) $display("FAIL: %m cycle %0d read %h, expected x", cycle, rd_data);
          end
          unknowns++;
        end
      end else if (expected_known && rd_data !== expected) begin
        errors++;
        if (errors <= 5) $display("FAIL: %m cycle %0d read %h, expected %h", cycle, rd_data, expected);
      end

      // The reference sees this edge's read before its write
      if (rd_en) begin
        expected = model[rd_addr];
        expected_known = written[rd_addr];
        expected_x = 1'b0;
        if (wr_en && wr_addr == rd_addr) begin
          collisions++;
          expected_x = !READ_OLD;
        end
      end else if (!HOLD_READ) begin
        expected_x = 1'b1;
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end

      next_rd_en   = $urandom_range(2) != 0;
      next_rd_addr = pick();
      next_wr_en   = $urandom_range(1) != 0;
      next_wr_addr = pick();
      if (!COLLIDE && next_rd_en && next_wr_en && next_wr_addr == next_rd_addr)
        next_wr_addr = ADDR_W'((int'(next_rd_addr) + 1) % DEPTH);
      rd_en   <= next_rd_en;
      rd_addr <= next_rd_addr;
      wr_en   <= next_wr_en;
      wr_addr <= next_wr_addr;
      wr_data <= word();
    end
  end

endmodule

// One single-port wrapper: a read's word, then the same word until the next read under
// HOLD_READ, and x after a write or an idle cycle otherwise
module ram_1rw_case #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 32,
    parameter bit HOLD_READ = 1'b1,
    parameter int CYCLES = 1000
) (
    input logic clk,
    input logic four_state,
    output int errors,
    output int unknowns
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
  logic expected_x = 1'b0;

  ly_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .HOLD_READ(HOLD_READ)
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
    errors = 0;
    unknowns = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      if (expected_x) begin
        if (four_state) begin
          if (rd_data !== {WIDTH{1'bx}}) begin
            errors++;
            if (errors <= 5) $display("FAIL: %m cycle %0d read %h, expected x", cycle, rd_data);
          end
          unknowns++;
        end
      end else if (expected_known && rd_data !== expected) begin
        errors++;
        if (errors <= 5) $display("FAIL: %m cycle %0d read %h, expected %h", cycle, rd_data, expected);
      end

      if (en && !we) begin
        expected = model[addr];
        expected_known = written[addr];
        expected_x = 1'b0;
      end else if (!HOLD_READ) begin
        expected_x = 1'b1;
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
