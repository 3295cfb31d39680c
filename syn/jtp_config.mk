# the jet trigger processor at its default build, synthesized and timed with the readout engine's
# flow settings
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME = sch_jtp_top
export DESIGN_NICKNAME = sch_jtp
export VERILOG_FILES = $(addprefix $(SCH_ROOT)/rtl/jtp/,$(filter %.sv,$(shell cat $(SCH_ROOT)/rtl/jtp/sch_jtp_top.f)))

# Tower prep reads 24 entries of a bank's tower table in every cycle, so the two tables stay in
# flops, 2,112 bits each.
export SCH_FLOP_ARRAYS = u_regs/tables_o
