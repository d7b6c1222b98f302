# ============================================================================
# mr_cong.mk : layout settings of mr_cong
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The row copies are kept, one bank of flops per tile row (syn/pnr/mr_cong.tcl).
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/pnr/mr_cong.tcl

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
# The die is sized by its ports at the default pin spacing of two tracks on M4
# and M5, about 10.3 positions per um of edge, so that the ports take about
# two thirds of the positions. At full size 5,379 ports on 2,390 um2 of cells
# get a 200 um die, and at TILE_DIM 4, 835 ports on 375 um2 a 36 um die.
export CORE_UTILIZATION =
ifeq ($(PNR_TILE_DIM),4)
  export DIE_AREA  = 0 0 36 36
  export CORE_AREA = 2 2 34 34
else
  export DIE_AREA  = 0 0 200 200
  export CORE_AREA = 2 2 198 198
endif

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------
export PRE_CTS_TCL = $(SYN_DIR)/pnr/mr_cong.tcl
