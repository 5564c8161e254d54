# Miskolc-SF build and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
VFLAGS_COMMON := --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
                 -CFLAGS "-O2" --build-jobs $(JOBS)

UNIT_TESTS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))

ELAB_TOPS ?= msf_fabric_cell_16
export ELAB_TOPS

.PHONY: all ci lint lint-64 elab-64 test elab model mutants mutants-all unit-tests $(addprefix unit-,$(UNIT_TESTS)) clean

all: lint test elab

# Everything CI runs
ci: lint test elab mutants

# Lint -----------------------------------------------------------------------
# The 64-port build needs about 9 GB and over ten minutes in each tool, so CI
# checks the 16-port build and lint-64 / elab-64 run the full size on demand.
LINT_TOPS ?= msf_fabric_cell_16

lint-64:
	@$(MAKE) --no-print-directory lint LINT_TOPS=msf_fabric_cell_64

elab-64:
	@mkdir -p $(BUILD)/elab
	@ELAB_TOPS=msf_fabric_cell_64 bash syn/elab.sh $(BUILD)/elab

lint:
	@set -e; for top in $(LINT_TOPS); do \
	  echo "lint: verilator -Wall $$top"; \
	  $(VERILATOR) --lint-only -Wall -Werror-IMPLICIT dv/lint/waivers.vlt \
	    -f rtl/fabric_cell.f rtl/top/$$top.sv --top-module $$top; \
	  echo "lint: slang $$top"; \
	  slang -q --top $$top -f rtl/fabric_cell.f rtl/top/$$top.sv; \
	done
	@echo "lint: passed"

# Unit tests -----------------------------------------------------------------
unit-tests: $(addprefix unit-,$(UNIT_TESTS))

$(addprefix unit-,$(UNIT_TESTS)): unit-%:
	@echo "unit $*: building"
	@mkdir -p $(BUILD)/unit_$*
	@$(VERILATOR) --binary $(VFLAGS_COMMON) -Mdir $(BUILD)/unit_$* -o sim \
	  -f dv/unit/$*/tb.f --top-module tb_$* > $(BUILD)/unit_$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit_$*/build.log; exit 1; }
	@echo "unit $*: running"
	@cd $(BUILD)/unit_$* && ./sim +verilator+seed+1 +verilator+rand+reset+2 2>&1 | tee run.log | tail -20; \
	  test $${PIPESTATUS[0]} -eq 0 && grep -q "^PASS" run.log

-include dv/harness/harness.mk

test: unit-tests $(HARNESS_TESTS)
	@echo "test: passed"

# Elaboration ----------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@bash syn/elab.sh $(BUILD)/elab

# Mutants of the units whose own tests pass -----------------------------------
mutants:
	@bash dv/mutants/run.sh $(abspath $(BUILD))/mutants ci

mutants-all:
	@bash dv/mutants/run.sh $(abspath $(BUILD))/mutants all

-include dv/perf/perf.mk

# Protocol models (outside CI) -------------------------------------------------
model:
	@bash dv/murphi/run.sh $(BUILD)/murphi

clean:
	rm -rf $(BUILD)
