# Reduced build, synthesized whole and laid out unit by unit
SLV_BUILD = reduced
include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

# Map for area, since the layout has to fit the machine's memory
export ABC_AREA ?= 1

# A unit laid out as the top (SLV_UNIT), elaborated with the parameters that slv_top gives its
# first instance in this build, which scripts/unit_params.py reads from slang's elaboration.
# Without SLV_UNIT the whole build is synthesized for its flip-flop count and gate-level check.
# make pnr lays them out in this order.
SLV_UNIT_INSTANCES = slv_trk=g_pipe[0].u_trk slv_sf=g_pipe[0].u_sf slv_hport=g_hport[0].u_hport \
  slv_mport=g_mport[0].u_mport slv_csr=u_csr slv_dbuf=u_dbuf slv_ras=u_ras slv_qos=u_qos \
  slv_decode=g_pipe[0].u_decode slv_dcm=u_dcm
ifneq ($(SLV_UNIT),)
  SLV_UNIT_INSTANCE := $(patsubst $(SLV_UNIT)=%,%,$(filter $(SLV_UNIT)=%,$(SLV_UNIT_INSTANCES)))
  $(if $(SLV_UNIT_INSTANCE),,$(error SLV_UNIT=$(SLV_UNIT) is not a unit of slv_top))
  SLV_UNIT_PARAMS := $(shell cd $(SLV_ROOT) && python3 scripts/unit_params.py $(SLV_BUILD) '$(SLV_UNIT_INSTANCE)')
  $(if $(filter $(SLV_UNIT),$(firstword $(SLV_UNIT_PARAMS))),,$(error no parameters for $(SLV_UNIT_INSTANCE)))
  export DESIGN_NAME = $(SLV_UNIT)
  export DESIGN_NICKNAME = $(SLV_BUILD)_$(SLV_UNIT)
  export VERILOG_TOP_PARAMS = $(wordlist 2,$(words $(SLV_UNIT_PARAMS)),$(SLV_UNIT_PARAMS))
endif

# Floorplan
# The block table's macros in slv_dcm are 167 um tall, taller than the core that 40% gives,
# and the data buffer's crossbar needs more routing room than 40% leaves, also beside its macros.
ifeq ($(SLV_UNIT),slv_dcm)
  export CORE_UTILIZATION ?= 20
endif
ifeq ($(SLV_UNIT),slv_dbuf)
  export CORE_UTILIZATION ?= 30
  export PLACE_DENSITY ?= 0.50
  export MACRO_PLACE_HALO = 6 6
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Timing repair
# Hold is repaired past zero, since the flow repairs on estimated wires and sign-off times the
# routed ones, and the resizer may add buffers up to 80% of the instances.
export HOLD_SLACK_MARGIN ?= 30
export SLV_MAX_BUFFER_PERCENT ?= 80
export PRE_CTS_TCL = $(SLV_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SLV_ROOT)/syn/repair.tcl
