TX_ITP_PATCH_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/link/lnh_tx_itp_patch.sv dv/tx_itp_patch/lnh_tx_itp_patch_tb.sv

$(eval $(call lnh_verilator_test,tx_itp_patch,lnh_tx_itp_patch_tb,$(TX_ITP_PATCH_SRC),-GSEED=91))

TESTS += tx_itp_patch

# the patch at eight lanes, with words of one to eight symbols
$(eval $(call lnh_verilator_test,tx_itp_patch_wide,lnh_tx_itp_patch_tb,$(TX_ITP_PATCH_SRC),-GSEED=93 -GLANES=8))

TESTS += tx_itp_patch_wide
