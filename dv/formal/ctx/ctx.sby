# ly_ctx: bank ownership, one engine start and one release per hand-over, saved fields and bank words kept.
# The RAM wrapper is replaced by a one-word stand-in at the watched address. Unbounded by k-induction.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DLY_SMALL ly_pkg.sv ly_ldpc_pkg.sv ly_load_if.sv ly_slice_ctl_if.sv ly_core_bank_if.sv ly_core_unload_if.sv ram_watch.sv ly_ctx.sv ctx_formal.sv --top ctx_formal
prep -flatten -top ctx_formal

[files]
../../../rtl/ly_pkg.sv
../../../rtl/ly_ldpc_pkg.sv
../../../rtl/ly_load_if.sv
../../../rtl/ly_slice_ctl_if.sv
../../../rtl/ly_core_bank_if.sv
../../../rtl/ly_core_unload_if.sv
ram_watch.sv
../../../rtl/ly_ctx.sv
ctx_formal.sv
