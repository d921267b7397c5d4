// Single-port RAM wrapper, read data one cycle after the address
//
// Under LY_RAM_MACROS an array of more than 4,096 bits is built from the
// platform's one-port SRAM macros, tiled by width and depth, and smaller arrays
// stay in flip-flops. Words of 256 bits or more take the 64-word 256-bit macro,
// because the deeper wide macros have their supply straps as close to the pin
// edge as the 128-word register file (see the two-port wrapper). Read data holds
// through writes and idle cycles only under HOLD_READ, and reads x there otherwise.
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

`ifndef LY_RAM_MACROS

  logic [WIDTH-1:0] mem[DEPTH];

  // The x word stands for what the macros return after a write or an idle
  // cycle. It is as wide as the widest RAM, past lint's limit for a replication.
  /* verilator lint_off WIDTHCONCAT */
  always_ff @(posedge clk) begin
    if (en && we) mem[addr] <= wr_data;
    if (en && !we) rd_data <= mem[addr];
    else if (!HOLD_READ) rd_data <= 'x;
  end
  /* verilator lint_on WIDTHCONCAT */

`else

  if (WIDTH * DEPTH <= 4096) begin : g_array

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wr_data;
      if (en && !we) rd_data <= mem[addr];
      else if (!HOLD_READ) rd_data <= 'x;
    end

  end else begin : g_macro

    // Tile shape, by width and depth
    localparam bit WIDE_TILE = WIDTH >= 256;
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned TILE_DEPTH = (WIDE_TILE || DEPTH <= 64) ? 64 : 256;
    localparam int unsigned TILE_WIDTH = WIDE_TILE ? 256 : (DEPTH <= 64) ? 22 : 64;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? ADDR_W - TILE_ADDR_W : 1;
    localparam int unsigned WIDE = COLS * TILE_WIDTH;

    // Address split
    logic [TILE_ADDR_W-1:0] low;
    logic [ROW_W-1:0] row;

    if (ROWS > 1) begin : g_rows
      assign low = addr[TILE_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign low = TILE_ADDR_W'(addr);
      assign row = '0;
    end

    // Tiles
    logic [WIDE-1:0] wr_wide;
    logic [WIDE-1:0] row_data[ROWS];

    assign wr_wide = WIDE'(wr_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ce;

      assign ce = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (WIDE_TILE) begin : g_ram64x256
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(low),
              .wd_in(wr_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE_DEPTH == 64) begin : g_ram64
          fakeram_64x22 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(low),
              .wd_in(wr_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_ram256
          fakeram_256x64 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(low),
              .wd_in(wr_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Read side
    //
    // The macro's output is undefined after a write or an idle cycle. Under
    // HOLD_READ a side register keeps the last word read until the next read.
    logic [ROW_W-1:0] row_q;
    logic [WIDTH-1:0] macro_data;

    always_ff @(posedge clk) begin
      row_q <= row;
    end

    assign macro_data = row_data[row_q][WIDTH-1:0];

    if (HOLD_READ) begin : g_side
      logic rd;
      logic side_sel;
      logic [WIDTH-1:0] side_data;

      assign rd = en && !we;

      always_ff @(posedge clk) begin
        side_sel <= !rd;
        if (!rd) side_data <= rd_data;
      end

      assign rd_data = side_sel ? side_data : macro_data;
    end else begin : g_plain
      assign rd_data = macro_data;
    end

  end

`endif

endmodule
