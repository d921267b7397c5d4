# Longyan-LDPC build and test entry points

include tools/flow.mk

BUILDS := large small
BUILD_DIR := build
JOBS ?= $(shell nproc)
SEED ?= 1
# Simulator seed (SEED) and generator seed of the top-level cases (GEN_SEED). Left empty, GEN_SEED
# draws every case from its name and build alone, as the test list's figures were measured.
GEN_SEED ?=
GEN_SEED_ARG = $(if $(GEN_SEED),--gen-seed $(GEN_SEED))
COV_JOBS ?= $(JOBS)
COV_BUILD_JOBS ?= 4
FORMAL_JOBS ?= $(JOBS)

.PHONY: all setup lint test elab coverage formal synth pnr pnr-top mutants accuracy clean

all: lint elab test

setup:
	$(PYTHON) -m pip install --quiet -r dv/requirements.txt

lint:
	@for b in $(BUILDS); do \
	  echo "lint $$b"; \
	  $(VERILATOR_LINT) rtl/lint_waivers.vlt -F rtl/ly_$$b.f || exit 1; \
	  $(SLANG_LINT) -F rtl/ly_$$b.f || exit 1; \
	done

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  $(ELAB_CMD) -F rtl/ly_$$b.f > $(BUILD_DIR)/elab/$$b.log 2>&1 || { cat $(BUILD_DIR)/elab/$$b.log; exit 1; }; \
	done

test:
	$(PYTHON) dv/run_tests.py --sim '$(SIM_CMD)' --failure-lines '$(SIM_FAILURE_LINES)' --jobs $(JOBS) --seed $(SEED) $(GEN_SEED_ARG) --out $(BUILD_DIR)/test

test-%:
	$(PYTHON) dv/run_tests.py --sim '$(SIM_CMD)' --failure-lines '$(SIM_FAILURE_LINES)' --jobs $(JOBS) --seed $(SEED) $(GEN_SEED_ARG) --out $(BUILD_DIR)/test --only $*

# Line and branch coverage of the RTL per build and the cover points of dv/cover_points.txt, over every
# unit testbench and the top-level cases that dv/coverage_left_out.txt keeps. Its runs are also a pass of
# those tests under a second simulator. A run takes the generated cases of the same test in make test where
# that passed on the same sources. COV_ALL=1 runs every top-level case that finishes under this simulator
# and prints a small set of cases that reaches the same points.
COV_ALL ?=
coverage:
	$(PYTHON) dv/rtl_coverage.py --build-cmd '$(COV_BUILD)' --run-cmd '$(COV_RUN)' --run-notes '$(COV_RUN_NOTES)' \
	  --failure-lines '$(COV_FAILURE_LINES)' \
	  --merge-cmd '$(COV_MERGE)' --annotate-cmd '$(COV_ANNOTATE)' --jobs $(COV_JOBS) --build-jobs $(COV_BUILD_JOBS) \
	  --seed $(SEED) --out $(BUILD_DIR)/coverage --cases $(BUILD_DIR)/test $(if $(COV_ALL),--every-case --choose)

# Every build at the slow corner, with the RAM wrappers built from macros and as
# black boxes, one run after the other; fails on negative setup slack
SYNTH_BUILDS := large large_one small
synth:
	@mkdir -p $(BUILD_DIR)/synth; status=0; for b in $(SYNTH_BUILDS); do for f in $(SYNTH_FORMS); do \
	  log=$(BUILD_DIR)/synth/$$b-$$f.log; \
	  $(SYNTH_CMD) ly_top rtl/ly_$$b.f syn/ly_top.sdc $(BUILD_DIR)/synth/$$b-$$f $$f $(SYNTH_TAIL) > $$log 2>&1 || status=1; \
	  line=$$(sed -n 's/^synth: \(PASS\|FAIL\) /\1 /p' $$log | tail -1); \
	  echo "synth $$b $$f: $${line:-FAIL no result, see $$log}"; \
	  [ -n "$$line" ] || status=1; \
	done; done; exit $$status

# The test list with the RAM macros' models, then layout of each unit of PNR_UNITS at
# the small build's sizes from pnr/config.mk and pnr/constraints.sdc, PNR_JOBS units at
# a time, with the report check, the equivalence proof of each routed netlist and the
# gate-level checks of the synthesized small top; runs outside CI. The report check
# judges each unit's run by the exit status left in pnr.exit, and lets only its listed
# known issues pass.
PNR_UNITS := ly_ldpc ly_harq ly_ratercv ly_wr ly_ctx ly_sched ly_jobq ly_reg ly_term ly_llrin ly_uci ly_tbcrc ly_mem ly_result_mux
PNR_JOBS ?= 1
pnr:
	@mkdir -p $(BUILD_DIR)/layout; status=0; \
	$(PYTHON) dv/run_tests.py --sim '$(SIM_MACRO_CMD)' --failure-lines '$(SIM_FAILURE_LINES)' --jobs $(JOBS) --seed $(SEED) --out $(BUILD_DIR)/layout/test || status=1; \
	for u in $(PNR_UNITS); do echo $$u; done | xargs -P $(PNR_JOBS) -I UNIT sh -c '\
	  out=$(BUILD_DIR)/layout/UNIT; mkdir -p $$out; rm -f $$out/pnr.exit; \
	  $(PNR_CMD) UNIT rtl/ly_small.f $$out > $$out/pnr.log 2>&1; echo $$? > $$out/pnr.exit; \
	  echo "pnr UNIT: exit $$(cat $$out/pnr.exit)"'; \
	$(PYTHON) pnr/check_reports.py $(addprefix $(BUILD_DIR)/layout/,$(PNR_UNITS)) || status=1; \
	$(GATE_SIM_CMD) small $(BUILD_DIR)/layout/gate || status=1; \
	exit $$status

# Layout of the whole small top (PNR_TOP_BUILD=small) or of the reduced top
# (PNR_TOP_BUILD=reduced: one context, four UEs) from the same config and SDC,
# the report check and the gate-level checks of its routed netlist; outside CI
PNR_TOP_BUILD ?= small
pnr-top:
	@out=$(BUILD_DIR)/layout/ly_top-$(PNR_TOP_BUILD); mkdir -p $$out; status=0; \
	LAYOUT_BUILD=$(PNR_TOP_BUILD) $(PNR_TOP_CMD) ly_top rtl/ly_$(PNR_TOP_BUILD).f $$out > $$out/pnr.log 2>&1; \
	echo $$? > $$out/pnr.exit; \
	$(PYTHON) pnr/check_reports.py $$out || status=1; \
	$(GATE_SIM_CMD) $(PNR_TOP_BUILD) $$out-gate $$out/flow/results/asap7/ly_top/base/6_final.v || status=1; \
	exit $$status

# Proofs of every dv/formal/*/*.sby; an undecided or timed-out proof fails
formal:
	$(PYTHON) dv/formal/run.py --out $(BUILD_DIR)/formal --jobs $(FORMAL_JOBS)

# Deliberate one-line faults of dv/mutants/mutants.tsv, each on a scratch copy. A test that make test
# passed on the same sources, seed and simulator needs no baseline run, and its cases are used.
mutants:
	$(PYTHON) dv/mutants/run.py --sim '$(SIM_CMD)' --failure-lines '$(SIM_FAILURE_LINES)' --elab '$(SIM_ELAB_CMD)' --equiv '$(MUTANT_EQUIV_CMD)' --jobs $(JOBS) --seed $(SEED) \
	  --scratch $(BUILD_DIR)/mutants --tests $(BUILD_DIR)/test

# Fixed-point against floating-point BLER, then two transmissions with 8-bit and 4-bit soft
# buffers; each runs for an hour or more on three processes, outside CI
ACCURACY_JOBS ?= 3
accuracy:
	@status=0; \
	$(PYTHON) dv/model/accuracy.py --frames 1000 --errors 100 --step 0.05 --jobs $(ACCURACY_JOBS) || status=1; \
	$(PYTHON) dv/model/accuracy_retx.py --frames 1000 --errors 100 --step 0.05 --jobs $(ACCURACY_JOBS) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
