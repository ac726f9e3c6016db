// SF evictions whose owner's InvWB is ended after beat 0 by a stray beat 1, and evictions open beside another entry
#include "tests.h"

namespace {

const int HOME = 0;
const int OWNER = 3;
const int REQUESTER = 25;
const int LATE_READER = 21;
const int SNOOPER = 17;
const int VICTIM_SET = 13;
const int OTHER_SET = 40;
const int BUSY_WINDOW = 1500;
const int FOREVER = 1 << 30;

// What agent 3 sends after the stray beat 1, ahead of its own InvWB beat 1
enum Variant { ACK_AFTER, LEGIT_BETWEEN, SECOND_WRITEBACK, SECOND_HEADER };

int home_node() { return node_of(HOME); }

LineData filled(u8 value) {
  LineData data;
  data.b.fill(value);
  return data;
}

// Flits as agent 3 would send them
Flit writeback_beat(int target, u64 line, int xid, int beat, const LineData& data, bool mirrored) {
  Flit flit;
  flit.set(DAT_OPC_LSB, DAT_OPC_W, (u64)DAT_INV_WB);
  flit.set(DAT_SRC_LSB, NODE_W, (u64)OWNER);
  flit.set(DAT_TGT_LSB, NODE_W, (u64)target);
  flit.set(DAT_XID_LSB, XID_W, (u64)xid);
  flit.set(DAT_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  flit.set(DAT_MIRRORED_LSB, 1, mirrored ? 1 : 0);
  flit.set(DAT_STATE_LSB, DAT_STATE_W, (u64)GRANT_M);
  flit.set(DAT_BEAT_LSB, 1, (u64)beat);
  put_beat(flit, data, beat);
  return flit;
}

Flit header_only(u64 line, int xid, bool mirrored) {
  Flit flit;
  flit.set(DAT_OPC_LSB, DAT_OPC_W, (u64)DAT_INV_WB);
  flit.set(DAT_SRC_LSB, NODE_W, (u64)OWNER);
  flit.set(DAT_TGT_LSB, NODE_W, (u64)home_node());
  flit.set(DAT_XID_LSB, XID_W, (u64)xid);
  flit.set(DAT_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  flit.set(DAT_MIRRORED_LSB, 1, mirrored ? 1 : 0);
  flit.set(DAT_STATE_LSB, DAT_STATE_W, (u64)GRANT_E);
  flit.set(DAT_HDR_ONLY_LSB, 1, 1);
  return flit;
}

Flit inv_ack(u64 line, int xid) {
  Flit flit;
  flit.set(RSP_OPC_LSB, RSP_OPC_W, (u64)RSP_INV_ACK);
  flit.set(RSP_SRC_LSB, NODE_W, (u64)OWNER);
  flit.set(RSP_TGT_LSB, NODE_W, (u64)home_node());
  flit.set(RSP_XID_LSB, XID_W, (u64)xid);
  flit.set(RSP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  return flit;
}

// Flits at the home's ports, its log, and memory traffic of the victim line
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
  u64 victim;
  std::vector<Seen> seen;
  std::vector<Entry> log;
  std::vector<u64> home_writes;
  std::vector<LineData> mirror_writes;

  Watch(Env& environment, u64 victim_line) : env(environment), victim(victim_line) {
    env.on_slice_in = [this](int s, int channel, const Flit& flit) {
      if (s == HOME) seen.push_back({tb_cycle, false, channel, flit});
    };
    env.on_slice_out = [this](int s, int channel, const Flit& flit) {
      if (s == HOME) seen.push_back({tb_cycle, true, channel, flit});
    };
    env.on_log_entry = [this](int s, int code, int node, int id, u64 addr) {
      if (s == HOME) log.push_back({code, node, id, addr});
    };
    env.mem[HOME]->on_aw = [this](u64 axi_line, u64 cycle) {
      if (axi_line == victim) home_writes.push_back(cycle);
    };
    env.mem[1 - HOME]->on_write = [this](u64 axi_line, bool, u64) {
      if (axi_line != mirror_line(victim)) return;
      LineData data;
      bool poison[2];
      env.mem[1 - HOME]->read_line(axi_line, data, poison);
      mirror_writes.push_back(data);
    };
  }
  ~Watch() {
    env.on_slice_in = nullptr;
    env.on_slice_out = nullptr;
    env.on_log_entry = nullptr;
    env.mem[HOME]->on_aw = nullptr;
    env.mem[1 - HOME]->on_write = nullptr;
  }

  std::vector<const Seen*> find(bool out, int channel, const std::function<bool(const Flit&)>& fits,
                                u64 after = 0) const {
    std::vector<const Seen*> found;
    for (const Seen& each : seen)
      if (each.cycle >= after && each.out == out && each.channel == channel && fits(each.flit))
        found.push_back(&each);
    return found;
  }
};

struct Expected {
  int code, node, id;
  u64 line;
  std::string what;
};

std::string entry_text(int code, int node, int id, u64 addr) {
  std::string name = code == ERR_RSP_UNEXPECTED   ? "RSP_UNEXPECTED"
                     : code == ERR_DAT_UNEXPECTED ? "DAT_UNEXPECTED"
                                                  : "code " + std::to_string(code);
  return name + " (node " + std::to_string(node) + ", ID " + std::to_string(id) + ", address " + hex(addr) + ")";
}

// Until the interrupt service has read every entry out of the log
void drain_log(Env& env) {
  env.run(200);
  env.wait_until([&] { return env.apb[HOME].idle(); }, 5000, "the error log to drain");
  env.run(50);
}

// The log from entry `from` on holds exactly these, and ERR_COUNT grew by as many of each code. Entries
// with the same code, node, ID and address are told apart only by their count.
void expect_log(Env& env, const Watch& watch, size_t from, const std::vector<Expected>& wanted,
                const std::map<int, u32>& counts_before, const std::string& when) {
  if (tb_failed()) return;
  std::map<std::string, int> seen;
  std::map<std::string, std::vector<std::string>> reasons;
  for (size_t i = from; i < watch.log.size(); ++i) {
    const Watch::Entry& entry = watch.log[i];
    std::string text = entry_text(entry.code, entry.node, entry.id, entry.addr);
    printf("  logged %s\n", text.c_str());
    seen[text]++;
  }
  for (const Expected& expected : wanted)
    reasons[entry_text(expected.code, expected.node, expected.id, expected.line << LINE_OFS_W)].push_back(expected.what);
  for (auto& entry : reasons) {
    int count = seen.count(entry.first) ? seen[entry.first] : 0;
    if (count == (int)entry.second.size()) continue;
    std::string list;
    for (size_t i = 0; i < entry.second.size(); ++i)
      list += (i == 0 ? "" : i + 1 == entry.second.size() ? " and " : ", ") + entry.second[i];
    tb_fail(std::to_string(count) + " " + entry.first + " logged " + when + ", expected " +
            std::to_string(entry.second.size()) + " (" + list + ")");
    return;
  }
  for (auto& entry : seen)
    if (!reasons.count(entry.first)) {
      tb_fail(entry.first + " logged " + when + ", not expected");
      return;
    }
  for (auto& before : counts_before) {
    u32 wanted_count = 0;
    for (const Expected& expected : wanted) wanted_count += expected.code == before.first;
    u32 grown = err_count(env, HOME, before.first) - before.second;
    expect(grown == wanted_count, "ERR_COUNT[" + std::to_string(before.first) + "] grew by " + std::to_string(grown) +
                                      " " + when + ", expected " + std::to_string(wanted_count));
  }
}

// Holds every source but agent 3 off the home's RSP and DAT inputs
void hold_others(Env& env, bool on) {
  for (int node = 0; node < NODES; ++node)
    if (node != OWNER) {
      env.fabric.hold(node, home_node(), CH_RSP, on);
      env.fabric.hold(node, home_node(), CH_DAT, on);
    }
}

// One flit of agent 3 to the home and the cycle, counted from InvWB beat 0, in which it must arrive
struct Planned {
  int channel;
  int offset;
  std::string name;
  u64 arrived = 0;
};

// Lets agent 3's queued flits into the home one at a time, each in its planned cycle, with every other
// source held off. Returns the cycle of the first, zero when the stimulus did not come as planned.
u64 release(Env& env, const Watch& watch, std::vector<Planned>& plan) {
  u64 first = tb_cycle + 2;
  size_t next[CHANNELS] = {};
  std::vector<size_t> order[CHANNELS];
  for (size_t i = 0; i < plan.size(); ++i) order[plan[i].channel].push_back(i);
  u64 limit = first + (u64)plan.back().offset + 200;
  auto done = [&] { return next[CH_DAT] == order[CH_DAT].size() && next[CH_RSP] == order[CH_RSP].size(); };
  while (!tb_failed() && tb_cycle < limit && !done()) {
    u64 now = tb_cycle;
    hold_others(env, true);
    for (int channel : {(int)CH_DAT, (int)CH_RSP}) {
      bool due = next[channel] < order[channel].size() &&
                 now >= first + (u64)plan[order[channel][next[channel]]].offset;
      env.fabric.hold(OWNER, home_node(), channel, !due);
    }
    env.step();
    for (auto each = watch.seen.rbegin(); each != watch.seen.rend() && each->cycle == now; ++each)
      if (!each->out && (each->channel == CH_DAT || each->channel == CH_RSP) &&
          src_of(each->channel, each->flit) == OWNER && next[each->channel] < order[each->channel].size())
        plan[order[each->channel][next[each->channel]++]].arrived = now;
  }
  env.fabric.hold(OWNER, home_node(), CH_DAT, false);
  env.fabric.hold(OWNER, home_node(), CH_RSP, false);
  hold_others(env, false);
  if (tb_failed()) return 0;
  for (const Planned& item : plan)
    if (item.arrived != first + (u64)item.offset) {
      tb_fail("stimulus: agent 3's " + item.name + " reached the home at cycle " + std::to_string(item.arrived) +
              ", planned " + std::to_string(first + (u64)item.offset));
      return 0;
    }
  return first;
}

// S0 Modified by agent 3 in every byte, the other fifteen lines of the set Shared by two agents each
std::vector<u64> fill_set(Env& env) {
  std::vector<u64> lines;
  for (int i = 0; i <= SF_WAYS; ++i) lines.push_back(env.line_in_set(HOME, VICTIM_SET % env.sf_sets, i));
  std::vector<int> sharers;
  for (int id = 0; id < AGENTS; ++id)
    if (id != OWNER && id != REQUESTER) sharers.push_back(id);
  for (int i = 1; i < SF_WAYS; ++i) {
    issue(env, sharers[(size_t)(2 * (i - 1))], OP_LOAD, lines[(size_t)i]);
    issue(env, sharers[(size_t)(2 * (i - 1) + 1)], OP_LOAD, lines[(size_t)i]);
  }
  return lines;
}

void store_line(Env& env, u64 line, u64 pattern) {
  for (int word = 0; word < LINE_BYTES / 8; ++word)
    issue(env, OWNER, OP_STORE, line, 8 * word, pattern ^ (0x0101010101010101ULL * (u64)(word + 1)));
}

// S0 stays Busy: agent 21's RdShared of it parks, and for BUSY_WINDOW cycles gets no answer and sends
// no snoop, and nothing is logged
void expect_parked(Env& env, Watch& watch, u64 victim, u64 started) {
  size_t quiet_from = watch.log.size();
  std::map<int, u32> quiet_counts = {{(int)ERR_RSP_UNEXPECTED, err_count(env, HOME, ERR_RSP_UNEXPECTED)},
                                     {(int)ERR_DAT_UNEXPECTED, err_count(env, HOME, ERR_DAT_UNEXPECTED)}};
  u64 asked = tb_cycle;
  issue(env, LATE_READER, OP_LOAD, victim);
  auto late_request = [victim](const Flit& flit) {
    return src_of(CH_REQ, flit) == LATE_READER && line_of(CH_REQ, flit) == victim;
  };
  if (!wait_for(env, [&] { return !watch.find(false, CH_REQ, late_request, asked).empty(); }, 500)) {
    tb_fail("agent 21's RdShared of line " + hex(victim) + " never reached the home");
    return;
  }
  u64 arrived = watch.find(false, CH_REQ, late_request, asked).front()->cycle;
  env.run((u64)BUSY_WINDOW);
  if (tb_failed()) return;
  for (int channel : {(int)CH_RSP, (int)CH_DAT}) {
    auto to_reader = [channel](const Flit& flit) { return tgt_of(channel, flit) == LATE_READER; };
    auto sent = watch.find(true, channel, to_reader, arrived);
    expect(sent.empty(), std::string("the home sent agent 21 ") + channel_name(channel) + " opcode " +
                             (sent.empty() ? "" : std::to_string(opcode_of(channel, sent.front()->flit))) +
                             " at cycle " + (sent.empty() ? "" : std::to_string(sent.front()->cycle)) +
                             " for its RdShared of line " + hex(victim) + ", which must park behind the eviction");
  }
  auto snoop_of_victim = [victim](const Flit& flit) {
    return opcode_of(CH_SNP, flit) < REC_INV && line_of(CH_SNP, flit) == victim;
  };
  size_t snoops = watch.find(true, CH_SNP, snoop_of_victim, started).size();
  expect(snoops == 1, "the home sent " + std::to_string(snoops) + " snoops of line " + hex(victim) +
                          ", the eviction's Inv alone expected");
  expect(agent(env, LATE_READER).state(victim) == ST_I,
         "agent 21 holds line " + hex(victim) + " " + std::to_string(BUSY_WINDOW) + " cycles after its RdShared");
  drain_log(env);
  expect_log(env, watch, quiet_from, {}, quiet_counts, "while agent 21's RdShared of line " + hex(victim) + " waited");
}

void run(Env& env, Variant variant, bool mirrored_run) {
  if (mirrored_run && !env.mirror_active[HOME]) {
    tb_fail("this test needs mirroring of slice 0 turned on");
    return;
  }
  std::vector<u64> lines = fill_set(env);
  u64 victim = lines[0];
  u64 target = lines[SF_WAYS];
  u64 other = env.line_in_set(HOME, OTHER_SET % env.sf_sets, 0);
  store_line(env, victim, 0xc3b3a39383736353ULL);
  if (variant == LEGIT_BETWEEN) store_line(env, other, 0x4e5e6e7e0e1e2e3eULL);
  settle(env);
  expect_state(env, OWNER, victim, ST_M);
  if (tb_failed()) return;

  Watch watch(env, victim);
  LineData before;
  bool poison[2];
  env.mem[HOME]->read_line(victim, before, poison);
  LineData owner_data = env.ref.golden(victim);
  LineData other_data = env.ref.golden(other);
  LineData mirror_before;
  env.mem[1 - HOME]->read_line(mirror_line(victim), mirror_before, poison);
  size_t log_from = watch.log.size();
  std::map<int, u32> counts_before = {{(int)ERR_RSP_UNEXPECTED, err_count(env, HOME, ERR_RSP_UNEXPECTED)},
                                      {(int)ERR_DAT_UNEXPECTED, err_count(env, HOME, ERR_DAT_UNEXPECTED)}};
  // Checked exactly below, so that the model does not stop the run on the first entry
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 0, 4);
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 0, 8);

  // The fabric keeps agent 3's flits in order, so the stray beat and the writeback between can only go
  // between beats that we queue. The eviction's Inv is therefore kept from agent 3 and answered by us. Its
  // later snoops queue behind that Inv in the fabric, so the one it must answer is handed to it directly.
  env.fabric.hold(OWNER, home_node(), CH_DAT, true);
  env.fabric.hold(OWNER, home_node(), CH_RSP, true);
  auto eviction_inv = [victim](const Flit& flit) {
    return opcode_of(CH_SNP, flit) == SNP_INV && line_of(CH_SNP, flit) == victim &&
           (int)flit.get(SNP_XID_LSB, XID_W) >= EVICT_XID_BASE;
  };
  int inv_hold = env.fabric.hold_one(home_node(), OWNER, CH_SNP, eviction_inv, FOREVER);
  u64 started = tb_cycle;
  issue(env, REQUESTER, OP_LOAD, target);
  if (!wait_for(env, [&] { return env.fabric.held_one(inv_hold).taken; }, 3000)) {
    tb_fail("no eviction Inv of line " + hex(victim) + " after agent 25's RdShared of " + hex(target));
    return;
  }
  const Flit inv = env.fabric.held_one(inv_hold).flit;
  int xid = (int)inv.get(SNP_XID_LSB, XID_W);
  int stray_xid = xid + 1 < EVICT_XID_BASE + EVICT_ENTRIES ? xid + 1 : xid - 1;
  bool mirrored = inv.bit(SNP_MIRRORED_LSB);
  if (inv.get(SNP_VEC_LSB, AGENTS) != (1ULL << OWNER)) {
    tb_fail("the eviction's Inv of line " + hex(victim) + " names vector " + hex(inv.get(SNP_VEC_LSB, AGENTS)));
    return;
  }
  if (mirrored != env.mirror_active[HOME]) {
    tb_fail(std::string("the eviction's Inv of line ") + hex(victim) + (mirrored ? " has" : " lacks") +
            " SNP_MIRRORED");
    return;
  }
  if (mirrored_run) {
    auto owner_snoop = [victim](const Flit& flit) {
      return opcode_of(CH_SNP, flit) == REC_OWNER_SNOOP && line_of(CH_SNP, flit) == victim &&
             (int)flit.get(SNP_REC_OWNER_LSB, NODE_W) == OWNER;
    };
    expect(!watch.find(true, CH_SNP, owner_snoop, started).empty(),
           "no OwnerSnoop record of agent 3 for the eviction of mirrored line " + hex(victim));
  }

  // Agent 3's flits, queued in the order they must arrive
  LineData stray = filled(0xe5);
  std::vector<Planned> plan;
  auto queue = [&](int channel, const Flit& flit, int offset, const std::string& name) {
    env.fabric.inject(OWNER, home_node(), channel, flit, tb_cycle);
    plan.push_back({channel, offset, name});
  };
  queue(CH_DAT, writeback_beat(home_node(), victim, xid, 0, owner_data, mirrored), 0, "InvWB beat 0");
  queue(CH_DAT, writeback_beat(home_node(), victim, stray_xid, 1, stray, mirrored), 1,
        "InvWB beat 1 with XID " + std::to_string(stray_xid));
  if (mirrored)
    for (int beat = 0; beat < BEATS; ++beat)
      env.fabric.inject(OWNER, node_of(1 - HOME), CH_DAT,
                        writeback_beat(node_of(1 - HOME), victim, xid, beat, owner_data, true), tb_cycle);

  Flit other_snoop;
  if (variant == LEGIT_BETWEEN) {
    issue(env, SNOOPER, OP_LOAD, other, 8);
    auto snoop_of_other = [other](const Flit& flit) {
      int opcode = opcode_of(CH_SNP, flit);
      return (opcode == SNP_DGD || opcode == SNP_DGD_FWD) && line_of(CH_SNP, flit) == other &&
             flit.get(SNP_VEC_LSB, AGENTS) == (1ULL << OWNER);
    };
    if (!wait_for(env, [&] { return !watch.find(true, CH_SNP, snoop_of_other, started).empty(); }, 3000)) {
      tb_fail("no Dgd to agent 3 for agent 17's RdShared of line " + hex(other));
      return;
    }
    other_snoop = watch.find(true, CH_SNP, snoop_of_other, started).front()->flit;
    agent(env, OWNER).receive(CH_SNP, other_snoop);
    auto answer_queued = [&] {
      int beats = 0;
      for (const Fabric::Message* message : env.fabric.waiting_for(home_node(), CH_DAT))
        beats += src_of(CH_DAT, message->flit) == OWNER && opcode_of(CH_DAT, message->flit) == DAT_DGD_WB &&
                 line_of(CH_DAT, message->flit) == other;
      return beats == BEATS;
    };
    if (!wait_for(env, answer_queued, 200)) {
      tb_fail("agent 3 sent no DgdWB of line " + hex(other));
      return;
    }
    plan.push_back({CH_DAT, 2, "DgdWB beat 0 of line " + hex(other)});
    plan.push_back({CH_DAT, 3, "DgdWB beat 1 of line " + hex(other)});
  }
  if (variant == SECOND_WRITEBACK) {
    queue(CH_DAT, writeback_beat(home_node(), victim, xid, 0, owner_data, mirrored), 4, "second InvWB beat 0");
    queue(CH_DAT, writeback_beat(home_node(), victim, xid, 1, owner_data, mirrored), 5, "second InvWB beat 1");
  }
  if (variant == SECOND_HEADER) queue(CH_DAT, header_only(victim, xid, mirrored), 4, "header-only InvWB");
  if (variant == ACK_AFTER || variant == LEGIT_BETWEEN) queue(CH_RSP, inv_ack(victim, xid), 4, "InvAck");
  queue(CH_DAT, writeback_beat(home_node(), victim, xid, 1, owner_data, mirrored), 41, "own InvWB beat 1");

  auto all_ready = [&] {
    size_t ready = 0;
    for (int channel : {(int)CH_DAT, (int)CH_RSP})
      for (const Fabric::Message* message : env.fabric.waiting_for(home_node(), channel))
        ready += src_of(channel, message->flit) == OWNER && message->ready <= tb_cycle;
    return ready == plan.size();
  };
  if (!wait_for(env, all_ready, 500)) {
    tb_fail("stimulus: agent 3's flits never became ready in the fabric");
    return;
  }

  u64 first = release(env, watch, plan);
  if (!first) return;
  std::string when = "after the stray beat 1 (eviction entry " + std::to_string(xid) + ")";
  printf("eviction entry %d of line %s: InvWB beat 0 in at cycle %llu, then", xid, hex(victim).c_str(),
         (unsigned long long)first);
  for (size_t i = 1; i < plan.size(); ++i) printf("%s %s at +%d", i > 1 ? "," : "", plan[i].name.c_str(), plan[i].offset);
  printf("\n");

  // Log of the whole exchange
  drain_log(env);
  std::vector<Expected> wanted = {{ERR_DAT_UNEXPECTED, OWNER, DAT_INV_WB, victim, "the stray beat 1"}};
  if (variant == ACK_AFTER || variant == LEGIT_BETWEEN)
    wanted.push_back({ERR_RSP_UNEXPECTED, OWNER, xid, victim, "agent 3's InvAck"});
  if (variant == SECOND_WRITEBACK) {
    wanted.push_back({ERR_DAT_UNEXPECTED, OWNER, DAT_INV_WB, victim, "the second InvWB's beat 0"});
    wanted.push_back({ERR_DAT_UNEXPECTED, OWNER, DAT_INV_WB, victim, "the second InvWB's beat 1"});
  }
  if (variant == SECOND_HEADER)
    wanted.push_back({ERR_DAT_UNEXPECTED, OWNER, DAT_INV_WB, victim, "the header-only InvWB"});
  wanted.push_back({ERR_DAT_UNEXPECTED, OWNER, DAT_INV_WB, victim, "agent 3's own beat 1"});
  expect_log(env, watch, log_from, wanted, counts_before, when);

  // Agent 25's RdShared of the seventeenth line took S0's way and is served
  wait_agent(env, REQUESTER, 5000);
  if (tb_failed()) return;
  auto grant_to = [](int id, u64 line) {
    return [id, line](const Flit& flit) {
      int opcode = opcode_of(CH_DAT, flit);
      return (opcode == DAT_DATA_ACK || opcode == DAT_OWN_ACK) && tgt_of(CH_DAT, flit) == id &&
             line_of(CH_DAT, flit) == line && !flit.bit(DAT_BEAT_LSB);
    };
  };
  size_t grants = watch.find(true, CH_DAT, grant_to(REQUESTER, target), started).size();
  expect(grants == 1, "agent 25 got " + std::to_string(grants) + " grants of line " + hex(target) + ", expected 1");
  expect_state(env, REQUESTER, target, ST_S);

  // The writeback between was taken whole and its transaction completed
  if (variant == LEGIT_BETWEEN) {
    wait_agent(env, SNOOPER, 5000);
    if (tb_failed()) return;
    expect_state(env, OWNER, other, ST_S);
    expect_state(env, SNOOPER, other, ST_S);
    size_t to_snooper = watch.find(true, CH_DAT, grant_to(SNOOPER, other), started).size();
    bool forwarded = opcode_of(CH_SNP, other_snoop) == SNP_DGD_FWD;
    expect(to_snooper == (forwarded ? 0u : 1u), "agent 17 got " + std::to_string(to_snooper) +
                                                    " DataAcks of line " + hex(other) + " from the home, expected " +
                                                    (forwarded ? "none after the DgdFwd" : "1"));
    LineData memory;
    bool written = wait_for(env, [&] {
      env.mem[HOME]->read_line(other, memory, poison);
      return memory == other_data;
    }, 3000);
    expect(written, "memory of line " + hex(other) + " holds " + hex_line(memory) + ", not agent 3's DgdWB data " +
                        hex_line(other_data));
  }
  if (tb_failed()) return;

  expect_parked(env, watch, victim, started);

  // Memory of S0 was never written, at the home or in the mirror with a mixed line
  expect(watch.home_writes.empty(), "line " + hex(victim) + " was written to home memory at cycle " +
                                        (watch.home_writes.empty() ? "" : std::to_string(watch.home_writes.front())));
  LineData memory;
  env.mem[HOME]->read_line(victim, memory, poison);
  expect(memory == before, "memory of line " + hex(victim) + " holds " + hex_line(memory) + ", not the older " +
                               hex_line(before));
  for (const LineData& copy : watch.mirror_writes)
    expect(copy == owner_data || copy == mirror_before,
           "mirror copy of line " + hex(victim) + " written with " + hex_line(copy) + ", neither agent 3's " +
               hex_line(owner_data) + " nor the older " + hex_line(mirror_before));
  if (tb_failed()) return;
  printf("line %s: no grant to agent 21 in %d cycles, no memory write, %zu mirror writes\n", hex(victim).c_str(),
         BUSY_WINDOW, watch.mirror_writes.size());

  // Only a reset frees the line. Slice 0's records retire first, because a MirrorAck that reached it after the
  // reset would be logged. The mirrored run mirrors slice 0's range alone, since the reset would also cut
  // the record stream of slice 1.
  if (env.mirror_active[HOME])
    env.wait_until([&] { return env.stream[HOME].unretired_at_home == 0; }, 3000, "slice 0's records to retire");
  env.reset_slice(HOME, 20, false);
  env.wait_until([&] { return bit_of(env.read_reg(HOME, REG_STATUS), STATUS_INIT_DONE_BIT); }, 5000,
                 "STATUS.INIT_DONE after the reset");
  if (env.mirror_active[HOME]) {
    expect(!bit_of(env.read_reg(HOME, REG_STATUS), STATUS_MIRROR_ACTIVE_BIT), "STATUS.MIRROR_ACTIVE set after reset");
    env.mirror_active[HOME] = false;
  }
}

// Two eviction entries, or a tracker and an eviction entry, open at once on legal traffic. Every line of a
// set gets the same holders, so that the test does not depend on which way the victim choice takes.
const int SHARER = 4;
const int SECOND_SHARER = 5;
const int READER = 14;
const int SECOND_REQUESTER = 26;
const int FIRST_READER = 22;
const int SECOND_SET = 27;

enum Pair { TRACKER_AND_ENTRY, ENDED_IN_SECOND, OWNER_AND_SHARER };

std::vector<u64> set_lines(Env& env, int set) {
  std::vector<u64> lines;
  for (int i = 0; i <= SF_WAYS; ++i) lines.push_back(env.line_in_set(HOME, set % env.sf_sets, i));
  return lines;
}

// The sixteen held lines of a set loaded by each holder in turn, or stored in full by agent 3
void hold_set(Env& env, const std::vector<u64>& lines, const std::vector<int>& holders, bool owned) {
  for (int i = 0; i < SF_WAYS; ++i) {
    if (owned)
      store_line(env, lines[(size_t)i], 0x5a0f1e2d3c4b6978ULL + 0x0100000000000001ULL * (u64)i);
    else
      for (int id : holders) issue(env, id, OP_LOAD, lines[(size_t)i]);
  }
}

bool in_lines(const std::vector<u64>& lines, u64 line) {
  for (size_t i = 0; i < SF_WAYS; ++i)
    if (lines[i] == line) return true;
  return false;
}

// The eviction Inv that the home sent for one of the held lines, or null
const Watch::Seen* eviction_of(const Watch& watch, const std::vector<u64>& lines, u64 after) {
  auto fits = [&lines](const Flit& flit) {
    return opcode_of(CH_SNP, flit) == SNP_INV && (int)flit.get(SNP_XID_LSB, XID_W) >= EVICT_XID_BASE &&
           in_lines(lines, line_of(CH_SNP, flit));
  };
  auto found = watch.find(true, CH_SNP, fits, after);
  return found.empty() ? nullptr : found.front();
}

// Flits of agent 3 to the home that wait in the fabric, ready to go
int owner_waiting(Env& env, int channel) {
  int ready = 0;
  for (const Fabric::Message* message : env.fabric.waiting_for(home_node(), channel))
    ready += src_of(channel, message->flit) == OWNER && message->ready <= tb_cycle;
  return ready;
}

void expect_served(Env& env, int reader, u64 line, const std::string& why) {
  if (tb_failed()) return;
  issue(env, reader, OP_LOAD, line);
  wait_agent(env, reader, 5000);
  if (tb_failed()) return;
  expect(agent(env, reader).state(line) == ST_S || agent(env, reader).state(line) == ST_E,
         "agent " + std::to_string(reader) + " holds line " + hex(line) + " in " +
             state_name(agent(env, reader).state(line)) + " after its RdShared, " + why);
}

std::map<int, u32> log_counts(Env& env) {
  return {{(int)ERR_RSP_UNEXPECTED, err_count(env, HOME, ERR_RSP_UNEXPECTED)},
          {(int)ERR_DAT_UNEXPECTED, err_count(env, HOME, ERR_DAT_UNEXPECTED)}};
}

bool wait_eviction(Env& env, const Watch& watch, const std::vector<u64>& lines, u64 after, const Watch::Seen*& inv) {
  if (!wait_for(env, [&] { return eviction_of(watch, lines, after) != nullptr; }, 3000)) {
    tb_fail("no eviction Inv in set of line " + hex(lines[SF_WAYS]) + " after the read of that line");
    return false;
  }
  inv = eviction_of(watch, lines, after);
  return true;
}

// Agent 3 answers both snoops itself. Its flits to the home are held until both answers wait in the
// fabric, then let in as planned: the writeback's two beats in back-to-back cycles and the ack two cycles later.
void run_pair_answers(Env& env, Pair pair) {
  std::vector<u64> first = set_lines(env, VICTIM_SET);
  std::vector<u64> second = set_lines(env, SECOND_SET);
  u64 line_x = env.line_in_set(HOME, OTHER_SET % env.sf_sets, 0);
  if (pair == TRACKER_AND_ENTRY) {
    hold_set(env, first, {OWNER, SHARER}, false);
    store_line(env, line_x, 0x0f1f2f3f4f5f6f7fULL);
  } else {
    hold_set(env, first, {}, true);
    hold_set(env, second, {OWNER, SHARER}, false);
  }
  settle(env);
  if (tb_failed()) return;

  Watch watch(env, line_x);
  size_t log_from = watch.log.size();
  std::map<int, u32> counts_before = log_counts(env);
  LineData x_data = env.ref.golden(line_x);
  env.fabric.hold(OWNER, home_node(), CH_DAT, true);
  env.fabric.hold(OWNER, home_node(), CH_RSP, true);
  u64 started = tb_cycle;

  // The tracker's snoop, or the first eviction, opens first and takes the lower id
  int writeback_xid = -1, ack_xid = -1;
  u64 writeback_line = 0, ack_line = 0;
  const Watch::Seen* inv = nullptr;
  if (pair == TRACKER_AND_ENTRY) {
    issue(env, READER, OP_LOAD, line_x);
    auto snoop_of_x = [line_x](const Flit& flit) {
      int opcode = opcode_of(CH_SNP, flit);
      return (opcode == SNP_DGD || opcode == SNP_DGD_FWD) && line_of(CH_SNP, flit) == line_x;
    };
    if (!wait_for(env, [&] { return !watch.find(true, CH_SNP, snoop_of_x, started).empty(); }, 3000)) {
      tb_fail("no Dgd of line " + hex(line_x) + " to agent 3 after agent 14's RdShared");
      return;
    }
    const Flit& snoop = watch.find(true, CH_SNP, snoop_of_x, started).front()->flit;
    writeback_xid = (int)snoop.get(SNP_XID_LSB, XID_W);
    if (opcode_of(CH_SNP, snoop) != (env.cfg.dct_en ? SNP_DGD_FWD : SNP_DGD)) {
      tb_fail(std::string("the home snooped agent 3 with ") + (env.cfg.dct_en ? "Dgd, not DgdFwd" : "DgdFwd, not Dgd"));
      return;
    }
    writeback_line = line_x;
    issue(env, REQUESTER, OP_LOAD, first[SF_WAYS]);
    if (!wait_eviction(env, watch, first, started, inv)) return;
    ack_xid = (int)inv->flit.get(SNP_XID_LSB, XID_W);
    ack_line = line_of(CH_SNP, inv->flit);
  } else {
    issue(env, REQUESTER, OP_LOAD, first[SF_WAYS]);
    if (!wait_eviction(env, watch, first, started, inv)) return;
    writeback_xid = (int)inv->flit.get(SNP_XID_LSB, XID_W);
    writeback_line = line_of(CH_SNP, inv->flit);
    issue(env, SECOND_REQUESTER, OP_LOAD, second[SF_WAYS]);
    if (!wait_eviction(env, watch, second, started, inv)) return;
    ack_xid = (int)inv->flit.get(SNP_XID_LSB, XID_W);
    ack_line = line_of(CH_SNP, inv->flit);
    watch.victim = writeback_line;
  }
  LineData owner_data = env.ref.golden(writeback_line);
  printf("writeback to XID %d (line %s), InvAck to eviction XID %d (line %s)\n", writeback_xid,
         hex(writeback_line).c_str(), ack_xid, hex(ack_line).c_str());

  if (!wait_for(env, [&] { return owner_waiting(env, CH_DAT) == BEATS && owner_waiting(env, CH_RSP) == 1; }, 500)) {
    tb_fail("stimulus: agent 3 has " + std::to_string(owner_waiting(env, CH_DAT)) + " DAT and " +
            std::to_string(owner_waiting(env, CH_RSP)) + " RSP flits waiting, expected its writeback and one InvAck");
    return;
  }
  std::string writeback_name = pair == TRACKER_AND_ENTRY ? "DgdWB" : "InvWB";
  std::vector<Planned> plan = {{CH_DAT, 0, writeback_name + " beat 0"},
                               {CH_DAT, 1, writeback_name + " beat 1"},
                               {CH_RSP, 3, "InvAck to XID " + std::to_string(ack_xid)}};
  if (!release(env, watch, plan)) return;

  drain_log(env);
  expect_log(env, watch, log_from, {}, counts_before, "after agent 3's writeback and InvAck");
  wait_agent(env, REQUESTER, 5000);
  if (pair == TRACKER_AND_ENTRY) wait_agent(env, READER, 5000);
  if (pair != TRACKER_AND_ENTRY) wait_agent(env, SECOND_REQUESTER, 5000);
  if (tb_failed()) return;

  // Agent 14 got line X with agent 3's data, from the home only without direct transfer
  if (pair == TRACKER_AND_ENTRY) {
    expect_state(env, READER, line_x, ST_S);
    expect_state(env, OWNER, line_x, ST_S);
    auto beats_to_reader = watch.find(true, CH_DAT, [line_x](const Flit& flit) {
      int opcode = opcode_of(CH_DAT, flit);
      return (opcode == DAT_DATA_ACK || opcode == DAT_OWN_ACK) && tgt_of(CH_DAT, flit) == READER &&
             line_of(CH_DAT, flit) == line_x;
    }, started);
    if (env.cfg.dct_en) {
      expect(beats_to_reader.empty(), "the home sent agent 14 a grant of line " + hex(line_x) + " after the DgdFwd");
    } else if (beats_to_reader.size() != (size_t)BEATS) {
      tb_fail("the home sent agent 14 " + std::to_string(beats_to_reader.size()) + " grant beats of line " +
              hex(line_x) + ", expected " + std::to_string(BEATS));
    } else {
      LineData granted;
      for (const Watch::Seen* beat : beats_to_reader) get_beat(beat->flit, granted, (int)beat->flit.bit(DAT_BEAT_LSB));
      expect(granted == x_data, "agent 14 was granted line " + hex(line_x) + " with " + hex_line(granted) +
                                    ", not agent 3's " + hex_line(x_data));
    }
  }
  if (tb_failed()) return;

  // The written-back line reaches memory
  LineData memory;
  bool poison[2];
  bool written = wait_for(env, [&] {
    env.mem[HOME]->read_line(writeback_line, memory, poison);
    return memory == owner_data;
  }, 3000);
  expect(written, "memory of line " + hex(writeback_line) + " holds " + hex_line(memory) + ", not agent 3's " +
                      hex_line(owner_data));

  // Both victims, or the one victim, are free again
  if (pair == OWNER_AND_SHARER) expect_served(env, FIRST_READER, writeback_line, "the first eviction's victim");
  expect_served(env, LATE_READER, ack_line, "the eviction's victim that agent 3 acked");
  if (tb_failed()) return;
  printf("both snoops answered, nothing logged, victims served again\n");
}

// Eviction entry 0 waits on its sharers' InvAcks while entry 1 meets an ended InvWB (the ended_evict case)
void run_pair_ended(Env& env) {
  if (env.mirror_active[HOME]) {
    tb_fail("this test needs mirroring turned off");
    return;
  }
  std::vector<u64> first = set_lines(env, VICTIM_SET);
  std::vector<u64> second = set_lines(env, SECOND_SET);
  hold_set(env, first, {SHARER, SECOND_SHARER}, false);
  hold_set(env, second, {}, true);
  settle(env);
  if (tb_failed()) return;

  Watch watch(env, second[0]);
  size_t log_from = watch.log.size();
  std::map<int, u32> counts_before = log_counts(env);
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 0, 4);
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 0, 8);

  // Entry 0, its InvAcks kept back
  env.fabric.hold(SHARER, home_node(), CH_RSP, true);
  env.fabric.hold(SECOND_SHARER, home_node(), CH_RSP, true);
  u64 started = tb_cycle;
  const Watch::Seen* inv = nullptr;
  issue(env, REQUESTER, OP_LOAD, first[SF_WAYS]);
  if (!wait_eviction(env, watch, first, started, inv)) return;
  int first_xid = (int)inv->flit.get(SNP_XID_LSB, XID_W);
  u64 first_victim = line_of(CH_SNP, inv->flit);

  // Entry 1, whose Inv we answer for agent 3
  env.fabric.hold(OWNER, home_node(), CH_DAT, true);
  env.fabric.hold(OWNER, home_node(), CH_RSP, true);
  auto second_inv = [&second](const Flit& flit) {
    return opcode_of(CH_SNP, flit) == SNP_INV && in_lines(second, line_of(CH_SNP, flit)) &&
           (int)flit.get(SNP_XID_LSB, XID_W) >= EVICT_XID_BASE;
  };
  int inv_hold = env.fabric.hold_one(home_node(), OWNER, CH_SNP, second_inv, FOREVER);
  issue(env, SECOND_REQUESTER, OP_LOAD, second[SF_WAYS]);
  if (!wait_for(env, [&] { return env.fabric.held_one(inv_hold).taken; }, 3000)) {
    tb_fail("no eviction Inv to agent 3 after agent 26's RdShared of " + hex(second[SF_WAYS]));
    return;
  }
  const Flit held = env.fabric.held_one(inv_hold).flit;
  int xid = (int)held.get(SNP_XID_LSB, XID_W);
  u64 victim = line_of(CH_SNP, held);
  watch.victim = victim;
  if (xid == first_xid || xid + 1 >= EVICT_XID_BASE + EVICT_ENTRIES) {
    tb_fail("stimulus: the second eviction took XID " + std::to_string(xid) + " beside XID " +
            std::to_string(first_xid));
    return;
  }
  int stray_xid = xid + 1;
  LineData before;
  bool poison[2];
  env.mem[HOME]->read_line(victim, before, poison);
  LineData owner_data = env.ref.golden(victim);
  printf("eviction XID %d of line %s held open, ended InvWB in XID %d of line %s\n", first_xid,
         hex(first_victim).c_str(), xid, hex(victim).c_str());

  std::vector<Planned> plan;
  auto queue = [&](int channel, const Flit& flit, int offset, const std::string& name) {
    env.fabric.inject(OWNER, home_node(), channel, flit, tb_cycle);
    plan.push_back({channel, offset, name});
  };
  queue(CH_DAT, writeback_beat(home_node(), victim, xid, 0, owner_data, false), 0, "InvWB beat 0");
  queue(CH_DAT, writeback_beat(home_node(), victim, stray_xid, 1, filled(0xe5), false), 1,
        "InvWB beat 1 with XID " + std::to_string(stray_xid));
  queue(CH_RSP, inv_ack(victim, xid), 4, "InvAck");
  queue(CH_DAT, writeback_beat(home_node(), victim, xid, 1, owner_data, false), 41, "own InvWB beat 1");
  if (!wait_for(env, [&] { return owner_waiting(env, CH_DAT) + owner_waiting(env, CH_RSP) == (int)plan.size(); },
                500)) {
    tb_fail("stimulus: agent 3's flits never became ready in the fabric");
    return;
  }
  if (!release(env, watch, plan)) return;
  env.fabric.hold(SHARER, home_node(), CH_RSP, true);
  env.fabric.hold(SECOND_SHARER, home_node(), CH_RSP, true);

  auto sharer_ack = [](const Flit& flit) {
    int source = src_of(CH_RSP, flit);
    return source == SHARER || source == SECOND_SHARER;
  };
  expect(watch.find(false, CH_RSP, sharer_ack, started).empty(),
         "an InvAck of agent 4 or 5 reached the home while eviction XID " + std::to_string(first_xid) +
             " was to be held open");
  drain_log(env);
  expect_log(env, watch, log_from,
             {{ERR_DAT_UNEXPECTED, OWNER, DAT_INV_WB, victim, "the stray beat 1"},
              {ERR_RSP_UNEXPECTED, OWNER, xid, victim, "agent 3's InvAck"},
              {ERR_DAT_UNEXPECTED, OWNER, DAT_INV_WB, victim, "agent 3's own beat 1"}},
             counts_before, "after the stray beat 1 (eviction XID " + std::to_string(xid) + ")");
  if (tb_failed()) return;

  // Entry 0 completes once its InvAcks are let in
  env.fabric.hold(SHARER, home_node(), CH_RSP, false);
  env.fabric.hold(SECOND_SHARER, home_node(), CH_RSP, false);
  wait_agent(env, REQUESTER, 5000);
  expect_served(env, FIRST_READER, first_victim, "the victim of eviction XID " + std::to_string(first_xid));
  if (tb_failed()) return;

  expect_parked(env, watch, victim, started);
  expect(watch.home_writes.empty(), "line " + hex(victim) + " was written to home memory at cycle " +
                                        (watch.home_writes.empty() ? "" : std::to_string(watch.home_writes.front())));
  LineData memory;
  env.mem[HOME]->read_line(victim, memory, poison);
  expect(memory == before, "memory of line " + hex(victim) + " holds " + hex_line(memory) + ", not the older " +
                               hex_line(before));
  if (tb_failed()) return;

  // Only a reset frees the line
  env.reset_slice(HOME, 20, false);
  env.wait_until([&] { return bit_of(env.read_reg(HOME, REG_STATUS), STATUS_INIT_DONE_BIT); }, 5000,
                 "STATUS.INIT_DONE after the reset");
}

bool enough_ways(Env& env) {
  if (env.cfg.agent_ways > SF_WAYS + 1) return true;
  tb_fail("this test needs +agent_ways above " + std::to_string(SF_WAYS + 1));
  return false;
}

}  // namespace

void add_ended_evict_tests(std::map<std::string, std::function<void(Env&)>>& table) {
  table["ended_evict"] = [](Env& env) { run(env, ACK_AFTER, false); };
  table["ended_evict_mirror"] = [](Env& env) { run(env, ACK_AFTER, true); };
  table["ended_evict_legit_between"] = [](Env& env) { run(env, LEGIT_BETWEEN, false); };
  table["ended_evict_second_wb"] = [](Env& env) { run(env, SECOND_WRITEBACK, false); };
  table["ended_evict_second_hdr"] = [](Env& env) { run(env, SECOND_HEADER, false); };
  table["evict_pair_trk"] = [](Env& env) {
    if (enough_ways(env)) run_pair_answers(env, TRACKER_AND_ENTRY);
  };
  table["evict_pair_ended"] = [](Env& env) {
    if (enough_ways(env)) run_pair_ended(env);
  };
  table["evict_pair_owner_sharer"] = [](Env& env) {
    if (enough_ways(env)) run_pair_answers(env, OWNER_AND_SHARER);
  };
}
