# Top-level Verilator harness

HARNESS_DIR := $(BUILD)/verif
HARNESS_PORTS ?= 16
MEASURE_PORTS ?= 64
HARNESS_OBJ := $(HARNESS_DIR)/obj$(HARNESS_PORTS)$(COV_SUFFIX)
HARNESS_BIN := $(HARNESS_OBJ)/msf_harness
HARNESS_TOP := msf_fabric_cell_$(HARNESS_PORTS)
HARNESS_TOP_FILE := rtl/top/$(HARNESS_TOP).sv
HARNESS_LOG_SUFFIX := $(if $(filter 16,$(HARNESS_PORTS)),,-$(HARNESS_PORTS))
HARNESS_JOBS ?= 2
HARNESS_VLT := $(if $(filter 64,$(HARNESS_PORTS)),dv/harness/harness64.vlt)

# The 64-port build compiles each repeated unit once, as a library that every
# instance shares, and the fabric around them separately. Verilator's own
# hierarchical mode cannot take these units (doc/verification.rst).
UNIT_LIBS_64 := msf_ingress_rx msf_voq_mgr msf_ingress_sched msf_egress msf_vomq_bank msf_om msf_credit_sched
HARNESS_LIB_UNITS ?= $(if $(filter 64,$(HARNESS_PORTS)),$(if $(COV_ON),,$(UNIT_LIBS_64)))
HARNESS_LIB_DIR := $(HARNESS_OBJ)_units
HARNESS_LIB_SV := $(foreach unit,$(HARNESS_LIB_UNITS),$(HARNESS_LIB_DIR)/$(unit).sv)
HARNESS_LIB_AR := $(foreach unit,$(HARNESS_LIB_UNITS),$(HARNESS_LIB_DIR)/$(unit)/lib$(unit).a)
HARNESS_RTL := $(shell awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' rtl/fabric_cell.f)
HARNESS_SOURCES := $(if $(HARNESS_LIB_UNITS),$(HARNESS_LIB_SV) \
                   $(filter-out $(foreach unit,$(HARNESS_LIB_UNITS),%/$(unit).sv),$(HARNESS_RTL)),-f rtl/fabric_cell.f)
HARNESS_SEED ?= 1
HARNESS_ARGS ?=
HARNESS_ENABLE_DELAY ?= 2000
HARNESS_PATTERNS := uniform burst10 burst30 unbalanced hotspot om_flows permutation transpose
THROUGHPUT_SLOTS ?= 20000

HARNESS_CPP := $(wildcard dv/harness/*.cpp) dv/model/msf_ref_model.cpp $(if $(COV_ON),$(wildcard dv/coverage/*.cpp))
HARNESS_COV_SV := $(if $(COV_ON),$(wildcard dv/coverage/*.sv))
HARNESS_DEPS := $(HARNESS_CPP) $(HARNESS_COV_SV) $(COV_VLT) $(wildcard dv/harness/*.h dv/harness/*.vlt dv/model/*.h) \
                $(wildcard rtl/*.f rtl/*/*.sv)
HARNESS_MODEL_VFLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -O2
# Compile each generated file alone instead of in HARNESS_JOBS large groups,
# so that under make -jN the compile spreads over every free job slot
HARNESS_VFLAGS := --cc --exe $(HARNESS_MODEL_VFLAGS) $(COV_VFLAGS) $(if $(HARNESS_LIB_UNITS),-Werror-USERFATAL) \
                  --build-jobs $(HARNESS_JOBS) --output-groups 0 --prefix Vfabric \
                  -CFLAGS "-std=c++20 -DTB_PORTS=$(HARNESS_PORTS) -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness"
HARNESS_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Under make -jN the model compiles on the job server's free slots
HARNESS_SUBMAKE_JOBS := $(if $(filter -j%,$(MAKEFLAGS)),,-j $(HARNESS_JOBS))

# Egress backpressure runs of make test, listed below with the rest of the sweep
EGRESS_CI_RUNS := egress-r097-l090 egress-r097-l095 egress-r090-l095 egress-isolation egress-hold

# Several starved inputs at one output, four, three, eight and fourteen of them
STARVED_PORTS_TESTS := harness-starved-ports4 harness-starved-ports4-share0 harness-starved-ports3 \
                       harness-starved-ports3-share0 harness-starved-ports8 harness-starved-ports8-share0 \
                       harness-starved-ports14 harness-starved-ports14-share0

# Two and four inputs that overload one output before their class-0 streams start
STARVED_OVERLOAD_TESTS := harness-starved-overload2 harness-starved-overload2-share0 \
                          harness-starved-overload4 harness-starved-overload4-share0

HARNESS_TESTS := harness-model harness-regs harness-all-pairs harness-enable-after-reset harness-rx-errors \
                 harness-backpressure harness-reset harness-credit-cap32 harness-cap-change \
                 harness-idle-class harness-egress-stall harness-starvation harness-random \
                 harness-vomq-race harness-slot-wrap harness-resync-race harness-return-wrap \
                 harness-output-disable harness-lone-flow harness-hold-return harness-hold-return-wrap \
                 harness-hold-return-held harness-quiet-resume harness-vomq-full harness-full-drop harness-long \
                 $(addprefix harness-,$(EGRESS_CI_RUNS)) \
                 harness-starved-port harness-starved-port-share0 $(STARVED_PORTS_TESTS) $(STARVED_OVERLOAD_TESTS) \
                 harness-hotspot-1class

# Tests that fail on an item of the known-issues list; they run, and their failure is reported
# but does not fail the target
HARNESS_KNOWN := harness-hold-return harness-hold-return-held

.PHONY: harness-build harness-model harness-long harness-all-pairs-64 throughput latency isolation \
        measure-throughput measure-latency measure-isolation

# Build the fabric model once for every test
harness-build: $(HARNESS_BIN)

# Build each shared unit library, then verilate the fabric and compile it
$(HARNESS_LIB_SV): $(HARNESS_LIB_DIR)/%.sv: $(wildcard rtl/*.f rtl/*/*.sv) dv/harness/unit_lib.sh
	@mkdir -p $(HARNESS_LIB_DIR)
	@start=$$(date +%s); \
	bash dv/harness/unit_lib.sh $* $(HARNESS_LIB_DIR)/$* $(HARNESS_JOBS) "$(HARNESS_OPT)" $(HARNESS_MODEL_VFLAGS) && \
	echo "unit library $*: built in $$(( $$(date +%s) - start )) s"

# Verilate first and compile after, so that Verilator's memory is free before
# the compiler starts
$(HARNESS_BIN): $(HARNESS_DEPS) $(HARNESS_LIB_SV)
	@echo "harness: building $(HARNESS_TOP) ($(HARNESS_PORTS) ports), log in $(HARNESS_OBJ).log"
	@mkdir -p $(HARNESS_DIR)
	@start=$$(date +%s); \
	$(VERILATOR) $(HARNESS_VFLAGS) -Mdir $(HARNESS_OBJ) -o msf_harness $(HARNESS_VLT) \
	  $(HARNESS_SOURCES) $(HARNESS_TOP_FILE) $(HARNESS_COV_SV) --top-module $(HARNESS_TOP) \
	  $(addprefix $(CURDIR)/,$(HARNESS_CPP) $(HARNESS_LIB_AR)) \
	  > $(HARNESS_OBJ).log 2>&1 || { tail -40 $(HARNESS_OBJ).log; exit 1; }; \
	echo "harness: verilated in $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory -C $(HARNESS_OBJ) -f Vfabric.mk $(HARNESS_SUBMAKE_JOBS) $(HARNESS_OPT) msf_harness \
	  >> $(HARNESS_OBJ).log 2>&1 || { tail -40 $(HARNESS_OBJ).log; exit 1; }; \
	echo "harness: built in $$(( $$(date +%s) - start )) s"

# Run one test: name, plusargs, log name (64-port logs end in -64)
harness_run = cd $(HARNESS_DIR) && set -o pipefail && \
  ./$(notdir $(HARNESS_OBJ))/msf_harness +test=$(1) +seed=$(HARNESS_SEED) +verilator+seed+$(HARNESS_SEED) \
  +verilator+rand+reset+2 +enable_delay=$(HARNESS_ENABLE_DELAY) $(2) $(HARNESS_ARGS) 2>&1 | tee $(3)$(HARNESS_LOG_SUFFIX).log

harness-model:
	@echo "harness model: building the reference model self-test"
	@mkdir -p $(HARNESS_DIR)
	@status=0; \
	g++ -O2 -std=c++17 -Wall -Idv/model dv/model/model_test.cpp dv/model/msf_ref_model.cpp -o $(HARNESS_DIR)/model_test \
	  || status=1; \
	if [ $$status -eq 0 ]; then \
	  $(HARNESS_DIR)/model_test | tee $(HARNESS_DIR)/model_test.log | grep -E "^(FAIL|PASS)"; \
	  test $${PIPESTATUS[0]} -eq 0 || status=1; \
	fi; \
	$(call record,harness,model,$(verdict)); exit $$status

# Tests whose runs add to the coverage database
HARNESS_COV_TESTS = $(filter-out model long,$(patsubst harness-%,%,$(HARNESS_TESTS))) $(HARNESS_LONG_RUNS)

# Record pass, fail or, for a failing test listed in HARNESS_KNOWN, known-fail
harness-%: $(HARNESS_BIN)
	@echo "harness $*: running"
	@$(if $(COV_ON),mkdir -p $(COV_DIR)/dat && rm -f $(COV_DIR)/dat/harness_$*.dat;) \
	if ( $(call harness_run,$(subst -,_,$*),$(call cov_file,harness_$*),$*) ); then \
	  $(if $(filter harness-$*,$(HARNESS_KNOWN)),echo "harness $*: passes but is listed in HARNESS_KNOWN";) \
	  $(call record,harness,$*,pass); \
	else \
	  $(if $(filter harness-$*,$(HARNESS_KNOWN)), \
	    echo "harness $*: KNOWN ISSUE (failure not counted)"; $(call record,harness,$*,known-fail), \
	    $(call record,harness,$*,fail); false); \
	fi

# Every (source, output, class) on the 64-port fabric
harness-all-pairs-64:
	@$(MAKE) --no-print-directory harness-all-pairs HARNESS_PORTS=64

# Long runs, named as their logs and coverage files. Each run is a target of
# its own, so that make -j runs them side by side, and every run goes ahead
# after a failure. harness-long records one result for all of them.
HARNESS_LONG_RUNS := long_random long_random_11 long_random_12 long_random_13 long_backpressure long_reset
HARNESS_LONG_TARGETS := $(addprefix harness-run-,$(HARNESS_LONG_RUNS))
long_test_long_random_11 := random
long_seed_long_random_11 := 11
long_test_long_random_12 := random
long_seed_long_random_12 := 12
long_test_long_random_13 := random
long_seed_long_random_13 := 13
long_test_long_backpressure := backpressure
long_args_long_backpressure := +slots=12000
long_test_long_random := random
long_args_long_random := +slots=20000 +load=0.9 +ready=0.97
long_test_long_reset := reset
long_seed = $(or $(long_seed_$(1)),$(HARNESS_SEED))

.PHONY: $(HARNESS_LONG_TARGETS)

# Write the exit status of one run for harness-long to read
$(HARNESS_LONG_TARGETS): harness-run-%: $(HARNESS_BIN)
	@echo "harness long: $(long_test_$*), seed $(call long_seed,$*) $(long_args_$*)"
	@rm -f $(HARNESS_DIR)/$*$(HARNESS_LOG_SUFFIX).status
	@$(if $(COV_ON),mkdir -p $(COV_DIR)/dat;) status=0; run_start=$$(date +%s); \
	( cd $(HARNESS_DIR) && set -o pipefail && \
	  ./$(notdir $(HARNESS_OBJ))/msf_harness +test=$(long_test_$*) +seed=$(call long_seed,$*) \
	  +verilator+seed+$(call long_seed,$*) +verilator+rand+reset+2 +enable_delay=$(HARNESS_ENABLE_DELAY) \
	  $(long_args_$*) $(call cov_file,harness_$*) $(HARNESS_ARGS) 2>&1 \
	  | tee $*$(HARNESS_LOG_SUFFIX).log | grep -E "^(PASS|FAIL)" ) || status=1; \
	echo "harness long: $* ran in $$(( $$(date +%s) - run_start )) s"; \
	echo $$status > $(HARNESS_DIR)/$*$(HARNESS_LOG_SUFFIX).status

harness-long: $(HARNESS_LONG_TARGETS)
	@status=0; for run in $(HARNESS_LONG_RUNS); do \
	  if [ "$$(cat $(HARNESS_DIR)/$$run$(HARNESS_LOG_SUFFIX).status 2>/dev/null)" != 0 ]; then \
	    echo "harness long: $$run failed"; status=1; \
	  fi; \
	done; \
	$(call record,harness,long$(HARNESS_LOG_SUFFIX),$(verdict)); \
	echo "harness long: $(verdict)"; exit $$status

# Egress backpressure runs -----------------------------------------------------
# Each run records harness/<name>, with -<ports> after it at other than 16
# ports. The names give the ready fraction and the load in hundredths.
EGRESS_READY := 090:0.90 097:0.97 099:0.99 100:1.0
EGRESS_LOAD := 080:0.8 090:0.9 095:0.95
EGRESS_JOBS ?= 2
egress_key = $(firstword $(subst :, ,$(1)))
egress_value = $(lastword $(subst :, ,$(1)))

define egress_rate_run
EGRESS_RATE_RUNS += egress-r$(call egress_key,$(1))-l$(call egress_key,$(2))
egress_test_egress-r$(call egress_key,$(1))-l$(call egress_key,$(2)) := egress_rate
egress_args_egress-r$(call egress_key,$(1))-l$(call egress_key,$(2)) := +ready=$(call egress_value,$(1)) +load=$(call egress_value,$(2))
endef
EGRESS_RATE_RUNS :=
$(foreach ready,$(EGRESS_READY),$(foreach load,$(EGRESS_LOAD),$(eval $(call egress_rate_run,$(ready),$(load)))))
egress_test_egress-isolation := egress_isolation
egress_test_egress-hold := egress_hold

# The hold run's traffic with the port never held, measured over the same
# slots, at full and at 0.98 load to the held output, and with the backlog
# of the hold built by a load of 2.0 over the hold's slots instead
EGRESS_BASE_RUNS := egress-hold-base egress-hold-base-l098 egress-hold-surge
egress_test_egress-hold-base := egress_hold
egress_args_egress-hold-base := +hold=0 +after=4000 +settle=1400
egress_test_egress-hold-base-l098 := egress_hold
egress_args_egress-hold-base-l098 := +hold=0 +after=4000 +settle=1400 +hot=0.98
egress_test_egress-hold-surge := egress_hold
egress_args_egress-hold-surge := +stall=0 +surge=2.0

# The sweep starts the longest runs and those of the overload figures first,
# and ends with the run at load 0.9 and ready 0.9, for which the
# specification gives no figure
EGRESS_FIRST := egress-isolation egress-r090-l095 egress-hold egress-r097-l095 egress-r097-l090
EGRESS_RUNS := $(EGRESS_FIRST) $(filter-out $(EGRESS_FIRST) egress-r090-l090,$(EGRESS_RATE_RUNS)) egress-r090-l090
EGRESS_TARGETS := $(addprefix harness-,$(EGRESS_RUNS) $(EGRESS_BASE_RUNS))

.PHONY: harness-egress-sweep $(EGRESS_TARGETS)

$(EGRESS_TARGETS): harness-%: $(HARNESS_BIN)
	@echo "harness $*$(HARNESS_LOG_SUFFIX): running $(egress_test_$*) $(egress_args_$*)"
	@rm -f $(RESULTS)/harness/$*$(HARNESS_LOG_SUFFIX)
	@$(if $(COV_ON),mkdir -p $(COV_DIR)/dat && rm -f $(COV_DIR)/dat/harness_$*.dat;) \
	if ( $(call harness_run,$(egress_test_$*),$(egress_args_$*) $(call cov_file,harness_$*),$*) ); then \
	  $(if $(filter harness-$*,$(HARNESS_KNOWN)),echo "harness $*: passes but is listed in HARNESS_KNOWN";) \
	  $(call record,harness,$*$(HARNESS_LOG_SUFFIX),pass); \
	else \
	  $(if $(filter harness-$*,$(HARNESS_KNOWN)), \
	    echo "harness $*: KNOWN ISSUE (failure not counted)"; $(call record,harness,$*$(HARNESS_LOG_SUFFIX),known-fail), \
	    $(call record,harness,$*$(HARNESS_LOG_SUFFIX),fail); false); \
	fi

# Run every egress backpressure case, EGRESS_JOBS at a time, and print a table.
# The verdicts come from the result files, so a run that leaves none fails.
harness-egress-sweep: $(HARNESS_BIN)
	@echo "harness egress sweep: $(words $(EGRESS_RUNS)) runs at $(HARNESS_PORTS) ports, $(EGRESS_JOBS) at a time"
	@status=0; summary=$(HARNESS_DIR)/egress-sweep$(HARNESS_LOG_SUFFIX).txt; \
	echo $(EGRESS_RUNS) | tr ' ' '\n' | \
	  xargs -P $(EGRESS_JOBS) -I{} $(MAKE) --no-print-directory -o $(HARNESS_BIN) harness-{} 2>&1 | \
	  grep --line-buffered -E "^(harness |RESULT|FAIL|PASS)"; \
	: > $$summary; \
	for run in $(EGRESS_RUNS); do \
	  verdict=$$(head -1 $(RESULTS)/harness/$$run$(HARNESS_LOG_SUFFIX) 2>/dev/null || echo fail); \
	  [ "$$verdict" = pass ] || status=1; \
	  result=$$(grep -h "^RESULT" $(HARNESS_DIR)/$$run$(HARNESS_LOG_SUFFIX).log 2>/dev/null | sed 's/^RESULT //'); \
	  first=$$(grep -h -m1 -E "ERROR|^FAIL" $(HARNESS_DIR)/$$run$(HARNESS_LOG_SUFFIX).log 2>/dev/null | cut -c1-160); \
	  printf '%s %s: %s\n' "$$run" "$$verdict" "$${result:-no result line}" >> $$summary; \
	  [ -z "$$first" ] || printf '    first error: %s\n' "$$first" >> $$summary; \
	done; \
	echo "harness egress sweep summary ($$summary):"; cat $$summary; \
	$(call record,harness,egress-sweep$(HARNESS_LOG_SUFFIX),$(verdict)); exit $$status

# Measure the requirement figures on the 64-port fabric
throughput latency isolation:
	@$(MAKE) --no-print-directory measure-$@ HARNESS_PORTS=$(MEASURE_PORTS)

# Run the patterns side by side, THROUGHPUT_JOBS at a time
THROUGHPUT_JOBS ?= 1

# Warm-up of each pattern, long enough that the reference model's backlog is
# stationary over the window by the specification's criterion. THROUGHPUT_WARM
# sets one warm-up for every pattern instead.
THROUGHPUT_WARM ?=
THROUGHPUT_BURST_WARM := 60000
throughput_warm = $(or $(THROUGHPUT_WARM),$(if $(filter burst10 burst30,$(call throughput_pattern,$(1))),$(THROUGHPUT_BURST_WARM),2000))
THROUGHPUT_TAG := $(if $(THROUGHPUT_WARM),_warm$(THROUGHPUT_WARM))

# Every pattern runs with classes drawn from 0 to 3 and again with every cell
# in class 0 (run name <pattern>_1class). THROUGHPUT_RUNS picks a subset.
THROUGHPUT_RUNS ?= $(HARNESS_PATTERNS) $(addsuffix _1class,$(HARNESS_PATTERNS))
throughput_pattern = $(patsubst %_1class,%,$(1))
throughput_classes = $(if $(filter %_1class,$(1)),+classes=1)

# Record each run as throughput/<run>, with -<ports> after it at other than 16 ports
throughput-%: $(HARNESS_BIN)
	@echo "throughput: $*, $(call throughput_warm,$*) warm-up slots"
	@status=0; \
	( $(call harness_run,throughput,+pattern=$(call throughput_pattern,$*) $(call throughput_classes,$*) \
	  +warm=$(call throughput_warm,$*) +slots=$(THROUGHPUT_SLOTS),throughput_$*$(THROUGHPUT_TAG)) > /dev/null ) || status=1; \
	$(call record,throughput,$*$(THROUGHPUT_TAG)$(HARNESS_LOG_SUFFIX),$(verdict)); \
	echo "throughput: $*$(THROUGHPUT_TAG)$(HARNESS_LOG_SUFFIX) $(verdict)"; exit $$status

# Run bursts of 10 for THROUGHPUT_LONG_SLOTS after the warm-up, with the
# backlog of the fabric and of the model in the log every 2,000 slots
THROUGHPUT_LONG_SLOTS ?= 200000

.PHONY: throughput-long measure-throughput-long
throughput-long:
	@$(MAKE) --no-print-directory measure-throughput-long HARNESS_PORTS=$(MEASURE_PORTS)

measure-throughput-long: $(HARNESS_BIN)
	@echo "throughput long: burst10, $(call throughput_warm,burst10) warm-up slots, $(THROUGHPUT_LONG_SLOTS) measured"
	@$(call harness_run,throughput,+pattern=burst10 +warm=$(call throughput_warm,burst10) +slots=$(THROUGHPUT_LONG_SLOTS),throughput_long_burst10) \
	  | grep --line-buffered -E "backlog|criterion|ERROR|^RESULT|^FAIL|^PASS"

measure-throughput: $(HARNESS_BIN)
	@rm -f $(HARNESS_DIR)/throughput$(THROUGHPUT_TAG)$(HARNESS_LOG_SUFFIX).txt; status=0; \
	echo $(THROUGHPUT_RUNS) | tr ' ' '\n' | \
	  xargs -P $(THROUGHPUT_JOBS) -I{} $(MAKE) --no-print-directory -o $(HARNESS_BIN) throughput-{} || status=1; \
	for run in $(THROUGHPUT_RUNS); do \
	  grep -h "^RESULT" $(HARNESS_DIR)/throughput_$$run$(THROUGHPUT_TAG)$(HARNESS_LOG_SUFFIX).log >> $(HARNESS_DIR)/throughput$(THROUGHPUT_TAG)$(HARNESS_LOG_SUFFIX).txt || \
	    echo "RESULT throughput $$run: no result (run failed)" >> $(HARNESS_DIR)/throughput$(THROUGHPUT_TAG)$(HARNESS_LOG_SUFFIX).txt; \
	done; \
	echo "throughput summary:"; cat $(HARNESS_DIR)/throughput$(THROUGHPUT_TAG)$(HARNESS_LOG_SUFFIX).txt; exit $$status

measure-latency: $(HARNESS_BIN)
	@echo "latency: running"
	@$(call harness_run,latency,,latency)

measure-isolation: $(HARNESS_BIN)
	@echo "isolation: running"
	@$(call harness_run,isolation,,isolation)

# Run a list of tests over a list of seeds, outside make test. Every run
# writes its own log and result file, and a failure does not stop the others.
# Seeds are the outer loop, so that a sweep stopped early has run every test
# on its first seeds.
SEEDS ?= 101 102 103 104
SWEEP_TESTS ?= random reset backpressure vomq-race resync-race slot-wrap egress-stall output-disable
SWEEP_JOBS ?= 2
SWEEP_LIMIT ?= 3600
SWEEP_NAME ?= sweep
SWEEP_DIR := $(HARNESS_DIR)/$(SWEEP_NAME)$(HARNESS_LOG_SUFFIX)
SWEEP_RESULTS := $(RESULTS)/$(SWEEP_NAME)$(HARNESS_LOG_SUFFIX)

.PHONY: harness-sweep

harness-sweep: $(HARNESS_BIN)
	@mkdir -p $(SWEEP_DIR) $(SWEEP_RESULTS)
	@echo "harness sweep: $(words $(SWEEP_TESTS)) tests on $(words $(SEEDS)) seeds, $(SWEEP_JOBS) at a time"
	@status=0; \
	for seed in $(SEEDS); do for test in $(SWEEP_TESTS); do echo "$$test $$seed"; done; done | \
	  xargs -P $(SWEEP_JOBS) -I{} bash dv/harness/sweep_run.sh {} $(abspath $(HARNESS_BIN)) $(abspath $(SWEEP_DIR)) \
	    $(SWEEP_RESULTS) $(SWEEP_LIMIT) +enable_delay=$(HARNESS_ENABLE_DELAY) $(HARNESS_ARGS) || status=1; \
	printf 'test\tseed\tresult\tslots\tseconds\tfirst error\n' > $(SWEEP_DIR)/summary.tsv; \
	for test in $(SWEEP_TESTS); do for seed in $(SEEDS); do \
	  tail -n +2 $(SWEEP_RESULTS)/$$test-$$seed 2>/dev/null || printf '%s\t%s\tfail\t\t\tno result file\n' $$test $$seed; \
	done; done >> $(SWEEP_DIR)/summary.tsv; \
	echo "harness sweep: $$(grep -c "	pass	" $(SWEEP_DIR)/summary.tsv) of $$(( $(words $(SWEEP_TESTS)) * $(words $(SEEDS)) )) runs passed, table in $(SWEEP_DIR)/summary.tsv"; \
	grep -v "	pass	" $(SWEEP_DIR)/summary.tsv | tail -n +2; \
	exit $$status
