TX_REPLAY_EIGHT_TESTS := tx_replay_directed tx_replay_random tx_replay_ecc
TX_REPLAY_TESTS := $(TX_REPLAY_EIGHT_TESTS) tx_replay_x2 tx_replay_x2_random tx_replay_x2_ecc
TESTS += $(TX_REPLAY_TESTS)

TX_REPLAY_DIR := $(TEST_BUILD)/tx_replay
TX_REPLAY_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/common/lnh_ram_1r1w.sv $(RTL_DIR)/common/lnh_tick_timer.sv \
	$(RTL_DIR)/common/lnh_secded_pkg.sv $(RTL_DIR)/common/lnh_secded_enc.sv $(RTL_DIR)/common/lnh_secded_dec.sv \
	$(RTL_DIR)/link/lnh_tx_credit.sv $(RTL_DIR)/link/lnh_tx_hdr_buf.sv $(RTL_DIR)/link/lnh_tx_replay.sv dv/tx_replay/lnh_tx_replay_tb.sv
TX_REPLAY_RAND_SEED := 5119
TX_REPLAY_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+$(TX_REPLAY_RAND_SEED) $(MUTANT_ARGS)
$(TX_REPLAY_EIGHT_TESTS:%=$(RESULTS)/%.rc): $(TX_REPLAY_DIR)/sim

$(TX_REPLAY_DIR)/sim: $(TX_REPLAY_SRC)
	@mkdir -p $(TX_REPLAY_DIR)
	@verilator $(VERILATOR_UNIT) --binary --timing --assert --timescale 1ns/1ps -j 1 -Wno-fatal -Wno-lint -Wno-style \
		$(COV_FLAGS) --top-module lnh_tx_replay_tb --Mdir $(TX_REPLAY_DIR) -o sim \
		$(TX_REPLAY_SRC) > $(TX_REPLAY_DIR)/build.log 2>&1 \
		|| { echo "FAIL tx_replay: build failed, see $(TX_REPLAY_DIR)/build.log"; exit 1; }

# $(call lnh_tx_replay_one,name,build folder variable,plusargs,log name): one run of seed 1
define lnh_tx_replay_one
test-$(1): $$($(2))/sim
	@$$($(2))/sim +name=$(1) $(3) +seed=1 $$(TX_REPLAY_RUN_ARGS) $$(call cov_file,$(1)) > $$($(2))/$(4).log 2>&1; \
	status=$$$$?; grep -E '^(PASS|FAIL) ' $$($(2))/$(4).log \
		|| echo "FAIL $(1): no result, $$$$(grep -m1 -E '%Error' $$($(2))/$(4).log)"; \
	grep -q '^PASS ' $$($(2))/$(4).log && [ $$$$status -eq 0 ]
endef

# the random test runs three fixed seeds, a failing seed leaves its log
cov_runs_tx_replay_random := tx_replay_random_11 tx_replay_random_23 tx_replay_random_37
.PHONY: test-tx_replay_directed test-tx_replay_random test-tx_replay_ecc
$(eval $(call lnh_tx_replay_one,tx_replay_directed,TX_REPLAY_DIR,,directed))

test-tx_replay_random: $(TX_REPLAY_DIR)/sim
	@status=0; for seed in 11 23 37; do \
		log=$(TX_REPLAY_DIR)/random_$$seed.log; \
		$(TX_REPLAY_DIR)/sim +name=tx_replay_random +random +seed=$$seed $(TX_REPLAY_RUN_ARGS) \
			$(call cov_file,tx_replay_random_$$seed) > $$log 2>&1 \
			&& grep -q '^PASS ' $$log \
			|| { status=1; echo "seed $$seed: $$(grep -m1 -E '^FAIL|%Error' $$log)"; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS tx_replay_random"; else echo "FAIL tx_replay_random: a seed failed, see $(TX_REPLAY_DIR)"; fi; \
	exit $$status

$(eval $(call lnh_tx_replay_one,tx_replay_ecc,TX_REPLAY_DIR,+ecc,ecc))

# port 0 build: sixteen entries, x2 cases and random traffic with x2 links
TX_REPLAY_X2_DIR := $(TEST_BUILD)/tx_replay_x2
$(RESULTS)/tx_replay_x2.rc $(RESULTS)/tx_replay_x2_random.rc $(RESULTS)/tx_replay_x2_ecc.rc: $(TX_REPLAY_X2_DIR)/sim

$(TX_REPLAY_X2_DIR)/sim: $(TX_REPLAY_SRC)
	@mkdir -p $(TX_REPLAY_X2_DIR)
	@verilator $(VERILATOR_UNIT) --binary --timing --assert --timescale 1ns/1ps -j 1 -Wno-fatal -Wno-lint -Wno-style \
		$(COV_FLAGS) -GHDRS=16 --top-module lnh_tx_replay_tb --Mdir $(TX_REPLAY_X2_DIR) -o sim \
		$(TX_REPLAY_SRC) > $(TX_REPLAY_X2_DIR)/build.log 2>&1 \
		|| { echo "FAIL tx_replay_x2: build failed, see $(TX_REPLAY_X2_DIR)/build.log"; exit 1; }

cov_runs_tx_replay_x2_random := tx_replay_x2_random_11 tx_replay_x2_random_23 tx_replay_x2_random_37
.PHONY: test-tx_replay_x2 test-tx_replay_x2_random test-tx_replay_x2_ecc
$(eval $(call lnh_tx_replay_one,tx_replay_x2,TX_REPLAY_X2_DIR,+x2,x2))

test-tx_replay_x2_random: $(TX_REPLAY_X2_DIR)/sim
	@status=0; for seed in 11 23 37; do \
		log=$(TX_REPLAY_X2_DIR)/random_$$seed.log; \
		$(TX_REPLAY_X2_DIR)/sim +name=tx_replay_x2_random +random +seed=$$seed $(TX_REPLAY_RUN_ARGS) \
			$(call cov_file,tx_replay_x2_random_$$seed) > $$log 2>&1 \
			&& grep -q '^PASS ' $$log \
			|| { status=1; echo "seed $$seed: $$(grep -m1 -E '^FAIL|%Error' $$log)"; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS tx_replay_x2_random"; else echo "FAIL tx_replay_x2_random: a seed failed, see $(TX_REPLAY_X2_DIR)"; fi; \
	exit $$status

$(eval $(call lnh_tx_replay_one,tx_replay_x2_ecc,TX_REPLAY_X2_DIR,+ecc,ecc))

# a resend's credit wait across an LBAD, port 0 at Gen 2x2
TESTS += tx_replay_x2_credit_lbad
$(RESULTS)/tx_replay_x2_credit_lbad.rc: $(TX_REPLAY_X2_DIR)/sim

.PHONY: test-tx_replay_x2_credit_lbad
$(eval $(call lnh_tx_replay_one,tx_replay_x2_credit_lbad,TX_REPLAY_X2_DIR,+credit_lbad,credit_lbad))
