# ============================================================================
# pnr.mk : placement and routing settings for every unit
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export WORK_HOME = $(REPO_DIR)/build/pnr

# Eight jobs share the machine, so the flow keeps to four threads unless
# PNR_CORES asks for fewer.
PNR_CORES ?= 4
export NUM_CORES = $(PNR_CORES)

# ----------------------------------------------------------------------------
# Reduced size
# ----------------------------------------------------------------------------
# PNR_TILE_DIM builds the unit with fewer tiles, in its own flow variant so
# that the full-size results stay apart.
ifneq ($(PNR_TILE_DIM),)
  export VERILOG_DEFINES += -D MR_TILE_DIM=$(PNR_TILE_DIM)
  export FLOW_VARIANT     = td$(PNR_TILE_DIM)
endif

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION       = 40
export CORE_MARGIN            = 2
export PLACE_DENSITY_LB_ADDON = 0.20

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
export TNS_END_PERCENT    = 100
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN  = 20

# ----------------------------------------------------------------------------
# Unit settings
# ----------------------------------------------------------------------------
# mr_route carries eight group table macros in one cluster. At 40 % the
# detailed router still had 2,806 violations after its first pass, and at
# 30 % with a wider macro halo for pin access it converged to none.
ifeq ($(UNIT),mr_route)
  export CORE_UTILIZATION = 30
  export MACRO_PLACE_HALO = 6 6
endif
