# Team tool commands

# Simulator
# $(call SIM_RUN,file lists,top,seed,plusargs)
SIM_RUN = poppy sim $(addprefix -F ,$(1)) --top $(2) --seed $(3) $(4)

# $(call SIM_BUILD,file lists,top) compiles without running
SIM_BUILD = poppy sim --lint-only $(addprefix -F ,$(1)) --top $(2)

# Lines of a simulator log that report an error or a failed assertion
SIM_ERROR_RE = ^(ERROR|FATAL):

# Elaboration check
# $(call ELAB_CHECK,top,file list,log)
# Warnings fail the check too, because a second driver in logic that nothing reads is only a warning.
# --portable adds loops in such logic, which the plain check misses.
define ELAB_CHECK
gatesyn lint --top $(1) --rules chip --no-latches --portable -F $(2) > $(3) 2>&1; status=$$?; \
cat $(3); \
if [ $$status -ne 0 ] || grep -q -E '^(Warning|ERROR|Error)' $(3); then \
  echo "elab: findings in $(1), see $(3)"; exit 1; \
fi
endef

# Elaborated netlist for an open equivalence check
# $(call EQUIV_REF,top,file arguments,output) writes one flat module of Yosys word-level cells.
# Yosys's readers stop at the package's functions with output arguments, so the team's
# elaborator reads the RTL instead.
EQUIV_REF = gatesyn ref --top $(1) -o $(3) $(2)

# Synthesis
# $(call SYNTH,top,file list,sdc,path groups,liberty files,LEF files,dont-use patterns,output folder,defines,units separated by commas,units label)
# The summary fails on a report section that is missing or that it cannot read.
define SYNTH
gatesyn tools/synth.tcl top=$(1) file_list=$(2) sdc=$(3) groups=$(4) netlist=$(8)/$(1).v \
  "libs=$(5)" "lefs=$(6)" "dont_use=$(7)" "defines=$(9)" effort=high stages=$(8)/stages threads=$(SYNTH_THREADS) \
  > $(8)/synth.log 2>&1; status=$$?; \
if [ $$status -ne 0 ]; then tail -n 20 $(8)/synth.log; echo "synth: synthesis exited with $$status, see $(8)/synth.log"; exit 1; fi; \
python3 tools/synth_summary.py --units "$(10)" --units-label "$(11)" \
  $(8)/synth.log $(4) $(8) $(8)/$(1).v $(5)
endef
SYNTH_THREADS ?= $(JOBS)

# Place and route
# $(call PNR_FLOW,flow folder,config,cores,log,design) runs the stock flow to GDS with laypnr in place of
# openroad. make's -o keeps the flow from making the netlist and its SDC again, because the netlist of
# make synth stands in the results folder already.
PNR_EXE := $(shell command -v laypnr)
define PNR_FLOW
[ -n "$(PNR_EXE)" ] || { echo "pnr: laypnr is not on PATH"; exit 1; }; \
results=$(abspath $(1))/results/asap7/$(5)/base; \
MAKEFLAGS= $(MAKE) -C $(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(2)) WORK_HOME=$(abspath $(1)) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(3) -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc > $(4) 2>&1
endef

# Gate-level simulation
# $(call SIM_NETLIST_RUN,file lists,top,seed,plusargs) runs from X with the cells' timing off
SIM_NETLIST_RUN = $(call SIM_RUN,$(1),$(2),$(3),-nospecify $(4))

# Equivalence of a netlist with the RTL
# $(call EQUIV_NETLIST,top,file list,netlist,liberty files,stages folder,folder,threads,defines,macro liberty files)
# The macros stay library cells on both sides, so they are compared at their pins.
# The checker refuses inputs in its working folder and paths through links, so the reference,
# the netlist and the stages of synthesis are copied one folder below it. Only exit status 0 is a
# proof; 1 is a difference and 2 no answer.
define EQUIV_NETLIST
rm -rf $(6)/in && mkdir -p $(6)/in && \
gatesyn ref --top $(1) $(addprefix -D ,$(8)) $(addprefix --lib ,$(9)) -F $(2) -o $(6)/in/ref.v --findings $(6)/ref_findings.txt > $(6)/ref.log 2>&1 || \
  { tail -n 20 $(6)/ref.log; echo "eqcheck: no reference, see $(6)/ref.log"; exit 1; }; \
cp $(3) $(6)/in/netlist.v && cp -r $(5) $(6)/in/stages && mkdir $(6)/in/libs && \
for lib in $(4) $(9); do \
  case $$lib in *.gz) gunzip -c $$lib > $(6)/in/libs/$$(basename $$lib .gz);; *) cp $$lib $(6)/in/libs/;; esac; \
done && \
{ \
  echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: $(1)"; \
  echo "verilog_design2_top: $(1)"; \
  libs=$$(cd $(6) && printf "'%s', " in/libs/*); echo "liberty_files: [$${libs%, }]"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: [clk]"; \
  echo "hints: ['in/stages']"; \
  echo "threads: $(7)"; \
  echo "budget_wall_s: $(EQUIV_BUDGET)"; \
  echo "report_json: report.json"; \
  echo "log_file: eqcheck.log"; \
} > $(6)/job.yaml && \
(cd $(6) && eqcheck --config job.yaml > run.log 2>&1; echo $$? > status); \
status=$$(cat $(6)/status); tail -n 5 $(6)/run.log; \
case $$status in \
  0) echo "eqcheck: the netlist is equivalent to the RTL";; \
  1) echo "eqcheck: FAILED, the netlist differs from the RTL, see $(6)/run.log"; exit 1;; \
  2) echo "eqcheck: FAILED, no answer within the budget, see $(6)/run.log"; exit 1;; \
  *) echo "eqcheck: FAILED, exit status $$status, see $(6)/run.log"; exit 1;; \
esac
endef
EQUIV_BUDGET ?= 3600
