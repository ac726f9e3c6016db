// Directed, random and performance tests of the slice pair
#include "tests.h"

#include <cmath>

namespace {

u64 value_of(int agent, int round) { return 0x0101010101010101ULL * (u64)(agent + 1) + (u64)round; }

// Bring a line to a home state: U (nothing), S (agents 1 and 2 read), E (agent 1 writes)
void prepare(Env& env, u64 line, char home_state) {
  if (home_state == 'S') {
    issue(env, 1, OP_LOAD, line);
    issue(env, 2, OP_LOAD, line);
  } else if (home_state == 'E') {
    issue(env, 1, OP_STORE, line, 8, value_of(1, 0));
  }
  settle(env);
}

void test_rdshared(Env& env, char home_state) {
  u64 line = env.random_line(0);
  prepare(env, line, home_state);
  issue(env, 0, OP_LOAD, line, 8);
  settle(env);
  expect_state(env, 0, line, ST_S);
  if (home_state == 'E') {
    expect_state(env, 1, line, ST_S);
    env.cov.require("snoop.dgd.M");
  }
  if (home_state == 'S') expect_state(env, 2, line, ST_S);
}

void test_rdown(Env& env, char home_state) {
  u64 line = env.random_line(0);
  prepare(env, line, home_state);
  issue(env, 0, OP_STORE, line, 16, value_of(0, 1));
  settle(env);
  expect_state(env, 0, line, ST_M);
  expect_state(env, 1, line, ST_I);
  expect_state(env, 2, line, ST_I);
  if (home_state == 'S') env.cov.require("snoop.inv.S");
  if (home_state == 'E') env.cov.require("snoop.inv.M");
  issue(env, 3, OP_LOAD, line, 16);
  settle(env);
}

void test_upgrade_sole(Env& env) {
  u64 line = env.random_line(0);
  issue(env, 0, OP_LOAD, line);
  settle(env);
  int snoops_before = env.agents[1]->snoops_seen;
  issue(env, 0, OP_STORE, line, 0, value_of(0, 2));
  settle(env);
  expect_state(env, 0, line, ST_M);
  expect(env.agents[1]->snoops_seen == snoops_before, "sole-sharer upgrade snooped another agent");
  env.cov.require("upgrade.ack");
}

void test_upgrade_shared(Env& env) {
  u64 line = env.random_line(1);
  for (int a = 0; a < 4; ++a) issue(env, a, OP_LOAD, line);
  settle(env);
  issue(env, 0, OP_STORE, line, 24, value_of(0, 3));
  settle(env);
  expect_state(env, 0, line, ST_M);
  for (int a = 1; a < 4; ++a) expect_state(env, a, line, ST_I);
  env.cov.require("upgrade.ack");
  env.cov.require("snoop.inv.S");
}

// Agent 0's Upgrade is held in the fabric while agent 1 takes the line
void test_upgrade_lost(Env& env) {
  u64 line = env.random_line(0);
  int home = slice_node(0);
  issue(env, 0, OP_LOAD, line);
  issue(env, 1, OP_LOAD, line);
  settle(env);
  env.fabric.hold(0, home, CH_REQ, true);
  issue(env, 0, OP_STORE, line, 0, value_of(0, 4));
  env.run(5);
  issue(env, 1, OP_STORE, line, 8, value_of(1, 4));
  env.wait_until([&] { return env.agents[1]->idle(); }, 5000, "agent 1 upgrade");
  expect_state(env, 0, line, ST_I);
  env.fabric.hold(0, home, CH_REQ, false);
  settle(env);
  expect_state(env, 0, line, ST_M);
  expect_state(env, 1, line, ST_I);
  env.cov.require("upgrade.served_as_rdown");
}

void test_clean_evict(Env& env) {
  u64 line = env.random_line(0);
  issue(env, 0, OP_LOAD, line);
  settle(env);
  issue(env, 0, OP_EVICT, line);
  settle(env);
  env.run(100);
  int snoops_before = env.agents[0]->snoops_seen;
  issue(env, 1, OP_STORE, line, 0, value_of(1, 5));
  settle(env);
  expect(env.agents[0]->snoops_seen == snoops_before, "agent snooped after its CleanEvict was taken");
  env.cov.require("agent.clean_evict");
}

void test_victim(Env& env, bool dirty) {
  u64 line = env.random_line(1);
  issue(env, 0, OP_STORE, line, 0, value_of(0, 6));
  settle(env);
  if (!dirty) {
    // Make a clean exclusive copy: write back, then take ownership without a store
    issue(env, 0, OP_EVICT, line);
    settle(env);
    issue(env, 0, OP_RDOWN, line);
    settle(env);
    expect_state(env, 0, line, ST_E);
  }
  issue(env, 0, OP_EVICT, line);
  settle(env);
  env.run(100);
  issue(env, 1, OP_LOAD, line, 0);
  settle(env);
  env.cov.require(dirty ? "agent.victim_dirty" : "agent.victim_clean");
}

void test_rdio(Env& env) {
  u64 unowned = env.random_line(0);
  issue(env, 0, OP_RDIO, unowned);
  u64 owned = env.random_line(0);
  issue(env, 1, OP_STORE, owned, 32, value_of(1, 7));
  settle(env);
  issue(env, 0, OP_RDIO, owned);
  settle(env);
  expect_state(env, 1, owned, ST_S);
  env.cov.require("snoop.dgd.M");
}

void test_wrio(Env& env, bool full) {
  u64 line = env.random_line(0);
  issue(env, 1, OP_STORE, line, 0, value_of(1, 8));
  issue(env, 2, OP_LOAD, env.random_line(0));
  settle(env);
  u64 mask = full ? ~0ULL : 0x00ff00000000f00fULL;
  issue(env, 0, OP_WRIO, line, 0, 0, mask);
  settle(env);
  expect_state(env, 1, line, ST_I);
  issue(env, 2, OP_LOAD, line, 0);
  issue(env, 3, OP_RDIO, line);
  settle(env);
  // A WrIO on a line the requester itself holds
  issue(env, 0, OP_LOAD, line);
  settle(env);
  issue(env, 0, OP_WRIO, line, 0, 0, full ? ~0ULL : 0x8000000000000001ULL);
  settle(env);
  issue(env, 4, OP_LOAD, line, 56);
  settle(env);
}

// The owner's VictimWB is held while the same agent asks for the line again
void test_owner_request(Env& env) {
  u64 line = env.random_line(0);
  int home = slice_node(0);
  issue(env, 0, OP_STORE, line, 40, value_of(0, 9));
  settle(env);
  env.fabric.hold(0, home, CH_DAT, true);
  issue(env, 0, OP_EVICT, line);
  issue(env, 0, OP_LOAD, line, 40);
  env.run(300);
  expect(!env.agents[0]->idle(), "request from the recorded owner completed before its victim arrived");
  env.fabric.hold(0, home, CH_DAT, false);
  settle(env);
  expect_state(env, 0, line, ST_S);
}

// Agent 0's VictimWB crosses agent 1's RdOwn invalidation
void test_victim_cross(Env& env) {
  u64 line = env.random_line(1);
  int home = slice_node(1);
  issue(env, 0, OP_STORE, line, 48, value_of(0, 10));
  settle(env);
  env.fabric.hold(0, home, CH_DAT, true);
  issue(env, 0, OP_EVICT, line);
  issue(env, 1, OP_STORE, line, 0, value_of(1, 10));
  env.run(300);
  expect(!env.agents[1]->idle(), "RdOwn completed without the crossing victim");
  env.fabric.hold(0, home, CH_DAT, false);
  settle(env);
  expect_state(env, 1, line, ST_M);
  env.cov.require("snoop.victim_sent_answer");
  issue(env, 2, OP_LOAD, line, 48);
  settle(env);
}

// A WrIO's invalidation meets the owner's VictimWB, which is held in the fabric
void test_wrio_victim_cross(Env& env) {
  u64 line = env.random_line(0);
  int home = slice_node(0);
  issue(env, 1, OP_STORE, line, 0, value_of(1, 15));
  settle(env);
  env.fabric.hold(1, home, CH_DAT, true);
  issue(env, 1, OP_EVICT, line);
  issue(env, 0, OP_WRIO, line, 0, 0, 0x0f0f0f0f0f0f0f0fULL);
  env.run(300);
  env.fabric.hold(1, home, CH_DAT, false);
  settle(env);
  issue(env, 2, OP_LOAD, line, 0);
  issue(env, 3, OP_RDIO, line);
  settle(env);
  env.cov.require("snoop.victim_sent_answer");
}

// Fill one SF set, keep a tracker open on one of its lines, then bring a 17th line
void test_sf_evict_open(Env& env) {
  int set = 5 % env.sf_sets;
  std::vector<u64> lines;
  for (int i = 0; i < SF_WAYS + 1; ++i) lines.push_back(env.line_in_set(0, set, i));
  for (int i = 0; i < SF_WAYS; ++i) issue(env, i, OP_LOAD, lines[(size_t)i]);
  settle(env);
  issue(env, 0, OP_STORE, lines[0], 0, value_of(0, 11));
  settle(env);
  int home = slice_node(0);
  bool holding = true;
  env.agents[0]->on_back_invalidate = [&](int, u64 line) {
    if (holding && line == lines[0]) tb_fail("back-invalidation of a line with an open tracker");
  };
  env.fabric.hold(0, home, CH_DAT, true);
  env.fabric.hold(0, home, CH_RSP, true);
  issue(env, 17, OP_STORE, lines[0], 8, value_of(17, 11));
  env.run(200);
  issue(env, 18, OP_LOAD, lines[SF_WAYS]);
  env.run(600);
  holding = false;
  env.fabric.hold(0, home, CH_DAT, false);
  env.fabric.hold(0, home, CH_RSP, false);
  settle(env);
  env.agents[0]->on_back_invalidate = nullptr;
  expect_state(env, 17, lines[0], ST_M);
  expect_state(env, 18, lines[SF_WAYS], ST_S);
  env.cov.require("snoop.back_invalidate");
}

void start_random(Env& env, int slice) {
  env.pool.clear();
  for (int i = 0; i < env.cfg.lines; ++i) env.pool.push_back(env.random_line(slice));
  for (int a = 0; a < env.cfg.active_agents; ++a) {
    Agent& agent = *env.agents[(size_t)a];
    agent.pool = &env.pool;
    agent.ops_left = env.cfg.ops;
    agent.generating = true;
  }
}

// 256 reads against 64 trackers while memory is slow, plus stores to two hot lines
void test_retry_storm(Env& env) {
  for (int s = 0; s < SLICES_IN_TB; ++s) env.mem[s]->latency = 1200;
  for (int round = 0; round < MAX_OPEN_PER_AGENT; ++round)
    for (int a = 0; a < AGENTS; ++a) issue(env, a, OP_LOAD, env.random_line(0));
  env.run(1500);
  for (int s = 0; s < SLICES_IN_TB; ++s) env.mem[s]->latency = env.cfg.mem_latency;
  u64 hot[2] = {env.random_line(0), env.random_line(0)};
  for (int round = 0; round < 6; ++round)
    for (int a = 0; a < AGENTS; ++a) issue(env, a, OP_STORE, hot[(a + round) & 1], 8 * (a % 8), value_of(a, round));
  settle(env, 100000);
  env.cov.require("port.retry");
  env.cov.require("port.retry_grant");
}

void test_poison_read(Env& env) {
  u64 line = env.random_line(0);
  env.mem[0]->poison_next_read(line, 2);
  issue(env, 0, OP_LOAD, line, 0);
  settle(env);
  // Poison is kept per line, so one poisoned beat poisons both beats of the grant
  expect(env.agents[0]->line_poison(line, 0) && env.agents[0]->line_poison(line, 1),
         "DataAck poison does not cover the line of the poisoned memory beat");
  issue(env, 0, OP_LOAD, line, 40);
  u64 other = env.random_line(1);
  env.mem[1]->poison_next_read(other, 3);
  issue(env, 1, OP_RDIO, other);
  u64 errored = env.random_line(1);
  env.mem[1]->error_next_read(errored, AXI_RESP_SLVERR);
  issue(env, 2, OP_LOAD, errored, 0);
  settle(env);
  env.run(500);
  env.cov.require("poison.forwarded_to_agent");
  env.cov.require("irq.bit" + std::to_string(IRQ_MEM_POISON));
  env.cov.require("errlog.entry");
}

// Dirty owner data must replace a poisoned memory copy
void test_poison_wb_pending(Env& env) {
  u64 line = env.random_line(0);
  issue(env, 1, OP_STORE, line, 0, value_of(1, 12));
  settle(env);
  env.mem[0]->poison_next_read(line, 3);
  issue(env, 0, OP_LOAD, line, 0);
  settle(env);
  expect(!env.agents[0]->line_poison(line, 0) && !env.agents[0]->line_poison(line, 1),
         "poisoned memory data sent although the owner had dirty data");

  u64 second = env.random_line(0);
  int home = slice_node(0);
  issue(env, 1, OP_STORE, second, 8, value_of(1, 13));
  settle(env);
  env.fabric.hold(1, home, CH_DAT, true);
  issue(env, 1, OP_EVICT, second);
  env.mem[0]->poison_next_read(second, 3);
  issue(env, 2, OP_STORE, second, 16, value_of(2, 13));
  env.run(300);
  env.fabric.hold(1, home, CH_DAT, false);
  settle(env);
  expect(!env.agents[2]->line_poison(second, 0) && !env.agents[2]->line_poison(second, 1),
         "poisoned memory data granted although a dirty victim was pending");
  env.mem[0]->poison_next_read(line, 0);
  env.mem[0]->poison_next_read(second, 0);
}

void test_ecc(Env& env, bool double_bit) {
  u64 line = env.random_line(0);
  u32 inject = (1u << ECC_INJECT_ARM_BIT) | (3u << ECC_INJECT_BIT_A_LSB);
  if (double_bit) inject |= (1u << ECC_INJECT_DOUBLE_BIT) | (9u << ECC_INJECT_BIT_B_LSB);
  env.write_reg(0, REG_ECC_INJECT, inject);
  issue(env, 0, OP_STORE, line, 0, value_of(0, 14));
  settle(env);
  if (double_bit) {
    env.ref.expect_error(0, ERR_SF_UNCORRECTABLE, 1, 4);
    std::vector<int> before;
    for (auto& agent : env.agents) before.push_back(agent->snoops_seen);
    issue(env, 1, OP_STORE, line, 8, value_of(1, 14));
    settle(env);
    int snooped = 0;
    for (size_t a = 0; a < env.agents.size(); ++a)
      if (env.agents[a]->snoops_seen > before[a]) snooped++;
    expect(snooped == AGENTS, "miss in a tainted set snooped " + std::to_string(snooped) + " agents, expected 32");
    expect_state(env, 1, line, ST_M);
    expect_state(env, 0, line, ST_I);
    env.cov.require("irq.bit" + std::to_string(IRQ_SF_UNCORRECTABLE));
  } else {
    env.ref.expect_error(0, ERR_SF_CORRECTED, 1, 4);
    issue(env, 1, OP_LOAD, line, 0);
    settle(env);
    expect_state(env, 0, line, ST_S);
  }
  env.run(500);
  env.cov.require("errlog.entry");
}

// A miss in a tainted set invalidates every holder, so no sharer of the lost entry keeps a stale copy
void test_tainted_rdshared(Env& env) {
  u64 line = env.random_line(0);
  u32 inject = (1u << ECC_INJECT_ARM_BIT) | (1u << ECC_INJECT_DOUBLE_BIT) | (3u << ECC_INJECT_BIT_A_LSB) |
               (9u << ECC_INJECT_BIT_B_LSB);
  env.write_reg(0, REG_ECC_INJECT, inject);
  issue(env, 0, OP_STORE, line, 0, value_of(0, 21));
  settle(env);
  env.ref.expect_error(0, ERR_SF_UNCORRECTABLE, 1, 4);
  issue(env, 1, OP_LOAD, line, 0);
  settle(env);
  expect_state(env, 0, line, ST_I);
  expect_state(env, 1, line, ST_S);
  issue(env, 2, OP_STORE, line, 0, value_of(2, 21));
  settle(env);
  expect_state(env, 1, line, ST_I);
  issue(env, 0, OP_LOAD, line, 0);
  issue(env, 1, OP_LOAD, line, 0);
  settle(env);
  env.run(500);
}

// A WrIO that misses in a tainted set invalidates every agent before it writes, and its
// masked-off bytes come from the old owner's dirty data
void test_tainted_wrio(Env& env) {
  u64 line = env.random_line(0);
  u32 inject = (1u << ECC_INJECT_ARM_BIT) | (1u << ECC_INJECT_DOUBLE_BIT) | (3u << ECC_INJECT_BIT_A_LSB) |
               (9u << ECC_INJECT_BIT_B_LSB);
  env.write_reg(0, REG_ECC_INJECT, inject);
  issue(env, 0, OP_STORE, line, 8, value_of(0, 24));
  settle(env);
  env.ref.expect_error(0, ERR_SF_UNCORRECTABLE, 1, 4);
  std::vector<int> seen(AGENTS);
  for (int a = 0; a < AGENTS; ++a) seen[(size_t)a] = env.agents[(size_t)a]->snoops_seen;
  issue(env, 1, OP_WRIO, line, 0, 0, 0xff000000000000ffULL);
  settle(env);
  for (int a = 0; a < AGENTS; ++a)
    expect(env.agents[(size_t)a]->snoops_seen > seen[(size_t)a],
           "agent " + std::to_string(a) + " got no Inv from a WrIO miss in a tainted set");
  expect_state(env, 0, line, ST_I);
  issue(env, 2, OP_LOAD, line, 8);
  issue(env, 3, OP_LOAD, line, 0);
  settle(env);
  env.cov.require("snoop.inv.M");
  env.cov.require("snoop.inv.I");
}

// A RdIO that misses in a tainted set recalls the line from every agent, so it returns the old
// owner's dirty data, and memory and the mirror copy end with that data too
void test_tainted_rdio(Env& env) {
  u64 line = env.random_line(0);
  int home = home_slice_of(line);
  u32 inject = (1u << ECC_INJECT_ARM_BIT) | (1u << ECC_INJECT_DOUBLE_BIT) | (3u << ECC_INJECT_BIT_A_LSB) |
               (9u << ECC_INJECT_BIT_B_LSB);
  env.write_reg(home, REG_ECC_INJECT, inject);
  issue(env, 0, OP_STORE, line, 8, value_of(0, 25));
  settle(env);
  env.ref.expect_error(home, ERR_SF_UNCORRECTABLE, 1, 4);
  expect_state(env, 0, line, ST_M);

  std::vector<int> seen(AGENTS);
  for (int a = 0; a < AGENTS; ++a) seen[(size_t)a] = env.agents[(size_t)a]->snoops_seen;
  u64 reads = env.ref.io_reads_checked;
  issue(env, 1, OP_RDIO, line);
  settle(env);
  expect(env.ref.io_reads_checked == reads + 1, "the RdIO in a tainted set returned no checked IoRdData");
  for (int a = 0; a < AGENTS; ++a)
    expect(env.agents[(size_t)a]->snoops_seen > seen[(size_t)a],
           "agent " + std::to_string(a) + " got no snoop from a RdIO miss in a tainted set");
  expect_state(env, 0, line, ST_I);

  // memory, and the mirror copy when mirrored, hold the old owner's data
  env.run(300);
  const LineData& expected = env.ref.golden(line);
  LineData copy;
  bool poison[2];
  env.mem[home]->read_line(line, copy, poison);
  expect(!poison[0] && !poison[1] && copy == expected, "memory after a RdIO in a tainted set: expected " +
                                                           hex_line(expected) + ", seen " + hex_line(copy));
  if (env.mirror_active[home]) {
    env.mem[1 - home]->read_line(mirror_line(line), copy, poison);
    expect(!poison[0] && !poison[1] && copy == expected, "mirror copy after a RdIO in a tainted set: expected " +
                                                             hex_line(expected) + ", seen " + hex_line(copy));
  }

  // the next owner gets an entry again, so its line is read with a Dgd of that owner alone
  issue(env, 2, OP_STORE, line, 0, value_of(2, 25));
  settle(env);
  issue(env, 3, OP_RDIO, line);
  settle(env);
  expect_state(env, 2, line, ST_S);
  env.cov.require("snoop.inv.M");
  env.cov.require("snoop.inv.I");
}

// RdIO and WrIO from the line's owner snoop the owner instead of waiting for a victim
void test_io_from_owner(Env& env) {
  u64 line = env.random_line(0);
  issue(env, 0, OP_STORE, line, 16, value_of(0, 22));
  settle(env);
  issue(env, 0, OP_RDIO, line);
  settle(env);
  expect_state(env, 0, line, ST_S);
  issue(env, 0, OP_STORE, line, 24, value_of(0, 23));
  settle(env);
  expect_state(env, 0, line, ST_M);
  issue(env, 0, OP_WRIO, line, 0, 0, 0x00000000ff0000ffULL);
  settle(env);
  expect_state(env, 0, line, ST_I);
  issue(env, 3, OP_LOAD, line, 16);
  issue(env, 4, OP_LOAD, line, 24);
  settle(env);
}

void test_amo_disabled(Env& env) {
  u64 line = env.random_line(0);
  env.ref.expect_error(0, ERR_REQ_MALFORMED, 1, 1);
  issue(env, 0, OP_AMO, line, 8, 5, AMO_ADD);
  settle(env);
  env.run(300);
  env.cov.require("port.err_resp_expected");
}

// Requests that break a request check: wrong home, a reserved bit, a ninth open request
void test_bad_requests(Env& env) {
  u64 line = env.random_line(1);
  env.ref.expect_error(0, ERR_REQ_WRONG_SLICE, 1, 1);
  env.wait_until([&] { return env.agents[0]->start_faulty(REQ_RD_SHARED, line, 0, RSP_ERR_WRONG_HOME, -1); }, 1000,
                 "faulty request");
  env.ref.expect_error(1, ERR_REQ_MALFORMED, 1, 1);
  env.wait_until([&] { return env.agents[1]->start_faulty(REQ_RD_SHARED, line, 1, RSP_ERR_MALFORMED, 270); }, 1000,
                 "faulty request");
  settle(env);
  // Eight reads held open by slow memory, then a ninth
  env.mem[0]->latency = 3000;
  for (int i = 0; i < MAX_OPEN_PER_AGENT; ++i) issue(env, 2, OP_LOAD, env.random_line(0));
  env.run(200);
  env.ref.expect_error(0, ERR_REQ_TOO_MANY, 1, 1);
  env.wait_until([&] { return env.agents[2]->start_faulty(REQ_RD_SHARED, env.random_line(0), 0, RSP_ERR_TOO_MANY, -1); },
                 1000, "faulty request");
  env.run(500);
  env.mem[0]->latency = env.cfg.mem_latency;
  settle(env, 20000);
  env.run(300);
  env.cov.require("port.err_resp_expected");
  env.cov.require("errlog.code" + std::to_string(ERR_REQ_WRONG_SLICE));
}

void test_random(Env& env) {
  start_random(env, env.cfg.only_slice);
  wait_random(env);
}

// Slice 0 is reset in mid-traffic; the agents lose every copy of its lines
void test_reset_traffic(Env& env) {
  start_random(env, -1);
  env.run((u64)env.cfg.get_int("reset_at", 3000));
  env.reset_slice(0, 20, true);
  env.cov.require("reset.apb_first_cycle");
  env.cov.require("reset.mid_traffic");
  wait_random(env);
}

void test_first_cycle(Env& env) {
  start_random(env, -1);
  env.run(1500);
  env.reset_slice(1, 5, true);
  wait_random(env);
}

void test_latency(Env& env) {
  u64 request_cycle = 0, ar_cycle = 0, last_r_cycle = 0, beat_cycle = 0;
  u64 target = 0;
  u64 worst_ar = 0, worst_beat = 0;
  env.on_slice_in = [&](int slice, int channel, const Flit& flit) {
    if (slice == 0 && channel == CH_REQ && (flit.get(REQ_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == target)
      request_cycle = tb_cycle;
  };
  env.mem[0]->on_ar = [&](u64 line, u64 cycle) {
    if (line == target && !ar_cycle) ar_cycle = cycle;
  };
  env.mem[0]->on_last_r = [&](u64 line, u64 cycle) {
    if (line == target) last_r_cycle = cycle;
  };
  env.on_slice_out = [&](int slice, int channel, const Flit& flit) {
    if (slice == 0 && channel == CH_DAT && !flit.bit(DAT_BEAT_LSB) &&
        (flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == target && !beat_cycle)
      beat_cycle = tb_cycle;
  };
  for (int round = 0; round < 8; ++round) {
    target = env.random_line(0);
    request_cycle = ar_cycle = last_r_cycle = beat_cycle = 0;
    issue(env, round, OP_LOAD, target);
    settle(env);
    if (!request_cycle || !ar_cycle || !last_r_cycle || !beat_cycle) {
      tb_fail("latency probe saw no request, AR, R or DAT");
      return;
    }
    worst_ar = std::max(worst_ar, ar_cycle - request_cycle);
    worst_beat = std::max(worst_beat, beat_cycle - last_r_cycle);
  }
  printf("measured: request to AR %llu cycles (target 6), last R beat to first DAT beat %llu cycles (target 3)\n",
         (unsigned long long)worst_ar, (unsigned long long)worst_beat);
  expect(worst_ar <= 6, "request to AR took " + std::to_string(worst_ar) + " cycles, target 6");
  expect(worst_beat <= 3, "last R beat to first DAT beat took " + std::to_string(worst_beat) + " cycles, target 3");
  env.on_slice_in = nullptr;
  env.on_slice_out = nullptr;
}

// Random-address read misses from 32 agents to one slice, memory at 40 cycles
void test_throughput(Env& env) {
  env.cfg.store_rate = 0;
  env.cfg.io_rate = 0;
  env.cfg.evict_rate = 0;
  for (auto& agent : env.agents) {
    agent->fresh_line = [&env] { return env.random_line(0); };
    agent->ops_left = 1 << 30;
    agent->generating = true;
  }
  u64 warmup = (u64)env.cfg.get_int("warmup", 2000);
  u64 window = (u64)env.cfg.get_int("window", 10000);
  env.run(warmup);
  u64 start = env.dat_grants_out[0];
  env.run(window);
  double rate = (double)(env.dat_grants_out[0] - start) / (double)window;
  for (auto& agent : env.agents) {
    agent->generating = false;
    agent->fresh_line = nullptr;
  }
  printf("measured: %.3f lines per cycle on the data port of slice 0 (target 0.45, mirroring %s)\n", rate,
         env.mirror_active[0] ? "on" : "off");
  expect(rate >= 0.45, "throughput " + std::to_string(rate) + " lines per cycle is below 0.45");
}

}  // namespace

const std::map<std::string, std::function<void(Env&)>>& test_table() {
  static std::map<std::string, std::function<void(Env&)>> table = {
      {"rdshared_u", [](Env& env) { test_rdshared(env, 'U'); }},
      {"rdshared_s", [](Env& env) { test_rdshared(env, 'S'); }},
      {"rdshared_e", [](Env& env) { test_rdshared(env, 'E'); }},
      {"rdown_u", [](Env& env) { test_rdown(env, 'U'); }},
      {"rdown_s", [](Env& env) { test_rdown(env, 'S'); }},
      {"rdown_e", [](Env& env) { test_rdown(env, 'E'); }},
      {"upgrade_sole", test_upgrade_sole},
      {"upgrade_shared", test_upgrade_shared},
      {"upgrade_lost", test_upgrade_lost},
      {"clean_evict", test_clean_evict},
      {"victim_clean", [](Env& env) { test_victim(env, false); }},
      {"victim_dirty", [](Env& env) { test_victim(env, true); }},
      {"rdio", test_rdio},
      {"wrio_full", [](Env& env) { test_wrio(env, true); }},
      {"wrio_partial", [](Env& env) { test_wrio(env, false); }},
      {"owner_request", test_owner_request},
      {"victim_cross", test_victim_cross},
      {"wrio_victim_cross", test_wrio_victim_cross},
      {"sf_evict_open", test_sf_evict_open},
      {"retry_storm", test_retry_storm},
      {"poison_read", test_poison_read},
      {"poison_wb_pending", test_poison_wb_pending},
      {"ecc_double_excl", [](Env& env) { test_ecc(env, true); }},
      {"ecc_single", [](Env& env) { test_ecc(env, false); }},
      {"tainted_rdshared", test_tainted_rdshared},
      {"tainted_wrio", test_tainted_wrio},
      {"tainted_rdio", test_tainted_rdio},
      {"io_from_owner", test_io_from_owner},
      {"amo_disabled", test_amo_disabled},
      {"bad_requests", test_bad_requests},
      {"random", test_random},
      {"reset_traffic", test_reset_traffic},
      {"first_cycle", test_first_cycle},
      {"latency", test_latency},
      {"throughput", test_throughput},
      {"second_answer_evict", test_second_answer_evict},
      {"second_answer_evict_sweep", test_second_answer_evict_sweep},
  };
  static bool merged = (add_feature_tests(table), true);
  (void)merged;
  static bool second_answers = (table.insert(second_answer_tests().begin(), second_answer_tests().end()), true);
  (void)second_answers;
  static bool beat_order = (add_beat_order_tests(table), true);
  (void)beat_order;
  static bool ended_wb = (add_ended_wb_tests(table), true);
  (void)ended_wb;
  static bool ended_evict = (add_ended_evict_tests(table), true);
  (void)ended_evict;
  static bool ended_wb_random = (add_ended_wb_random_tests(table), true);
  (void)ended_wb_random;
  return table;
}
