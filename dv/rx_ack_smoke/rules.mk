TESTS += rx_ack_smoke

RX_ACK_SMOKE_DIR := $(TEST_BUILD)/rx_ack_smoke
RX_ACK_SMOKE_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/common/lnh_fifo.sv $(RTL_DIR)/link/lnh_rx_ack.sv \
	dv/rx_ack_smoke/lnh_rx_ack_smoke_tb.sv

.PHONY: test-rx_ack_smoke
test-rx_ack_smoke:
	@mkdir -p $(RX_ACK_SMOKE_DIR)
	@verilator $(VERILATOR_UNIT) --binary --timing --assert --timescale 1ns/1ps -j 1 -Wno-fatal -Wno-lint -Wno-style \
		$(COV_FLAGS) --top-module lnh_rx_ack_smoke_tb --Mdir $(RX_ACK_SMOKE_DIR) \
		$(RX_ACK_SMOKE_SRC) > $(RX_ACK_SMOKE_DIR)/build.log 2>&1 \
		|| { echo "FAIL rx_ack_smoke: build failed, see $(RX_ACK_SMOKE_DIR)/build.log"; exit 1; }
	@$(RX_ACK_SMOKE_DIR)/Vlnh_rx_ack_smoke_tb $(call cov_file,rx_ack_smoke) > $(RX_ACK_SMOKE_DIR)/run.log 2>&1; status=$$?; \
		grep -E '^(PASS|FAIL) rx_ack_smoke' $(RX_ACK_SMOKE_DIR)/run.log \
		|| echo "FAIL rx_ack_smoke: simulation stopped without a result (exit $$status)"; \
		grep -q '^PASS rx_ack_smoke' $(RX_ACK_SMOKE_DIR)/run.log && [ $$status -eq 0 ]
