ITP_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/core/lnh_itp.sv dv/itp/lnh_itp_tb.sv

$(eval $(call lnh_verilator_test,itp,lnh_itp_tb,$(ITP_SRC),-GSEED=95))

TESTS += itp

ITP_LAG_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/link/lnh_rx_align.sv $(RTL_DIR)/link/lnh_rx_scan.sv \
	$(RTL_DIR)/link/lnh_rx_dpp_strip.sv $(RTL_DIR)/link/lnh_rx_deframer.sv \
	dv/itp/lnh_itp_record_lag_tb.sv

$(eval $(call lnh_verilator_test,itp_record_lag,lnh_itp_record_lag_tb,$(ITP_LAG_SRC),-GSEED=97))

TESTS += itp_record_lag
