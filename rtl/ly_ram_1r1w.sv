// Two-port RAM wrapper, one read and one write port, read data one cycle after the address
//
// A read of the address being written returns the old word, and read data holds
// while rd_en is low. Under LY_RAM_MACROS an array of more than 4,096 bits is
// built from the platform's 1R1W register-file macros, tiled by width and depth,
// and smaller arrays stay in flip-flops.
module ly_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data,
    input logic wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data
);

`ifndef LY_RAM_MACROS

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end

`else

  if (WIDTH * DEPTH <= 4096) begin : g_array

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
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
    localparam int unsigned WIDE = COLS * TILE_WIDTH;

    // Deferred write
    //
    // The macro leaves a read of the word written on the same edge undefined. We
    // hold each write for one cycle and apply it a cycle late, so the macro still
    // has the old word for a read in the write's own cycle, and a read in the next
    // cycle takes the held word instead of the macro's output.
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

    // Address split
    logic [TILE_ADDR_W-1:0] rd_low;
    logic [TILE_ADDR_W-1:0] wr_low;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;

    if (ROWS > 1) begin : g_rows
      assign rd_low = rd_addr[TILE_ADDR_W-1:0];
      assign wr_low = pend_addr[TILE_ADDR_W-1:0];
      assign rd_row = rd_addr[ADDR_W-1:TILE_ADDR_W];
      assign wr_row = pend_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign rd_low = TILE_ADDR_W'(rd_addr);
      assign wr_low = TILE_ADDR_W'(pend_addr);
      assign rd_row = '0;
      assign wr_row = '0;
    end

    // Tiles
    logic [WIDE-1:0] wr_wide;
    logic [WIDE-1:0] row_data[ROWS];

    assign wr_wide = WIDE'(pend_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ren;
      logic wen;

      assign ren = rd_en && (rd_row == ROW_W'(r));
      assign wen = pend_valid && (wr_row == ROW_W'(r));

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

    // Read side
    //
    // The macro's output is undefined after a cycle without a read, so a side
    // register keeps the last word while rd_en is low, and also carries the held
    // write when a read meets it.
    logic hit;
    logic side_sel;
    logic [WIDTH-1:0] side_data;
    logic [ROW_W-1:0] rd_row_q;

    assign hit = pend_valid && (rd_addr == pend_addr);

    always_ff @(posedge clk) begin
      side_sel <= !rd_en || hit;
      if (!rd_en) side_data <= rd_data;
      else if (hit) side_data <= pend_data;
      if (rd_en) rd_row_q <= rd_row;
    end

    assign rd_data = side_sel ? side_data : row_data[rd_row_q][WIDTH-1:0];

  end

`endif

endmodule
