// Process lookup at a job's start, from the scheduler to the HARQ pointer table
interface ly_harq_lookup_if;
  import ly_pkg::*;

  // One request a cycle at most, never refused
  logic req_valid;
  logic [TAG_W-1:0] req_tag;
  logic [UE_W-1:0] req_ue;
  logic [HARQ_W-1:0] req_harq;
  harq_shape_t req_shape;

  // The answer, a fixed number of cycles later and in request order
  logic rsp_valid;
  logic [TAG_W-1:0] rsp_tag;
  logic rsp_flush;

  modport sched(output req_valid, output req_tag, output req_ue, output req_harq, output req_shape, input rsp_valid, input rsp_tag, input rsp_flush);
  modport harq(input req_valid, input req_tag, input req_ue, input req_harq, input req_shape, output rsp_valid, output rsp_tag, output rsp_flush);
endinterface
