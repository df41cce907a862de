DV_TOP_DIR := dv/top
DV_TOP_BUILD := $(TEST_BUILD)/top
DV_TOP_SV := $(RTL_DIR)/pkg/lnh_pkg.sv $(DV_TOP_DIR)/lnh_tb_pkg.sv
DV_TOP_DEPS := $(DV_TOP_SV) $(wildcard $(DV_TOP_DIR)/*.svh) $(DV_TOP_DIR)/lnh_tb_top.sv lint/verilator.vlt
DV_TOP_FLAGS := --output-groups 0 -I$(DV_TOP_DIR) --x-assign unique --x-initial unique
DV_TOP_RUN := +verilator+rand+reset+2 +verilator+seed+7 $(MUTANT_ARGS)
CUT_STRESS_LONG := 100
# make test runs top_random at 120 transfers a round, and top_cut_stress, top_cut_idle and their runs with port 0
# at Gen 2x2 at five DPs a stream and phase. make test-long runs top_random at its default of 250 and the other
# three at ten.
RANDOM_COUNT := 120
CUT_STRESS_COUNT := 5

DV_TOP_TESTS := top_models_loopback top_smoke top_routing top_errors top_random top_reset top_defer top_perf \
	top_goodput top_slow_egress top_timers top_idle top_irq top_egress_down top_type2_wait top_cut_lines
TESTS += $(DV_TOP_TESTS)
LONG_BUILDS += $(DV_TOP_BUILD)/small/sim $(DV_TOP_BUILD)/large/sim
LATE_TESTS += top_random_lpm top_goodput_lpm top_random top_goodput top_ecc top_lgo_crossing top_lgo_gate top_lpm \
	top_timers $(filter top_%,$(TESTS))

# the reference model is plain C, so it is compiled apart from the C++ of the testbench
$(DV_TOP_BUILD)/lnh_ref.o: $(DV_TOP_DIR)/model/lnh_ref.c $(DV_TOP_DIR)/model/lnh_ref.h
	@mkdir -p $(DV_TOP_BUILD)
	@$(CC) -O2 -Wall -c -o $@ $<

$(DV_TOP_BUILD)/loop/sim: $(DV_TOP_DEPS) $(DV_TOP_DIR)/lnh_tb_loop.sv $(DV_TOP_BUILD)/lnh_ref.o
	@mkdir -p $(DV_TOP_BUILD)/loop
	@$(VERILATOR_TEST) $(VERILATOR_UNIT) $(DV_TOP_FLAGS) --top-module lnh_tb_loop --Mdir $(DV_TOP_BUILD)/loop -o sim \
		$(DV_TOP_SV) $(DV_TOP_DIR)/lnh_tb_loop.sv $(abspath $(DV_TOP_BUILD)/lnh_ref.o) \
		> $(DV_TOP_BUILD)/loop/build.log 2>&1 \
		|| { echo "FAIL top_models_loopback: build error, see $(DV_TOP_BUILD)/loop/build.log"; exit 1; }

# One testbench binary per build, shared by the tests. Its C++ files are compiled one by one in the job
# pool of make, at -O1. -O0 would build three times faster but run the tests about four times slower.
# make starts its goals in one pass and skips a goal whose prerequisites are still being made until
# every other goal has started, so this rule compiles its own copy of the reference model instead of
# naming it as a prerequisite.
DV_TOP_OPT := -O1

# Verilator writes the initial processes of lnh_tb_top (the test sequences, drivers and monitors) to files
# that hold nothing else. They are half of the C++ that would be optimized and two thirds of its compile
# time, but a few percent of the run time, so they are compiled with the slow files, without optimization.
# DV_TOP_TASKS_FAST=yes keeps them at DV_TOP_OPT.
DV_TOP_TASKS_FAST ?=
dv_top_classes = sed -n '/^VM_CLASSES_$(1) /,/^$$/s/^  *\(V[A-Za-z0-9_]*\).*/\1/p' Vlnh_tb_top_classes.mk

$(DV_TOP_BUILD)/%/sim: $(DV_TOP_DEPS) $(DV_TOP_DIR)/model/lnh_ref.c $(DV_TOP_DIR)/model/lnh_ref.h \
		$(wildcard $(RTL_DIR)/*.f $(RTL_DIR)/*/*.sv)
	@mkdir -p $(DV_TOP_BUILD)/$*
	@test -f "$(LIST_$*)" || { echo "FAIL lnh_tb_top $*: file list $(LIST_$*) is missing"; exit 1; }
	@$(CC) -O2 -Wall -c -o $(DV_TOP_BUILD)/$*/lnh_ref.o $(DV_TOP_DIR)/model/lnh_ref.c \
		|| { echo "FAIL lnh_tb_top $*: build error in the reference model"; exit 1; }
	@$(VERILATOR) --cc --exe --main --timing --assert -Wno-fatal lint/verilator.vlt $(DV_TOP_FLAGS) $(COV_FLAGS) \
		$(if $(filter large,$*),-DLNH_TB_LARGE) -F $(LIST_$*) --top-module lnh_tb_top --Mdir $(DV_TOP_BUILD)/$* -o sim \
		$(DV_TOP_DIR)/lnh_tb_pkg.sv $(DV_TOP_DIR)/lnh_tb_top.sv $(abspath $(DV_TOP_BUILD)/$*/lnh_ref.o) \
		> $(DV_TOP_BUILD)/$*/build.log 2>&1 \
		|| { echo "FAIL lnh_tb_top $*: build error, see $(DV_TOP_BUILD)/$*/build.log"; exit 1; }
	+@cd $(DV_TOP_BUILD)/$* && fast= && tasks= \
	&& for class in $$($(call dv_top_classes,FAST)); do \
		if [ -z "$(DV_TOP_TASKS_FAST)" ] && [[ $$class == Vlnh_tb_top_lnh_tb_top__[0-9]* ]] \
			&& awk '/^[A-Za-z].*\) \{$$/ { n++; if (/___eval_initial__/) k++ } END { exit !(n && n == k) }' $$class.cpp; \
		then tasks="$$tasks $$class"; else fast="$$fast $$class"; fi; \
	done \
	&& echo "initial processes compiled as slow files:$$tasks" >> build.log \
	&& $(MAKE) --no-print-directory -f Vlnh_tb_top.mk OPT_FAST=$(DV_TOP_OPT) VM_CLASSES_FAST="$$fast" \
		VM_CLASSES_SLOW="$$($(call dv_top_classes,SLOW))$$tasks" sim >> build.log 2>&1 \
		|| { echo "FAIL lnh_tb_top $*: build error, see $(DV_TOP_BUILD)/$*/build.log"; exit 1; }

.PHONY: test-top_models_loopback
test-top_models_loopback: $(DV_TOP_BUILD)/loop/sim
	@$< +name=top_models_loopback

$(RESULTS)/top_models_loopback.rc: $(DV_TOP_BUILD)/loop/sim

DV_TOP_SMALL_TESTS := top_smoke top_routing top_errors top_reset top_defer top_goodput \
	top_slow_egress top_timers top_idle top_irq top_egress_down top_cut_lines
DV_TOP_LARGE_TESTS := top_type2_wait

# $(call lnh_top_test,name,build)
define lnh_top_test
.PHONY: test-$(1)
test-$(1): $(DV_TOP_BUILD)/$(2)/sim
	@$$< +name=$(1) $(DV_TOP_RUN) $(call cov_file,$(1))

$(RESULTS)/$(1).rc: $(DV_TOP_BUILD)/$(2)/sim
endef
$(foreach test,$(DV_TOP_SMALL_TESTS),$(eval $(call lnh_top_test,$(test),small)))
$(foreach test,$(DV_TOP_LARGE_TESTS),$(eval $(call lnh_top_test,$(test),large)))

# both builds, one result line
cov_runs_top_random := top_random_small top_random_large
$(RESULTS)/top_random.rc: $(DV_TOP_BUILD)/small/sim $(DV_TOP_BUILD)/large/sim

.PHONY: test-top_random
test-top_random: $(DV_TOP_BUILD)/small/sim $(DV_TOP_BUILD)/large/sim
	@status=0; \
	for build in small large; do \
		$(DV_TOP_BUILD)/$$build/sim +name=top_random_$$build +test=top_random +seed=3 +count=$(RANDOM_COUNT) \
			$(DV_TOP_RUN) $(call cov_file,top_random_$$build) \
			> $(DV_TOP_BUILD)/top_random_$$build.log 2>&1 || status=1; \
		grep -qx "PASS top_random_$$build" $(DV_TOP_BUILD)/top_random_$$build.log || status=1; \
	done; \
	if [ $$status = 0 ]; then echo "PASS top_random"; else \
		reason=$$(grep -h -m1 "^FAIL" $(DV_TOP_BUILD)/top_random_small.log $(DV_TOP_BUILD)/top_random_large.log | head -1); \
		echo "FAIL top_random: $${reason:-no result line, see $(DV_TOP_BUILD)/top_random_*.log}"; exit 1; fi

# $(call lnh_top_both,name[,test,arguments]): the test on both builds, one result line
define lnh_top_both
cov_runs_$(1) := $(1)_small $(1)_large
$(RESULTS)/$(1).rc: $(DV_TOP_BUILD)/small/sim $(DV_TOP_BUILD)/large/sim

.PHONY: test-$(1)
test-$(1): $(DV_TOP_BUILD)/small/sim $(DV_TOP_BUILD)/large/sim
	@status=0; \
	for build in small large; do \
		$(DV_TOP_BUILD)/$$$$build/sim +name=$(1)_$$$$build +test=$(or $(2),$(1)) $(3) $(DV_TOP_RUN) \
			$(call cov_file,$(1)_$$$$build) \
			> $(DV_TOP_BUILD)/$(1)_$$$$build.log 2>&1 || status=1; \
		grep -qx "PASS $(1)_$$$$build" $(DV_TOP_BUILD)/$(1)_$$$$build.log || status=1; \
	done; \
	if [ $$$$status = 0 ]; then echo "PASS $(1)"; else \
		reason=$$$$(grep -h -m1 "^FAIL" $(DV_TOP_BUILD)/$(1)_small.log $(DV_TOP_BUILD)/$(1)_large.log | head -1); \
		echo "FAIL $(1): $$$${reason:-no result line, see $(DV_TOP_BUILD)/$(1)_*.log}"; exit 1; fi
endef

TESTS += top_itp top_stream top_wire_rate top_ecc
$(foreach test,top_itp top_stream top_ecc,$(eval $(call lnh_top_both,$(test))))
$(eval $(call lnh_top_test,top_wire_rate,large))

TESTS += top_txecc
$(eval $(call lnh_top_both,top_txecc))

TESTS += top_itpecc
$(eval $(call lnh_top_both,top_itpecc))

DV_TOP_LINK_TESTS := top_lmp top_lpm top_u3_stranded top_lgo_crossing top_lgo_gate top_random_lpm \
	top_lost_response_ack top_lost_advertisement
TESTS += $(DV_TOP_LINK_TESTS)
$(foreach test,$(DV_TOP_LINK_TESTS),$(eval $(call lnh_top_both,$(test))))

TESTS += top_goodput_lpm
$(eval $(call lnh_top_both,top_goodput_lpm))

# existing tests with port 0 at Gen 2x2, on both builds
DV_TOP_X2_VARIANTS := smoke errors defer itp lmp lpm
TESTS += $(DV_TOP_X2_VARIANTS:%=top_x2_%) top_x2_random
LATE_TESTS += top_x2_random top_x2_lpm
$(foreach test,$(DV_TOP_X2_VARIANTS),$(eval $(call lnh_top_both,top_x2_$(test),top_$(test),+up_mode=2x2 +seed=5)))
$(eval $(call lnh_top_both,top_x2_random,top_random,+up_mode=2x2 +seed=5 +count=120))

# TYPE2_WAIT on Gen 2 links, where each class has credits of its own: at the upstream egress with port 0 at
# Gen 2x1 and Gen 2x2, and at the egress of port 2
TESTS += top_type2_wait_2x1 top_type2_wait_2x2 top_type2_wait_down
$(foreach mode,2x1 2x2,$(eval $(call lnh_top_both,top_type2_wait_$(mode),top_type2_wait_gen2,+up_mode=$(mode))))
$(eval $(call lnh_top_both,top_type2_wait_down))

# the hub's sequence window toward the host at Gen 2x1 and Gen 2x2, which only the large build's buffers can fill
TESTS += top_window top_x2_window
$(eval $(call lnh_top_test,top_window,large))

.PHONY: test-top_x2_window
test-top_x2_window: $(DV_TOP_BUILD)/large/sim
	@$< +name=top_x2_window +test=top_window +up_mode=2x2 $(DV_TOP_RUN) $(call cov_file,top_x2_window)

$(RESULTS)/top_x2_window.rc: $(DV_TOP_BUILD)/large/sim

# one build of a test that runs on both, for mutants, which then build one testbench of their own
# $(call lnh_top_one,name,build)
define lnh_top_one
.PHONY: test-$(1)-$(2)
test-$(1)-$(2): $(DV_TOP_BUILD)/$(2)/sim
	@$$< +name=$(1)-$(2) +test=$(1) $(DV_TOP_RUN) $(call cov_file,$(1)-$(2))
endef
$(foreach test,top_lgo_gate top_lmp,$(eval $(call lnh_top_one,$(test),small)))

DV_TOP_PM_TESTS := top_pm_timers top_u3_picked top_lpm_enable top_lost_advertisement_u2
TESTS += $(DV_TOP_PM_TESTS)
$(foreach test,$(DV_TOP_PM_TESTS),$(eval $(call lnh_top_both,$(test))))

# the register header against the field positions of the specification
TESTS += regs_header

.PHONY: test-regs_header
test-regs_header: $(DV_TOP_DIR)/lnh_regs_check.c sw/include/lnh_regs.h
	@mkdir -p $(DV_TOP_BUILD)
	@$(CC) -Wall -Werror -Isw/include -o $(DV_TOP_BUILD)/regs_check $< \
		|| { echo "FAIL regs_header: build error"; exit 1; }
	@$(DV_TOP_BUILD)/regs_check

TESTS += top_ack_latency top_cut_stress top_cut_replay
$(foreach test,top_perf top_ack_latency top_cut_replay,$(eval $(call lnh_top_both,$(test))))
$(eval $(call lnh_top_both,top_cut_stress,,+count=$(CUT_STRESS_COUNT)))

# the cut-through stress at IDLE_US 1, whose interval of 450 to 900 cycles the egress stalls of up to 600 cycles
# can outlast, so that LUP and LDN fall due while tx_ready_i holds a word
TESTS += top_cut_idle
$(eval $(call lnh_top_both,top_cut_idle,top_cut_stress,+idle_us=1 +count=$(CUT_STRESS_COUNT)))

TESTS += top_itp_gen1 top_lpm_faults top_ack_idle top_ingress_pause
$(foreach test,top_itp_gen1 top_lpm_faults top_ack_idle top_ingress_pause,$(eval $(call lnh_top_both,$(test))))

# LUP and LDN with tx_ready_i held low across the end of the interval, at IDLE_US 2 and US_CYCLES 100. make test
# steps the offers by 80 cycles, which still holds every kind of item across the expiry on every port under
# test, and make test-long by 40.
IDLE_STALL_STEP := 80
TESTS += top_idle_stall
$(eval $(call lnh_top_both,top_idle_stall,,+step=$(IDLE_STALL_STEP)))

# DPH forwarding from a Gen 1 port to port 0 at Gen 1x1 with tx_ready_i at the link rate, and LGOOD_n and LBAD
# latency on loaded links with port 0 at Gen 2 and at Gen 1 (speeds aa)
TESTS += top_forward_gen1 top_ack_loaded top_ack_loaded_gen1
$(foreach test,top_forward_gen1 top_ack_loaded,$(eval $(call lnh_top_both,$(test))))
$(eval $(call lnh_top_both,top_ack_loaded_gen1,top_ack_loaded,+speeds=aa))
FORWARD_GEN1_LONG := 300
ACK_LOADED_LONG := 200000

# pool and header store errors under traffic, and errors past the end of a stored DPP
TESTS += top_ecc_load top_ecc_tail
$(foreach test,top_ecc_load top_ecc_tail,$(eval $(call lnh_top_both,$(test))))

# directed tests of port 0 at Gen 2x2
-include $(DV_TOP_DIR)/rules_x2.mk
-include $(DV_TOP_DIR)/rules_x2_perf.mk

# the full goodput run, CREDIT_HP_TIMER, the timers behind a DP at the reset tick, top_random, top_idle_stall,
# top_cut_idle and the three runs of top_recovery_edges at their full length, a longer cut-through stress and longer
# runs of top_forward_gen1 and top_ack_loaded, outside make test. The last two miss their listed targets, so make
# test-long fails on them.
.PHONY: test-long
test-long: test-long-x2
test-long: test-long-x2-perf
test-long: $(DV_TOP_BUILD)/small/sim $(DV_TOP_BUILD)/large/sim
	@status=0; \
	$< +name=top_goodput_long +test=top_goodput +count=20000 +watchdog=60000000 $(DV_TOP_RUN) \
		$(call cov_file,top_goodput_long) || status=1; \
	$< +name=top_timers_long +test=top_timers +credit_us_cycles=450 +watchdog=4000000 $(DV_TOP_RUN) \
		$(call cov_file,top_timers_long) || status=1; \
	$< +name=top_pm_timers_long +test=top_pm_timers +pm_us_cycles=450 $(DV_TOP_RUN) \
		$(call cov_file,top_pm_timers_long) || status=1; \
	for build in small large; do \
		$(DV_TOP_BUILD)/$$build/sim +name=top_random_long_$$build +test=top_random +seed=3 $(DV_TOP_RUN) \
			$(call cov_file,top_random_long_$$build) || status=1; \
		$(DV_TOP_BUILD)/$$build/sim +name=top_idle_stall_long_$$build +test=top_idle_stall +step=40 $(DV_TOP_RUN) \
			$(call cov_file,top_idle_stall_long_$$build) || status=1; \
		$(DV_TOP_BUILD)/$$build/sim +name=top_cut_idle_long_$$build +test=top_cut_stress +idle_us=1 $(DV_TOP_RUN) \
			$(call cov_file,top_cut_idle_long_$$build) || status=1; \
		$(DV_TOP_BUILD)/$$build/sim +name=top_cut_stress_long_$$build +test=top_cut_stress +count=$(CUT_STRESS_LONG) \
			+seed=17 +watchdog=40000000 $(DV_TOP_RUN) $(call cov_file,top_cut_stress_long_$$build) || status=1; \
		$(DV_TOP_BUILD)/$$build/sim +name=top_forward_gen1_long_$$build +test=top_forward_gen1 \
			+count=$(FORWARD_GEN1_LONG) +watchdog=10000000 $(DV_TOP_RUN) $(call cov_file,top_forward_gen1_long_$$build) \
			|| status=1; \
		$(DV_TOP_BUILD)/$$build/sim +name=top_ack_loaded_long_$$build +test=top_ack_loaded +count=$(ACK_LOADED_LONG) \
			+watchdog=40000000 $(DV_TOP_RUN) $(call cov_file,top_ack_loaded_long_$$build) || status=1; \
		$(DV_TOP_BUILD)/$$build/sim +name=top_ack_loaded_gen1_long_$$build +test=top_ack_loaded +speeds=aa \
			+count=$(ACK_LOADED_LONG) +watchdog=40000000 $(DV_TOP_RUN) $(call cov_file,top_ack_loaded_gen1_long_$$build) \
			|| status=1; \
		$(DV_TOP_BUILD)/$$build/sim +name=top_recovery_edges_long_$$build +test=top_recovery_edges $(RECOVERY_EDGES_RUN) \
			$(DV_TOP_RUN) $(call cov_file,top_recovery_edges_long_$$build) || status=1; \
		for mode in 1x1 2x2; do \
			$(DV_TOP_BUILD)/$$build/sim +name=top_recovery_edges_$${mode}_long_$$build +test=top_recovery_edges \
				+up_mode=$$mode $(RECOVERY_EDGES_PORT0_RUN) $(DV_TOP_RUN) \
				$(call cov_file,top_recovery_edges_$${mode}_long_$$build) || status=1; \
		done; \
	done; \
	exit $$status

# one build alone
.PHONY: test-top_perf_small test-top_perf_large
test-top_perf_small test-top_perf_large: test-top_perf_%: $(DV_TOP_BUILD)/%/sim
	@$< +name=top_perf_$* +test=top_perf $(DV_TOP_RUN) $(call cov_file,top_perf_$*)

# single rules of the specification, on the builds each needs
DV_TOP_RULES_BOTH := top_periodic_gen1 top_down_at_handover top_down_back_to_back top_dpp_bad_ignore \
	top_dpp_bad_seq
DV_TOP_RULES_SMALL := top_skipped_dpp top_hub_depth top_lpm_hold top_speed_at_down
TESTS += $(DV_TOP_RULES_BOTH) $(DV_TOP_RULES_SMALL)
$(foreach test,$(DV_TOP_RULES_BOTH),$(eval $(call lnh_top_both,$(test))))
$(foreach test,$(DV_TOP_RULES_SMALL),$(eval $(call lnh_top_test,$(test),small)))

# link layer rules of port 0 at Gen 2x2, Gen 2x1 and Gen 1x1, and changes of mode between them
DV_TOP_LINK_RULES := top_lr_pending top_lr_lbad_idle top_lr_entry top_lr_order top_lr_framing top_lr_receive
TESTS += $(DV_TOP_LINK_RULES) $(DV_TOP_LINK_RULES:%=%_2x1) $(DV_TOP_LINK_RULES:%=%_1x1) top_lr_mode
$(foreach test,$(DV_TOP_LINK_RULES),$(eval $(call lnh_top_both,$(test),,+up_mode=2x2)))
$(foreach mode,2x1 1x1,$(foreach test,$(DV_TOP_LINK_RULES),$(eval $(call lnh_top_both,$(test)_$(mode),$(test),+up_mode=$(mode)))))
# The large build's run of top_lr_mode takes about three times the small build's, so make test runs the small
# build and make test-top_lr_mode-large the large.
$(eval $(call lnh_top_test,top_lr_mode,small))
$(eval $(call lnh_top_one,top_lr_mode,large))
# forwarding, routing, packet release and link loss with port 0 at Gen 2x2, Gen 2x1 and Gen 1x1
DV_TOP_FWD_TESTS := top_fwd_cut top_fwd_bad_dpp top_fwd_route top_fwd_release top_fwd_down_queued
TESTS += $(DV_TOP_FWD_TESTS)
$(foreach test,$(DV_TOP_FWD_TESTS),$(eval $(call lnh_top_both,$(test))))

# a forced LAU ahead of a resend, a return to U0 right after link down and a short Recovery behind a header
DV_TOP_EDGE_TESTS := top_lpm_resend top_fast_retrain top_short_recovery
TESTS += $(DV_TOP_EDGE_TESTS)
$(foreach test,$(DV_TOP_EDGE_TESTS),$(eval $(call lnh_top_both,$(test))))

# power management entry while a DP is forwarded to the port, while headers wait for a credit of it and during
# a replay
DV_TOP_PM_ENTRY_TESTS := top_pm_forward top_pm_queued top_pm_replay
TESTS += $(DV_TOP_PM_ENTRY_TESTS)
$(foreach test,$(DV_TOP_PM_ENTRY_TESTS),$(eval $(call lnh_top_both,$(test))))

# the smoke test from other random initial values than the fixed seed of DV_TOP_RUN, on both builds
INIT_VALUE_SEEDS := 4 11 13 50 62 145
TESTS += top_init_values
cov_runs_top_init_values := $(foreach build,small large,$(INIT_VALUE_SEEDS:%=top_init_values_$(build)_%))
$(RESULTS)/top_init_values.rc: $(DV_TOP_BUILD)/small/sim $(DV_TOP_BUILD)/large/sim

.PHONY: test-top_init_values
test-top_init_values: $(DV_TOP_BUILD)/small/sim $(DV_TOP_BUILD)/large/sim
	@status=0; \
	for build in small large; do for init in $(INIT_VALUE_SEEDS); do \
		log=$(DV_TOP_BUILD)/top_init_values_$${build}_$$init.log; \
		$(DV_TOP_BUILD)/$$build/sim +name=top_init_values_$${build}_$$init +test=top_smoke +verilator+rand+reset+2 \
			+verilator+seed+$$init $(call cov_file,top_init_values_$${build}_$$init) > $$log 2>&1 || status=1; \
		grep -qx "PASS top_init_values_$${build}_$$init" $$log || status=1; \
	done; done; \
	if [ $$status = 0 ]; then echo "PASS top_init_values"; else \
		reason=$$(grep -h -m1 -E "^FAIL|%Error" $(DV_TOP_BUILD)/top_init_values_*.log | head -1); \
		echo "FAIL top_init_values: $${reason:-no result line, see $(DV_TOP_BUILD)/top_init_values_*.log}"; exit 1; fi

# Recovery and DOWN from three cycles before to three after a header's last symbol, both ways on port 1 at Gen 1x1,
# port 2 at Gen 2x1 and port 0 at Gen 2x1, then on port 0 alone at Gen 1x1 and Gen 2x2. make test gives each kind,
# direction and offset one of its three cuts on each port (+cut_rotate), and make test-long runs all three.
RECOVERY_EDGES_RUN := +up_mode=2x1 +watchdog=40000000
RECOVERY_EDGES_PORT0_RUN := +cut_ports=1 +watchdog=20000000
TESTS += top_recovery_edges top_recovery_edges_1x1 top_recovery_edges_2x2
$(eval $(call lnh_top_both,top_recovery_edges,,$(RECOVERY_EDGES_RUN) +cut_rotate))
$(foreach mode,1x1 2x2,$(eval $(call lnh_top_both,top_recovery_edges_$(mode),top_recovery_edges,+up_mode=$(mode) $(RECOVERY_EDGES_PORT0_RUN) +cut_rotate)))

# DPP_BAD against the PCS model's receiver under random header errors and flipped data bits
TESTS += top_dpp_bad_random
$(eval $(call lnh_top_both,top_dpp_bad_random))
