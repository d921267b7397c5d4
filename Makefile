# Longyan-LDPC build and test entry points

include tools/flow.mk

BUILDS := large small
BUILD_DIR := build
JOBS ?= $(shell nproc)
SEED ?= 1

.PHONY: all setup lint test elab test-unit test-top test-model clean

all: lint elab test

setup:
	$(PYTHON) -m pip install --quiet -r dv/requirements.txt

lint:
	@for b in $(BUILDS); do \
	  echo "lint $$b"; \
	  $(VERILATOR_LINT) $$(cat rtl/ly_$$b.f | grep -v '^+define' | tr '\n' ' ') $$(grep '^+define' rtl/ly_$$b.f) -f rtl/lint_waivers.vlt || exit 1; \
	  $(SLANG_LINT) -f rtl/ly_$$b.f || exit 1; \
	done

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  $(ELAB_CMD) -f rtl/ly_$$b.f > $(BUILD_DIR)/elab/$$b.log 2>&1 || { cat $(BUILD_DIR)/elab/$$b.log; exit 1; }; \
	done

test:
	$(PYTHON) dv/run_tests.py --sim '$(SIM_CMD)' --jobs $(JOBS) --seed $(SEED) --out $(BUILD_DIR)/test

test-%:
	$(PYTHON) dv/run_tests.py --sim '$(SIM_CMD)' --jobs $(JOBS) --seed $(SEED) --out $(BUILD_DIR)/test --only $*

clean:
	rm -rf $(BUILD_DIR)
