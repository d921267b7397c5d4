// Two-port RAM wrapper, one read and one write port, read data one cycle after the address
//
// Under LY_RAM_MACROS an array of more than 4,096 bits is built from the
// platform's 1R1W register-file macros, tiled by width and depth, and smaller
// arrays stay in flip-flops. Read data holds while rd_en is low only under
// HOLD_READ, and a read of the word written on the same edge returns the old
// word only under READ_OLD. Otherwise these cases read x. COLLIDE off says that
// a read never meets a write of its word, which the bound checker asserts.
module ly_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit HOLD_READ = 1'b1,
    parameter bit READ_OLD = 1'b1,
    // Only the checker reads it
    /* verilator lint_off UNUSEDPARAM */
    parameter bit COLLIDE = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data,
    input logic wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data
);

  // An array in flip-flops has a word for every address of the port, so that
  // no read passes its end when DEPTH is not a power of two
  localparam int unsigned WORDS = 1 << $clog2(DEPTH);

`ifndef LY_RAM_MACROS

  logic [WIDTH-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  // The x words stand for what the macros return, so that a user who relies
  // on a case the parameters leave open fails in every simulation. They are
  // as wide as the widest RAM, past lint's limit for a replication.
  /* verilator lint_off WIDTHCONCAT */
  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= (wr_en && wr_addr == rd_addr && !READ_OLD) ? 'x : mem[rd_addr];
    else if (!HOLD_READ) rd_data <= 'x;
  end
  /* verilator lint_on WIDTHCONCAT */

`else

  if (WIDTH * DEPTH <= 4096) begin : g_array

    logic [WIDTH-1:0] mem[WORDS];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= (wr_en && wr_addr == rd_addr && !READ_OLD) ? 'x : mem[rd_addr];
      else if (!HOLD_READ) rd_data <= 'x;
    end

  end else begin : g_macro

    // Tile shape, by depth
    //
    // We leave out the 128-word macro although it is the smallest per bit. Its
    // supply straps lie 48 nm from the pin edge, closer than the end-of-line
    // keep-out of M4, so the router can't reach its pins without a violation.
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : 64;
    localparam int unsigned TILE_WIDTH = (DEPTH <= 32) ? 46 : 64;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? ADDR_W - TILE_ADDR_W : 1;
    localparam int unsigned ROW_SLOTS = 1 << ROW_W;
    localparam int unsigned WIDE = COLS * TILE_WIDTH;

    // Write port, deferred under READ_OLD
    //
    // The macro leaves a read of the word written on the same edge undefined. To
    // return the old word we hold each write for one cycle and apply it a cycle
    // late, so the macro still has the old word for a read in the write's own
    // cycle, and a read in the next cycle takes the held word instead of the
    // macro's output.
    logic port_wr_en;
    logic [ADDR_W-1:0] port_wr_addr;
    logic [WIDTH-1:0] port_wr_data;
    logic hit;

    if (READ_OLD) begin : g_deferred
      logic pend_valid;
      logic [ADDR_W-1:0] pend_addr;
      logic [WIDTH-1:0] pend_data;

      always_ff @(posedge clk) begin
        pend_valid <= wr_en;
        if (wr_en) begin
          pend_addr <= wr_addr;
          pend_data <= wr_data;
        end
      end

      assign port_wr_en = pend_valid;
      assign port_wr_addr = pend_addr;
      assign port_wr_data = pend_data;
      assign hit = pend_valid && (rd_addr == pend_addr);
    end else begin : g_direct
      assign port_wr_en = wr_en;
      assign port_wr_addr = wr_addr;
      assign port_wr_data = wr_data;
      assign hit = 1'b0;
    end

    // Address split
    logic [TILE_ADDR_W-1:0] rd_low;
    logic [TILE_ADDR_W-1:0] wr_low;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;

    if (ROWS > 1) begin : g_rows
      assign rd_low = rd_addr[TILE_ADDR_W-1:0];
      assign wr_low = port_wr_addr[TILE_ADDR_W-1:0];
      assign rd_row = rd_addr[ADDR_W-1:TILE_ADDR_W];
      assign wr_row = port_wr_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign rd_low = TILE_ADDR_W'(rd_addr);
      assign wr_low = TILE_ADDR_W'(port_wr_addr);
      assign rd_row = '0;
      assign wr_row = '0;
    end

    // Tiles. The read data has a slot for every value of the row select, and
    // the slots past the last row read as zero.
    logic [WIDE-1:0] wr_wide;
    logic [WIDE-1:0] row_data[ROW_SLOTS];

    assign wr_wide = WIDE'(port_wr_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ren;
      logic wen;

      assign ren = rd_en && (rd_row == ROW_W'(r));
      assign wen = port_wr_en && (wr_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (TILE_DEPTH == 32) begin : g_rf32
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(ren),
              .raddr_in(rd_low),
              .rdata_out(row_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in(wen),
              .waddr_in(wr_low),
              .wdata_in(wr_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in({TILE_WIDTH{1'b1}})
          );
        end else begin : g_rf64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(ren),
              .raddr_in(rd_low),
              .rdata_out(row_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in(wen),
              .waddr_in(wr_low),
              .wdata_in(wr_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_spare_row
      assign row_data[r] = WIDE'(0);
    end

    // Read side
    //
    // The macro's output is undefined after a cycle without a read. Under
    // HOLD_READ a side register keeps the last word while rd_en is low, and it
    // also carries the held write when a read meets it.
    logic [ROW_W-1:0] rd_row_q;
    logic [WIDTH-1:0] macro_data;

    always_ff @(posedge clk) begin
      rd_row_q <= rd_row;
    end

    assign macro_data = row_data[rd_row_q][WIDTH-1:0];

    if (HOLD_READ || READ_OLD) begin : g_side
      logic side_sel;
      logic [WIDTH-1:0] side_data;

      always_ff @(posedge clk) begin
        side_sel <= (HOLD_READ && !rd_en) || (rd_en && hit);
        if (HOLD_READ && !rd_en) side_data <= rd_data;
        else if (hit) side_data <= port_wr_data;
      end

      assign rd_data = side_sel ? side_data : macro_data;
    end else begin : g_plain
      assign rd_data = macro_data;
    end

  end

`endif

endmodule
