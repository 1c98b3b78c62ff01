include $(dir $(DESIGN_CONFIG))config.mk

# floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.20
