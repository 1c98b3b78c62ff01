include $(dir $(DESIGN_CONFIG))config.mk

# floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.20

# A unit's ports carry whole lines, so pins go on two layer pairs.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# These units have more port bits than their edge holds at 40% (6,419 in
# spw_amo, 8,862 in spw_tag_arb, 15,388 in spw_tag_pipe), so the die is
# sized by the pins.
ifeq ($(DESIGN_NAME),spw_amo)
export CORE_UTILIZATION = 30
endif
ifeq ($(DESIGN_NAME),spw_tag_arb)
export CORE_UTILIZATION = 15
endif
ifeq ($(DESIGN_NAME),spw_tag_pipe)
export CORE_UTILIZATION = 20
endif

# reduced sizes
# The park pool keeps its 64 entries because the lane-info RAM is tiled from
# 64-row macros.
ifeq ($(DESIGN_NAME),spw_park_pool)
export VERILOG_TOP_PARAMS = MSHRS 8 MSHR_W 3 PAYLOADS 2 PAYLOAD_W 1
endif
ifeq ($(DESIGN_NAME),spw_xbar)
export VERILOG_TOP_PARAMS = LANES 8
endif
