+define+LY_REDUCED
+define+LY_SMALL
ly_pkg.sv
ly_bg_pkg.sv
ly_ldpc_pkg.sv
ly_tbcrc_pkg.sv
ly_wr_pkg.sv
ly_uci_pkg.sv
ly_uci_out_pkg.sv
ly_cb_if.sv
ly_cfg_if.sv
ly_core_bank_if.sv
ly_core_synd_if.sv
ly_core_unload_if.sv
ly_ctl_if.sv
ly_cursor_if.sv
ly_hd_if.sv
ly_job_if.sv
ly_llr_if.sv
ly_load_if.sv
ly_pcrc_if.sv
ly_rd_if.sv
ly_result_if.sv
ly_sbdone_if.sv
ly_harq_lookup_if.sv
ly_slice_ctl_if.sv
ly_stage_if.sv
ly_stat_if.sv
ly_tag_if.sv
ly_ucirec_if.sv
ly_verdict_if.sv
ly_walk_if.sv
ly_wr_if.sv
ly_ucitag_if.sv
ly_top.sv
ly_ctx.sv
ly_fifo.sv
ly_harq.sv
ly_harq_combine.sv
ly_harq_col.sv
ly_harq_rd.sv
ly_harq_table.sv
ly_harq_wr.sv
ly_jobq.sv
ly_jobq_check.sv
ly_ldpc.sv
ly_ldpc_addr.sv
ly_ldpc_cnu.sv
ly_ldpc_stall.sv
ly_ldpc_wb.sv
ly_llrin.sv
ly_llrin_rbuf.sv
ly_mem.sv
ly_ram_1r1w.sv
ly_ram_1rw.sv
ly_ratercv.sv
ly_ratercv_bank.sv
ly_ratercv_lane.sv
ly_ratercv_setup.sv
ly_reg.sv
ly_result_mux.sv
ly_sched.sv
ly_sched_buf.sv
ly_sched_build.sv
ly_sched_ctx.sv
ly_sched_dispatch.sv
ly_sched_fail.sv
ly_sched_jobs.sv
ly_sched_share.sv
ly_sched_view.sv
ly_shifter.sv
ly_slice.sv
ly_uci_plan.sv
ly_uci_class.sv
ly_uci_beat.sv
ly_uci_walk.sv
ly_uci_fetch.sv
ly_uci_extract.sv
ly_uci_wr_pack.sv
ly_uci_wr_buf.sv
ly_uci_wr.sv
ly_uci.sv
ly_tbcrc.sv
ly_term.sv
ly_term_unload.sv
ly_wr.sv
ly_wr_beat_fifo.sv
ly_wr_data.sv
ly_wr_port.sv
ly_wr_status.sv
ly_wr_track.sv
