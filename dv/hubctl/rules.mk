TESTS += hubctl_regs

HUBCTL_DIR := $(TEST_BUILD)/hubctl
HUBCTL_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv \
	$(RTL_DIR)/common/lnh_fifo.sv \
	$(RTL_DIR)/core/lnh_hubctl_counter.sv \
	$(RTL_DIR)/core/lnh_hubctl_mbx.sv \
	$(RTL_DIR)/core/lnh_hubctl.sv \
	dv/hubctl/lnh_hubctl_tb.sv

# a failed assertion stops the simulation without a result line, so one is supplied
.PHONY: test-hubctl_regs
test-hubctl_regs:
	@mkdir -p $(HUBCTL_DIR)
	@verilator $(VERILATOR_UNIT) --binary --timing --assert -j 2 -Wno-fatal lint/verilator.vlt \
		--top-module lnh_hubctl_tb -Mdir $(HUBCTL_DIR) $(HUBCTL_SRC) \
		> $(HUBCTL_DIR)/build.log 2>&1 || { echo "FAIL hubctl_regs: build error, see $(HUBCTL_DIR)/build.log"; exit 1; }
	@$(HUBCTL_DIR)/Vlnh_hubctl_tb +name=hubctl_regs > $(HUBCTL_DIR)/run.log 2>&1; status=$$?; \
		grep -E '^(PASS|FAIL) hubctl_regs' $(HUBCTL_DIR)/run.log || \
		echo "FAIL hubctl_regs: simulation stopped, see $(HUBCTL_DIR)/run.log"; \
		if [ $$status -ne 0 ] || ! grep -qx 'PASS hubctl_regs' $(HUBCTL_DIR)/run.log; then exit 1; fi
