// =============================================================================
// tests.h : test case registry
// =============================================================================

#pragma once

#include <functional>
#include <map>
#include <string>

#include "bench.h"

namespace tb {

struct TestCase {
  std::function<void(Bench&)> body;
  uint64_t seed;
  bool long_run;
};

std::map<std::string, TestCase>& registry();

struct Register {
  Register(const char* name, uint64_t seed, bool long_run, std::function<void(Bench&)> body) {
    registry()[name] = TestCase{std::move(body), seed, long_run};
  }
};

#define LZP_TEST(name, seed) \
  static void test_##name(Bench& bench); \
  static Register register_##name(#name, seed, false, test_##name); \
  static void test_##name(Bench& bench)

#define LZP_LONG_TEST(name, seed) \
  static void test_##name(Bench& bench); \
  static Register register_##name(#name, seed, true, test_##name); \
  static void test_##name(Bench& bench)

}  // namespace tb
