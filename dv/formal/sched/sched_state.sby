# ly_sched: the expired flags kept with the contexts and pool entries, and the
# state the dispatch commit reads from its pick cycle, against the lookups and
# searches they replace (flags), and a UE's fresh code blocks leaving in order
# (order). Every input is free but for the checker's input rules, and the
# order task also takes a freed tag to be out of its UE's queue. Unbounded by
# k-induction at depth 2, in the small build.
[tasks]
flags
order

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
flags: read_slang -DLY_SMALL ly_pkg.sv ly_uci_pkg.sv ly_cfg_if.sv ly_stat_if.sv ly_job_if.sv ly_tag_if.sv ly_cb_if.sv ly_ctl_if.sv ly_cursor_if.sv ly_sbdone_if.sv ly_harq_lookup_if.sv ly_result_if.sv ly_fifo.sv ly_ram_1r1w.sv ly_sched_build.sv ly_sched_jobs.sv ly_sched_dispatch.sv ly_sched_buf.sv ly_sched_view.sv ly_sched_ctx.sv ly_sched_fail.sv ly_sched_share.sv ly_sched.sv sched_state_formal.sv --top sched_state_formal
order: read_slang -DLY_SMALL -DSCHED_ORDER ly_pkg.sv ly_uci_pkg.sv ly_cfg_if.sv ly_stat_if.sv ly_job_if.sv ly_tag_if.sv ly_cb_if.sv ly_ctl_if.sv ly_cursor_if.sv ly_sbdone_if.sv ly_harq_lookup_if.sv ly_result_if.sv ly_fifo.sv ly_ram_1r1w.sv ly_sched_build.sv ly_sched_jobs.sv ly_sched_dispatch.sv ly_sched_buf.sv ly_sched_view.sv ly_sched_ctx.sv ly_sched_fail.sv ly_sched_share.sv ly_sched.sv sched_state_formal.sv --top sched_state_formal
prep -flatten -top sched_state_formal
memory_map
opt -fast
splitcells
opt_clean -purge
opt -fast

[files]
../../../rtl/ly_pkg.sv
../../../rtl/ly_uci_pkg.sv
../../../rtl/ly_cfg_if.sv
../../../rtl/ly_stat_if.sv
../../../rtl/ly_job_if.sv
../../../rtl/ly_tag_if.sv
../../../rtl/ly_cb_if.sv
../../../rtl/ly_ctl_if.sv
../../../rtl/ly_cursor_if.sv
../../../rtl/ly_sbdone_if.sv
../../../rtl/ly_harq_lookup_if.sv
../../../rtl/ly_result_if.sv
../../../rtl/ly_fifo.sv
../../../rtl/ly_ram_1r1w.sv
../../../rtl/ly_sched_build.sv
../../../rtl/ly_sched_jobs.sv
../../../rtl/ly_sched_dispatch.sv
../../../rtl/ly_sched_buf.sv
../../../rtl/ly_sched_view.sv
../../../rtl/ly_sched_ctx.sv
../../../rtl/ly_sched_fail.sv
../../../rtl/ly_sched_share.sv
../../../rtl/ly_sched.sv
sched_state_formal.sv
