SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
GZWS_ROOT := $(abspath $(SYN_DIR)/..)
GZWS_BUILD ?= r
GZWS_FILE_LIST := $(GZWS_ROOT)/rtl/gzws_$(GZWS_BUILD).f
GZWS_FILE_LIST_ITEMS := $(shell cat $(GZWS_FILE_LIST))

export PLATFORM = asap7
# a unit other than gzws_top can be taken alone, for layout unit by unit
GZWS_UNIT ?= gzws_top
export DESIGN_NAME = $(GZWS_UNIT)
export DESIGN_NICKNAME = gzws_$(GZWS_BUILD)$(if $(filter layout,$(GZWS_SIZE)),_layout)$(patsubst gzws_%,_%,$(filter-out gzws_top,$(GZWS_UNIT)))

# reduced sizes for layout, added to the build's own defines
GZWS_SIZE_ITEMS := $(if $(filter layout,$(GZWS_SIZE)),$(shell cat $(SYN_DIR)/gzws_layout.f))

# the synthesis RAM wrapper replaces the behavioral model
export VERILOG_FILES = $(addprefix $(GZWS_ROOT)/,$(filter-out rtl/gzws_ram_1rw.sv,$(filter %.sv,$(GZWS_FILE_LIST_ITEMS)))) \
	$(SYN_DIR)/gzws_ram_1rw.sv
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(GZWS_FILE_LIST_ITEMS) $(GZWS_SIZE_ITEMS)))

# the same sizes as parameters of the top module, for a unit that takes them as parameters
# and is laid out alone; slang ignores a parameter that the top module does not have
GZWS_SIZE_DEFINES = $(patsubst +define+GZWS_%,%,$(filter +define+GZWS_%,$(GZWS_FILE_LIST_ITEMS) $(GZWS_SIZE_ITEMS)))
export VERILOG_TOP_PARAMS = $(subst =, ,$(filter-out VARIANT=%,$(GZWS_SIZE_DEFINES)))
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# register banks and stack RAM
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# a dense floorplan keeps the banks next to their logic and the clock tree short
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# hold is repaired for the last time after global route, so a small margin covers the
# difference to the extracted parasitics of the routed design
export HOLD_SLACK_MARGIN = 10
