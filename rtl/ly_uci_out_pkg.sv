// UCI extraction and writes: class streams, write buffer and requester
package ly_uci_out_pkg;

  // Beats and bytes
  localparam int unsigned BEAT_BYTES = ly_pkg::BEAT_BYTES;
  localparam int unsigned BYTE_W = $clog2(BEAT_BYTES);
  localparam int unsigned COUNT_W = BYTE_W + 1;
  localparam int unsigned UCI_W = 8;
  localparam int unsigned ADDR_W = ly_pkg::ADDR_W;
  localparam int unsigned BEAT_ADDR_W = ADDR_W - BYTE_W;

  // Regions of the output area in its order: each class's hop-0 count, then
  // its hop-1 count
  localparam int unsigned OUT_CLASSES = 6;
  localparam int unsigned OUT_ACK = 0;
  localparam int unsigned OUT_CSI1 = 2;
  localparam int unsigned OUT_CSI2 = 4;
  localparam int unsigned CLASS_W = 3;

  // Beats waiting in a region's queue, and beats that one input beat can finish
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned PUSH_W = 4;

  // Entries a burst may take beyond ceil(UCI bytes / 32) when the job's UCI
  // uses this many regions: each can hold a partial beat from the burst ahead
  // and split its bytes over one beat more
  localparam int unsigned REGION_W = $clog2(OUT_CLASSES + 1);

  function automatic logic [REGION_W:0] credit_spare(input logic [REGION_W-1:0] regions);
    return (regions == '0) ? '0 : {regions, 1'b0} - 1'b1;
  endfunction

  // Write buffer and requester
  localparam int unsigned BUFFER_BEATS = 64;
  localparam int unsigned ENTRY_W = $clog2(BUFFER_BEATS);
  localparam int unsigned ROOM_W = ENTRY_W + 1;
  localparam int unsigned UCI_QUOTA = 4;
  localparam int unsigned RUN_W = $clog2(ly_pkg::BURST_MAX + 1);
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned PAGE_BEATS_W = PAGE_W - BYTE_W;

  // Entries reserved by one LLR burst, at most 43 with CSI part 2 punctured throughout
  localparam int unsigned CREDIT_W = ROOM_W;

  // Buffer entries a job holds from its first push to its last write response
  localparam int unsigned HELD_W = ENTRY_W + 2;

  // One beat of the six region streams, each compacted to its first bytes.
  // lost marks UCI bytes that a read error turned into zeros.
  typedef struct packed {
    logic [OUT_CLASSES-1:0][COUNT_W-1:0] count;
    logic [OUT_CLASSES-1:0][BEAT_BYTES-1:0][UCI_W-1:0] data;
    logic last;
    logic burst_end;
    logic [CREDIT_W-1:0] credit;
    logic lost;
  } uci_beat_t;

  // A code block's place in the output area: where each class goes on, and
  // the bounds of its region and of the job's area
  typedef struct packed {
    logic [ly_pkg::TAG_W-1:0] tag;
    logic [OUT_CLASSES-1:0][ADDR_W-1:0] start;
    logic [OUT_CLASSES-1:0][ADDR_W-1:0] limit;
    logic [ADDR_W-1:0] area_base;
    logic [ADDR_W-1:0] area_end;
  } uci_block_t;

  // A beat on its way into the write buffer
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [BEAT_BYTES-1:0] strb;
    logic [BEAT_BYTES-1:0][UCI_W-1:0] data;
  } uci_out_beat_t;

endpackage
