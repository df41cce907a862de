TESTS += buf_smoke

BUF_SMOKE_DIR := $(TEST_BUILD)/buf_smoke
BUF_SMOKE_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv \
	$(RTL_DIR)/common/lnh_secded_pkg.sv \
	$(RTL_DIR)/common/lnh_fifo.sv \
	$(RTL_DIR)/common/lnh_rr_arb.sv \
	$(RTL_DIR)/common/lnh_ram_1p.sv \
	$(RTL_DIR)/common/lnh_ram_1r1w.sv \
	$(RTL_DIR)/common/lnh_secded_enc.sv \
	$(RTL_DIR)/common/lnh_secded_dec.sv \
	$(RTL_DIR)/core/lnh_buf_pkg.sv \
	$(RTL_DIR)/core/lnh_buf_writer.sv \
	$(RTL_DIR)/core/lnh_buf_reader_ecc.sv \
	$(RTL_DIR)/core/lnh_buf_reader.sv \
	$(RTL_DIR)/core/lnh_buf_arb.sv \
	$(RTL_DIR)/core/lnh_buf_bank.sv \
	$(RTL_DIR)/core/lnh_buf_slots.sv \
	$(RTL_DIR)/core/lnh_buf_hstore.sv \
	$(RTL_DIR)/core/lnh_buf.sv \
	dv/buf_smoke/lnh_buf_smoke_tb.sv

# an assertion stops the simulation without a result line, so one is supplied
.PHONY: test-buf_smoke
test-buf_smoke:
	@mkdir -p $(BUF_SMOKE_DIR)
	@verilator $(VERILATOR_UNIT) --binary --timing --assert -j 1 -Wno-fatal -Wno-lint -Wno-style $(COV_FLAGS) \
		--top-module lnh_buf_smoke_tb -Mdir $(BUF_SMOKE_DIR) $(BUF_SMOKE_SRC) \
		> $(BUF_SMOKE_DIR)/build.log 2>&1 || { echo "FAIL buf_smoke: build failed"; exit 1; }
	@$(BUF_SMOKE_DIR)/Vlnh_buf_smoke_tb $(call cov_file,buf_smoke) > $(BUF_SMOKE_DIR)/run.log 2>&1; status=$$?; \
		grep -E '^(PASS|FAIL) buf_smoke' $(BUF_SMOKE_DIR)/run.log || \
		echo "FAIL buf_smoke: simulation stopped, see $(BUF_SMOKE_DIR)/run.log"; \
		if [ $$status -ne 0 ] || ! grep -q '^PASS buf_smoke' $(BUF_SMOKE_DIR)/run.log; then exit 1; fi
