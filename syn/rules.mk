BUILD ?= small
SYN_WORK ?= $(abspath $(BUILD_DIR))/syn
SYN_CORES ?= 4
SYN_CONFIG := $(abspath syn/config.mk)
SYN_STA := $(abspath syn/lnh_sta.tcl)

# $(call lnh_flow,top,build) starts the flow for one top in its own work folder
lnh_flow = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) \
	DESIGN_NAME=$(1) LNH_BUILD=$(2) WORK_HOME=$(SYN_WORK)/$(1) NUM_CORES=$(SYN_CORES)

lnh_reports = $(SYN_WORK)/$(1)/reports/asap7/$(1)/base

# $(call lnh_signoff,top,build,stage,target name)
define lnh_signoff
	@rm -f $(call lnh_reports,$(1))/lnh_sta_$(3).txt $(call lnh_reports,$(1))/lnh_units_$(3).txt
	-@$(call lnh_flow,$(1),$(2)) run RUN_SCRIPT=$(SYN_STA) RUN_LOG_NAME_STEM=lnh_sta_$(3) \
		LNH_STAGE=$(3) > /dev/null 2>&1
	@test -f $(call lnh_reports,$(1))/lnh_paths_$(3).txt && cat $(call lnh_reports,$(1))/lnh_paths_$(3).txt || true
	@test -f $(call lnh_reports,$(1))/lnh_sta_$(3).txt \
		|| { echo "FAIL $(4): timing summary missing, see $(SYN_WORK)/$(1)/logs"; exit 1; }
	@test -f $(call lnh_reports,$(1))/lnh_units_$(3).txt \
		|| { echo "FAIL $(4): unit table missing, see $(SYN_WORK)/$(1)/logs"; exit 1; }
	@cat $(call lnh_reports,$(1))/lnh_units_$(3).txt
	@cat $(call lnh_reports,$(1))/lnh_sta_$(3).txt
	@tail -n 1 $(call lnh_reports,$(1))/lnh_sta_$(3).txt | grep -q '^PASS$$' \
		|| { echo "FAIL $(4): $$(tail -n 1 $(call lnh_reports,$(1))/lnh_sta_$(3).txt)"; exit 1; }
	@echo "PASS $(4)"
endef

.PHONY: synth synth-unit pnr pnr-unit syn-flow-home

syn-flow-home:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
		|| { echo "FAIL syn: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }

synth: syn-flow-home
	@test -f "$(RTL_DIR)/lnh_$(BUILD).f" || { echo "FAIL synth-$(BUILD): no file list for build $(BUILD)"; exit 1; }
	$(call lnh_flow,lnh_hub_$(BUILD),$(BUILD)) synth \
		|| { echo "FAIL synth-$(BUILD): the flow stopped in synthesis"; exit 1; }
	$(call lnh_signoff,lnh_hub_$(BUILD),$(BUILD),synth,synth-$(BUILD))

synth-unit: syn-flow-home
	@test -n "$(UNIT)" || { echo "FAIL synth-unit: UNIT is not set"; exit 1; }
	$(call lnh_flow,$(UNIT),small) synth \
		|| { echo "FAIL synth-unit-$(UNIT): the flow stopped in synthesis"; exit 1; }
	$(call lnh_signoff,$(UNIT),small,synth,synth-unit-$(UNIT))

pnr: syn-flow-home
	@test -f "$(RTL_DIR)/lnh_$(BUILD).f" || { echo "FAIL pnr-$(BUILD): no file list for build $(BUILD)"; exit 1; }
	$(call lnh_flow,lnh_hub_$(BUILD),$(BUILD)) finish \
		|| { echo "FAIL pnr-$(BUILD): the flow stopped before the final report"; exit 1; }
	$(call lnh_signoff,lnh_hub_$(BUILD),$(BUILD),final,pnr-$(BUILD))

pnr-unit: syn-flow-home
	@test -n "$(UNIT)" || { echo "FAIL pnr-unit: UNIT is not set"; exit 1; }
	$(call lnh_flow,$(UNIT),small) finish \
		|| { echo "FAIL pnr-unit-$(UNIT): the flow stopped before the final report"; exit 1; }
	$(call lnh_signoff,$(UNIT),small,final,pnr-unit-$(UNIT))
