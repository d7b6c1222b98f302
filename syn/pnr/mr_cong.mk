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
# Floorplan and pins
# ----------------------------------------------------------------------------
# The die is sized by its ports, which take about two thirds of the pin
# positions. At TILE_DIM 4, 835 ports on 375 um2 of cells get a 36 um die with
# the default pins on M4 and M5. At full size the 5,379 ports are also placed
# on M6 and M7, every second track, about 18 positions per um of edge. On a
# 200 um die with M4 and M5 alone (6 % of the core in cells), the detailed
# router grew by about 6 GB a minute in its first pass.
export CORE_UTILIZATION =
ifeq ($(PNR_TILE_DIM),4)
  export DIE_AREA  = 0 0 36 36
  export CORE_AREA = 2 2 34 34
else
  export DIE_AREA    = 0 0 110 110
  export CORE_AREA   = 2 2 108 108
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
endif

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------
export PRE_CTS_TCL = $(SYN_DIR)/pnr/mr_cong.tcl
