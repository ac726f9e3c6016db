// Top-level testbench entry: one test per run, one verdict line
#include <memory>

#include "Vtb_pair.h"
#include "tests.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Assertion failures end the test through the failure path instead of aborting
void vl_stop(const char* filename, int linenum, const char* hier) {
  tb_fail(std::string("assertion failed at ") + filename + ":" + std::to_string(linenum) + " in " + hier);
}

int main(int argc, char** argv) {
  Config cfg;
  cfg.parse(argc, argv);
  tb_trace_setup(cfg.trace, cfg.trace_depth);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  std::string name = cfg.extra.count("name") ? cfg.extra["name"] : cfg.test;
  auto table = test_table();
  table.insert(mirror_test_table().begin(), mirror_test_table().end());
  table.insert(mirror_mode_tests().begin(), mirror_mode_tests().end());
  table.insert(fill_abort_tests().begin(), fill_abort_tests().end());
  table.insert(failover_tests().begin(), failover_tests().end());
  table.insert(soak_tests().begin(), soak_tests().end());
  table.insert(order_tests().begin(), order_tests().end());
  table.insert(error_tests().begin(), error_tests().end());
  auto found = table.find(cfg.test);
  if (found == table.end()) {
    printf("TEST FAILED %s: no such test %s\n", name.c_str(), cfg.test.c_str());
    return 1;
  }
  {
    Env env(cfg, context.get());
    env.start();
    if (!tb_failed()) found->second(env);
    if (!tb_failed()) env.drain();
    env.finish_checks();
    tb_fail_deferred();
    if (!tb_failed()) {
      auto missing = env.cov.missing();
      if (!missing.empty()) tb_fail("cover point not hit: " + missing.front());
    }
    if (cfg.verbose_cov || tb_failed()) env.cov.print();
    // Counters live in the model, so they are written before it is deleted
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    printf("checked: %llu loads, %llu grants, %llu IO reads, %llu cycles\n", (unsigned long long)env.ref.loads_checked,
           (unsigned long long)env.ref.installs_checked, (unsigned long long)env.ref.io_reads_checked,
           (unsigned long long)tb_cycle);
  }
  if (tb_failed()) {
    printf("TEST FAILED %s: %s\n", name.c_str(), tb_failure().c_str());
    return 1;
  }
  printf("TEST PASSED %s\n", name.c_str());
  return 0;
}
