# ============================================================================
# mr_ibuf_store.mk : layout settings of mr_ibuf_store
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

# ----------------------------------------------------------------------------
# Constraints
# ----------------------------------------------------------------------------
# The unit SDC sources the shared one by its full path, because the flow
# reads a copy of it from the results. ABC takes the clock period from the
# shared file, as for every other unit.
export MR_UNIT_SDC             = $(SYN_DIR)/mr_unit.sdc
export SDC_FILE                = $(SYN_DIR)/pnr/mr_ibuf_store.sdc
export ABC_CLOCK_PERIOD_IN_PS := $(shell sed -nE 's/^set\s+clk_period\s+(\S+).*/\1/p' $(MR_UNIT_SDC) | head -n 1)

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold buffer limit raised (syn/pnr/mr_ibuf_store.tcl)
export PRE_CTS_TCL          = $(SYN_DIR)/pnr/mr_ibuf_store.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/pnr/mr_ibuf_store.tcl
