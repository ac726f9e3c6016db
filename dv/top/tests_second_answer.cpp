// An owner that answers one tracker's snoop with its writeback and an InvAck or DgdAck as well
#include "tests.h"

namespace {

const int HOME = 0;

// Beat 0 of the owner's writeback is held this long in the fabric, so that an ack can reach the home
// up to this many cycles (less one) ahead of it
const int BEAT0_HOLD = 8;

int home_node() { return node_of(HOME); }

int beat_of(const Flit& flit) { return (int)flit.get(DAT_BEAT_LSB, 1); }

const char* code_name(int code) { return code == ERR_RSP_UNEXPECTED ? "RSP_UNEXPECTED" : "DAT_UNEXPECTED"; }

// Flits at the home's ports, its log entries and every memory write of the home, in the order seen
struct Monitor {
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
  std::map<u64, std::vector<LineData>> writes;

  explicit Monitor(Env& environment) : env(environment) {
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
      LineData data;
      bool poison[2];
      env.mem[HOME]->read_line(axi_line, data, poison);
      writes[axi_line].push_back(data);
    };
  }
  ~Monitor() {
    env.on_slice_in = nullptr;
    env.on_slice_out = nullptr;
    env.on_log_entry = nullptr;
    env.mem[HOME]->on_write = nullptr;
  }

  const Seen* first(bool out, int channel, const std::function<bool(const Flit&)>& fits) const {
    for (const Seen& each : seen)
      if (each.out == out && each.channel == channel && fits(each.flit)) return &each;
    return nullptr;
  }
  int logged(int code) const {
    int count = 0;
    for (const Entry& entry : log) count += entry.code == code;
    return count;
  }
};

u64 word_value(int owner, u64 line, int offset) {
  return (0x0123456789abcdefULL * (line + 1) + 0x9e3779b97f4a7c15ULL * (u64)(offset + 1)) ^
         (0x0101010101010101ULL * (u64)(owner + 1));
}

// The owner takes the line and writes a word at each end of both beats
LineData make_dirty_owner(Env& env, int owner, u64 line) {
  for (int offset : {0, 24, 32, 56}) issue(env, owner, OP_STORE, line, offset, word_value(owner, line, offset));
  settle(env);
  LineData dirty = env.ref.golden(line);
  LineData old = env.mem[HOME]->line_or_initial(line);
  for (int beat = 0; beat < BEATS; ++beat) {
    bool differs = false;
    for (int i = beat * BEAT_BYTES_TB; i < (beat + 1) * BEAT_BYTES_TB; ++i) differs = differs || dirty.b[i] != old.b[i];
    if (!differs) tb_fail("agent " + std::to_string(owner) + "'s stores left beat " + std::to_string(beat) +
                          " of line " + hex(line) + " as memory holds it, so the case would show nothing");
  }
  return dirty;
}

// One owner's writeback with an ack placed beside it, as seen at the home's ports
struct Crossing {
  int owner = 0;
  int requester = 0;
  int op = OP_LOAD;
  u64 line = 0;
  int offset = 1;  // cycle of the ack at the home less that of beat 0
  int gap = 40;    // cycle of beat 1 at the home less that of beat 0
  int answer_hold = 0;
  bool header_only = false;  // the owner's line is clean, so its writeback is one header flit

  int wb_opcode = 0;
  int ack_opcode = 0;
  int snoop_opcode = 0;
  int xid = -1;
  u64 beat0 = 0;
  u64 ack = 0;
  u64 beat1 = 0;
  int answer_rule = -1;
};

// Sets the holds, sends the request and injects the ack. False when the case was not built as asked, which
// fails the test.
bool place_ack(Env& env, Monitor& monitor, Crossing& crossing) {
  bool invalidate = crossing.op == OP_RDOWN;
  crossing.wb_opcode = invalidate ? DAT_INV_WB : DAT_DGD_WB;
  crossing.ack_opcode = invalidate ? RSP_INV_ACK : RSP_DGD_ACK;
  u64 line = crossing.line;
  int wb = crossing.wb_opcode;
  auto beat_rule = [line, wb](int beat) {
    return [line, wb, beat](const Flit& flit) {
      return opcode_of(CH_DAT, flit) == wb && line_of(CH_DAT, flit) == line && beat_of(flit) == beat;
    };
  };
  int hold0 = env.fabric.hold_one(crossing.owner, home_node(), CH_DAT, beat_rule(0), BEAT0_HOLD);
  if (!crossing.header_only)
    env.fabric.hold_one(crossing.owner, home_node(), CH_DAT, beat_rule(1), BEAT0_HOLD + crossing.gap - 1);
  if (crossing.answer_hold > 0)
    crossing.answer_rule = env.fabric.hold_one(home_node(), crossing.requester, CH_DAT, [line](const Flit& flit) {
      return line_of(CH_DAT, flit) == line;
    }, crossing.answer_hold);

  issue(env, crossing.requester, crossing.op, line);
  if (!wait_for(env, [&] { return env.fabric.held_one(hold0).taken; }, 3000)) {
    tb_fail("agent " + std::to_string(crossing.owner) + " never sent its writeback of line " + hex(line));
    return false;
  }
  const Fabric::Hold& first = env.fabric.held_one(hold0);
  if (first.flit.bit(DAT_HDR_ONLY_LSB) != crossing.header_only) {
    tb_fail("case not built: agent " + std::to_string(crossing.owner) + "'s writeback of line " + hex(line) +
            (crossing.header_only ? " carries data" : " is header-only"));
    return false;
  }
  crossing.xid = (int)first.flit.get(DAT_XID_LSB, XID_W);
  u64 latency = (u64)env.cfg.fabric_latency;
  u64 expected_beat0 = first.sent + latency + BEAT0_HOLD;
  Flit ack;
  ack.set(RSP_OPC_LSB, RSP_OPC_W, (u64)crossing.ack_opcode);
  ack.set(RSP_SRC_LSB, NODE_W, (u64)crossing.owner);
  ack.set(RSP_TGT_LSB, NODE_W, (u64)home_node());
  ack.set(RSP_XID_LSB, XID_W, (u64)crossing.xid);
  ack.set(RSP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  env.fabric.inject(crossing.owner, home_node(), CH_RSP, ack, expected_beat0 + (u64)crossing.offset - latency);

  int owner = crossing.owner;
  int ack_opcode = crossing.ack_opcode;
  auto arrived = [&](int channel, const std::function<bool(const Flit&)>& fits) -> u64 {
    const Monitor::Seen* found = monitor.first(false, channel, fits);
    return found ? found->cycle : 0;
  };
  auto beat_in = [&](int beat) {
    return arrived(CH_DAT, [&](const Flit& flit) {
      return src_of(CH_DAT, flit) == owner && opcode_of(CH_DAT, flit) == wb && line_of(CH_DAT, flit) == line &&
             beat_of(flit) == beat;
    });
  };
  auto ack_in = [&] {
    return arrived(CH_RSP, [&](const Flit& flit) {
      return src_of(CH_RSP, flit) == owner && opcode_of(CH_RSP, flit) == ack_opcode && line_of(CH_RSP, flit) == line;
    });
  };
  int last_beat = crossing.header_only ? 0 : 1;
  if (!wait_for(env, [&] { return beat_in(last_beat) && ack_in(); }, 3000)) {
    tb_fail("case not built: the writeback's last flit or the ack of agent " + std::to_string(owner) +
            " never reached the home");
    return false;
  }
  crossing.beat0 = beat_in(0);
  crossing.beat1 = crossing.header_only ? 0 : beat_in(1);
  crossing.ack = ack_in();
  const Monitor::Seen* snoop = monitor.first(true, CH_SNP, [&](const Flit& flit) {
    return line_of(CH_SNP, flit) == line && ((flit.get(SNP_VEC_LSB, AGENTS) >> owner) & 1);
  });
  crossing.snoop_opcode = snoop ? opcode_of(CH_SNP, snoop->flit) : 0;

  char text[300];
  if (crossing.header_only) {
    if (crossing.ack != crossing.beat0 + (u64)crossing.offset) {
      snprintf(text, sizeof text, "case not built: header at cycle %llu and ack at %llu, asked for the ack at %+d",
               (unsigned long long)crossing.beat0, (unsigned long long)crossing.ack, crossing.offset);
      tb_fail(text);
      return false;
    }
    tb_trace("owner %d: header of line 0x%llx at %llu, ack at %+d", owner, (unsigned long long)line,
             (unsigned long long)crossing.beat0, crossing.offset);
    return true;
  }
  if (crossing.ack != crossing.beat0 + (u64)crossing.offset || crossing.beat1 != crossing.beat0 + (u64)crossing.gap) {
    snprintf(text, sizeof text,
             "case not built: beat 0 at cycle %llu, ack at %llu and beat 1 at %llu, asked for the ack at %+d and "
             "beat 1 at +%d",
             (unsigned long long)crossing.beat0, (unsigned long long)crossing.ack, (unsigned long long)crossing.beat1,
             crossing.offset, crossing.gap);
    tb_fail(text);
    return false;
  }
  tb_trace("owner %d: beat 0 of line 0x%llx at %llu, ack at %+d, beat 1 at +%d", owner, (unsigned long long)line,
           (unsigned long long)crossing.beat0, crossing.offset, crossing.gap);
  return true;
}

// Final answers that left the home for the requester's line: DAT messages (beat 0) and RSP answers
std::vector<const Monitor::Seen*> home_answers(const Monitor& monitor, int requester, u64 line, size_t from) {
  std::vector<const Monitor::Seen*> found;
  for (size_t i = from; i < monitor.seen.size(); ++i) {
    const Monitor::Seen& each = monitor.seen[i];
    if (!each.out || (each.channel != CH_DAT && each.channel != CH_RSP)) continue;
    if (tgt_of(each.channel, each.flit) != requester || line_of(each.channel, each.flit) != line) continue;
    if (each.channel == CH_DAT && beat_of(each.flit) != 0) continue;
    found.push_back(&each);
  }
  return found;
}

// Data of the DAT message whose beat 0 is given, from the home's port
LineData message_data(const Monitor& monitor, const Monitor::Seen* head) {
  LineData data;
  get_beat(head->flit, data, 0);
  bool past = false;
  for (const Monitor::Seen& each : monitor.seen) {
    if (&each == head) {
      past = true;
      continue;
    }
    if (!past || !each.out || each.channel != CH_DAT) continue;
    if (tgt_of(CH_DAT, each.flit) != tgt_of(CH_DAT, head->flit) || beat_of(each.flit) != 1) continue;
    get_beat(each.flit, data, 1);
    break;
  }
  return data;
}

// Entries of one code logged since a point, each naming the sender, the line and the ID
void expect_entries(const Monitor& monitor, size_t from, int code, int count, int node, int id, u64 line,
                    const std::string& what) {
  int found = 0;
  for (size_t i = from; i < monitor.log.size(); ++i) {
    const Monitor::Entry& entry = monitor.log[i];
    if (entry.code != code) continue;
    found++;
    expect(entry.node == node, what + ": " + code_name(code) + " logged with NODE " + std::to_string(entry.node) +
                                   ", expected " + std::to_string(node));
    expect(entry.id == id, what + ": " + code_name(code) + " logged with ID " + std::to_string(entry.id) +
                               ", expected " + std::to_string(id));
    expect(entry.addr == line << LINE_OFS_W,
           what + ": " + code_name(code) + " logged with address " + hex(entry.addr) + ", expected " +
               hex(line << LINE_OFS_W));
  }
  expect(found == count, what + ": " + std::to_string(found) + " " + code_name(code) + " entries, expected " +
                             std::to_string(count));
}

// Every memory write of the line since its record was last cleared holds the data, and there was at least
// one when asked for
void expect_writes(const Monitor& monitor, u64 line, const LineData& data, bool needed, const std::string& what) {
  auto found = monitor.writes.find(line);
  size_t count = found == monitor.writes.end() ? 0 : found->second.size();
  if (needed) expect(count > 0, what + ": memory of line " + hex(line) + " was never written");
  for (size_t i = 0; i < count; ++i)
    expect(found->second[i] == data, what + ": memory write " + std::to_string(i + 1) + " of line " + hex(line) +
                                         " left " + hex_line(found->second[i]) + ", expected " + hex_line(data));
}

void expect_memory(Env& env, u64 line, const LineData& data, const std::string& what) {
  LineData memory;
  bool poison[2] = {false, false};
  env.mem[HOME]->read_line(line, memory, poison);
  expect(!poison[0] && !poison[1], what + ": memory of line " + hex(line) + " is poisoned");
  expect(memory == data, what + ": memory of line " + hex(line) + " holds " + hex_line(memory) + ", expected " +
                             hex_line(data));
}

// Waits until the log entries read out match ERR_COUNT for both codes
void wait_log(Env& env, Monitor& monitor) {
  u32 rsp = err_count(env, HOME, ERR_RSP_UNEXPECTED);
  u32 dat = err_count(env, HOME, ERR_DAT_UNEXPECTED);
  bool read = wait_for(env, [&] {
    return monitor.logged(ERR_RSP_UNEXPECTED) >= (int)rsp && monitor.logged(ERR_DAT_UNEXPECTED) >= (int)dat;
  }, 3000);
  if (!read && !tb_failed())
    tb_fail("ERR_COUNT gives " + std::to_string(rsp) + " RSP_UNEXPECTED and " + std::to_string(dat) +
            " DAT_UNEXPECTED, the log gave " + std::to_string(monitor.logged(ERR_RSP_UNEXPECTED)) + " and " +
            std::to_string(monitor.logged(ERR_DAT_UNEXPECTED)));
  env.run(20);
}

// The owner's next writeback of another line must be taken whole: a RdShared by another agent snoops
// it, and its data must reach the grant (checked by the model) and memory, with nothing logged.
u64 next_writeback(Env& env, Monitor& monitor, int owner, int requester, const std::string& what) {
  if (tb_failed()) return 0;
  u64 line = fresh_line(env, HOME);
  LineData dirty = make_dirty_owner(env, owner, line);
  size_t log_before = monitor.log.size();
  u32 rsp_before = err_count(env, HOME, ERR_RSP_UNEXPECTED);
  u32 dat_before = err_count(env, HOME, ERR_DAT_UNEXPECTED);
  monitor.writes.erase(line);
  issue(env, requester, OP_LOAD, line, 32);
  wait_agent(env, requester, 5000);
  settle(env);
  env.run(200);
  std::string next = what + ", agent " + std::to_string(owner) + "'s next writeback (line " + hex(line) + ")";
  expect_writes(monitor, line, dirty, true, next);
  expect_memory(env, line, dirty, next);
  expect(monitor.log.size() == log_before, next + ": " + std::to_string(monitor.log.size() - log_before) +
                                               " log entries, expected none");
  bool counted = err_count(env, HOME, ERR_RSP_UNEXPECTED) == rsp_before;
  counted = err_count(env, HOME, ERR_DAT_UNEXPECTED) == dat_before && counted;
  expect(counted, next + ": ERR_COUNT of RSP_UNEXPECTED or DAT_UNEXPECTED went up");
  expect_state(env, owner, line, ST_S);
  expect_state(env, requester, line, ST_S);
  return line;
}

// The ack reaches the home one cycle after beat 0 of the owner's writeback, and beat 1 comes gap cycles after
// beat 0. The writeback must be the answer and the ack logged.
void single_case(Env& env, int op, int wanted_snoop, int gap) {
  env.cfg.fabric_jitter = 0;
  Monitor monitor(env);
  const int owner = 5;
  const int requester = 14;
  u64 line = fresh_line(env, HOME);
  LineData dirty = make_dirty_owner(env, owner, line);
  if (tb_failed()) return;
  int grants_before = agent(env, requester).grants_seen;
  size_t seen_from = monitor.seen.size();
  monitor.writes.erase(line);
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 1, 1);

  Crossing crossing;
  crossing.owner = owner;
  crossing.requester = requester;
  crossing.op = op;
  crossing.line = line;
  crossing.offset = 1;
  crossing.gap = gap;
  if (!place_ack(env, monitor, crossing)) return;
  bool forward = crossing.snoop_opcode == SNP_INV_FWD || crossing.snoop_opcode == SNP_DGD_FWD;
  if (crossing.snoop_opcode != wanted_snoop) {
    tb_fail("case not built: the home snooped agent " + std::to_string(owner) + " with SNP opcode " +
            std::to_string(crossing.snoop_opcode) + ", the case needs " + std::to_string(wanted_snoop));
    return;
  }
  wait_agent(env, requester, 5000);
  settle(env);
  env.run(200);
  if (tb_failed()) return;

  std::string what = "ack at +1, beat 1 at +" + std::to_string(gap);
  wait_log(env, monitor);
  expect_entries(monitor, 0, ERR_RSP_UNEXPECTED, 1, owner, crossing.xid, line, what);
  expect_entries(monitor, 0, ERR_DAT_UNEXPECTED, 0, owner, crossing.wb_opcode, line, what);
  expect(err_count(env, HOME, ERR_RSP_UNEXPECTED) == 1, what + ": ERR_COUNT of RSP_UNEXPECTED is not 1");
  expect(err_count(env, HOME, ERR_DAT_UNEXPECTED) == 0, what + ": ERR_COUNT of DAT_UNEXPECTED is not 0");

  // One answer: FwdData from the owner when forwarded, else the home's grant from the owner's data
  std::vector<const Monitor::Seen*> answers = home_answers(monitor, requester, line, seen_from);
  int grants = agent(env, requester).grants_seen - grants_before;
  expect(grants == 1, what + ": agent " + std::to_string(requester) + " was granted the line " +
                          std::to_string(grants) + " times");
  if (forward) {
    expect(answers.empty(), what + ": the home sent agent " + std::to_string(requester) + " " +
                                std::to_string(answers.size()) + " answers after the forward had closed its request");
    expect(agent(env, requester).last_grant_opcode == DAT_FWD_DATA,
           what + ": agent " + std::to_string(requester) + "'s grant was not the owner's FwdData");
  } else {
    int grant = op == OP_RDOWN ? DAT_OWN_ACK : DAT_DATA_ACK;
    expect(answers.size() == 1, what + ": the home sent agent " + std::to_string(requester) + " " +
                                    std::to_string(answers.size()) + " answers, expected one");
    if (answers.size() == 1) {
      expect(answers[0]->channel == CH_DAT && opcode_of(CH_DAT, answers[0]->flit) == grant,
             what + ": the home's answer to agent " + std::to_string(requester) + " is not the grant");
      LineData sent = message_data(monitor, answers[0]);
      expect(sent == dirty, what + ": grant to agent " + std::to_string(requester) + " carried " + hex_line(sent) +
                                ", agent " + std::to_string(owner) + "'s data is " + hex_line(dirty));
    }
  }

  // Memory takes the owner's dirty data whenever the home writes it in this case
  bool written = op == OP_LOAD || forward;
  expect_writes(monitor, line, dirty, written, what);
  if (written) expect_memory(env, line, dirty, what);
  expect_state(env, owner, line, op == OP_RDOWN ? ST_I : ST_S);
  if (op == OP_RDOWN) {
    int held = agent(env, requester).state(line);
    expect(held == ST_E || held == ST_M, what + ": agent " + std::to_string(requester) + " holds line " + hex(line) +
                                             " in " + state_name(held) + " after its RdOwn");
  } else {
    expect_state(env, requester, line, ST_S);
  }
  if (tb_failed()) return;

  // Later traffic: the owner's next writeback, and the requester takes the line for a store
  next_writeback(env, monitor, owner, 15, what);
  issue(env, requester, OP_STORE, line, 8, word_value(requester, line, 8));
  settle(env);
  expect_state(env, requester, line, ST_M);
  issue(env, 16, OP_LOAD, line, 8);
  settle(env);
  expect_state(env, 16, line, ST_S);
}

// The ack is placed at every offset from 6 cycles before beat 0 to a few after beat 1, one line each, for a
// RdIO, which snoops the owner with Dgd in both builds and is answered by the home alone. Once beat 0 is in,
// and at every offset after one that gave the writeback, only the writeback may be the answer.
void test_sweep(Env& env) {
  env.cfg.fabric_jitter = 0;
  Monitor monitor(env);
  const int owner = 6;
  const int requester = 15;
  const int next = 16;
  int gap = env.cfg.get_int("gap", 12);
  // +first and +last run part of the sweep
  int first = env.cfg.get_int("first", -6);
  int last = env.cfg.get_int("last", gap + 4);
  if (gap < 1 || first + BEAT0_HOLD < 1) {
    tb_fail("the sweep needs a gap of at least 1 and the ack at most " + std::to_string(BEAT0_HOLD - 1) +
            " cycles before beat 0");
    return;
  }
  int taken_whole = 0;
  int ack_taken = 0;
  std::string outcomes;

  for (int offset = first; offset <= last && !tb_failed(); ++offset) {
    u64 line = fresh_line(env, HOME);
    LineData old = env.mem[HOME]->line_or_initial(line);
    LineData dirty = make_dirty_owner(env, owner, line);
    if (tb_failed()) return;
    size_t log_from = monitor.log.size();
    size_t seen_from = monitor.seen.size();
    int rsp_before = monitor.logged(ERR_RSP_UNEXPECTED);
    int dat_before = monitor.logged(ERR_DAT_UNEXPECTED);
    monitor.writes.erase(line);
    env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 0, 1);
    env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 0, BEATS);

    Crossing crossing;
    crossing.owner = owner;
    crossing.requester = requester;
    crossing.op = OP_RDIO;
    crossing.line = line;
    crossing.offset = offset;
    crossing.gap = gap;
    // The answer waits in the fabric until the outcome is known and the model agrees with it
    crossing.answer_hold = 600;
    if (!place_ack(env, monitor, crossing)) return;
    std::string what = "ack at " + std::string(offset >= 0 ? "+" : "") + std::to_string(offset) + ", beat 1 at +" +
                       std::to_string(gap);
    if (crossing.snoop_opcode != SNP_DGD) {
      tb_fail("case not built: " + what + ": the RdIO snooped agent " + std::to_string(owner) + " with SNP opcode " +
              std::to_string(crossing.snoop_opcode));
      return;
    }
    env.run(150);
    wait_log(env, monitor);
    if (tb_failed()) return;

    int rsp = monitor.logged(ERR_RSP_UNEXPECTED) - rsp_before;
    int dat = monitor.logged(ERR_DAT_UNEXPECTED) - dat_before;
    bool whole = rsp == 1 && dat == 0;
    bool dropped = rsp == 0 && dat == BEATS;
    if (!whole && !dropped) {
      tb_fail(what + ": " + std::to_string(rsp) + " RSP_UNEXPECTED and " + std::to_string(dat) +
              " DAT_UNEXPECTED logged, which is neither outcome the rule allows (1 and 0, or 0 and 2)");
      return;
    }
    printf("offset %+3d: %s\n", offset,
           whole ? "writeback taken whole, ack logged" : "ack taken, both beats dropped and logged");
    if (offset >= 1 && !whole) {
      tb_fail(what + ": the DgdAck reached the home after beat 0, yet it was taken and the writeback dropped");
      return;
    }
    if (taken_whole > 0 && !whole) {
      tb_fail(what + ": the DgdAck was taken although the writeback was the answer at an earlier offset");
      return;
    }
    if (whole) {
      expect_entries(monitor, log_from, ERR_RSP_UNEXPECTED, 1, owner, crossing.xid, line, what);
      env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 1, 0);
      env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 0, -BEATS);
    } else {
      expect_entries(monitor, log_from, ERR_DAT_UNEXPECTED, BEATS, owner, crossing.wb_opcode, line, what);
      env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 0, -1);
      env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, BEATS, 0);
      // The owner broke the rule and the home kept memory's copy
      env.ref.owner_data_dropped(line, old);
    }
    const Fabric::Hold& held = env.fabric.held_one(crossing.answer_rule);
    if (held.delivered) {
      tb_fail(what + ": the answer reached agent " + std::to_string(requester) + " at cycle " +
              std::to_string(held.delivered) + ", before the outcome was known; the hold is too short");
      return;
    }
    const LineData& expected = whole ? dirty : old;
    wait_agent(env, requester, 3000);
    issue(env, owner, OP_EVICT, line);
    settle(env, 5000);
    env.run(100);
    if (tb_failed()) return;

    std::vector<const Monitor::Seen*> answers = home_answers(monitor, requester, line, seen_from);
    expect(answers.size() == 1, what + ": the home sent agent " + std::to_string(requester) + " " +
                                    std::to_string(answers.size()) + " answers, expected one IoRdData");
    if (answers.size() == 1) {
      expect(answers[0]->channel == CH_DAT && opcode_of(CH_DAT, answers[0]->flit) == DAT_IO_RD_DATA,
             what + ": the home's answer to agent " + std::to_string(requester) + " is not IoRdData");
      LineData sent = message_data(monitor, answers[0]);
      expect(sent == expected, what + ": IoRdData carried " + hex_line(sent) + ", expected " + hex_line(expected) +
                                   (whole ? " (the owner's data)" : " (memory's data)"));
    }
    expect_writes(monitor, line, expected, whole, what);
    expect_memory(env, line, expected, what);
    bool unchanged = monitor.logged(ERR_RSP_UNEXPECTED) - rsp_before == rsp;
    unchanged = monitor.logged(ERR_DAT_UNEXPECTED) - dat_before == dat && unchanged;
    expect(unchanged, what + ": more entries were logged after the outcome was taken");
    u64 other = next_writeback(env, monitor, owner, next, what);
    if (tb_failed()) return;
    issue(env, owner, OP_EVICT, other);
    issue(env, next, OP_EVICT, other);
    settle(env, 5000);

    outcomes += std::string(outcomes.empty() ? "" : " ") + (whole ? "W" : "A");
    (whole ? taken_whole : ack_taken)++;
  }
  printf("sweep with beat 1 at +%d: %d offsets with the writeback taken, %d with the ack taken (%s, from %+d)\n", gap,
         taken_whole, ack_taken, outcomes.c_str(), first);
}

// The owner of a clean line answers the Dgd of a RdIO with a header-only DgdWB, and its DgdAck is placed at
// every offset from 6 cycles before the header to 6 after it, one line each
void test_sweep_clean(Env& env) {
  env.cfg.fabric_jitter = 0;
  Monitor monitor(env);
  const int owner = 6;
  const int requester = 15;
  const int next = 16;
  int first = env.cfg.get_int("first", -6);
  int last = env.cfg.get_int("last", 6);
  if (first + BEAT0_HOLD < 1) {
    tb_fail("the sweep needs the ack at most " + std::to_string(BEAT0_HOLD - 1) + " cycles before the header");
    return;
  }
  int header_taken = 0;
  int ack_taken = 0;
  std::string outcomes;

  for (int offset = first; offset <= last && !tb_failed(); ++offset) {
    u64 line = fresh_line(env, HOME);
    LineData old = env.mem[HOME]->line_or_initial(line);
    issue(env, owner, OP_RDOWN, line);
    settle(env);
    if (agent(env, owner).state(line) != ST_E) {
      tb_fail("case not built: agent " + std::to_string(owner) + " holds line " + hex(line) + " in " +
              state_name(agent(env, owner).state(line)) + " after its RdOwn, the case needs E");
      return;
    }
    size_t log_from = monitor.log.size();
    size_t seen_from = monitor.seen.size();
    int rsp_before = monitor.logged(ERR_RSP_UNEXPECTED);
    int dat_before = monitor.logged(ERR_DAT_UNEXPECTED);
    monitor.writes.erase(line);
    env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 0, 1);
    env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 0, 1);

    Crossing crossing;
    crossing.owner = owner;
    crossing.requester = requester;
    crossing.op = OP_RDIO;
    crossing.line = line;
    crossing.offset = offset;
    crossing.header_only = true;
    crossing.answer_hold = 600;
    if (!place_ack(env, monitor, crossing)) return;
    std::string what = "clean line, DgdAck at " + std::string(offset >= 0 ? "+" : "") + std::to_string(offset) +
                       " from the header";
    if (crossing.snoop_opcode != SNP_DGD) {
      tb_fail("case not built: " + what + ": the RdIO snooped agent " + std::to_string(owner) + " with SNP opcode " +
              std::to_string(crossing.snoop_opcode));
      return;
    }
    env.run(150);
    wait_log(env, monitor);
    if (tb_failed()) return;

    // The header taken and the DgdAck logged, or the DgdAck taken and the header logged
    int rsp = monitor.logged(ERR_RSP_UNEXPECTED) - rsp_before;
    int dat = monitor.logged(ERR_DAT_UNEXPECTED) - dat_before;
    bool header = rsp == 1 && dat == 0;
    bool ack = rsp == 0 && dat == 1;
    if (!header && !ack) {
      tb_fail(what + ": " + std::to_string(rsp) + " RSP_UNEXPECTED and " + std::to_string(dat) +
              " DAT_UNEXPECTED logged, which is neither outcome the rule allows (1 and 0, or 0 and 1)");
      return;
    }
    printf("offset %+3d: %s\n", offset, header ? "header taken, DgdAck logged" : "DgdAck taken, header logged");
    if (offset >= 1 && !header) {
      tb_fail(what + ": the DgdAck reached the home after the header, yet it was taken and the header dropped");
      return;
    }
    if (header_taken > 0 && !header) {
      tb_fail(what + ": the DgdAck was taken although the header was the answer at an earlier offset");
      return;
    }
    if (header) {
      expect_entries(monitor, log_from, ERR_RSP_UNEXPECTED, 1, owner, crossing.xid, line, what);
      env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 1, 0);
      env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 0, -1);
    } else {
      expect_entries(monitor, log_from, ERR_DAT_UNEXPECTED, 1, owner, crossing.wb_opcode, line, what);
      env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 0, -1);
      env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 1, 0);
    }
    const Fabric::Hold& held = env.fabric.held_one(crossing.answer_rule);
    if (held.delivered) {
      tb_fail(what + ": the answer reached agent " + std::to_string(requester) + " at cycle " +
              std::to_string(held.delivered) + ", before the outcome was known; the hold is too short");
      return;
    }
    wait_agent(env, requester, 3000);
    expect_state(env, owner, line, ST_S);
    issue(env, owner, OP_EVICT, line);
    settle(env, 5000);
    env.run(100);
    if (tb_failed()) return;

    // One IoRdData with memory's data, which the clean owner's copy equals, and no write of the line
    std::vector<const Monitor::Seen*> answers = home_answers(monitor, requester, line, seen_from);
    expect(answers.size() == 1, what + ": the home sent agent " + std::to_string(requester) + " " +
                                    std::to_string(answers.size()) + " answers, expected one IoRdData");
    if (answers.size() == 1) {
      expect(answers[0]->channel == CH_DAT && opcode_of(CH_DAT, answers[0]->flit) == DAT_IO_RD_DATA,
             what + ": the home's answer to agent " + std::to_string(requester) + " is not IoRdData");
      LineData sent = message_data(monitor, answers[0]);
      expect(sent == old, what + ": IoRdData carried " + hex_line(sent) + ", memory holds " + hex_line(old));
    }
    expect_writes(monitor, line, old, false, what);
    expect_memory(env, line, old, what);
    bool unchanged = monitor.logged(ERR_RSP_UNEXPECTED) - rsp_before == rsp;
    unchanged = monitor.logged(ERR_DAT_UNEXPECTED) - dat_before == dat && unchanged;
    expect(unchanged, what + ": more entries were logged after the outcome was taken");
    if (tb_failed()) return;

    // Later traffic: a read of the line, then the owner's next clean and dirty writebacks
    size_t later = monitor.log.size();
    issue(env, next, OP_LOAD, line, 16);
    settle(env);
    expect_state(env, next, line, ST_S);
    issue(env, next, OP_EVICT, line);
    u64 clean = fresh_line(env, HOME);
    issue(env, owner, OP_RDOWN, clean);
    settle(env);
    expect_state(env, owner, clean, ST_E);
    issue(env, next, OP_LOAD, clean, 40);
    settle(env);
    env.run(200);
    expect_state(env, owner, clean, ST_S);
    expect_state(env, next, clean, ST_S);
    expect(monitor.log.size() == later, what + ": " + std::to_string(monitor.log.size() - later) +
                                            " log entries for a read of the line and agent " +
                                            std::to_string(owner) + "'s next header-only DgdWB, expected none");
    issue(env, owner, OP_EVICT, clean);
    issue(env, next, OP_EVICT, clean);
    u64 other = next_writeback(env, monitor, owner, next, what);
    if (tb_failed()) return;
    issue(env, owner, OP_EVICT, other);
    issue(env, next, OP_EVICT, other);
    settle(env, 5000);

    outcomes += std::string(outcomes.empty() ? "" : " ") + (header ? "H" : "A");
    (header ? header_taken : ack_taken)++;
  }
  printf("clean sweep: %d offsets with the header taken, %d with the DgdAck taken (%s, from %+d)\n", header_taken,
         ack_taken, outcomes.c_str(), first);
}

}  // namespace

const std::map<std::string, std::function<void(Env&)>>& second_answer_tests() {
  static const std::map<std::string, std::function<void(Env&)>> table = {
      {"second_answer_dgd", [](Env& env) { single_case(env, OP_LOAD, SNP_DGD, 40); }},
      {"second_answer_dgd_fwd_def", [](Env& env) { single_case(env, OP_LOAD, SNP_DGD_FWD, 28); }},
      {"second_answer_inv",
       [](Env& env) {
         single_case(env, OP_RDOWN, env.cfg.dct_en ? SNP_INV_FWD : SNP_INV, env.cfg.get_int("gap", 40));
       }},
      {"second_answer_sweep", test_sweep},
      {"second_answer_sweep_clean", test_sweep_clean},
  };
  return table;
}
