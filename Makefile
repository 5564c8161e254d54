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
VFLAGS_MODEL := --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique --output-groups 0
VFLAGS_COMMON := $(VFLAGS_MODEL) --build-jobs $(JOBS)

# Compile generated C++ through the calling make's job server when there is
# one, so that make -jN bounds every compiler process, and with JOBS jobs alone
SUBMAKE_JOBS := $(if $(filter -j%,$(MAKEFLAGS)),,-j $(JOBS))

# Share compiled objects between unit, harness and mutant builds
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE ?= 20G
endif

# Coverage builds
# make ci and make coverage build every model with line, branch and user
# coverage and run the tests on those builds, so that CI builds each model once.
COVERAGE ?= $(if $(filter ci coverage,$(MAKECMDGOALS)),1,0)
export COVERAGE
COV_ON := $(filter 1,$(COVERAGE))
COV_SUFFIX := $(if $(COV_ON),_cov)
COV_DIR := $(abspath $(BUILD))/coverage
COV_VLT := $(if $(COV_ON),$(COV_DIR)/exclusions.vlt)
COV_VFLAGS := $(if $(COV_ON),--coverage-line --coverage-user $(COV_VLT))
cov_file = $(if $(COV_ON),+verilator+coverage+file+$(COV_DIR)/dat/$(1).dat)

# Check results, one file per check whose first line is pass, fail or known-fail
RESULTS := $(abspath $(BUILD))/results
record = mkdir -p $(RESULTS)/$(1) && echo $(3) > $(RESULTS)/$(1)/$(2)
verdict = $$( [ $$status -eq 0 ] && echo pass || echo fail )

UNIT_TESTS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
UNIT_WHOLE := $(filter-out credit_sched,$(UNIT_TESTS))

ELAB_TOPS ?= msf_fabric_cell_16
export ELAB_TOPS

# Mutant rows of the units whose own tests pass, longest builds first
MUTANT_ROWS := $(shell bash dv/mutants/run.sh $(BUILD)/mutants list ci 2>/dev/null | tr '\t' ':')
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))

.PHONY: all ci ci-checks lint lint-64 elab-64 test elab coverage model mutants mutants-all mutant-proofs \
        synth-block synth-blocks unit-tests $(addprefix unit-,$(UNIT_TESTS)) $(addprefix mutant-,$(MUTANT_IDS)) clean

all: lint test elab

# Lint -----------------------------------------------------------------------
# CI checks the 16-port build. lint-64 and elab-64 check the 64-port build
# unit by unit and then its top level, because Verilator and Yosys both
# flatten a whole design and the 64-port one does not fit in memory.
LINT_TOPS ?= msf_fabric_cell_16

lint-64:
	@status=0; LINT64_UNITS="$(UNIT_LIBS_64)" bash dv/lint/lint64.sh $(BUILD)/lint64 || status=1; \
	$(call record,lint,msf_fabric_cell_64,$(verdict)); exit $$status

elab-64:
	@mkdir -p $(BUILD)/elab
	@status=0; ELAB_TOPS=msf_fabric_cell_64 bash syn/elab.sh $(BUILD)/elab || status=1; \
	$(call record,elab,msf_fabric_cell_64,$(verdict)); exit $$status

lint:
	@fail=0; for top in $(LINT_TOPS); do \
	  status=0; \
	  echo "lint: verilator -Wall $$top"; \
	  $(VERILATOR) --lint-only -Wall -Werror-IMPLICIT dv/lint/waivers.vlt \
	    -f rtl/fabric_cell.f rtl/top/$$top.sv --top-module $$top || status=1; \
	  echo "lint: slang $$top"; \
	  slang -q --top $$top -f rtl/fabric_cell.f rtl/top/$$top.sv || status=1; \
	  $(call record,lint,$$top,$(verdict)); \
	  [ $$status -eq 0 ] || fail=1; \
	done; \
	echo "lint: waiver reasons"; status=0; \
	awk '/lint_off/ && prev !~ /\/\// { print "lint: waiver without a reason at " FILENAME ":" FNR; bad = 1 } \
	  { prev = $$0 } ENDFILE { prev = "" } END { exit bad }' \
	  $$(grep -rl --include='*.sv' --include='*.vlt' lint_off rtl dv) || status=1; \
	$(call record,lint,waivers,$(verdict)); \
	[ $$status -eq 0 ] || fail=1; \
	[ $$fail -eq 0 ] && echo "lint: passed" || { echo "lint: failed"; exit 1; }

# Unit tests -----------------------------------------------------------------
# Start the longest builds first so that no core idles at the end
UNIT_ORDER := credit_sched ingress_sched om clos_core voq_mgr regs
UNIT_LIST := $(filter $(UNIT_TESTS),$(UNIT_ORDER)) $(filter-out $(UNIT_ORDER),$(UNIT_TESTS))

unit-tests: $(addprefix unit-,$(UNIT_LIST))

UNIT_DIR = $(BUILD)/unit_$(1)$(COV_SUFFIX)

# Verilate and compile the testbench of unit $(1), with the build log in its folder
unit_build = $(VERILATOR) --cc --exe --main $(VFLAGS_MODEL) $(COV_VFLAGS) -Mdir $(call UNIT_DIR,$(1)) -o sim \
  -f dv/unit/$(1)/tb.f --top-module tb_$(1) > $(call UNIT_DIR,$(1))/build.log 2>&1 && \
  echo "unit $(1): verilated in $$(( $$(date +%s) - start )) s" && \
  $(MAKE) --no-print-directory -C $(call UNIT_DIR,$(1)) -f Vtb_$(1).mk $(SUBMAKE_JOBS) \
    OPT_FAST=$(call unit_opt,$(1)) OPT_SLOW=-O0 OPT_GLOBAL=-O2 sim >> $(call UNIT_DIR,$(1))/build.log 2>&1

# Only a test that built and then ran reports running, which the mutant runs rely on
$(addprefix unit-,$(UNIT_WHOLE)): unit-%: $(COV_VLT)
	@echo "unit $*: building"
	@mkdir -p $(call UNIT_DIR,$*) $(COV_DIR)/dat
	@rm -f $(COV_DIR)/dat/unit_$*.dat
	+@status=0; start=$$(date +%s); \
	if $(call unit_build,$*); then \
	  echo "unit $*: built in $$(( $$(date +%s) - start )) s"; \
	  echo "unit $*: running"; \
	  run_start=$$(date +%s); \
	  ( cd $(call UNIT_DIR,$*) && ./sim +verilator+seed+1 +verilator+rand+reset+2 $(call cov_file,unit_$*) 2>&1 \
	    | tee run.log | tail -20; test $${PIPESTATUS[0]} -eq 0 && grep -q "^PASS" run.log ) || status=1; \
	  echo "unit $*: ran in $$(( $$(date +%s) - run_start )) s"; \
	else \
	  tail -40 $(call UNIT_DIR,$*)/build.log; status=1; \
	fi; \
	$(call record,unit,$*,$(verdict)); \
	echo "unit $*: $(verdict)"; exit $$status

# The credit scheduler testbench runs its cases in parts (+part=), side by
# side from one build, longest first. Each part records
# unit/credit_sched-PART, and unit/credit_sched passes once every part has
# passed, every case has run once and every share and held-back case has
# been reached (dv/unit/credit_sched/reached.awk). A failed part also fails
# unit/credit_sched at once, since make does not go on to the check.
CREDIT_SCHED_PARTS := starved-flow8 starved-flow0 starved-many starved-launch starved-return starved-pair starved8 starved0 held leak leak2 pacing wrap plane random class policy
# Parts that fail on an item of the known-issues list. Their failure is
# recorded as known-fail and does not fail unit/credit_sched.
CREDIT_SCHED_KNOWN :=
CREDIT_SCHED_TARGETS := $(addprefix unit-credit_sched-,$(CREDIT_SCHED_PARTS))
CREDIT_SCHED_DIR := $(call UNIT_DIR,credit_sched)

.PHONY: unit-build-credit_sched $(CREDIT_SCHED_TARGETS)

# A failed build fails the whole test, since no part can run
unit-build-credit_sched: $(COV_VLT)
	@echo "unit credit_sched: building$(if $(COV_ON),, without coverage)"
	@mkdir -p $(CREDIT_SCHED_DIR)
	+@start=$$(date +%s); \
	if $(call unit_build,credit_sched); then \
	  echo "unit credit_sched: built in $$(( $$(date +%s) - start )) s"; \
	else \
	  tail -40 $(CREDIT_SCHED_DIR)/build.log; \
	  $(call record,unit,credit_sched,fail); echo "unit credit_sched: fail"; exit 1; \
	fi

$(CREDIT_SCHED_TARGETS): unit-credit_sched-%: unit-build-credit_sched
	@echo "unit credit_sched-$*: running"
	@mkdir -p $(COV_DIR)/dat
	@rm -f $(COV_DIR)/dat/unit_credit_sched-$*.dat $(CREDIT_SCHED_DIR)/run-$*.log
	@status=0; run_start=$$(date +%s); \
	( cd $(CREDIT_SCHED_DIR) && ./sim +part=$* +verilator+seed+1 +verilator+rand+reset+2 \
	    $(call cov_file,unit_credit_sched-$*) 2>&1 | tee run-$*.log | grep -E "^(tb_credit_sched: case|PASS|FAIL)|Error|fatal"; \
	  test $${PIPESTATUS[0]} -eq 0 && grep -q "^PASS" run-$*.log ) || status=1; \
	echo "unit credit_sched-$*: ran in $$(( $$(date +%s) - run_start )) s"; \
	if [ $$status -ne 0 ] && [ -n "$(filter $*,$(CREDIT_SCHED_KNOWN))" ]; then \
	  $(call record,unit,credit_sched-$*,known-fail); \
	  echo "unit credit_sched-$*: known-fail (doc/known_issues.rst)"; exit 0; \
	fi; \
	$(call record,unit,credit_sched-$*,$(verdict)); \
	[ $$status -eq 0 ] || $(call record,unit,credit_sched,fail); \
	echo "unit credit_sched-$*: $(verdict)"; exit $$status

unit-credit_sched: $(CREDIT_SCHED_TARGETS)
	@status=0; \
	awk -v parts=$(words $(CREDIT_SCHED_PARTS)) -v known=$(words $(CREDIT_SCHED_KNOWN)) \
	  -f dv/unit/credit_sched/reached.awk \
	  $(foreach part,$(CREDIT_SCHED_PARTS),$(CREDIT_SCHED_DIR)/run-$(part).log) || status=1; \
	$(call record,unit,credit_sched,$(verdict)); \
	echo "unit credit_sched: $(verdict)"; exit $$status

-include dv/harness/harness.mk

test: unit-tests $(HARNESS_TESTS)
	@echo "test: passed"

# Coverage -------------------------------------------------------------------
# Turn coverage off on the excluded lines in every coverage build
$(COV_DIR)/exclusions.vlt: dv/coverage/exclusions.tsv dv/coverage/report.py $(wildcard rtl/*/*.sv)
	@python3 dv/coverage/report.py --vlt $@

# Runs every unit and harness test on the coverage builds, then reports
COV_RUNS = $(addprefix unit_,$(UNIT_WHOLE)) $(addprefix unit_credit_sched-,$(CREDIT_SCHED_PARTS)) \
           $(addprefix harness_,$(HARNESS_COV_TESTS))

coverage: unit-tests $(HARNESS_TESTS)
	@python3 dv/coverage/report.py --out $(COV_DIR) --results $(RESULTS)/coverage \
	  $(foreach run,$(COV_RUNS),$(COV_DIR)/dat/$(run).dat)

# Elaboration ----------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@status=0; bash syn/elab.sh $(BUILD)/elab || status=1; \
	$(call record,elab,elab,$(verdict)); exit $$status

# Mutants of the units whose own tests pass -----------------------------------
# Each mutant waits for its unmutated unit test, which must pass first and
# leaves the unchanged objects in the compiler cache.
MUTANT_OUT := $(abspath $(BUILD))/mutants

$(foreach row,$(MUTANT_ROWS),$(eval mutant-$(firstword $(subst :, ,$(row))): $(lastword $(subst :, ,$(row)))))

# A mutant builds its test without coverage. Under make ci the unmutated
# credit scheduler is built that way once, ahead of its mutants, so that
# their builds find the unchanged objects in the compiler cache.
ifneq ($(COV_ON),)
$(foreach row,$(filter %:unit-credit_sched,$(MUTANT_ROWS)),$(eval mutant-$(firstword $(subst :, ,$(row))): mutant-base-credit_sched))
endif

.PHONY: mutant-base-credit_sched
mutant-base-credit_sched:
	+@$(MAKE) --no-print-directory COVERAGE=0 unit-build-credit_sched

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	+@MUTANT_RESULTS=$(RESULTS)/mutant bash dv/mutants/run.sh $(MUTANT_OUT) one $*

mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@bash dv/mutants/run.sh $(MUTANT_OUT) check ci

mutants-all:
	@bash dv/mutants/run.sh $(MUTANT_OUT) all

# Equivalence proofs of the surviving mutants, one result each (outside CI)
mutant-proofs:
	@MUTANT_PROOF_RESULTS=$(RESULTS)/mutant-proof bash dv/mutants/run.sh $(MUTANT_OUT) proofs

# Formal proofs
-include dv/formal/formal.mk

ifeq ($(wildcard dv/formal/formal.mk),)
.PHONY: formal
formal:
	@echo "formal: dv/formal/formal.mk is missing"
	@$(call record,formal,formal,fail); exit 1
endif

# Everything CI runs. The harness build starts first because it is the
# longest single job. Elaboration, the long harness runs and the harness
# tests of HARNESS_FIRST, which run two minutes or more, start as soon as it
# is done, longest first.
# The mutants of a unit start as soon as its test passes, ahead of the short
# harness runs that fill the end.
HARNESS_FIRST := harness-egress-isolation harness-starved-ports4 harness-starved-ports4-share0 \
                 harness-starved-ports8 harness-starved-ports8-share0 harness-starved-ports14 \
                 harness-starved-ports14-share0 harness-starved-ports3 harness-starved-ports3-share0 harness-starved-port harness-starved-port-share0 \
                 $(STARVED_OVERLOAD_TESTS) \
                 harness-egress-r090-l095 harness-lone-flow harness-egress-r097-l095 harness-egress-r097-l090

ci: $(HARNESS_BIN) elab harness-long $(HARNESS_FIRST) lint unit-tests mutants test coverage formal

# Hold back the checks that need no model build until the coverage
# exclusions exist, so that the harness and unit builds take the first job
# slots. Elaboration (about 5 GB) waits for the harness build (about 4 GB
# while it verilates), so that the two peaks never meet.
ifneq ($(COV_ON),)
lint formal $(FORMAL_TARGETS) harness-model: | $(COV_VLT)
elab: | $(HARNESS_BIN)
endif

# List the checks that CI must find in build/results, one GROUP/NAME a line.
# Formal tasks come from FORMAL_TASKS in dv/formal/formal.mk.
CI_CHECKS = $(addprefix lint/,$(LINT_TOPS)) lint/waivers elab/elab $(addprefix unit/,$(UNIT_TESTS)) \
            $(addprefix unit/credit_sched-,$(CREDIT_SCHED_PARTS)) \
            $(patsubst harness-%,harness/%,$(HARNESS_TESTS)) $(addprefix mutant/,$(MUTANT_IDS)) \
            coverage/line coverage/branch coverage/points \
            $(if $(FORMAL_TASKS),$(addprefix formal/,$(FORMAL_TASKS)),formal/formal)

ci-checks:
	@printf '%s\n' $(CI_CHECKS)

# Directed harness tests on the 64-port fabric (outside CI) -------------------
# Each target runs one test on the 64-port model and records harness/<name>-64.
# Longest runs first, so that make harness-64 HARNESS_64_JOBS=3 ends early.
HARNESS_64_TESTS := hold-return-wrap lone-flow starved-overload2 starved-overload4 hold-return hold-return-held \
                    resync-race quiet-resume slot-wrap egress-stall return-wrap output-disable starvation full-drop \
                    vomq-full backpressure idle-class cap-change vomq-race reset random credit-cap32 rx-errors \
                    enable-after-reset regs
HARNESS_64_TARGETS := $(addprefix harness-,$(addsuffix -64,$(HARNESS_64_TESTS)))
HARNESS_64_JOBS ?= 1

# Tests that fail at 64 ports on a known issue; their failure is recorded as
# known-fail and does not fail make harness-64
HARNESS_64_KNOWN :=

# Keep the offered load of each output of the 16-port test
harness_64_args_vomq-race := +load=0.1
harness_64_args_output-disable := +extra=0.0125
harness_64_args_resync-race := +extra=0.025
harness_64_args_return-wrap := +other=0.006
harness_64_args_vomq-full := +cells=100

# The format is kept out of the conditional because its commas would split it
HARNESS_64_TIME_FORMAT := harness run: %e s elapsed, %U s user, %S s system, %M KB peak memory
HARNESS_64_TIME := $(if $(wildcard /usr/bin/time),/usr/bin/time -f "$(HARNESS_64_TIME_FORMAT)")

.PHONY: harness-64 $(HARNESS_64_TARGETS)

harness-64:
	@$(MAKE) --no-print-directory harness-build HARNESS_PORTS=64
	@status=0; echo $(HARNESS_64_TESTS) | tr ' ' '\n' | \
	  xargs -P $(HARNESS_64_JOBS) -I{} $(MAKE) --no-print-directory harness-{}-64 || status=1; \
	echo "harness 64-port summary:"; \
	for name in $(HARNESS_64_TESTS); do \
	  printf '  %-26s %s\n' harness-$$name-64 "$$(head -1 $(RESULTS)/harness/$$name-64 2>/dev/null || echo fail)"; \
	done; exit $$status

# Record fail when the model does not build or the run leaves no result
$(HARNESS_64_TARGETS): harness-%-64:
	@rm -f $(RESULTS)/harness/$*-64
	@status=0; $(MAKE) --no-print-directory harness-run64-$* HARNESS_PORTS=64 || status=1; \
	[ -f $(RESULTS)/harness/$*-64 ] || { $(call record,harness,$*-64,fail); }; exit $$status

harness-run64-%: $(HARNESS_BIN)
	@test "$(HARNESS_PORTS)" = 64 || { echo "harness $*-64: needs HARNESS_PORTS=64"; exit 1; }
	@echo "harness $*-64: running$(if $(harness_64_args_$*), with $(harness_64_args_$*))"
	@if ( cd $(HARNESS_DIR) && set -o pipefail && \
	      $(HARNESS_64_TIME) ./$(notdir $(HARNESS_OBJ))/msf_harness +test=$(subst -,_,$*) +seed=$(HARNESS_SEED) \
	      +verilator+seed+$(HARNESS_SEED) +verilator+rand+reset+2 +enable_delay=$(HARNESS_ENABLE_DELAY) \
	      $(harness_64_args_$*) $(HARNESS_ARGS) 2>&1 | tee $*-64.log ); then \
	  $(if $(filter harness-$*-64,$(HARNESS_64_KNOWN)),echo "harness $*-64: passes but is listed in HARNESS_64_KNOWN";) \
	  $(call record,harness,$*-64,pass); \
	else \
	  $(if $(filter harness-$*-64,$(HARNESS_64_KNOWN)), \
	    echo "harness $*-64: KNOWN ISSUE (failure not counted)"; $(call record,harness,$*-64,known-fail), \
	    $(call record,harness,$*-64,fail); false); \
	fi

-include dv/perf/perf.mk

# Synthesis and layout (outside CI)
-include syn/syn.mk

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
