rtl/ly_uci_pkg.sv
rtl/ly_uci_out_pkg.sv
rtl/ly_walk_if.sv
rtl/ly_cursor_if.sv
rtl/ly_ucirec_if.sv
rtl/ly_ucitag_if.sv
rtl/ly_uci_plan.sv
rtl/ly_uci_class.sv
rtl/ly_uci_beat.sv
rtl/ly_uci_walk.sv
rtl/ly_uci_fetch.sv
rtl/ly_uci_extract.sv
rtl/ly_uci_wr_pack.sv
rtl/ly_uci_wr_buf.sv
rtl/ly_uci_wr.sv
rtl/ly_uci.sv
rtl/ly_uci_chk.sv
rtl/ly_uci_extract_chk.sv
rtl/ly_uci_out_chk.sv
rtl/ly_uci_top_chk.sv
