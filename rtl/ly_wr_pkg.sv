// Records passed between the parts of the result writer
package ly_wr_pkg;
  import ly_pkg::*;

  // Bursts stay inside one 512-byte block, so they never pass 16 beats or a 4 KB boundary
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned BLOCK_SHIFT = BEAT_SHIFT + $clog2(BURST_MAX);
  localparam int unsigned BEAT_INDEX_W = $clog2(BURST_MAX);
  localparam int unsigned RECORDS_PER_BEAT = BEAT_BYTES / REC_BYTES;
  localparam int unsigned RECORD_COUNT_W = $clog2(BURST_MAX * RECORDS_PER_BEAT + 1);
  localparam int unsigned PAYLOAD_W = K_W - 3;

  typedef enum logic [1:0] {
    SRC_DATA = 2'd0,
    SRC_STATUS = 2'd1,
    SRC_CPL = 2'd2
  } wr_src_e;
  localparam int unsigned SOURCES = 3;

  // One burst as the sources hand it to the port
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [BEAT_INDEX_W-1:0] len;
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [15:0] slot;
    logic drop;
    logic cb_end;
    logic [RECORD_COUNT_W-1:0] records;
  } burst_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic last;
  } beat_t;

  // A burst retired by the port, in issue order
  typedef struct packed {
    wr_src_e src;
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    logic [15:0] slot;
    logic drop;
    logic err;
    logic cb_end;
    logic [RECORD_COUNT_W-1:0] records;
  } retire_t;

  // A CB status record as it is formed, before it is placed in a burst
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [C_W-1:0] cb;
    logic decoded;
    logic pass;
    logic crc24b_ok;
    logic combined;
    logic flush_warn;
    logic reloaded;
    logic [ITER_W-1:0] iterations;
    logic [SYND_W-1:0] syndrome;
    err_e error;
  } record_t;

  function automatic logic [63:0] record_bytes(input record_t record);
    logic [63:0] bytes;
    logic unused_fields;
    unused_fields = ^{record.tag, record.decoded};
    bytes = '0;
    bytes[REC_PASS] = record.pass;
    bytes[REC_CRC24B_OK] = record.crc24b_ok;
    bytes[REC_COMBINED] = record.combined;
    bytes[REC_FLUSH_WARN] = record.flush_warn;
    bytes[REC_RELOADED] = record.reloaded;
    bytes[15:8] = 8'(record.iterations);
    bytes[31:16] = record.syndrome;
    bytes[39:32] = record.error;
    bytes[63:48] = 16'(record.cb);
    return bytes;
  endfunction

  // Round-robin position step places after base, among count requesters
  function automatic logic [1:0] rotate(input logic [1:0] base, input logic [1:0] step, input logic [2:0] count);
    logic [2:0] sum;
    sum = {1'b0, base} + {1'b0, step};
    return (sum >= count) ? 2'(sum - count) : 2'(sum);
  endfunction

  function automatic logic in_window(input logic [ADDR_W-1:0] first, input logic [ADDR_W-1:0] last, input logic [ADDR_W-1:0] base,
                                     input logic [ADDR_W-1:0] limit);
    return (first >= base) && (last < limit) && (first <= last);
  endfunction

endpackage
