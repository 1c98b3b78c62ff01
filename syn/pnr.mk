include $(dir $(DESIGN_CONFIG))config.mk

# floorplan
# every die is square and sized by the cell and macro area after synthesis.
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.20

# pins are spread over all four edges on two layer pairs, which gives the
# pin placer about 18 slots per um of die edge. The utilization is lowered
# to 35% or 30% where the port bits would take more than two thirds of the
# slots. A unit that maps to more than 40,000 cells, or whose port bits take
# more than three quarters of the slots at 30%, runs at a reduced size, and
# every other unit at full size.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# cells
# every unit is mapped on RVT cells (make pnr runs Yosys with PNR_MAP=rvt).
# In the units whose port paths missed setup on RVT cells alone, timing
# repair may swap a cell to its LVT twin of the same footprint from the
# floorplan on.
PNR_LVT_UNITS = spw_plru spw_l2_port spw_fe spw_amo spw_bank spw_wb spw_wt \
	spw_axi_port spw_tag_store spw_tag_arb
ifeq ($(PNR_MAP)$(filter $(DESIGN_NAME),$(PNR_LVT_UNITS)),$(DESIGN_NAME))
export ASAP7_USE_VT = RVT LVT
else
export ASAP7_USE_VT = RVT
endif

# timing repair
# the 10 ps hold margin covers the shift from global-route to extracted
# parasitics.
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))pnr_removal.tcl
export PRE_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))pnr_removal.tcl
export HOLD_SLACK_MARGIN = 10

# reduced sizes
ifeq ($(DESIGN_NAME),spw_xbar)
export VERILOG_TOP_PARAMS = LANES 8
endif

# at 40% the 3,851 port bits of the atomic unit would take 71% of the slots.
ifeq ($(DESIGN_NAME),spw_amo)
export VERILOG_TOP_PARAMS = LANES 8
export CORE_UTILIZATION = 35
endif

# at 8 lanes the front end maps to 42,912 cells. The store image keeps its
# 2,048 data bits at any lane count, so 4 lanes still need the 30% die.
ifeq ($(DESIGN_NAME),spw_fe)
export VERILOG_TOP_PARAMS = LANES 4
export CORE_UTILIZATION = 30
endif

# the full unit has 2,500 port bits on 209 um2, more than the slots of a 30%
# die. At 64 data bits, the least width that still carries the operand and
# compare words of an atomic, its 596 port bits take about half the slots.
ifeq ($(DESIGN_NAME),spw_l2_mux)
export VERILOG_TOP_PARAMS = DATA_W 64
endif

# the FIFO stays at 32 entries, the store admission threshold.
ifeq ($(DESIGN_NAME),spw_wb)
export VERILOG_TOP_PARAMS = FIFO 32 WBB 2
endif

# the park pool keeps its 64 entries, so that the lane-info RAM is laid out
# on its shipped 64x64 macros. At 40% the global router left 8 overflows on
# M4 and M6.
# with a 2 um halo the macro placer put two of the four macros 3 um from the
# left edge with their M4 pins facing it, among the port pins on M4 and M6,
# so the halo is widened to keep every macro pin edge 10 um clear.
ifeq ($(DESIGN_NAME),spw_park_pool)
export VERILOG_TOP_PARAMS = MSHRS 8 MSHR_W 3 PAYLOADS 2 PAYLOAD_W 1
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 10 10
endif

# at 8 MSHRs and 16 park entries the MSHR file maps to 40,350 cells, so it
# runs at 4 MSHRs with 16 entries (34,596 cells), where the lane-info RAM
# takes five 32x46 macros. The die and halo follow the park pool inside it.
ifeq ($(DESIGN_NAME),spw_mshr)
export VERILOG_TOP_PARAMS = MSHRS 4 MSHR_W 2 PARK 16 PARK_W 4 PAYLOADS 2 PAYLOAD_W 1
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 10 10
endif

# the bank's 16 macros take most of its die. At 40% the row address reached
# the far macros through long wires and hold buffers, and the denser die
# shortens them.
ifeq ($(DESIGN_NAME),spw_bank)
export CORE_UTILIZATION = 50
endif

# the arbiter is laid out at full size on a die sized by its pins rather
# than its cells. Its 8,874 port bits, 7,232 of them bank and line data at
# any lane count, take 75% of the 11,904 slots of a 165 um die, on which its
# 23,311 cells fill 12%. The utilization is cleared, because the flow sizes
# the die one way only.
ifeq ($(DESIGN_NAME),spw_tag_arb)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 165 165
export CORE_AREA = 1 1 164 164
endif

# at 40% hold repair put more than 1,500 buffers on the port paths into the
# macro write-data pins, and detailed placement in clock-tree synthesis found
# no site for one of them between the 30 macros. The lower utilization and a
# wider halo leave channels for those buffers. A 10 um halo leaves the macro
# placer no room for the cells at 30%.
ifeq ($(DESIGN_NAME),spw_tag_store)
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 4 4
endif

# the port paths of these units missed setup by 1 to 43 ps after routing
# with no margin (38 ps in the PLRU unit). Their timing repair aims at a
# 30 ps setup margin.
ifneq ($(filter $(DESIGN_NAME),spw_plru spw_fe spw_amo),)
export SETUP_SLACK_MARGIN = 30
endif
