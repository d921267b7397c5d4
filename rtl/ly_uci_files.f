ly_pkg.sv
ly_uci_pkg.sv
ly_uci_out_pkg.sv
ly_ctl_if.sv
ly_llr_if.sv
ly_wr_if.sv
ly_stat_if.sv
ly_walk_if.sv
ly_cursor_if.sv
ly_ucirec_if.sv
ly_ucitag_if.sv
ly_fifo.sv
ly_ram_1r1w.sv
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
