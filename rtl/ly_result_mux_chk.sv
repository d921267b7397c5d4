// Assertions for the result arbiter: whole code blocks, nothing lost, round-robin
module ly_result_mux_chk
  import ly_pkg::*;
#(
    parameter int unsigned SLICES = ENGINES
) (
    input logic clk,
    input logic rst_n,

    // Slice side
    input logic res_valid[SLICES],
    input logic res_ready[SLICES],
    input logic [TAG_W-1:0] res_tag[SLICES],
    input logic [UE_W-1:0] res_ue[SLICES],
    input logic [C_W-1:0] res_cb[SLICES],
    input cb_result_t res_result[SLICES],
    input logic hd_valid[SLICES],
    input logic hd_ready[SLICES],
    input logic [TAG_W-1:0] hd_tag[SLICES],
    input logic [C_W-1:0] hd_cb[SLICES],
    input logic [BEAT_BYTES-1:0][7:0] hd_data[SLICES],
    input logic [$clog2(BEAT_BYTES+1)-1:0] hd_bytes[SLICES],
    input logic hd_last[SLICES],
    input logic pcrc_valid[SLICES],
    input logic pcrc_ready[SLICES],
    input logic [TAG_W-1:0] pcrc_tag[SLICES],
    input logic [C_W-1:0] pcrc_cb[SLICES],
    input logic [23:0] pcrc_crc[SLICES],

    // Output side
    input logic out_res_valid,
    input logic out_res_ready,
    input logic [TAG_W-1:0] out_res_tag,
    input logic [UE_W-1:0] out_res_ue,
    input logic [C_W-1:0] out_res_cb,
    input cb_result_t out_res_result,
    input logic out_hd_valid,
    input logic out_hd_ready,
    input logic [TAG_W-1:0] out_hd_tag,
    input logic [UE_W-1:0] out_hd_ue,
    input logic [C_W-1:0] out_hd_cb,
    input logic [BEAT_BYTES-1:0][7:0] out_hd_data,
    input logic [$clog2(BEAT_BYTES+1)-1:0] out_hd_bytes,
    input logic out_hd_last,
    input logic out_pcrc_valid,
    input logic out_pcrc_ready,
    input logic [TAG_W-1:0] out_pcrc_tag,
    input logic [C_W-1:0] out_pcrc_cb,
    input logic [23:0] out_pcrc_crc
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  localparam int unsigned COUNT_W = $clog2(SLICES + 1);
  localparam int unsigned SELECT_W = (SLICES > 1) ? $clog2(SLICES) : 1;

  logic out_res_fire;
  logic out_hd_fire;
  logic out_pcrc_fire;
  logic [SLICES-1:0] res_fire;
  logic [SLICES-1:0] hd_fire;
  logic [SLICES-1:0] pcrc_fire;
  logic [SLICES-1:0] any_fire;
  logic [SLICES-1:0] shows;

  assign out_res_fire = out_res_valid && out_res_ready;
  assign out_hd_fire = out_hd_valid && out_hd_ready;
  assign out_pcrc_fire = out_pcrc_valid && out_pcrc_ready;

  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      res_fire[s] = res_valid[s] && res_ready[s];
      hd_fire[s] = hd_valid[s] && hd_ready[s];
      pcrc_fire[s] = pcrc_valid[s] && pcrc_ready[s];
      any_fire[s] = res_fire[s] || hd_fire[s] || pcrc_fire[s];
      shows[s] = res_valid[s] || hd_valid[s] || pcrc_valid[s];
    end
  end

  // Items move one for one
  res_one_for_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(res_fire) && (out_res_fire == (res_fire != '0)));
  hd_one_for_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hd_fire) && (out_hd_fire == (hd_fire != '0)));
  pcrc_one_for_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pcrc_fire) && (out_pcrc_fire == (pcrc_fire != '0)));

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    res_passed_whole :
    assert property (@(posedge clk) disable iff (!rst_n) res_fire[s] |-> out_res_tag == res_tag[s] && out_res_ue == res_ue[s]
        && out_res_cb == res_cb[s] && out_res_result == res_result[s]);
    hd_passed_whole :
    assert property (@(posedge clk) disable iff (!rst_n) hd_fire[s] |-> out_hd_tag == hd_tag[s] && out_hd_cb == hd_cb[s]
        && out_hd_data == hd_data[s] && out_hd_bytes == hd_bytes[s] && out_hd_last == hd_last[s]);
    pcrc_passed_whole :
    assert property (@(posedge clk) disable iff (!rst_n) pcrc_fire[s] |-> out_pcrc_tag == pcrc_tag[s] && out_pcrc_cb == pcrc_cb[s]
        && out_pcrc_crc == pcrc_crc[s]);
  end

  // An offered item stays until taken
  res_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) out_res_valid && !out_res_ready |=> out_res_valid && $stable(out_res_tag)
      && $stable(out_res_cb) && $stable(out_res_result));
  hd_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) out_hd_valid && !out_hd_ready |=> out_hd_valid && $stable(out_hd_tag)
      && $stable(out_hd_cb) && $stable(out_hd_data) && $stable(out_hd_last));
  pcrc_held :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) out_pcrc_valid && !out_pcrc_ready |=> out_pcrc_valid && $stable(
      out_pcrc_tag
  ) && $stable(
      out_pcrc_cb
  ) && $stable(
      out_pcrc_crc
  ));

  // Code block on the output, from its first item to its last
  logic block_active;
  logic [SELECT_W-1:0] block_slice;
  logic [TAG_W-1:0] block_tag;
  logic [UE_W-1:0] block_ue;
  logic block_ue_known;
  logic [C_W-1:0] block_cb;
  logic block_hd_done;
  logic block_res_done;
  logic block_pcrc_done;
  logic block_start;
  logic block_end;
  logic [SELECT_W-1:0] fire_slice;
  logic [TAG_W-1:0] fire_tag;
  logic [C_W-1:0] fire_cb;

  always_comb begin
    fire_slice = '0;
    for (int s = 0; s < SLICES; s++) if (any_fire[s]) fire_slice = SELECT_W'(s);
    fire_tag = out_hd_fire ? out_hd_tag : (out_res_fire ? out_res_tag : out_pcrc_tag);
    fire_cb  = out_hd_fire ? out_hd_cb : (out_res_fire ? out_res_cb : out_pcrc_cb);
  end

  assign block_start = !block_active && any_fire != '0;
  assign block_end = (block_active || block_start) && (block_hd_done || (out_hd_fire && out_hd_last))
      && (block_res_done || out_res_fire) && (block_pcrc_done || out_pcrc_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_active <= 1'b0;
      block_hd_done <= 1'b0;
      block_res_done <= 1'b0;
      block_pcrc_done <= 1'b0;
    end else if (block_end) begin
      block_active <= 1'b0;
      block_hd_done <= 1'b0;
      block_res_done <= 1'b0;
      block_pcrc_done <= 1'b0;
    end else begin
      if (block_start) block_active <= 1'b1;
      if (out_hd_fire && out_hd_last) block_hd_done <= 1'b1;
      if (out_res_fire) block_res_done <= 1'b1;
      if (out_pcrc_fire) block_pcrc_done <= 1'b1;
    end
  end

  // A block may open with its partial CRC, which carries no UE
  always_ff @(posedge clk) begin
    if (!rst_n || block_end) block_ue_known <= 1'b0;
    else if ((block_start || block_active) && (out_hd_fire || out_res_fire)) block_ue_known <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (block_start) begin
      block_slice <= fire_slice;
      block_tag <= fire_tag;
      block_cb <= fire_cb;
    end
    if ((block_start || block_active) && !block_ue_known && (out_hd_fire || out_res_fire)) begin
      block_ue <= out_hd_fire ? out_hd_ue : out_res_ue;
    end
  end

  // The items of one fire belong to one block
  start_items_agree :
  assert property (@(posedge clk) disable iff (!rst_n) block_start |-> $onehot(any_fire)
      && (!out_hd_fire || (out_hd_tag == fire_tag && out_hd_cb == fire_cb))
      && (!out_res_fire || (out_res_tag == fire_tag && out_res_cb == fire_cb))
      && (!out_pcrc_fire || (out_pcrc_tag == fire_tag && out_pcrc_cb == fire_cb))
      && (!(out_hd_fire && out_res_fire) || out_hd_ue == out_res_ue));

  // While a block holds the output, only its own slice moves and only its own items show
  grant_kept :
  assert property (@(posedge clk) disable iff (!rst_n) block_active |-> any_fire == '0 || any_fire == (SLICES'(1) << block_slice));
  hd_of_block :
  assert property (@(posedge clk) disable iff (!rst_n) block_active && out_hd_valid |-> !block_hd_done && out_hd_tag == block_tag
      && out_hd_cb == block_cb && (!block_ue_known || out_hd_ue == block_ue));
  res_of_block :
  assert property (@(posedge clk) disable iff (!rst_n) block_active && out_res_valid |-> !block_res_done && out_res_tag == block_tag
      && out_res_cb == block_cb && (!block_ue_known || out_res_ue == block_ue));
  pcrc_of_block :
  assert property (@(posedge clk) disable iff (!rst_n) block_active && out_pcrc_valid |-> !block_pcrc_done
      && out_pcrc_tag == block_tag && out_pcrc_cb == block_cb);

  // Round-robin: blocks of other slices that ended while a slice waited
  logic [COUNT_W-1:0] passed_over[SLICES];
  logic [SLICES-1:0] waiting;

  always_comb begin
    for (int s = 0; s < SLICES; s++) waiting[s] = shows[s] && !(block_active && block_slice == SELECT_W'(s));
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLICES; s++) begin
      if (!rst_n) passed_over[s] <= '0;
      else if (block_start && fire_slice == SELECT_W'(s)) passed_over[s] <= '0;
      else if (block_end && block_slice != SELECT_W'(s) && waiting[s] && passed_over[s] != '1) passed_over[s] <= passed_over[s] + 1'b1;
    end
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_fair
    granted_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(passed_over[s]) < SLICES);
  end

  if (SLICES > 1) begin : g_cover
    logic [SLICES-1:0] others_waiting;
    always_comb begin
      for (int s = 0; s < SLICES; s++) others_waiting[s] = waiting[s] && !(block_start && fire_slice == SELECT_W'(s));
    end

    // A block starts on one slice while another slice has a block waiting
    cover_handover_both_waiting :
    cover property (@(posedge clk) disable iff (!rst_n) block_start && passed_over[fire_slice] != '0 && others_waiting != '0);
  end

endmodule

bind ly_result_mux ly_result_mux_chk #(
    .SLICES(SLICES)
) u_ly_result_mux_chk (
    .clk(clk),
    .rst_n(rst_n),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_tag(res_tag),
    .res_ue(res_ue),
    .res_cb(res_cb),
    .res_result(res_result),
    .hd_valid(hd_valid),
    .hd_ready(hd_ready),
    .hd_tag(hd_tag),
    .hd_cb(hd_cb),
    .hd_data(hd_data),
    .hd_bytes(hd_bytes),
    .hd_last(hd_last),
    .pcrc_valid(pcrc_valid),
    .pcrc_ready(pcrc_ready),
    .pcrc_tag(pcrc_tag),
    .pcrc_cb(pcrc_cb),
    .pcrc_crc(pcrc_crc),
    .out_res_valid(result.valid),
    .out_res_ready(result.ready),
    .out_res_tag(result.tag),
    .out_res_ue(result.ue),
    .out_res_cb(result.cb),
    .out_res_result(result.result),
    .out_hd_valid(hd.valid),
    .out_hd_ready(hd.ready),
    .out_hd_tag(hd.tag),
    .out_hd_ue(hd.ue),
    .out_hd_cb(hd.cb),
    .out_hd_data(hd.data),
    .out_hd_bytes(hd.bytes),
    .out_hd_last(hd.last),
    .out_pcrc_valid(pcrc.valid),
    .out_pcrc_ready(pcrc.ready),
    .out_pcrc_tag(pcrc.tag),
    .out_pcrc_cb(pcrc.cb),
    .out_pcrc_crc(pcrc.crc)
);
