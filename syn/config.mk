SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
GZWS_ROOT := $(abspath $(SYN_DIR)/..)
GZWS_BUILD ?= r
include $(GZWS_ROOT)/rtl/gzws_params.mk
# build lsu is the load-store unit at its default sizes
GZWS_LSU := $(filter lsu,$(GZWS_BUILD))
GZWS_FILE_LIST_ITEMS := $(shell cat $(GZWS_ROOT)/rtl/$(if $(GZWS_LSU),gzws_lsu.f,gzws.f))

export PLATFORM = asap7
# a unit other than gzws_top can be taken alone, for layout unit by unit
GZWS_UNIT ?= $(if $(GZWS_LSU),gzws_lsu,gzws_top)
export DESIGN_NAME = $(GZWS_UNIT)
export DESIGN_NICKNAME = gzws_$(GZWS_BUILD)$(if $(filter layout,$(GZWS_SIZE)),_layout)$(patsubst gzws_%,_%,$(filter-out gzws_top gzws_lsu,$(GZWS_UNIT)))

# the synthesis RAM wrapper replaces the behavioral model
export VERILOG_FILES = $(addprefix $(GZWS_ROOT)/,$(filter-out rtl/gzws_ram_1rw.sv,$(filter %.sv,$(GZWS_FILE_LIST_ITEMS)))) \
	$(SYN_DIR)/gzws_ram_1rw.sv

# Every parameter is given, because a unit laid out alone has no defaults: build R's values,
# replaced by those of the build and, for layout, by the reduced sizes. GROUP_SIZE follows
# NUM_WARPS unless it is set. slang ignores a parameter that the top module does not have.
GZWS_DEFAULTS = NUM_WARPS=16 WARP_WIDTH=64 NUM_LANES=16 NUM_BANKS=4 NUM_COLLECTORS=4 NUM_REGS=64 \
	STACK_DEPTH=16 VARIANT=0 GROUP_WAIT_LIMIT=64 CREDIT_WAIT_LIMIT=16
GZWS_PARAMETERS = $(call gzws_merge_params,$(GZWS_DEFAULTS),$(call gzws_merge_params,\
	$(GZWS_PARAMS_$(GZWS_BUILD)),$(if $(filter layout,$(GZWS_SIZE)),$(GZWS_PARAMS_layout))))
GZWS_GROUP_SIZE = $(if $(filter GROUP_SIZE=%,$(GZWS_PARAMETERS)),,\
	GROUP_SIZE=$(patsubst NUM_WARPS=%,%,$(filter NUM_WARPS=%,$(GZWS_PARAMETERS))))
export VERILOG_TOP_PARAMS = $(if $(GZWS_LSU),,$(subst =, ,$(patsubst -G%,%,\
	$(call gzws_slang_params,$(GZWS_PARAMETERS) $(GZWS_GROUP_SIZE)))))
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# The tags and the MSHR target lists of the load-store unit are flop arrays of up to 6 kbit,
# which the flow's memory check would otherwise refuse.
export SYNTH_MEMORY_MAX_BITS = $(if $(GZWS_LSU),8192,4096)
export SYNTH_ARGS = -noabc

# register banks, stack RAM and the columns of the load-store unit's data array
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

# The register-bank macros stand in one row on the lower core edge with 1.5 um channels
# between some of them, so a BUFx24 leaf buffer of their clock pins (1.62 um) can land
# where no free row lies within the detailed placer's reach. The largest clock buffer
# is therefore BUFx12.
export CTS_BUF_LIST = BUFx4_ASAP7_75t_R BUFx8_ASAP7_75t_R BUFx12_ASAP7_75t_R

# hold is repaired for the last time after global route, so a small margin covers the
# difference to the extracted parasitics of the routed design
export HOLD_SLACK_MARGIN = 10
