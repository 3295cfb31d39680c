SCH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# full: the block at its default size, synthesized and timed
# layout: the block at 4 links, 6 channels, window 5, 10-bit samples and one pipeline, through to routing
# output: the output arbiter and its FIFOs alone at the layout size, through to routing
SCH_BUILD ?= full

export PLATFORM = asap7

# sources
export VERILOG_FILES = $(addprefix $(SCH_ROOT)/rtl/,$(filter %.sv,$(shell cat $(SCH_ROOT)/rtl/sch_top.f)))
ifeq ($(SCH_BUILD),layout)
export DESIGN_NAME = sch_layout_top
export DESIGN_NICKNAME = sch_layout
export VERILOG_FILES += $(SCH_ROOT)/syn/sch_layout_top.sv
else ifeq ($(SCH_BUILD),output)
export DESIGN_NAME = sch_layout_output
export DESIGN_NICKNAME = sch_output
export VERILOG_FILES += $(SCH_ROOT)/syn/sch_layout_output.sv
else
export DESIGN_NAME = sch_top
export DESIGN_NICKNAME = sch
endif
export VERILOG_DEFINES = -D SCH_ASAP7_MACROS
export SDC_FILE = $(SCH_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# carry chains as Kogge-Stone trees, not ripple full adders
export ADDER_MAP_FILE =
# The area script of abc maps in half the CPU time of the speed script, and setup still passes.
export ABC_AREA ?= 1
# Units are mapped one at a time, because a flat run spent over 45 minutes in abc without finishing.
export SYNTH_HIERARCHICAL ?= 1

# macros the RAM wrappers can instantiate
SCH_MACROS = fakeram_256x128 fakeram_256x64 fakeram7_256x256 fakeram7_256x32 \
             fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(SCH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SCH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# slow corner for timing, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# reduced layout
ifneq ($(filter layout output,$(SCH_BUILD)),)
export NUM_CORES ?= 4
# The core is left sparse so that the wires to the 16 to 32 macros and their pins can route.
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.60
# Hold is repaired with a 20 ps margin, because its slack moves once the design is routed and
# extracted.
export HOLD_SLACK_MARGIN = 20
endif
