// An SF eviction's owner answers its Inv with InvWB and also with InvAck, the InvAck placed around the beats
#include "tests.h"

#include <algorithm>

namespace {

const int HOME = 0;
const int OWNER = 3;
const int REQUESTER = 25;
const int READER = 21;
const int BEAT_GAP = 30;

int home_node() { return node_of(HOME); }

int xid_of(int channel, const Flit& flit) {
  if (channel == CH_SNP) return (int)flit.get(SNP_XID_LSB, XID_W);
  if (channel == CH_RSP) return (int)flit.get(RSP_XID_LSB, XID_W);
  return (int)flit.get(DAT_XID_LSB, XID_W);
}

Flit inv_ack(int src, u64 line, int xid) {
  Flit flit;
  flit.set(RSP_OPC_LSB, RSP_OPC_W, (u64)RSP_INV_ACK);
  flit.set(RSP_SRC_LSB, NODE_W, (u64)src);
  flit.set(RSP_TGT_LSB, NODE_W, (u64)home_node());
  flit.set(RSP_XID_LSB, XID_W, (u64)xid);
  flit.set(RSP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  return flit;
}

std::string signed_offset(int offset) { return (offset >= 0 ? "+" : "") + std::to_string(offset); }

// Flits at the home's ports, its log entries and its memory writes, in the order seen
struct Watch {
  struct Seen {
    u64 cycle;
    bool out;
    int channel;
    Flit flit;
  };
  struct Entry {
    int code, node, id;
    u64 addr;
  };
  Env& env;
  std::vector<Seen> seen;
  std::vector<Entry> log;
  u64 written_line = 0;
  std::vector<LineData> writes;

  explicit Watch(Env& environment) : env(environment) {
    env.on_slice_in = [this](int s, int channel, const Flit& flit) {
      if (s == HOME) seen.push_back({tb_cycle, false, channel, flit});
    };
    env.on_slice_out = [this](int s, int channel, const Flit& flit) {
      if (s == HOME) seen.push_back({tb_cycle, true, channel, flit});
    };
    env.on_log_entry = [this](int s, int code, int node, int id, u64 addr) {
      if (s == HOME) log.push_back({code, node, id, addr});
    };
    env.mem[HOME]->on_write = [this](u64 axi_line, bool, u64) {
      if (axi_line != written_line) return;
      LineData data;
      bool poison[2];
      env.mem[HOME]->read_line(axi_line, data, poison);
      writes.push_back(data);
    };
  }
  ~Watch() {
    env.on_slice_in = nullptr;
    env.on_slice_out = nullptr;
    env.on_log_entry = nullptr;
    env.mem[HOME]->on_write = nullptr;
  }

  // Cycle of the first flit after a given cycle that fits, zero when none has
  u64 cycle(bool out, int channel, int opcode, u64 after, const std::function<bool(const Flit&)>& fits) const {
    for (const Seen& each : seen)
      if (each.cycle >= after && each.out == out && each.channel == channel &&
          opcode_of(channel, each.flit) == opcode && fits(each.flit))
        return each.cycle;
    return 0;
  }
  int count(bool out, int channel, int opcode, u64 after, const std::function<bool(const Flit&)>& fits) const {
    int found = 0;
    for (const Seen& each : seen)
      found += each.cycle >= after && each.out == out && each.channel == channel &&
               opcode_of(channel, each.flit) == opcode && fits(each.flit);
    return found;
  }
};

// Until the interrupt service has emptied the log
void drain_log(Env& env) {
  env.run(200);
  env.wait_until([&] { return env.apb[HOME].idle(); }, 5000, "the error log to drain");
  env.run(50);
}

// Cycles of the owner's flits at the home's inputs
struct Arrivals {
  u64 beat[2] = {0, 0};
  u64 ack = 0;
};

// Holds every other source's RSP and DAT to the home, so that nothing contends with the owner's flits
void hold_others(Env& env, bool on) {
  for (int node = 0; node < NODES; ++node)
    if (node != OWNER) {
      env.fabric.hold(node, home_node(), CH_RSP, on);
      env.fabric.hold(node, home_node(), CH_DAT, on);
    }
}

// One SF set of the home, sixteen lines held in it and a seventeenth to be read
struct SetLines {
  int set;
  std::vector<u64> lines;
  LineData before;  // memory of the victim line before the eviction
  LineData stored;  // the owner's copy
};

// S0 Modified by the owner in every byte, the fifteen others Shared by two agents each
SetLines fill_set(Env& env, int set, u64 pattern) {
  SetLines result;
  result.set = set;
  for (int i = 0; i <= SF_WAYS; ++i) result.lines.push_back(env.line_in_set(HOME, set, i));
  std::vector<int> sharers;
  for (int id = 0; id < AGENTS; ++id)
    if (id != OWNER && id != REQUESTER) sharers.push_back(id);
  for (int i = 1; i < SF_WAYS; ++i) {
    issue(env, sharers[(size_t)(2 * (i - 1))], OP_LOAD, result.lines[(size_t)i]);
    issue(env, sharers[(size_t)(2 * (i - 1) + 1)], OP_LOAD, result.lines[(size_t)i]);
  }
  for (int word = 0; word < LINE_BYTES / 8; ++word)
    issue(env, OWNER, OP_STORE, result.lines[0], 8 * word, pattern ^ (0x0101010101010101ULL * (u64)word));
  settle(env);
  bool poison[2];
  env.mem[HOME]->read_line(result.lines[0], result.before, poison);
  result.stored = env.ref.golden(result.lines[0]);
  return result;
}

enum Outcome { NOT_DECIDED, WRITEBACK_TAKEN, ACK_TAKEN };

struct EvictionResult {
  Outcome outcome = NOT_DECIDED;
  int xid = -1;
  Arrivals at;
  std::vector<std::string> problems;
};

// Agent 25 reads the seventeenth line, and the owner's InvWB beats and an InvAck with the eviction entry's
// XID reach the home in the planned cycles: beat 0 in cycle n, the InvAck in n + offset, beat 1 in n + 30.
// Then checks which of the two outcomes of the rule the home chose, and that it chose one whole.
EvictionResult run_eviction(Env& env, Watch& watch, const SetLines& set, int offset) {
  EvictionResult result;
  auto problem = [&](const std::string& what) { result.problems.push_back(what); };
  u64 victim = set.lines[0];
  u64 target = set.lines[SF_WAYS];
  watch.written_line = victim;
  watch.writes.clear();
  size_t log_before = watch.log.size();
  u32 rsp_count_before = err_count(env, HOME, ERR_RSP_UNEXPECTED);
  u32 dat_count_before = err_count(env, HOME, ERR_DAT_UNEXPECTED);

  // Either outcome may be logged, and the checks below take exactly one of them
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 0, 1);
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 0, BEATS);
  env.fabric.hold(OWNER, home_node(), CH_DAT, true);
  env.fabric.hold(OWNER, home_node(), CH_RSP, true);
  u64 started = tb_cycle;
  issue(env, REQUESTER, OP_LOAD, target);

  auto eviction_inv = [&](const Flit& flit) {
    return xid_of(CH_SNP, flit) >= EVICT_XID_BASE && line_of(CH_SNP, flit) == victim;
  };
  if (!wait_for(env, [&] { return watch.cycle(true, CH_SNP, SNP_INV, started, eviction_inv) != 0; }, 3000)) {
    tb_fail("no eviction Inv of line " + hex(victim) + " after agent 25's RdShared of " + hex(target) + " in set " +
            std::to_string(set.set));
    return result;
  }
  for (const Watch::Seen& each : watch.seen)
    if (each.cycle >= started && each.out && each.channel == CH_SNP && opcode_of(CH_SNP, each.flit) == SNP_INV &&
        eviction_inv(each.flit)) {
      result.xid = xid_of(CH_SNP, each.flit);
      if (each.flit.get(SNP_VEC_LSB, AGENTS) != (1ULL << OWNER))
        tb_fail("the eviction's Inv of line " + hex(victim) + " names vector " +
                hex(each.flit.get(SNP_VEC_LSB, AGENTS)));
      break;
    }

  // The owner's two beats wait in the fabric, then the InvAck joins them
  auto owner_beats_ready = [&] {
    int ready = 0;
    for (const Fabric::Message* message : env.fabric.waiting_for(home_node(), CH_DAT))
      ready += src_of(CH_DAT, message->flit) == OWNER && opcode_of(CH_DAT, message->flit) == DAT_INV_WB &&
               message->ready <= tb_cycle;
    return ready == BEATS;
  };
  if (!wait_for(env, owner_beats_ready, 1000)) {
    tb_fail("agent 3's InvWB of line " + hex(victim) + " never reached the fabric");
    return result;
  }
  env.fabric.inject(OWNER, home_node(), CH_RSP, inv_ack(OWNER, victim, result.xid), tb_cycle);
  auto ack_ready = [&] {
    for (const Fabric::Message* message : env.fabric.waiting_for(home_node(), CH_RSP))
      if (src_of(CH_RSP, message->flit) == OWNER && message->ready <= tb_cycle) return true;
    return false;
  };
  if (!wait_for(env, ack_ready, 200)) {
    tb_fail("the InvAck of agent 3 never became ready in the fabric");
    return result;
  }

  // Release the owner's flits in the planned cycles
  u64 first = tb_cycle + 2;
  u64 beat0_at = first + (u64)std::max(0, -offset);
  u64 ack_at = beat0_at + (u64)offset;
  auto owner_dat = [&](const Flit& flit) {
    return src_of(CH_DAT, flit) == OWNER && line_of(CH_DAT, flit) == victim;
  };
  auto owner_ack = [&](const Flit& flit) {
    return src_of(CH_RSP, flit) == OWNER && xid_of(CH_RSP, flit) == result.xid;
  };
  Arrivals& at = result.at;
  u64 limit = beat0_at + (u64)std::max(offset, BEAT_GAP) + 200;
  while (!tb_failed() && tb_cycle < limit && !(at.beat[1] && at.ack)) {
    u64 now = tb_cycle;
    bool dat_open = (!at.beat[0] && now >= beat0_at) || (at.beat[0] && !at.beat[1] && now >= beat0_at + BEAT_GAP);
    env.fabric.hold(OWNER, home_node(), CH_DAT, !dat_open);
    env.fabric.hold(OWNER, home_node(), CH_RSP, !(!at.ack && now >= ack_at));
    hold_others(env, now >= first);
    env.step();
    for (auto each = watch.seen.rbegin(); each != watch.seen.rend() && each->cycle == now; ++each) {
      if (each->out) continue;
      if (each->channel == CH_DAT && opcode_of(CH_DAT, each->flit) == DAT_INV_WB && owner_dat(each->flit))
        at.beat[each->flit.bit(DAT_BEAT_LSB)] = now;
      if (each->channel == CH_RSP && opcode_of(CH_RSP, each->flit) == RSP_INV_ACK && owner_ack(each->flit))
        at.ack = now;
    }
  }
  env.fabric.hold(OWNER, home_node(), CH_DAT, false);
  env.fabric.hold(OWNER, home_node(), CH_RSP, false);
  hold_others(env, false);
  if (!at.beat[0] || !at.beat[1] || !at.ack) {
    tb_fail("stimulus: agent 3's InvWB beats and InvAck did not all reach the home by cycle " + std::to_string(limit));
    return result;
  }
  // The stimulus must be the one planned, or the outcome says nothing about this offset
  if (at.beat[0] != beat0_at || at.ack != ack_at || at.beat[1] != beat0_at + BEAT_GAP) {
    tb_fail("stimulus: InvWB beat 0 at " + std::to_string(at.beat[0]) + " (planned " + std::to_string(beat0_at) +
            "), InvAck at " + std::to_string(at.ack) + " (planned " + std::to_string(ack_at) + "), beat 1 at " +
            std::to_string(at.beat[1]) + " (planned " + std::to_string(beat0_at + BEAT_GAP) + ")");
    return result;
  }

  wait_agent(env, REQUESTER, 5000);
  settle(env);
  drain_log(env);
  if (tb_failed()) return result;

  // Log entries of this eviction
  int rsp_entries = 0;
  int dat_entries = 0;
  for (size_t i = log_before; i < watch.log.size(); ++i) {
    const Watch::Entry& entry = watch.log[i];
    std::string what = "log entry code " + std::to_string(entry.code) + " node " + std::to_string(entry.node) +
                       " ID " + std::to_string(entry.id) + " address " + hex(entry.addr);
    if (entry.code == ERR_RSP_UNEXPECTED) {
      rsp_entries++;
      if (entry.node != OWNER || entry.id != result.xid || entry.addr != victim << LINE_OFS_W)
        problem(what + ", expected RSP_UNEXPECTED node 3 ID " + std::to_string(result.xid) + " address " +
                hex(victim << LINE_OFS_W));
    } else if (entry.code == ERR_DAT_UNEXPECTED) {
      dat_entries++;
      if (entry.node != OWNER || entry.id != DAT_INV_WB || entry.addr != victim << LINE_OFS_W)
        problem(what + ", expected DAT_UNEXPECTED node 3 ID " + std::to_string(DAT_INV_WB) + " address " +
                hex(victim << LINE_OFS_W));
    } else {
      problem(what + ", not one the rule gives");
    }
  }
  u32 rsp_counted = err_count(env, HOME, ERR_RSP_UNEXPECTED) - rsp_count_before;
  u32 dat_counted = err_count(env, HOME, ERR_DAT_UNEXPECTED) - dat_count_before;
  if (rsp_counted != (u32)rsp_entries || dat_counted != (u32)dat_entries)
    problem("ERR_COUNT grew by " + std::to_string(rsp_counted) + " RSP_UNEXPECTED and " + std::to_string(dat_counted) +
            " DAT_UNEXPECTED, the log gave " + std::to_string(rsp_entries) + " and " + std::to_string(dat_entries));

  LineData memory;
  bool poison[2] = {false, false};
  env.mem[HOME]->read_line(victim, memory, poison);
  bool all_new = memory == set.stored && !poison[0] && !poison[1];
  bool all_old = memory == set.before && !poison[0] && !poison[1];
  for (const LineData& write : watch.writes)
    if (write != set.stored && write != set.before)
      problem("memory of line " + hex(victim) + " written with " + hex_line(write) + ", neither agent 3's " +
              hex_line(set.stored) + " nor the older " + hex_line(set.before));

  // The outcome goes first, ahead of the details above
  std::string memory_text = "memory of line " + hex(victim) + " holds " + hex_line(memory);
  std::string verdict;
  if (rsp_entries == 1 && dat_entries == 0) {
    result.outcome = WRITEBACK_TAKEN;
    if (!all_new)
      verdict = "InvAck logged, but " + memory_text + ", not agent 3's " + hex_line(set.stored) + " (older " +
                hex_line(set.before) + ")";
    else if (watch.writes.empty())
      verdict = "InvAck logged, but the eviction never wrote line " + hex(victim);
  } else if (rsp_entries == 0 && dat_entries == BEATS) {
    result.outcome = ACK_TAKEN;
    if (!all_old)
      verdict = "InvAck taken and both InvWB beats logged, but " + memory_text + ", not the older " +
                hex_line(set.before);
  } else {
    verdict = std::to_string(rsp_entries) + " RSP_UNEXPECTED and " + std::to_string(dat_entries) +
              " DAT_UNEXPECTED logged for agent 3, and " + memory_text +
              (all_new ? " (agent 3's data)" : all_old ? " (the older data)" : " (neither)");
  }
  if (!verdict.empty()) result.problems.insert(result.problems.begin(), verdict);

  // The model keeps what the home kept, so that the later traffic is checked against it
  if (!all_new) env.ref.owner_data_dropped(victim, memory);

  // Agent 25 got one DataAck, and agent 3 nothing after the Inv
  auto to_requester = [&](const Flit& flit) {
    return tgt_of(CH_DAT, flit) == REQUESTER && line_of(CH_DAT, flit) == target && !flit.bit(DAT_BEAT_LSB);
  };
  int grants = watch.count(true, CH_DAT, DAT_DATA_ACK, started, to_requester) +
               watch.count(true, CH_DAT, DAT_OWN_ACK, started, to_requester);
  if (grants != 1)
    problem("agent 25 got " + std::to_string(grants) + " grants of line " + hex(target) + ", expected 1");
  if (agent(env, REQUESTER).state(target) != ST_S)
    problem("agent 25 holds line " + hex(target) + " in " + state_name(agent(env, REQUESTER).state(target)));
  int to_owner = 0;
  for (const Watch::Seen& each : watch.seen)
    if (each.cycle >= started && each.out && (each.channel == CH_DAT || each.channel == CH_RSP) &&
        tgt_of(each.channel, each.flit) == OWNER && line_of(each.channel, each.flit) == victim)
      to_owner++;
  if (to_owner) problem("the home sent agent 3 " + std::to_string(to_owner) + " flits of line " + hex(victim));
  return result;
}

// Agent 21 reads the victim line, which must be free and hold what the model gives. Agent 3 then makes
// another line dirty and answers a read of it with DgdWB, which must be taken whole.
void later_traffic(Env& env, Watch& watch, const SetLines& set, u64 other, u64 pattern,
                   std::vector<std::string>& problems) {
  u64 victim = set.lines[0];
  u64 started = tb_cycle;
  issue(env, READER, OP_LOAD, victim);
  wait_agent(env, READER, 5000);
  settle(env);
  auto to_reader = [&](const Flit& flit) {
    return tgt_of(CH_DAT, flit) == READER && line_of(CH_DAT, flit) == victim && !flit.bit(DAT_BEAT_LSB);
  };
  int grants = watch.count(true, CH_DAT, DAT_DATA_ACK, started, to_reader);
  if (grants != 1 || agent(env, READER).state(victim) != ST_S)
    problems.push_back("agent 21's RdShared of the victim line " + hex(victim) + " got " + std::to_string(grants) +
                       " DataAcks and left it in " + state_name(agent(env, READER).state(victim)));

  // Checked exactly below, so that a stray entry does not stop the run
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 0, 1);
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 0, BEATS);
  size_t log_before = watch.log.size();
  for (int word = 0; word < LINE_BYTES / 8; ++word)
    issue(env, OWNER, OP_STORE, other, 8 * word, pattern ^ (0x1111111111111111ULL * (u64)(word + 1)));
  settle(env);
  LineData stored = env.ref.golden(other);
  issue(env, READER, OP_LOAD, other);
  wait_agent(env, READER, 5000);
  settle(env);
  drain_log(env);
  LineData memory;
  bool poison[2] = {false, false};
  env.mem[HOME]->read_line(other, memory, poison);
  if (memory != stored)
    problems.push_back("agent 3's later DgdWB of line " + hex(other) + ": memory holds " + hex_line(memory) +
                       ", expected " + hex_line(stored));
  if (agent(env, OWNER).state(other) != ST_S || agent(env, READER).state(other) != ST_S)
    problems.push_back("after agent 21's read of line " + hex(other) + " agent 3 holds it in " +
                       state_name(agent(env, OWNER).state(other)) + " and agent 21 in " +
                       state_name(agent(env, READER).state(other)));
  if (watch.log.size() != log_before)
    problems.push_back(std::to_string(watch.log.size() - log_before) +
                       " log entries during agent 3's later DgdWB, the first code " +
                       std::to_string(watch.log[log_before].code) + " node " +
                       std::to_string(watch.log[log_before].node));
}

// Prints every problem and fails the test with the first
bool report(const std::string& prefix, const std::vector<std::string>& problems) {
  for (const std::string& what : problems) printf("  %s\n", what.c_str());
  if (!problems.empty()) tb_fail(prefix + problems.front());
  return problems.empty();
}

const char* outcome_name(Outcome outcome) {
  return outcome == WRITEBACK_TAKEN ? "InvWB taken whole, InvAck logged"
         : outcome == ACK_TAKEN     ? "InvAck taken, both InvWB beats dropped and logged"
                                    : "neither outcome";
}

}  // namespace

// The owner's InvWB beat 0 in cycle n, its InvAck in n + 1, beat 1 in n + 30. With mirroring on,
// the InvWB goes to the mirror too, and its copy must agree with home memory.
void test_second_answer_evict(Env& env) {
  Watch watch(env);
  SetLines set = fill_set(env, 13 % env.sf_sets, 0xb3c3d3e3f3a39383ULL);
  EvictionResult result = run_eviction(env, watch, set, 1);
  if (tb_failed()) return;
  printf("eviction entry %d, InvWB beat 0 at cycle %llu, InvAck at +%llu, beat 1 at +%llu: %s\n", result.xid,
         (unsigned long long)result.at.beat[0], (unsigned long long)(result.at.ack - result.at.beat[0]),
         (unsigned long long)(result.at.beat[1] - result.at.beat[0]), outcome_name(result.outcome));
  if (result.outcome != WRITEBACK_TAKEN)
    result.problems.push_back("the InvAck one cycle after InvWB beat 0 must be logged and the InvWB taken whole");
  if (!report("", result.problems)) return;
  if (env.mirror_active[HOME]) {
    check_mirror_region(env, HOME, {}, "after the eviction", {set.lines[0]});
    env.cov.require("mirror.rec.owner_snoop");
  }

  std::vector<std::string> problems;
  later_traffic(env, watch, set, env.line_in_set(HOME, 63 % env.sf_sets, 0), 0x9d8d7d6d5d4d3d2dULL, problems);
  report("after the eviction: ", problems);
  env.cov.require("snoop.back_invalidate");
}

// One eviction for each offset of the InvAck from 6 cycles before InvWB beat 0 to 4 after beat 1.
// +first_offset and +last_offset narrow the sweep to rerun one offset.
void test_second_answer_evict_sweep(Env& env) {
  Watch watch(env);
  const int first = env.cfg.get_int("first_offset", -6);
  const int last = env.cfg.get_int("last_offset", BEAT_GAP + 4);
  Outcome previous = NOT_DECIDED;
  int counts[3] = {0, 0, 0};
  for (int offset = first; offset <= last && !tb_failed(); ++offset) {
    int round = offset - first;
    std::string prefix = "offset " + signed_offset(offset) + ": ";
    u64 pattern = 0xa1b1c1d1e1f19181ULL ^ ((u64)round << 8);
    SetLines set = fill_set(env, round % env.sf_sets, pattern);
    EvictionResult result = run_eviction(env, watch, set, offset);
    if (tb_failed()) break;
    printf("offset %s: %s\n", signed_offset(offset).c_str(), outcome_name(result.outcome));
    if (offset >= 1 && result.outcome == ACK_TAKEN)
      result.problems.push_back("the InvAck came after InvWB beat 0 had reached the home, yet it was taken");
    if (previous == WRITEBACK_TAKEN && result.outcome == ACK_TAKEN)
      result.problems.push_back("the InvAck was taken although at the offset before it the InvWB was the answer");
    if (!report(prefix, result.problems)) break;
    previous = result.outcome;
    counts[result.outcome]++;

    // Lines for agent 3's later writeback sit in sets the sweep leaves alone
    std::vector<std::string> problems;
    u64 other = env.line_in_set(HOME, 48 + round % 16, SF_WAYS + 1 + round / 16);
    later_traffic(env, watch, set, other, pattern ^ 0x5a5a5a5a5a5a5a5aULL, problems);
    report(prefix + "after the eviction: ", problems);
  }
  if (tb_failed()) return;
  printf("%d offsets: InvWB the answer at %d, InvAck the answer at %d\n", last - first + 1, counts[WRITEBACK_TAKEN],
         counts[ACK_TAKEN]);
  env.cov.require("snoop.back_invalidate");
}
