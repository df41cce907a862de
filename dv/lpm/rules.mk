TESTS += lpm

LPM_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/common/lnh_tick_timer.sv $(RTL_DIR)/link/lnh_lpm.sv dv/lpm/lnh_lpm_tb.sv

$(eval $(call lnh_verilator_test,lpm_downstream,lnh_lpm_tb,$(LPM_SRC),-GUPSTREAM=0 -GSEED=101))
$(eval $(call lnh_verilator_test,lpm_upstream,lnh_lpm_tb,$(LPM_SRC),-GUPSTREAM=1 -GSEED=102))

# both port kinds, one result line
cov_runs_lpm := lpm_downstream lpm_upstream
$(RESULTS)/lpm.rc: $(TEST_BUILD)/lpm_downstream/sim $(TEST_BUILD)/lpm_upstream/sim
.PHONY: test-lpm
test-lpm: $(TEST_BUILD)/lpm_downstream/sim $(TEST_BUILD)/lpm_upstream/sim
	@status=0; for kind in downstream upstream; do \
		$(TEST_BUILD)/lpm_$$kind/sim +name=lpm_$$kind +verilator+quiet $(MUTANT_ARGS) \
			$(call cov_file,lpm_$$kind) > $(TEST_BUILD)/lpm_$$kind/run.log 2>&1 \
			&& grep -qx "PASS lpm_$$kind" $(TEST_BUILD)/lpm_$$kind/run.log \
			|| { status=1; echo "$$kind: $$(grep -m1 -E '^FAIL|%Error' $(TEST_BUILD)/lpm_$$kind/run.log)"; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS lpm"; else echo "FAIL lpm: a port kind failed, see $(TEST_BUILD)/lpm_*/run.log"; fi; \
	exit $$status
