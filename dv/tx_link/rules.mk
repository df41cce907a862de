TESTS += tx_link_lbad

TX_LINK_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/common/lnh_ram_1r1w.sv $(RTL_DIR)/common/lnh_tick_timer.sv \
	$(RTL_DIR)/common/lnh_skid.sv $(RTL_DIR)/common/lnh_secded_pkg.sv $(RTL_DIR)/common/lnh_secded_enc.sv $(RTL_DIR)/common/lnh_secded_dec.sv \
	$(RTL_DIR)/link/lnh_tx_replay.sv $(RTL_DIR)/link/lnh_tx_fr_read.sv $(RTL_DIR)/link/lnh_tx_fr_tail.sv $(RTL_DIR)/link/lnh_tx_pack.sv \
	$(RTL_DIR)/link/lnh_tx_framer.sv \
	dv/tx_link/lnh_tx_link_tb.sv

$(eval $(call lnh_verilator_test,tx_link_lbad,lnh_tx_link_tb,$(TX_LINK_SRC),,+seed=3))
