TESTS += rx_ack_sva tx_replay_sva tx_replay_x2_sva tx_replay_ecc_sva buf_arb_sva buf_slots_sva

FORMAL_SVA_DIR := $(BUILD_DIR)/formal_sva
RX_ACK_SVA_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/common/lnh_fifo.sv $(RTL_DIR)/link/lnh_rx_ack.sv formal/lnh_rx_ack_sva.sv \
	formal/lnh_rx_ack_fv.sv dv/formal_sva/lnh_rx_ack_sva_tb.sv
TX_REPLAY_SVA_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/common/lnh_ram_1r1w.sv $(RTL_DIR)/common/lnh_tick_timer.sv \
	$(RTL_DIR)/common/lnh_secded_pkg.sv $(RTL_DIR)/common/lnh_secded_enc.sv $(RTL_DIR)/common/lnh_secded_dec.sv \
	$(RTL_DIR)/link/lnh_tx_credit.sv $(RTL_DIR)/link/lnh_tx_hdr_buf.sv $(RTL_DIR)/link/lnh_tx_replay.sv formal/lnh_tx_replay_fv_pkg.sv formal/lnh_tx_replay_ref.sv \
	formal/lnh_tx_replay_sva.sv formal/lnh_tx_replay_fv.sv dv/formal_sva/lnh_tx_replay_sva_tb.sv
# the read-error run flips bits ahead of the project's decoder, renamed so that a stand-in can take its place
TX_REPLAY_ECC_SVA_SRC := $(filter-out %/lnh_secded_dec.sv,$(TX_REPLAY_SVA_SRC)) \
	$(FORMAL_SVA_DIR)/lnh_secded_dec_core.sv formal/lnh_secded_dec_flip.sv

BUF_ARB_SVA_SRC := $(RTL_DIR)/common/lnh_rr_arb.sv $(RTL_DIR)/core/lnh_buf_arb.sv formal/lnh_buf_arb_sva.sv \
	formal/lnh_buf_arb_fv.sv dv/formal_sva/lnh_buf_arb_sva_tb.sv
BUF_SLOTS_SVA_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/core/lnh_buf_pkg.sv $(RTL_DIR)/core/lnh_buf_slots.sv \
	formal/lnh_buf_slots_sva.sv formal/lnh_buf_slots_fv.sv dv/formal_sva/lnh_buf_slots_sva_tb.sv

$(FORMAL_SVA_DIR)/lnh_secded_dec_core.sv: $(RTL_DIR)/common/lnh_secded_dec.sv
	@mkdir -p $(FORMAL_SVA_DIR)
	@sed 's/^module lnh_secded_dec$$/module lnh_secded_dec_core/' $< > $@

test-tx_replay_ecc_sva: $(FORMAL_SVA_DIR)/lnh_secded_dec_core.sv

# $(call lnh_formal_sva_test,name,top module,sources,extra verilator options)
define lnh_formal_sva_test
.PHONY: test-$(1)
test-$(1):
	@mkdir -p $(FORMAL_SVA_DIR)/$(1)
	@verilator $(VERILATOR_UNIT) --binary --timing --assert --timescale 1ns/1ps -j 1 -Wno-fatal -Wno-lint -Wno-style \
		$(COV_FLAGS) $(4) --top-module $(2) --Mdir $(FORMAL_SVA_DIR)/$(1) -o sim $(3) > $(FORMAL_SVA_DIR)/$(1)/build.log 2>&1 \
		|| { echo "FAIL $(1): build failed, see $(FORMAL_SVA_DIR)/$(1)/build.log"; exit 1; }
	@$(FORMAL_SVA_DIR)/$(1)/sim +verilator+seed+1 $(call cov_file,$(1)) > $(FORMAL_SVA_DIR)/$(1)/run.log 2>&1; status=$$$$?; \
		grep -E '^(PASS|FAIL) $(1)' $(FORMAL_SVA_DIR)/$(1)/run.log \
		|| echo "FAIL $(1): $$$$(grep -m 1 '%Error' $(FORMAL_SVA_DIR)/$(1)/run.log || echo "stopped without a result (exit $$$$status)")"; \
		grep -q '^PASS $(1)' $(FORMAL_SVA_DIR)/$(1)/run.log && [ $$$$status -eq 0 ]
endef

$(eval $(call lnh_formal_sva_test,rx_ack_sva,lnh_rx_ack_sva_tb,$(RX_ACK_SVA_SRC)))
$(eval $(call lnh_formal_sva_test,tx_replay_sva,lnh_tx_replay_sva_tb,$(TX_REPLAY_SVA_SRC)))
$(eval $(call lnh_formal_sva_test,tx_replay_x2_sva,lnh_tx_replay_sva_tb,$(TX_REPLAY_SVA_SRC),-GX2=1))
$(eval $(call lnh_formal_sva_test,tx_replay_ecc_sva,lnh_tx_replay_sva_tb,$(TX_REPLAY_ECC_SVA_SRC),-GERRORS=2))
$(eval $(call lnh_formal_sva_test,buf_arb_sva,lnh_buf_arb_sva_tb,$(BUF_ARB_SVA_SRC)))
$(eval $(call lnh_formal_sva_test,buf_slots_sva,lnh_buf_slots_sva_tb,$(BUF_SLOTS_SVA_SRC)))
