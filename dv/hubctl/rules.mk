TESTS += hubctl_regs hubctl_regs_large

HUBCTL_DIR := $(TEST_BUILD)/hubctl
HUBCTL_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv \
	$(RTL_DIR)/common/lnh_fifo.sv \
	$(RTL_DIR)/common/lnh_rr_arb.sv \
	$(RTL_DIR)/core/lnh_hubctl_counter.sv \
	$(RTL_DIR)/core/lnh_hubctl_mbx.sv \
	$(RTL_DIR)/core/lnh_hubctl_lmp.sv \
	$(RTL_DIR)/core/lnh_hubctl.sv \
	dv/hubctl/lnh_hubctl_tb.sv

# $(call lnh_hubctl_test,test name,build directory,verilator flags)
# A failed assertion stops the simulation without a result line, so one is supplied.
define lnh_hubctl_test
$(2)/Vlnh_hubctl_tb: $(HUBCTL_SRC) lint/verilator.vlt
	@mkdir -p $(2)
	@verilator $(VERILATOR_UNIT) --binary --timing --assert -j 1 -Wno-fatal lint/verilator.vlt $(COV_FLAGS) $(3) \
		--top-module lnh_hubctl_tb -Mdir $(2) $(HUBCTL_SRC) \
		> $(2)/build.log 2>&1 || { echo "FAIL $(1): build error, see $(2)/build.log"; exit 1; }

$(RESULTS)/$(1).rc: $(2)/Vlnh_hubctl_tb

.PHONY: test-$(1)
test-$(1): $(2)/Vlnh_hubctl_tb
	@$(2)/Vlnh_hubctl_tb +name=$(1) $(MUTANT_ARGS) $(call cov_file,$(1)) > $(2)/run.log 2>&1; status=$$$$?; \
		grep -E '^(PASS|FAIL) $(1)' $(2)/run.log || \
		echo "FAIL $(1): simulation stopped, see $(2)/run.log"; \
		if [ $$$$status -ne 0 ] || ! grep -qx 'PASS $(1)' $(2)/run.log; then exit 1; fi
endef
$(eval $(call lnh_hubctl_test,hubctl_regs,$(HUBCTL_DIR),))
$(eval $(call lnh_hubctl_test,hubctl_regs_large,$(HUBCTL_DIR)_large,-GLARGE=1))
