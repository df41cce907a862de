LINK_TB_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv \
	$(RTL_DIR)/common/lnh_skid.sv \
	$(RTL_DIR)/common/lnh_tick_timer.sv \
	$(RTL_DIR)/link/lnh_rx_align.sv \
	$(RTL_DIR)/link/lnh_rx_dpp_strip.sv \
	$(RTL_DIR)/link/lnh_rx_deframer.sv \
	$(RTL_DIR)/link/lnh_tx_framer.sv \
	dv/link/lnh_link_tb.sv

TESTS += deframer_directed link_loopback

LINK_TB_DIR := $(TEST_BUILD)/link

# one binary serves both tests
$(RESULTS)/deframer_directed.rc $(RESULTS)/link_loopback.rc: $(LINK_TB_DIR)/sim
$(LINK_TB_DIR)/sim: $(LINK_TB_SRC) dv/link/lnh_link_tb_tests.svh lint/verilator.vlt
	@mkdir -p $(LINK_TB_DIR)
	@$(VERILATOR_TEST) $(VERILATOR_UNIT) $(COV_FLAGS) -Idv/link --top-module lnh_link_tb --Mdir $(LINK_TB_DIR) -o sim $(LINK_TB_SRC) \
		> $(LINK_TB_DIR)/build.log 2>&1 \
		|| { echo "FAIL link tests: build error, see $(LINK_TB_DIR)/build.log"; exit 1; }

.PHONY: test-deframer_directed test-link_loopback
test-deframer_directed: $(LINK_TB_DIR)/sim
	@$< +name=deframer_directed +verilator+quiet +seed=11 $(MUTANT_ARGS) $(call cov_file,deframer_directed)

test-link_loopback: $(LINK_TB_DIR)/sim
	@$< +name=link_loopback +verilator+quiet +seed=23 $(MUTANT_ARGS) $(call cov_file,link_loopback)
