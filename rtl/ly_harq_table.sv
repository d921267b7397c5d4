// HARQ pointer table, one entry per UE and process. Entries live in a RAM
// and their valid bits in flops, so reset empties the table. A job's first
// block clears its entry and the end of a job that failed drops it. A second
// read port, a copy of the RAM with the same writes, serves the lookup at a
// job's start.
module ly_harq_table
  import ly_pkg::*;
#(
    parameter int unsigned ENTRY_W = 8,
    // The copy keeps the upper bits of an entry only
    parameter int unsigned START_W = ENTRY_W
) (
    input logic clk,
    input logic rst_n,

    input logic rd_en,
    input logic [UE_W+HARQ_W-1:0] rd_index,
    output logic rd_valid,
    output logic [ENTRY_W-1:0] rd_entry,

    input logic start_rd_en,
    input logic [UE_W+HARQ_W-1:0] start_rd_index,
    output logic start_rd_valid,
    output logic [START_W-1:0] start_rd_entry,

    input logic clear,
    input logic [UE_W+HARQ_W-1:0] clear_index,

    input logic drop,
    input logic [UE_W+HARQ_W-1:0] drop_index,

    input logic wr_en,
    input logic [UE_W+HARQ_W-1:0] wr_index,
    input logic [ENTRY_W-1:0] wr_entry
);

  localparam int unsigned ENTRIES = UES * HARQ_PROCS;

  logic [ENTRIES-1:0] valid;
  logic valid_q;
  logic start_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      valid_q <= 1'b0;
      start_valid_q <= 1'b0;
    end else begin
      if (wr_en) valid[wr_index] <= 1'b1;
      if (clear) valid[clear_index] <= 1'b0;
      if (drop) valid[drop_index] <= 1'b0;
      if (rd_en) valid_q <= valid[rd_index];
      if (start_rd_en) start_valid_q <= valid[start_rd_index];
    end
  end

  ly_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES),
      // A job's lookup waits for the completion of the last job on its process
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_entries (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_index),
      .rd_data(rd_entry),
      .wr_en(wr_en),
      .wr_addr(wr_index),
      .wr_data(wr_entry)
  );

  ly_ram_1r1w #(
      .WIDTH(START_W),
      .DEPTH(ENTRIES),
      // The scheduler starts a job only after the last job on its process has completed
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_start_entries (
      .clk(clk),
      .rd_en(start_rd_en),
      .rd_addr(start_rd_index),
      .rd_data(start_rd_entry),
      .wr_en(wr_en),
      .wr_addr(wr_index),
      .wr_data(wr_entry[ENTRY_W-1-:START_W])
  );

  assign rd_valid = valid_q;
  assign start_rd_valid = start_valid_q;

endmodule
