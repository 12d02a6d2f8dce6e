// Self-check injection through the top level
#include <cstdio>

#include "tests.h"

namespace uvl {

namespace {

int test_inject_list(const TestContext& t) {
  Harness h(t.argc, t.argv, t.seed, PartitionConfig{8});
  h.power_on_reset();
  for (const char* scope : {"TOP.uvl_top", "TOP.uvl_top.u_seq", "top.uvl_top.u_seq", "uvl_top.u_seq"}) {
    auto names = h.signals_in(scope);
    std::printf("%s: %zu\n", scope, names.size());
    for (auto& name : names) std::printf("  %s\n", name.c_str());
  }
  return h.errors();
}

const bool registered = register_tests({
    {"inject_list", test_inject_list},
});

}  // namespace

}  // namespace uvl
