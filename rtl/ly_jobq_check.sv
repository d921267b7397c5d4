// Descriptor validation pipeline of the job queue.
// A descriptor enters with its UE snapshot and leaves four stages later with the
// error code of the first rule it breaks. The whole pipeline stalls as one, and the
// feeder leaves a gap after every descriptor, so two descriptors never sit in
// neighbouring stages. The deadline order check relies on that gap, because the
// decision of one descriptor must reach the per-UE table before the next one reads it.
module ly_jobq_check
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Descriptor in
    input logic in_valid,
    input desc_t in_desc,
    input ue_snap_t in_snap,
    input logic [UE_W-1:0] in_ue,
    input logic [TAG_W-1:0] in_tag,
    input logic [15:0] in_slot,
    input logic in_read_err,

    // Global pipeline advance
    input logic advance,

    // Counter and horizon
    input logic [DEADLINE_W-1:0] cycle_low,
    input logic [DEADLINE_W-1:0] horizon,

    // Per-UE deadline table lookup, one cycle ahead of the decision
    output logic [UE_W-1:0] lookup_ue,
    input logic [DEADLINE_W-1:0] lookup_latest,
    input logic lookup_pending,

    // Decision as it leaves stage 4, for the per-UE tables
    output logic commit_valid,
    output logic commit_accept,
    output logic [UE_W-1:0] commit_ue,
    output logic [TAG_W-1:0] commit_tag,
    output logic [DEADLINE_W-1:0] commit_deadline,

    // Decision
    output logic out_valid,
    output job_t out_job,
    output err_e out_err
);

  localparam int unsigned WIDE_W = ADDR_W + 1;
  localparam int unsigned SB_EXT_W = C_W + NCB_W + 1;
  localparam int unsigned OUT_EXT_W = C_W + K_W - 3;

  typedef struct packed {
    logic [UE_W-1:0] ue;
    logic [TAG_W-1:0] tag;
    logic [15:0] slot;
    desc_t desc;
    ue_snap_t snap;
  } carry_t;

  // E must be a non-zero multiple of layers times Qm. The product is 2^a times
  // 1, 3 or 9, so we check the low a bits and the residue modulo 9 instead of
  // dividing.
  function automatic logic [3:0] mod9(input logic [E_W-1:0] value);
    logic [7:0] fold;
    logic [6:0] fold2;
    logic [3:0] residue;
    fold = 8'(value[5:0]) + 8'(value[11:6]) + 8'(value[15:12]);
    fold2 = 7'(fold[5:0]) + 7'(fold[7:6]);
    residue = 4'd0;
    for (int k = 0; k < 8; k++) begin
      if (7'(k * 9) <= fold2 && fold2 < 7'(k * 9 + 9)) residue = 4'(fold2 - 7'(k * 9));
    end
    return residue;
  endfunction

  function automatic logic e_bad(input logic [E_W-1:0] e, input logic [2:0] layers, input logic [3:0] qm);
    logic [2:0] twos;
    logic [1:0] threes;
    logic [E_W-1:0] low_mask;
    logic [3:0] residue;
    twos   = 3'd0;
    threes = 2'd0;
    case (layers)
      3'd2: twos = twos + 3'd1;
      3'd3: threes = threes + 2'd1;
      3'd4: twos = twos + 3'd2;
      default: ;
    endcase
    case (qm)
      4'd2: twos = twos + 3'd1;
      4'd4: twos = twos + 3'd2;
      4'd6: begin
        twos   = twos + 3'd1;
        threes = threes + 2'd1;
      end
      4'd8: twos = twos + 3'd3;
      default: ;
    endcase
    low_mask = (E_W'(1) << twos) - E_W'(1);
    residue  = mod9(e);
    return (e == '0) || ((e & low_mask) != '0) || (threes == 2'd1 && residue != 4'd0 && residue != 4'd3 && residue != 4'd6) ||
        (threes == 2'd2 && residue != 4'd0);
  endfunction

  // Stage 1 registers
  logic s1_valid;
  carry_t s1;
  logic s1_read_err;

  // Stage 2 registers
  logic s2_valid;
  carry_t s2;
  logic s2_read_err;
  logic s2_graph_bad;
  logic s2_size_bad;
  logic s2_rate_bad;
  logic s2_iter_bad;
  logic s2_sb_align_bad;
  logic s2_status_align_bad;
  logic [NCB_W-4:0] s2_stride_units;
  logic [K_W-4:0] s2_payload_bytes;
  logic [WIDE_W-1:0] s2_sb_start;

  // Stage 3 registers
  logic s3_valid;
  carry_t s3;
  logic [6:0] s3_flags;
  logic [WIDE_W-1:0] s3_sb_start;
  logic [SB_EXT_W-1:0] s3_sb_extent;
  logic [OUT_EXT_W-1:0] s3_out_extent;

  // Stage 4 registers
  logic s4_valid;
  carry_t s4;
  logic [6:0] s4_flags;
  logic [WIDE_W-1:0] s4_sb_end;
  logic [WIDE_W-1:0] s4_out_end;
  logic [WIDE_W-1:0] s4_status_end;
  logic [DEADLINE_W-1:0] s4_ahead;
  logic s4_before_latest;

  // Stage 1 rules
  logic [K_W:0] k_total;
  logic [K_W:0] k_sum;
  logic [NCB_W:0] ncb_max;
  logic [NCB_W:0] ncb_min;
  logic signed [K_W+1:0] payload_bits;
  logic multi_cb;
  logic use_first;
  logic use_rest;
  logic qm_ok;
  logic layers_ok;
  logic graph_bad;
  logic size_bad;
  logic rate_bad;

  always_comb begin
    k_total = s1.desc.bg2 ? (K_W + 1)'(s1.desc.zc) * (K_W + 1)'(BG2_INFO_COLS) : (K_W + 1)'(s1.desc.zc) * (K_W + 1)'(BG1_INFO_COLS);
    k_sum = (K_W + 1)'(s1.desc.kp) + (K_W + 1)'(s1.desc.filler);
    ncb_max = s1.desc.bg2 ? (NCB_W + 1)'(s1.desc.zc) * (NCB_W + 1)'(50) : (NCB_W + 1)'(s1.desc.zc) * (NCB_W + 1)'(66);
    ncb_min = s1.desc.bg2 ? (NCB_W + 1)'(s1.desc.zc) * (NCB_W + 1)'(BG2_INFO_COLS + 2) : (NCB_W + 1)'(s1.desc.zc) * (NCB_W + 1)'(BG1_INFO_COLS + 2);
    multi_cb = s1.desc.c > C_W'(1);
    payload_bits = $signed({2'b00, s1.desc.kp}) - (multi_cb ? (K_W + 2)'(24) : '0);
    use_first = s1.desc.c_first != '0;
    use_rest = s1.desc.c_first < s1.desc.c;
    qm_ok = (s1.desc.qm == 4'd1) || (s1.desc.qm == 4'd2) || (s1.desc.qm == 4'd4) || (s1.desc.qm == 4'd6) || (s1.desc.qm == 4'd8);
    layers_ok = (s1.desc.layers >= 3'd1) && (s1.desc.layers <= 3'd4);

    graph_bad = !zc_legal(s1.desc.zc) || (k_sum != k_total) || ((K_W + 1)'(s1.desc.kp) < ((K_W + 1)'(s1.desc.zc) << 1));
    size_bad = (s1.desc.c == '0) || (s1.desc.c > C_W'(C_MAX)) || (s1.desc.c_first > s1.desc.c) || (payload_bits <= 0) ||
        (payload_bits[2:0] != 3'd0) || (multi_cb && !s1.desc.tbcrc24);
    rate_bad = !qm_ok || !layers_ok || ((NCB_W + 1)'(s1.desc.ncb) > ncb_max) || ((NCB_W + 1)'(s1.desc.ncb) < ncb_min) ||
        (use_first && e_bad(s1.desc.e_first, s1.desc.layers, s1.desc.qm)) || (use_rest && e_bad(s1.desc.e_rest, s1.desc.layers, s1.desc.qm));
  end

  // Stage 4 rules
  logic sb_bad;
  logic result_bad;
  logic deadline_bad;
  err_e decision;

  always_comb begin
    sb_bad = s4_flags[4] || (s4_sb_end > {1'b0, s4.snap.sb_limit});
    result_bad = s4_flags[5] || ({1'b0, s4.desc.out_addr} < {1'b0, s4.snap.res_base}) || (s4_out_end > {1'b0, s4.snap.res_limit}) ||
        ({1'b0, s4.desc.status_addr} < {1'b0, s4.snap.res_base}) || (s4_status_end > {1'b0, s4.snap.res_limit});
    deadline_bad = ($signed(s4_ahead) <= 0) || (s4_ahead > horizon) || s4_before_latest;

    if (s4_flags[0]) decision = ERR_DESC_READ;
    else if (s4_flags[1]) decision = ERR_GRAPH;
    else if (s4_flags[2]) decision = ERR_SIZE;
    else if (s4_flags[3]) decision = ERR_RATE;
    else if (s4_flags[6]) decision = ERR_ITER;
    else if (sb_bad) decision = ERR_SB_RANGE;
    else if (result_bad) decision = ERR_RESULT_RANGE;
    else if (deadline_bad) decision = ERR_DEADLINE_RANGE;
    else decision = ERR_NONE;
  end

  assign lookup_ue = s3.ue;
  assign commit_valid = s4_valid && advance;
  assign commit_accept = (decision == ERR_NONE);
  assign commit_ue = s4.ue;
  assign commit_tag = s4.tag;
  assign commit_deadline = s4.desc.deadline;

  // Pipeline valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      s3_valid  <= 1'b0;
      s4_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else if (advance) begin
      s1_valid  <= in_valid;
      s2_valid  <= s1_valid;
      s3_valid  <= s2_valid;
      s4_valid  <= s3_valid;
      out_valid <= s4_valid;
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (advance) begin
      // Capture
      s1.ue <= in_ue;
      s1.tag <= in_tag;
      s1.slot <= in_slot;
      s1.desc <= in_desc;
      s1.snap <= in_snap;
      s1_read_err <= in_read_err;

      // Field rules
      s2 <= s1;
      s2_read_err <= s1_read_err;
      s2_graph_bad <= graph_bad;
      s2_size_bad <= size_bad;
      s2_rate_bad <= rate_bad;
      s2_iter_bad <= (s1.desc.iter_cap == '0);
      s2_sb_align_bad <= (s1.desc.sb_offset[4:0] != 5'd0);
      s2_status_align_bad <= (s1.desc.status_addr[2:0] != 3'd0);
      // Stride in beats, of 32 positions in the 8-bit format and 64 in the 4-bit one
      if (s1.snap.sb_format == SB_FORMAT_4) s2_stride_units <= (NCB_W - 3)'(((NCB_W + 1)'(s1.desc.ncb) + (NCB_W + 1)'(63)) >> 6);
      else s2_stride_units <= (NCB_W - 3)'(((NCB_W + 1)'(s1.desc.ncb) + (NCB_W + 1)'(31)) >> 5);
      s2_payload_bytes <= (K_W - 3)'(payload_bits >>> 3);
      s2_sb_start <= {1'b0, s1.snap.sb_base} + WIDE_W'(s1.desc.sb_offset);

      // Extents
      s3 <= s2;
      s3_flags <= {s2_iter_bad, s2_status_align_bad, s2_sb_align_bad, s2_rate_bad, s2_size_bad, s2_graph_bad, s2_read_err};
      s3_sb_start <= s2_sb_start;
      s3_sb_extent <= SB_EXT_W'(s2.desc.c) * SB_EXT_W'(s2_stride_units) << 5;
      s3_out_extent <= OUT_EXT_W'(s2.desc.c) * OUT_EXT_W'(s2_payload_bytes);

      // Window ends and deadline distances
      s4 <= s3;
      s4_flags <= s3_flags;
      s4_sb_end <= s3_sb_start + WIDE_W'(s3_sb_extent);
      s4_out_end <= {1'b0, s3.desc.out_addr} + WIDE_W'(s3_out_extent);
      s4_status_end <= {1'b0, s3.desc.status_addr} + WIDE_W'({s3.desc.c, 3'b000});
      s4_ahead <= s3.desc.deadline - cycle_low;
      s4_before_latest <= lookup_pending && ($signed(s3.desc.deadline - lookup_latest) < 0);

      // Decision
      out_job.tag <= s4.tag;
      out_job.ue <= s4.ue;
      out_job.slot <= s4.slot;
      out_job.desc <= s4.desc;
      out_job.snap <= s4.snap;
      out_err <= decision;
    end
  end

endmodule
