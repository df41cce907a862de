RX_ACK_TESTS := rx_ack_directed rx_ack_random rx_ack_x2_directed rx_ack_x2_random
TESTS += $(RX_ACK_TESTS)

# the four-lane tests run on port 2 of the small build, the x2 tests on port 0 of each build
RX_ACK_DIR := $(TEST_BUILD)/rx_ack
RX_ACK_X2_SIMS := $(TEST_BUILD)/rx_ack_x2_small/sim $(TEST_BUILD)/rx_ack_x2_large/sim
$(RESULTS)/rx_ack_directed.rc $(RESULTS)/rx_ack_random.rc: $(RX_ACK_DIR)/sim
$(RESULTS)/rx_ack_x2_directed.rc $(RESULTS)/rx_ack_x2_random.rc: $(RX_ACK_X2_SIMS)
RX_ACK_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/common/lnh_fifo.sv $(RTL_DIR)/link/lnh_rx_ack.sv dv/rx_ack/lnh_rx_ack_tb.sv
RX_ACK_RAND_SEED := 7301
RX_ACK_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+$(RX_ACK_RAND_SEED) $(MUTANT_ARGS)

# $(call lnh_rx_ack_build,folder,verilator parameters)
define lnh_rx_ack_build
	@mkdir -p $(1)
	@verilator $(VERILATOR_UNIT) --binary --timing --assert --timescale 1ns/1ps -j 1 -Wno-fatal -Wno-lint -Wno-style \
		$(COV_FLAGS) $(2) --top-module lnh_rx_ack_tb --Mdir $(1) -o sim \
		$(RX_ACK_SRC) > $(1)/build.log 2>&1 \
		|| { echo "FAIL rx_ack: build failed, see $(1)/build.log"; exit 1; }
endef

$(RX_ACK_DIR)/sim: $(RX_ACK_SRC)
	$(call lnh_rx_ack_build,$(RX_ACK_DIR),-GBUILD=0 -GPORT=2)

$(TEST_BUILD)/rx_ack_x2_small/sim: $(RX_ACK_SRC)
	$(call lnh_rx_ack_build,$(TEST_BUILD)/rx_ack_x2_small,-GBUILD=0 -GPORT=0)

$(TEST_BUILD)/rx_ack_x2_large/sim: $(RX_ACK_SRC)
	$(call lnh_rx_ack_build,$(TEST_BUILD)/rx_ack_x2_large,-GBUILD=1 -GPORT=0)

# the random tests run three fixed seeds, a failing seed leaves its log
cov_runs_rx_ack_random := rx_ack_random_11 rx_ack_random_23 rx_ack_random_37
cov_runs_rx_ack_x2_directed := rx_ack_x2_directed_small rx_ack_x2_directed_large
cov_runs_rx_ack_x2_random := $(foreach build,small large,$(foreach seed,11 23 37,rx_ack_x2_random_$(build)_$(seed)))
.PHONY: test-rx_ack_directed test-rx_ack_random test-rx_ack_x2_directed test-rx_ack_x2_random
test-rx_ack_directed: $(RX_ACK_DIR)/sim
	@$(RX_ACK_DIR)/sim +name=rx_ack_directed +mode=directed +seed=1 $(RX_ACK_RUN_ARGS) $(call cov_file,rx_ack_directed) > $(RX_ACK_DIR)/directed.log 2>&1; \
	status=$$?; grep -E '^(PASS|FAIL) ' $(RX_ACK_DIR)/directed.log \
		|| echo "FAIL rx_ack_directed: no result, $$(grep -m1 -E '%Error' $(RX_ACK_DIR)/directed.log)"; \
	grep -q '^PASS ' $(RX_ACK_DIR)/directed.log && [ $$status -eq 0 ]

test-rx_ack_random: $(RX_ACK_DIR)/sim
	@status=0; for seed in 11 23 37; do \
		log=$(RX_ACK_DIR)/random_$$seed.log; \
		$(RX_ACK_DIR)/sim +name=rx_ack_random +mode=random +seed=$$seed $(RX_ACK_RUN_ARGS) \
			$(call cov_file,rx_ack_random_$$seed) > $$log 2>&1 \
			&& grep -q '^PASS ' $$log \
			|| { status=1; echo "seed $$seed: $$(grep -m1 -E '^FAIL|%Error' $$log)"; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS rx_ack_random"; else echo "FAIL rx_ack_random: a seed failed, see $(RX_ACK_DIR)"; fi; \
	exit $$status

test-rx_ack_x2_directed: $(RX_ACK_X2_SIMS)
	@status=0; for build in small large; do \
		log=$(TEST_BUILD)/rx_ack_x2_$$build/directed.log; \
		$(TEST_BUILD)/rx_ack_x2_$$build/sim +name=rx_ack_x2_directed +mode=x2_directed +seed=1 $(RX_ACK_RUN_ARGS) \
			$(call cov_file,rx_ack_x2_directed_$$build) > $$log 2>&1 \
			&& grep -q '^PASS ' $$log \
			|| { status=1; echo "$$build build: $$(grep -m1 -E '^FAIL|%Error' $$log || echo no result)"; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS rx_ack_x2_directed"; else echo "FAIL rx_ack_x2_directed: see $(TEST_BUILD)/rx_ack_x2_*"; fi; \
	exit $$status

test-rx_ack_x2_random: $(RX_ACK_X2_SIMS)
	@status=0; for build in small large; do for seed in 11 23 37; do \
		log=$(TEST_BUILD)/rx_ack_x2_$$build/random_$$seed.log; \
		$(TEST_BUILD)/rx_ack_x2_$$build/sim +name=rx_ack_x2_random +mode=x2_random +seed=$$seed $(RX_ACK_RUN_ARGS) \
			$(call cov_file,rx_ack_x2_random_$${build}_$$seed) > $$log 2>&1 \
			&& grep -q '^PASS ' $$log \
			|| { status=1; echo "$$build build, seed $$seed: $$(grep -m1 -E '^FAIL|%Error' $$log || echo no result)"; }; \
	done; done; \
	if [ $$status -eq 0 ]; then echo "PASS rx_ack_x2_random"; else echo "FAIL rx_ack_x2_random: a run failed, see $(TEST_BUILD)/rx_ack_x2_*"; fi; \
	exit $$status
