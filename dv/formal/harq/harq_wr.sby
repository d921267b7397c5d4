# ly_harq_wr: every AW lies inside the window given with its block's start, and none is raised after a stop.
# The block length is a free beat count, so the proof holds for the extent of either soft-buffer
# format (ceil(L / 32) beats in the 8-bit format, ceil(L / 64) in the 4-bit one).
# Unbounded by k-induction at depth 8; the cover task shows full bursts, a window error and a done mark.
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
read_slang -DLY_SMALL ly_pkg.sv ly_wr_if.sv ly_fifo.sv ly_harq_wr.sv harq_wr_formal.sv --top harq_wr_formal
prep -flatten -top harq_wr_formal

[files]
../../../rtl/ly_pkg.sv
../../../rtl/ly_wr_if.sv
../../../rtl/ly_fifo.sv
../../../rtl/ly_harq_wr.sv
harq_wr_formal.sv
