# ============================================================================
# mr_ibuf_dispatch.mk : layout settings of mr_ibuf_dispatch
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold buffer limit raised (syn/pnr/mr_ibuf_dispatch.tcl)
export PRE_CTS_TCL          = $(SYN_DIR)/pnr/mr_ibuf_dispatch.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/pnr/mr_ibuf_dispatch.tcl
