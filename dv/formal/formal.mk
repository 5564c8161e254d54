# Formal proofs at the proof size, and their wrappers in simulation

FORMAL_RUN := bash dv/formal/run.sh
FORMAL_SIM_CYCLES ?= 200000

# Under make -jN each wrapper build compiles in the one job slot it holds
FORMAL_SIM_JOBS ?= $(if $(filter -j%,$(MAKEFLAGS)),1,$(JOBS))

# Proof tasks as name:sby file:task:expected result, longest first
FORMAL_PROOFS := \
  vomq_cons:dv/formal/vomq_cons/vomq_cons.sby:bmc:pass \
  grant_bound:dv/formal/grant_bound/grant_bound.sby:override:pass \
  om_full:dv/formal/om_cons/om_cons.sby:full:pass \
  vomq_bank:dv/formal/vomq_cons/vomq_cons.sby:bank:pass \
  clos_perm:dv/formal/clos_perm/clos_perm.sby:prove:pass

# Wrapper simulations as name:top:free input bits:expected result:input hold
FORMAL_SIMS := \
  clos_perm_sim:fv_clos_perm:36:pass:0 \
  vomq_bank_sim:fv_vomq_bank:14:pass:0 \
  vomq_cons_sim:fv_vomq_cons:170:pass:0 \
  om_cons_sim:fv_om_cons:14:pass:1 \
  grant_bound_sim:fv_grant_bound:163:pass:3

FORMAL_FILES_clos_perm_sim := rtl/common/msf_pkg.sv rtl/central/msf_clos_xbar_slice.sv rtl/central/msf_clos_xbar.sv \
  rtl/central/msf_clos_sel_lookup.sv rtl/central/msf_clos_lane_dly.sv rtl/central/msf_clos_core.sv dv/formal/common/fv_timebase.sv dv/formal/clos_perm/fv_clos_perm.sv
FORMAL_FILES_vomq_bank_sim := -f rtl/common.f rtl/central/msf_vomq_bank.sv \
  dv/formal/common/fv_timebase.sv dv/formal/vomq_cons/fv_vomq_bank.sv
FORMAL_FILES_vomq_cons_sim := -f rtl/common.f rtl/central/msf_alloc_port.sv rtl/central/msf_alloc_occ.sv \
  rtl/central/msf_alloc_slice.sv rtl/central/msf_slot_alloc.sv rtl/central/msf_vomq_bank.sv \
  dv/formal/common/fv_timebase.sv dv/formal/vomq_cons/fv_vomq_cons.sv
FORMAL_FILES_om_cons_sim := -f rtl/common.f rtl/output/msf_om_alloc.sv rtl/output/msf_om_resv.sv \
  rtl/output/msf_om_rows.sv rtl/output/msf_om_aq.sv rtl/output/msf_om_ctrl.sv \
  rtl/output/msf_om_slice.sv rtl/output/msf_om_word.sv rtl/output/msf_om_head.sv \
  rtl/output/msf_om_data.sv rtl/output/msf_om.sv dv/formal/common/fv_timebase.sv dv/formal/om_cons/fv_om_cons.sv
FORMAL_FILES_grant_bound_sim := rtl/common/msf_pkg.sv rtl/common/msf_rr_arb.sv \
  rtl/central/msf_alloc_port.sv rtl/central/msf_alloc_occ.sv \
  rtl/central/msf_alloc_slice.sv rtl/central/msf_slot_alloc.sv \
  dv/formal/common/fv_timebase.sv dv/formal/grant_bound/fv_grant_bound.sv

formal_field = $(word $(2),$(subst :, ,$(1)))
FORMAL_PROOF_NAMES := $(foreach row,$(FORMAL_PROOFS),$(call formal_field,$(row),1))
FORMAL_SIM_NAMES := $(foreach row,$(FORMAL_SIMS),$(call formal_field,$(row),1))
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOF_NAMES) $(FORMAL_SIM_NAMES) om_bank)

.PHONY: formal $(FORMAL_TARGETS)

$(foreach row,$(FORMAL_PROOFS),$(eval formal-$(call formal_field,$(row),1): \
  FORMAL_ROW := $(row)))
$(foreach row,$(FORMAL_SIMS),$(eval formal-$(call formal_field,$(row),1): \
  FORMAL_ROW := $(row)))

$(addprefix formal-,$(FORMAL_PROOF_NAMES)):
	@$(FORMAL_RUN) prove $(BUILD) $(call formal_field,$(FORMAL_ROW),1) \
	  $(call formal_field,$(FORMAL_ROW),2) $(call formal_field,$(FORMAL_ROW),3) \
	  $(call formal_field,$(FORMAL_ROW),4)

$(addprefix formal-,$(FORMAL_SIM_NAMES)):
	@JOBS=$(FORMAL_SIM_JOBS) $(FORMAL_RUN) sim $(BUILD) $(call formal_field,$(FORMAL_ROW),1) \
	  $(call formal_field,$(FORMAL_ROW),2) $(call formal_field,$(FORMAL_ROW),3) \
	  $(call formal_field,$(FORMAL_ROW),4) $(FORMAL_SIM_CYCLES) \
	  $(call formal_field,$(FORMAL_ROW),5) \
	  $(FORMAL_FILES_$(call formal_field,$(FORMAL_ROW),1))

# Run the OM bank allocator proofs through their own script
formal-om_bank:
	@mkdir -p $(BUILD)/results/formal
	@if bash dv/formal/om_bank/run.sh $(BUILD)/formal; then \
	  echo pass > $(BUILD)/results/formal/om_bank; \
	else \
	  echo fail > $(BUILD)/results/formal/om_bank; \
	fi

# Fail when any task failed, after every task has written its result
formal: $(FORMAL_TARGETS)
	@fail=0; for name in $(FORMAL_PROOF_NAMES) $(FORMAL_SIM_NAMES) om_bank; do \
	  result=$$(head -1 $(BUILD)/results/formal/$$name 2>/dev/null || echo fail); \
	  echo "formal: $$name $$result"; \
	  [ "$$result" = pass ] || [ "$$result" = known-fail ] || fail=1; \
	done; \
	if [ $$fail -ne 0 ]; then echo "formal: failed"; exit 1; fi
	@echo "formal: passed"

# Result names that CI expects from make formal
FORMAL_TASKS := $(FORMAL_PROOF_NAMES) $(FORMAL_SIM_NAMES) om_bank
