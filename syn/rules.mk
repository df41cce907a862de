BUILD ?= small
SYN_WORK ?= $(abspath $(BUILD_DIR))/syn
SYN_CORES ?= 4
SYN_CONFIG := $(abspath syn/config.mk)
SYN_STA := $(abspath syn/lnh_sta.tcl)

# unit configurations
# lnh_port is built as the upstream port (PORT 0) or as a downstream port (PORT 1). Every downstream port
# has the same logic, so port 1 stands for all of them.
PORT_CONFIG ?= upstream
PORT_CONFIGS := upstream downstream
lnh_port_params_upstream := PORT 0
lnh_port_params_downstream := PORT 1

# units that take the build configuration in CFG
cfg_units := lnh_buf lnh_hubctl lnh_hubctl_lmp lnh_hubctl_mbx lnh_itp lnh_port lnh_router lnh_rx_ack lnh_sched
cfg_small := lnh_pkg::LNH_CFG_SMALL
cfg_large := lnh_pkg::LNH_CFG_LARGE

# The pool units have integer parameters whose defaults are small sizes. In the large build they take the
# values that lnh_buf gives them there, the writer and reader those of port 0, which are the largest.
pool_units := lnh_buf_arb lnh_buf_bank lnh_buf_hstore lnh_buf_reader lnh_buf_slots lnh_buf_writer
lnh_buf_arb_params_large := NUM_REQ 18 BANKS 4 BANK 0
lnh_buf_bank_params_large := NUM_EP 9 BANKS 4 BANK 0
lnh_buf_hstore_params_large := NUM_EP 9 NUM_SLOTS 27
lnh_buf_reader_params_large := ENDPOINT 0 NUM_SLOTS 27 BANKS 4 LINES 6 BEAT_BYTES 8
lnh_buf_slots_params_large := NUM_PORTS 8 NUM_SLOTS 27 NUM_REL 18 PORT0_SLOTS 5
lnh_buf_writer_params_large := ENDPOINT 0 NUM_PORTS 8 BANKS 4 LINES 8 BEAT_BYTES 8 FIRST_SLOT 0 OWN_SLOTS 5

unit_work = $(UNIT)$(if $(filter lnh_port,$(UNIT)),_$(PORT_CONFIG))_$(BUILD)
unit_params = $(strip $(if $(filter lnh_port,$(UNIT)),$(lnh_port_params_$(PORT_CONFIG))) \
	$(if $(filter $(cfg_units),$(UNIT)),CFG $(cfg_$(BUILD))) $($(UNIT)_params_$(BUILD)))

# $(call lnh_flow,top,build[,work folder[,top parameters]]) starts the flow for one top in its own work folder
lnh_work = $(SYN_WORK)/$(or $(3),$(1))
lnh_flow = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) \
	DESIGN_NAME=$(1) LNH_BUILD=$(2) WORK_HOME=$(lnh_work) NUM_CORES=$(SYN_CORES) \
	$(if $(4),VERILOG_TOP_PARAMS="$(4)")

lnh_reports = $(lnh_work)/reports/asap7/$(1)/base

# $(call lnh_signoff,top,build,stage,target name[,work folder[,top parameters]])
define lnh_signoff
	@rm -f $(call lnh_reports,$(1),,$(5))/lnh_sta_$(3).txt $(call lnh_reports,$(1),,$(5))/lnh_units_$(3).txt
	-@$(call lnh_flow,$(1),$(2),$(5),$(6)) run RUN_SCRIPT=$(SYN_STA) RUN_LOG_NAME_STEM=lnh_sta_$(3) \
		LNH_STAGE=$(3) > /dev/null 2>&1
	@test -f $(call lnh_reports,$(1),,$(5))/lnh_paths_$(3).txt && cat $(call lnh_reports,$(1),,$(5))/lnh_paths_$(3).txt || true
	@test -f $(call lnh_reports,$(1),,$(5))/lnh_sta_$(3).txt \
		|| { echo "FAIL $(4): timing summary missing, see $(call lnh_work,$(1),,$(5))/logs"; exit 1; }
	@test -f $(call lnh_reports,$(1),,$(5))/lnh_units_$(3).txt \
		|| { echo "FAIL $(4): unit table missing, see $(call lnh_work,$(1),,$(5))/logs"; exit 1; }
	@cat $(call lnh_reports,$(1),,$(5))/lnh_units_$(3).txt
	@cat $(call lnh_reports,$(1),,$(5))/lnh_sta_$(3).txt
	@tail -n 1 $(call lnh_reports,$(1),,$(5))/lnh_sta_$(3).txt | grep -q '^PASS$$' \
		|| { echo "FAIL $(4): $$(tail -n 1 $(call lnh_reports,$(1),,$(5))/lnh_sta_$(3).txt)"; exit 1; }
	@echo "PASS $(4)"
endef

.PHONY: synth synth-unit place pnr pnr-unit syn-flow-home syn-unit-config unit-paths

syn-flow-home:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
		|| { echo "FAIL syn: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }

synth: syn-flow-home
	@test -f "$(RTL_DIR)/lnh_$(BUILD).f" || { echo "FAIL synth-$(BUILD): no file list for build $(BUILD)"; exit 1; }
	$(call lnh_flow,lnh_hub_$(BUILD),$(BUILD)) synth \
		|| { echo "FAIL synth-$(BUILD): the flow stopped in synthesis"; exit 1; }
	$(call lnh_signoff,lnh_hub_$(BUILD),$(BUILD),synth,synth-$(BUILD))

syn-unit-config:
	@test -n "$(UNIT)" || { echo "FAIL $(UNIT_TARGET): UNIT is not set"; exit 1; }
	@test -n "$(filter $(BUILDS),$(BUILD))" \
		|| { echo "FAIL $(UNIT_TARGET): BUILD must be one of $(BUILDS)"; exit 1; }
	@test "$(BUILD)" = small || test -n "$(filter $(cfg_units) $(pool_units),$(UNIT))" \
		|| { echo "FAIL $(UNIT_TARGET): $(UNIT) has the same parameters in every build, use BUILD=small"; exit 1; }
	@test "$(UNIT)" = lnh_port || test "$(origin PORT_CONFIG)" = file \
		|| { echo "FAIL $(UNIT_TARGET): PORT_CONFIG applies to lnh_port only"; exit 1; }
	@test -z "$(filter lnh_port,$(UNIT))" || test -n "$(filter $(PORT_CONFIGS),$(PORT_CONFIG))" \
		|| { echo "FAIL $(UNIT_TARGET): PORT_CONFIG must be upstream or downstream"; exit 1; }

synth-unit: UNIT_TARGET = synth-unit
synth-unit: syn-flow-home syn-unit-config
	$(call lnh_flow,$(UNIT),$(BUILD),$(unit_work),$(unit_params)) synth \
		|| { echo "FAIL synth-unit-$(unit_work): the flow stopped in synthesis"; exit 1; }
	$(call lnh_signoff,$(UNIT),$(BUILD),synth,synth-unit-$(unit_work),$(unit_work),$(unit_params))

# A hub placed but not routed, for the timing of the paths between units. Timing- and routability-driven
# global placement took 28 minutes for lnh_buf alone, a quarter of the small hub, so the hub is placed for wire
# length only.
place: syn-flow-home
	@test -f "$(RTL_DIR)/lnh_$(BUILD).f" || { echo "FAIL place-$(BUILD): no file list for build $(BUILD)"; exit 1; }
	$(call lnh_flow,lnh_hub_$(BUILD),$(BUILD)) place GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0 \
		|| { echo "FAIL place-$(BUILD): the flow stopped before the end of placement"; exit 1; }
	$(call lnh_signoff,lnh_hub_$(BUILD),$(BUILD),place,place-$(BUILD))

pnr: syn-flow-home
	@test -f "$(RTL_DIR)/lnh_$(BUILD).f" || { echo "FAIL pnr-$(BUILD): no file list for build $(BUILD)"; exit 1; }
	$(call lnh_flow,lnh_hub_$(BUILD),$(BUILD)) finish \
		|| { echo "FAIL pnr-$(BUILD): the flow stopped before the final report"; exit 1; }
	$(call lnh_signoff,lnh_hub_$(BUILD),$(BUILD),final,pnr-$(BUILD))

pnr-unit: UNIT_TARGET = pnr-unit
pnr-unit: syn-flow-home syn-unit-config
	$(call lnh_flow,$(UNIT),$(BUILD),$(unit_work),$(unit_params)) finish \
		|| { echo "FAIL pnr-unit-$(unit_work): the flow stopped before the final report"; exit 1; }
	$(call lnh_signoff,$(UNIT),$(BUILD),final,pnr-unit-$(unit_work),$(unit_work),$(unit_params))

# combinational paths from an input to an output of each unit that a hub keeps as a module
unit-paths:
	@test -f "$(RTL_DIR)/lnh_$(BUILD).f" || { echo "FAIL unit-paths-$(BUILD): no file list for build $(BUILD)"; exit 1; }
	@rm -rf $(SYN_WORK)/unit_paths_$(BUILD)
	@mkdir -p $(SYN_WORK)/unit_paths_$(BUILD)
	@LNH_RTL=$(RTL_DIR) LNH_BUILD=$(BUILD) LNH_WORK=$(SYN_WORK)/unit_paths_$(BUILD) TMPDIR=/tmp \
		$(YOSYS) -q -l $(SYN_WORK)/unit_paths_$(BUILD)/yosys.log -c syn/lnh_unit_paths.tcl > /dev/null \
		|| { echo "FAIL unit-paths-$(BUILD): yosys stopped, see $(SYN_WORK)/unit_paths_$(BUILD)/yosys.log"; exit 1; }
	@cat $(SYN_WORK)/unit_paths_$(BUILD)/unit_paths.txt
	@echo "unit-paths-$(BUILD): $$(wc -l < $(SYN_WORK)/unit_paths_$(BUILD)/unit_paths.txt) lines"
