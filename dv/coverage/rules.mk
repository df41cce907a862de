COV_DIR := $(BUILD_DIR)/coverage
COV_LINE_TARGET := 98
COV_BRANCH_TARGET := 95
COV_JOBS ?= 2
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_RANDOM_SEEDS := 11 23 37

# This fragment is read before the fragments of the testbenches, so their variables are used only in recipes,
# in recursive variables and in prerequisites of second expansion, which expand late.
COV_TOP_SOURCES := $(wildcard $(RTL_DIR)/*.f $(RTL_DIR)/*/*.sv dv/top/*.sv dv/top/*.svh) lint/verilator.vlt
COV_FLAGS := --coverage-line --coverage-user

# The required corner cases, which no exclusion may name
COV_PROTECTED_BINS := __vlAnonCG_cg_lbad_replay.* lnh_tx_replay_tb_replay_cg.* \
	__vlAnonCG_cg_lgood_wrap.*wrap_15_0* lnh_tx_replay_tb_wrap_cg.*wrap_15_0* \
	*copies*disagree* __vlAnonCG_cg_length_hit.* lnh_link_tb_replica_cg.*length_hit_replica_intact \
	__vlAnonCG_cg_u2_forward.*

# builds, the unit tests of lnh_verilator_test named by their test
COV_SVA_TESTS := rx_ack_sva tx_replay_sva buf_arb_sva
COV_BUILDS = top_small top_large link rx_ack tx_replay buf_small buf_large \
	hubctl hubctl_large router_smoke sched_smoke buf_smoke rx_ack_smoke tx_replay_smoke $(LNH_UNIT_TESTS) \
	$(COV_SVA_TESTS)

cov_unit_flags = $(VERILATOR_TEST) $(VERILATOR_UNIT) $(lnh_unit_flags_$(1)) --top-module $(lnh_unit_top_$(1)) \
	$(lnh_unit_src_$(1))
cov_sva_flags = $(VERILATOR) $(VERILATOR_UNIT) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint \
	-Wno-style
cov_flags_rx_ack_sva = $(cov_sva_flags) --top-module lnh_rx_ack_sva_tb $(RX_ACK_SVA_SRC)
cov_flags_tx_replay_sva = $(cov_sva_flags) --top-module lnh_tx_replay_sva_tb $(TX_REPLAY_SVA_SRC)
cov_flags_buf_arb_sva = $(cov_sva_flags) --top-module lnh_buf_arb_sva_tb $(BUF_ARB_SVA_SRC)

cov_flags_link = $(VERILATOR_TEST) $(VERILATOR_UNIT) -Idv/link --top-module lnh_link_tb $(LINK_TB_SRC)
cov_flags_rx_ack = $(VERILATOR) $(VERILATOR_UNIT) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
	-Wno-lint -Wno-style --top-module lnh_rx_ack_tb $(RX_ACK_SRC)
cov_flags_tx_replay = $(VERILATOR) $(VERILATOR_UNIT) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
	-Wno-lint -Wno-style --top-module lnh_tx_replay_tb $(TX_REPLAY_SRC)
cov_flags_buf_small = $(VERILATOR) $(VERILATOR_UNIT) $(BUF_DV_FLAGS) $(BUF_DV_SRC)
cov_flags_buf_large = $(VERILATOR) $(VERILATOR_UNIT) $(BUF_DV_FLAGS) -DLNH_BUF_TB_LARGE $(BUF_DV_SRC)
cov_flags_hubctl = $(VERILATOR) $(VERILATOR_UNIT) --binary --timing --assert -Wno-fatal lint/verilator.vlt \
	--top-module lnh_hubctl_tb $(HUBCTL_SRC)
cov_flags_hubctl_large = $(cov_flags_hubctl) -GLARGE=1
cov_flags_router_smoke = $(VERILATOR) $(VERILATOR_UNIT) $(CORE_TB_FLAGS) --top-module lnh_router_smoke_tb \
	$(CORE_TB_RTL) $(RTL_DIR)/core/lnh_router.sv dv/core/lnh_router_smoke_tb.sv
cov_flags_sched_smoke = $(VERILATOR) $(VERILATOR_UNIT) $(CORE_TB_FLAGS) --top-module lnh_sched_smoke_tb \
	$(CORE_TB_RTL) $(RTL_DIR)/core/lnh_sched.sv dv/core/lnh_sched_smoke_tb.sv
cov_flags_buf_smoke = $(VERILATOR) $(VERILATOR_UNIT) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--top-module lnh_buf_smoke_tb $(BUF_SMOKE_SRC)
cov_flags_rx_ack_smoke = $(VERILATOR) $(VERILATOR_UNIT) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
	-Wno-lint -Wno-style --top-module lnh_rx_ack_smoke_tb $(RX_ACK_SMOKE_SRC)
cov_flags_tx_replay_smoke = $(VERILATOR) $(VERILATOR_UNIT) --binary --timing --assert --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style --top-module lnh_tx_replay_smoke_tb $(TX_REPLAY_SMOKE_SRC)

# each build runs on one thread, so that COV_JOBS builds run side by side, and depends on the sources in its
# flags and the include files beside them
cov_build_files = $(filter %.sv,$(or $(cov_flags_$(1)),$(call cov_unit_flags,$(1))))
.SECONDEXPANSION:
$(COV_DIR)/%/sim: $$(call cov_build_files,$$*) $$(wildcard $$(addsuffix *.svh,$$(dir $$(call cov_build_files,$$*)))) \
		lint/verilator.vlt
	@mkdir -p $(@D)
	@$(or $(cov_flags_$*),$(call cov_unit_flags,$*)) -j 1 $(COV_FLAGS) --Mdir $(@D) -o sim > $(@D)/build.log 2>&1 \
		|| { echo "FAIL coverage: build $* failed, see $(@D)/build.log"; exit 1; }

# make passes over a goal whose prerequisites are still being made and comes back to it only after every other
# goal has started, so each top-level build compiles its own copy of the reference model. The two longest
# builds then start first.
# Their C++ files are compiled by a recursive make in the job pool of COV_JOBS rather than by the one-job make
# of --binary. The flags are those of --binary, and the compiler options stay at the defaults of verilated.mk.
$(COV_DIR)/top_%/sim: $(COV_TOP_SOURCES) dv/top/model/lnh_ref.c dv/top/model/lnh_ref.h
	@mkdir -p $(@D)
	@test -f "$(LIST_$*)" || { echo "FAIL coverage: file list $(LIST_$*) is missing"; exit 1; }
	@$(CC) -O2 -Wall -c -o $(@D)/lnh_ref.o dv/top/model/lnh_ref.c \
		|| { echo "FAIL coverage: build top_$* failed in the reference model"; exit 1; }
	@$(VERILATOR) --cc --exe --main --timing --assert -j 1 -Wno-fatal lint/verilator.vlt $(DV_TOP_FLAGS) \
		$(COV_FLAGS) $(if $(filter large,$*),-DLNH_TB_LARGE) -F $(LIST_$*) \
		--top-module lnh_tb_top --Mdir $(@D) -o sim \
		$(DV_TOP_DIR)/lnh_tb_pkg.sv $(DV_TOP_DIR)/lnh_tb_top.sv $(abspath $(@D)/lnh_ref.o) \
		> $(@D)/build.log 2>&1 \
		|| { echo "FAIL coverage: build top_$* failed, see $(@D)/build.log"; exit 1; }
	+@$(MAKE) --no-print-directory -C $(@D) -f Vlnh_tb_top.mk sim >> $(@D)/build.log 2>&1 \
		|| { echo "FAIL coverage: build top_$* failed, see $(@D)/build.log"; exit 1; }

# runs
# top_models_loopback is left out because it contains no RTL.
# the tests that run on both builds get a run per build, named with _small or _large, except the small run of
# top_perf, which keeps the test's name
COV_BOTH_TESTS = top_itp top_stream top_ecc $(DV_TOP_LINK_TESTS) top_goodput_lpm top_itp_gen1 top_lpm_faults \
	top_cut_stress top_cut_replay top_ack_latency top_cut_idle top_ack_idle top_ingress_pause $(DV_TOP_PM_TESTS)
COV_TOP_RUNS = $(filter-out top_models_loopback top_random,$(DV_TOP_TESTS)) top_random_small top_random_large \
	top_perf_large \
	$(foreach test,$(COV_BOTH_TESTS),$(test)_small $(test)_large) top_wire_rate
COV_UNIT_RUNS = deframer_directed link_loopback \
	rx_ack_directed $(addprefix rx_ack_random_,$(COV_RANDOM_SEEDS)) \
	tx_replay_directed $(addprefix tx_replay_random_,$(COV_RANDOM_SEEDS)) \
	buf_directed buf_random buf_random_large \
	hubctl_regs hubctl_regs_large router_smoke sched_smoke buf_smoke rx_ack_smoke tx_replay_smoke tx_replay_ecc \
	$(LNH_UNIT_TESTS) $(COV_SVA_TESTS)
COV_RUNS = $(COV_TOP_RUNS) $(COV_UNIT_RUNS)

# $(call cov_build,run), $(call cov_name,run), $(call cov_args,run)
cov_build = $(or $(cov_build_$(1)),$(filter $(1),$(LNH_UNIT_TESTS) $(COV_SVA_TESTS)),$(if $(or $(filter $(1),$(DV_TOP_LARGE_TESTS) top_wire_rate),$(filter %_large,$(1))),top_large,top_small))
cov_name = $(or $(cov_name_$(1)),$(1))
cov_stem = $(patsubst %_small,%,$(patsubst %_large,%,$(1)))
cov_test = $(if $(filter $(call cov_stem,$(1)),$(COV_BOTH_TESTS)),+test=$(call cov_stem,$(1)))
cov_args = $(if $(filter $(1),$(COV_TOP_RUNS)),$(or $(cov_args_$(1)),+name=$(1) $(call cov_test,$(1)) $(DV_TOP_RUN)),$(or \
	$(cov_args_$(1)),$(if $(filter $(1),$(LNH_UNIT_TESTS)),+name=$(1) +verilator+quiet $(lnh_unit_args_$(1)))))

cov_args_top_random_small = +name=top_random_small +test=top_random +seed=3 $(DV_TOP_RUN)
cov_args_top_random_large = +name=top_random_large +test=top_random +seed=3 $(DV_TOP_RUN)
cov_args_top_perf_large = +name=top_perf_large +test=top_perf $(DV_TOP_RUN)
cov_args_top_cut_idle_small = +name=top_cut_idle_small +test=top_cut_stress +idle_us=1 $(DV_TOP_RUN)
cov_args_top_cut_idle_large = +name=top_cut_idle_large +test=top_cut_stress +idle_us=1 $(DV_TOP_RUN)

cov_build_deframer_directed := link
cov_args_deframer_directed := +name=deframer_directed +verilator+quiet +seed=11
cov_build_link_loopback := link
cov_args_link_loopback := +name=link_loopback +verilator+quiet +seed=23

cov_build_rx_ack_directed := rx_ack
cov_args_rx_ack_directed = +name=rx_ack_directed +mode=directed +seed=1 $(RX_ACK_RUN_ARGS)
cov_build_tx_replay_directed := tx_replay
cov_args_tx_replay_directed = +name=tx_replay_directed +seed=1 $(TX_REPLAY_RUN_ARGS)
cov_build_tx_replay_ecc := tx_replay
cov_args_tx_replay_ecc = +name=tx_replay_ecc +ecc +seed=1 $(TX_REPLAY_RUN_ARGS)

define cov_random_seed
cov_build_rx_ack_random_$(1) := rx_ack
cov_name_rx_ack_random_$(1) := rx_ack_random
cov_args_rx_ack_random_$(1) = +name=rx_ack_random +mode=random +seed=$(1) $$(RX_ACK_RUN_ARGS)
cov_build_tx_replay_random_$(1) := tx_replay
cov_name_tx_replay_random_$(1) := tx_replay_random
cov_args_tx_replay_random_$(1) = +name=tx_replay_random +random +seed=$(1) $$(TX_REPLAY_RUN_ARGS)
endef
$(foreach seed,$(COV_RANDOM_SEEDS),$(eval $(call cov_random_seed,$(seed))))

COV_BUF_RUN := +verilator+rand+reset+2 +verilator+seed+7
cov_build_buf_directed := buf_small
cov_args_buf_directed := +name=buf_directed +mode=directed +seed=11 $(COV_BUF_RUN)
cov_build_buf_random := buf_small
cov_args_buf_random := +name=buf_random +mode=random +seed=1 +cycles=200000 $(COV_BUF_RUN)
cov_build_buf_random_large := buf_large
cov_args_buf_random_large := +name=buf_random_large +mode=random +seed=1 +cycles=100000 $(COV_BUF_RUN)

cov_build_hubctl_regs := hubctl
cov_args_hubctl_regs := +name=hubctl_regs
cov_build_hubctl_regs_large := hubctl_large
cov_args_hubctl_regs_large := +name=hubctl_regs_large
cov_args_router_smoke := +verilator+quiet
cov_args_sched_smoke := +verilator+quiet
$(foreach test,$(COV_SVA_TESTS),$(eval cov_args_$(test) := +verilator+seed+1))
$(foreach run,router_smoke sched_smoke buf_smoke rx_ack_smoke tx_replay_smoke,$(eval cov_build_$(run) := $(run)))

# A run counts only with a zero exit and its own PASS line. A failing test stops at
# $fatal, which writes no coverage data. A run is repeated only when its binary or these rules change, because
# every run has a fixed seed.
$(COV_DIR)/runs/%.rc: $(COV_DIR)/$$(call cov_build,$$*)/sim dv/coverage/rules.mk
	@rm -f $(COV_DIR)/runs/$*.dat
	@$(COV_DIR)/$(call cov_build,$*)/sim $(call cov_args,$*) +verilator+coverage+file+$(COV_DIR)/runs/$*.dat \
		> $(COV_DIR)/runs/$*.log 2>&1; status=$$?; \
		if [ $$status -eq 0 ] && grep -qx 'PASS $(call cov_name,$*)' $(COV_DIR)/runs/$*.log; then echo 0; \
		else echo 1; fi > $@

.PHONY: coverage
coverage:
	@command -v $(VERILATOR) > /dev/null || { echo "FAIL coverage: $(VERILATOR) is not installed"; exit 1; }
	@rm -rf $(COV_DIR)/merge
	@mkdir -p $(COV_DIR)/runs $(COV_DIR)/merge
	@$(MAKE) --no-print-directory -k -j $(COV_JOBS) $(addprefix $(COV_DIR)/,$(addsuffix /sim,$(COV_BUILDS))) \
		> $(COV_DIR)/builds.log 2>&1 \
		|| { grep '^FAIL' $(COV_DIR)/builds.log; echo "FAIL coverage: a build failed, see $(COV_DIR)/builds.log"; exit 1; }
	@$(MAKE) --no-print-directory -s -k -j $(COV_JOBS) $(addprefix $(COV_DIR)/runs/,$(addsuffix .rc,$(COV_RUNS)))
	@failed=; data=; \
	for entry in $(foreach run,$(COV_RUNS),$(run):$(call cov_name,$(run)):$(call cov_stem,$(call cov_name,$(run)))); do \
		run=$${entry%%:*}; name=$${entry#*:}; stem=$${name#*:}; name=$${name%%:*}; \
		if [ "$$(cat $(COV_DIR)/runs/$$run.rc 2> /dev/null)" = 0 ] && [ -s $(COV_DIR)/runs/$$run.dat ]; then \
			data="$$data $(COV_DIR)/runs/$$run.dat"; \
		elif grep -q -e "^$$name[[:space:]]" -e "^$$stem[[:space:]]" dv/known_failing.txt; then \
			echo "KNOWN-FAIL $$run: listed in dv/known_failing.txt, no coverage data, see $(COV_DIR)/runs/$$run.log"; \
			echo "$$run" >> $(COV_DIR)/merge/known_failing.txt; \
		else \
			echo "FAIL $$run: see $(COV_DIR)/runs/$$run.log"; failed="$$failed $$run"; \
		fi; \
	done; \
	printf '%s\n' $(COV_RUNS) > $(COV_DIR)/merge/runs.txt; \
	FAILED_RUNS="$${failed# }" PROTECTED_BINS='$(COV_PROTECTED_BINS)' dv/coverage/report.sh $(COV_DIR)/merge \
		$(COV_EXCLUSIONS) $(COV_LINE_TARGET) $(COV_BRANCH_TARGET) $$data
