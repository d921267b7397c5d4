# ly_harq_rd: every AR lies inside the window given with its block's start, and none is raised after a stop.
# The block length is a free beat count, so the proof holds for the extent of either soft-buffer
# format (ceil(L / 32) beats in the 8-bit format, ceil(L / 64) in the 4-bit one).
# Unbounded by k-induction at depth 8; the cover task shows a full burst and a window error.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -DLY_SMALL ly_pkg.sv ly_rd_if.sv ly_ram_1r1w.sv ly_harq_rd.sv harq_rd_formal.sv --top harq_rd_formal
prep -flatten -top harq_rd_formal

[files]
../../../rtl/ly_pkg.sv
../../../rtl/ly_rd_if.sv
../../../rtl/ly_ram_1r1w.sv
../../../rtl/ly_harq_rd.sv
harq_rd_formal.sv
