# Miskolc-SF build and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator

# Most unit runs take under a second, so their C++ is compiled without
# optimisation. The units listed in UNIT_O1 run for seconds and get -O1.
UNIT_OPT ?= -O0
UNIT_O1 ?= credit_sched slot_alloc64
unit_opt = $(if $(filter $(1),$(UNIT_O1)),-O1,$(UNIT_OPT))
VFLAGS_COMMON := --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
                 --build-jobs $(JOBS) --output-groups 0

# Share compiled objects between unit, harness and mutant builds
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE ?= 20G
endif

UNIT_TESTS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))

ELAB_TOPS ?= msf_fabric_cell_16
export ELAB_TOPS

# Mutant rows of the units whose own tests pass, longest builds first
MUTANT_ROWS := $(shell bash dv/mutants/run.sh $(BUILD)/mutants list ci 2>/dev/null | tr '\t' ':')
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))

.PHONY: all ci lint lint-64 elab-64 test elab model mutants mutants-all mutant-proofs synth-block synth-blocks unit-tests \
        $(addprefix unit-,$(UNIT_TESTS)) $(addprefix mutant-,$(MUTANT_IDS)) clean

all: lint test elab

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
# Start the longest builds first so that no core idles at the end
UNIT_ORDER := ingress_sched om clos_core credit_sched voq_mgr regs
UNIT_LIST := $(filter $(UNIT_TESTS),$(UNIT_ORDER)) $(filter-out $(UNIT_ORDER),$(UNIT_TESTS))

unit-tests: $(addprefix unit-,$(UNIT_LIST))

$(addprefix unit-,$(UNIT_TESTS)): unit-%:
	@echo "unit $*: building"
	@mkdir -p $(BUILD)/unit_$*
	@start=$$(date +%s); \
	$(VERILATOR) --binary $(VFLAGS_COMMON) -Mdir $(BUILD)/unit_$* -o sim \
	  -MAKEFLAGS "OPT_FAST=$(call unit_opt,$*) OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
	  -f dv/unit/$*/tb.f --top-module tb_$* > $(BUILD)/unit_$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit_$*/build.log; exit 1; }; \
	echo "unit $*: built in $$(( $$(date +%s) - start )) s"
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
# Each mutant waits for its unmutated unit test, which must pass first and
# leaves the unchanged objects in the compiler cache.
MUTANT_OUT := $(abspath $(BUILD))/mutants

$(foreach row,$(MUTANT_ROWS),$(eval mutant-$(firstword $(subst :, ,$(row))): $(lastword $(subst :, ,$(row)))))

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@bash dv/mutants/run.sh $(MUTANT_OUT) one $*

mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@bash dv/mutants/run.sh $(MUTANT_OUT) check ci

mutants-all:
	@bash dv/mutants/run.sh $(MUTANT_OUT) all

# Equivalence proofs of the waived mutants (outside CI)
mutant-proofs:
	@bash dv/mutants/run.sh $(MUTANT_OUT) proofs

# Everything CI runs. The harness build and elaboration start first because
# they are the longest single jobs, and the mutants of a unit start as soon as
# its test passes, ahead of the short harness runs that fill the end.
ci: $(HARNESS_BIN) elab lint unit-tests mutants test

-include dv/perf/perf.mk

# Block synthesis and timing on ASAP7 (outside CI) ----------------------------
SYNTH_BLOCKS ?= msf_alloc_port msf_alloc_slice msf_slot_alloc msf_om_alloc msf_om_ctrl \
                msf_isched_elig msf_isched_req msf_isched_ctr msf_isched_launch msf_isched_table \
                msf_voq_mgr msf_ingress_rx msf_credit_out msf_egress

synth-block:
	@test -n "$(BLOCK)" || { echo "synth-block: set BLOCK to a module name"; exit 1; }
	@bash syn/synth.sh $(BLOCK) $(BUILD)/synth/$(BLOCK)

synth-blocks:
	@fail=0; for block in $(SYNTH_BLOCKS); do \
	  bash syn/synth.sh $$block $(BUILD)/synth/$$block || fail=1; \
	done; exit $$fail

# Protocol models (outside CI) -------------------------------------------------
model:
	@bash dv/murphi/run.sh $(BUILD)/murphi

clean:
	rm -rf $(BUILD)
