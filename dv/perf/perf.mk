# Slot-level performance model

PERF_BUILD := $(BUILD)/perf
PERF_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -pthread

.PHONY: perf perf-rtl perf-warmup

perf:
	@mkdir -p $(PERF_BUILD)
	@echo "perf: building"
	@g++ $(PERF_CXXFLAGS) -Idv/model -o $(PERF_BUILD)/perf_model dv/perf/perf_model.cpp dv/model/msf_ref_model.cpp
	@$(PERF_BUILD)/perf_model $(PERF_ARGS) | tee $(PERF_BUILD)/results.txt; \
	  test $${PIPESTATUS[0]} -eq 0

# Reference model backlog on the harness traffic, for the warm-up criterion
WARMUP_ARGS ?=
WARMUP_SEEDS ?= 1

perf-warmup:
	@mkdir -p $(PERF_BUILD)
	@echo "perf-warmup: building"
	@g++ $(PERF_CXXFLAGS) -Idv/model -Idv/harness -o $(PERF_BUILD)/ref_backlog dv/perf/ref_backlog.cpp \
	  dv/model/msf_ref_model.cpp dv/harness/tb_traffic.cpp
	@( status=0; for seed in $(WARMUP_SEEDS); do \
	    $(PERF_BUILD)/ref_backlog --seed=$$seed $(WARMUP_ARGS) || status=1; \
	  done; exit $$status ) | tee $(PERF_BUILD)/warmup.txt; test $${PIPESTATUS[0]} -eq 0

# Throughput runs of the 16-port harness with the allocator and ingress probes bound in
PERF_RTL_DIR := $(PERF_BUILD)/rtl16
PERF_RTL_BIN := $(PERF_RTL_DIR)/obj/msf_harness
PERF_RTL_PATTERNS ?= hotspot burst10 burst30 permutation

$(PERF_RTL_BIN): $(HARNESS_DEPS) $(wildcard dv/perf/probe/*)
	@echo "perf-rtl: building the probed 16-port harness, log in $(PERF_RTL_DIR)/build.log"
	@mkdir -p $(PERF_RTL_DIR)
	@$(VERILATOR) $(HARNESS_VFLAGS) -Mdir $(PERF_RTL_DIR)/obj -o msf_harness \
	  -f rtl/fabric_cell.f -f dv/perf/probe/probe.f rtl/top/msf_fabric_cell_16.sv \
	  --top-module msf_fabric_cell_16 $(addprefix $(CURDIR)/,$(HARNESS_CPP)) \
	  > $(PERF_RTL_DIR)/build.log 2>&1 || { tail -40 $(PERF_RTL_DIR)/build.log; exit 1; }
	@echo "perf-rtl: verilated, compiling"
	@$(MAKE) --no-print-directory -C $(PERF_RTL_DIR)/obj -f Vfabric.mk -j $(HARNESS_JOBS) $(HARNESS_OPT) \
	  msf_harness >> $(PERF_RTL_DIR)/build.log 2>&1 || { tail -40 $(PERF_RTL_DIR)/build.log; exit 1; }

perf-rtl: $(PERF_RTL_BIN)
	@status=0; for pattern in $(PERF_RTL_PATTERNS); do \
	  warm=$(or $(THROUGHPUT_WARM),2000); \
	  case $$pattern in burst*) warm=$(or $(THROUGHPUT_WARM),$(THROUGHPUT_BURST_WARM));; esac; \
	  echo "perf-rtl: $$pattern, $$warm warm-up slots"; \
	  ( cd $(PERF_RTL_DIR) && ./obj/msf_harness +test=throughput +pattern=$$pattern +warm=$$warm \
	      +slots=$(THROUGHPUT_SLOTS) +seed=$(HARNESS_SEED) +verilator+seed+$(HARNESS_SEED) \
	      +verilator+rand+reset+2 +enable_delay=$(HARNESS_ENABLE_DELAY) > $$pattern.log 2>&1 ); \
	  grep -h "^RESULT" $(PERF_RTL_DIR)/$$pattern.log || { echo "perf-rtl: $$pattern gave no result"; status=1; }; \
	  python3 dv/perf/probe_summary.py $(PERF_RTL_DIR)/$$pattern.log || status=1; \
	done; exit $$status
