`verilator_config
// Lint waivers, each with its reason

// Shared package constants: each build and unit uses a different subset
lint_off -rule UNUSEDPARAM -file "*/ly_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ly_bg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ly_uci_pkg.sv"

// Interface fields that some builds or consumers leave unread; checkers and
// testbench monitors read them (the UE of a result, the resident flags, the
// upper half of the cycle counter, which only the registers use)
lint_off -rule UNUSEDSIGNAL -file "*/ly_*_if.sv"

// The interface's signal and the top's instance share the name llr
lint_off -rule VARHIDDEN -file "*/ly_llr_if.sv" -match "*llr*"

// abort is a common C++ word; the generated model prefixes every name
lint_off -rule SYMRSVDWORD -file "*/ly_ctl_if.sv" -match "*abort*"
lint_off -rule SYMRSVDWORD -file "*/ly_slice_ctl_if.sv" -match "*abort*"

// With one slice the result arbiter is wires alone, and its clock and reset
// stay unread in that build
lint_off -rule UNUSEDSIGNAL -file "*/ly_result_mux.sv" -match "*'clk'"
lint_off -rule UNUSEDSIGNAL -file "*/ly_result_mux.sv" -match "*'rst_n'"
