// Status, ring indices and events reported to the registers
interface ly_stat_if;
  import ly_pkg::*;

  // Job queue
  logic [15:0] desc_cons[UES];
  logic [2:0] tags_held[UES];
  logic ev_job_accepted;
  logic ev_job_rejected;

  // Writer
  logic [15:0] cpl_idx[UES];
  logic ev_cpl_write_err;
  logic [UE_W-1:0] cpl_err_ue;
  logic [15:0] cpl_err_slot;
  logic ev_result_write_err;
  logic ev_cb_pass;
  logic ev_cb_fail;
  logic ev_deadline_abort;
  logic ev_tb_pass;
  logic ev_tb_fail;
  logic ev_sb_write_err;
  // Completion built with UCI present and UCI complete clear
  logic ev_uci_incomplete;

  // UCI writes
  logic ev_uci_write_err;

  // Scheduler and load path
  logic ev_eviction;
  logic ev_mem_err;

  // Engine slices, one event of each per slice
  logic ev_engine_busy[ENGINES];
  logic ev_engine_issue[ENGINES];
  logic ev_engine_multi[ENGINES];
  logic ev_engine_multi_issue[ENGINES];

  modport jobq(output desc_cons, output tags_held, output ev_job_accepted, output ev_job_rejected);
  modport wr(
      output cpl_idx,
      output ev_cpl_write_err,
      output cpl_err_ue,
      output cpl_err_slot,
      output ev_result_write_err,
      output ev_cb_pass,
      output ev_cb_fail,
      output ev_deadline_abort,
      output ev_tb_pass,
      output ev_tb_fail,
      output ev_sb_write_err,
      output ev_uci_incomplete
  );
  modport uci(output ev_uci_write_err);
  modport sched(output ev_eviction, output ev_mem_err);
  modport reg_side(
      input desc_cons,
      input tags_held,
      input ev_job_accepted,
      input ev_job_rejected,
      input cpl_idx,
      input ev_cpl_write_err,
      input cpl_err_ue,
      input cpl_err_slot,
      input ev_result_write_err,
      input ev_cb_pass,
      input ev_cb_fail,
      input ev_tb_pass,
      input ev_tb_fail,
      input ev_sb_write_err,
      input ev_uci_incomplete,
      input ev_uci_write_err,
      input ev_deadline_abort,
      input ev_eviction,
      input ev_mem_err,
      input ev_engine_busy,
      input ev_engine_issue,
      input ev_engine_multi,
      input ev_engine_multi_issue
  );
endinterface
