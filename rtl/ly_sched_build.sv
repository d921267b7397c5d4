// Code-block record for a dispatch: segment offsets and addresses from the
// job. A UE's code blocks are dispatched one job after another in code-block
// order, so the LLR and soft-buffer offsets of a code block are those of the
// UE's previous one plus that block's E and stride, and code block 0 starts
// at zero. We keep the next offsets per UE rather than multiply the code-block
// index, which was too slow behind the job-table read. Every code block of a
// job with UCI gets the grid's start as its LLR address, since the walker
// finds its LLRs there.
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
  localparam int unsigned STRIDE_W = NCB_W - 2;
  localparam int unsigned SB_UNITS_W = C_W + STRIDE_W;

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

  // Soft-buffer stride of the job in units of 32 bytes, Ncb rounded up to 32
  // positions, or to 64 in the 4-bit format
  function automatic logic [STRIDE_W-1:0] stride_of(input logic [NCB_W-1:0] ncb, input logic sb_format);
    if (sb_format == SB_FORMAT_4) return STRIDE_W'(((NCB_W + 1)'(ncb) + (NCB_W + 1)'(63)) >> 6);
    return STRIDE_W'(((NCB_W + 1)'(ncb) + (NCB_W + 1)'(31)) >> 5);
  endfunction

  // Stage 1: the code block's own E and stride
  logic s1_valid;
  job_rec_t s1_job;
  logic [C_W-1:0] s1_cb;
  logic s1_first;
  logic [E_W-1:0] s1_e;
  logic [STRIDE_W-1:0] s1_stride;

  // Stage 2: offsets
  logic s2_valid;
  job_rec_t s2_job;
  logic [C_W-1:0] s2_cb;
  logic [LLR_OFF_W-1:0] s2_llr_offset;
  logic [SB_OFF_W-1:0] s2_sb_offset;

  // Next offsets of each UE, in bytes of LLRs and in stride units
  logic [LLR_OFF_W-1:0] llr_next[UES];
  logic [SB_UNITS_W-1:0] sb_next[UES];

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
    s1_first <= in_cb == '0;
    s1_e <= (in_cb < in_job.desc.c_first) ? in_job.desc.e_first : in_job.desc.e_rest;
    s1_stride <= stride_of(in_job.desc.ncb, in_job.snap.sb_format);
  end

  always_ff @(posedge clk) begin
    logic [LLR_OFF_W-1:0] llr_offset;
    logic [SB_UNITS_W-1:0] sb_units;
    llr_offset = s1_first ? '0 : llr_next[s1_job.ue];
    sb_units = s1_first ? '0 : sb_next[s1_job.ue];
    if (s1_valid) begin
      if (!s1_job.desc.uci) llr_next[s1_job.ue] <= llr_offset + LLR_OFF_W'(s1_e);
      sb_next[s1_job.ue] <= sb_units + SB_UNITS_W'(s1_stride);
    end
    s2_job <= s1_job;
    s2_cb <= s1_cb;
    s2_llr_offset <= s1_job.desc.uci ? '0 : llr_offset;
    s2_sb_offset <= SB_OFF_W'(s1_job.desc.sb_offset) + (SB_OFF_W'(sb_units) << 5);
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
    out_cb.uci <= s2_job.desc.uci;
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
    out_cb.sb_format <= s2_job.snap.sb_format;
    out_cb.harq <= s2_job.desc.harq;
    out_cb.ndi <= s2_job.desc.ndi;
    out_cb.iter_cap <= s2_job.desc.iter_cap;
    out_cb.crc24b <= (s2_job.desc.c > C_W'(1));
    out_cb.tbcrc24 <= s2_job.desc.tbcrc24;
    out_cb.scale <= s2_job.snap.scale;
    out_cb.combined <= 1'b0;
    out_cb.flush_warn <= 1'b0;
    out_cb.reloaded <= 1'b0;
    out_cb.sb_lost <= 1'b0;
  end

endmodule
