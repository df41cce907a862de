CORE_TB_BUILD := $(TEST_BUILD)/core
CORE_TB_RTL := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/core/lnh_buf_pkg.sv $(RTL_DIR)/common/lnh_fifo.sv $(RTL_DIR)/common/lnh_skid.sv \
	$(RTL_DIR)/common/lnh_rr_arb.sv
CORE_TB_FLAGS := --binary --timing --assert -j 1 -Wno-fatal -Wno-lint -Wno-style

TESTS += router_smoke sched_smoke

# $(call lnh_core_smoke,name,unit)
define lnh_core_smoke
$(CORE_TB_BUILD)/$(1)/Vlnh_$(2)_smoke_tb: $(CORE_TB_RTL) $(RTL_DIR)/core/lnh_$(2).sv dv/core/lnh_$(2)_smoke_tb.sv
	@mkdir -p $(CORE_TB_BUILD)
	@verilator $(VERILATOR_UNIT) $(CORE_TB_FLAGS) $(COV_FLAGS) -Mdir $(CORE_TB_BUILD)/$(1) --top-module lnh_$(2)_smoke_tb \
		$(CORE_TB_RTL) $(RTL_DIR)/core/lnh_$(2).sv dv/core/lnh_$(2)_smoke_tb.sv > $(CORE_TB_BUILD)/$(1).log 2>&1 \
		|| { echo "FAIL $(1): build error"; exit 1; }

$(RESULTS)/$(1).rc: $(CORE_TB_BUILD)/$(1)/Vlnh_$(2)_smoke_tb

.PHONY: test-$(1)
test-$(1): $(CORE_TB_BUILD)/$(1)/Vlnh_$(2)_smoke_tb
	$$< +verilator+quiet $(MUTANT_ARGS) $(call cov_file,$(1)) | tee $(CORE_TB_BUILD)/$(1).out | grep -E '^(PASS|FAIL) ' \
		; grep -q '^PASS $(1)$$$$' $(CORE_TB_BUILD)/$(1).out \
		|| { grep -q '^FAIL ' $(CORE_TB_BUILD)/$(1).out || echo "FAIL $(1): simulation error"; exit 1; }
endef
$(eval $(call lnh_core_smoke,router_smoke,router))
$(eval $(call lnh_core_smoke,sched_smoke,sched))
