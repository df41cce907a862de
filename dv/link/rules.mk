LINK_TB_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv \
	$(RTL_DIR)/common/lnh_skid.sv \
	$(RTL_DIR)/common/lnh_tick_timer.sv \
	$(RTL_DIR)/link/lnh_rx_dpp_strip.sv \
	$(RTL_DIR)/link/lnh_rx_deframer.sv \
	$(RTL_DIR)/link/lnh_tx_framer.sv \
	dv/link/lnh_link_tb.sv

TESTS += deframer_directed link_loopback

$(eval $(call lnh_verilator_test,deframer_directed,lnh_link_tb,$(LINK_TB_SRC),-Idv/link,+seed=11))
$(eval $(call lnh_verilator_test,link_loopback,lnh_link_tb,$(LINK_TB_SRC),-Idv/link,+seed=23))
