# Kernel throughput targets
#
# make fir, make matvec and make cfir each run one kernel on the reference model
# alone, then in the cluster with zero-wait memories and again with random-wait
# program memory, in both simulators. They are not part of make test.

KERNELS := fir matvec cfir
KERNEL_ARGS = +KERNEL_DIR=$(CURDIR)/dv/tests/cases/kernels
KERNEL_GENERATOR := dv/tests/cases/kernels/gen_kernels.py

.PHONY: kernels $(KERNELS)

define kernel_runs
TOP_kernel_$(1)_model = fdsp_model_alone
FILES_kernel_$(1)_model = dv/tests/model_alone.f
ARGS_kernel_$(1)_model = +TEST=$(1)_kernel $$(KERNEL_ARGS)
TOP_kernel_$(1)_zero_wait = fdsp_tb_top
FILES_kernel_$(1)_zero_wait = dv/tb/fdsp_tb.f
ARGS_kernel_$(1)_zero_wait = +TEST=$(1)_kernel +FETCH_WAIT=zero +DATA_WAIT=zero $$(KERNEL_ARGS)
TOP_kernel_$(1)_fetch_wait = fdsp_tb_top
FILES_kernel_$(1)_fetch_wait = dv/tb/fdsp_tb.f
ARGS_kernel_$(1)_fetch_wait = +TEST=$(1)_kernel +FETCH_WAIT=random +DATA_WAIT=zero $$(KERNEL_ARGS)

$(1): $(foreach run,model zero_wait fetch_wait,$(foreach simulator,$(SIMULATORS),$(BUILD)/test/kernel_$(1)_$(run)/$(simulator).result))
	@echo "$(1): inputs and expected outputs"
	@python3 $(KERNEL_GENERATOR) --check
	@$$(call kernel_report,$$^)
endef
$(foreach kernel,$(KERNELS),$(eval $(call kernel_runs,$(kernel))))

kernels: $(KERNELS)

# One Verilator build serves the model-alone runs of every kernel, unless make test
# already builds it for the model-alone tests
$(if $(filter $(call vl_key,kernel_fir_model),$(VERILATOR_KEYS)),,$(eval $(call verilator_build,$(call vl_key,kernel_fir_model),kernel_fir_model)))

# Print each run's result and figures; fail unless every run passed
define kernel_report
status=0; \
for result in $(1); do \
  run=$$(basename $$(dirname $$result)); log=$${result%.result}.log; \
  echo "$$run, $$(basename $$result .result): $$(cat $$result)"; \
  grep -h 'KERNEL' $$log | sed -e 's/^\[[^]]*\] KERNEL /  /'; \
  [ "$$(cat $$result)" = pass ] || status=1; \
done; \
exit $$status
endef
