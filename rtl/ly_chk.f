ly_ctx_chk.sv
ly_fifo_chk.sv
ly_harq_chk.sv
ly_jobq_chk.sv
ly_ldpc_chk.sv
ly_ldpc_cnu_chk.sv
ly_ldpc_wb_chk.sv
ly_llrin_chk.sv
ly_mem_chk.sv
ly_ram_1r1w_chk.sv
ly_ratercv_chk.sv
ly_reg_chk.sv
ly_result_mux_chk.sv
ly_sched_buf_chk.sv
ly_sched_chk.sv
ly_sched_ctx_chk.sv
ly_sched_dispatch_chk.sv
ly_sched_fail_chk.sv
ly_sched_jobs_chk.sv
ly_sched_share_chk.sv
ly_sched_view_chk.sv
ly_slice_chk.sv
ly_tbcrc_chk.sv
ly_term_chk.sv
ly_term_unload_chk.sv
ly_uci_chk.sv
ly_uci_extract_chk.sv
ly_uci_out_chk.sv
ly_uci_top_chk.sv
ly_wr_chk.sv
ly_ctx_fv_chk.sv
ly_harq_fv_chk.sv
ly_wr_fv_chk.sv
