// Decoded data writer: places each code block's payload bytes at out_addr + cb * P. The start
// address is looked up and computed in three cycles at the first beat of a code block, then input
// beats are rotated onto aligned memory beats at one a cycle. Beats are grouped into bursts that
// end at a 512-byte block boundary or at the end of the code block, and a burst's header is
// queued a cycle after its last beat, so the port never sees an address before all its data is held.
module ly_wr_data
  import ly_pkg::*;
  import ly_wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job fields, written when the job is taken
    input logic                 job_write,
    input logic [    TAG_W-1:0] job_tag,
    input logic [   ADDR_W-1:0] job_out_addr,
    input logic [PAYLOAD_W-1:0] job_payload_bytes,
    input logic [   ADDR_W-1:0] job_res_base,
    input logic [   ADDR_W-1:0] job_res_limit,

    ly_hd_if.dst hd,

    output logic   burst_valid,
    input  logic   burst_ready,
    output burst_t burst,
    output logic   beat_valid,
    input  logic   beat_ready,
    output beat_t  beat
);

  localparam int unsigned BEAT_DEPTH = BURST_MAX;
  localparam int unsigned BURST_DEPTH = 4;
  localparam int unsigned LANE_W = BEAT_SHIFT;
  localparam int unsigned OFFSET_W = C_W + PAYLOAD_W;

  typedef struct packed {
    logic [ADDR_W-1:0] out_addr;
    logic [PAYLOAD_W-1:0] payload_bytes;
    logic [ADDR_W-1:0] res_base;
    logic [ADDR_W-1:0] res_limit;
  } job_fields_t;

  typedef enum logic [2:0] {
    S_IDLE,
    S_LOOKUP,
    S_OFFSET,
    S_STREAM,
    S_FLUSH
  } state_e;

  // Input register, so that the rotation and the window check start from flops
  logic in_valid;
  logic in_ready;
  logic [TAG_W-1:0] in_tag;
  logic [C_W-1:0] in_cb;
  logic [BEAT_BYTES-1:0][7:0] in_data;
  logic [$clog2(BEAT_BYTES+1)-1:0] in_bytes;
  logic in_last;

  assign hd.ready = rst_n && (!in_valid || in_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) in_valid <= 1'b0;
    else if (hd.ready) in_valid <= hd.valid;
  end

  always_ff @(posedge clk) begin
    if (hd.valid && hd.ready) begin
      in_tag   <= hd.tag;
      in_cb    <= hd.cb;
      in_data  <= hd.data;
      in_bytes <= hd.bytes;
      in_last  <= hd.last;
    end
  end

  // Job fields by tag
  job_fields_t lookup;
  logic lookup_read;

  ly_ram_1r1w #(
      .WIDTH($bits(job_fields_t)),
      .DEPTH(JOBS),
      // A job's fields are written at its accept, before any of its code blocks is decoded
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_job_ram (
      .clk(clk),
      .rd_en(lookup_read),
      .rd_addr(in_tag),
      .rd_data(lookup),
      .wr_en(job_write),
      .wr_addr(job_tag),
      .wr_data({job_out_addr, job_payload_bytes, job_res_base, job_res_limit})
  );

  // Output queues
  logic beat_push;
  beat_t beat_in;
  logic beat_in_ready;
  logic burst_push;
  burst_t burst_in;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_level;
  logic burst_room_unused;

  ly_wr_beat_fifo #(
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_push),
      .in_ready(beat_in_ready),
      .in_beat(beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_beat(beat)
  );

  ly_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(burst_push),
      .in_ready(burst_room_unused),
      .in_data(burst_in),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_data(burst),
      .level(burst_level)
  );

  // Code-block setup
  state_e state;
  logic [TAG_W-1:0] tag;
  logic [C_W-1:0] cb;
  logic [ADDR_W-1:0] out_addr;
  logic [OFFSET_W-1:0] cb_offset;
  logic [ADDR_W-1:0] res_base;
  logic [ADDR_W-1:0] res_limit;
  logic room;
  logic take;

  logic header_valid;

  // A header still to be queued holds a place, so the one it makes room for always fits
  assign room = beat_in_ready && ((32'(burst_level) + 32'(header_valid)) < BURST_DEPTH);
  assign lookup_read = (state == S_IDLE) && in_valid;
  assign in_ready = (state == S_STREAM) && room;
  assign take = in_valid && in_ready;

  // Memory beat being filled
  logic [ADDR_W-1:0] beat_addr;
  logic [LANE_W-1:0] lane;
  logic [DATA_W-1:0] fill_data;
  logic [STRB_W-1:0] fill_strb;

  // Burst being collected
  logic burst_open;
  logic [ADDR_W-1:0] burst_addr;
  logic [ADDR_W-1:0] burst_first;
  logic [BEAT_INDEX_W-1:0] burst_beats;

  // Rotation of the input beat onto memory lanes
  logic [DATA_W-1:0] rotated;
  logic [STRB_W-1:0] here_mask;
  logic [STRB_W-1:0] next_mask;
  logic [LANE_W:0] lane_end;
  logic spills;
  logic fills;

  always_comb begin
    for (int j = 0; j < BEAT_BYTES; j++) begin
      logic [LANE_W-1:0] source;
      source = LANE_W'(j) - lane;
      rotated[8*j+:8] = in_data[source];
    end
  end

  assign lane_end = {1'b0, lane} + (LANE_W + 1)'(in_bytes);
  assign fills = lane_end >= (LANE_W + 1)'(BEAT_BYTES);
  assign spills = lane_end > (LANE_W + 1)'(BEAT_BYTES);

  always_comb begin
    for (int j = 0; j < BEAT_BYTES; j++) begin
      here_mask[j] = ((LANE_W + 1)'(j) >= {1'b0, lane}) && ((LANE_W + 1)'(j) < lane_end);
      next_mask[j] = ((LANE_W + 1)'(j + BEAT_BYTES) < lane_end);
    end
  end

  // Beat to emit this cycle
  logic emit;
  logic emit_final;
  logic [DATA_W-1:0] emit_data;
  logic [STRB_W-1:0] emit_strb;
  logic closes;

  always_comb begin
    emit = 1'b0;
    emit_final = 1'b0;
    emit_data = fill_data;
    emit_strb = fill_strb;
    if (state == S_FLUSH) begin
      emit = room;
      emit_final = 1'b1;
    end else if (take) begin
      for (int j = 0; j < BEAT_BYTES; j++) begin
        if (here_mask[j]) emit_data[8*j+:8] = rotated[8*j+:8];
      end
      emit_strb = fill_strb | here_mask;
      emit = fills || in_last;
      emit_final = in_last && !spills;
    end
  end

  assign closes = emit_final || (beat_addr[BEAT_SHIFT+:BEAT_INDEX_W] == '1);

  // Lowest and highest written lane of the emitted beat, for the window check
  logic [LANE_W-1:0] first_lane;
  logic [LANE_W-1:0] last_lane;
  logic [ADDR_W-1:0] emit_first;
  logic [ADDR_W-1:0] emit_last;

  always_comb begin
    first_lane = '0;
    last_lane  = '0;
    for (int j = BEAT_BYTES - 1; j >= 0; j--) if (emit_strb[j]) first_lane = LANE_W'(j);
    for (int j = 0; j < BEAT_BYTES; j++) if (emit_strb[j]) last_lane = LANE_W'(j);
  end

  assign emit_first = burst_open ? burst_first : {beat_addr[ADDR_W-1:BEAT_SHIFT], first_lane};
  assign emit_last = {beat_addr[ADDR_W-1:BEAT_SHIFT], last_lane};

  assign beat_push = emit;
  assign beat_in = '{data: emit_data, strb: emit_strb, last: closes};

  // The header is queued a cycle after its last beat, and the window check is done from flops
  burst_t header;
  logic [ADDR_W-1:0] header_first;
  logic [ADDR_W-1:0] header_last;
  logic [ADDR_W-1:0] header_base;
  logic [ADDR_W-1:0] header_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) header_valid <= 1'b0;
    else header_valid <= emit && closes;
  end

  always_ff @(posedge clk) begin
    if (emit && closes) begin
      header <= '0;
      header.addr <= burst_open ? burst_addr : beat_addr;
      header.len <= burst_open ? burst_beats : '0;
      header.tag <= tag;
      header.cb_end <= emit_final;
      header_first <= emit_first;
      header_last <= emit_last;
      header_base <= res_base;
      header_limit <= res_limit;
    end
  end

  assign burst_push = header_valid;

  always_comb begin
    burst_in = header;
    burst_in.drop = !in_window(header_first, header_last, header_base, header_limit);
  end

  // Sequencing
  logic [ADDR_W-1:0] start_addr;

  assign start_addr = out_addr + ADDR_W'(cb_offset);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      burst_open <= 1'b0;
    end else begin
      case (state)
        S_IDLE:   if (in_valid) state <= S_LOOKUP;
        S_LOOKUP: state <= S_OFFSET;
        S_OFFSET: state <= S_STREAM;
        S_STREAM: if (take && in_last) state <= spills ? S_FLUSH : S_IDLE;
        S_FLUSH:  if (room) state <= S_IDLE;
        default:  state <= S_IDLE;
      endcase

      if (emit) burst_open <= !closes;
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      S_IDLE: begin
        tag <= in_tag;
        cb  <= in_cb;
      end
      S_LOOKUP: begin
        out_addr  <= lookup.out_addr;
        res_base  <= lookup.res_base;
        res_limit <= lookup.res_limit;
        cb_offset <= OFFSET_W'(cb) * OFFSET_W'(lookup.payload_bytes);
      end
      S_OFFSET: begin
        beat_addr <= {start_addr[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)};
        lane <= start_addr[LANE_W-1:0];
        fill_data <= '0;
        fill_strb <= '0;
      end
      default: ;
    endcase

    if (take) begin
      if (fills) begin
        fill_data <= rotated;
        fill_strb <= next_mask;
        beat_addr <= beat_addr + ADDR_W'(BEAT_BYTES);
      end else if (!in_last) begin
        fill_data <= emit_data;
        fill_strb <= emit_strb;
      end
    end

    if (emit && !burst_open) begin
      burst_addr  <= beat_addr;
      burst_first <= emit_first;
    end
    if (emit) burst_beats <= burst_open ? burst_beats + 1'b1 : BEAT_INDEX_W'(1);
  end

endmodule
