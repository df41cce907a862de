GLS_BUILD := $(BUILD_DIR)/gls
GLS_DIR := dv/gls
SYN_WORK ?= $(abspath $(BUILD_DIR))/syn
GLS_NETLIST := $(SYN_WORK)/lnh_hub_small/results/asap7/lnh_hub_small/base/1_2_yosys.v
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_MODELS := $(GLS_DIR)/lnh_gls_fakeram.v

# Verilator takes the flip-flops and latches from lnh_gls_seq.v instead of the platform's sequential models
GLS_VERILATOR_CELLS = $(filter-out $(wildcard $(GLS_CELL_DIR)/*SEQ*),$(GLS_CELLS)) $(GLS_DIR)/lnh_gls_seq.v
GLS_TESTS := top_smoke top_errors top_x2_smoke
gls_args_top_x2_smoke := +test=top_smoke +up_mode=2x2 +seed=5
GLS_TOP_DEPS := $(RTL_DIR)/pkg/lnh_pkg.sv $(wildcard dv/top/*.sv dv/top/*.svh dv/top/model/lnh_ref.*) lint/verilator.vlt
GLS_VERILATOR_WAIVERS := -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD

.PHONY: gls gls-netlist gls-cells gls-xcheck $(GLS_TESTS:%=gls-%)

# The netlist check runs in Icarus, which starts every register at X. Icarus reads neither lnh_pkg nor the
# DPI-C imports of dv/top, so the tests of dv/top run on the netlist in Verilator.
gls:
	@status=0; \
	$(MAKE) --no-print-directory gls-netlist || exit 1; \
	for step in gls-cells gls-xcheck $(GLS_TESTS:%=gls-%); do \
		$(MAKE) --no-print-directory $$step || status=1; \
	done; \
	exit $$status

gls-netlist: syn-flow-home
	@$(call lnh_flow,lnh_hub_small,small) synth > /dev/null \
		|| { echo "FAIL gls: the flow stopped in synthesis, see $(SYN_WORK)/lnh_hub_small/logs"; exit 1; }
	@test -f $(GLS_NETLIST) || { echo "FAIL gls: no netlist at $(GLS_NETLIST)"; exit 1; }

$(GLS_NETLIST):
	@echo "FAIL gls: no netlist at $@, make gls synthesizes it"; exit 1

# lnh_gls_seq.v against the platform's sequential models, renamed so that both can be read
$(GLS_BUILD)/cells/sim.vvp: $(GLS_DIR)/lnh_gls_seq_tb.v $(GLS_DIR)/lnh_gls_seq.v
	@mkdir -p $(GLS_BUILD)/cells
	@test -n "$(wildcard $(GLS_CELL_DIR)/*SEQ*)" || { echo "FAIL gls-cells: no sequential models in $(GLS_CELL_DIR)"; exit 1; }
	@sed -E 's/^module ([A-Za-z0-9]+)_ASAP7_75t_R/module \1_platform/' $(wildcard $(GLS_CELL_DIR)/*SEQ*) \
		> $(GLS_BUILD)/cells/platform_seq.v
	@iverilog -g2012 -s lnh_gls_seq_tb -o $@ $(GLS_DIR)/lnh_gls_seq_tb.v $(GLS_DIR)/lnh_gls_seq.v \
		$(GLS_BUILD)/cells/platform_seq.v > $(GLS_BUILD)/cells/build.log 2>&1 \
		|| { echo "FAIL gls-cells: Icarus build error, see $(GLS_BUILD)/cells/build.log"; exit 1; }

gls-cells: $(GLS_BUILD)/cells/sim.vvp
	@cd $(GLS_BUILD)/cells && vvp -n sim.vvp > run.log 2>&1; true
	@grep -h "comparisons" $(GLS_BUILD)/cells/run.log || true
	@grep -qx "PASS gls_cells" $(GLS_BUILD)/cells/run.log && echo "PASS gls-cells" \
		|| { echo "FAIL gls-cells: see $(GLS_BUILD)/cells/run.log"; exit 1; }

# the same directed run on the RTL gives the trace that the netlist must repeat
$(GLS_BUILD)/rtl/sim: $(GLS_DIR)/lnh_gls_tb.v $(wildcard $(RTL_DIR)/*.f $(RTL_DIR)/*/*.sv)
	@mkdir -p $(GLS_BUILD)/rtl
	@$(VERILATOR) --binary --timing -j 2 $(GLS_VERILATOR_WAIVERS) lint/verilator.vlt --x-assign unique --x-initial unique \
		-DLNH_NO_SVA -F $(LIST_small) $< --top-module lnh_gls_tb --Mdir $(GLS_BUILD)/rtl -o sim \
		-MAKEFLAGS OPT_FAST=-O1 > $(GLS_BUILD)/rtl/build.log 2>&1 \
		|| { echo "FAIL gls-xcheck: RTL build error, see $(GLS_BUILD)/rtl/build.log"; exit 1; }

$(GLS_BUILD)/xcheck/sim.vvp: $(GLS_DIR)/lnh_gls_tb.v $(GLS_MODELS) $(GLS_NETLIST)
	@mkdir -p $(GLS_BUILD)/xcheck
	@iverilog -g2012 -s lnh_gls_tb -o $@ $< $(GLS_MODELS) $(GLS_NETLIST) $(GLS_CELLS) \
		> $(GLS_BUILD)/xcheck/build.log 2>&1 \
		|| { echo "FAIL gls-xcheck: Icarus build error, see $(GLS_BUILD)/xcheck/build.log"; exit 1; }

gls-xcheck: $(GLS_BUILD)/rtl/sim $(GLS_BUILD)/xcheck/sim.vvp
	@cd $(GLS_BUILD)/rtl && ./sim +verilator+rand+reset+2 +verilator+seed+5 > run.log 2>&1; true
	@cd $(GLS_BUILD)/xcheck && vvp -n sim.vvp > run.log 2>&1; true
	@grep -h "sent\|seen\|errors" $(GLS_BUILD)/xcheck/run.log
	@grep -qx "PASS gls_xcheck" $(GLS_BUILD)/rtl/run.log \
		|| { echo "FAIL gls-xcheck: the RTL run failed, see $(GLS_BUILD)/rtl/run.log"; exit 1; }
	@grep -qx "PASS gls_xcheck" $(GLS_BUILD)/xcheck/run.log \
		|| { echo "FAIL gls-xcheck: see $(GLS_BUILD)/xcheck/run.log"; exit 1; }
	@cmp -s $(GLS_BUILD)/rtl/trace.txt $(GLS_BUILD)/xcheck/trace.txt \
		|| { echo "FAIL gls-xcheck: the netlist's outputs differ from the RTL's, first at cycle" \
			"$$(diff $(GLS_BUILD)/rtl/trace.txt $(GLS_BUILD)/xcheck/trace.txt | sed -n 's/^> \([0-9]*\) .*/\1/p' | head -n 1)"; exit 1; }
	@echo "PASS gls-xcheck"

# the top-level testbench on the netlist, with random initial values in place of X
$(GLS_BUILD)/top/sim: $(GLS_TOP_DEPS) $(GLS_MODELS) $(GLS_DIR)/lnh_gls_seq.v $(GLS_NETLIST)
	@mkdir -p $(GLS_BUILD)/top
	@$(CC) -O2 -Wall -c -o $(GLS_BUILD)/top/lnh_ref.o dv/top/model/lnh_ref.c \
		|| { echo "FAIL gls-top: build error in the reference model"; exit 1; }
	@$(VERILATOR) --cc --exe --main --timing --assert $(GLS_VERILATOR_WAIVERS) lint/verilator.vlt $(DV_TOP_FLAGS) -DLNH_GLS \
		--top-module lnh_tb_top --Mdir $(GLS_BUILD)/top -o sim $(RTL_DIR)/pkg/lnh_pkg.sv $(GLS_MODELS) \
		$(GLS_NETLIST) $(GLS_VERILATOR_CELLS) dv/top/lnh_tb_pkg.sv dv/top/lnh_tb_top.sv \
		$(abspath $(GLS_BUILD)/top/lnh_ref.o) > $(GLS_BUILD)/top/build.log 2>&1 \
		|| { echo "FAIL gls-top: build error, see $(GLS_BUILD)/top/build.log"; exit 1; }
	+@$(MAKE) --no-print-directory -C $(GLS_BUILD)/top -f Vlnh_tb_top.mk OPT_FAST=-O1 sim \
		>> $(GLS_BUILD)/top/build.log 2>&1 \
		|| { echo "FAIL gls-top: build error, see $(GLS_BUILD)/top/build.log"; exit 1; }

$(GLS_TESTS:%=gls-%): gls-%: $(GLS_BUILD)/top/sim
	@$< +name=$* $(gls_args_$*) $(DV_TOP_RUN) > $(GLS_BUILD)/$*.log 2>&1; true
	@tail -n 3 $(GLS_BUILD)/$*.log
	@grep -qx "PASS $*" $(GLS_BUILD)/$*.log && echo "PASS gls-$*" || { echo "FAIL gls-$*: see $(GLS_BUILD)/$*.log"; exit 1; }
