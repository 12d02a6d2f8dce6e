// Top-level test runner: +test=NAME +seed=N
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <stdexcept>
#include <string>

namespace uvl {
int run_test(const std::string& name, int argc, char** argv, uint64_t seed);
bool is_mfg_test(const std::string& name);
int run_mfg_test(const std::string& name, int argc, char** argv, uint64_t seed);
}

int main(int argc, char** argv) {
  std::string test;
  uint64_t seed = 1;
  for (int n = 1; n < argc; ++n) {
    if (!std::strncmp(argv[n], "+test=", 6)) test = argv[n] + 6;
    if (!std::strncmp(argv[n], "+seed=", 6)) {
      char* end = nullptr;
      seed = std::strtoull(argv[n] + 6, &end, 0);
      if (end == argv[n] + 6 || *end) {
        std::printf("bad seed %s\nFAIL\n", argv[n] + 6);
        return 1;
      }
    }
  }
  if (test.empty()) {
    std::printf("usage: %s +test=NAME [+seed=N]\nFAIL\n", argv[0]);
    return 1;
  }
  std::printf("test %s seed %llu\n", test.c_str(), (unsigned long long)seed);
  int errors = 0;
  try {
    errors = uvl::is_mfg_test(test) ? uvl::run_mfg_test(test, argc, argv, seed)
                                     : uvl::run_test(test, argc, argv, seed);
  } catch (const std::exception& failure) {
    std::printf("stopped: %s\n", failure.what());
    errors = errors ? errors : 1;
  }
  if (errors) {
    std::printf("%s: FAIL %d errors\nFAIL\n", test.c_str(), errors);
    return 1;
  }
  std::printf("%s: PASS\nPASS\n", test.c_str());
  return 0;
}
