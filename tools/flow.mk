# Tool commands of the flow. Everything that names the simulator, synthesis,
# router or equivalence checker lives here; the Makefile uses only these names.

PYTHON ?= python3

# Simulation: FILES, TOP, PLUSARGS and CACHE are filled in by the test runner. A run
# ends at its 20th error, so that an assertion failing in every cycle leaves a
# short log. The simulator keeps each testbench's compiled image in CACHE, so a
# testbench is compiled once per build and its other runs start from the image
# (the image is rebuilt when a source changes). A run takes one thread, because
# the test runner already starts one run per core, and the simulator's own
# threads then only compete with the other runs.
SIM_ERRORS_MAX = 20
# Lines of a test's log that report a failure: the testbenches' own FAIL and ERROR
# lines, and the simulator's report of a failed assertion, $error or $fatal, whose
# indented lines continue it
SIM_FAILURE_LINES = FAIL|\bERROR\b|^FATAL:
SIM_CMD = poppy sim {files} --top {top} --seed {seed} --stop-after-errors $(SIM_ERRORS_MAX) --threads 1 --cache {cache} {plusargs}

# Lint
VERILATOR_LINT = verilator --lint-only -Wall --timing --top-module ly_top
# Extra warnings are errors, except two kept on purpose: explicit width casts
# that the reader sees as documentation, and defaults of full case statements
# that keep synthesis from ever inferring a latch.
SLANG_LINT = slang --top ly_top -Wextra -Wno-useless-cast -Wno-case-redundant-default -Werror

# Elaboration checks: no latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top ly_top --rules chip --no-latches

# Line and branch coverage. Every testbench is built once per build with line,
# branch and cover-property counters, using the lint waivers of the RTL. Four
# warnings are turned off. WIDTHEXPAND and WIDTHTRUNC come from the testbenches'
# untyped integer arithmetic (lint still holds the RTL to both), MULTIDRIVEN
# from the register testbench forcing the cycle counter to its carry, and
# UNOPTFLAT from the CRC combine's square-and-multiply chain, an array of wires
# that only looks circular to the scheduler. The default timescale matches the
# top-level testbench, which sets one while the RTL does not.
# The C++ is compiled at -O1, which halves the compile time of the default -Os
# and runs as fast. Where ccache is installed it holds the runtime library, which
# every testbench would otherwise compile again.
COV_CCACHE = $(shell command -v ccache)
COV_BUILD = env CCACHE_DIR=$(abspath $(BUILD_DIR))/ccache verilator --binary --timing --assert --coverage-line --coverage-user \
	--timescale 1ns/1ps -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-MULTIDRIVEN -Wno-UNOPTFLAT -j {jobs} \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1 OBJCACHE=$(COV_CCACHE)" --top-module {top} -Mdir {dir} -o sim \
	rtl/lint_waivers.vlt {files}
COV_RUN = {binary} +verilator+seed+{seed} +verilator+error+limit+$(SIM_ERRORS_MAX) +verilator+coverage+file+{data} {plusargs}
# Lines that the simulator adds to a log after the testbench's own last line
COV_RUN_NOTES = ^-\s
# The same for the coverage simulator
COV_FAILURE_LINES = FAIL|\bERROR\b|%Error|%Fatal
COV_MERGE = verilator_coverage --write {output} {inputs}
COV_ANNOTATE = verilator_coverage --annotate {dir} --annotate-min 1 {data}

# Synthesis at the slow corner: RVT standard cells of the ASAP7 platform
SYNTH_PLATFORM = $(FLOW_HOME)/platforms/asap7
SYNTH_LIBS = $(addprefix $(SYNTH_PLATFORM)/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_LEFS = $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef $(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef
# RAM macros of the wrappers, Liberty last since the first file sets the time unit
SYNTH_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeram_64x22 fakeram_256x64 fakeram7_64x256
SYNTH_MACRO_LEFS = $(foreach macro,$(SYNTH_MACROS),$(SYNTH_PLATFORM)/lef/$(macro).lef)
SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(SYNTH_PLATFORM)/lib/NLDM/$(macro).lib)
# Words after the script: top, file list, constraints, report folder, form
# (macros: RAM wrappers built from macros as layout takes them; boxes: wrappers
# as black boxes)
SYNTH_CMD = gatesyn tools/synth.tcl
SYNTH_FORMS = macros boxes
SYNTH_TAIL = "$(SYNTH_LEFS) $(SYNTH_MACRO_LEFS)" $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)

# Mutation check: elaboration of a testbench, and the equivalence proof of a
# surviving fault (the original unit as reference, the mutated copy synthesized)
SIM_ELAB_CMD = poppy elab {files} --top {top}
MUTANT_EQUIV_CMD = sh tools/mutant_equiv.sh {original} {mutant} {top} {work}

# The test list again with the RAM wrappers built from the platform's macros,
# on the macro models of dv/macros
SIM_MACRO_CMD = poppy sim +define+LY_RAM_MACROS -F $(abspath dv/macros/ly_macros.f) {files} --top {top} --seed {seed} \
	--stop-after-errors $(SIM_ERRORS_MAX) {plusargs}

# Layout of one unit: synthesis with the RAM wrappers built from macros
# (pnr_synth.tcl), laypnr under the OpenROAD flow, and the eqcheck proof of the
# routed netlist against the RTL (pnr.sh)
PNR_CMD = sh tools/pnr.sh
# Layout of the small top. Its global placement skips the router's own
# routability pass, which took over 40 minutes on 600,000 cells without easing
# the congested spots.
PNR_TOP_CMD = env GLOBAL_PLACEMENT_ARGS=-skip_routability sh tools/pnr.sh
# Gate-level checks of the synthesized top in Poppy from unknown start values:
# one top-level test and the reset of every control output (gate_sim.sh)
GATE_SIM_CMD = PYTHON='$(PYTHON)' ERRORS_MAX=$(SIM_ERRORS_MAX) sh tools/gate_sim.sh
