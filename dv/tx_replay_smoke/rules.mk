TESTS += tx_replay_smoke

TX_REPLAY_SMOKE_DIR := $(TEST_BUILD)/tx_replay_smoke
TX_REPLAY_SMOKE_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/common/lnh_ram_1r1w.sv $(RTL_DIR)/common/lnh_tick_timer.sv \
	$(RTL_DIR)/common/lnh_secded_pkg.sv $(RTL_DIR)/common/lnh_secded_enc.sv $(RTL_DIR)/common/lnh_secded_dec.sv \
	$(RTL_DIR)/link/lnh_tx_credit.sv $(RTL_DIR)/link/lnh_tx_hdr_buf.sv $(RTL_DIR)/link/lnh_tx_replay.sv dv/tx_replay_smoke/lnh_tx_replay_smoke_tb.sv

.PHONY: test-tx_replay_smoke
test-tx_replay_smoke:
	@mkdir -p $(TX_REPLAY_SMOKE_DIR)
	@verilator $(VERILATOR_UNIT) --binary --timing --assert --timescale 1ns/1ps -j 1 -Wno-fatal -Wno-lint -Wno-style \
		$(COV_FLAGS) --top-module lnh_tx_replay_smoke_tb --Mdir $(TX_REPLAY_SMOKE_DIR) \
		$(TX_REPLAY_SMOKE_SRC) > $(TX_REPLAY_SMOKE_DIR)/build.log 2>&1 \
		|| { echo "FAIL tx_replay_smoke: build failed, see $(TX_REPLAY_SMOKE_DIR)/build.log"; exit 1; }
	@$(TX_REPLAY_SMOKE_DIR)/Vlnh_tx_replay_smoke_tb $(call cov_file,tx_replay_smoke) > $(TX_REPLAY_SMOKE_DIR)/run.log 2>&1; status=$$?; \
		grep -E '^(PASS|FAIL) tx_replay_smoke' $(TX_REPLAY_SMOKE_DIR)/run.log \
		|| echo "FAIL tx_replay_smoke: simulation stopped without a result (exit $$status)"; \
		grep -q '^PASS tx_replay_smoke' $(TX_REPLAY_SMOKE_DIR)/run.log && [ $$status -eq 0 ]
