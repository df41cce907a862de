COMMON_RTL := $(RTL_DIR)/common
COMMON_DV := dv/common
COMMON_RAMS := $(COMMON_RTL)/lnh_ram_1p.sv $(COMMON_RTL)/lnh_ram_1r1w.sv $(COMMON_DV)/lnh_ram_tb.sv
COMMON_FAKERAMS := $(COMMON_RAMS) $(COMMON_DV)/lnh_fakeram_models.sv
COMMON_SECDED := $(COMMON_RTL)/lnh_secded_pkg.sv $(COMMON_RTL)/lnh_secded_enc.sv \
	$(COMMON_RTL)/lnh_secded_dec.sv $(COMMON_DV)/lnh_secded_tb.sv

# fifo depths: single entry, not a power of two, power of two
$(eval $(call lnh_verilator_test,common_fifo_d1,lnh_fifo_tb,$(COMMON_RTL)/lnh_fifo.sv $(COMMON_DV)/lnh_fifo_tb.sv,-GDEPTH=1 -GSEED=11))
$(eval $(call lnh_verilator_test,common_fifo_d3,lnh_fifo_tb,$(COMMON_RTL)/lnh_fifo.sv $(COMMON_DV)/lnh_fifo_tb.sv,-GDEPTH=3 -GSEED=12))
$(eval $(call lnh_verilator_test,common_fifo_d4,lnh_fifo_tb,$(COMMON_RTL)/lnh_fifo.sv $(COMMON_DV)/lnh_fifo_tb.sv,-GDEPTH=4 -GSEED=13))
$(eval $(call lnh_verilator_test,common_skid,lnh_skid_tb,$(COMMON_RTL)/lnh_skid.sv $(COMMON_DV)/lnh_skid_tb.sv,-GSEED=21))

$(eval $(call lnh_verilator_test,common_rr_arb_n1,lnh_rr_arb_tb,$(COMMON_RTL)/lnh_rr_arb.sv $(COMMON_DV)/lnh_rr_arb_tb.sv,-GN=1 -GSEED=31))
$(eval $(call lnh_verilator_test,common_rr_arb_n5,lnh_rr_arb_tb,$(COMMON_RTL)/lnh_rr_arb.sv $(COMMON_DV)/lnh_rr_arb_tb.sv,-GN=5 -GSEED=32))
$(eval $(call lnh_verilator_test,common_rr_arb_n8,lnh_rr_arb_tb,$(COMMON_RTL)/lnh_rr_arb.sv $(COMMON_DV)/lnh_rr_arb_tb.sv,-GN=8 -GSEED=33))

# behavioural arrays with the backdoor tasks, then the macro tiling
$(eval $(call lnh_verilator_test,common_ram_1p,lnh_ram_tb,$(COMMON_RAMS),-GWIDTH=288 -GDEPTH=256 -GSEED=41))
$(eval $(call lnh_verilator_test,common_ram_1r1w,lnh_ram_tb,$(COMMON_RAMS),-DLNH_TB_TWO_PORT -GWIDTH=30 -GDEPTH=200 -GSEED=42))
$(eval $(call lnh_verilator_test,common_fakeram_1p,lnh_ram_tb,$(COMMON_FAKERAMS),-DLNH_FAKERAM -GWIDTH=40 -GDEPTH=600 -GSEED=43))
$(eval $(call lnh_verilator_test,common_fakeram_1r1w_64,lnh_ram_tb,$(COMMON_FAKERAMS),-DLNH_FAKERAM -DLNH_TB_TWO_PORT -GWIDTH=100 -GDEPTH=64 -GSEED=44))
$(eval $(call lnh_verilator_test,common_fakeram_1r1w_200,lnh_ram_tb,$(COMMON_FAKERAMS),-DLNH_FAKERAM -DLNH_TB_TWO_PORT -GWIDTH=30 -GDEPTH=200 -GSEED=45))
$(eval $(call lnh_verilator_test,common_fakeram_1r1w_32,lnh_ram_tb,$(COMMON_FAKERAMS),-DLNH_FAKERAM -DLNH_TB_TWO_PORT -GWIDTH=150 -GDEPTH=32 -GSEED=46))

$(eval $(call lnh_verilator_test,common_secded,lnh_secded_tb,$(COMMON_SECDED),-GSEED=51))
$(eval $(call lnh_verilator_test,common_rst_sync,lnh_rst_sync_tb,$(COMMON_RTL)/lnh_rst_sync.sv $(COMMON_DV)/lnh_rst_sync_tb.sv,-GSEED=61))
$(eval $(call lnh_verilator_test,common_tick_timer,lnh_tick_timer_tb,$(COMMON_RTL)/lnh_tick_timer.sv $(COMMON_DV)/lnh_tick_timer_tb.sv,-GSEED=71))
$(eval $(call lnh_verilator_test,common_crc,lnh_crc_tb,$(RTL_DIR)/pkg/lnh_pkg.sv $(COMMON_DV)/lnh_crc_tb.sv,-GSEED=81))

TESTS += common_fifo_d1 common_fifo_d3 common_fifo_d4 common_skid \
	common_rr_arb_n1 common_rr_arb_n5 common_rr_arb_n8 \
	common_ram_1p common_ram_1r1w common_fakeram_1p \
	common_fakeram_1r1w_64 common_fakeram_1r1w_200 common_fakeram_1r1w_32 \
	common_secded common_rst_sync common_tick_timer common_crc
