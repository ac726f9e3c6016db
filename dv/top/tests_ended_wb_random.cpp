// Seeded rounds of a snooped owner that breaks the rules around its writeback
#include "tests.h"

#include <algorithm>

namespace {

const int HOME = 0;
const int IDLE_TRACKER = TRACKERS - 1;
const int LATE_BEAT1 = 41;

int home_node() { return node_of(HOME); }

struct Fields {
  int opcode = 0, src = 0, tgt = 0, xid = 0, txn = 0, beat = 0;
  bool header = false;
  u64 line = 0;
};

Fields fields(int channel, const Flit& flit) {
  Fields out;
  if (channel == CH_SNP) {
    out.opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
    out.src = (int)flit.get(SNP_SRC_LSB, NODE_W);
    out.xid = (int)flit.get(SNP_XID_LSB, XID_W);
    out.txn = (int)flit.get(SNP_FWD_TXN_LSB, TXN_W);
    out.line = flit.get(SNP_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
  } else if (channel == CH_RSP) {
    out.opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
    out.src = (int)flit.get(RSP_SRC_LSB, NODE_W);
    out.tgt = (int)flit.get(RSP_TGT_LSB, NODE_W);
    out.xid = (int)flit.get(RSP_XID_LSB, XID_W);
    out.txn = (int)flit.get(RSP_TXN_LSB, TXN_W);
    out.line = flit.get(RSP_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
  } else {
    out.opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    out.src = (int)flit.get(DAT_SRC_LSB, NODE_W);
    out.tgt = (int)flit.get(DAT_TGT_LSB, NODE_W);
    out.xid = (int)flit.get(DAT_XID_LSB, XID_W);
    out.txn = (int)flit.get(DAT_TXN_LSB, TXN_W);
    out.beat = (int)flit.get(DAT_BEAT_LSB, 1);
    out.header = flit.bit(DAT_HDR_ONLY_LSB);
    out.line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
  }
  return out;
}

const char* opcode_name(int channel, int opcode) {
  if (channel == CH_RSP) {
    switch (opcode) {
      case RSP_INV_ACK: return "InvAck";
      case RSP_DGD_ACK: return "DgdAck";
      case RSP_COMP_ACK: return "CompAck";
      default: return "RSP";
    }
  }
  switch (opcode) {
    case DAT_DATA_ACK: return "DataAck";
    case DAT_OWN_ACK: return "OwnAck";
    case DAT_VICTIM_WB: return "VictimWB";
    case DAT_INV_WB: return "InvWB";
    case DAT_DGD_WB: return "DgdWB";
    case DAT_IO_RD_DATA: return "IoRdData";
    default: return "DAT";
  }
}

const char* code_name(int code) {
  switch (code) {
    case ERR_RSP_UNEXPECTED: return "RSP_UNEXPECTED";
    case ERR_DAT_UNEXPECTED: return "DAT_UNEXPECTED";
    case ERR_TRK_TIMEOUT: return "TRK_TIMEOUT";
    default: return "code";
  }
}

struct LogEntry {
  int code, node, id;
  u64 addr;
  bool operator<(const LogEntry& other) const {
    return std::tie(code, node, id, addr) < std::tie(other.code, other.node, other.id, other.addr);
  }
  bool operator==(const LogEntry& other) const { return !(*this < other) && !(other < *this); }
};

std::string entry_text(const LogEntry& entry) {
  return std::string(code_name(entry.code)) + "(" + std::to_string(entry.code) + ") node " +
         std::to_string(entry.node) + " ID " + std::to_string(entry.id) + " address " + hex(entry.addr);
}

// Flits at the home's ports, its log and its memory writes
struct Watch {
  struct Seen {
    u64 cycle;
    bool out;
    int channel;
    Flit flit;
  };
  Env& env;
  std::vector<Seen> seen;
  std::vector<LogEntry> log;
  std::map<u64, std::vector<LineData>> writes;
  // Agents whose answers the fabric holds: the test sends a CompAck for every grant they get
  std::set<int> stand_in;

  explicit Watch(Env& environment) : env(environment) {
    env.on_slice_in = [this](int s, int channel, const Flit& flit) {
      if (s == HOME) seen.push_back({tb_cycle, false, channel, flit});
    };
    env.on_slice_out = [this](int s, int channel, const Flit& flit) {
      if (s != HOME) return;
      seen.push_back({tb_cycle, true, channel, flit});
      Fields grant = fields(channel, flit);
      if (channel == CH_DAT && grant.beat == 0 && stand_in.count(grant.tgt) &&
          (grant.opcode == DAT_DATA_ACK || grant.opcode == DAT_OWN_ACK))
        env.fabric.inject(grant.tgt, home_node(), CH_RSP, comp_ack(grant.tgt, grant.line, grant.xid, grant.txn),
                          tb_cycle);
    };
    env.on_log_entry = [this](int s, int code, int node, int id, u64 addr) {
      if (s == HOME) log.push_back({code, node, id, addr});
    };
    env.mem[HOME]->on_write = [this](u64 axi_line, bool, u64) {
      LineData data;
      bool poison[2];
      env.mem[HOME]->read_line(axi_line, data, poison);
      writes[axi_line].push_back(data);
    };
  }
  ~Watch() {
    env.on_slice_in = nullptr;
    env.on_slice_out = nullptr;
    env.on_log_entry = nullptr;
    env.mem[HOME]->on_write = nullptr;
  }

  static Flit comp_ack(int src, u64 line, int xid, int txn) {
    Flit flit;
    flit.set(RSP_OPC_LSB, RSP_OPC_W, (u64)RSP_COMP_ACK);
    flit.set(RSP_SRC_LSB, NODE_W, (u64)src);
    flit.set(RSP_TGT_LSB, NODE_W, (u64)home_node());
    flit.set(RSP_TXN_LSB, TXN_W, (u64)txn);
    flit.set(RSP_XID_LSB, XID_W, (u64)xid);
    flit.set(RSP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
    return flit;
  }

  void clear() {
    seen.clear();
    log.clear();
    writes.clear();
  }

  // Home answers to one agent for one line: DAT beat 0 of every message, and every RSP
  std::vector<const Seen*> answers_to(int agent, u64 line, size_t from = 0) const {
    std::vector<const Seen*> found;
    for (size_t i = from; i < seen.size(); ++i) {
      const Seen& each = seen[i];
      if (!each.out || (each.channel != CH_DAT && each.channel != CH_RSP)) continue;
      Fields got = fields(each.channel, each.flit);
      if (got.tgt == agent && got.line == line && (each.channel == CH_RSP || got.beat == 0)) found.push_back(&each);
    }
    return found;
  }

  // Both beats of the home's DAT message whose beat 0 is given
  LineData message_data(const Seen* head) const {
    LineData data;
    get_beat(head->flit, data, 0);
    Fields first = fields(CH_DAT, head->flit);
    bool past = false;
    for (const Seen& each : seen) {
      if (&each == head) {
        past = true;
        continue;
      }
      if (!past || !each.out || each.channel != CH_DAT) continue;
      Fields got = fields(CH_DAT, each.flit);
      if (got.tgt == first.tgt && got.beat == 1) {
        get_beat(each.flit, data, 1);
        break;
      }
    }
    return data;
  }

  const Seen* snoop_to(int owner, u64 line, bool eviction) const {
    for (const Seen& each : seen) {
      if (!each.out || each.channel != CH_SNP) continue;
      Fields got = fields(CH_SNP, each.flit);
      if (got.opcode >= REC_INV || got.line != line || !((each.flit.get(SNP_VEC_LSB, AGENTS) >> owner) & 1)) continue;
      if ((got.xid >= EVICT_XID_BASE) == eviction) return &each;
    }
    return nullptr;
  }
};

enum Snooper { RD_SHARED, RD_OWN, RD_IO, EVICTION, SNOOPERS };
enum Break { BREAK_NONE, BREAK_STRAY, BREAK_HEADER, BREAK_WHOLE, BREAK_STRAY_WHOLE, BREAK_STRAY_HEADER, BREAKS };
enum Extra { EXTRA_NONE, EXTRA_ACK, EXTRA_WHOLE, EXTRA_HEADER, EXTRAS };
enum Beat1 { BEAT1_IN_ORDER, BEAT1_AFTER_BREAK, BEAT1_LATE, BEAT1_PLACES };

const char* snooper_names[SNOOPERS] = {"rdshared", "rdown", "rdio", "eviction"};
const char* break_names[BREAKS] = {"none", "stray_beat1", "header_other", "whole_other", "stray_then_whole",
                                   "stray_then_header"};
const char* extra_names[EXTRAS] = {"none", "ack", "second_whole", "second_header"};
const char* beat1_names[BEAT1_PLACES] = {"in_order", "after_break", "late"};

// What a round sends and who takes part
struct Plan {
  int snooper = RD_SHARED;
  bool jitter = false;
  bool dirty = true;
  bool victim = false;  // the rule-keeping ack: VictimWB crossed the snoop, ack with victim-sent
  int breaks = BREAK_NONE;
  int extra = EXTRA_NONE;
  int beat1 = BEAT1_IN_ORDER;
  int ack_delay = 0;
  bool other = false;  // a second tracker snoops the owner for another line
  bool other_dirty = true;
  int victim_ack = 0;  // ack offset from VictimWB beat 0
};

// An entry that waits for the owner's answer, as the rule sees it
struct Owed {
  enum State { WAITING, OPEN, WRITTEN, ACKED };
  int xid = -1;
  int snoop = 0;
  int wb_opcode = 0;
  int ack_opcode = 0;
  u64 line = 0;
  int requester = -1;  // -1 for an eviction
  int request = RD_SHARED;
  bool forward = false;
  int fwd_txn = 0;
  LineData owner_data;
  LineData old;
  State state = WAITING;
  bool header = false;
  bool victim_sent = false;
  LineData data;
};

// One flit of the owner (or a requester's CompAck) with its planned and actual arrival
struct Item {
  int channel;
  int src;
  Flit flit;
  int offset;
  bool gated;
  std::string name;
  u64 arrived = 0;
};

Flit wb_flit(int opcode, int owner, u64 line, int xid, int beat, bool header, const LineData& data, bool dirty) {
  Flit flit;
  flit.set(DAT_OPC_LSB, DAT_OPC_W, (u64)opcode);
  flit.set(DAT_SRC_LSB, NODE_W, (u64)owner);
  flit.set(DAT_TGT_LSB, NODE_W, (u64)home_node());
  if (opcode != DAT_VICTIM_WB) flit.set(DAT_XID_LSB, XID_W, (u64)xid);
  flit.set(DAT_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  flit.set(DAT_STATE_LSB, DAT_STATE_W, (u64)(dirty && !header ? GRANT_M : GRANT_E));
  flit.set(DAT_BEAT_LSB, 1, (u64)beat);
  if (header)
    flit.set(DAT_HDR_ONLY_LSB, 1, 1);
  else
    put_beat(flit, data, beat);
  return flit;
}

Flit ack_flit(int opcode, int owner, u64 line, int xid, bool victim_sent) {
  Flit flit;
  flit.set(RSP_OPC_LSB, RSP_OPC_W, (u64)opcode);
  flit.set(RSP_SRC_LSB, NODE_W, (u64)owner);
  flit.set(RSP_TGT_LSB, NODE_W, (u64)home_node());
  flit.set(RSP_XID_LSB, XID_W, (u64)xid);
  flit.set(RSP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  flit.set(RSP_VICTIM_SENT_LSB, 1, victim_sent ? 1 : 0);
  return flit;
}

// Ingress as "Scilla-HN interface" ("Request checks") gives it: beat order per source, and one answer per
// snooped agent. The entries that the dropped flits must log collect in log.
struct RuleModel {
  bool await_beat1 = false;
  bool beat0_taken = false;
  int beat0_xid = -1;
  int beat0_opcode = 0;
  LineData victim;
  bool victim_header = false;
  bool victim_whole = false;
  std::vector<LogEntry> log;

  Owed* find(std::vector<Owed>& owed, int xid) {
    for (Owed& entry : owed)
      if (entry.xid == xid) return &entry;
    return nullptr;
  }

  void dat(std::vector<Owed>& owed, int owner, const Flit& flit) {
    Fields got = fields(CH_DAT, flit);
    auto drop = [&] { log.push_back({ERR_DAT_UNEXPECTED, owner, got.opcode, got.line << LINE_OFS_W}); };
    if (got.opcode == DAT_VICTIM_WB) {
      victim_flit(got, flit, drop);
      return;
    }
    Owed* entry = find(owed, got.xid);
    if (got.beat == 0) {
      if (await_beat1) {
        drop();
        return;
      }
      bool taken = entry && entry->state == Owed::WAITING && entry->wb_opcode == got.opcode && entry->line == got.line;
      if (taken) {
        entry->header = got.header;
        if (got.header) {
          entry->state = Owed::WRITTEN;
          entry->data = entry->old;
        } else {
          entry->state = Owed::OPEN;
          get_beat(flit, entry->data, 0);
        }
      } else {
        drop();
      }
      await_beat1 = !got.header;
      beat0_taken = taken;
      beat0_xid = got.xid;
      beat0_opcode = got.opcode;
      return;
    }
    if (!await_beat1) {
      drop();
      return;
    }
    await_beat1 = false;
    if (beat0_taken && beat0_xid == got.xid && beat0_opcode == got.opcode && entry && entry->state == Owed::OPEN) {
      get_beat(flit, entry->data, 1);
      entry->state = Owed::WRITTEN;
    } else {
      drop();
    }
  }

  template <typename Drop>
  void victim_flit(const Fields& got, const Flit& flit, Drop drop) {
    if (got.beat == 0) {
      if (await_beat1) {
        drop();
        return;
      }
      victim_header = got.header;
      victim_whole = got.header;
      if (!got.header) get_beat(flit, victim, 0);
      await_beat1 = !got.header;
      beat0_taken = true;
      beat0_xid = -1;
      beat0_opcode = got.opcode;
      return;
    }
    if (!await_beat1 || beat0_opcode != DAT_VICTIM_WB) {
      drop();
      await_beat1 = false;
      return;
    }
    await_beat1 = false;
    get_beat(flit, victim, 1);
    victim_whole = true;
  }

  void rsp(std::vector<Owed>& owed, int owner, const Flit& flit) {
    Fields got = fields(CH_RSP, flit);
    Owed* entry = find(owed, got.xid);
    if (entry && entry->state == Owed::WAITING && entry->ack_opcode == got.opcode) {
      entry->state = Owed::ACKED;
      entry->victim_sent = flit.bit(RSP_VICTIM_SENT_LSB);
      return;
    }
    log.push_back({ERR_RSP_UNEXPECTED, owner, got.xid, got.line << LINE_OFS_W});
  }
};

struct Test {
  Env& env;
  Watch watch;
  Rng rng;
  int rounds = 48;
  int jitter = 8;
  bool keep_going = false;
  int progress_timeout = 1500;
  std::map<std::string, int> kinds;
  int failed_rounds = 0;
  std::string first_failure;

  explicit Test(Env& environment)
      : env(environment), watch(environment), rng(environment.cfg.seed * 0x9e3779b97f4a7c15ULL + 17) {}

  void count(const std::string& kind) { kinds[kind]++; }

  // Each choice comes from a shuffled bag, so that every value turns up within a few rounds
  std::map<std::string, std::vector<int>> bags;
  int draw(const std::string& name, const std::vector<int>& values) {
    std::vector<int>& bag = bags[name];
    if (bag.empty()) {
      bag = values;
      for (int i = (int)bag.size() - 1; i > 0; --i) std::swap(bag[(size_t)i], bag[(size_t)rng.range(0, i)]);
    }
    int value = bag.back();
    bag.pop_back();
    return value;
  }

  Plan draw_plan() {
    Plan plan;
    plan.snooper = draw("snooper", {RD_SHARED, RD_OWN, RD_IO, EVICTION});
    plan.jitter = draw("jitter", {1, 0, 0}) != 0;
    plan.dirty = draw("dirty", {1, 1, 1, 1, 0}) != 0;
    int kind = draw("kind", {0, 1, 2, 2, 2, 2, 2, 2});
    if (kind == 0) {
      plan.victim = true;
      plan.victim_ack = rng.range(-12, 12);
      return plan;
    }
    if (kind == 1) return plan;
    plan.breaks =
        draw("break", {BREAK_NONE, BREAK_STRAY, BREAK_HEADER, BREAK_WHOLE, BREAK_STRAY_WHOLE, BREAK_STRAY_HEADER});
    plan.extra = draw("extra", {EXTRA_NONE, EXTRA_ACK, EXTRA_WHOLE, EXTRA_HEADER});
    plan.beat1 = draw("beat1", {BEAT1_IN_ORDER, BEAT1_AFTER_BREAK, BEAT1_LATE});
    if (plan.extra == EXTRA_ACK) {
      plan.ack_delay = draw("ack", {0, 1, -1, -1});
      if (plan.ack_delay < 0) plan.ack_delay = rng.range(2, 12);
      // The gate can release the ack in the cycle of beat 0 only when beat 0 has a planned cycle
      if (plan.ack_delay == 0) plan.jitter = false;
    }
    bool other_writeback = plan.breaks != BREAK_NONE && plan.breaks != BREAK_STRAY;
    plan.other = other_writeback || rng.percent(40);
    bool other_whole = plan.breaks == BREAK_WHOLE || plan.breaks == BREAK_STRAY_WHOLE;
    bool other_header = plan.breaks == BREAK_HEADER || plan.breaks == BREAK_STRAY_HEADER;
    plan.other_dirty = other_whole || (!other_header && !rng.percent(30));
    return plan;
  }

  // Owner takes the line, Modified with every word written, or Exclusive
  LineData own_line(int owner, u64 line, bool dirty) {
    issue(env, owner, OP_RDOWN, line);
    if (dirty)
      for (int word = 0; word < LINE_BYTES / 8; ++word) issue(env, owner, OP_STORE, line, 8 * word, rng.next());
    wait_agent(env, owner);
    return env.ref.golden(line);
  }

  void hold_answers(int agent, bool on) {
    env.fabric.hold(home_node(), agent, CH_DAT, on);
    env.fabric.hold(home_node(), agent, CH_RSP, on);
    if (on)
      watch.stand_in.insert(agent);
    else
      watch.stand_in.erase(agent);
  }

  void hold_others(int owner, int channel, bool on) {
    for (int node = 0; node < NODES; ++node)
      if (node != owner) env.fabric.hold(node, home_node(), channel, on);
  }

  u32 open_trackers() { return (env.read_reg(HOME, REG_STATUS) >> STATUS_OPEN_TRACKERS_LSB) & 0x7f; }

  void run_round(int index);
  void finish();
};

void Test::run_round(int index) {
  Plan plan = draw_plan();
  int base_jitter = env.cfg.fabric_jitter;
  env.cfg.fabric_jitter = plan.jitter ? jitter : 0;
  std::vector<std::string> problems;

  // Agents of the round
  std::vector<int> agents;
  for (int a = 0; a < AGENTS; ++a) agents.push_back(a);
  for (int i = AGENTS - 1; i > 0; --i) std::swap(agents[(size_t)i], agents[(size_t)rng.range(0, i)]);
  int owner = agents[0], requester = agents[1], other_requester = agents[2], reader = agents[3];

  // Lines: for an eviction, sixteen of one set and a seventeenth to read
  bool eviction = plan.snooper == EVICTION;
  std::vector<u64> set_lines;
  int set = -1;
  u64 line;
  if (eviction) {
    set = rng.range(0, env.sf_sets - 1);
    for (int i = 0; i <= SF_WAYS; ++i) set_lines.push_back(env.line_in_set(HOME, set, 20 * index + 20 + i));
    line = set_lines[0];
  } else {
    line = fresh_line(env, HOME);
  }
  u64 other_line = 0;
  if (plan.other)
    do other_line = fresh_line(env, HOME);
    while (eviction && (int)(other_line % (u64)env.sf_sets) == set);

  // The owner's lines, then the eviction set's sharers
  LineData old = env.mem[HOME]->line_or_initial(line);
  LineData other_old = plan.other ? env.mem[HOME]->line_or_initial(other_line) : LineData();
  LineData owner_data = own_line(owner, line, plan.dirty);
  LineData other_data = plan.other ? own_line(owner, other_line, plan.other_dirty) : LineData();
  if (eviction) {
    std::vector<int> sharers(agents.begin() + 4, agents.end());
    for (int i = 1; i < SF_WAYS; ++i)
      for (int k = 0; k < 2; ++k)
        issue(env, sharers[(size_t)((2 * (i - 1) + k) % (int)sharers.size())], OP_LOAD, set_lines[(size_t)i]);
  }
  settle(env);
  if (tb_failed()) return;
  if (plan.dirty)
    for (int beat = 0; beat < BEATS; ++beat) {
      bool differs = false;
      for (int i = beat * BEAT_BYTES_TB; i < (beat + 1) * BEAT_BYTES_TB; ++i) differs |= owner_data.b[i] != old.b[i];
      if (!differs) {
        tb_fail("round " + std::to_string(index) + ": the owner's stores left beat " + std::to_string(beat) +
                " of line " + hex(line) + " as memory holds it");
        return;
      }
    }

  // Requests, with the owner's snoops and the requesters' answers held
  watch.clear();
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 0, 64);
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 0, 64);
  env.ref.expect_error(HOME, ERR_TRK_TIMEOUT, 0, 8);
  env.fabric.hold(home_node(), owner, CH_SNP, true);
  hold_answers(other_requester, true);
  hold_answers(reader, true);
  if (!eviction) hold_answers(requester, true);

  std::vector<Owed> owed;
  auto snooped = [&](u64 wanted, bool by_eviction, int who, int request) -> bool {
    if (!wait_for(env, [&] { return watch.snoop_to(owner, wanted, by_eviction) != nullptr; }, 3000)) {
      tb_fail("round " + std::to_string(index) + ": case not built, no " +
              (by_eviction ? std::string("eviction ") : std::string()) + "snoop of line " + hex(wanted) +
              " to agent " + std::to_string(owner));
      return false;
    }
    const Watch::Seen* snoop = watch.snoop_to(owner, wanted, by_eviction);
    Fields got = fields(CH_SNP, snoop->flit);
    Owed entry;
    entry.xid = got.xid;
    entry.snoop = got.opcode;
    bool invalidate = got.opcode == SNP_INV || got.opcode == SNP_INV_FWD;
    entry.wb_opcode = invalidate ? DAT_INV_WB : DAT_DGD_WB;
    entry.ack_opcode = invalidate ? RSP_INV_ACK : RSP_DGD_ACK;
    entry.line = wanted;
    entry.requester = who;
    entry.request = request;
    entry.forward = got.opcode == SNP_INV_FWD || got.opcode == SNP_DGD_FWD;
    entry.fwd_txn = got.txn;
    if (by_eviction && snoop->flit.get(SNP_VEC_LSB, AGENTS) != (1ULL << owner)) {
      tb_fail("round " + std::to_string(index) + ": the eviction's Inv of line " + hex(wanted) + " names vector " +
              hex(snoop->flit.get(SNP_VEC_LSB, AGENTS)));
      return false;
    }
    owed.push_back(entry);
    return true;
  };
  if (plan.other) {
    issue(env, other_requester, OP_LOAD, other_line);
    if (!snooped(other_line, false, other_requester, RD_SHARED)) return;
    owed.back().owner_data = other_data;
    owed.back().old = other_old;
  }
  static const int ops[SNOOPERS] = {OP_LOAD, OP_RDOWN, OP_RDIO, OP_LOAD};
  issue(env, requester, ops[plan.snooper], eviction ? set_lines[SF_WAYS] : line);
  if (!snooped(line, eviction, eviction ? -1 : requester, plan.snooper)) return;
  Owed& first = owed.back();
  first.owner_data = owner_data;
  first.old = old;
  if (eviction && first.snoop != SNP_INV) {
    tb_fail("round " + std::to_string(index) + ": the eviction snooped with SNP opcode " + std::to_string(first.snoop));
    return;
  }
  Owed* second = plan.other ? &owed.front() : nullptr;
  int xid = first.xid;
  bool header = !plan.dirty || first.snoop == SNP_INV_FWD;
  int extra = plan.extra;
  if (header && extra == EXTRA_WHOLE) extra = EXTRA_HEADER;

  // The owner's flits in the order it sends them
  std::vector<Item> items;
  int cursor = 0;
  auto dat = [&](const Flit& flit, const std::string& name, int gap) {
    cursor = items.empty() ? 0 : cursor + gap;
    items.push_back({CH_DAT, owner, flit, cursor, !plan.jitter, name});
  };
  auto gap = [&] { return rng.range(1, 3); };
  auto own = [&](int beat, bool header_only) {
    return wb_flit(first.wb_opcode, owner, line, xid, beat, header_only, owner_data, plan.dirty);
  };
  std::string summary;
  if (plan.victim) {
    dat(wb_flit(DAT_VICTIM_WB, owner, line, 0, 0, !plan.dirty, owner_data, plan.dirty), "VictimWB beat 0", 0);
    if (plan.dirty) dat(wb_flit(DAT_VICTIM_WB, owner, line, 0, 1, false, owner_data, true), "VictimWB beat 1", gap());
    items.push_back({CH_RSP, owner, ack_flit(first.ack_opcode, owner, line, xid, true), plan.victim_ack, !plan.jitter,
                     std::string(opcode_name(CH_RSP, first.ack_opcode)) + " with victim-sent"});
    summary = std::string("VictimWB and victim-sent ack at ") + (plan.victim_ack >= 0 ? "+" : "") +
              std::to_string(plan.victim_ack);
    count("answer.victim_ack_alone");
  } else {
    std::string wb = opcode_name(CH_DAT, first.wb_opcode);
    dat(own(0, header), wb + (header ? " header" : " beat 0") + " (XID " + std::to_string(xid) + ")", 0);
    if (!header && plan.beat1 == BEAT1_IN_ORDER) dat(own(1, false), "own beat 1", 1);

    // The break
    bool stray = plan.breaks == BREAK_STRAY || plan.breaks == BREAK_STRAY_WHOLE || plan.breaks == BREAK_STRAY_HEADER;
    if (stray) {
      std::vector<int> xids;
      if (xid != IDLE_TRACKER && (!second || second->xid != IDLE_TRACKER)) xids.push_back(IDLE_TRACKER);
      if (second) xids.push_back(second->xid);
      if (eviction) xids.push_back(EVICT_XID_BASE + (xid - EVICT_XID_BASE + 1) % EVICT_ENTRIES);
      if (xids.empty()) xids.push_back((xid + 1) % TRACKERS);
      int stray_xid = xids[(size_t)rng.range(0, (int)xids.size() - 1)];
      int opcode = rng.percent(50) ? DAT_DGD_WB : DAT_INV_WB;
      u64 stray_line = second && rng.percent(50) ? other_line : line;
      LineData pattern;
      pattern.b.fill((u8)(0x5a ^ index));
      dat(wb_flit(opcode, owner, stray_line, stray_xid, 1, false, pattern, true),
          std::string(opcode_name(CH_DAT, opcode)) + " beat 1 (XID " + std::to_string(stray_xid) + ")", gap());
    }
    bool other_header = plan.breaks == BREAK_HEADER || plan.breaks == BREAK_STRAY_HEADER;
    bool other_whole = plan.breaks == BREAK_WHOLE || plan.breaks == BREAK_STRAY_WHOLE;
    std::string other_name = second ? std::string(opcode_name(CH_DAT, second->wb_opcode)) + " to XID " +
                                          std::to_string(second->xid)
                                    : "";
    if (other_header)
      dat(wb_flit(second->wb_opcode, owner, other_line, second->xid, 0, true, other_data, false),
          other_name + " header", gap());
    if (other_whole)
      for (int beat = 0; beat < BEATS; ++beat)
        dat(wb_flit(second->wb_opcode, owner, other_line, second->xid, beat, false, other_data, true),
            other_name + " beat " + std::to_string(beat), beat ? 1 : gap());
    if (!header && plan.beat1 == BEAT1_AFTER_BREAK) dat(own(1, false), "own beat 1", gap());

    // A second answer for the same XID
    if (extra == EXTRA_WHOLE) {
      dat(own(0, false), "second " + wb + " beat 0", gap());
      dat(own(1, false), "second " + wb + " beat 1", 1);
    }
    if (extra == EXTRA_HEADER)
      dat(wb_flit(first.wb_opcode, owner, line, xid, 0, true, owner_data, false), "second " + wb + " header", gap());
    if (extra == EXTRA_ACK)
      items.push_back({CH_RSP, owner, ack_flit(first.ack_opcode, owner, line, xid, false), plan.ack_delay, true,
                       opcode_name(CH_RSP, first.ack_opcode)});
    if (!header && plan.beat1 == BEAT1_LATE) dat(own(1, false), "own beat 1", std::max(gap(), LATE_BEAT1 - cursor));

    // The other tracker's writeback again, when the rule left it unanswered
    if (second) {
      std::vector<Owed> trial = owed;
      RuleModel model;
      for (const Item& item : items)
        if (item.channel == CH_DAT) model.dat(trial, owner, item.flit);
      if (trial.front().state == Owed::WAITING) {
        int later = gap() + 2;
        if (plan.other_dirty) {
          for (int beat = 0; beat < BEATS; ++beat)
            dat(wb_flit(second->wb_opcode, owner, other_line, second->xid, beat, false, other_data, true),
                "later " + other_name + " beat " + std::to_string(beat), beat ? 1 : later);
        } else {
          dat(wb_flit(second->wb_opcode, owner, other_line, second->xid, 0, true, other_data, false),
              "later " + other_name + " header", later);
        }
        count("other.resent");
      }
    }

    summary = std::string("break ") + break_names[plan.breaks] + ", then " + extra_names[extra] +
              (extra == EXTRA_ACK ? " at +" + std::to_string(plan.ack_delay) : "") +
              (header ? ", header-only" : std::string(", own beat 1 ") + beat1_names[plan.beat1]);
    count(std::string("break.") + break_names[plan.breaks]);
    count(std::string("after.") + extra_names[extra]);
    if (!header) count(std::string("beat1.") + beat1_names[plan.beat1]);
    if (header) count("answer.header_only");
    if (extra == EXTRA_ACK && plan.ack_delay <= 1) count(plan.ack_delay ? "ack.next_cycle" : "ack.same_cycle");
    if (plan.breaks == BREAK_NONE && extra == EXTRA_NONE && (header || plan.beat1 == BEAT1_IN_ORDER) && !second)
      count("answer.writeback_alone");
  }

  // CompAcks of the requesters that got FwdData
  for (const Owed& entry : owed)
    if (entry.forward && !plan.victim)
      items.push_back({CH_RSP, entry.requester, Watch::comp_ack(entry.requester, entry.line, entry.xid, entry.fwd_txn),
                       rng.range(4, 16), false, "CompAck"});

  // Release the flits: gated ones in their planned cycle, the others through the fabric's own latency
  u64 latency = (u64)env.cfg.fabric_latency;
  u64 lead = latency + (u64)env.cfg.fabric_jitter + 16;
  u64 start = tb_cycle + lead;
  u64 beat0_at = 0;
  for (Item& item : items) {
    u64 leave = item.gated ? tb_cycle : (u64)std::max((long)tb_cycle, (long)start + item.offset - (long)latency);
    env.fabric.inject(item.src, home_node(), item.channel, item.flit, leave);
  }

  // With jitter, the ack goes a planned number of cycles after beat 0 as it arrived
  bool ack_follows = plan.jitter && !plan.victim;
  auto due = [&](const Item& item) {
    if (item.channel == CH_RSP && ack_follows) return beat0_at && tb_cycle >= beat0_at + (u64)plan.ack_delay;
    return (long)tb_cycle >= (long)start + item.offset;
  };
  u64 limit = start + (u64)cursor + 500;
  size_t from = watch.seen.size();
  while (!tb_failed() && tb_cycle < limit) {
    bool dat_due = false, rsp_due = false, dat_gated = false, rsp_gated = false;
    for (const Item& item : items) {
      if (item.src != owner || item.arrived || !item.gated) continue;
      bool now = due(item);
      if (item.channel == CH_DAT) {
        dat_gated = true;
        dat_due |= now;
      } else {
        rsp_gated = true;
        rsp_due |= now;
      }
    }
    env.fabric.hold(owner, home_node(), CH_DAT, dat_gated && !dat_due);
    env.fabric.hold(owner, home_node(), CH_RSP, rsp_gated && !rsp_due);
    hold_others(owner, CH_DAT, dat_due);
    hold_others(owner, CH_RSP, rsp_due);
    env.step();
    for (size_t i = from; i < watch.seen.size(); ++i) {
      const Watch::Seen& each = watch.seen[i];
      if (each.out || (each.channel != CH_DAT && each.channel != CH_RSP)) continue;
      for (Item& item : items) {
        if (item.arrived || item.channel != each.channel || item.src != fields(each.channel, each.flit).src ||
            item.flit.w != each.flit.w)
          continue;
        item.arrived = each.cycle;
        if (&item == &items.front()) beat0_at = each.cycle;
        break;
      }
    }
    from = watch.seen.size();
    bool all = true;
    for (const Item& item : items) all = all && item.arrived;
    if (all) break;
  }
  env.fabric.hold(owner, home_node(), CH_DAT, false);
  env.fabric.hold(owner, home_node(), CH_RSP, false);
  hold_others(owner, CH_DAT, false);
  hold_others(owner, CH_RSP, false);
  if (tb_failed()) return;
  for (const Item& item : items)
    if (!item.arrived) {
      tb_fail("round " + std::to_string(index) + ": case not built, the " + item.name + " never reached the home");
      return;
    }

  // The expected outcome from the flits in their order of arrival. In one cycle DAT goes first, because an
  // ack in the cycle of beat 0 is later than the beat ("Scilla-HN architecture", "Answer matching").
  std::vector<const Item*> order;
  for (const Item& item : items)
    if (item.src == owner) order.push_back(&item);
  std::stable_sort(order.begin(), order.end(), [](const Item* a, const Item* b) {
    return a->arrived != b->arrived ? a->arrived < b->arrived : a->channel == CH_DAT && b->channel == CH_RSP;
  });
  std::string arrivals;
  for (const Item* item : order) {
    long at = (long)item->arrived - (long)items.front().arrived;
    arrivals += (arrivals.empty() ? "" : ", ") + item->name + " " + (at >= 0 ? "+" : "") + std::to_string(at);
    if (!plan.victim && item->channel == CH_RSP && at < 0) {
      tb_fail("round " + std::to_string(index) + ": case not built, the ack reached the home " +
              std::to_string(-at) + " cycles before beat 0");
      return;
    }
  }
  RuleModel model;
  for (const Item* item : order) {
    if (item->channel == CH_DAT)
      model.dat(owed, owner, item->flit);
    else
      model.rsp(owed, owner, item->flit);
  }
  std::vector<LogEntry> expected = model.log;
  int stuck_trackers = 0;
  bool eviction_stuck = false;
  for (Owed& entry : owed) {
    if (entry.state == Owed::ACKED && entry.victim_sent) {
      if (!model.victim_whole) {
        tb_fail("round " + std::to_string(index) + ": VictimWB not taken whole, which the round can not judge");
        return;
      }
      entry.data = model.victim_header ? entry.old : model.victim;
      entry.header = model.victim_header;
    } else if (entry.state == Owed::ACKED) {
      tb_fail("round " + std::to_string(index) + ": an ack without victim-sent became the answer, a case the round "
                                                 "can not judge");
      return;
    }
    bool stuck = entry.state == Owed::OPEN || entry.state == Owed::WAITING;
    if (stuck && entry.requester >= 0) {
      stuck_trackers++;
      expected.push_back({ERR_TRK_TIMEOUT, entry.requester, entry.xid, entry.line << LINE_OFS_W});
    }
    if (stuck && entry.requester < 0) eviction_stuck = true;
  }
  count(std::string("snooper.") + snooper_names[plan.snooper]);
  count(plan.jitter ? "latency.jitter" : "latency.nominal");
  count(stuck_trackers || eviction_stuck ? "outcome.stuck" : "outcome.complete");

  // The outcome at the ports
  u64 last = 0;
  for (const Item& item : items) last = std::max(last, item.arrived);
  size_t probe_from = watch.seen.size();
  if (eviction) issue(env, reader, OP_LOAD, line);
  auto timeouts = [&] {
    int found = 0;
    for (const LogEntry& entry : watch.log) found += entry.code == ERR_TRK_TIMEOUT;
    return found;
  };
  if (stuck_trackers) {
    u64 deadline = last + (u64)progress_timeout + 2000;
    if (deadline > tb_cycle) wait_for(env, [&] { return timeouts() >= stuck_trackers; }, deadline - tb_cycle);
    env.run(300);
  } else if (eviction_stuck) {
    env.run(1200);
  } else {
    // Held answers keep the fabric busy, so the round ends once the trackers have closed and memory is quiet
    auto probed = [&] { return !eviction || !watch.answers_to(reader, line, probe_from).empty(); };
    for (u64 waited = 0; waited < 3000 && !tb_failed(); waited += 50) {
      env.run(50);
      if (probed() && open_trackers() == 0) break;
    }
    int quiet = 0;
    wait_for(env, [&] {
      bool idle = env.mem[HOME]->idle() && !env.mem[HOME]->address_waiting();
      quiet = idle ? quiet + 1 : 0;
      return quiet >= 100;
    }, 3000);
  }
  u32 trackers = open_trackers();
  int counted[ERR_COUNTERS] = {};
  int counted_total = 0;
  auto read_counts = [&] {
    counted_total = 0;
    for (int code = 1; code < ERR_COUNTERS; ++code) {
      counted[code] = (int)err_count(env, HOME, code);
      counted_total += counted[code];
    }
  };
  read_counts();
  wait_for(env, [&] { return (int)watch.log.size() >= counted_total && env.apb[HOME].idle(); }, 3000);
  env.run(50);
  read_counts();
  if (tb_failed()) return;

  // Log entries and counters
  std::vector<LogEntry> seen_log = watch.log;
  std::sort(seen_log.begin(), seen_log.end());
  std::sort(expected.begin(), expected.end());
  std::vector<LogEntry> missing, extra_entries;
  std::set_difference(expected.begin(), expected.end(), seen_log.begin(), seen_log.end(), std::back_inserter(missing));
  std::set_difference(seen_log.begin(), seen_log.end(), expected.begin(), expected.end(),
                      std::back_inserter(extra_entries));
  for (const LogEntry& entry : missing) problems.push_back("no " + entry_text(entry) + " logged");
  for (const LogEntry& entry : extra_entries) problems.push_back(entry_text(entry) + " logged, not expected");
  for (int code = 1; code < ERR_COUNTERS; ++code) {
    int wanted = 0;
    for (const LogEntry& entry : expected) wanted += entry.code == code;
    if (counted[code] != wanted)
      problems.push_back("ERR_COUNT[" + std::to_string(code) + "] is " + std::to_string(counted[code]) +
                         ", expected " + std::to_string(wanted));
  }
  if ((int)trackers != stuck_trackers)
    problems.push_back("STATUS.OPEN_TRACKERS is " + std::to_string(trackers) + " at the end of the round, expected " +
                       std::to_string(stuck_trackers));

  // Answers and memory of each entry
  for (const Owed& entry : owed) {
    std::string who = entry.requester >= 0 ? "tracker " + std::to_string(entry.xid) + " (" +
                                                 snooper_names[entry.request] + " of agent " +
                                                 std::to_string(entry.requester) + ")"
                                           : "eviction entry " + std::to_string(entry.xid);
    bool stuck = entry.state == Owed::OPEN || entry.state == Owed::WAITING;
    auto writes = watch.writes.find(entry.line);
    size_t write_count = writes == watch.writes.end() ? 0 : writes->second.size();
    if (stuck) {
      if (write_count)
        problems.push_back(who + " waits for agent " + std::to_string(owner) + "'s writeback, yet line " +
                           hex(entry.line) + " was written " + std::to_string(write_count) + " times, first with " +
                           hex_line(writes->second.front()));
      if (entry.requester >= 0) {
        auto answers = watch.answers_to(entry.requester, entry.line);
        for (const Watch::Seen* answer : answers)
          problems.push_back(who + " waits for agent " + std::to_string(owner) + "'s writeback, yet the home sent " +
                             opcode_name(answer->channel, fields(answer->channel, answer->flit).opcode) +
                             " to agent " + std::to_string(entry.requester) + " at cycle " +
                             std::to_string(answer->cycle) +
                             (answer->channel == CH_DAT ? " with " + hex_line(watch.message_data(answer)) : ""));
      }
      continue;
    }
    bool dirty_data = !entry.header && entry.data != entry.old;
    if (!entry.header && entry.data != entry.owner_data)
      problems.push_back(who + ": the rule took data " + hex_line(entry.data) + " that is not agent " +
                         std::to_string(owner) + "'s " + hex_line(entry.owner_data));
    if (entry.requester >= 0) {
      int grant = 0;
      if (entry.request == RD_IO)
        grant = DAT_IO_RD_DATA;
      else if (!entry.forward || entry.state == Owed::ACKED)
        grant = entry.request == RD_OWN ? DAT_OWN_ACK : DAT_DATA_ACK;
      auto answers = watch.answers_to(entry.requester, entry.line);
      if (!grant) {
        for (const Watch::Seen* answer : answers)
          problems.push_back(who + ": the home sent " +
                             opcode_name(answer->channel, fields(answer->channel, answer->flit).opcode) +
                             " to agent " + std::to_string(entry.requester) + " after the forward had closed its "
                             "request");
      } else if (answers.size() != 1 || answers[0]->channel != CH_DAT ||
                 fields(CH_DAT, answers[0]->flit).opcode != grant) {
        std::string list;
        for (const Watch::Seen* answer : answers)
          list += std::string(list.empty() ? "" : ", ") +
                  opcode_name(answer->channel, fields(answer->channel, answer->flit).opcode);
        problems.push_back(who + ": the home sent agent " + std::to_string(entry.requester) + " " +
                           (list.empty() ? "nothing" : list) + ", expected one " + opcode_name(CH_DAT, grant));
      } else {
        LineData sent = watch.message_data(answers[0]);
        if (sent != entry.data)
          problems.push_back(who + ": " + opcode_name(CH_DAT, grant) + " carried " + hex_line(sent) + ", expected " +
                             hex_line(entry.data));
      }
    }
    bool write_needed = dirty_data && entry.request != RD_OWN;
    if (write_needed && !write_count)
      problems.push_back(who + ": line " + hex(entry.line) + " was never written with agent " +
                         std::to_string(owner) + "'s data");
    for (size_t i = 0; i < write_count; ++i)
      if (!dirty_data || writes->second[i] != entry.data)
        problems.push_back(who + ": memory write " + std::to_string(i + 1) + " of line " + hex(entry.line) + " left " +
                           hex_line(writes->second[i]) +
                           (dirty_data ? ", expected " + hex_line(entry.data) : ", expected no write"));
  }

  // An eviction that still waits keeps its line Busy, so the reader's RdShared stays unanswered
  if (eviction) {
    std::vector<const Watch::Seen*> answers = watch.answers_to(reader, line, probe_from);
    if (eviction_stuck) {
      for (const Watch::Seen* answer : answers)
        problems.push_back("eviction entry " + std::to_string(xid) + " waits, yet agent " + std::to_string(reader) +
                           "'s RdShared of line " + hex(line) + " got " +
                           opcode_name(answer->channel, fields(answer->channel, answer->flit).opcode));
    } else if (answers.size() != 1 || fields(answers[0]->channel, answers[0]->flit).opcode != DAT_DATA_ACK ||
               watch.message_data(answers[0]) != owed.back().data) {
      problems.push_back("agent " + std::to_string(reader) + "'s RdShared of line " + hex(line) +
                         " after the eviction got " + std::to_string(answers.size()) +
                         " answers, expected one DataAck with " + hex_line(owed.back().data));
    }
  }

  std::string outcome;
  for (const Owed& entry : owed) {
    bool stuck = entry.state == Owed::OPEN || entry.state == Owed::WAITING;
    outcome += std::string(outcome.empty() ? "" : ", ") + "XID " + std::to_string(entry.xid) +
               (stuck ? " waits" : entry.state == Owed::ACKED ? " took the ack" : " took the writeback");
  }
  printf("round %d: %s%s by agent %d, %s%s, %s; %s; log %zu entries; %s\n", index, snooper_names[plan.snooper],
         eviction ? "" : (" of agent " + std::to_string(requester)).c_str(), owner, plan.dirty ? "dirty" : "clean",
         plan.jitter ? ", jitter" : "", summary.c_str(), arrivals.c_str(), expected.size(),
         problems.empty() ? (outcome + ": as expected").c_str() : (outcome + ": FAILED").c_str());
  for (const std::string& problem : problems) printf("  %s\n", problem.c_str());
  if (!problems.empty()) {
    failed_rounds++;
    if (first_failure.empty())
      first_failure = "round " + std::to_string(index) + " (" + snooper_names[plan.snooper] + ", " + summary +
                      "): " + problems.front();
    if (!keep_going) tb_fail(first_failure);
  }
  if (tb_failed()) return;

  // Back to an empty home for the next round
  hold_answers(requester, false);
  hold_answers(other_requester, false);
  hold_answers(reader, false);
  env.reset_slice(HOME, 20, false);
  env.fabric.hold(home_node(), owner, CH_SNP, false);
  env.wait_until([&] { return (env.read_reg(HOME, REG_STATUS) >> STATUS_INIT_DONE_BIT) & 1; }, 2000,
                 "STATUS.INIT_DONE after the round's reset");
  env.cfg.fabric_jitter = base_jitter;
  env.run(20);
}

void Test::finish() {
  static const std::vector<std::string> needed = {
      "snooper.rdshared", "snooper.rdown", "snooper.rdio", "snooper.eviction", "latency.nominal",
      "latency.jitter", "break.none", "break.stray_beat1", "break.header_other", "break.whole_other",
      "break.stray_then_whole", "break.stray_then_header", "after.none", "after.ack", "after.second_whole",
      "after.second_header", "beat1.in_order", "beat1.after_break", "beat1.late", "ack.same_cycle",
      "ack.next_cycle", "answer.header_only", "answer.writeback_alone", "answer.victim_ack_alone",
      "outcome.stuck", "outcome.complete", "other.resent"};
  std::string counts;
  for (auto& kind : kinds) counts += " " + kind.first + "=" + std::to_string(kind.second);
  printf("%d rounds, %d failed; kinds:%s\n", rounds, failed_rounds, counts.c_str());
  if (failed_rounds && !tb_failed())
    tb_fail(std::to_string(failed_rounds) + " of " + std::to_string(rounds) + " rounds failed, the first " +
            first_failure);
  std::string never;
  for (const std::string& kind : needed)
    if (!kinds.count(kind)) never += " " + kind;
  if (!never.empty() && !tb_failed()) tb_fail("round kinds that never ran:" + never);
}

// The owner's snoop is held in the fabric and the test sends the owner's answer itself, so the owner model keeps
// its copy. The requesters' answers are held too and their CompAcks sent for them, so that no agent installs a
// line beside that copy, and the home is reset after every round, which also ends the entries left waiting.
void test_ended_wb_random(Env& env) {
  if (env.mirror_active[HOME]) {
    tb_fail("the test sends the owner's answers itself and has no mirror copies for them; run it with +mirror_on=0");
    return;
  }
  Test test(env);
  test.rounds = env.cfg.get_int("rounds", 48);
  test.jitter = env.cfg.get_int("round_jitter", 8);
  test.keep_going = env.cfg.get_int("keep_going", 0) != 0;

  // A short progress bound keeps the rounds with a waiting tracker short
  test.progress_timeout = env.cfg.get_int("progress_timeout", 1500);
  env.cfg.progress_timeout = test.progress_timeout;
  env.write_reg(HOME, REG_PROGRESS_TIMEOUT, (u32)test.progress_timeout);

  for (int index = 0; index < test.rounds && !tb_failed(); ++index) test.run_round(index);
  if (!tb_failed()) test.finish();
}

}  // namespace

void add_ended_wb_random_tests(std::map<std::string, std::function<void(Env&)>>& table) {
  table["ended_wb_random"] = test_ended_wb_random;
}
