// =============================================================================
// main.cpp : top-level test runner
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>

#include "verilated.h"
#include "tests.h"

namespace tb {

std::map<std::string, TestCase>& registry() {
  static std::map<std::string, TestCase> cases;
  return cases;
}

std::vector<std::string>& registry_errors() {
  static std::vector<std::string> errors;
  return errors;
}

Register::Register(const char* name, uint64_t seed, Group group, std::function<void(Bench&)> body) {
  auto& cases = registry();
  if (cases.count(name)) registry_errors().push_back(std::string("case ") + name + " registered twice");
  for (const auto& entry : cases)
    if (entry.second.seed == seed)
      registry_errors().push_back("seed " + std::to_string(seed) + " of " + name + " is also the seed of " +
                                  entry.first);
  cases[name] = TestCase{std::move(body), seed, group};
}

}  // namespace tb

namespace {

std::string plusarg(VerilatedContext* context, const std::string& name) {
  std::string match = context->commandArgsPlusMatch((name + "=").c_str());
  if (match.empty()) return "";
  return match.substr(name.size() + 2);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  // one name and one seed per case
  if (!tb::registry_errors().empty()) {
    for (const auto& error : tb::registry_errors()) std::fprintf(stderr, "registry: %s\n", error.c_str());
    // a case list goes to stdout, so only a run prints its verdict there
    std::string name = plusarg(context.get(), "test");
    if (!name.empty()) std::printf("FAIL %s: two cases share a name or a seed\n", name.c_str());
    return 1;
  }

  // case lists for the make fragment
  std::string list = plusarg(context.get(), "list");
  if (!list.empty()) {
    for (const auto& entry : tb::registry()) {
      static const char* const names[] = {"default",  "long",     "fault",         "fault-long", "const",
                                          "long-int", "long-int-const", "long-key", "long-key-const"};
      if (list == names[static_cast<int>(entry.second.group)] || list == "all")
        std::printf("%s\n", entry.first.c_str());
    }
    return 0;
  }

  std::string name = plusarg(context.get(), "test");
  auto found = tb::registry().find(name);
  if (found == tb::registry().end()) {
    std::printf("FAIL %s: no such test case\n", name.c_str());
    return 1;
  }

  uint64_t seed = found->second.seed;
  std::string seed_text = plusarg(context.get(), "seed");
  if (!seed_text.empty()) seed = std::strtoull(seed_text.c_str(), nullptr, 0);

  tb::Bench bench(context.get(), seed);
  bench.verbose = !plusarg(context.get(), "verbose").empty() || context->commandArgsPlusMatch("verbose")[0];
  try {
    found->second.body(bench);
    bench.check_no_leak();
    bench.check_completions_claimed();
    bench.drain_cover();
    if (!tb::deferred().empty()) {
      std::string text;
      for (const auto& message : tb::deferred()) text += (text.empty() ? "" : "; ") + message;
      tb::fail(text);
    }
  } catch (const tb::TestFailure& failure) {
    std::printf("FAIL %s: %s (cycle %llu, seed %llu)\n", name.c_str(), failure.message.c_str(),
                static_cast<unsigned long long>(bench.cycle()), static_cast<unsigned long long>(seed));
    return 1;
  }
  std::printf("PASS %s (%llu cycles, seed %llu)\n", name.c_str(),
              static_cast<unsigned long long>(bench.cycle()), static_cast<unsigned long long>(seed));
  return 0;
}
