LINK_TB_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv \
	$(RTL_DIR)/common/lnh_skid.sv \
	$(RTL_DIR)/common/lnh_tick_timer.sv \
	$(RTL_DIR)/link/lnh_rx_align.sv \
	$(RTL_DIR)/link/lnh_rx_scan.sv \
	$(RTL_DIR)/link/lnh_rx_dpp_strip.sv \
	$(RTL_DIR)/link/lnh_rx_deframer.sv \
	$(RTL_DIR)/link/lnh_tx_pack.sv \
	$(RTL_DIR)/link/lnh_tx_fr_tail.sv \
	$(RTL_DIR)/link/lnh_tx_fr_lcmd.sv \
	$(RTL_DIR)/link/lnh_tx_fr_read.sv \
	$(RTL_DIR)/link/lnh_tx_framer.sv \
	dv/link/lnh_link_tb.sv

TESTS += deframer_directed link_loopback

LINK_TB_DIR := $(TEST_BUILD)/link

# one binary serves both tests
$(RESULTS)/deframer_directed.rc $(RESULTS)/link_loopback.rc: $(LINK_TB_DIR)/sim
$(LINK_TB_DIR)/sim: $(LINK_TB_SRC) dv/link/lnh_link_tb_tests.svh dv/link/lnh_link_tb_bind.svh lint/verilator.vlt
	@mkdir -p $(LINK_TB_DIR)
	@$(VERILATOR_TEST) $(VERILATOR_UNIT) $(COV_FLAGS) -Idv/link --top-module lnh_link_tb --Mdir $(LINK_TB_DIR) -o sim $(LINK_TB_SRC) \
		> $(LINK_TB_DIR)/build.log 2>&1 \
		|| { echo "FAIL link tests: build error, see $(LINK_TB_DIR)/build.log"; exit 1; }

.PHONY: test-deframer_directed test-link_loopback
test-deframer_directed: $(LINK_TB_DIR)/sim
	@$< +name=deframer_directed +verilator+quiet +seed=11 $(MUTANT_ARGS) $(call cov_file,deframer_directed)

test-link_loopback: $(LINK_TB_DIR)/sim
	@$< +name=link_loopback +verilator+quiet +seed=23 $(MUTANT_ARGS) $(call cov_file,link_loopback)

# the deframer at eight lanes, as on port 0
WIDE_TB_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv \
	$(RTL_DIR)/link/lnh_rx_align.sv \
	$(RTL_DIR)/link/lnh_rx_scan.sv \
	$(RTL_DIR)/link/lnh_rx_dpp_strip.sv \
	$(RTL_DIR)/link/lnh_rx_deframer.sv \
	dv/link/lnh_rx_wide_tb.sv

TESTS += deframer_wide_directed deframer_wide_random

WIDE_TB_DIR := $(TEST_BUILD)/link_wide

$(RESULTS)/deframer_wide_directed.rc $(RESULTS)/deframer_wide_random.rc: $(WIDE_TB_DIR)/sim
$(WIDE_TB_DIR)/sim: $(WIDE_TB_SRC) dv/link/lnh_rx_wide_tb_tests.svh dv/link/lnh_link_tb_bind.svh lint/verilator.vlt
	@mkdir -p $(WIDE_TB_DIR)
	@$(VERILATOR_TEST) $(VERILATOR_UNIT) $(COV_FLAGS) -Idv/link --top-module lnh_rx_wide_tb --Mdir $(WIDE_TB_DIR) -o sim \
		$(WIDE_TB_SRC) > $(WIDE_TB_DIR)/build.log 2>&1 \
		|| { echo "FAIL deframer wide tests: build error, see $(WIDE_TB_DIR)/build.log"; exit 1; }

.PHONY: test-deframer_wide_directed test-deframer_wide_random
test-deframer_wide_directed: $(WIDE_TB_DIR)/sim
	@$< +name=deframer_wide_directed +verilator+quiet +seed=11 $(MUTANT_ARGS) $(call cov_file,deframer_wide_directed)

test-deframer_wide_random: $(WIDE_TB_DIR)/sim
	@$< +name=deframer_wide_random +verilator+quiet +seed=37 $(MUTANT_ARGS) $(call cov_file,deframer_wide_random)
