TESTS += tx_link_lbad

TX_LINK_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/common/lnh_ram_1r1w.sv $(RTL_DIR)/common/lnh_tick_timer.sv \
	$(RTL_DIR)/common/lnh_skid.sv $(RTL_DIR)/common/lnh_secded_pkg.sv $(RTL_DIR)/common/lnh_secded_enc.sv $(RTL_DIR)/common/lnh_secded_dec.sv \
	$(RTL_DIR)/link/lnh_tx_credit.sv $(RTL_DIR)/link/lnh_tx_hdr_buf.sv $(RTL_DIR)/link/lnh_tx_replay.sv $(RTL_DIR)/link/lnh_tx_fr_lcmd.sv \
	$(RTL_DIR)/link/lnh_tx_fr_read.sv $(RTL_DIR)/link/lnh_tx_fr_tail.sv $(RTL_DIR)/link/lnh_tx_pack.sv \
	$(RTL_DIR)/link/lnh_tx_framer.sv \
	dv/tx_link/lnh_tx_link_tb.sv

$(eval $(call lnh_verilator_test,tx_link_lbad,lnh_tx_link_tb,$(TX_LINK_SRC),,+seed=3))

# the framer at eight lanes, one binary for both tests
TX_WIDE_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/common/lnh_tick_timer.sv $(RTL_DIR)/common/lnh_skid.sv \
	$(RTL_DIR)/link/lnh_tx_fr_lcmd.sv $(RTL_DIR)/link/lnh_tx_fr_read.sv $(RTL_DIR)/link/lnh_tx_fr_tail.sv $(RTL_DIR)/link/lnh_tx_pack.sv \
	$(RTL_DIR)/link/lnh_tx_framer.sv dv/tx_link/lnh_tx_wide_tb.sv

TESTS += tx_wide tx_wide_gap

TX_WIDE_DIR := $(TEST_BUILD)/tx_wide

$(RESULTS)/tx_wide.rc $(RESULTS)/tx_wide_gap.rc: $(TX_WIDE_DIR)/sim
$(TX_WIDE_DIR)/sim: $(TX_WIDE_SRC) lint/verilator.vlt
	@mkdir -p $(TX_WIDE_DIR)
	@$(VERILATOR_TEST) $(VERILATOR_UNIT) $(COV_FLAGS) --top-module lnh_tx_wide_tb --Mdir $(TX_WIDE_DIR) -o sim $(TX_WIDE_SRC) \
		> $(TX_WIDE_DIR)/build.log 2>&1 \
		|| { echo "FAIL tx_wide tests: build error, see $(TX_WIDE_DIR)/build.log"; exit 1; }

.PHONY: test-tx_wide test-tx_wide_gap
test-tx_wide: $(TX_WIDE_DIR)/sim
	@$< +name=tx_wide +verilator+quiet +seed=5 $(MUTANT_ARGS) $(call cov_file,tx_wide)

test-tx_wide_gap: $(TX_WIDE_DIR)/sim
	@$< +name=tx_wide_gap +verilator+quiet +seed=7 $(MUTANT_ARGS) $(call cov_file,tx_wide_gap)

# the same random test at four lanes, where one read is open at a time
TESTS += tx_wide4

TX_WIDE4_DIR := $(TEST_BUILD)/tx_wide4

$(RESULTS)/tx_wide4.rc: $(TX_WIDE4_DIR)/sim
$(TX_WIDE4_DIR)/sim: $(TX_WIDE_SRC) lint/verilator.vlt
	@mkdir -p $(TX_WIDE4_DIR)
	@$(VERILATOR_TEST) $(VERILATOR_UNIT) $(COV_FLAGS) -GLANES=4 --top-module lnh_tx_wide_tb --Mdir $(TX_WIDE4_DIR) -o sim $(TX_WIDE_SRC) \
		> $(TX_WIDE4_DIR)/build.log 2>&1 \
		|| { echo "FAIL tx_wide4: build error, see $(TX_WIDE4_DIR)/build.log"; exit 1; }

.PHONY: test-tx_wide4
test-tx_wide4: $(TX_WIDE4_DIR)/sim
	@$< +name=tx_wide4 +verilator+quiet +seed=5 $(MUTANT_ARGS) $(call cov_file,tx_wide4)

# LUP timed against the idle interval, at eight and at four lanes
TX_IDLE_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/common/lnh_tick_timer.sv $(RTL_DIR)/common/lnh_skid.sv \
	$(RTL_DIR)/link/lnh_tx_fr_lcmd.sv $(RTL_DIR)/link/lnh_tx_fr_read.sv $(RTL_DIR)/link/lnh_tx_fr_tail.sv $(RTL_DIR)/link/lnh_tx_pack.sv \
	$(RTL_DIR)/link/lnh_tx_framer.sv dv/tx_link/lnh_tx_idle_tb.sv

$(eval $(call lnh_verilator_test,tx_idle,lnh_tx_idle_tb,$(TX_IDLE_SRC),,+seed=11))
$(eval $(call lnh_verilator_test,tx_idle4,lnh_tx_idle_tb,$(TX_IDLE_SRC),-GLANES=4,+seed=11))
TESTS += tx_idle tx_idle4
