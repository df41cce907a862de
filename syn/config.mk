LNH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
LNH_BUILD ?= small

export PLATFORM = asap7
export DESIGN_NAME ?= lnh_hub_$(LNH_BUILD)

# rtl sources
# A -F list names its files relative to its own folder, nested lists included.
lnh_file_list = $(foreach entry,$(shell sed -e 's|//.*||' -e 's|^[[:space:]]*-F[[:space:]]*|-F:|' $(1)),$(if $(filter -F:%,$(entry)),$(call lnh_file_list,$(dir $(1))$(patsubst -F:%,%,$(entry))),$(dir $(1))$(entry)))

export VERILOG_FILES = $(call lnh_file_list,$(LNH_ROOT)/rtl/lnh_$(LNH_BUILD).f) \
	$(LNH_ROOT)/rtl/common/lnh_fakeram_stubs.sv
export VERILOG_DEFINES = -D SYNTHESIS -D LNH_NO_SVA -D LNH_FAKERAM
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SDC_FILE = $(LNH_ROOT)/syn/lnh.sdc

# ram macros
LNH_MACROS = fakeram7_256x32 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(LNH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LNH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
# The macro models carry a single timing view, so they are read at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The adder map is left empty so that abc maps adders with the rest of the
# logic instead of onto fixed full and half adder cells.
export ADDER_MAP_FILE =

# unit boundaries
ifneq ($(filter lnh_hub_%,$(DESIGN_NAME)),)
export SYNTH_CANONICALIZE_TCL = $(LNH_ROOT)/syn/lnh_units.tcl
endif

# floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Floorplanning reads the SDC written by synthesis, which does not keep the
# tool setting that leaves reset pins untimed, so it is applied again there.
export PRE_FLOORPLAN_TCL = $(LNH_ROOT)/syn/lnh_unplaced.tcl

# Yosys runs abc in a temporary folder that must be writable.
export TMPDIR = /tmp
