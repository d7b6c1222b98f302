// ============================================================================
// hier.vlt : hierarchical blocks of the testbench build
// ============================================================================

`verilator_config

// The tile is verilated once and its model is shared by all of its instances.
// Its bound checkers sit in its sub-blocks, where the parent build never binds.
hier_block -module "mr_tile"
