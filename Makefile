# Francolin-DSP build

SHELL := /bin/bash
BUILD := build
JOBS ?= $(shell nproc)

TOP := fdsp_cluster
RTL_LIST := rtl/fdsp_cluster.f
CHECKER_LIST := rtl/fdsp_checkers.f
VLT_WAIVERS := rtl/lint_waivers.vlt
SLANG_WAIVERS := rtl/lint_waivers.slang
KNOWN_FAILURES := dv/known_failures.txt
SDC := syn/fdsp_cluster.sdc
TIMING_GROUPS := syn/fdsp_cluster_groups.tcl
MUTANT_TABLE := dv/mutants/mutants.tsv

# L1 data memory controller
L1D_TOP := fdsp_l1d
L1D_LIST := rtl/fdsp_l1d.f
L1D_CHECKER_LIST := rtl/fdsp_l1d_checkers.f
L1D_MACRO_LIST := dv/macros/macros.f
L1D_MACRO_DEFINE := FDSP_RAM_MACROS

SIMULATORS := sim verilator
SOURCES := $(shell find rtl dv -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt' \))

VERILATOR_BUILD_FLAGS := --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique -j $(JOBS)
# The controller testbench inlines every test into one coroutine of about 300,000 lines of C++,
# which takes over half an hour to compile with optimization and two minutes without
VERILATOR_TOP_FLAGS_fdsp_l1d_tb := -CFLAGS -O0
VERILATOR_ERROR_RE := ^(\[[0-9]+\] )?%(Error|Fatal)
PASS_RE := ^PASS

include tools/tools.mk
include dv/tests.mk
include dv/l1d/tests.mk
include dv/l1d/tests_directed.mk
include dv/l1d/tests_review2.mk
include dv/l1d/tests_review3.mk
include dv/sys/tests.mk
include dv/l1d/tests_cover.mk
include dv/l1d/tests_conflict.mk

.PHONY: all lint elab synth pnr test mutants model clean FORCE
.DELETE_ON_ERROR:
.SECONDEXPANSION:

all: lint elab test

# Fail on an entry of a file list that does not exist
define check_list
@status=0; \
for file in $$(grep -v -E '^\s*(-|//|#|$$)' $(1)); do \
  if [ ! -f $(dir $(1))$$file ]; then echo "missing: $(dir $(1))$$file (listed in $(1))"; status=1; fi; \
done; \
exit $$status
endef

# Lint one build in Verilator and slang: $(call lint_build,label,top,file lists,define)
define lint_build
@echo "lint: Verilator, $(1)"
verilator --lint-only -Wall --quiet $(addprefix +define+,$(4)) --top-module $(2) $(VLT_WAIVERS) $(addprefix -F ,$(3))
@echo "lint: slang, $(1)"
slang -q $(addprefix -D ,$(4)) --top $(2) -Wextra -Werror -F $(SLANG_WAIVERS) $(addprefix -F ,$(3))
endef

# Compile a register header as C99 and C++: $(call lint_header,label,header name without .h)
define lint_header
@echo "lint: $(1) as C99 and C++"
printf '#include "$(2).h"\ntypedef int $(2)_used;\n' | \
  gcc -std=c99 -Wall -Wextra -pedantic -Werror -fsyntax-only -Isw -x c -
printf '#include "$(2).h"\ntypedef int $(2)_used;\n' | \
  g++ -Wall -Wextra -pedantic -Werror -fsyntax-only -Isw -x c++ -
endef

lint:
	$(call check_list,$(RTL_LIST))
	$(call lint_build,shipped build,$(TOP),$(RTL_LIST))
	$(call check_list,$(CHECKER_LIST))
	$(call lint_build,shipped build with checkers,$(TOP),$(RTL_LIST) $(CHECKER_LIST))
	$(call lint_header,register header,fdsp_regs)
	$(call lint_header,controller register header,fdsp_l1d_regs)
	$(call check_list,$(L1D_LIST))
	$(call lint_build,controller's shipped build,$(L1D_TOP),$(L1D_LIST))
	$(call check_list,$(L1D_CHECKER_LIST))
	$(call lint_build,controller with checkers,$(L1D_TOP),$(L1D_LIST) $(L1D_CHECKER_LIST))
	$(call check_list,$(L1D_MACRO_LIST))
	$(call lint_build,controller with RAM macros,$(L1D_TOP),$(L1D_LIST) $(L1D_MACRO_LIST),$(L1D_MACRO_DEFINE))
	@echo "lint: clean"

elab:
	$(call check_list,$(RTL_LIST))
	@mkdir -p $(BUILD)
	@echo "elab: reading $(TOP) as synthesis does"
	@$(call ELAB_CHECK,$(TOP),$(RTL_LIST),$(BUILD)/elab.log)
	$(call check_list,$(L1D_LIST))
	@echo "elab: reading $(L1D_TOP) as synthesis does"
	@$(call ELAB_CHECK,$(L1D_TOP),$(L1D_LIST),$(BUILD)/elab_l1d.log)
	@echo "elab: clean"

# Synthesis for ASAP7 at the slow corner, RVT cells
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
SLOW_LIBS := $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_, SEQ_RVT_SS_nldm_220123.lib \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_LEFS := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Block settings: make synth and make pnr work on BLOCK, the cluster unless you name the controller
BLOCK ?= $(TOP)
BLOCK_LIST_fdsp_cluster := $(RTL_LIST)
BLOCK_SDC_fdsp_cluster := $(SDC)
BLOCK_GROUPS_fdsp_cluster := $(TIMING_GROUPS)
BLOCK_UNITS_fdsp_cluster := u_fetch,u_expand,u_dispatch
BLOCK_UNITS_LABEL_fdsp_cluster := front end
BLOCK_BUILD_fdsp_cluster := $(BUILD)

BLOCK_LIST_fdsp_l1d := $(L1D_LIST)
BLOCK_SDC_fdsp_l1d := syn/fdsp_l1d.sdc
BLOCK_GROUPS_fdsp_l1d := syn/fdsp_l1d_groups.tcl
BLOCK_DEFINES_fdsp_l1d := $(L1D_MACRO_DEFINE)
BLOCK_UNITS_fdsp_l1d := u_port_a,u_port_b,u_bank_arb,u_data,u_tags,u_miss,u_regs
BLOCK_UNITS_LABEL_fdsp_l1d := units
BLOCK_BUILD_fdsp_l1d := $(BUILD)/l1d

# The macros' Liberty files are in ns and the cells' in ps, and synthesis takes its unit from the
# first file it reads, so the macros come last
L1D_MACRO_NAMES := fakeram_512x8 fakeram7_256x32
BLOCK_MACRO_LIBS_fdsp_l1d := $(foreach macro,$(L1D_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
BLOCK_MACRO_LEFS_fdsp_l1d := $(foreach macro,$(L1D_MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)

ifeq ($(BLOCK_LIST_$(BLOCK)),)
$(error BLOCK must be fdsp_cluster or fdsp_l1d, not $(BLOCK))
endif
BLOCK_LIST := $(BLOCK_LIST_$(BLOCK))
BLOCK_SDC := $(BLOCK_SDC_$(BLOCK))
BLOCK_LIBS := $(SLOW_LIBS) $(BLOCK_MACRO_LIBS_$(BLOCK))
SYNTH_DIR := $(BLOCK_BUILD_$(BLOCK))/synth

synth:
	$(call check_list,$(BLOCK_LIST))
	@for file in $(BLOCK_LIBS) $(SYNTH_LEFS) $(BLOCK_MACRO_LEFS_$(BLOCK)); do \
	  [ -f $$file ] || { echo "synth: $$file is missing, set FLOW_HOME"; exit 1; }; \
	done
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(BLOCK) at the slow corner with the clock of $(BLOCK_SDC), reports in $(SYNTH_DIR)"
	@$(call SYNTH,$(BLOCK),$(BLOCK_LIST),$(BLOCK_SDC),$(BLOCK_GROUPS_$(BLOCK)),$(BLOCK_LIBS),$(SYNTH_LEFS) $(BLOCK_MACRO_LEFS_$(BLOCK)),$(DONT_USE),$(SYNTH_DIR),$(BLOCK_DEFINES_$(BLOCK)),$(BLOCK_UNITS_$(BLOCK)),$(BLOCK_UNITS_LABEL_$(BLOCK)))

# Layout of the synthesized netlist with the stock flow, outside CI
PNR_DIR_fdsp_cluster := $(BUILD)/pnr
PNR_DIR_fdsp_l1d := $(BUILD)/l1d/pnr
PNR_CONFIG_fdsp_cluster := pnr/config.mk
PNR_CONFIG_fdsp_l1d := pnr/fdsp_l1d/config.mk
PNR_DIR := $(PNR_DIR_$(BLOCK))
PNR_CONFIG := $(PNR_CONFIG_$(BLOCK))
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(BLOCK)/base
NUM_CORES ?= 4
SYNTH_NETLIST := $(SYNTH_DIR)/$(BLOCK).v
RTL_FILES := $(addprefix rtl/,$(shell grep -v -E '^\s*(-|//|\#|$$)' $(BLOCK_LIST)))

# Layout settings: the block's config and the files under pnr/ that it names
PNR_SETTINGS := $(PNR_CONFIG) $(sort $(shell grep -o -E 'PROJECT_DIR./pnr/[[:alnum:]_./-]+' $(PNR_CONFIG) | cut -d / -f 2-))

# The flow's steps do not depend on the values of its variables, so the layout is kept only while
# the netlist, the SDC and the settings match those it started from
PNR_SETTINGS_STAMP := $(PNR_DIR)/settings.sha256
define pnr_current
cmp -s $(SYNTH_NETLIST) $(PNR_RESULTS)/1_2_yosys.v && cmp -s $(BLOCK_SDC) $(PNR_RESULTS)/1_2_yosys.sdc && \
  sha256sum $(PNR_SETTINGS) | cmp -s - $(PNR_SETTINGS_STAMP)
endef

# Gate-level test of each block on its routed netlist
PNR_TEST_fdsp_cluster := loop_kernel
PNR_TEST_TOP_fdsp_cluster := fdsp_tb_top
PNR_TEST_SEED_fdsp_cluster := 1
PNR_TEST_ARGS_fdsp_cluster := +TEST=loop_kernel +seed=1
PNR_TEST_fdsp_l1d := l1d_cache_4k_s1
PNR_TEST_TOP_fdsp_l1d := fdsp_l1d_tb
PNR_TEST_SEED_fdsp_l1d := $(SEED_l1d_cache_4k_s1)
PNR_TEST_ARGS_fdsp_l1d := +seed=$(SEED_l1d_cache_4k_s1) $(ARGS_l1d_cache_4k_s1)
PNR_TEST := $(PNR_TEST_$(BLOCK))

pnr:
	@[ -f $(SYNTH_NETLIST) ] && [ -d $(SYNTH_DIR)/stages ] || { echo "pnr: no netlist with stages in $(SYNTH_DIR), run make synth BLOCK=$(BLOCK)"; exit 1; }
	@for file in $(RTL_FILES) $(BLOCK_SDC); do \
	  [ $$file -ot $(SYNTH_NETLIST) ] || { echo "pnr: $$file is newer than $(SYNTH_NETLIST), run make synth BLOCK=$(BLOCK)"; exit 1; }; \
	done
	@for file in $(PNR_SETTINGS); do \
	  [ -f $$file ] || { echo "pnr: $$file is missing, named in $(PNR_CONFIG)"; exit 1; }; \
	done
	@mkdir -p $(PNR_RESULTS)
	@if ! { $(pnr_current); }; then \
	  echo "pnr: new netlist, SDC or settings, starting the layout from the floorplan"; \
	  rm -rf $(PNR_DIR) && mkdir -p $(PNR_RESULTS) && \
	  cp -p $(SYNTH_NETLIST) $(PNR_RESULTS)/1_2_yosys.v && cp -p $(BLOCK_SDC) $(PNR_RESULTS)/1_2_yosys.sdc && \
	  sha256sum $(PNR_SETTINGS) > $(PNR_SETTINGS_STAMP); \
	fi
	@echo "pnr: layout of $(BLOCK) on $(NUM_CORES) cores, log in $(PNR_DIR)/flow.log"
	@$(call PNR_FLOW,$(PNR_DIR),$(PNR_CONFIG),$(NUM_CORES),$(PNR_DIR)/flow.log,$(BLOCK)) || \
	  { tail -n 30 $(PNR_DIR)/flow.log; echo "pnr: the flow stopped, see $(PNR_DIR)/flow.log"; exit 1; }
	@$(pnr_current) || { echo "pnr: the netlist, SDC or settings changed during the layout, run make pnr again"; exit 1; }
	@status=0; \
	echo "pnr: reading the layout reports"; \
	python3 pnr/pnr_report.py $(PNR_DIR) $(BLOCK) | tee $(PNR_DIR)/summary.txt; \
	[ $${PIPESTATUS[0]} = 0 ] || status=1; \
	echo "pnr: proving the routed netlist equal to the RTL"; \
	mkdir -p $(PNR_DIR)/equiv; \
	( $(call EQUIV_NETLIST,$(BLOCK),$(BLOCK_LIST),$(PNR_RESULTS)/6_final.v,$(SLOW_LIBS),$(SYNTH_DIR)/stages,$(PNR_DIR)/equiv,$(NUM_CORES),$(BLOCK_DEFINES_$(BLOCK)),$(BLOCK_MACRO_LIBS_$(BLOCK))) ) \
	  | tee -a $(PNR_DIR)/summary.txt; \
	[ $${PIPESTATUS[0]} = 0 ] || status=1; \
	echo "pnr: $(PNR_TEST) on the routed netlist from X"; \
	$(MAKE) --no-print-directory BLOCK=$(BLOCK) $(PNR_DIR)/sim/result; \
	echo "pnr: $(PNR_TEST) on the routed netlist: $$(cat $(PNR_DIR)/sim/result)" | tee -a $(PNR_DIR)/summary.txt; \
	[ "$$(cat $(PNR_DIR)/sim/result)" = pass ] || status=1; \
	if [ $$status = 0 ]; then echo "pnr: passed"; else echo "pnr: FAILED, see $(PNR_DIR)/summary.txt"; fi; \
	exit $$status

# Gate-level file lists: the routed netlist and the cell models in place of the RTL file list
STDCELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

$(PNR_DIR_fdsp_cluster)/sim/netlist.f: dv/tb/fdsp_tb.f FORCE
	@mkdir -p $(@D)
	@{ echo "+define+FDSP_NETLIST"; \
	  for model in $(STDCELL_MODELS); do echo "-v $$model"; done; \
	  echo "$(abspath $(PNR_DIR_fdsp_cluster))/results/asap7/fdsp_cluster/base/6_final.v"; \
	  sed -E -e '/fdsp_cluster\.f|fdsp_checkers\.f|fdsp_monitor(_bind)?\.sv/d' \
	    -e 's#^\+incdir\+#+incdir+$(CURDIR)/dv/tb/#' -e '/^[^+-]/s#^#$(CURDIR)/dv/tb/#' $<; \
	} > $@

# The controller's testbench imports its package, and the macro models stand in for the macros
$(PNR_DIR_fdsp_l1d)/sim/netlist.f: dv/l1d/fdsp_l1d_tb.f FORCE
	@mkdir -p $(@D)
	@{ echo "+define+FDSP_NETLIST"; \
	  for model in $(STDCELL_MODELS); do echo "-v $$model"; done; \
	  for model in $$(grep -v -E '^\s*(-|//|#|$$)' $(L1D_MACRO_LIST)); do echo "$(CURDIR)/dv/macros/$$model"; done; \
	  echo "$(CURDIR)/rtl/fdsp_l1d_pkg.sv"; \
	  echo "$(abspath $(PNR_DIR_fdsp_l1d))/results/asap7/fdsp_l1d/base/6_final.v"; \
	  sed -E -e '/fdsp_l1d\.f|fdsp_l1d_checkers\.f/d' \
	    -e 's#^\+incdir\+#+incdir+$(CURDIR)/dv/l1d/#' -e '/^[^+-]/s#^#$(CURDIR)/dv/l1d/#' $<; \
	} > $@

$(PNR_DIR)/sim/result: $(PNR_DIR)/sim/netlist.f FORCE
	@(cd $(@D) && timeout -k 10 3600 $(call SIM_NETLIST_RUN,$(abspath $<),$(PNR_TEST_TOP_$(BLOCK)),$(PNR_TEST_SEED_$(BLOCK)),$(PNR_TEST_ARGS_$(BLOCK)))) \
	  > $(@D)/sim.log 2>&1; echo $$? > $(@D)/sim.rc
	@$(call judge,$(@D)/sim,$(SIM_ERROR_RE)) > $@

# Test settings
test_seed = $(or $(SEED_$(1)),1)
test_timeout = $(or $(TIMEOUT_$(1)),600)
test_files = $(addprefix $(2)/,$(FILES_$(1)))
test_args = +seed=$(call test_seed,$(1)) $(ARGS_$(1))
test_unset = $(if $(TOP_$(1)),,TOP_$(1) )$(if $(FILES_$(1)),,FILES_$(1) )
vl_key = $(TOP_$(1))$(subst /,.,$(foreach file,$(FILES_$(1)),+$(basename $(file))))
vl_status = $(BUILD)/verilator/$(call vl_key,$(1))/status
vl_first_test = $(firstword $(foreach test,$(TESTS),$(if $(filter $(1),$(call vl_key,$(test))),$(test))))

# Classify a finished run from its exit status and log: $(call judge,run prefix,error pattern)
define judge
status=$$(cat $(1).rc); \
if [ "$$status" = 124 ] || [ "$$status" = 137 ]; then echo "fail: time-out"; \
elif [ "$$status" != 0 ]; then echo "fail: exit status $$status"; \
elif grep -q -E '$(2)' $(1).log; then echo "fail: error message"; \
elif ! grep -q -E '$(PASS_RE)' $(1).log; then echo "fail: no pass line"; \
else echo pass; fi
endef

# Verilator builds, one for each top and set of file lists
# Each build keeps its own -j. Under make -j8 that oversubscribes the machine, but sharing make's
# job slots instead held back the cluster testbench, the longest build, and the whole run took longer.
define verilator_build
$(BUILD)/verilator/$(1)/status: $(SOURCES)
	@mkdir -p $$(@D)
	@echo "[verilator] building $(TOP_$(2)) from $(FILES_$(2))"
	@if verilator $(VERILATOR_BUILD_FLAGS) $(VERILATOR_TOP_FLAGS_$(TOP_$(2))) --top-module $(TOP_$(2)) \
	  $(addprefix -F ,$(call test_files,$(2),$(CURDIR))) -Mdir $$(@D)/obj > $$(@D)/build.log 2>&1; \
	then echo ok > $$@; else echo failed > $$@; echo "[verilator] build failed, see $$(@D)/build.log"; fi
endef
VERILATOR_KEYS := $(sort $(foreach test,$(TESTS),$(if $(call test_unset,$(test)),,$(call vl_key,$(test)))))
$(foreach key,$(VERILATOR_KEYS),$(eval $(call verilator_build,$(key),$(call vl_first_test,$(key)))))

# Start the slowest builds first: the cluster and controller testbenches, then the fetch unit
VERILATOR_SLOW_TOPS := fdsp_sys_tb fdsp_tb_top fdsp_l1d_tb fdsp_fe_tb
vl_keys_of = $(filter $(1)+%,$(VERILATOR_KEYS))
VERILATOR_ORDER := $(foreach top,$(VERILATOR_SLOW_TOPS),$(call vl_keys_of,$(top))) \
  $(filter-out $(foreach top,$(VERILATOR_SLOW_TOPS),$(call vl_keys_of,$(top))),$(VERILATOR_KEYS))

$(BUILD)/test/%/sim.result: FORCE
	@mkdir -p $(@D)
	@if [ -n "$(call test_unset,$*)" ]; then echo "fail: $(call test_unset,$*)not set in dv/tests.mk"; else \
	  (cd $(@D) && timeout -k 10 $(call test_timeout,$*) \
	    $(call SIM_RUN,$(call test_files,$*,$(CURDIR)),$(TOP_$*),$(call test_seed,$*),$(call test_args,$*))) \
	    > $(@D)/sim.log 2>&1; echo $$? > $(@D)/sim.rc; \
	  $(call judge,$(@D)/sim,$(SIM_ERROR_RE)); \
	fi > $@
	@echo "[sim] $*: $$(cat $@)"

$(BUILD)/test/%/verilator.result: $$(if $$(call test_unset,$$*),,$$(call vl_status,$$*)) FORCE
	@mkdir -p $(@D)
	@if [ -n "$(call test_unset,$*)" ]; then echo "fail: $(call test_unset,$*)not set in dv/tests.mk"; \
	elif [ "$$(cat $(call vl_status,$*))" != ok ]; then echo "fail: build failed, see $(dir $(call vl_status,$*))build.log"; else \
	  (cd $(@D) && timeout -k 10 $(call test_timeout,$*) $(abspath $(dir $(call vl_status,$*)))/obj/V$(TOP_$*) \
	    +verilator+seed+$(call test_seed,$*) +verilator+rand+reset+2 $(call test_args,$*)) \
	    > $(@D)/verilator.log 2>&1; echo $$? > $(@D)/verilator.rc; \
	  $(call judge,$(@D)/verilator,$(VERILATOR_ERROR_RE)); \
	fi > $@
	@echo "[verilator] $*: $$(cat $@)"

test: $(foreach key,$(VERILATOR_ORDER),$(BUILD)/verilator/$(key)/status) \
  $(foreach test,$(TESTS),$(foreach simulator,$(SIMULATORS),$(BUILD)/test/$(test)/$(simulator).result))
	@bash dv/summarize.sh $(KNOWN_FAILURES) $(filter %.result,$^)

# Mutants, each applied to its own copy of rtl/ and dv/ and run in the simulator
# Rows whose test is not yet in the test list are reported as pending and not run.
# A row whose test is equiv_UNIT is proven equivalent by dv/mutants/equiv_UNIT.eqy instead, on the
# top fdsp_UNIT_equiv of dv/mutants/fdsp_UNIT_equiv.sv, read with the controller's file list where
# UNIT begins with l1d_ and with the cluster's otherwise.
MUTANT_ROWS := $(shell [ -f $(MUTANT_TABLE) ] && awk -F'\t' '!/^#/ && $$1 != "id" {print $$1 ":" $$7}' $(MUTANT_TABLE))
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS),$(if $(filter $(lastword $(subst :, ,$(row))),$(TESTS)),$(firstword $(subst :, ,$(row)))))
MUTANT_PROOFS := $(foreach row,$(MUTANT_ROWS),$(if $(filter equiv_%,$(lastword $(subst :, ,$(row)))),$(firstword $(subst :, ,$(row)))))
EQUIV_TIMEOUT ?= 1200
mutant_test = $(lastword $(subst :, ,$(filter $(1):%,$(MUTANT_ROWS))))
MUTANT_TEST = $(call mutant_test,$*)
MUTANT_FILES = $(call test_files,$(MUTANT_TEST),$(abspath $(@D)))

$(BUILD)/mutants/%/result: $(BUILD)/test/$$(call mutant_test,$$*)/sim.result FORCE
	@rm -rf $(@D) && mkdir -p $(@D)/run && cp -r rtl dv $(@D)/
	@if [ "$$(cat $<)" != pass ]; then echo "no baseline: $(MUTANT_TEST) fails without the mutant"; \
	elif ! python3 dv/mutants/mutate.py apply $(MUTANT_TABLE) $* $(@D) > $(@D)/apply.log 2>&1; then \
	  echo "line gone: $$(tail -n 1 $(@D)/apply.log)"; \
	elif ! (cd $(@D)/run && $(call SIM_BUILD,$(MUTANT_FILES),$(TOP_$(MUTANT_TEST)))) > $(@D)/build.log 2>&1; then \
	  echo "no build"; \
	else \
	  (cd $(@D)/run && timeout -k 10 $(call test_timeout,$(MUTANT_TEST)) \
	    $(call SIM_RUN,$(MUTANT_FILES),$(TOP_$(MUTANT_TEST)),$(call test_seed,$(MUTANT_TEST)),$(call test_args,$(MUTANT_TEST)))) \
	    > $(@D)/run.log 2>&1; echo $$? > $(@D)/run.rc; \
	  result=$$($(call judge,$(@D)/run,$(SIM_ERROR_RE))); \
	  case "$$result" in pass) echo survived;; "fail: time-out") echo time-out;; *) echo "killed, $${result#fail: }";; esac; \
	fi > $@
	@echo "[mutant] $*: $$(cat $@)"

# Elaborate the unchanged and the mutated unit, then compare them. Where elaboration folds the
# mutation away, the two netlists are the same file and need no proof.
$(foreach id,$(MUTANT_PROOFS),$(BUILD)/mutants/$(id)/result): $(BUILD)/mutants/%/result: FORCE
	@rm -rf $(@D) && mkdir -p $(@D) && cp -r rtl dv $(@D)/
	@unit=$(patsubst equiv_%,%,$(MUTANT_TEST)); top=fdsp_$${unit}_equiv; wrapper=dv/mutants/$$top.sv; \
	list=rtl/fdsp_cluster.f; case $$unit in l1d_*) list=rtl/fdsp_l1d.f;; esac; \
	if ! python3 dv/mutants/mutate.py apply $(MUTANT_TABLE) $* $(@D) > $(@D)/apply.log 2>&1; then \
	  echo "line gone: $$(tail -n 1 $(@D)/apply.log)"; \
	elif ! $(call EQUIV_REF,$$top,-F $$list $$wrapper,$(@D)/gold.v) > $(@D)/gold.log 2>&1 || \
	  ! (cd $(@D) && $(call EQUIV_REF,$$top,-F $$list $$wrapper,gate.v)) > $(@D)/gate.log 2>&1; then \
	  echo "no build"; \
	elif cmp -s $(@D)/gold.v $(@D)/gate.v; then \
	  echo "equivalent, the elaborated netlists are identical"; \
	else \
	  (cd $(@D) && timeout -k 10 $(EQUIV_TIMEOUT) eqy -j $(JOBS) -f -d eqy $(CURDIR)/dv/mutants/$(MUTANT_TEST).eqy) \
	    > $(@D)/eqy.log 2>&1; status=$$?; \
	  if [ $$status = 0 ] && grep -q 'Successfully proved designs equivalent' $(@D)/eqy.log; then \
	    echo "equivalent, proven by $(MUTANT_TEST).eqy"; \
	  else echo "not proven, eqy exit status $$status, see $(@D)/eqy.log"; fi; \
	fi > $@
	@echo "[mutant] $*: $$(cat $@)"

mutants: $(foreach id,$(MUTANT_IDS) $(MUTANT_PROOFS),$(BUILD)/mutants/$(id)/result)
	@[ -f $(MUTANT_TABLE) ] || { echo "mutants: $(MUTANT_TABLE) does not exist, draw it with dv/mutants/mutate.py"; exit 1; }
	@python3 dv/mutants/mutate.py report $(MUTANT_TABLE) $(BUILD)/mutants $(MUTANT_IDS) $(MUTANT_PROOFS)

clean:
	rm -rf $(BUILD)

# Kernel throughput targets, outside make test
include dv/kernels.mk
include dv/sys/kernels.mk

# Long random runs, outside make test
include dv/stress.mk

# Line, branch and cover-point coverage, outside make test
include dv/coverage.mk

# Formal proofs, outside make test
include formal/formal.mk
include model/model.mk
