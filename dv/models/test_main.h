#pragma once
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <string>

// the command line of the testbenches: +test=NAME +seed=N runs one test and prints its RESULT line,
// +list names the tests
namespace jv {
namespace env {

struct TestOutcome {
  bool pass = true;
  std::string note;
};

using TestRegistry = std::map<std::string, std::function<TestOutcome(uint64_t seed)>>;

inline int test_main(int argc, char** argv, const TestRegistry& tests) {
  std::string name;
  uint64_t seed = 1;
  bool list = false;
  for (int n = 1; n < argc; ++n) {
    if (std::strncmp(argv[n], "+test=", 6) == 0) name = argv[n] + 6;
    if (std::strncmp(argv[n], "+seed=", 6) == 0) seed = std::strtoull(argv[n] + 6, nullptr, 0);
    if (std::strcmp(argv[n], "+list") == 0) list = true;
  }
  if (list) {
    for (const auto& entry : tests) std::printf("%s\n", entry.first.c_str());
    return 0;
  }
  auto it = tests.find(name);
  if (it == tests.end()) {
    std::printf("RESULT %s %llu FAIL unknown test\n", name.c_str(), (unsigned long long)seed);
    return 1;
  }
  const TestOutcome outcome = it->second(seed);
  std::printf("%s\n", outcome.note.c_str());
  std::printf("RESULT %s %llu %s\n", name.c_str(), (unsigned long long)seed, outcome.pass ? "PASS" : "FAIL");
  return outcome.pass ? 0 : 1;
}

}  // namespace env
}  // namespace jv
