# Formal proofs

# Longest jobs first
DISPATCH_POINTERS := 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15
L1D_FORMAL_JOBS := l1d.response l1d_core.users l1d_core.order l1d_core.once l1d_core.age \
  l1d_core.bound l1d.cover l1d_core.cover
FORMAL_JOBS := $(L1D_FORMAL_JOBS) pipe_ctrl.collision pipe_ctrl.entry pipe_ctrl.registers fe pipe_ctrl.stall \
  $(foreach pointer,$(DISPATCH_POINTERS),dispatch.p$(pointer)) dispatch.cover \
  pipe_ctrl.internal_error $(foreach unit,ls_unit l_unit fp_unit m_unit ldst,$(unit).a $(unit).b)
FORMAL_TIMEOUT ?= 900
FORMAL_SIM_LIST := formal/fdsp_formal_sim.f
FORMAL_SIM_TESTS := top_random_legal_s1 top_random_legal_s2 top_dport_order_s1 \
  top_branch_full_slots_s1 top_loop_kernel top_consecutive_branches top_random_illegal_s1 \
  top_m_acc_collision top_irq_random_s1 top_irq_return_conflict top_irq_nesting top_irq_exc_handler
FORMAL_SIM_TESTS += top_fe_targets_s1 top_fe_irq_refill_s1 top_fe_stall_switch_s1
# Controller tests listed as known failures fail their own timing checks, which would hide the
# result of the bound properties, so they are left out here
FORMAL_KNOWN_FAILED := $(shell awk '!/^\#/ {print $$1}' $(KNOWN_FAILURES))
FORMAL_SIM_TESTS += $(filter-out %_macros_s1 $(FORMAL_KNOWN_FAILED),$(filter l1d_%,$(TESTS)))
FORMAL_L1D_SIM_LIST := formal/fdsp_l1d_formal_sim.f
FORMAL_DIR := $(BUILD)/formal

.PHONY: formal

# Run one proof, named file.task for a task of a file; the report judges it, so a failing job
# does not stop the others
$(FORMAL_DIR)/%/finished: FORCE
	@rm -rf $(@D) && mkdir -p $(FORMAL_DIR)
	@echo "[formal] $*: running formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*))"
	@start=$$(date +%s); \
	(cd formal && timeout -k 10 $(FORMAL_TIMEOUT) sby -f -d $(abspath $(@D)) $(basename $*).sby \
	  $(patsubst .%,%,$(suffix $*))) > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$?; mkdir -p $(@D); \
	echo "[formal] $*: sby exit status $$status after $$(( $$(date +%s) - start )) s, log in $(FORMAL_DIR)/$*.log"; \
	echo $$status > $@

# Run a cluster or controller test with the bound properties
$(FORMAL_DIR)/sim/%/sim.result: FORCE
	@mkdir -p $(@D)
	@if [ -z "$(TOP_$*)" ]; then echo "fail: $* is not in dv/tests.mk"; else \
	  (cd $(@D) && timeout -k 10 $(call test_timeout,$*) \
	    $(call SIM_RUN,$(CURDIR)/$(if $(filter l1d_%,$*),$(FORMAL_L1D_SIM_LIST),$(FORMAL_SIM_LIST)),$(TOP_$*),$(call test_seed,$*),$(call test_args,$*))) \
	    > $(@D)/sim.log 2>&1; echo $$? > $(@D)/sim.rc; \
	  $(call judge,$(@D)/sim,$(SIM_ERROR_RE)); \
	fi > $@
	@echo "[formal] simulator $*: $$(cat $@)"

formal: $(foreach job,$(FORMAL_JOBS),$(FORMAL_DIR)/$(job)/finished) \
  $(foreach test,$(FORMAL_SIM_TESTS),$(FORMAL_DIR)/sim/$(test)/sim.result)
	@status=0; \
	python3 formal/report.py $(KNOWN_FAILURES) $(addprefix $(FORMAL_DIR)/,$(FORMAL_JOBS)) || status=1; \
	for test in $(FORMAL_SIM_TESTS); do \
	  result=$$(cat $(FORMAL_DIR)/sim/$$test/sim.result); \
	  echo "[formal] simulator $$test: $$result"; \
	  [ "$$result" = pass ] || status=1; \
	done; \
	if [ $$status = 0 ]; then echo "formal: clean"; else echo "formal: failures above"; fi; \
	exit $$status
