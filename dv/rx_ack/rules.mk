RX_ACK_TESTS := rx_ack_directed rx_ack_random
TESTS += $(RX_ACK_TESTS)

RX_ACK_DIR := $(TEST_BUILD)/rx_ack
$(RX_ACK_TESTS:%=$(RESULTS)/%.rc): $(RX_ACK_DIR)/sim
RX_ACK_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/common/lnh_fifo.sv $(RTL_DIR)/link/lnh_rx_ack.sv dv/rx_ack/lnh_rx_ack_tb.sv
RX_ACK_RAND_SEED := 7301
RX_ACK_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+$(RX_ACK_RAND_SEED) $(MUTANT_ARGS)

$(RX_ACK_DIR)/sim: $(RX_ACK_SRC)
	@mkdir -p $(RX_ACK_DIR)
	@verilator $(VERILATOR_UNIT) --binary --timing --assert --timescale 1ns/1ps -j 1 -Wno-fatal -Wno-lint -Wno-style \
		$(COV_FLAGS) --top-module lnh_rx_ack_tb --Mdir $(RX_ACK_DIR) -o sim \
		$(RX_ACK_SRC) > $(RX_ACK_DIR)/build.log 2>&1 \
		|| { echo "FAIL rx_ack: build failed, see $(RX_ACK_DIR)/build.log"; exit 1; }

# the random test runs three fixed seeds, a failing seed leaves its log
cov_runs_rx_ack_random := rx_ack_random_11 rx_ack_random_23 rx_ack_random_37
.PHONY: test-rx_ack_directed test-rx_ack_random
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
