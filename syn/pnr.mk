include $(dir $(DESIGN_CONFIG))config.mk

# floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.20

# A unit's ports carry whole lines, so pins go on two layer pairs.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# These units have more port bits than the edge of a 40% die holds, so the
# die is sized by the pins. The pin placer asks for 0.128 um of perimeter per
# pin on the four pin layers (2,500 pins of spw_l2_mux need 320 um), and the
# utilization below gives a square die of that perimeter for the unit's area
# after synthesis.
#   spw_l2_mux    2,500 pins, 211 um2
#   spw_amo       6,419 pins, 3,640 um2
#   spw_tag_arb   8,874 pins, 3,140 um2
#   spw_tag_pipe 15,392 pins, 3,390 um2 and 8,630 um2 of RAM macros
ifeq ($(DESIGN_NAME),spw_l2_mux)
export CORE_UTILIZATION = 3
endif
ifeq ($(DESIGN_NAME),spw_amo)
export CORE_UTILIZATION = 7
endif
ifeq ($(DESIGN_NAME),spw_tag_arb)
export CORE_UTILIZATION = 3
endif
ifeq ($(DESIGN_NAME),spw_tag_pipe)
export CORE_UTILIZATION = 4
endif

# reduced sizes
# The park pool keeps its 64 entries because the lane-info RAM is tiled from
# 64-row macros.
ifeq ($(DESIGN_NAME),spw_park_pool)
export VERILOG_TOP_PARAMS = MSHRS 8 MSHR_W 3 PAYLOADS 2 PAYLOAD_W 1
endif

# At 40% the global router left 8 overflows on M4 and M6 in spw_park_pool.
ifeq ($(DESIGN_NAME),spw_park_pool)
export CORE_UTILIZATION = 30
endif
ifeq ($(DESIGN_NAME),spw_xbar)
export VERILOG_TOP_PARAMS = LANES 8
endif
