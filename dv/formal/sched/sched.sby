# Each cover of the scheduler has a task of its own, and cover_rest keeps every
# cover that no other task names, so the tasks run side by side and together
# reach all of them. The eviction cover takes the first load phase and the
# second at their shortest, which keeps its trace within the depth.
[tasks]
prove
cover_eviction cover short
cover_wait cover long
cover_hold cover long
cover_rest cover long

[options]
prove: mode bmc
prove: depth 48
cover: mode cover
cover: depth 48
cover: vcd off

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -DLY_SMALL ly_pkg.sv ly_uci_pkg.sv ly_cfg_if.sv ly_stat_if.sv ly_job_if.sv ly_tag_if.sv ly_cb_if.sv ly_ctl_if.sv ly_cursor_if.sv ly_sbdone_if.sv ly_harq_lookup_if.sv ly_result_if.sv ly_fifo.sv ly_ram_1r1w.sv ly_sched_build.sv ly_sched_jobs.sv ly_sched_dispatch.sv ly_sched_buf.sv ly_sched_view.sv ly_sched_ctx.sv ly_sched_fail.sv ly_sched_share.sv ly_sched.sv sched_formal.sv --top sched_formal
long: read_slang -DLY_SMALL -DSCHED_COVER ly_pkg.sv ly_uci_pkg.sv ly_cfg_if.sv ly_stat_if.sv ly_job_if.sv ly_tag_if.sv ly_cb_if.sv ly_ctl_if.sv ly_cursor_if.sv ly_sbdone_if.sv ly_harq_lookup_if.sv ly_result_if.sv ly_fifo.sv ly_ram_1r1w.sv ly_sched_build.sv ly_sched_jobs.sv ly_sched_dispatch.sv ly_sched_buf.sv ly_sched_view.sv ly_sched_ctx.sv ly_sched_fail.sv ly_sched_share.sv ly_sched.sv sched_formal.sv --top sched_formal
short: read_slang -DLY_SMALL -DSCHED_COVER -DSCHED_COVER_SHORT ly_pkg.sv ly_uci_pkg.sv ly_cfg_if.sv ly_stat_if.sv ly_job_if.sv ly_tag_if.sv ly_cb_if.sv ly_ctl_if.sv ly_cursor_if.sv ly_sbdone_if.sv ly_harq_lookup_if.sv ly_result_if.sv ly_fifo.sv ly_ram_1r1w.sv ly_sched_build.sv ly_sched_jobs.sv ly_sched_dispatch.sv ly_sched_buf.sv ly_sched_view.sv ly_sched_ctx.sv ly_sched_fail.sv ly_sched_share.sv ly_sched.sv sched_formal.sv --top sched_formal
prep -flatten -top sched_formal
cover_eviction: select -assert-count 1 */cover_eviction
cover_eviction: chformal -cover -remove */t:$check */cover_eviction %d
cover_wait: select -assert-count 1 */cover_wait
cover_wait: chformal -cover -remove */t:$check */cover_wait %d
cover_hold: select -assert-count 1 */cover_hold_layer
cover_hold: chformal -cover -remove */t:$check */cover_hold_layer %d
cover_rest: chformal -cover -remove */cover_eviction */cover_wait */cover_hold_layer
cover: select -assert-min 1 */t:$check r:FLAVOR=cover %i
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
sched_formal.sv
