# Longyan-LDPC build and test entry points

include tools/flow.mk

BUILDS := large small
BUILD_DIR := build
JOBS ?= $(shell nproc)
SEED ?= 1

.PHONY: all setup lint test elab accuracy clean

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
	$(PYTHON) dv/run_tests.py --sim '$(SIM_CMD)' --jobs $(JOBS) --seed $(SEED) --out $(BUILD_DIR)/test

test-%:
	$(PYTHON) dv/run_tests.py --sim '$(SIM_CMD)' --jobs $(JOBS) --seed $(SEED) --out $(BUILD_DIR)/test --only $*

# Fixed-point against floating-point BLER; runs for about a quarter of an hour, outside CI
accuracy:
	$(PYTHON) dv/model/accuracy.py --zc 64 --frames 400 --step 0.25

clean:
	rm -rf $(BUILD_DIR)
