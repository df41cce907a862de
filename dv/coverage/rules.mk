COV_DIR := $(BUILD_DIR)/coverage
COV_LINE_TARGET := 98
COV_BRANCH_TARGET := 95
COV_EXCLUSIONS := dv/coverage/exclusions.txt

# The required corner cases, which no exclusion may name
COV_PROTECTED_BINS := __vlAnonCG_cg_lbad_replay.* lnh_tx_replay_tb_replay_cg.* \
	__vlAnonCG_cg_lgood_wrap.*wrap_15_0* lnh_tx_replay_tb_wrap_cg.*wrap_15_0* \
	*copies*disagree* __vlAnonCG_cg_length_hit.* lnh_link_tb_replica_cg.*length_hit_replica_intact \
	__vlAnonCG_cg_u2_forward.*

# tests of no RTL, which are built without coverage
COV_NO_DATA := top_models_loopback regs_header

# The data files of a test, one per run. A test with more than one run lists them in cov_runs_NAME beside
# its rules, and a test with one run writes NAME.dat.
cov_runs = $(or $(cov_runs_$(1)),$(1))
COV_ENTRIES = $(foreach test,$(filter-out $(COV_NO_DATA),$(TESTS)),$(foreach run,$(call cov_runs,$(test)),$(test):$(run)))

# the runs of make test, then the merge
.PHONY: coverage coverage-report
coverage:
	@test -n "$(strip $(TESTS))" || { echo "FAIL coverage: no tests registered"; exit 1; }
	@rm -rf $(RESULTS) $(COV_DATA)
	@mkdir -p $(RESULTS) $(COV_DATA)
	-@$(MAKE) --no-print-directory -k $(LONG_BUILDS) $(TEST_ORDER:%=$(RESULTS)/%.rc)
	@$(MAKE) --no-print-directory coverage-report

# A run counts only when its test passed, as dv/summarize.sh decides. A failing test stops at $fatal or
# is left out, so a test of dv/known_failing.txt that fails gives no data and the others fail coverage.
coverage-report:
	@command -v $(VERILATOR) > /dev/null || { echo "FAIL coverage: $(VERILATOR) is not installed"; exit 1; }
	@test -n "$(COVERAGE)" || { echo "FAIL coverage: the testbenches were built without coverage"; exit 1; }
	@rm -rf $(COV_DIR)/merge
	@mkdir -p $(COV_DIR)/merge
	@failed=; data=; \
	for entry in $(COV_ENTRIES); do \
		test=$${entry%%:*}; run=$${entry#*:}; log=$(RESULTS)/$$test.log; \
		if [ "$$(cat $(RESULTS)/$$test.rc 2> /dev/null)" = 0 ] && grep -qx "PASS $$test" $$log \
			&& ! grep -qE "^FAIL $$test(:|$$)" $$log; then \
			if [ -s $(COV_DATA)/$$run.dat ]; then data="$$data $(COV_DATA)/$$run.dat"; \
			else echo "FAIL $$run: $$test passed but wrote no $(COV_DATA)/$$run.dat"; failed="$$failed $$run"; fi; \
		elif grep -q "^$$test[[:space:]]" dv/known_failing.txt; then \
			echo "KNOWN-FAIL $$run: $$test is listed in dv/known_failing.txt, no coverage data, see $$log"; \
			echo "$$run" >> $(COV_DIR)/merge/known_failing.txt; \
		else \
			echo "FAIL $$run: $$test did not pass, see $$log"; failed="$$failed $$run"; \
		fi; \
	done; \
	printf '%s\n' $(foreach entry,$(COV_ENTRIES),$(lastword $(subst :, ,$(entry)))) > $(COV_DIR)/merge/runs.txt; \
	FAILED_RUNS="$${failed# }" PROTECTED_BINS='$(COV_PROTECTED_BINS)' dv/coverage/report.sh $(COV_DIR)/merge \
		$(COV_EXCLUSIONS) $(COV_LINE_TARGET) $(COV_BRANCH_TARGET) $$data
