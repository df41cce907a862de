# upstream port at gen 2x2, each test on both builds
DV_TOP_X2_TESTS := top_x2_credit_letters top_x2_credit_faults top_x2_window14 top_x2_window_g2 top_x2_lbad_replay \
	top_x2_tp_burst top_x2_mode_change top_x2_resets top_x2_gen1x2 top_x2_targets
TESTS += $(DV_TOP_X2_TESTS)
LATE_TESTS += $(DV_TOP_X2_TESTS)
$(foreach test,$(DV_TOP_X2_TESTS),$(eval $(call lnh_top_both,$(test))))

# PM_LC_TIMER and PM_ENTRY_TIMER at full length, outside make test
.PHONY: test-long-x2
test-long-x2: $(DV_TOP_BUILD)/small/sim $(DV_TOP_BUILD)/large/sim
	@status=0; \
	for build in small large; do \
		$(DV_TOP_BUILD)/$$build/sim +name=top_x2_pm_timers_long_$$build +test=top_x2_pm_timers $(DV_TOP_RUN) \
			$(call cov_file,top_x2_pm_timers_long_$$build) || status=1; \
	done; \
	exit $$status
