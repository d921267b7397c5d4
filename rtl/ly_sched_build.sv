// Code-block record for a dispatch: segment offsets and addresses from the job
module ly_sched_build
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [UE_W-1:0] in_ue,
    input desc_t in_desc,
    input ue_snap_t in_snap,
    input logic [C_W-1:0] in_cb,

    output logic out_valid,
    output cb_t  out_cb
);

  localparam int unsigned LLR_OFF_W = C_W + E_W;
  localparam int unsigned SB_OFF_W = 34;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [UE_W-1:0] ue;
    desc_t desc;
    ue_snap_t snap;
  } job_rec_t;

  job_rec_t in_job;
  assign in_job.tag  = in_tag;
  assign in_job.ue   = in_ue;
  assign in_job.desc = in_desc;
  assign in_job.snap = in_snap;

  // Stage 1: products
  logic s1_valid;
  job_rec_t s1_job;
  logic [C_W-1:0] s1_cb;
  logic [LLR_OFF_W-1:0] s1_first_part;
  logic [LLR_OFF_W-1:0] s1_rest_part;
  logic [SB_OFF_W-1:0] s1_sb_step;

  // Stage 2: offsets
  logic s2_valid;
  job_rec_t s2_job;
  logic [C_W-1:0] s2_cb;
  logic [LLR_OFF_W-1:0] s2_llr_offset;
  logic [SB_OFF_W-1:0] s2_sb_offset;

  logic [C_W-1:0] first_count;
  logic [C_W-1:0] rest_count;
  logic [NCB_W-3:0] stride_units;

  always_comb begin
    first_count  = (in_cb < in_job.desc.c_first) ? in_cb : in_job.desc.c_first;
    rest_count   = (in_cb > in_job.desc.c_first) ? in_cb - in_job.desc.c_first : '0;
    stride_units = (NCB_W - 2)'(((NCB_W + 1)'(in_job.desc.ncb) + (NCB_W + 1)'(31)) >> 5);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s1_valid  <= in_valid;
      s2_valid  <= s1_valid;
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_job <= in_job;
    s1_cb <= in_cb;
    s1_first_part <= LLR_OFF_W'(first_count) * LLR_OFF_W'(in_job.desc.e_first);
    s1_rest_part <= LLR_OFF_W'(rest_count) * LLR_OFF_W'(in_job.desc.e_rest);
    s1_sb_step <= (SB_OFF_W'(in_cb) * SB_OFF_W'(stride_units)) << 5;

    s2_job <= s1_job;
    s2_cb <= s1_cb;
    s2_llr_offset <= s1_first_part + s1_rest_part;
    s2_sb_offset <= SB_OFF_W'(s1_job.desc.sb_offset) + s1_sb_step;
  end

  // Stage 3: addresses and the record
  always_ff @(posedge clk) begin
    logic use_first;
    logic use_rest;
    use_first = s2_job.desc.c_first != '0;
    use_rest  = s2_job.desc.c_first < s2_job.desc.c;
    out_cb.tag <= s2_job.tag;
    out_cb.ue <= s2_job.ue;
    out_cb.cb <= s2_cb;
    out_cb.last <= (s2_cb + 1'b1 == s2_job.desc.c);
    out_cb.reload <= 1'b0;
    out_cb.bg2 <= s2_job.desc.bg2;
    out_cb.zc <= s2_job.desc.zc;
    out_cb.fold <= fold_of(s2_job.desc.zc);
    out_cb.kp <= s2_job.desc.kp;
    out_cb.filler <= s2_job.desc.filler;
    out_cb.ncb <= s2_job.desc.ncb;
    out_cb.rv <= s2_job.desc.rv;
    out_cb.qm <= s2_job.desc.qm;
    out_cb.layers <= s2_job.desc.layers;
    out_cb.c <= s2_job.desc.c;
    out_cb.e <= (s2_cb < s2_job.desc.c_first) ? s2_job.desc.e_first : s2_job.desc.e_rest;
    if (use_first && (!use_rest || s2_job.desc.e_first > s2_job.desc.e_rest)) out_cb.e_max <= s2_job.desc.e_first;
    else out_cb.e_max <= s2_job.desc.e_rest;
    out_cb.fill_end <= '0;
    out_cb.llr_addr <= s2_job.desc.llr_addr + ADDR_W'(s2_llr_offset);
    out_cb.sb_addr <= s2_job.snap.sb_base + ADDR_W'(s2_sb_offset);
    out_cb.sb_offset <= s2_job.desc.sb_offset;
    out_cb.sb_base <= s2_job.snap.sb_base;
    out_cb.sb_limit <= s2_job.snap.sb_limit;
    out_cb.harq <= s2_job.desc.harq;
    out_cb.ndi <= s2_job.desc.ndi;
    out_cb.iter_cap <= s2_job.desc.iter_cap;
    out_cb.crc24b <= (s2_job.desc.c > C_W'(1));
    out_cb.tbcrc24 <= s2_job.desc.tbcrc24;
    out_cb.scale <= s2_job.snap.scale;
    out_cb.combined <= 1'b0;
    out_cb.flush_warn <= 1'b0;
  end

endmodule
