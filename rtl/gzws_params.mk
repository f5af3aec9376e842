# Parameters of gzws_top that differ from their defaults (build R), per shipped build, and the
# reduced sizes of the layout, which replace those of the build. Each item is NAME=VALUE.
GZWS_PARAMS_r :=
GZWS_PARAMS_c := VARIANT=1 NUM_COLLECTORS=8 GROUP_SIZE=4
GZWS_PARAMS_layout := NUM_WARPS=4 WARP_WIDTH=32 NUM_LANES=2 NUM_BANKS=2 NUM_COLLECTORS=2 \
	NUM_REGS=16 STACK_DEPTH=8

# the items of $(1) whose names $(2) leaves out, then $(2)
gzws_merge_params = $(foreach item,$(1),$(if $(filter $(firstword $(subst =, ,$(item)))=%,$(2)),,$(item))) $(2)

# Verilator takes VARIANT as a number, slang only as an item of variant_e
gzws_verilator_params = $(addprefix -G,$(1))
gzws_slang_params = $(addprefix -G,$(subst VARIANT=0,VARIANT=gzws_pkg::VARIANT_R,\
	$(subst VARIANT=1,VARIANT=gzws_pkg::VARIANT_C,$(1))))
