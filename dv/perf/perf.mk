# Slot-level performance model

PERF_BUILD := $(BUILD)/perf
PERF_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -pthread

.PHONY: perf

perf:
	@mkdir -p $(PERF_BUILD)
	@echo "perf: building"
	@g++ $(PERF_CXXFLAGS) -o $(PERF_BUILD)/perf_model dv/perf/perf_model.cpp
	@$(PERF_BUILD)/perf_model $(PERF_ARGS) | tee $(PERF_BUILD)/results.txt; \
	  test $${PIPESTATUS[0]} -eq 0
