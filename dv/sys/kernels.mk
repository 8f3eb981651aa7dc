# Kernels on the L1 data memory controller
#
# make sys-fir, make sys-matvec and make sys-cfir each run one kernel in the system testbench
# with its data in the SRAM part and again in cacheable shared memory after a warm-up pass, in
# both simulators. They print the kernel's figure and its stall cycles by cause, and fail only
# when a run fails its checks. They are not part of make test.
#
# The matrix-vector kernel's vector moves up by two doublewords, which keeps the two sides'
# claims on different banks. The FIR's sides load one array 64 bytes apart and the complex FIR's
# sides share the tap pointer, whose array must stay in place, so their arrays stay where the
# kernels put them.
SYS_KERNEL_PLACE_matvec := +ARRAY_OFFSET1=10

SYS_KERNELS := $(addprefix sys-,$(KERNELS))

.PHONY: sys-kernels $(SYS_KERNELS)

define sys_kernel_runs
TOP_sys_kernel_$(1)_sram = fdsp_sys_tb
FILES_sys_kernel_$(1)_sram = dv/sys/fdsp_sys_tb.f
ARGS_sys_kernel_$(1)_sram = +TEST=$(1)_kernel +PLACE=sram +FETCH_WAIT=zero $$(SYS_KERNEL_PLACE_$(1)) $$(KERNEL_ARGS)
TOP_sys_kernel_$(1)_cached = fdsp_sys_tb
FILES_sys_kernel_$(1)_cached = dv/sys/fdsp_sys_tb.f
ARGS_sys_kernel_$(1)_cached = +TEST=$(1)_kernel +PLACE=cached +FETCH_WAIT=zero $$(SYS_KERNEL_PLACE_$(1)) $$(KERNEL_ARGS)

sys-$(1): $(foreach run,sram cached,$(foreach simulator,$(SIMULATORS),$(BUILD)/test/sys_kernel_$(1)_$(run)/$(simulator).result))
	@$$(call kernel_report,$$^)
endef
$(foreach kernel,$(KERNELS),$(eval $(call sys_kernel_runs,$(kernel))))

sys-kernels: $(SYS_KERNELS)
