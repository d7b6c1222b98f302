// ============================================================================
// tb.f : sources of the top-level testbench build
// ============================================================================

// waivers and hierarchical blocks
rtl/lint_waivers.vlt
dv/tb/hier.vlt

// RTL and bound checkers
-f rtl/mr_rtl.f
-f rtl/mr_chk.f

// C++ testbench
-f dv/tb/tb_cpp.f
