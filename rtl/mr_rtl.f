// ============================================================================
// mr_rtl.f : synthesis file list, shared definitions then units
// ============================================================================

// shared package, interfaces, RAM wrapper
-f rtl/mr_if.f

// units
rtl/mr_rx_event.sv
rtl/mr_rx_credit.sv
rtl/mr_rx.sv
rtl/mr_route.sv
rtl/mr_adapt.sv
rtl/mr_vcsel.sv
