# ly_uci_walk: a walk of one code block over a whole grid that validation accepts gives each class
# exactly its REs times Q in bytes and UL-SCH the rest, sends the beats in order up to the grid's last
# and none after, and ends within the depth. Grids of one or two symbols with up to 4 data REs in one
# of them or up to 2 in each (the other can be a DMRS symbol that gives l1), Q of 1, 2, 3 or 6, the
# grid's first byte at offset 0 or 30 of its beat, both HARQ-ACK forms, hopping on and off, and no
# backpressure. Records are those that UCI_FIT accepts, so with hopping over two symbols a hop-0 CSI
# count can pass into hop 1 and share its symbol with the hop-1 count. The covers show walks that end
# with each HARQ-ACK form, with hopping, with CSI part 1 and CSI part 2 counts that pass the hop
# boundary, and across a beat. Bounded, depth 30.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 30
cover: mode cover
cover: depth 30
cover: vcd off

[engines]
prove: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang ly_pkg.sv ly_uci_pkg.sv ly_uci_plan.sv ly_uci_class.sv ly_uci_beat.sv ly_uci_walk.sv walk_formal.sv --top walk_formal
prep -flatten -top walk_formal
memory_map
opt -fast
splitcells
opt_clean -purge
opt -fast

[files]
../../../rtl/ly_pkg.sv
../../../rtl/ly_uci_pkg.sv
../../../rtl/ly_uci_plan.sv
../../../rtl/ly_uci_class.sv
../../../rtl/ly_uci_beat.sv
../../../rtl/ly_uci_walk.sv
walk_formal.sv
