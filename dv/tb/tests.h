// ============================================================================
// tests.h : test registry
// ============================================================================
#pragma once

namespace tb {

class Harness;
typedef void (*TestFn)(Harness&);

TestFn find_test(const char* name);
void list_tests();

}  // namespace tb
