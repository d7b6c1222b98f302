// ============================================================================
// hier.vlt : hierarchical blocks of the testbench build
// ============================================================================

`verilator_config

// Each block is verilated once per parameter set and its model is shared by
// all of its instances. A block's bound checkers sit in its sub-blocks, where
// the parent build never binds.
hier_block -module "mr_tile"
hier_block -module "mr_ram_1r1w"

// Not blocks: mr_rx, mr_ibuf, mr_col and mr_tx have modport ports, which are
// refused at a block boundary. The checkers read registers inside mr_col_buf,
// mr_col_alloc, mr_rx_credit and the mr_ibuf sub-blocks, and a block shows
// only its ports, so these stay flat as well. The mr_ibuf checker reads only
// the ports of its RAMs, which a block allows.

// mr_col_out, mr_rx_event and mr_tx_metric work as blocks, with the same
// port values in every cycle as a flat build, but they made the TILE_DIM 4
// build slower at the same memory, so they stay flat. mr_col_load cannot be
// a block. Its lane port is an unpacked array whose elements have two packed
// dimensions, which the block wrapper of Verilator 5.052 copies at the wrong
// word offsets (see the block port check in build.sh).
