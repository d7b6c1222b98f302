# ============================================================================
# synth.mk : flow settings for unit synthesis, with black boxes
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# ----------------------------------------------------------------------------
# Black boxes
# ----------------------------------------------------------------------------
# BLACKBOX_LIBS holds timing models of units synthesized on their own, such
# as the mr_tile_slot model that scripts/synth.sh writes for mr_tile_slots.
# The flow reads them like the macros, so their instances stay cells. The
# RTL of a black box is swapped for the empty module written next to its
# model, because slang passes every localparam of the RTL module to the cell
# and the Liberty cell has none.
blackbox_cells := $(basename $(notdir $(BLACKBOX_LIBS)))

export ADDITIONAL_LIBS += $(BLACKBOX_LIBS)
export VERILOG_FILES   := $(filter-out $(foreach cell,$(blackbox_cells),%/$(cell).sv),$(VERILOG_FILES)) \
                          $(BLACKBOX_LIBS:.lib=.v)
