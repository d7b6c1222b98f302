# ============================================================================
# mr_top.mk : synthesis settings of mr_top for the netlist tests
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

# ----------------------------------------------------------------------------
# Hierarchical synthesis
# ----------------------------------------------------------------------------
# Flat, the top at TILE_DIM 2 ran out of memory before ABC. Modules above the
# keep size are mapped by ABC one at a time, and smaller ones are flattened
# into their parent. The size lies above one tile slot, so the 32 slots of a
# tile are mapped as one mr_tile_slots instead of 32 modules.
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 10000

# The netlist is only simulated, never timed, so ABC runs its one-pass area
# script instead of the five rounds of the speed script.
export ABC_AREA = 1

# Flops are mapped with their reset gate as a library cell, which ABC leaves
# alone, so that every control flop leaves reset at the same value from any
# initial state in the reset check. The netlist is not laid out, so the
# extra gate costs nothing there.
export DFF_MAP_FILE = $(SYN_DIR)/pnr/mr_top_dff.v
