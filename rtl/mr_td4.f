// ============================================================================
// mr_td4.f : reduced build, 4 x 4 tiles
// ============================================================================

+define+MR_TILE_DIM=4
-f rtl/mr_rtl.f
