// Soft-buffer reports from the loader to the result writer, and job ends back
interface ly_sbdone_if;
  import ly_pkg::*;

  // Every soft-buffer write of a code block's first load has its response
  logic valid;
  logic ready;
  logic [TAG_W-1:0] tag;
  logic [C_W-1:0] cb;
  err_e err;

  // A first load enters phase 2, which it may only do while the writer has room to pair its report.
  // Every start is followed by exactly one report of the same code block, whatever its errors.
  logic start;
  logic [TAG_W-1:0] start_tag;
  logic [C_W-1:0] start_cb;
  logic room;

  // Every record of a job is formed; clean when none of them carries an error
  logic end_valid;
  logic [TAG_W-1:0] end_tag;
  logic [UE_W-1:0] end_ue;
  logic [HARQ_W-1:0] end_harq;
  logic end_clean;

  modport src(
      output valid,
      output tag,
      output cb,
      output err,
      output start,
      output start_tag,
      output start_cb,
      input ready,
      input room,
      input end_valid,
      input end_tag,
      input end_ue,
      input end_harq,
      input end_clean
  );
  // The scheduler watches the reports taken
  modport mon(
      input valid,
      input ready,
      input tag,
      input cb,
      input err
  );
  modport dst(
      input valid,
      input tag,
      input cb,
      input err,
      input start,
      input start_tag,
      input start_cb,
      output ready,
      output room,
      output end_valid,
      output end_tag,
      output end_ue,
      output end_harq,
      output end_clean
  );
endinterface
