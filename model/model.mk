# Protocol models of the L1 data memory controller, outside CI

.PHONY: model-fault

MODEL_DIR := $(BUILD)/model
MODELS := l1d_messages l1d_pipeline
MODEL_TIMEOUT ?= 300
MODEL_CC ?= cc
MODEL_CFLAGS := -std=gnu11 -O2 -mcx16
RUMUR ?= rumur
# Checker threads, 0 for every hardware thread
MODEL_THREADS ?= 0
RUMUR_FLAGS := --deadlock-detection stuck --pack-state off --colour off --threads $(MODEL_THREADS)

# Fail unless the checker and a C compiler are installed
define model_tools
command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found, install the Debian package rumur"; exit 1; }; \
command -v $(MODEL_CC) > /dev/null || { echo "model: C compiler $(MODEL_CC) not found"; exit 1; }
endef

# Generate, compile and run one model: $(call model_run,source,run prefix)
define model_run
rm -f $(2) $(2).c $(2).rc $(2).log; \
$(RUMUR) $(RUMUR_FLAGS) --output $(2).c $(1) > $(2).gen.log 2>&1 || { echo "fail: generation, see $(2).gen.log"; exit 0; }; \
$(MODEL_CC) $(MODEL_CFLAGS) -o $(2) $(2).c -lpthread > $(2).cc.log 2>&1 || { echo "fail: compile, see $(2).cc.log"; exit 0; }; \
timeout -k 10 $(MODEL_TIMEOUT) $(2) > $(2).log 2>&1; echo $$? > $(2).rc
endef

# Classify a finished run: pass only with exit status 0, the verifier's clean status and every cover hit
define model_judge
status=$$(cat $(1).rc); \
if [ "$$status" = 124 ] || [ "$$status" = 137 ]; then echo "fail: time-out after $(MODEL_TIMEOUT) s"; \
elif grep -q -E 'error trace|violated' $(1).log; then echo "fail: $$(grep -m 1 -A 2 -E 'error trace|violated' $(1).log | grep -v -E '^\s*$$|error trace' | head -n 1 | sed 's/^\s*//')"; \
elif grep -q 'not hit' $(1).log; then echo "fail: $$(grep -m 1 'not hit' $(1).log | sed 's/^\s*//')"; \
elif [ "$$status" != 0 ]; then echo "fail: exit status $$status"; \
elif ! grep -q 'No error found' $(1).log; then echo "fail: no final status in $(1).log"; \
elif grep -q 'trying to prove remaining liveness' $(1).log && ! grep -q -E '^\s*No error found' $(1).log; then echo "fail: liveness undecided"; \
else echo "pass, $$(grep -o -E '[0-9]+ states' $(1).log | tail -n 1)"; fi
endef

$(MODEL_DIR)/%.result: model/%.m FORCE
	@$(call model_tools)
	@mkdir -p $(@D)
	@echo "[model] $*: generating, compiling and checking, at most $(MODEL_TIMEOUT) s"
	@start=$$(date +%s); \
	( $(call model_run,$<,$(MODEL_DIR)/$*) ); \
	if [ -f $(MODEL_DIR)/$*.rc ]; then \
	  $(call model_judge,$(MODEL_DIR)/$*); \
	else echo "fail: see $(MODEL_DIR)/$*.gen.log and $(MODEL_DIR)/$*.cc.log"; fi > $@; \
	echo "[model] $*: $$(cat $@), $$(( $$(date +%s) - start )) s, log in $(MODEL_DIR)/$*.log"

model: $(foreach name,$(MODELS),$(MODEL_DIR)/$(name).result)
	@status=0; \
	for name in $(MODELS); do \
	  grep -h '^\s*cover' $(MODEL_DIR)/$$name.log | sed "s/^\s*/[model] $$name: /"; \
	  case "$$(cat $(MODEL_DIR)/$$name.result)" in pass*) ;; *) status=1;; esac; \
	done; \
	if [ $$status = 0 ]; then echo "model: clean"; else echo "model: failures above"; fi; \
	exit $$status

# Run a model with one faulty rule switched on in a copy, and pass only if the checker catches it:
# make model-fault FAULT=KIND_RANKED, or FAULT=HELD_ENTRIES=1
FAULT ?=
fault_name = $(firstword $(subst =, ,$(FAULT)))
fault_value = $(or $(word 2,$(subst =, ,$(FAULT))),true)
fault_model = $(firstword $(foreach name,$(MODELS),$(if $(shell grep -l -E '^\s*$(fault_name):' model/$(name).m 2>/dev/null),$(name))))

model-fault: FORCE
	@$(call model_tools)
	@[ -n "$(FAULT)" ] || { echo "model-fault: set FAULT to a constant of model/*.m"; exit 1; }
	@[ -n "$(fault_model)" ] || { echo "model-fault: no model declares $(fault_name)"; exit 1; }
	@mkdir -p $(MODEL_DIR)/fault
	@run=$(MODEL_DIR)/fault/$(fault_name); \
	sed -E 's/^(\s*$(fault_name):).*;/\1 $(fault_value);/' model/$(fault_model).m > $$run.m; \
	if cmp -s model/$(fault_model).m $$run.m; then echo "model-fault: $(fault_name) is already $(fault_value)"; exit 1; fi; \
	echo "[model] $(fault_model) with $(fault_name) = $(fault_value), log in $$run.log"; \
	( $(call model_run,$$run.m,$$run) ); \
	if [ -f $$run.rc ]; then result=$$($(call model_judge,$$run)); else result="fail: generation or compile"; fi; \
	case "$$result" in \
	  "fail: time-out"*|"fail: generation"*|"fail: compile"*|"fail: no final"*|pass*) echo "[model] not caught: $$result"; exit 1;; \
	  *) echo "[model] caught: $${result#fail: }";; \
	esac
