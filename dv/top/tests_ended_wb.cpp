// An owner's writeback ended early by a beat 1 of another message, and the acks that follow it
#include <algorithm>

#include "tests.h"

namespace {

const int HOME = 0;
const int OWNER = 5;
const int REQUESTER = 14;
const int SECOND_REQUESTER = 15;
const int LATER_READER = 16;

// Flits of our own reach the home through this node's queues, which no agent or slice uses. The home sees
// only DAT_SRC and RSP_SRC, so a flit sent this way can go between beats that the owner's own queue holds.
const int SPARE = NODES - 1;

// Short enough that the test waits for the tracker's timeout, and well above any transaction that completes
const u32 PROGRESS = 1000;

int home_node() { return node_of(HOME); }

int dat_src(const Flit& flit) { return (int)flit.get(DAT_SRC_LSB, NODE_W); }
int dat_tgt(const Flit& flit) { return (int)flit.get(DAT_TGT_LSB, NODE_W); }
int dat_beat(const Flit& flit) { return (int)flit.get(DAT_BEAT_LSB, 1); }

bool same(const Flit& one, const Flit& other) { return one.w == other.w; }

std::string code_name(int code) {
  if (code == ERR_RSP_UNEXPECTED) return "RSP_UNEXPECTED";
  if (code == ERR_DAT_UNEXPECTED) return "DAT_UNEXPECTED";
  if (code == ERR_TRK_TIMEOUT) return "TRK_TIMEOUT";
  return "code " + std::to_string(code);
}

std::string entry_text(int code, int node, int id, u64 line) {
  return code_name(code) + " (NODE " + std::to_string(node) + ", ID " + std::to_string(id) + ", line " + hex(line) +
         ")";
}

// Flits at the home's ports, its log entries and its memory requests
struct Watch {
  struct Seen {
    u64 cycle;
    bool out;
    int channel;
    Flit flit;
  };
  struct Entry {
    u64 cycle;
    int code, node, id;
    u64 addr;
  };
  Env& env;
  std::vector<Seen> seen;
  std::vector<Entry> log;
  std::vector<std::pair<u64, u64>> writes;
  std::vector<std::pair<u64, u64>> reads;

  explicit Watch(Env& environment) : env(environment) {
    env.on_slice_in = [this](int s, int channel, const Flit& flit) {
      if (s == HOME) seen.push_back({tb_cycle, false, channel, flit});
    };
    env.on_slice_out = [this](int s, int channel, const Flit& flit) {
      if (s == HOME) seen.push_back({tb_cycle, true, channel, flit});
    };
    env.on_log_entry = [this](int s, int code, int node, int id, u64 addr) {
      if (s == HOME) log.push_back({tb_cycle, code, node, id, addr});
    };
    env.mem[HOME]->on_aw = [this](u64 line, u64 cycle) { writes.push_back({line, cycle}); };
    env.mem[HOME]->on_ar = [this](u64 line, u64 cycle) { reads.push_back({line, cycle}); };
  }
  ~Watch() {
    env.on_slice_in = nullptr;
    env.on_slice_out = nullptr;
    env.on_log_entry = nullptr;
    env.mem[HOME]->on_aw = nullptr;
    env.mem[HOME]->on_ar = nullptr;
  }

  u64 first_in(int channel, const std::function<bool(const Flit&)>& fits, u64 after = 0) const {
    for (const Seen& each : seen)
      if (!each.out && each.channel == channel && each.cycle >= after && fits(each.flit)) return each.cycle;
    return 0;
  }
  bool logged(int code) const {
    for (const Entry& entry : log)
      if (entry.code == code) return true;
    return false;
  }
};

// One flit of the stimulus: the queue it leaves from and its cycle at the home, counted from cycle n
struct Step {
  std::string name;
  int queue;
  int channel;
  Flit flit;
  int offset;
  u64 arrived = 0;
};

void hold_sources(Env& env, bool on) {
  for (int node = 0; node < NODES; ++node) {
    env.fabric.hold(node, home_node(), CH_RSP, on);
    env.fabric.hold(node, home_node(), CH_DAT, on);
  }
}

// Steps of the spare queues are injected here. Every queue to the home is held, and each step's queue is opened
// only in its planned cycle, so nothing else reaches the home's RSP and DAT inputs while the plan runs. The
// owner's DAT queue stays held afterwards, because its own flits were sent as copies through the spare queue.
bool run_plan(Env& env, Watch& watch, std::vector<Step>& plan, u64& start) {
  hold_sources(env, true);
  for (Step& step : plan)
    if (step.queue == SPARE) env.fabric.inject(SPARE, home_node(), step.channel, step.flit, tb_cycle);
  // A spare copy has the same bits as the owner's held flit, so it is timed rather than looked up
  u64 injected = tb_cycle;
  auto ready = [&](const Step& step) {
    if (step.queue == SPARE) return tb_cycle > injected + (u64)env.cfg.fabric_latency;
    for (const Fabric::Message* message : env.fabric.waiting_for(home_node(), step.channel))
      if (same(message->flit, step.flit) && message->ready <= tb_cycle) return true;
    return false;
  };
  auto all_ready = [&] {
    for (const Step& step : plan)
      if (!ready(step)) return false;
    return true;
  };
  bool built = wait_for(env, all_ready, 500);

  start = tb_cycle + 2;
  int last_offset = 0;
  for (const Step& step : plan) last_offset = std::max(last_offset, step.offset);
  size_t from = watch.seen.size();
  while (built && !tb_failed() && tb_cycle <= start + (u64)last_offset + 20) {
    std::set<std::pair<int, int>> decided, open;
    for (const Step& step : plan) {
      std::pair<int, int> key(step.queue, step.channel);
      if (step.arrived || decided.count(key)) continue;
      decided.insert(key);
      if (start + (u64)step.offset <= tb_cycle) open.insert(key);
    }
    for (const Step& step : plan)
      env.fabric.hold(step.queue, home_node(), step.channel, !open.count({step.queue, step.channel}));
    env.step();
    for (size_t i = from; i < watch.seen.size(); ++i) {
      const Watch::Seen& each = watch.seen[i];
      if (each.out) continue;
      for (Step& step : plan)
        if (!step.arrived && step.channel == each.channel && same(step.flit, each.flit)) {
          step.arrived = each.cycle;
          break;
        }
    }
    from = watch.seen.size();
    bool done = true;
    for (const Step& step : plan) done = done && step.arrived;
    if (done) break;
  }
  hold_sources(env, false);
  env.fabric.hold(OWNER, home_node(), CH_DAT, true);

  if (!built) {
    for (const Step& step : plan)
      if (!ready(step)) tb_fail("case not built: " + step.name + " never became ready in the fabric");
    return false;
  }
  for (const Step& step : plan) {
    if (step.arrived == start + (u64)step.offset) continue;
    std::string seen =
        step.arrived ? "reached the home at cycle " + std::to_string(step.arrived) : "never reached the home";
    tb_fail("case not built: " + step.name + " " + seen + ", planned n+" + std::to_string(step.offset) + " with n " +
            std::to_string(start));
    return false;
  }
  std::string text;
  for (const Step& step : plan) text += (text.empty() ? "" : ", ") + step.name + " at n+" + std::to_string(step.offset);
  printf("cycle n is %llu: %s\n", (unsigned long long)start, text.c_str());
  return true;
}

Step spare_step(const std::string& name, int channel, const Flit& flit, int offset) {
  return {name, SPARE, channel, flit, offset};
}

// The owner takes the line and writes every word, so both beats differ from memory
LineData make_modified(Env& env, u64 line, u8 salt) {
  LineData data;
  LineData old = env.mem[HOME]->line_or_initial(line);
  for (int i = 0; i < LINE_BYTES; ++i) data.b[(size_t)i] = (u8)((old.b[(size_t)i] ^ salt) & 0x7f);
  for (int word = 0; word < LINE_BYTES / 8; ++word) {
    u64 value = 0;
    for (int i = 0; i < 8; ++i) value |= (u64)data.b[(size_t)(8 * word + i)] << (8 * i);
    issue(env, OWNER, OP_STORE, line, 8 * word, value);
  }
  wait_agent(env, OWNER);
  settle(env);
  expect_state(env, OWNER, line, ST_M);
  return data;
}

// Both beats of the owner's writeback of a line, waiting in its held DAT queue to the home
bool own_beats(Env& env, int opcode, u64 line, Flit beats[BEATS]) {
  bool found[BEATS] = {false, false};
  auto look = [&] {
    for (const Fabric::Message* message : env.fabric.waiting_for(home_node(), CH_DAT)) {
      const Flit& flit = message->flit;
      if (dat_src(flit) != OWNER || opcode_of(CH_DAT, flit) != opcode || line_of(CH_DAT, flit) != line) continue;
      beats[dat_beat(flit)] = flit;
      found[dat_beat(flit)] = true;
    }
    return found[0] && found[1];
  };
  if (wait_for(env, look, 3000)) {
    if (!beats[0].bit(DAT_HDR_ONLY_LSB)) return true;
    tb_fail("case not built: agent " + std::to_string(OWNER) + "'s writeback of line " + hex(line) + " is header-only");
    return false;
  }
  tb_fail("case not built: agent " + std::to_string(OWNER) + " sent no two-beat writeback (opcode " +
          std::to_string(opcode) + ") of line " + hex(line));
  return false;
}

Flit ack_flit(int opcode, u64 line, int xid) {
  Flit flit;
  flit.set(RSP_OPC_LSB, RSP_OPC_W, (u64)opcode);
  flit.set(RSP_SRC_LSB, NODE_W, (u64)OWNER);
  flit.set(RSP_TGT_LSB, NODE_W, (u64)home_node());
  flit.set(RSP_XID_LSB, XID_W, (u64)xid);
  flit.set(RSP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  return flit;
}

// A beat 1 of the owner under another XID, with bytes that no agent stored, so that a grant or memory write
// holding them shows that it was taken
Flit foreign_beat1(const Flit& model, u64 line, int xid) {
  Flit flit = model;
  flit.set(DAT_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  flit.set(DAT_XID_LSB, XID_W, (u64)xid);
  LineData pattern;
  pattern.b.fill(0x6b);
  put_beat(flit, pattern, 1);
  return flit;
}

// The snoop that the home sent the owner for a line: opcode and XID, or zero opcode when none left
std::pair<int, int> snoop_of(const Watch& watch, u64 line) {
  for (const Watch::Seen& each : watch.seen)
    if (each.out && each.channel == CH_SNP && opcode_of(CH_SNP, each.flit) < REC_INV &&
        line_of(CH_SNP, each.flit) == line && ((each.flit.get(SNP_VEC_LSB, AGENTS) >> OWNER) & 1))
      return {opcode_of(CH_SNP, each.flit), (int)each.flit.get(SNP_XID_LSB, XID_W)};
  return {0, -1};
}

const char* snoop_name(int opcode) {
  switch (opcode) {
    case SNP_INV: return "Inv";
    case SNP_DGD: return "Dgd";
    case SNP_INV_FWD: return "InvFwd";
    case SNP_DGD_FWD: return "DgdFwd";
    default: return "no snoop";
  }
}

struct Expected {
  int code, node, id;
  u64 line;
};

// A tracker that must stay open: its requester, line and tracker
struct Stuck {
  int requester;
  u64 line;
  int tracker;
  u64 arrived;  // cycle its request reached the home
};

struct Bench {
  Env& env;
  Watch watch;
  std::vector<std::string> problems;
  u32 counted[3] = {};
  u64 begin = 0;

  explicit Bench(Env& environment) : env(environment), watch(environment) {
    env.cfg.fabric_jitter = 0;
    env.write_reg(HOME, REG_PROGRESS_TIMEOUT, PROGRESS);
    for (int i = 0; i < 3; ++i) counted[i] = err_count(env, HOME, codes()[i]);
    begin = tb_cycle;
  }
  static const int* codes() {
    static const int list[3] = {ERR_RSP_UNEXPECTED, ERR_DAT_UNEXPECTED, ERR_TRK_TIMEOUT};
    return list;
  }
  void problem(const std::string& what) { problems.push_back(what); }

  u64 request_in(int requester, u64 line) const {
    return watch.first_in(CH_REQ, [&](const Flit& flit) {
      return (int)flit.get(REQ_SRC_LSB, NODE_W) == requester && line_of(CH_REQ, flit) == line;
    }, begin);
  }

  // Until the tracker logs its timeout, then the log is read out to the end
  void wait_timeout(const Stuck& stuck, u64 plan_end) {
    u64 deadline = plan_end + PROGRESS + 600;
    wait_for(env, [&] { return watch.logged(ERR_TRK_TIMEOUT); }, deadline > tb_cycle ? deadline - tb_cycle : 1);
    env.run(200);
    env.wait_until([&] { return env.apb[HOME].idle(); }, 3000, "the home's error log to be read");
    for (const Watch::Entry& entry : watch.log) {
      if (entry.code != ERR_TRK_TIMEOUT) continue;
      if (entry.cycle < stuck.arrived + PROGRESS)
        problem("TRK_TIMEOUT read at cycle " + std::to_string(entry.cycle) + ", before PROGRESS_TIMEOUT (" +
                std::to_string(PROGRESS) + ") had passed from the request at " + std::to_string(stuck.arrived));
    }
  }

  // The home's log since the test began holds exactly these entries, and ERR_COUNT agrees
  void expect_log(const std::vector<Expected>& wanted) {
    std::vector<bool> used(watch.log.size(), false);
    for (const Expected& expected : wanted) {
      bool found = false;
      for (size_t i = 0; i < watch.log.size() && !found; ++i) {
        const Watch::Entry& entry = watch.log[i];
        if (used[i] || entry.code != expected.code || entry.node != expected.node || entry.id != expected.id ||
            entry.addr != expected.line << LINE_OFS_W)
          continue;
        used[i] = found = true;
      }
      if (!found) problem("no " + entry_text(expected.code, expected.node, expected.id, expected.line) + " logged");
    }
    for (size_t i = 0; i < watch.log.size(); ++i)
      if (!used[i])
        problem(entry_text(watch.log[i].code, watch.log[i].node, watch.log[i].id, watch.log[i].addr >> LINE_OFS_W) +
                " logged at cycle " + std::to_string(watch.log[i].cycle) + ", which the rule does not give");
    for (int i = 0; i < 3; ++i) {
      u32 wanted_count = counted[i];
      for (const Expected& expected : wanted) wanted_count += expected.code == codes()[i];
      u32 seen = err_count(env, HOME, codes()[i]);
      if (seen != wanted_count)
        problem("ERR_COUNT of " + code_name(codes()[i]) + " is " + std::to_string(seen) + ", expected " +
                std::to_string(wanted_count));
    }
  }

  // No data answer of the home reached the port for the requester's line, and memory never saw a write of it
  void expect_no_grant(const Stuck& stuck, u64 from) {
    for (const Watch::Seen& each : watch.seen) {
      if (!each.out || each.channel != CH_DAT || each.cycle < from || dat_beat(each.flit)) continue;
      int opcode = opcode_of(CH_DAT, each.flit);
      if (dat_tgt(each.flit) != stuck.requester || line_of(CH_DAT, each.flit) != stuck.line) continue;
      if (opcode != DAT_DATA_ACK && opcode != DAT_OWN_ACK && opcode != DAT_IO_RD_DATA) continue;
      LineData data;
      get_beat(each.flit, data, 0);
      problem("the home sent agent " + std::to_string(stuck.requester) + " opcode " + std::to_string(opcode) +
              " for line " + hex(stuck.line) + " at cycle " + std::to_string(each.cycle) + " (beat 0 " +
              hex_line(data).substr(65) + ")");
    }
    for (const auto& write : watch.writes)
      if (write.first == stuck.line && write.second >= from)
        problem("memory write of line " + hex(stuck.line) + " at cycle " + std::to_string(write.second));
    int reads = 0;
    for (const auto& read : watch.reads) reads += read.first == stuck.line && read.second >= from;
    printf("memory reads of line %s from cycle %llu: %d\n", hex(stuck.line).c_str(), (unsigned long long)from, reads);
    u32 open = (env.read_reg(HOME, REG_STATUS) >> STATUS_OPEN_TRACKERS_LSB) & 0x7f;
    if (open != 1)
      problem("STATUS.OPEN_TRACKERS is " + std::to_string(open) + " at cycle " + std::to_string(tb_cycle) +
              ", expected 1 (tracker " + std::to_string(stuck.tracker) + " waiting for its writeback)");
  }

  // Prints every problem and fails the test with the first
  bool report() {
    for (const std::string& what : problems) printf("  %s\n", what.c_str());
    if (problems.size() > 1)
      tb_fail(problems.front() + " (and " + std::to_string(problems.size() - 1) + " more)");
    else if (!problems.empty())
      tb_fail(problems.front());
    return problems.empty();
  }

  // The stuck tracker never closes, so the home is reset to let the drain end. Mirroring goes off first in
  // both slices, as a reset requires. The home's mirroring is aborted rather than drained, because its Stop
  // waits for the stuck tracker's writeback, which never completes.
  void close() {
    for (int s = 0; s < SLICES_IN_TB; ++s) {
      if (!env.mirror_active[s]) continue;
      steady_checks(env, false);
      if (s == HOME) env.ref.expect_error(s, ERR_MIRROR_ABORT, 1, 1);
      env.write_reg(s, REG_CTRL, s == HOME ? 1u << CTRL_MIRROR_ABORT_BIT : 0u);
      env.wait_until([&] {
        u32 status = env.read_reg(s, REG_STATUS);
        return !bit_of(status, STATUS_MIRROR_ACTIVE_BIT) && !bit_of(status, STATUS_MIRROR_DRAINING_BIT);
      }, 5000, "mirroring of " + slice_name(s) + " to turn off");
      env.mirror_active[s] = false;
    }
    env.run(200);
    env.wait_until([&] { return env.apb[HOME].idle(); }, 3000, "the home's error log to be read");
    if (tb_failed()) return;
    env.reset_slice(HOME, 20, false);
    hold_sources(env, false);
    env.fabric.hold(home_node(), REQUESTER, CH_DAT, false);
  }
};

// Agent 5 holds a line Modified and agent 14 reads or takes it. Agent 5's writeback beat 0 reaches the home in
// cycle n, a beat 1 under the next XID in n+1, its ack in n+4 and its own beat 1 in n+41. With direct transfer
// agent 14's CompAck is placed in n+12 when asked for. The writeback must stay the answer: the ack and both
// beats 1 are logged and dropped, no grant or memory write of the line follows, and the tracker times out.
void ended_case(Env& env, int op, bool compack_planned) {
  Bench bench(env);
  u64 line = fresh_line(env, HOME);
  make_modified(env, line, 0x3c);
  if (tb_failed()) return;
  bool invalidate = op == OP_RDOWN;
  int writeback = invalidate ? DAT_INV_WB : DAT_DGD_WB;
  int ack = invalidate ? RSP_INV_ACK : RSP_DGD_ACK;
  int wanted_snoop = invalidate ? (env.cfg.dct_en ? SNP_INV_FWD : SNP_INV) : (env.cfg.dct_en ? SNP_DGD_FWD : SNP_DGD);
  int grants_before = agent(env, REQUESTER).grants_seen;
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 0, 1);
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 0, BEATS);
  env.ref.expect_error(HOME, ERR_TRK_TIMEOUT, 0, 1);

  env.fabric.hold(OWNER, home_node(), CH_DAT, true);
  env.fabric.hold(home_node(), REQUESTER, CH_DAT, true);
  if (compack_planned) env.fabric.hold(REQUESTER, home_node(), CH_RSP, true);
  issue(env, REQUESTER, op, line);
  Flit beats[BEATS];
  if (!own_beats(env, writeback, line, beats)) return;
  std::pair<int, int> snoop = snoop_of(bench.watch, line);
  if (snoop.first != wanted_snoop) {
    tb_fail(std::string("case not built: the home sent agent 5 ") + snoop_name(snoop.first) + " for line " +
            hex(line) + ", the case needs " + snoop_name(wanted_snoop));
    return;
  }
  int xid = snoop.second;
  if ((int)beats[0].get(DAT_XID_LSB, XID_W) != xid) {
    tb_fail("case not built: agent 5's writeback names XID " + std::to_string(beats[0].get(DAT_XID_LSB, XID_W)) +
            ", its snoop " + std::to_string(xid));
    return;
  }
  int other_xid = (xid + 1) % TRACKERS;

  std::vector<Step> plan = {
      spare_step("beat 0 (XID " + std::to_string(xid) + ")", CH_DAT, beats[0], 0),
      spare_step("beat 1 under XID " + std::to_string(other_xid), CH_DAT, foreign_beat1(beats[1], line, other_xid), 1),
      spare_step(invalidate ? "InvAck" : "DgdAck", CH_RSP, ack_flit(ack, line, xid), 4),
      spare_step("own beat 1", CH_DAT, beats[1], 41),
  };
  if (compack_planned) {
    Flit compack;
    auto compack_sent = [&] {
      for (const Fabric::Message* message : env.fabric.waiting_for(home_node(), CH_RSP))
        if (opcode_of(CH_RSP, message->flit) == RSP_COMP_ACK &&
            (int)message->flit.get(RSP_SRC_LSB, NODE_W) == REQUESTER && line_of(CH_RSP, message->flit) == line) {
          compack = message->flit;
          return true;
        }
      return false;
    };
    if (!wait_for(env, compack_sent, 3000)) {
      tb_fail("case not built: agent 14 sent no CompAck after agent 5's FwdData of line " + hex(line));
      return;
    }
    plan.push_back({"agent 14's CompAck", REQUESTER, CH_RSP, compack, 12});
  }
  u64 n = 0;
  if (!run_plan(env, bench.watch, plan, n)) return;

  Stuck stuck{REQUESTER, line, xid, bench.request_in(REQUESTER, line)};
  bench.wait_timeout(stuck, n + 41);
  if (tb_failed()) return;
  if (tb_cycle < n + 400) env.run(n + 400 - tb_cycle);
  printf("observed from cycle n to n+%llu\n", (unsigned long long)(tb_cycle - n));
  bench.expect_log({{ERR_DAT_UNEXPECTED, OWNER, writeback, line},
                    {ERR_RSP_UNEXPECTED, OWNER, xid, line},
                    {ERR_DAT_UNEXPECTED, OWNER, writeback, line},
                    {ERR_TRK_TIMEOUT, REQUESTER, xid, line}});
  bench.expect_no_grant(stuck, stuck.arrived);

  // The forward closed agent 14's request with agent 5's data, and nothing may grant it again
  int grants = agent(env, REQUESTER).grants_seen - grants_before;
  if (env.cfg.dct_en) {
    int wanted_state = invalidate ? ST_E : ST_S;
    int held = agent(env, REQUESTER).state(line);
    if (grants != 1 || agent(env, REQUESTER).last_grant_opcode != DAT_FWD_DATA ||
        (held != wanted_state && !(invalidate && held == ST_M)))
      bench.problem("agent 14 saw " + std::to_string(grants) + " grants, the last opcode " +
                    std::to_string(agent(env, REQUESTER).last_grant_opcode) + ", and holds line " + hex(line) +
                    " in " + state_name(held) + "; expected agent 5's FwdData alone");
  } else if (grants != 0) {
    bench.problem("agent 14 was granted line " + hex(line) + " " + std::to_string(grants) + " times");
  }
  if (!bench.report()) return;
  bench.close();
}

// Agent 5 owes trackers A (line X, agent 14's read) and B (line Y, agent 15's read) a writeback. It sends X's
// beat 0 in n, a beat 1 under B's XID in n+1, which ends that message, then its whole writeback of Y in n+3 and
// n+4, and the ack to A in n+8. B must complete with agent 5's data, and A must wait for its writeback.
void legit_between(Env& env) {
  Bench bench(env);
  u64 x = fresh_line(env, HOME);
  u64 y = fresh_line(env, HOME);
  while (y == x) y = fresh_line(env, HOME);
  make_modified(env, x, 0x3c);
  LineData y_data = make_modified(env, y, 0x55);
  if (tb_failed()) return;
  int wanted_snoop = env.cfg.dct_en ? SNP_DGD_FWD : SNP_DGD;
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 0, 1);
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 0, 1);
  env.ref.expect_error(HOME, ERR_TRK_TIMEOUT, 0, 1);

  env.fabric.hold(OWNER, home_node(), CH_DAT, true);
  env.fabric.hold(home_node(), REQUESTER, CH_DAT, true);
  issue(env, REQUESTER, OP_LOAD, x, 8);
  issue(env, SECOND_REQUESTER, OP_LOAD, y, 8);
  Flit x_beats[BEATS], y_beats[BEATS];
  if (!own_beats(env, DAT_DGD_WB, x, x_beats) || !own_beats(env, DAT_DGD_WB, y, y_beats)) return;
  std::pair<int, int> snoop_x = snoop_of(bench.watch, x);
  std::pair<int, int> snoop_y = snoop_of(bench.watch, y);
  if (snoop_x.first != wanted_snoop || snoop_y.first != wanted_snoop || snoop_x.second == snoop_y.second) {
    tb_fail(std::string("case not built: the home sent agent 5 ") + snoop_name(snoop_x.first) + " (XID " +
            std::to_string(snoop_x.second) + ") for line " + hex(x) + " and " + snoop_name(snoop_y.first) + " (XID " +
            std::to_string(snoop_y.second) + ") for line " + hex(y) + ", the case needs two " +
            snoop_name(wanted_snoop) + " to two trackers");
    return;
  }
  int tracker_a = snoop_x.second;
  int tracker_b = snoop_y.second;
  size_t answers_from = bench.watch.seen.size();

  std::vector<Step> plan = {
      spare_step("X beat 0 (tracker A, XID " + std::to_string(tracker_a) + ")", CH_DAT, x_beats[0], 0),
      spare_step("beat 1 under tracker B's XID " + std::to_string(tracker_b), CH_DAT,
                 foreign_beat1(y_beats[1], y, tracker_b), 1),
      spare_step("Y beat 0 (tracker B)", CH_DAT, y_beats[0], 3),
      spare_step("Y beat 1 (tracker B)", CH_DAT, y_beats[1], 4),
      spare_step("DgdAck to tracker A", CH_RSP, ack_flit(RSP_DGD_ACK, x, tracker_a), 8),
  };
  u64 n = 0;
  if (!run_plan(env, bench.watch, plan, n)) return;

  // Tracker B completes normally
  wait_agent(env, SECOND_REQUESTER, 3000);
  env.run(200);
  if (tb_failed()) return;
  expect_state(env, SECOND_REQUESTER, y, ST_S);
  expect_state(env, OWNER, y, ST_S);
  LineData memory;
  bool poison[2] = {false, false};
  env.mem[HOME]->read_line(y, memory, poison);
  if (memory != y_data || poison[0] || poison[1])
    bench.problem("memory of line " + hex(y) + " holds " + hex_line(memory) + " after tracker B, agent 5's data is " +
                  hex_line(y_data));
  int y_writes = 0;
  for (const auto& write : bench.watch.writes) y_writes += write.first == y && write.second >= n;
  if (y_writes != 1)
    bench.problem(std::to_string(y_writes) + " memory writes of line " + hex(y) + " for tracker B, expected 1");
  int home_grants = 0;
  for (size_t i = answers_from; i < bench.watch.seen.size(); ++i) {
    const Watch::Seen& each = bench.watch.seen[i];
    if (!each.out || each.channel != CH_DAT || dat_beat(each.flit)) continue;
    if (dat_tgt(each.flit) != SECOND_REQUESTER || line_of(CH_DAT, each.flit) != y) continue;
    home_grants++;
    int opcode = opcode_of(CH_DAT, each.flit);
    if (opcode != DAT_DATA_ACK) bench.problem("the home answered agent 15 with opcode " + std::to_string(opcode));
  }
  if (home_grants != (env.cfg.dct_en ? 0 : 1))
    bench.problem("the home sent agent 15 " + std::to_string(home_grants) + " grants of line " + hex(y) +
                  ", expected " + (env.cfg.dct_en ? "none after the DgdFwd" : "one DataAck"));

  // Line Y is free again: a read by agent 16 is served from memory
  issue(env, LATER_READER, OP_LOAD, y, 40);
  wait_agent(env, LATER_READER, 3000);
  if (tb_failed()) return;
  expect_state(env, LATER_READER, y, ST_S);

  Stuck stuck{REQUESTER, x, tracker_a, bench.request_in(REQUESTER, x)};
  bench.wait_timeout(stuck, n + 8);
  if (tb_failed()) return;
  if (tb_cycle < n + 400) env.run(n + 400 - tb_cycle);
  printf("observed from cycle n to n+%llu\n", (unsigned long long)(tb_cycle - n));
  bench.expect_log({{ERR_DAT_UNEXPECTED, OWNER, DAT_DGD_WB, y},
                    {ERR_RSP_UNEXPECTED, OWNER, tracker_a, x},
                    {ERR_TRK_TIMEOUT, REQUESTER, tracker_a, x}});
  bench.expect_no_grant(stuck, stuck.arrived);
  if (!bench.report()) return;
  bench.close();
}

}  // namespace

void add_ended_wb_tests(std::map<std::string, std::function<void(Env&)>>& table) {
  table["ended_wb_dgd"] = [](Env& env) { ended_case(env, OP_LOAD, false); };
  table["ended_wb_dgdfwd"] = [](Env& env) {
    if (!env.cfg.dct_en) {
      tb_fail("ended_wb_dgdfwd needs a build with direct transfer");
      return;
    }
    ended_case(env, OP_LOAD, true);
  };
  table["ended_wb_inv"] = [](Env& env) { ended_case(env, OP_RDOWN, false); };
  table["ended_wb_legit_between"] = legit_between;
}

