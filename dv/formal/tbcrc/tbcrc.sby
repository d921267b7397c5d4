# ly_tbcrc combine against a serial CRC over the concatenated code blocks, with a degree-5 generator,
# C up to 3 and P up to 4 bits, partials in any order and with gaps, and releases of other tags.
# Bounded model check to a depth of 22 cycles. The cover task reaches a full job's verdict at step 16.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 22
cover: mode cover
cover: depth 22

[engines]
smtbmc bitwuzla

[script]
read_slang -DLY_SMALL ly_pkg.sv ly_tbcrc_pkg.sv ly_tbcrc_formal_pkg.sv ly_pcrc_if.sv ly_tag_if.sv ly_verdict_if.sv ly_ram_1r1w.sv ly_tbcrc.sv tbcrc_formal.sv --top tbcrc_formal
prep -top tbcrc_formal

[files]
../../../rtl/ly_pkg.sv
../../../rtl/ly_tbcrc_pkg.sv
ly_tbcrc_formal_pkg.sv
../../../rtl/ly_pcrc_if.sv
../../../rtl/ly_tag_if.sv
../../../rtl/ly_verdict_if.sv
../../../rtl/ly_ram_1r1w.sv
../../../rtl/ly_tbcrc.sv
tbcrc_formal.sv
