# Tool commands of the flow. Everything that names the simulator, synthesis,
# router or equivalence checker lives here; the Makefile uses only these names.

PYTHON ?= python3

# Simulation: FILES, TOP and PLUSARGS are filled in by the test runner
SIM_CMD = poppy sim {files} --top {top} --seed {seed} {plusargs}

# Lint
VERILATOR_LINT = verilator --lint-only -Wall --timing --top-module ly_top
# Extra warnings are errors, except two kept on purpose: explicit width casts
# that the reader sees as documentation, and defaults of full case statements
# that keep synthesis from ever inferring a latch.
SLANG_LINT = slang --top ly_top -Wextra -Wno-useless-cast -Wno-case-redundant-default -Werror

# Elaboration checks: no latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top ly_top --rules chip --no-latches
