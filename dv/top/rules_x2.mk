# upstream port at gen 2x2, each test on both builds
DV_TOP_X2_TESTS := top_x2_credit_letters top_x2_credit_faults top_x2_window14 top_x2_window_g2 top_x2_lbad_replay \
	top_x2_tp_burst top_x2_mode_change top_x2_resets top_x2_gen1x2 top_x2_targets
TESTS += $(DV_TOP_X2_TESTS)
LATE_TESTS += $(DV_TOP_X2_TESTS)
$(foreach test,$(DV_TOP_X2_TESTS),$(eval $(call lnh_top_both,$(test))))

# PM_LC_TIMER and PM_ENTRY_TIMER, top_x2_cut_stress and top_x2_cut_idle at full length, outside make test
.PHONY: test-long-x2
test-long-x2: $(DV_TOP_BUILD)/small/sim $(DV_TOP_BUILD)/large/sim
	@status=0; \
	for build in small large; do \
		$(DV_TOP_BUILD)/$$build/sim +name=top_x2_pm_timers_long_$$build +test=top_x2_pm_timers $(DV_TOP_RUN) \
			$(call cov_file,top_x2_pm_timers_long_$$build) || status=1; \
		$(DV_TOP_BUILD)/$$build/sim +name=top_x2_cut_stress_long_$$build +test=top_cut_stress +up_mode=2x2 \
			$(DV_TOP_RUN) $(call cov_file,top_x2_cut_stress_long_$$build) || status=1; \
		$(DV_TOP_BUILD)/$$build/sim +name=top_x2_cut_idle_long_$$build +test=top_cut_stress +up_mode=2x2 +idle_us=1 \
			$(DV_TOP_RUN) $(call cov_file,top_x2_cut_idle_long_$$build) || status=1; \
	done; \
	exit $$status

# the cut-through stress, slow-egress and pool ECC tests with port 0 at gen 2x2, on the binaries of their own tests
DV_TOP_X2_LOAD := cut_replay ecc_load ecc_tail txecc itpecc
TESTS += $(DV_TOP_X2_LOAD:%=top_x2_%) top_x2_cut_stress top_x2_cut_idle top_x2_slow_egress
$(foreach test,$(DV_TOP_X2_LOAD),$(eval $(call lnh_top_both,top_x2_$(test),top_$(test),+up_mode=2x2)))
$(eval $(call lnh_top_both,top_x2_cut_stress,top_cut_stress,+up_mode=2x2 +count=$(CUT_STRESS_COUNT)))
$(eval $(call lnh_top_both,top_x2_cut_idle,top_cut_stress,+up_mode=2x2 +idle_us=1 +count=$(CUT_STRESS_COUNT)))

.PHONY: test-top_x2_slow_egress
test-top_x2_slow_egress: $(DV_TOP_BUILD)/small/sim
	@$< +name=top_x2_slow_egress +test=top_slow_egress +up_mode=2x2 $(DV_TOP_RUN) $(call cov_file,top_x2_slow_egress)

$(RESULTS)/top_x2_slow_egress.rc: $(DV_TOP_BUILD)/small/sim

# a core reset while port 0 reports Gen 1x2, on the small build
TESTS += top_x2_gen1x2_reset
LATE_TESTS += top_x2_gen1x2_reset
$(eval $(call lnh_top_test,top_x2_gen1x2_reset,small))
