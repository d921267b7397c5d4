`verilator_config
// Lint waivers, each with its reason

// Shared package constants: each build and unit uses a different subset
lint_off -rule UNUSEDPARAM -file "*/ly_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ly_bg_pkg.sv"
