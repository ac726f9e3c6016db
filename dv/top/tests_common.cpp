// Helpers shared by the top-level tests
#include "tests.h"

void expect(bool condition, const std::string& what) {
  if (!condition) tb_fail(what);
}

Agent& agent(Env& env, int id) { return *env.agents[(size_t)id]; }

// Repeat until the agent takes the operation (line busy, no free id, full set)
void issue(Env& env, int id, int op, u64 line, int offset, u64 value, u64 mask) {
  env.wait_until([&] { return agent(env, id).start(op, line, offset, value, mask); }, 20000,
                 "agent " + std::to_string(id) + " to take an operation");
}

void settle(Env& env, u64 limit) {
  env.wait_until([&] { return env.all_idle(); }, limit, "the traffic to settle");
  env.run(20);
}
