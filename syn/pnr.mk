# ============================================================================
# pnr.mk : placement and routing settings for every unit
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export WORK_HOME = $(REPO_DIR)/build/pnr

# Eight jobs share the machine, so the flow keeps to four threads.
export NUM_CORES = 4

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
