SHELL := /bin/bash
.DEFAULT_GOAL := ci

BUILD_DIR ?= build
RTL_DIR ?= rtl
TEST_BUILD ?= $(BUILD_DIR)/test
RESULTS := $(BUILD_DIR)/results

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

BUILDS ?= small large
LIST_small ?= $(RTL_DIR)/lnh_small.f
TOP_small ?= lnh_hub_small
LIST_large ?= $(RTL_DIR)/lnh_large.f
TOP_large ?= lnh_hub_large

VERILATOR_LINT := $(VERILATOR) -Wall --lint-only lint/verilator.vlt
SLANG_LINT := $(SLANG) --error-limit=50 -Werror
SLANG_DRIVERS := $(SLANG) --error-limit=50 -DLNH_NO_SVA -DSYNTHESIS \
	-Werror=unassigned-variable -Werror=undriven-port -Werror=empty-input-connection

VERILATOR_TEST := $(VERILATOR) --binary --timing --assert -j 1 -Wno-fatal lint/verilator.vlt
# unit testbenches run for seconds, so their C++ is built without optimization to save build time
VERILATOR_UNIT := -MAKEFLAGS OPT_FAST=-O0

# $(call lnh_verilator_test,name,top module,sources,extra verilator flags,run arguments)
define lnh_verilator_test
$(TEST_BUILD)/$(1)/sim: $(3) lint/verilator.vlt
	@mkdir -p $(TEST_BUILD)/$(1)
	@$(VERILATOR_TEST) $(VERILATOR_UNIT) $(4) --top-module $(2) --Mdir $(TEST_BUILD)/$(1) -o sim $(3) \
		> $(TEST_BUILD)/$(1)/build.log 2>&1 \
		|| { echo "FAIL $(1): build error, see $(TEST_BUILD)/$(1)/build.log"; exit 1; }

.PHONY: test-$(1)
test-$(1): $(TEST_BUILD)/$(1)/sim
	@$(TEST_BUILD)/$(1)/sim +name=$(1) +verilator+quiet $(5)
endef

TESTS :=
# binaries shared by several tests are built before the tests start, so that no two tests build one at once
TEST_BINARIES :=
-include dv/*/rules.mk
-include syn/rules.mk
-include formal/rules.mk

.PHONY: ci lint test elab model coverage formal mutants synth pnr

ci:
	@status=0; \
	$(MAKE) --no-print-directory lint || status=1; \
	$(MAKE) --no-print-directory test || status=1; \
	$(MAKE) --no-print-directory elab || status=1; \
	$(MAKE) --no-print-directory mutants || status=1; \
	exit $$status

# lint
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@test -f "$(LIST_$*)" || { echo "FAIL lint-$*: file list $(LIST_$*) is missing"; exit 1; }
	$(VERILATOR_LINT) -F $(LIST_$*) --top-module $(TOP_$*)
	$(SLANG_LINT) -F $(LIST_$*) --top $(TOP_$*)
	@echo "PASS lint-$*"

# elaboration checks
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@test -f "$(LIST_$*)" || { echo "FAIL elab-$*: file list $(LIST_$*) is missing"; exit 1; }
	@mkdir -p $(BUILD_DIR)/elab
	$(SLANG_DRIVERS) -F $(LIST_$*) --top $(TOP_$*)
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log \
		-p "read_slang -DLNH_NO_SVA -DSYNTHESIS -F $(LIST_$*) --top $(TOP_$*); hierarchy -top $(TOP_$*); script lint/elab.ys"
	@echo "PASS elab-$*"

# tests
test:
	@test -n "$(strip $(TESTS))" || { echo "FAIL test: no tests registered"; exit 1; }
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)
	-@$(MAKE) --no-print-directory -k $(TEST_BINARIES) > $(RESULTS)/binaries.log 2>&1
	-@$(MAKE) --no-print-directory -k $(addprefix $(RESULTS)/,$(addsuffix .rc,$(TESTS)))
	@dv/summarize.sh $(RESULTS) dv/known_failing.txt $(TESTS)

$(RESULTS)/%.rc:
	@$(MAKE) --no-print-directory test-$* > $(RESULTS)/$*.log 2>&1; echo $$? > $@

# Rumur models, outside CI
# model: dv/rumur/rules.mk

# each mutant builds its own copy, so several run at once
MUTANT_JOBS ?= 4
MUTANT_DIR := $(BUILD_DIR)/mutant_results

mutants:
	@ids=$$(awk -F'\t' '$$1 ~ /^M[0-9]+$$/ { print $$1 }' $${MUTANT_TABLE:-dv/mutants/mutants.tsv}); \
	test -n "$$ids" || { echo "FAIL mutants: the table has no rows"; exit 1; }; \
	rm -rf $(MUTANT_DIR); mkdir -p $(MUTANT_DIR); \
	printf '%s\n' $$ids | xargs -P $(MUTANT_JOBS) -I{} sh -c \
		'dv/mutants/run.sh {} > $(MUTANT_DIR)/{}.log 2>&1; echo $$? > $(MUTANT_DIR)/{}.rc'; \
	status=0; \
	for id in $$ids; do \
		grep -vE '^[0-9]+ killed, ' $(MUTANT_DIR)/$$id.log; \
		[ "$$(cat $(MUTANT_DIR)/$$id.rc 2> /dev/null)" = 0 ] || status=1; \
	done; \
	if [ $$status = 0 ]; then echo "PASS mutants"; else echo "FAIL mutants"; fi; \
	exit $$status

.PHONY: clean
clean:
	rm -rf $(BUILD_DIR)
