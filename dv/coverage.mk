# Line, branch and cover-point coverage, measured by Verilator

COV_DIR := $(BUILD)/coverage
COV_MIN := 90
COV_WAIVERS := dv/coverage_waivers.txt
COV_LIST := dv/tb/fdsp_cover.f
COV_FLAGS := $(VERILATOR_BUILD_FLAGS) --coverage-line --coverage-user

# Cluster tests only, with the cover points bound in. The unit tests would add nine
# builds for less than one point of branch coverage.
COV_TESTS := $(foreach test,$(TESTS),$(if $(filter fdsp_tb_top,$(TOP_$(test))),$(test)))
COV_RESULTS := $(foreach test,$(COV_TESTS),$(COV_DIR)/run/$(test)/result)

# Controller tests, each built from its own file list with the cover module added:
# dv/l1d/fdsp_l1d_tb.f becomes dv/l1d/fdsp_l1d_cover.f, and the list with the RAM macros
# dv/l1d/fdsp_l1d_cover_macros.f
COV_L1D_DIR := $(COV_DIR)/l1d
COV_L1D_WAIVERS := dv/l1d/coverage_waivers.txt
COV_L1D_TESTS := $(foreach test,$(TESTS),$(if $(filter fdsp_l1d_tb,$(TOP_$(test))),$(test)))
COV_L1D_RESULTS := $(foreach test,$(COV_L1D_TESTS),$(COV_L1D_DIR)/run/$(test)/result)
cov_l1d_list = $(subst _tb,_cover,$(FILES_$(1)))
cov_l1d_key = $(basename $(notdir $(call cov_l1d_list,$(1))))
cov_l1d_key_list = $(firstword $(foreach test,$(COV_L1D_TESTS),$(if $(filter $(1),$(call cov_l1d_key,$(test))),$(call cov_l1d_list,$(test)))))
COV_L1D_KEYS := $(sort $(foreach test,$(COV_L1D_TESTS),$(call cov_l1d_key,$(test))))

.PHONY: coverage coverage_l1d

$(COV_DIR)/build/status: $(SOURCES)
	@mkdir -p $(@D)
	@echo "[coverage] building fdsp_tb_top from $(COV_LIST)"
	@if verilator $(COV_FLAGS) --top-module fdsp_tb_top -F $(CURDIR)/$(COV_LIST) -Mdir $(@D)/obj \
	  > $(@D)/build.log 2>&1; \
	then echo ok > $@; else echo failed > $@; echo "[coverage] build failed, see $(@D)/build.log"; fi

# Build the controller testbench once for each file list
define cov_l1d_build
$(COV_L1D_DIR)/build/$(1)/status: $(SOURCES)
	@mkdir -p $$(@D)
	@echo "[coverage] building fdsp_l1d_tb from $(2)"
	@if [ ! -f $(2) ]; then echo "[coverage] $(2) does not exist"; echo failed > $$@; \
	elif verilator $(COV_FLAGS) $(VERILATOR_TOP_FLAGS_fdsp_l1d_tb) --top-module fdsp_l1d_tb \
	  -F $(CURDIR)/$(2) -Mdir $$(@D)/obj > $$(@D)/build.log 2>&1; \
	then echo ok > $$@; else echo failed > $$@; echo "[coverage] build failed, see $$(@D)/build.log"; fi
endef
$(foreach key,$(COV_L1D_KEYS),$(eval $(call cov_l1d_build,$(key),$(call cov_l1d_key_list,$(key)))))

# Run one test and keep its coverage data only when it passes: $(call cov_run,test,build folder,top)
define cov_run
@rm -rf $(@D) && mkdir -p $(@D)
@if [ "$$(cat $(2)/status)" != ok ]; then echo "fail: build failed, see $(2)/build.log"; else \
  (cd $(@D) && timeout -k 10 $(call test_timeout,$(1)) $(abspath $(2))/obj/V$(3) \
    +verilator+seed+$(call test_seed,$(1)) +verilator+rand+reset+2 \
    +verilator+coverage+file+$(abspath $(@D))/run.dat $(call test_args,$(1))) \
    > $(@D)/run.log 2>&1; echo $$? > $(@D)/run.rc; \
  $(call judge,$(@D)/run,$(VERILATOR_ERROR_RE)); \
fi > $@
@if [ "$$(cat $@)" = pass ] && [ -s $(@D)/run.dat ]; then mv $(@D)/run.dat $(@D)/coverage.dat; \
elif [ "$$(cat $@)" = pass ]; then echo "fail: no coverage data" > $@; fi
@echo "[coverage] $(1): $$(cat $@)"
endef

$(COV_DIR)/run/%/result: $(COV_DIR)/build/status FORCE
	$(call cov_run,$*,$(COV_DIR)/build,fdsp_tb_top)

$(COV_L1D_DIR)/run/%/result: $$(COV_L1D_DIR)/build/$$(call cov_l1d_key,$$*)/status FORCE
	$(call cov_run,$*,$(COV_L1D_DIR)/build/$(call cov_l1d_key,$*),fdsp_l1d_tb)

# Summarize the runs of one block, merge the passing ones and report its RTL files. A failed
# test, missing data or a failed report appends the block's name to the file $(1)/failed.
# $(call cov_report,folder,label,results,data files,rtl list,waivers,cover module,cover source)
define cov_report
@rm -f $(1)/failed $(1)/merged.*
@echo "[coverage] $(2): tests"
@bash dv/summarize.sh $(KNOWN_FAILURES) $(3) || echo "$(2): a test failed, its data is left out" >> $(1)/failed
@data=$$(ls $(4) 2> /dev/null); \
if [ -z "$$data" ]; then echo "$(2): no coverage data" >> $(1)/failed; exit 0; fi; \
echo "[coverage] $(2): merging $$(echo $$data | wc -w) runs"; \
verilator_coverage --write $(1)/merged.dat $$data && \
verilator_coverage --write-info $(1)/merged.info $(1)/merged.dat && \
rm -rf $(1)/annotated && \
verilator_coverage --annotate $(1)/annotated --annotate-min 1 $(1)/merged.dat > /dev/null || \
echo "$(2): merging failed" >> $(1)/failed
@[ ! -f $(1)/merged.dat ] || python3 dv/coverage_report.py --data $(1)/merged.dat --rtl-list $(5) \
  --waivers $(6) --minimum $(COV_MIN) --cover-module $(7) --cover-source $(8) || \
  echo "$(2): the report failed" >> $(1)/failed
endef

define cov_cluster
$(call cov_report,$(COV_DIR),cluster,$(COV_RESULTS),$(COV_DIR)/run/*/coverage.dat,$(RTL_LIST),$(COV_WAIVERS),fdsp_cover,dv/tb/fdsp_cover.sv)
endef

define cov_l1d
$(call cov_report,$(COV_L1D_DIR),controller,$(COV_L1D_RESULTS),$(COV_L1D_RESULTS:result=coverage.dat),$(L1D_LIST),$(COV_L1D_WAIVERS),fdsp_l1d_cover,dv/l1d/fdsp_l1d_cover.sv)
endef

# End with every block's failures
define cov_verdict
@status=0; for file in $(1); do [ ! -s $$file ] || { sed 's/^/coverage: /' $$file; status=1; }; done; \
if [ $$status = 0 ]; then echo "coverage: every block passed"; fi; exit $$status
endef

coverage: $(COV_RESULTS) $(COV_L1D_RESULTS)
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	$(cov_cluster)
	$(cov_l1d)
	$(call cov_verdict,$(COV_DIR)/failed $(COV_L1D_DIR)/failed)

# The controller alone
coverage_l1d: $(COV_L1D_RESULTS)
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	$(cov_l1d)
	$(call cov_verdict,$(COV_L1D_DIR)/failed)
