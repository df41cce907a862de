TESTS += buf_directed buf_random buf_random_large buf_x2 buf_x2_large

BUF_DV_DIR := $(TEST_BUILD)/bufdv
BUF_DV_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv \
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
	dv/buf/lnh_buf_tb.sv
BUF_DV_FLAGS := --binary --timing --assert -j 1 -Wno-fatal -Wno-lint -Wno-style --top-module lnh_buf_tb

$(BUF_DV_DIR)/small/Vlnh_buf_tb: $(BUF_DV_SRC)
	@mkdir -p $(BUF_DV_DIR)/small
	@verilator $(VERILATOR_UNIT) $(BUF_DV_FLAGS) $(COV_FLAGS) -Mdir $(BUF_DV_DIR)/small $(BUF_DV_SRC) > $(BUF_DV_DIR)/small/build.log 2>&1 \
		|| { echo "FAIL buf: build error, see $(BUF_DV_DIR)/small/build.log"; exit 1; }

$(BUF_DV_DIR)/large/Vlnh_buf_tb: $(BUF_DV_SRC)
	@mkdir -p $(BUF_DV_DIR)/large
	@verilator $(VERILATOR_UNIT) $(BUF_DV_FLAGS) $(COV_FLAGS) -DLNH_BUF_TB_LARGE -Mdir $(BUF_DV_DIR)/large $(BUF_DV_SRC) \
		> $(BUF_DV_DIR)/large/build.log 2>&1 \
		|| { echo "FAIL buf: build error, see $(BUF_DV_DIR)/large/build.log"; exit 1; }

# $(call lnh_buf_dv_run,test name,build,plusargs)
# A failed assertion stops the simulation without a result line, so one is supplied from the log.
define lnh_buf_dv_run
.PHONY: test-$(1)
test-$(1): $(BUF_DV_DIR)/$(2)/Vlnh_buf_tb
	@$(BUF_DV_DIR)/$(2)/Vlnh_buf_tb +name=$(1) $(3) +verilator+rand+reset+2 +verilator+seed+7 $(MUTANT_ARGS) \
		$(call cov_file,$(1)) > $(BUF_DV_DIR)/$(1).log 2>&1; status=$$$$?; \
		grep -E '^(PASS|FAIL) $(1)' $(BUF_DV_DIR)/$(1).log || \
		echo "FAIL $(1): simulation stopped, $$$$(grep -m1 -E '%(Error|Fatal)' $(BUF_DV_DIR)/$(1).log)"; \
		if [ $$$$status -ne 0 ] || ! grep -qx 'PASS $(1)' $(BUF_DV_DIR)/$(1).log; then exit 1; fi

$(RESULTS)/$(1).rc: $(BUF_DV_DIR)/$(2)/Vlnh_buf_tb
endef

$(eval $(call lnh_buf_dv_run,buf_directed,small,+mode=directed +seed=11))
$(eval $(call lnh_buf_dv_run,buf_random,small,+mode=random +seed=1 +cycles=200000))
$(eval $(call lnh_buf_dv_run,buf_random_large,large,+mode=random +seed=1 +cycles=100000))
$(eval $(call lnh_buf_dv_run,buf_x2,small,+mode=x2 +seed=3 +cycles=12000))
$(eval $(call lnh_buf_dv_run,buf_x2_large,large,+mode=x2 +seed=3 +cycles=12000))

# port 0's writer of the large build alone, in the environment of the line queue jobs of make formal
BUF_WRITER_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv \
	$(RTL_DIR)/core/lnh_buf_pkg.sv \
	$(RTL_DIR)/common/lnh_fifo.sv \
	$(RTL_DIR)/common/lnh_rr_arb.sv \
	$(RTL_DIR)/core/lnh_buf_arb.sv \
	$(RTL_DIR)/core/lnh_buf_writer.sv \
	formal/lnh_buf_writer_fv.sv \
	dv/buf/lnh_buf_writer_tb.sv

$(eval $(call lnh_verilator_test,buf_line_queue,lnh_buf_writer_tb,$(BUF_WRITER_SRC),,+case=fill))

# the overflow case runs on the binary of buf_line_queue
.PHONY: test-buf_line_queue_over
test-buf_line_queue_over: $(TEST_BUILD)/buf_line_queue/sim
	@$< +name=buf_line_queue_over +verilator+quiet +case=over $(MUTANT_ARGS) $(call cov_file,buf_line_queue_over)

$(RESULTS)/buf_line_queue_over.rc: $(TEST_BUILD)/buf_line_queue/sim

TESTS += buf_line_queue buf_line_queue_over
