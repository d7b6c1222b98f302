// ============================================================================
// tb_cpp.f : C++ sources of the top-level testbench
// ============================================================================

dv/tb/tb_util.cpp
dv/tb/model.cpp
dv/tb/scoreboard.cpp
dv/tb/neighbor.cpp
dv/tb/axi.cpp
dv/tb/harness.cpp
dv/tb/dut_vl.cpp
dv/tb/test_lib.cpp
dv/tb/test_route.cpp
dv/tb/test_corner.cpp
dv/tb/test_link.cpp
dv/tb/test_perf.cpp
dv/tb/test_adapt.cpp
dv/tb/test_swap.cpp
dv/tb/test_window.cpp
dv/tb/test_switch.cpp
dv/tb/test_reset.cpp
dv/tb/test_csr.cpp
dv/tb/test_ops.cpp
dv/tb/test_trunc.cpp
dv/tb/test_edges.cpp
dv/tb/test_repair.cpp
dv/tb/tests.cpp
dv/tb/main.cpp
