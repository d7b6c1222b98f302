// ============================================================================
// tests.cpp : test table
// ============================================================================
#include "tests.h"

#include <cstdio>
#include <cstring>

namespace tb {

class Harness;
void test_smoke(Harness& h);
void test_directed(Harness& h);
void test_random(Harness& h);
void test_regs(Harness& h);
void test_credit_race(Harness& h);
void test_credit_shared(Harness& h);
void test_credit_cross(Harness& h);
void test_credit_pool(Harness& h);
void test_age_tie(Harness& h);
void test_bank_swap(Harness& h);
void test_stall(Harness& h);
void test_length(Harness& h);
void test_bad_head(Harness& h);
void test_pool_ovf(Harness& h);
void test_credit_ovf(Harness& h);
void test_timeout(Harness& h);
void test_flow(Harness& h);
void test_in_down(Harness& h);
void test_out_down(Harness& h);
void test_out_down_stall(Harness& h);
void test_core_reset(Harness& h);
void test_perf_latency(Harness& h);
void test_perf_uniform(Harness& h);
void test_perf_hotspot(Harness& h);
void test_perf_adaptive(Harness& h);
void test_hotspot_late(Harness& h);
void test_hotspot_cap(Harness& h);
void test_regs_adapt(Harness& h);
void test_valiant_draw(Harness& h);
void test_adaptive_idle(Harness& h);
void test_adaptive_zero(Harness& h);
void test_ordered_adaptive(Harness& h);
void test_cong_field(Harness& h);
void test_adaptive_swap(Harness& h);
void test_swap_stall(Harness& h);
void test_swap_twice(Harness& h);
void test_swap_down(Harness& h);
void test_hold_window(Harness& h);
void test_window_target(Harness& h);
void test_window_deny(Harness& h);
void test_window_mix(Harness& h);
void test_long_head(Harness& h);
void test_alt_same(Harness& h);
void test_adapt_hyst(Harness& h);
void test_adapt_once(Harness& h);
void test_adapt_mask(Harness& h);
void test_cong_stale(Harness& h);
void test_class_block(Harness& h);
void test_down_refill(Harness& h);
void test_adapt_hops(Harness& h);
void test_adapt_queue(Harness& h);
void test_age_order(Harness& h);
void test_reset_busy(Harness& h);
void test_link_edge_credit(Harness& h);
void test_link_edge_flit(Harness& h);
void test_log_full(Harness& h);
void test_csr_same_cycle(Harness& h);
void test_csr_channels(Harness& h);
void test_csr_log_race(Harness& h);
void test_csr_bank(Harness& h);
void test_csr_link_credit(Harness& h);
void test_csr_burst(Harness& h);
void test_credit_edge(Harness& h);
void test_event_burst(Harness& h);
void test_adapt_min_port(Harness& h);
void test_adapt_hyst_ports(Harness& h);
void test_adapt_valiant_pick(Harness& h);
void test_cong_stale_credit(Harness& h);
void test_vc_block(Harness& h);
void test_adapt_no_level(Harness& h);
void test_adapt_hyst_edge(Harness& h);
void test_reset_axi(Harness& h);
void test_reset_refill(Harness& h);
void test_in_down_tail(Harness& h);
void test_out_down_refill(Harness& h);
void test_out_down_count(Harness& h);
void test_gnt_cap_range(Harness& h);
void test_csr_mask(Harness& h);
void test_probe_vcs(Harness& h);
void test_reset_pulse(Harness& h);
void test_link_advert(Harness& h);
void test_trunc_eight(Harness& h);
void test_trunc_granted(Harness& h);
void test_valiant_slot(Harness& h);
void test_draw_write(Harness& h);
void test_reset_one(Harness& h);
void test_cong_down(Harness& h);
void test_credit_buffered(Harness& h);
void test_timeout_held(Harness& h);
void test_credit_release(Harness& h);

namespace {

struct Entry {
  const char* name;
  TestFn fn;
};

const Entry kTests[] = {
    {"smoke", test_smoke},
    {"directed", test_directed},
    {"random", test_random},
    {"regs", test_regs},
    {"credit-race", test_credit_race},
    {"credit-shared", test_credit_shared},
    {"credit-cross", test_credit_cross},
    {"credit-pool", test_credit_pool},
    {"age-tie", test_age_tie},
    {"bank-swap", test_bank_swap},
    {"stall", test_stall},
    {"length", test_length},
    {"bad-head", test_bad_head},
    {"pool-ovf", test_pool_ovf},
    {"credit-ovf", test_credit_ovf},
    {"timeout", test_timeout},
    {"flow", test_flow},
    {"in-down", test_in_down},
    {"out-down", test_out_down},
    {"out-down-stall", test_out_down_stall},
    {"core-reset", test_core_reset},
    {"perf-latency", test_perf_latency},
    {"perf-uniform", test_perf_uniform},
    {"perf-hotspot", test_perf_hotspot},
    {"perf-adaptive", test_perf_adaptive},
    {"hotspot-late", test_hotspot_late},
    {"hotspot-cap", test_hotspot_cap},
    {"regs-adapt", test_regs_adapt},
    {"valiant-draw", test_valiant_draw},
    {"adaptive-idle", test_adaptive_idle},
    {"adaptive-zero", test_adaptive_zero},
    {"ordered-adaptive", test_ordered_adaptive},
    {"cong-field", test_cong_field},
    {"adaptive-swap", test_adaptive_swap},
    {"swap-stall", test_swap_stall},
    {"swap-twice", test_swap_twice},
    {"swap-down", test_swap_down},
    {"hold-window", test_hold_window},
    {"window-target", test_window_target},
    {"window-deny", test_window_deny},
    {"window-mix", test_window_mix},
    {"long-head", test_long_head},
    {"alt-same", test_alt_same},
    {"adapt-hyst", test_adapt_hyst},
    {"adapt-once", test_adapt_once},
    {"adapt-mask", test_adapt_mask},
    {"cong-stale", test_cong_stale},
    {"class-block", test_class_block},
    {"down-refill", test_down_refill},
    {"adapt-hops", test_adapt_hops},
    {"adapt-queue", test_adapt_queue},
    {"age-order", test_age_order},
    {"reset-busy", test_reset_busy},
    {"link-edge-credit", test_link_edge_credit},
    {"link-edge-flit", test_link_edge_flit},
    {"log-full", test_log_full},
    {"csr-same-cycle", test_csr_same_cycle},
    {"csr-channels", test_csr_channels},
    {"csr-log-race", test_csr_log_race},
    {"csr-bank", test_csr_bank},
    {"csr-link-credit", test_csr_link_credit},
    {"csr-burst", test_csr_burst},
    {"credit-edge", test_credit_edge},
    {"event-burst", test_event_burst},
    {"adapt-min-port", test_adapt_min_port},
    {"adapt-hyst-ports", test_adapt_hyst_ports},
    {"adapt-valiant-pick", test_adapt_valiant_pick},
    {"cong-stale-credit", test_cong_stale_credit},
    {"vc-block", test_vc_block},
    {"adapt-no-level", test_adapt_no_level},
    {"adapt-hyst-edge", test_adapt_hyst_edge},
    {"reset-axi", test_reset_axi},
    {"reset-refill", test_reset_refill},
    {"in-down-tail", test_in_down_tail},
    {"out-down-refill", test_out_down_refill},
    {"out-down-count", test_out_down_count},
    {"gnt-cap-range", test_gnt_cap_range},
    {"csr-mask", test_csr_mask},
    {"probe-vcs", test_probe_vcs},
    {"reset-pulse", test_reset_pulse},
    {"link-advert", test_link_advert},
    {"trunc-eight", test_trunc_eight},
    {"trunc-granted", test_trunc_granted},
    {"valiant-slot", test_valiant_slot},
    {"draw-write", test_draw_write},
    {"reset-one", test_reset_one},
    {"cong-down", test_cong_down},
    {"credit-buffered", test_credit_buffered},
    {"timeout-held", test_timeout_held},
    {"credit-release", test_credit_release},
};

}  // namespace

TestFn find_test(const char* name) {
  for (const Entry& e : kTests)
    if (!strcmp(e.name, name)) return e.fn;
  return nullptr;
}

void list_tests() {
  fprintf(stdout, "tests:");
  for (const Entry& e : kTests) fprintf(stdout, " %s", e.name);
  fprintf(stdout, "\n");
}

}  // namespace tb
