// ============================================================================
// mr_td2.f : reduced build, 2 x 2 tiles
// ============================================================================

+define+MR_TILE_DIM=2
-f rtl/mr_rtl.f
