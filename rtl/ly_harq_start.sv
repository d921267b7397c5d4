// Lookup of a job's HARQ process when the job starts, for the flush flag of
// the scheduler's fail records. It makes the same NDI, shape and format
// compare as the phase-2 lookup, in three stages: the table read, the
// registered entry and soft-buffer start, and the answer.
module ly_harq_start
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ly_harq_lookup_if.harq lookup,

    output logic table_rd,
    output logic [UE_W+HARQ_W-1:0] table_index,
    input logic table_valid,
    input harq_key_t table_key
);

  logic stage_valid[2];
  logic [TAG_W-1:0] stage_tag[2];
  harq_shape_t shape;
  logic stored_valid;
  harq_key_t stored;
  harq_key_t job;
  logic flush;

  assign table_rd = lookup.req_valid;
  assign table_index = {lookup.req_ue, lookup.req_harq};

  // Stage valids
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
      stage_valid[1] <= 1'b0;
      lookup.rsp_valid <= 1'b0;
    end else begin
      stage_valid[0] <= lookup.req_valid;
      stage_valid[1] <= stage_valid[0];
      lookup.rsp_valid <= stage_valid[1];
    end
  end

  // Entry, job key and answer
  always_ff @(posedge clk) begin
    stage_tag[0] <= lookup.req_tag;
    shape <= lookup.req_shape;
    stage_tag[1] <= stage_tag[0];
    job <= '{
        ndi: shape.ndi,
        bg2: shape.bg2,
        zc: shape.zc,
        c: shape.c,
        ncb: shape.ncb,
        sb_start: shape.sb_base + (ADDR_W - 5)'(shape.sb_offset),
        sb_format: shape.sb_format
    };
    stored_valid <= table_valid;
    stored <= table_key;
    lookup.rsp_tag <= stage_tag[1];
    lookup.rsp_flush <= flush;
  end

  assign flush = stored_valid && (stored.ndi == job.ndi) && (stored != job);

endmodule
