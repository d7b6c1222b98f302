// ============================================================================
// main.cpp : test selection, seed and exit status
// ============================================================================
#include <chrono>
#include <cstdlib>
#include <cstring>
#include <string>

#include "harness.h"
#include "tests.h"

using namespace tb;

static const char* plusarg(int argc, char** argv, const char* name) {
  size_t n = strlen(name);
  for (int i = 1; i < argc; ++i)
    if (argv[i][0] == '+' && !strncmp(argv[i] + 1, name, n) && argv[i][1 + n] == '=')
      return argv[i] + 2 + n;
  return nullptr;
}

int main(int argc, char** argv) {
  const char* test = plusarg(argc, argv, "test");
  const char* seed_arg = plusarg(argc, argv, "seed");
  const char* verbose = plusarg(argc, argv, "verbose");
  const char* trace = plusarg(argc, argv, "out_trace");
  if (!test) {
    fprintf(stdout, "usage: %s +test=NAME [+seed=N] [+verbose=1] [+out_trace=FILE]\n", argv[0]);
    list_tests();
    return 2;
  }
  uint64_t seed = seed_arg ? strtoull(seed_arg, nullptr, 0) : 1;
  if (verbose) g_verbose = atoi(verbose);
  TestFn fn = find_test(test);
  if (!fn) {
    fprintf(stdout, "FAIL: no test named %s\n", test);
    list_tests();
    return 2;
  }

  auto t0 = std::chrono::steady_clock::now();
  Harness h(make_dut(argc, argv), seed);
  if (trace && !h.trace_outputs(trace)) {
    fprintf(stdout, "FAIL: cannot write %s\n", trace);
    return 2;
  }
  fprintf(stdout, "test %s seed %llu, %d ports\n", test, (unsigned long long)seed, h.P);
  fn(h);
  double secs =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
  fprintf(stdout, "%llu cycles in %.1f s\n", (unsigned long long)h.cycle, secs);
  if (g_errors) {
    fprintf(stdout, "FAIL: %s, %d errors\n", test, g_errors);
    return 1;
  }
  fprintf(stdout, "PASS: %s\n", test);
  return 0;
}
