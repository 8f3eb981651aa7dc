# Long random runs

# make stress runs one cluster test over many seeds, outside make test, for example
#   make -j2 stress STRESS_TEST=random_legal STRESS_SEEDS="$(seq 100 149)" STRESS_ARGS=+PACKETS=2000
# Each run has its own folder, build/stress/<tag>/s<seed>, and judges like a listed test.
# A seed that fails is kept in dv/tests.mk as a fixed-seed test with the same plusargs.
STRESS_TEST ?= random_legal
STRESS_SEEDS ?= 1
STRESS_ARGS ?=
STRESS_SIMULATORS ?= verilator
STRESS_TAG ?= $(STRESS_TEST)
STRESS_TIMEOUT ?= 1800
STRESS_DIR := $(BUILD)/stress/$(STRESS_TAG)
STRESS_RUN_ARGS = +seed=$* +TEST=$(STRESS_TEST) $(STRESS_ARGS)

# The Verilator build of the cluster testbench; point STRESS_VL_DIR at a copy of it to keep
# long campaigns on one build while the sources change
STRESS_VL_DIR ?= $(dir $(call vl_status,top_random_legal_s1))

.PHONY: stress

$(STRESS_DIR)/s%/sim.result: FORCE
	@mkdir -p $(@D)
	@(cd $(@D) && timeout -k 10 $(STRESS_TIMEOUT) \
	  $(call SIM_RUN,$(CURDIR)/dv/tb/fdsp_tb.f,fdsp_tb_top,$*,$(STRESS_RUN_ARGS))) \
	  > $(@D)/sim.log 2>&1; echo $$? > $(@D)/sim.rc
	@$(call judge,$(@D)/sim,$(SIM_ERROR_RE)) > $@
	@echo "[stress sim] $(STRESS_TAG) seed $*: $$(cat $@)"

$(STRESS_DIR)/s%/verilator.result: $(STRESS_VL_DIR)status FORCE
	@mkdir -p $(@D)
	@if [ "$$(cat $(STRESS_VL_DIR)status)" != ok ]; then echo "fail: build failed, see $(STRESS_VL_DIR)build.log"; else \
	  (cd $(@D) && timeout -k 10 $(STRESS_TIMEOUT) $(abspath $(STRESS_VL_DIR))/obj/Vfdsp_tb_top \
	    +verilator+seed+$* +verilator+rand+reset+2 $(STRESS_RUN_ARGS)) \
	    > $(@D)/verilator.log 2>&1; echo $$? > $(@D)/verilator.rc; \
	  $(call judge,$(@D)/verilator,$(VERILATOR_ERROR_RE)); \
	fi > $@
	@echo "[stress verilator] $(STRESS_TAG) seed $*: $$(cat $@)"

# Count the results and name the failing seeds
stress: $(foreach seed,$(STRESS_SEEDS),$(foreach simulator,$(STRESS_SIMULATORS),$(STRESS_DIR)/s$(seed)/$(simulator).result))
	@passed=0; failed=0; \
	for result in $^; do \
	  if [ "$$(cat $$result)" = pass ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "FAILED: $$result $$(cat $$result)"; fi; \
	done; \
	echo "stress $(STRESS_TAG): $$passed passed, $$failed failed ($(STRESS_TEST) $(STRESS_ARGS))"; \
	[ $$failed = 0 ]
