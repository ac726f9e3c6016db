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

void wait_agent(Env& env, int id, u64 limit) {
  env.wait_until([&] { return agent(env, id).idle() && agent(env, id).tx_empty(); }, limit,
                 "agent " + std::to_string(id) + " to finish");
}

void wait_random(Env& env) {
  env.wait_until(
      [&] {
        for (auto& each : env.agents)
          if (each->generating && each->ops_left > 0) return false;
        return true;
      },
      env.cfg.max_cycles, "random operations to finish");
}

bool wait_for(Env& env, const std::function<bool()>& done, u64 limit) {
  u64 end = tb_cycle + limit;
  while (!done() && !tb_failed() && tb_cycle < end) env.step();
  return done();
}

void expect_state(Env& env, int id, u64 line, int wanted) {
  int seen = agent(env, id).state(line);
  if (seen != wanted)
    tb_fail("agent " + std::to_string(id) + " holds line " + hex(line) + " in " + state_name(seen) + ", expected " +
            state_name(wanted));
}

bool bit_of(u32 word, int bit) { return (word >> bit) & 1; }
int node_of(int slice) { return slice_node(slice); }
int partner_of(int slice) { return 1 - slice; }
std::string slice_name(int slice) { return "slice " + std::to_string(slice); }

std::string hex(u64 value) {
  char text[24];
  snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

u32 err_count(Env& env, int slice, int code) {
  return env.read_reg(slice, (u32)(REG_ERR_COUNT_BASE + 4 * code)) & 0xffff;
}

u64 fresh_line(Env& env, int slice) {
  for (;;) {
    u64 line = env.random_line(slice);
    bool used = env.ref.touched.count(line) != 0;
    for (u64 pooled : env.pool) used = used || pooled == line;
    if (!used) return line;
  }
}

// The pool is shared by pointer, so this moves every later random operation
void pool_to_slice(Env& env, int slice) {
  std::vector<u64> kept;
  for (u64 line : env.pool)
    if (home_slice_of(line) == slice) kept.push_back(line);
  while ((int)kept.size() < env.cfg.lines) kept.push_back(env.random_line(slice));
  env.pool = kept;
}

void steady_checks(Env& env, bool on) {
  env.check_mirrored_bits = on && env.cfg.get_int("check_mirrored", 1) != 0;
  env.check_record_order = on && env.cfg.get_int("check_record_order", 1) != 0;
}

// Header fields of a flit on any channel
int opcode_of(int channel, const Flit& flit) {
  if (channel == CH_REQ) return (int)flit.get(REQ_OPC_LSB, REQ_OPC_W);
  if (channel == CH_SNP) return (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
  if (channel == CH_RSP) return (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
  return (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
}

u64 line_of(int channel, const Flit& flit) {
  if (channel == CH_REQ) return flit.get(REQ_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
  if (channel == CH_SNP) return flit.get(SNP_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
  if (channel == CH_RSP) return flit.get(RSP_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
  return flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
}

// Source and target of a REQ, RSP or DAT flit
int src_of(int channel, const Flit& flit) {
  if (channel == CH_REQ) return (int)flit.get(REQ_SRC_LSB, NODE_W);
  return (int)flit.get(channel == CH_RSP ? RSP_SRC_LSB : DAT_SRC_LSB, NODE_W);
}

int tgt_of(int channel, const Flit& flit) {
  return (int)flit.get(channel == CH_RSP ? RSP_TGT_LSB : DAT_TGT_LSB, NODE_W);
}
