# ly_slice twice behind one load bus: each slice takes only its own global contexts, and no column or marker
# reaches a bank that the loader does not own. Large build, with the engine, unload and RAMs standing in as
# free sources. Unbounded by k-induction at depth 3.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang ly_pkg.sv ly_ldpc_pkg.sv ly_load_if.sv ly_slice_ctl_if.sv ly_core_bank_if.sv ly_core_synd_if.sv ly_core_unload_if.sv ly_result_if.sv ly_hd_if.sv ly_pcrc_if.sv ram_free.sv engine_free.sv term_free.sv ly_ctx.sv ly_slice.sv slices_formal.sv --top slices_formal
hierarchy -top slices_formal
setundef -undriven -anyseq
prep -flatten -top slices_formal
memory_map
opt -fast

[files]
../../../rtl/ly_pkg.sv
../../../rtl/ly_ldpc_pkg.sv
../../../rtl/ly_load_if.sv
../../../rtl/ly_slice_ctl_if.sv
../../../rtl/ly_core_bank_if.sv
../../../rtl/ly_core_synd_if.sv
../../../rtl/ly_core_unload_if.sv
../../../rtl/ly_result_if.sv
../../../rtl/ly_hd_if.sv
../../../rtl/ly_pcrc_if.sv
ram_free.sv
engine_free.sv
term_free.sv
../../../rtl/ly_ctx.sv
../../../rtl/ly_slice.sv
slices_formal.sv
