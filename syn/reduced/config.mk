# Reduced build, taken through layout
SLV_BUILD = reduced
include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

# Floorplan
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.60

# Map for area, since the layout has to fit the machine's memory
export ABC_AREA ?= 1
