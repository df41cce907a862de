SHELL := /bin/bash
.DEFAULT_GOAL := ci

BUILD_DIR ?= build
RTL_DIR ?= rtl
TEST_BUILD ?= $(BUILD_DIR)/test
RESULTS := $(BUILD_DIR)/results
CHECKS := $(BUILD_DIR)/checks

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

# Every testbench build compiles the Verilator runtime library again, so ccache keeps one copy of it
# per build folder. Without ccache the builds are only slower.
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache

VERILATOR_TEST := $(VERILATOR) --binary --timing --assert -j 1 -Wno-fatal lint/verilator.vlt
# unit testbenches run for seconds, so their C++ is one file built without optimization
VERILATOR_UNIT := --output-split 0 -MAKEFLAGS OPT_FAST=-O0

# Every testbench is built with coverage, and every run writes its own data file, so that make ci gives the
# coverage figures from its own runs. Mutant runs, on a schemata or on a copy of rtl/, leave it out, because
# their data must never reach the merge and only slows them down.
COV_DATA := $(TEST_BUILD)/coverage
COVERAGE ?= $(if $(MUTANT_ARGS)$(filter-out rtl,$(RTL_DIR)),,yes)
COV_FLAGS := $(if $(COVERAGE),--coverage-line --coverage-user dv/coverage/testbench.vlt)
cov_file = $(if $(COVERAGE),+verilator+coverage+file+$(COV_DATA)/$(1).dat)
# a run stops with an error when it cannot write its data, so the folder is made for make test-NAME too
$(if $(COVERAGE),$(shell mkdir -p $(COV_DATA)))

# $(call lnh_verilator_test,name,top module,sources,extra verilator flags,run arguments)
define lnh_verilator_test
$(TEST_BUILD)/$(1)/sim: $(3) lint/verilator.vlt
	@mkdir -p $(TEST_BUILD)/$(1)
	@$(VERILATOR_TEST) $(VERILATOR_UNIT) $(COV_FLAGS) $(4) --top-module $(2) --Mdir $(TEST_BUILD)/$(1) -o sim $(3) \
		> $(TEST_BUILD)/$(1)/build.log 2>&1 \
		|| { echo "FAIL $(1): build error, see $(TEST_BUILD)/$(1)/build.log"; exit 1; }

.PHONY: test-$(1)
test-$(1): $(TEST_BUILD)/$(1)/sim
	@$(TEST_BUILD)/$(1)/sim +name=$(1) +verilator+quiet $(5) $(MUTANT_ARGS) $(call cov_file,$(1))

$(RESULTS)/$(1).rc: $(TEST_BUILD)/$(1)/sim

endef

# A test's result depends on the binaries that its rules name, so that a binary shared by several tests
# is built once, before any of them runs. LONG_BUILDS are started ahead of everything else.
TESTS :=
LONG_BUILDS :=
LATE_TESTS =
-include dv/*/rules.mk
-include syn/rules.mk
-include formal/rules.mk

.PHONY: ci lint test elab model coverage formal mutants synth pnr

# every step of ci shares one job pool, so that short jobs fill in beside the long builds
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_DIR := $(BUILD_DIR)/mutant_results
MUTANT_IDS = $(shell awk -F'\t' '$$1 ~ /^M[0-9]+$$/ { print $$1 }' $(MUTANT_TABLE))
CHECK_STEPS := $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))
# make takes its goals in one pass and passes over a goal whose prerequisites are not ready, coming back
# to it only after the last goal has started. The tests that wait for LONG_BUILDS are therefore listed
# after the others, the longest first. The mutant groups run their rows one after another and the formal
# jobs take up to a few minutes each, so both start ahead of the tests, to leave short jobs for the end.
TEST_ORDER = $(filter-out $(LATE_TESTS),$(TESTS)) $(filter $(TESTS),$(LATE_TESTS))

ci:
	@test -n "$(strip $(TESTS))" || { echo "FAIL test: no tests registered"; exit 1; }
	@test -n "$(strip $(MUTANT_IDS))" || { echo "FAIL mutants: the table has no rows"; exit 1; }
	@test -n "$(strip $(FORMAL_JOBS))" || { echo "FAIL formal: no jobs registered"; exit 1; }
	@rm -rf $(RESULTS) $(CHECKS) $(MUTANT_DIR) $(COV_DATA) $(FORMAL_JOBS:%=$(FORMAL_DIR)/%.line)
	@mkdir -p $(RESULTS) $(CHECKS) $(MUTANT_DIR) $(COV_DATA)
	-@$(MAKE) --no-print-directory -k $(LONG_BUILDS) $(MUTANT_GOALS) $(FORMAL_ORDER:%=$(FORMAL_DIR)/%.line) \
		$(TEST_ORDER:%=$(RESULTS)/%.rc) $(CHECK_STEPS:%=$(CHECKS)/%.rc)
	@status=0; \
	$(MAKE) --no-print-directory check-report || status=1; \
	dv/summarize.sh $(RESULTS) dv/known_failing.txt $(TESTS) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	$(MAKE) --no-print-directory formal-report || status=1; \
	$(MAKE) --no-print-directory mutant-report || status=1; \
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

$(CHECKS)/%.rc:
	@$(MAKE) --no-print-directory $* > $(CHECKS)/$*.log 2>&1; echo $$? > $@

# a step passes with a zero exit and its own PASS line
.PHONY: check-report
check-report:
	@status=0; \
	for step in $(CHECK_STEPS); do \
		if [ "$$(cat $(CHECKS)/$$step.rc 2> /dev/null)" = 0 ] && grep -qx "PASS $$step" $(CHECKS)/$$step.log; then \
			echo "PASS $$step"; \
		else \
			echo "FAIL $$step: exit status $$(cat $(CHECKS)/$$step.rc 2> /dev/null || echo missing), see $(CHECKS)/$$step.log"; \
			tail -n 20 $(CHECKS)/$$step.log 2> /dev/null | sed 's/^/    /'; \
			status=1; \
		fi; \
	done; \
	exit $$status

# tests
test:
	@test -n "$(strip $(TESTS))" || { echo "FAIL test: no tests registered"; exit 1; }
	@rm -rf $(RESULTS) $(COV_DATA)
	@mkdir -p $(RESULTS) $(COV_DATA)
	-@$(MAKE) --no-print-directory -k $(LONG_BUILDS) $(TEST_ORDER:%=$(RESULTS)/%.rc)
	@dv/summarize.sh $(RESULTS) dv/known_failing.txt $(TESTS)

# A run that stops advancing simulation time never reaches its cycle watchdog, so each test is also
# stopped after TEST_TIMEOUT seconds and then fails.
TEST_TIMEOUT ?= 1800

$(RESULTS)/%.rc:
	@timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory test-$* > $(RESULTS)/$*.log 2>&1; status=$$?; \
	if [ $$status = 124 ]; then echo "FAIL $*: stopped after $(TEST_TIMEOUT) s without a result" >> $(RESULTS)/$*.log; fi; \
	echo $$status > $@

# Rumur models, outside CI
# model: dv/rumur/rules.mk

# Rows are run on one schemata build per group of tests (dv/mutants/schemata.py), and the rows that cannot
# be placed there on their own copies of rtl/. Tests that share a testbench binary share a group.
MUTANT_SHARED := deframer_directed+link_loopback rx_ack_directed+rx_ack_random \
	tx_replay_directed+tx_replay_random top_lgo_gate-small+top_lmp-small
MUTANT_COPY_IDS = $(eval MUTANT_COPY_IDS := $$(shell python3 dv/mutants/schemata.py $(MUTANT_TABLE) --copies))$(MUTANT_COPY_IDS)
MUTANT_TESTS = $(eval MUTANT_TESTS := $$(shell python3 dv/mutants/schemata.py $(MUTANT_TABLE) --tests))$(MUTANT_TESTS)
MUTANT_GROUPS = $(foreach group,$(MUTANT_SHARED),$(if $(filter $(subst +, ,$(group)),$(MUTANT_TESTS)),$(group))) \
	$(filter-out $(subst +, ,$(MUTANT_SHARED)),$(MUTANT_TESTS))
# the top-level group first, then the largest
MUTANT_GROUP_ORDER = $(filter top_%,$(MUTANT_GROUPS)) $(filter buf_% hubctl_% lpm deframer_%,$(MUTANT_GROUPS)) \
	$(filter-out top_% buf_% hubctl_% lpm deframer_%,$(MUTANT_GROUPS))
MUTANT_GOALS = $(MUTANT_GROUP_ORDER:%=$(MUTANT_DIR)/%.group) $(MUTANT_COPY_IDS:%=$(MUTANT_DIR)/%.rc)

mutants:
	@test -n "$(strip $(MUTANT_IDS))" || { echo "FAIL mutants: the table has no rows"; exit 1; }
	@rm -rf $(MUTANT_DIR)
	@mkdir -p $(MUTANT_DIR)
	-@$(MAKE) --no-print-directory -k $(MUTANT_GOALS)
	@$(MAKE) --no-print-directory mutant-report

# every row on its own copy, as the check of the schemata
.PHONY: mutants-copies
mutants-copies:
	@test -n "$(strip $(MUTANT_IDS))" || { echo "FAIL mutants: the table has no rows"; exit 1; }
	@rm -rf $(MUTANT_DIR)
	@mkdir -p $(MUTANT_DIR)
	-@$(MAKE) --no-print-directory -k $(MUTANT_IDS:%=$(MUTANT_DIR)/%.rc)
	@$(MAKE) --no-print-directory mutant-report

$(MUTANT_DIR)/%.group:
	+@MUTANT_SCRATCH=$(BUILD_DIR)/mutants MUTANT_TABLE=$(MUTANT_TABLE) dv/mutants/schemata.sh $(MUTANT_DIR) \
		$(subst +, ,$*) > $@ 2>&1

$(MUTANT_DIR)/%.rc:
	+@MUTANT_SCRATCH=$(BUILD_DIR)/mutants MUTANT_TABLE=$(MUTANT_TABLE) dv/mutants/run.sh $* \
		> $(MUTANT_DIR)/$*.log 2>&1; echo $$? > $@

.PHONY: mutant-report
mutant-report:
	@status=0; missing=0; \
	cat $(MUTANT_DIR)/*.group 2> /dev/null; \
	for id in $(MUTANT_IDS); do \
		if [ -f $(MUTANT_DIR)/$$id.log ]; then grep -vE '^[0-9]+ killed, ' $(MUTANT_DIR)/$$id.log; \
		else echo "NO-RESULT $$id"; missing=$$((missing + 1)); fi; \
		[ "$$(cat $(MUTANT_DIR)/$$id.rc 2> /dev/null)" = 0 ] || status=1; \
	done; \
	logs=$$(for id in $(MUTANT_IDS); do echo $(MUTANT_DIR)/$$id.log; done); \
	echo "$$(cat $$logs 2> /dev/null | grep -c '^KILLED ') killed," \
		"$$(cat $$logs 2> /dev/null | grep -c 'SURVIVED .*(proved equivalent') equivalent," \
		"$$(cat $$logs 2> /dev/null | grep -c 'SURVIVED .*(waived)') waived," \
		"$$(cat $$logs 2> /dev/null | grep -c '^KNOWN-SURVIVED ') open," \
		"$$(cat $$logs 2> /dev/null | grep -E '^SURVIVED ' | grep -vc '(proved equivalent\|(waived)') survived," \
		"$$(( $$(cat $$logs 2> /dev/null | grep -cE '^(NO-BUILD|TIMEOUT|LINE-GONE) ') + missing )) did not run"; \
	if [ $$status = 0 ]; then echo "PASS mutants"; else echo "FAIL mutants"; fi; \
	exit $$status

# Every proof of dv/mutants/equivalent.txt and every job in dv/mutants/equiv, outside CI. A row without a proof
# file fails, and so does a job whose row is in none of equivalent.txt, waived.txt and open.txt.
MUTANT_PROOF_DIR := $(BUILD_DIR)/mutant_proofs
MUTANT_PROOF_IDS = $(sort $(shell awk '$$1 ~ /^M[0-9]+$$/ { print $$1 }' dv/mutants/equivalent.txt) \
	$(shell ls dv/mutants/equiv | sed -nE 's/^(M[0-9]+)(_[^.]*)?[.](sby|eqy)$$/\1/p'))

.PHONY: mutant-proofs
mutant-proofs:
	@test -n "$(strip $(MUTANT_PROOF_IDS))" || { echo "FAIL mutant-proofs: no rows and no proof files"; exit 1; }
	@rm -rf $(MUTANT_PROOF_DIR)
	@mkdir -p $(MUTANT_PROOF_DIR)
	-@$(MAKE) --no-print-directory -k $(MUTANT_PROOF_IDS:%=$(MUTANT_PROOF_DIR)/%.log)
	@passed=0; failed=0; \
	for id in $(MUTANT_PROOF_IDS); do \
		line=$$(tail -n 1 $(MUTANT_PROOF_DIR)/$$id.log 2> /dev/null); \
		if [[ $$line == "PASS $$id "* ]]; then passed=$$((passed + 1)); \
		else failed=$$((failed + 1)); [[ $$line == "FAIL $$id"* ]] || line="FAIL $$id: no result, see $(MUTANT_PROOF_DIR)/$$id.log"; fi; \
		echo "$$line"; \
	done; \
	unread=$$(awk 'NF && $$1 !~ /^(#|M[0-9]+$$)/ { printf " %d", NR }' dv/mutants/equivalent.txt); \
	if [ -n "$$unread" ]; then echo "FAIL equivalent.txt: no row id on line$$unread"; failed=$$((failed + 1)); fi; \
	echo "$$passed proofs passed, $$failed failed"; \
	if [ $$failed = 0 ]; then echo "PASS mutant-proofs"; else echo "FAIL mutant-proofs"; exit 1; fi

$(MUTANT_PROOF_DIR)/%.log:
	+@dv/mutants/equiv/prove.sh $* > $@ 2>&1

.PHONY: clean
clean:
	rm -rf $(BUILD_DIR)
