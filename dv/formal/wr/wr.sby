# ly_wr_track: completion entries of each UE go out in job order, at the ring's next position, with the result
# arbiter of two slices feeding its status records: whole code blocks, nothing lost, round-robin.
# Two UEs, all job tags, up to four completion writes in flight and the UCI unit's answers free, so a UCI job's
# build can be given up in any cycle. Unbounded by k-induction at depth 3.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DLY_SMALL ly_pkg.sv ly_wr_pkg.sv ly_cfg_if.sv ly_stat_if.sv ly_job_if.sv ly_verdict_if.sv ly_tag_if.sv ly_ucitag_if.sv ly_result_if.sv ly_hd_if.sv ly_pcrc_if.sv ly_ram_1r1w.sv ly_wr_track.sv ly_result_mux.sv wr_formal.sv --top wr_formal
prep -flatten -top wr_formal
memory_map
opt -fast

[files]
../../../rtl/ly_pkg.sv
../../../rtl/ly_wr_pkg.sv
../../../rtl/ly_cfg_if.sv
../../../rtl/ly_stat_if.sv
../../../rtl/ly_job_if.sv
../../../rtl/ly_verdict_if.sv
../../../rtl/ly_tag_if.sv
../../../rtl/ly_ucitag_if.sv
../../../rtl/ly_ram_1r1w.sv
../../../rtl/ly_wr_track.sv
../../../rtl/ly_result_if.sv
../../../rtl/ly_hd_if.sv
../../../rtl/ly_pcrc_if.sv
../../../rtl/ly_result_mux.sv
wr_formal.sv
