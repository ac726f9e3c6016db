// Tests of the retry list, far atomics and direct owner-to-requester transfer
#include "tests.h"

#include <algorithm>

namespace {

void issue_amo(Env& env, int agent, u64 line, int offset, int op, u64 opa, u64 opb = 0, int expect_error = 0,
               bool force_opb = false) {
  env.wait_until(
      [&] { return env.agents[(size_t)agent]->start_amo(line, offset, op, opa, opb, expect_error, force_opb); }, 20000,
      "agent " + std::to_string(agent) + " to take an AMO");
}

u64 word_at(const LineData& data, int offset) {
  u64 value = 0;
  for (int i = 0; i < 8; ++i) value |= (u64)data.b[offset + i] << (8 * i);
  return value;
}

LineData memory_line(Env& env, u64 line, u64 region = 0) {
  LineData data;
  bool poison[2];
  env.mem[home_slice_of(line) ^ (region ? 1 : 0)]->read_line(line | region, data, poison);
  return data;
}

// Home memory must hold the model value once the line is no longer owned
void expect_memory_current(Env& env, u64 line, const std::string& when) {
  LineData seen = memory_line(env, line);
  if (seen != env.ref.golden(line))
    tb_fail("memory line 0x" + std::to_string(line) + " " + when + ": expected " + hex_line(env.ref.golden(line)) +
            ", seen " + hex_line(seen));
}

void expect_grant(Env& env, int id, int opcode, int state, const std::string& what) {
  Agent& requester = agent(env, id);
  if (requester.last_grant_opcode != opcode || requester.last_grant_state != state)
    tb_fail(what + ": agent " + std::to_string(id) + " got DAT opcode " +
            std::to_string(requester.last_grant_opcode) + " in " + state_name(requester.last_grant_state) +
            ", expected opcode " + std::to_string(opcode) + " in " + state_name(state));
}

// Between a tracker's completion and the allocation of the header replayed on
// it, the reservation, the list read and S0 to S4 take up to 8 cycles, so a
// reading within 8 of all counts as every tracker busy
const u64 BUSY_SLACK = 8;

u64 status_open_trackers(Env& env, int slice) {
  return (env.read_reg(slice, REG_STATUS) >> STATUS_OPEN_TRACKERS_LSB) & 0x7f;
}

// ---------------------------------------------------------------- retry list

// Two hot lines are held Busy by an owner whose answers wait in the fabric, so
// their requests fill the park list and the rest are refused in S4. Slow misses
// then take every tracker and leave headers held, with agent 0 at its limit of 8.
// When the owner is released the refused requests get RetryGrants and resend
// while headers are still held, so a resend must go straight to its reservation.
void test_retry_mix(Env& env) {
  int home = slice_node(0);
  int owner = 31;
  int blocker = 30;
  int slow = env.cfg.get_int("slow_latency", 4000);
  u64 hot[2] = {env.random_line(0), env.random_line(0)};
  issue(env, owner, OP_STORE, hot[0], 0, 0x1111);
  issue(env, owner, OP_STORE, hot[1], 0, 0x2222);
  settle(env);

  for (int s = 0; s < SLICES_IN_TB; ++s) env.mem[s]->latency = slow;
  env.fabric.hold(owner, home, CH_DAT, true);
  env.fabric.hold(owner, home, CH_RSP, true);
  issue(env, blocker, OP_STORE, hot[0], 8, 0x3333);
  issue(env, blocker, OP_STORE, hot[1], 8, 0x4444);
  env.run(100);

  // Stores only, so that every hand-over is owner to owner and no hot request waits for slow memory
  for (int a = 0; a < blocker; ++a) {
    issue(env, a, OP_STORE, hot[0], 8 * (a % 8), 0x0101010101010101ULL * (u64)(a + 1));
    issue(env, a, OP_STORE, hot[1], 8 * ((a + 3) % 8), 0x0202020202020202ULL * (u64)(a + 1));
  }
  env.run(200);

  for (int round = 0; round < MAX_OPEN_PER_AGENT - 2; ++round)
    for (int a = 0; a < blocker; ++a) issue(env, a, OP_LOAD, env.random_line(0), 8 * round);
  expect(agent(env, 0).open_count() == MAX_OPEN_PER_AGENT, "agent 0 is not at its limit of 8 open requests");

  // Every tracker taken while headers wait
  u64 most = 0;
  for (int poll = 0; poll < 20 && most + BUSY_SLACK < (u64)TRACKERS; ++poll) {
    most = std::max(most, status_open_trackers(env, 0));
    env.run(25);
  }
  if (most + BUSY_SLACK >= (u64)TRACKERS) env.cov.hit("retry.trackers_all_busy");
  int retries = 0;
  for (auto& agent : env.agents) retries += agent->retries_seen;
  u64 reads_at_poll = env.mem[0]->reads;
  env.run(1500);
  printf("retry_mix: %llu trackers open at most while the owner was held, %d Retries, %llu memory reads issued in the last 1500 cycles\n",
         (unsigned long long)most, retries, (unsigned long long)(env.mem[0]->reads - reads_at_poll));
  env.fabric.hold(owner, home, CH_DAT, false);
  env.fabric.hold(owner, home, CH_RSP, false);
  int resends_before = (int)env.cov.get("req.resend");

  // Resends that arrive while slow misses still hold every tracker
  u64 busiest = 0;
  int probes = 0;
  env.on_slice_in = [&](int slice, int channel, const Flit& flit) {
    if (slice != 0 || channel != CH_REQ || !flit.bit(REQ_RESEND_LSB)) return;
    if ((int)env.cov.get("req.resend") <= resends_before) return;
    probes++;
    env.apb_read(0, REG_STATUS, [&env, &busiest](u32 status, bool) {
      u64 open = (status >> STATUS_OPEN_TRACKERS_LSB) & 0x7f;
      busiest = std::max(busiest, open);
      if (open + BUSY_SLACK >= (u64)TRACKERS) env.cov.hit("retry.resend_while_trackers_busy");
    });
  };
  settle(env, 200000);
  env.on_slice_in = nullptr;
  printf("retry_mix: %d resends after the release, at most %llu trackers open at one of them\n", probes,
         (unsigned long long)busiest);
  for (int s = 0; s < SLICES_IN_TB; ++s) env.mem[s]->latency = env.cfg.mem_latency;
  expect(agent(env, 0).idle(), "agent 0 still has requests open");

  env.cov.require("port.retry");
  env.cov.require("port.retry_grant");
  env.cov.require("req.resend");
  env.cov.require("retry.trackers_all_busy");
  env.cov.require("retry.resend_while_trackers_busy");
}

// Full load of one slice with a few hot lines among random misses, so that
// trackers complete with woken park heads while the retry list is never empty
void test_hot_full_load(Env& env) {
  int hot_count = env.cfg.get_int("hot", 4);
  int share = env.cfg.get_int("hot_share", 20);
  int slice = env.cfg.only_slice < 0 ? 0 : env.cfg.only_slice;
  std::vector<u64> hot;
  for (int i = 0; i < hot_count; ++i) hot.push_back(env.random_line(slice));
  for (auto& agent : env.agents) {
    agent->fresh_line = [&env, hot, share, slice] {
      if (env.rng.percent(share)) return hot[(size_t)env.rng.range(0, (int)hot.size() - 1)];
      return env.random_line(slice);
    };
    agent->ops_left = env.cfg.ops;
    agent->generating = true;
  }
  u64 most = 0;
  env.wait_until(
      [&] {
        if (tb_cycle % 128 == 0)
          env.apb_read(slice, REG_STATUS, [&most](u32 status, bool) {
            most = std::max(most, (u64)((status >> STATUS_OPEN_TRACKERS_LSB) & 0x7f));
          });
        for (auto& agent : env.agents)
          if (agent->ops_left > 0) return false;
        return true;
      },
      env.cfg.max_cycles, "random operations to finish");
  settle(env, 100000);
  for (auto& agent : env.agents) {
    agent->generating = false;
    agent->fresh_line = nullptr;
  }
  printf("hot_full_load: %llu trackers open at most\n", (unsigned long long)most);
  if (most + BUSY_SLACK >= (u64)TRACKERS) env.cov.hit("retry.trackers_all_busy");
  env.cov.require("retry.trackers_all_busy");
  env.cov.require("park.same_line_arrival");
}

// Reads of distinct lines at full load. No request parks, no set fills and no
// line is evicted, so the interface allows no Retry. A held read is given its
// tracker in its agent's turn of the round robin, so between its arrival and
// its tracker at most (p + 1) x 31 younger requests are given one, where p is
// the number of its own agent's older requests still waiting. Allocation is
// seen as the AR of the line, so up to 63 reads that the memory master has
// not issued yet can appear out of order and are added as slack.
void test_retry_wait_bound(Env& env) {
  struct Waiting {
    int agent;
    u64 seq;
    int older_same_agent;
    u64 younger_served = 0;
    bool refused = false;
  };
  std::map<u64, Waiting> waiting;
  std::map<std::pair<int, int>, u64> line_of;
  int pending[AGENTS] = {};
  u64 seq = 0;
  u64 retries = 0;
  u64 checked = 0;
  u64 worst = 0;
  double worst_share = 0.0;
  const u64 slack = (u64)TRACKERS - 1;
  env.on_slice_in = [&](int slice, int channel, const Flit& flit) {
    if (slice != 0 || channel != CH_REQ) return;
    if (flit.get(REQ_OPC_LSB, REQ_OPC_W) != (u64)REQ_RD_SHARED || flit.bit(REQ_RESEND_LSB)) return;
    int agent = (int)flit.get(REQ_SRC_LSB, NODE_W);
    u64 line = flit.get(REQ_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    waiting[line] = {agent, seq++, pending[agent]};
    line_of[{agent, (int)flit.get(REQ_TXN_LSB, TXN_W)}] = line;
    pending[agent]++;
  };
  // A refused read waits for a fabric round trip, so the bound is not checked for it
  env.on_slice_out = [&](int slice, int channel, const Flit& flit) {
    if (slice != 0 || channel != CH_RSP || flit.get(RSP_OPC_LSB, RSP_OPC_W) != (u64)RSP_RETRY) return;
    retries++;
    auto line = line_of.find({(int)flit.get(RSP_TGT_LSB, NODE_W), (int)flit.get(RSP_TXN_LSB, TXN_W)});
    if (line == line_of.end()) return;
    auto found = waiting.find(line->second);
    if (found != waiting.end()) found->second.refused = true;
  };
  env.mem[0]->on_ar = [&](u64 line, u64) {
    auto found = waiting.find(line);
    if (found == waiting.end()) return;
    Waiting served = found->second;
    waiting.erase(found);
    pending[served.agent]--;
    for (auto& entry : waiting)
      if (entry.second.seq < served.seq) entry.second.younger_served++;
    if (served.refused) return;
    u64 bound = (u64)(served.older_same_agent + 1) * (AGENTS - 1) + slack;
    checked++;
    worst = std::max(worst, served.younger_served);
    worst_share = std::max(worst_share, (double)served.younger_served / (double)bound);
    if (served.younger_served > bound) {
      char text[200];
      snprintf(text, sizeof text,
               "read of line 0x%llx from agent %d waited while %llu younger reads got trackers, bound %llu",
               (unsigned long long)line, served.agent, (unsigned long long)served.younger_served,
               (unsigned long long)bound);
      tb_fail(text);
    }
  };

  env.cfg.store_rate = 0;
  env.cfg.io_rate = 0;
  env.cfg.evict_rate = 0;
  for (auto& agent : env.agents) {
    agent->fresh_line = [&env] { return env.random_line(0); };
    agent->ops_left = 1 << 30;
    agent->generating = true;
  }
  env.run((u64)env.cfg.get_int("window", 12000));
  for (auto& agent : env.agents) {
    agent->generating = false;
    agent->fresh_line = nullptr;
  }
  settle(env, 50000);
  env.on_slice_in = nullptr;
  env.on_slice_out = nullptr;
  env.mem[0]->on_ar = nullptr;
  printf("retry_wait_bound: %llu reads checked, at most %llu younger reads served first (%.0f%% of the bound), %llu Retries\n",
         (unsigned long long)checked, (unsigned long long)worst, 100.0 * worst_share, (unsigned long long)retries);
  expect(checked > 1000, "too few reads were checked");
  expect(retries == 0, std::to_string(retries) + " Retries sent although no request could be refused in S4");
}

// Lines per cycle on the data port with the default build and mirroring on
void test_throughput_mirror(Env& env) {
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
         env.cfg.mirror_on ? "on" : "off");
  expect(rate >= 0.45, "throughput " + std::to_string(rate) + " lines per cycle is below 0.45");
}

// Store misses from 32 agents to fresh lines of slice 0, with a share of loads so
// that full agent sets drop Shared lines by CleanEvict as well as dirty victims.
// No rate is required of it, so only the data and the completion are checked.
void test_throughput_store(Env& env) {
  env.cfg.store_rate = env.cfg.get_int("store_share", 85);
  env.cfg.io_rate = 0;
  env.cfg.evict_rate = 0;
  u64 store_grants = 0, load_grants = 0, victims = 0, clean_evicts = 0, records = 0, recalls = 0;
  bool counting = false;
  env.on_slice_out = [&](int slice, int channel, const Flit& flit) {
    if (!counting || slice != 0) return;
    if (channel == CH_SNP && flit.get(SNP_OPC_LSB, SNP_OPC_W) >= (u64)REC_INV) records++;
    if (channel == CH_SNP && flit.get(SNP_OPC_LSB, SNP_OPC_W) < (u64)REC_INV &&
        flit.get(SNP_XID_LSB, XID_W) >= (u64)EVICT_XID_BASE)
      recalls++;
    if (channel != CH_DAT || flit.bit(DAT_BEAT_LSB)) return;
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    if (opcode == DAT_OWN_ACK) store_grants++;
    if (opcode == DAT_DATA_ACK) load_grants++;
  };
  env.on_slice_in = [&](int slice, int channel, const Flit& flit) {
    if (!counting || slice != 0) return;
    if (channel == CH_REQ && flit.get(REQ_OPC_LSB, REQ_OPC_W) == (u64)REQ_CLEAN_EVICT) clean_evicts++;
    if (channel == CH_DAT && !flit.bit(DAT_BEAT_LSB) && flit.get(DAT_OPC_LSB, DAT_OPC_W) == (u64)DAT_VICTIM_WB) victims++;
  };
  for (auto& agent : env.agents) {
    agent->fresh_line = [&env] { return env.random_line(0); };
    agent->ops_left = 1 << 30;
    agent->generating = true;
  }

  u64 warmup = (u64)env.cfg.get_int("warmup", 3000);
  u64 window = (u64)env.cfg.get_int("window", 10000);
  env.run(warmup);
  counting = true;
  env.run(window);
  counting = false;
  for (auto& agent : env.agents) {
    agent->generating = false;
    agent->fresh_line = nullptr;
  }
  env.on_slice_out = nullptr;
  env.on_slice_in = nullptr;

  double store_rate = (double)store_grants / (double)window;
  double all_rate = (double)(store_grants + load_grants) / (double)window;
  printf("measured: %.3f store-miss lines per cycle (%.3f lines per cycle with the loads) on the data port of slice 0, "
         "mirroring %s, no target\n",
         store_rate, all_rate, env.mirror_active[0] ? "on" : "off");
  printf("window of %llu cycles: %llu OwnAck, %llu DataAck, %llu VictimWB, %llu CleanEvict, %llu records, "
         "%llu SF back-invalidations\n",
         (unsigned long long)window, (unsigned long long)store_grants, (unsigned long long)load_grants,
         (unsigned long long)victims, (unsigned long long)clean_evicts, (unsigned long long)records,
         (unsigned long long)recalls);

  // Traffic of the kind named, before the drain checks every value and image
  expect(store_grants > 0, "no store miss was granted in the measured window");
  expect(victims > 0, "no dirty victim reached the home in the measured window");
  expect(clean_evicts > 0, "no CleanEvict reached the home in the measured window");
  expect(env.mirror_active[0] == (records > 0), "records in the window do not match the mirroring mode");
}

// ---------------------------------------------------------------- atomics

const u64 SIGN = 0x8000000000000000ULL;
const u64 MAXPOS = 0x7fffffffffffffffULL;
const u64 ONES = ~0ULL;

// Written out again from the operation table of the interface, apart from the model
u64 amo_expected(int op, u64 old, u64 a, u64 b) {
  int64_t sold = (int64_t)old;
  int64_t sa = (int64_t)a;
  switch (op) {
    case AMO_ADD: return old + a;
    case AMO_AND: return old & a;
    case AMO_OR: return old | a;
    case AMO_XOR: return old ^ a;
    case AMO_SWAP: return a;
    case AMO_CAS: return old == a ? b : old;
    case AMO_SMIN: return sa < sold ? a : old;
    case AMO_SMAX: return sa > sold ? a : old;
    case AMO_UMIN: return a < old ? a : old;
    case AMO_UMAX: return a > old ? a : old;
  }
  return old;
}

struct AmoCase {
  int op;
  u64 old;
  u64 a;
  u64 b;
  const char* name;
};

std::vector<AmoCase> amo_cases(bool minmax) {
  std::vector<AmoCase> cases;
  if (minmax) {
    const u64 edges[4] = {SIGN, MAXPOS, 0, ONES};
    const int ops[4] = {AMO_SMIN, AMO_SMAX, AMO_UMIN, AMO_UMAX};
    const char* names[4] = {"smin", "smax", "umin", "umax"};
    for (int k = 0; k < 4; ++k)
      for (u64 old : edges)
        for (u64 a : edges) cases.push_back({ops[k], old, a, 0, names[k]});
    cases.push_back({AMO_SMIN, 5, (u64)-3, 0, "smin"});
    cases.push_back({AMO_UMAX, 5, (u64)-3, 0, "umax"});
    return cases;
  }
  cases = {
      {AMO_ADD, MAXPOS, 1, 0, "add"},
      {AMO_ADD, ONES, 1, 0, "add"},
      {AMO_ADD, SIGN, SIGN, 0, "add"},
      {AMO_ADD, 0x0123456789abcdefULL, 0x1111111111111111ULL, 0, "add"},
      {AMO_AND, ONES, 0xf0f0f0f00f0f0f0fULL, 0, "and"},
      {AMO_AND, SIGN, MAXPOS, 0, "and"},
      {AMO_OR, 0, SIGN, 0, "or"},
      {AMO_OR, MAXPOS, SIGN, 0, "or"},
      {AMO_XOR, ONES, SIGN, 0, "xor"},
      {AMO_XOR, 0x5555555555555555ULL, ONES, 0, "xor"},
      {AMO_SWAP, 0x0123456789abcdefULL, ONES, 0, "swap"},
      {AMO_SWAP, ONES, 0, 0, "swap"},
      {AMO_CAS, 0x0123456789abcdefULL, 0x0123456789abcdefULL, SIGN, "cas_succeed"},
      {AMO_CAS, SIGN, SIGN, 0, "cas_succeed"},
      {AMO_CAS, ONES, ONES, MAXPOS, "cas_succeed"},
      {AMO_CAS, 0x0123456789abcdefULL, 0x0123456789abcdeeULL, 0x42, "cas_fail"},
      {AMO_CAS, 0, SIGN, ONES, "cas_fail"},
      {AMO_CAS, MAXPOS, SIGN, 0, "cas_fail"},
  };
  return cases;
}

// Holders of the line when the AMO arrives, requester agent 0
enum Holding { HOLD_OWNER = 0, HOLD_SHARER, HOLD_NONE_OWNED, HOLD_NONE_UNOWNED, HOLD_NONE_SHARED, HOLDINGS };
const char* holding_name(int holding) {
  static const char* names[] = {"owner", "sharer", "other_owner", "unowned", "other_sharers"};
  return names[holding];
}

// One AMO from agent 0 on a word set to a chosen old value, with the given holders
void run_amo_case(Env& env, const AmoCase& amo, int holding, u64 line, int offset) {
  int other = (offset + 8) % LINE_BYTES;
  issue_amo(env, 5, line, offset, AMO_SWAP, amo.old);
  settle(env);
  switch (holding) {
    case HOLD_OWNER:
      issue(env, 0, OP_STORE, line, other, 0x0a0b0c0d01020304ULL);
      break;
    case HOLD_SHARER:
      issue(env, 0, OP_LOAD, line, offset);
      issue(env, 1, OP_LOAD, line, offset);
      break;
    case HOLD_NONE_OWNED:
      issue(env, 1, OP_STORE, line, other, 0x0405060708090a0bULL);
      break;
    case HOLD_NONE_SHARED:
      issue(env, 1, OP_LOAD, line, offset);
      issue(env, 2, OP_LOAD, line, offset);
      break;
    default:
      break;
  }
  settle(env);
  int home = home_slice_of(line);
  u64 writes_before = env.mem[home]->writes;
  std::string label = std::string(amo.name) + " from " + holding_name(holding);

  // One write of the word alone, or of the whole line over an owner's dirty data,
  // and its response before AMO_RESP
  bool dirty = holding == HOLD_OWNER || holding == HOLD_NONE_OWNED;
  std::vector<std::pair<u32, u32>> strobes;
  env.mem[home]->on_write_strobes = [&](u64 written, u32 strobe0, u32 strobe1) {
    if (written == line) strobes.push_back({strobe0, strobe1});
  };
  auto previous = env.on_slice_out;
  env.on_slice_out = [&, previous](int slice, int channel, const Flit& flit) {
    if (previous) previous(slice, channel, flit);
    if (channel != CH_RSP || flit.get(RSP_OPC_LSB, RSP_OPC_W) != (u64)RSP_AMO_RESP) return;
    if ((flit.get(RSP_ADDR_LSB, ADDR_W) >> LINE_OFS_W) != line) return;
    if (strobes.empty() || env.mem[home]->write_open(line)) tb_fail(label + ": AMO_RESP sent before its write response");
  };
  issue_amo(env, 0, line, offset, amo.op, amo.a, amo.b);
  settle(env);
  env.on_slice_out = previous;
  env.mem[home]->on_write_strobes = nullptr;
  u32 word_strobe = 0xffu << (offset % BEAT_BYTES_TB);
  std::pair<u32, u32> wanted_strobes = dirty ? std::make_pair(0xffffffffu, 0xffffffffu)
                                       : offset < BEAT_BYTES_TB ? std::make_pair(word_strobe, 0u)
                                                                : std::make_pair(0u, word_strobe);
  if (strobes.size() != 1 || strobes[0] != wanted_strobes) {
    char text[200];
    snprintf(text, sizeof text, "%s: %zu writes of the line, first strobes 0x%08x 0x%08x, expected one with 0x%08x 0x%08x",
             label.c_str(), strobes.size(), strobes.empty() ? 0u : strobes[0].first,
             strobes.empty() ? 0u : strobes[0].second, wanted_strobes.first, wanted_strobes.second);
    tb_fail(text);
  }
  Agent& requester = agent(env, 0);
  u64 wanted = amo_expected(amo.op, amo.old, amo.a, amo.b);
  if (requester.last_amo_poison) tb_fail(label + ": AMO_RESP poisoned");
  if (requester.last_amo_value != amo.old) {
    char text[200];
    snprintf(text, sizeof text, "%s: old value 0x%016llx, expected 0x%016llx", label.c_str(),
             (unsigned long long)requester.last_amo_value, (unsigned long long)amo.old);
    tb_fail(text);
  }
  u64 model = word_at(env.ref.golden(line), offset);
  if (model != wanted) {
    char text[200];
    snprintf(text, sizeof text, "%s: model word 0x%016llx, expected 0x%016llx", label.c_str(),
             (unsigned long long)model, (unsigned long long)wanted);
    tb_fail(text);
  }
  for (int a = 0; a < 3; ++a) expect_state(env, a, line, ST_I);
  expect_memory_current(env, line, "after " + label);
  // A failing CAS still writes its word
  expect(env.mem[home]->writes > writes_before, label + ": no memory write");
  env.cov.hit("amo." + label);
  env.cov.hit(std::string("amo.from_") + holding_name(holding));
}

void test_amo_ops(Env& env, bool minmax) {
  std::vector<AmoCase> cases = amo_cases(minmax);
  for (size_t i = 0; i < cases.size() && !tb_failed(); ++i) {
    u64 line = env.random_line((int)(i & 1));
    run_amo_case(env, cases[i], (int)(i % HOLDINGS), line, 8 * (int)(i % 8));
  }
  printf("amo: %zu cases\n", cases.size());
  for (int holding = 0; holding < HOLDINGS; ++holding) env.cov.require(std::string("amo.from_") + holding_name(holding));
}

// Every agent adds and XORs into a few words; the sums do not depend on the order
void test_amo_contend(Env& env) {
  const int line_count = 4;
  const int rounds = env.cfg.get_int("rounds", 8);
  std::vector<u64> lines;
  for (int i = 0; i < line_count; ++i) lines.push_back(env.random_line(i == 3 ? 1 : 0));
  std::map<std::pair<u64, int>, u64> expected;
  for (u64 line : lines) {
    expected[{line, 0}] = word_at(env.ref.golden(line), 0);
    expected[{line, 24}] = word_at(env.ref.golden(line), 24);
  }
  std::vector<int> next(AGENTS, 0);
  auto operand = [](int agent, int round) { return 0x0000000100000001ULL * (u64)(agent * 37 + round + 1) + SIGN; };
  env.wait_until(
      [&] {
        bool left = false;
        for (int a = 0; a < AGENTS; ++a) {
          if (next[(size_t)a] >= rounds * 3) continue;
          left = true;
          int step = next[(size_t)a];
          int round = step / 3;
          u64 line = lines[(size_t)((a + round) % line_count)];
          Agent& each = agent(env, a);
          bool taken;
          if (step % 3 == 0) {
            taken = each.start_amo(line, 0, AMO_ADD, operand(a, round), 0);
            if (taken) expected[{line, 0}] += operand(a, round);
          } else if (step % 3 == 1) {
            taken = each.start_amo(line, 24, AMO_XOR, operand(a, round) >> 3, 0);
            if (taken) expected[{line, 24}] ^= operand(a, round) >> 3;
          } else if (a % 4 == 0) {
            taken = each.start(OP_STORE, line, 40, 0x0102030405060708ULL * (u64)(a + 1));
          } else {
            taken = each.start(OP_LOAD, line, 8 * (a % 8));
          }
          if (taken) next[(size_t)a]++;
        }
        return !left;
      },
      (u64)env.cfg.max_cycles, "the contending AMOs to be issued");
  settle(env, 100000);
  for (auto& entry : expected) {
    u64 model = word_at(env.ref.golden(entry.first.first), entry.first.second);
    if (model != entry.second) {
      char text[200];
      snprintf(text, sizeof text, "line 0x%llx word %d ends 0x%016llx, expected 0x%016llx",
               (unsigned long long)entry.first.first, entry.first.second, (unsigned long long)model,
               (unsigned long long)entry.second);
      tb_fail(text);
    }
  }
  for (int a = 0; a < AGENTS; ++a)
    for (u64 line : lines) agent(env, a).start(OP_EVICT, line);
  settle(env, 20000);
  for (u64 line : lines) expect_memory_current(env, line, "after the contending AMOs");
}

// AMOs on mirrored lines send a HomeWrite record; the mirror copy is compared after the drain
void test_amo_mirrored(Env& env) {
  std::map<u64, int> home_writes;
  env.on_slice_out = [&](int, int channel, const Flit& flit) {
    if (channel == CH_SNP && flit.get(SNP_OPC_LSB, SNP_OPC_W) == (u64)REC_HOME_WRITE)
      home_writes[flit.get(SNP_ADDR_LSB, ADDR_W) >> LINE_OFS_W]++;
  };
  const AmoCase cases[] = {
      {AMO_ADD, 0x10, 0x22, 0, "add"},
      {AMO_CAS, 7, 7, SIGN, "cas_succeed"},
      {AMO_UMAX, 3, ONES, 0, "umax"},
      {AMO_XOR, SIGN, ONES, 0, "xor"},
      {AMO_SWAP, 1, MAXPOS, 0, "swap"},
  };
  int index = 0;
  for (const AmoCase& amo : cases) {
    for (int holding = 0; holding < HOLDINGS && !tb_failed(); ++holding) {
      u64 line = env.random_line(index & 1);
      int offset = 8 * (index % 8);
      run_amo_case(env, amo, holding, line, offset);
      // The swap that sets the old value and the AMO itself each write the line
      if (home_writes[line] < 2) tb_fail("AMO on a mirrored line sent no HomeWrite record");
      env.run(200);
      LineData mirror = memory_line(env, line, 1ULL << LINE_ADDR_W);
      if (mirror != env.ref.golden(line))
        tb_fail("mirror copy of line 0x" + std::to_string(line) + " after an AMO: expected " +
                hex_line(env.ref.golden(line)) + ", seen " + hex_line(mirror));
      index++;
    }
  }
  env.on_slice_out = nullptr;
}

// Requests the checks refuse, poisoned lines and an owner whose data must be taken
void test_amo_errors(Env& env) {
  u64 line = env.random_line(0);
  int home = 0;

  // Alignment, operation code and the unused operand B
  const int misaligned[] = {3, 12, 63};
  for (int offset : misaligned) {
    env.ref.expect_error(home, ERR_REQ_MALFORMED, 1, 1);
    issue_amo(env, 0, line, offset, AMO_ADD, 1, 0, RSP_ERR_MALFORMED);
    settle(env);
  }
  const int bad_ops[] = {10, 15};
  for (int op : bad_ops) {
    env.ref.expect_error(home, ERR_REQ_MALFORMED, 1, 1);
    issue_amo(env, 0, line, 8, op, 1, 0, RSP_ERR_MALFORMED);
    settle(env);
  }
  env.ref.expect_error(home, ERR_REQ_MALFORMED, 1, 1);
  issue_amo(env, 0, line, 8, AMO_ADD, 1, 0x55, RSP_ERR_MALFORMED, true);
  settle(env);
  expect_memory_current(env, line, "after refused AMOs");

  // Poisoned memory with no owner: not executed, memory not written
  u64 poisoned = env.random_line(0);
  env.mem[home]->poison_next_read(poisoned, 1);
  u64 writes_before = env.mem[home]->writes;
  issue_amo(env, 0, poisoned, 16, AMO_ADD, 5);
  settle(env);
  expect(agent(env, 0).last_amo_poison, "AMO on a poisoned line answered without RSP_POISON");
  expect(agent(env, 0).last_amo_value == word_at(env.ref.golden(poisoned), 16),
         "poisoned AMO_RESP does not carry the word read from memory");
  expect(env.mem[home]->writes == writes_before, "AMO on a poisoned line wrote memory");
  expect_memory_current(env, poisoned, "after a poisoned AMO");

  // Poisoned memory and a clean owner elsewhere: the home must read memory
  u64 clean = env.random_line(0);
  issue(env, 1, OP_RDOWN, clean);
  settle(env);
  expect_state(env, 1, clean, ST_E);
  env.mem[home]->poison_next_read(clean, 3);
  issue_amo(env, 0, clean, 24, AMO_OR, 0x100);
  settle(env);
  expect(agent(env, 0).last_amo_poison, "AMO over a clean owner and poisoned memory answered without RSP_POISON");
  expect(agent(env, 0).last_amo_value == word_at(env.ref.golden(clean), 24),
         "poisoned AMO_RESP over a clean owner does not carry the word read from memory");
  expect_state(env, 1, clean, ST_I);

  // Poisoned memory and a dirty owner elsewhere: the owner's data replaces it
  u64 dirty = env.random_line(0);
  issue(env, 1, OP_STORE, dirty, 32, 0x0102030405060708ULL);
  settle(env);
  env.mem[home]->poison_next_read(dirty, 3);
  issue_amo(env, 0, dirty, 32, AMO_ADD, 0x10);
  settle(env);
  expect(!agent(env, 0).last_amo_poison, "AMO over a dirty owner answered with poison");
  expect_memory_current(env, dirty, "after an AMO over a dirty owner");
  env.mem[home]->poison_next_read(dirty, 0);
  env.mem[home]->poison_next_read(poisoned, 0);
  env.mem[home]->poison_next_read(clean, 0);

  // The owner's VictimWB crosses the AMO's invalidation
  u64 crossing = env.random_line(0);
  issue(env, 1, OP_STORE, crossing, 0, 0x0706050403020100ULL);
  settle(env);
  env.fabric.hold(1, slice_node(home), CH_DAT, true);
  issue(env, 1, OP_EVICT, crossing);
  issue_amo(env, 0, crossing, 0, AMO_SMAX, 0x10);
  env.run(300);
  expect(!agent(env, 0).idle(), "AMO completed without the crossing victim");
  env.fabric.hold(1, slice_node(home), CH_DAT, false);
  settle(env);
  expect(agent(env, 0).last_amo_value == 0x0706050403020100ULL, "AMO did not see the crossing victim's data");
  expect_memory_current(env, crossing, "after an AMO crossing a victim");
  env.cov.require("snoop.victim_sent_answer");
  env.cov.require("poison.amo_response");
  env.run(500);
}

// An AMO from the owner of the line snoops the owner, also when its victim is in flight
void test_amo_from_owner(Env& env) {
  u64 line = env.random_line(0);
  issue(env, 0, OP_STORE, line, 8, 0x0102030405060708ULL);
  settle(env);
  issue_amo(env, 0, line, 8, AMO_ADD, 0x10);
  settle(env);
  expect(agent(env, 0).last_amo_value == 0x0102030405060708ULL, "AMO from the owner did not see its own store");
  expect_state(env, 0, line, ST_I);
  expect_memory_current(env, line, "after an AMO from the owner");

  u64 second = env.random_line(1);
  issue(env, 0, OP_STORE, second, 16, 0x0a0b0c0d0e0f0102ULL);
  settle(env);
  env.fabric.hold(0, slice_node(1), CH_DAT, true);
  issue(env, 0, OP_EVICT, second);
  issue_amo(env, 0, second, 16, AMO_SWAP, 0x77);
  env.run(300);
  env.fabric.hold(0, slice_node(1), CH_DAT, false);
  settle(env);
  expect(agent(env, 0).last_amo_value == 0x0a0b0c0d0e0f0102ULL, "AMO from an owner whose victim crossed lost its data");
  expect_memory_current(env, second, "after an AMO from an owner whose victim crossed");
  env.cov.require("snoop.victim_sent_answer");
}

// An AMO that misses in a tainted set recalls the line from every agent, so it works on the
// old owner's dirty word, not on memory
void test_tainted_amo(Env& env) {
  u64 line = env.random_line(0);
  u32 inject = (1u << ECC_INJECT_ARM_BIT) | (1u << ECC_INJECT_DOUBLE_BIT) | (3u << ECC_INJECT_BIT_A_LSB) |
               (9u << ECC_INJECT_BIT_B_LSB);
  env.write_reg(0, REG_ECC_INJECT, inject);
  issue(env, 0, OP_STORE, line, 8, 0x0102030405060708ULL);
  settle(env);
  env.ref.expect_error(0, ERR_SF_UNCORRECTABLE, 1, 4);
  std::vector<int> seen(AGENTS);
  for (int a = 0; a < AGENTS; ++a) seen[(size_t)a] = agent(env, a).snoops_seen;
  issue_amo(env, 1, line, 8, AMO_ADD, 0x10);
  settle(env);
  for (int a = 0; a < AGENTS; ++a)
    expect(agent(env, a).snoops_seen > seen[(size_t)a],
           "agent " + std::to_string(a) + " got no Inv from an AMO miss in a tainted set");
  expect(agent(env, 1).last_amo_value == 0x0102030405060708ULL, "AMO in a tainted set did not see the owner's store");
  expect_state(env, 0, line, ST_I);
  expect_memory_current(env, line, "after an AMO in a tainted set");
  issue(env, 2, OP_LOAD, line, 8);
  settle(env);
  env.cov.require("snoop.inv.M");
  env.cov.require("snoop.inv.I");
}

// ---------------------------------------------------------------- direct transfer

// Owner Z (agent 1) holds the line clean or dirty, requester R (agent 0) reads or takes it
void test_dct_basic(Env& env, bool ownership, bool dirty) {
  u64 line = env.random_line(ownership ? 1 : 0);
  if (dirty)
    issue(env, 1, OP_STORE, line, 8, 0x1122334455667708ULL);
  else
    issue(env, 1, OP_RDOWN, line);
  settle(env);
  expect_state(env, 1, line, dirty ? ST_M : ST_E);
  int home = home_slice_of(line);
  u64 reads_before = env.mem[home]->reads;
  issue(env, 0, ownership ? OP_RDOWN : OP_LOAD, line, 8);
  settle(env);
  expect(env.mem[home]->reads == reads_before, "a forwarded request read memory");
  if (ownership) {
    // Not mirrored, so dirty data moves on in M and the home gets a header-only InvWB
    expect_grant(env, 0, DAT_FWD_DATA, dirty ? GRANT_M : GRANT_E, "InvFwd");
    expect_state(env, 0, line, dirty ? ST_M : ST_E);
    expect_state(env, 1, line, ST_I);
    env.cov.require(std::string("snoop.inv_fwd.") + (dirty ? "M" : "E"));
    issue(env, 0, OP_EVICT, line);
    settle(env);
    expect_memory_current(env, line, "after the requester wrote the forwarded line back");
  } else {
    expect_grant(env, 0, DAT_FWD_DATA, GRANT_S, "DgdFwd");
    expect_state(env, 0, line, ST_S);
    expect_state(env, 1, line, ST_S);
    env.cov.require(std::string("snoop.dgd_fwd.") + (dirty ? "M" : "E"));
    // The DgdWB carried the dirty data to memory
    expect_memory_current(env, line, "after a DgdFwd");
  }
  issue(env, 3, OP_LOAD, line, 8);
  settle(env);
}

// InvFwd of a dirty line that is not mirrored: the requester gets M, drops it
// before storing, and the next reader must see the old owner's data
void test_dct_dirty_forward_writeback(Env& env) {
  u64 line = env.random_line(0);
  issue(env, 1, OP_STORE, line, 24, 0x0807060504030201ULL);
  settle(env);
  issue(env, 0, OP_RDOWN, line);
  settle(env);
  expect_grant(env, 0, DAT_FWD_DATA, GRANT_M, "dirty InvFwd");
  expect_state(env, 0, line, ST_M);
  issue(env, 0, OP_EVICT, line);
  settle(env);
  expect_memory_current(env, line, "after the dirty forward was evicted");
  issue(env, 3, OP_LOAD, line, 24);
  settle(env);
  expect_state(env, 3, line, ST_S);
  env.cov.require("agent.fwd_data.M");
  env.cov.require("agent.victim_dirty");
}

// The owner's VictimWB crosses a forward, so the home grants from the victim itself
void test_dct_victim_cross(Env& env) {
  int home = slice_node(0);
  u64 line = env.random_line(0);
  issue(env, 1, OP_STORE, line, 0, 0x0102030405060708ULL);
  settle(env);
  env.fabric.hold(1, home, CH_DAT, true);
  issue(env, 1, OP_EVICT, line);
  issue(env, 0, OP_STORE, line, 8, 0x1112131415161718ULL);
  env.run(300);
  expect(!agent(env, 0).idle(), "RdOwn completed without the crossing victim");
  env.fabric.hold(1, home, CH_DAT, false);
  settle(env);
  expect(agent(env, 0).last_grant_opcode == DAT_OWN_ACK, "RdOwn over a crossed victim not granted by OwnAck");
  expect_state(env, 0, line, ST_M);

  u64 second = env.random_line(0);
  issue(env, 2, OP_STORE, second, 16, 0x2122232425262728ULL);
  settle(env);
  env.fabric.hold(2, home, CH_DAT, true);
  issue(env, 2, OP_EVICT, second);
  issue(env, 3, OP_LOAD, second, 16);
  env.run(300);
  env.fabric.hold(2, home, CH_DAT, false);
  settle(env);
  expect_grant(env, 3, DAT_DATA_ACK, GRANT_S, "RdShared over a crossed victim");
  expect_state(env, 3, second, ST_S);
  env.cov.require("snoop.victim_sent_answer");
  issue(env, 4, OP_LOAD, line, 0);
  settle(env);
}

// The owner got the line by a forward and drops it at once; the next forward
// reaches an agent that has just lost the line
void test_dct_owner_lost(Env& env) {
  u64 line = env.random_line(1);
  int home = slice_node(1);
  issue(env, 1, OP_STORE, line, 32, 0x3132333435363738ULL);
  settle(env);
  issue(env, 0, OP_RDOWN, line);
  env.wait_until([&] { return agent(env, 0).idle(); }, 5000, "the forward to agent 0");
  expect_grant(env, 0, DAT_FWD_DATA, GRANT_M, "first forward");
  env.fabric.hold(0, home, CH_DAT, true);
  issue(env, 0, OP_EVICT, line);
  issue(env, 2, OP_STORE, line, 40, 0x4142434445464748ULL);
  env.run(300);
  env.fabric.hold(0, home, CH_DAT, false);
  settle(env);
  expect_state(env, 2, line, ST_M);
  expect(agent(env, 2).last_grant_opcode == DAT_OWN_ACK, "second requester not granted from the victim");

  // Same again with the requester's CompAck late, so the victim reaches the home first
  u64 second = env.random_line(1);
  issue(env, 1, OP_STORE, second, 0, 0x5152535455565758ULL);
  settle(env);
  env.fabric.hold(0, home, CH_RSP, true);
  issue(env, 0, OP_RDOWN, second);
  env.wait_until([&] { return agent(env, 0).idle(); }, 5000, "the forward to agent 0");
  issue(env, 0, OP_EVICT, second);
  issue(env, 3, OP_LOAD, second, 0);
  env.run(300);
  env.fabric.hold(0, home, CH_RSP, false);
  settle(env);
  expect_state(env, 3, second, ST_S);
  issue(env, 4, OP_LOAD, line, 32);
  settle(env);
  env.cov.require("snoop.victim_sent_answer");
}

// Agent 0's Upgrade is held while agent 1 takes the line, so the Upgrade meets an owner
void test_dct_upgrade_lost(Env& env) {
  u64 line = env.random_line(0);
  int home = slice_node(0);
  issue(env, 0, OP_LOAD, line);
  issue(env, 1, OP_LOAD, line);
  settle(env);
  env.fabric.hold(0, home, CH_REQ, true);
  issue(env, 0, OP_STORE, line, 0, 0x0101010101010101ULL);
  env.run(5);
  issue(env, 1, OP_STORE, line, 8, 0x0202020202020202ULL);
  env.wait_until([&] { return agent(env, 1).idle(); }, 5000, "agent 1 upgrade");
  env.fabric.hold(0, home, CH_REQ, false);
  settle(env);
  expect_grant(env, 0, DAT_FWD_DATA, GRANT_M, "Upgrade served as RdOwn over an owner");
  expect_state(env, 0, line, ST_M);
  expect_state(env, 1, line, ST_I);
  env.cov.require("upgrade.served_as_rdown");
}

// Forwards of mirrored lines: E to the requester and the dirty data to memory
void test_dct_mirrored(Env& env) {
  u64 line = env.random_line(0);
  issue(env, 1, OP_STORE, line, 8, 0x6162636465666768ULL);
  settle(env);
  issue(env, 0, OP_RDOWN, line);
  settle(env);
  expect_grant(env, 0, DAT_FWD_DATA, GRANT_E, "InvFwd of a mirrored dirty line");
  expect_state(env, 0, line, ST_E);
  expect_memory_current(env, line, "after an InvFwd of a mirrored line");

  u64 second = env.random_line(1);
  issue(env, 2, OP_STORE, second, 0, 0x7172737475767778ULL);
  settle(env);
  issue(env, 3, OP_LOAD, second, 0);
  settle(env);
  expect_grant(env, 3, DAT_FWD_DATA, GRANT_S, "DgdFwd of a mirrored dirty line");
  expect_memory_current(env, second, "after a DgdFwd of a mirrored line");
  issue(env, 0, OP_STORE, line, 16, 0x0102030405060708ULL);
  issue(env, 4, OP_LOAD, line, 16);
  settle(env);
  env.run(300);
  for (u64 checked : {line, second}) {
    if (agent(env, 0).state(checked) == ST_M || agent(env, 4).state(checked) == ST_M) continue;
    LineData mirror = memory_line(env, checked, 1ULL << LINE_ADDR_W);
    if (mirror != env.ref.golden(checked))
      tb_fail("mirror copy of line 0x" + std::to_string(checked) + " differs from the model after a forward");
  }
}

}  // namespace

void add_feature_tests(std::map<std::string, std::function<void(Env&)>>& table) {
  table["retry_mix"] = test_retry_mix;
  table["hot_full_load"] = test_hot_full_load;
  table["retry_wait_bound"] = test_retry_wait_bound;
  table["throughput_mirror"] = test_throughput_mirror;
  table["throughput_store"] = test_throughput_store;
  table["amo_ops"] = [](Env& env) { test_amo_ops(env, false); };
  table["amo_minmax"] = [](Env& env) { test_amo_ops(env, true); };
  table["amo_contend"] = test_amo_contend;
  table["amo_mirrored"] = test_amo_mirrored;
  table["amo_errors"] = test_amo_errors;
  table["amo_from_owner"] = test_amo_from_owner;
  table["tainted_amo"] = test_tainted_amo;
  table["dct_rdshared_clean"] = [](Env& env) { test_dct_basic(env, false, false); };
  table["dct_rdshared_dirty"] = [](Env& env) { test_dct_basic(env, false, true); };
  table["dct_rdown_clean"] = [](Env& env) { test_dct_basic(env, true, false); };
  table["dct_rdown_dirty"] = [](Env& env) { test_dct_basic(env, true, true); };
  table["dct_dirty_forward_writeback"] = test_dct_dirty_forward_writeback;
  table["dct_victim_cross"] = test_dct_victim_cross;
  table["dct_owner_lost"] = test_dct_owner_lost;
  table["dct_upgrade_lost"] = test_dct_upgrade_lost;
  table["dct_mirrored"] = test_dct_mirrored;
}
