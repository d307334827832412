// =============================================================================
// tests.h : test case registry
// =============================================================================

#pragma once

#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"

namespace tb {

// default cases run in CI, long ones in test-top-long, fault cases in the
// build with the fault injector, constant-count ones in the test-const targets,
// and the long-integer cases (section 12 of the interface specification) in
// test-top-long-int, with their constant-count pairs, and the long-key cases
// (RSA and FFDH at their longer lengths) in test-top-long-key, with their
// equal-count sets in test-const-keys
enum class Group { Default, Long, Fault, FaultLong, Const, LongInt, LongIntConst, LongKey, LongKeyConst };

struct TestCase {
  std::function<void(Bench&)> body;
  uint64_t seed;
  Group group;
};

std::map<std::string, TestCase>& registry();

// A name or seed given twice is kept here, and main() then refuses to list or
// run any case, so that every case keeps a seed of its own.
std::vector<std::string>& registry_errors();

struct Register {
  Register(const char* name, uint64_t seed, Group group, std::function<void(Bench&)> body);
};

#define LZP_TEST(name, seed) \
  static void test_##name(Bench& bench); \
  static Register register_##name(#name, seed, Group::Default, test_##name); \
  static void test_##name(Bench& bench)

#define LZP_FAULT_TEST(name, seed) \
  static void test_##name(Bench& bench); \
  static Register register_##name(#name, seed, Group::Fault, test_##name); \
  static void test_##name(Bench& bench)

#define LZP_FAULT_LONG_TEST(name, seed) \
  static void test_##name(Bench& bench); \
  static Register register_##name(#name, seed, Group::FaultLong, test_##name); \
  static void test_##name(Bench& bench)

#define LZP_LONG_TEST(name, seed) \
  static void test_##name(Bench& bench); \
  static Register register_##name(#name, seed, Group::Long, test_##name); \
  static void test_##name(Bench& bench)

#define LZP_LONG_INT_TEST(name, seed) \
  static void test_##name(Bench& bench); \
  static Register register_##name(#name, seed, Group::LongInt, test_##name); \
  static void test_##name(Bench& bench)

#define LZP_LONG_KEY_TEST(name, seed) \
  static void test_##name(Bench& bench); \
  static Register register_##name(#name, seed, Group::LongKey, test_##name); \
  static void test_##name(Bench& bench)

}  // namespace tb
