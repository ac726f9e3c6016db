// Beat order of DAT in per sender, around beats that the home drops or refuses
#include "tests.h"

namespace {

const int HOME = 0;
const int IDLE_TRACKER = TRACKERS - 1;

int home_node() { return node_of(HOME); }

int dat_opcode(const Flit& flit) { return (int)flit.get(DAT_OPC_LSB, DAT_OPC_W); }
int dat_src(const Flit& flit) { return (int)flit.get(DAT_SRC_LSB, NODE_W); }
int dat_tgt(const Flit& flit) { return (int)flit.get(DAT_TGT_LSB, NODE_W); }
int dat_xid(const Flit& flit) { return (int)flit.get(DAT_XID_LSB, XID_W); }
int dat_beat(const Flit& flit) { return (int)flit.get(DAT_BEAT_LSB, 1); }
u64 dat_line(const Flit& flit) { return flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W; }
int rsp_opcode(const Flit& flit) { return (int)flit.get(RSP_OPC_LSB, RSP_OPC_W); }
int rsp_src(const Flit& flit) { return (int)flit.get(RSP_SRC_LSB, NODE_W); }
int rsp_tgt(const Flit& flit) { return (int)flit.get(RSP_TGT_LSB, NODE_W); }
int rsp_xid(const Flit& flit) { return (int)flit.get(RSP_XID_LSB, XID_W); }
u64 rsp_line(const Flit& flit) { return flit.get(RSP_ADDR_LSB, ADDR_W) >> LINE_OFS_W; }
int snp_opcode(const Flit& flit) { return (int)flit.get(SNP_OPC_LSB, SNP_OPC_W); }
u64 snp_line(const Flit& flit) { return flit.get(SNP_ADDR_LSB, ADDR_W) >> LINE_OFS_W; }

Flit ack_flit(int opcode, int src, u64 line, int xid) {
  Flit flit;
  flit.set(RSP_OPC_LSB, RSP_OPC_W, (u64)opcode);
  flit.set(RSP_SRC_LSB, NODE_W, (u64)src);
  flit.set(RSP_TGT_LSB, NODE_W, (u64)home_node());
  flit.set(RSP_XID_LSB, XID_W, (u64)xid);
  flit.set(RSP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  return flit;
}

// One beat as an agent would send it: writebacks dirty (M), IO data with the pull's TXN
Flit beat_flit(int opcode, int src, u64 line, int xid, int txn, int beat, const LineData& data) {
  Flit flit;
  flit.set(DAT_OPC_LSB, DAT_OPC_W, (u64)opcode);
  flit.set(DAT_SRC_LSB, NODE_W, (u64)src);
  flit.set(DAT_TGT_LSB, NODE_W, (u64)home_node());
  flit.set(DAT_TXN_LSB, TXN_W, (u64)txn);
  if (opcode != DAT_VICTIM_WB) flit.set(DAT_XID_LSB, XID_W, (u64)xid);
  flit.set(DAT_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  flit.set(DAT_STATE_LSB, DAT_STATE_W, (u64)(opcode == DAT_IO_WR_DATA ? GRANT_I : GRANT_M));
  flit.set(DAT_BEAT_LSB, 1, (u64)beat);
  put_beat(flit, data, beat);
  return flit;
}

LineData filled(u8 value) {
  LineData data;
  data.b.fill(value);
  return data;
}

std::string byte_hex(u8 value) {
  char text[8];
  snprintf(text, sizeof text, "0x%02x", value);
  return text;
}

// Flits at the home's ports and its log entries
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
    u64 cycle;
  };
  Env& env;
  std::vector<Seen> seen;
  std::vector<Entry> log;
  std::map<u64, std::vector<u64>> writes;

  explicit Watch(Env& environment) : env(environment) {
    env.on_slice_in = [this](int s, int channel, const Flit& flit) {
      if (s == HOME) seen.push_back({tb_cycle, false, channel, flit});
    };
    env.on_slice_out = [this](int s, int channel, const Flit& flit) {
      if (s == HOME) seen.push_back({tb_cycle, true, channel, flit});
    };
    env.on_log_entry = [this](int s, int code, int node, int id, u64 addr) {
      if (s == HOME) log.push_back({code, node, id, addr, tb_cycle});
    };
    env.mem[HOME]->on_write = [this](u64 axi_line, bool, u64 cycle) { writes[axi_line].push_back(cycle); };
  }
  ~Watch() {
    env.on_slice_in = nullptr;
    env.on_slice_out = nullptr;
    env.on_log_entry = nullptr;
    env.mem[HOME]->on_write = nullptr;
  }

  std::vector<const Seen*> all(bool out, int channel, const std::function<bool(const Flit&)>& fits,
                               size_t from = 0) const {
    std::vector<const Seen*> found;
    for (size_t i = from; i < seen.size(); ++i)
      if (seen[i].out == out && seen[i].channel == channel && fits(seen[i].flit)) found.push_back(&seen[i]);
    return found;
  }
  u64 first_cycle(bool out, int channel, const std::function<bool(const Flit&)>& fits, size_t from = 0) const {
    auto found = all(out, channel, fits, from);
    return found.empty() ? 0 : found.front()->cycle;
  }
};

struct Expected {
  int code, node, id;
  u64 line;
};

std::string entry_text(int code, int node, int id, u64 addr) {
  std::string name = code == ERR_RSP_UNEXPECTED   ? "RSP_UNEXPECTED"
                     : code == ERR_DAT_UNEXPECTED ? "DAT_UNEXPECTED"
                     : code == ERR_TRK_TIMEOUT    ? "TRK_TIMEOUT"
                                                  : "code " + std::to_string(code);
  return name + " (node " + std::to_string(node) + ", ID " + std::to_string(id) + ", address " + hex(addr) + ")";
}

struct Bench {
  Env& env;
  Watch watch;
  std::map<int, u32> counted;
  bool forward;

  explicit Bench(Env& environment) : env(environment), watch(environment), forward(environment.cfg.dct_en) {}

  // The home's log from entry `from` on holds exactly these entries, and ERR_COUNT agrees
  void expect_entries(size_t from, const std::vector<Expected>& wanted, const std::string& when) {
    if (tb_failed()) return;
    wait_for(env, [&] { return watch.log.size() >= from + wanted.size(); }, 3000);
    env.run(300);
    std::vector<bool> used(watch.log.size(), false);
    for (const Expected& expected : wanted) {
      bool found = false;
      for (size_t i = from; i < watch.log.size() && !found; ++i) {
        const Watch::Entry& entry = watch.log[i];
        if (used[i] || entry.code != expected.code || entry.node != expected.node || entry.id != expected.id ||
            entry.addr != expected.line << LINE_OFS_W)
          continue;
        used[i] = true;
        found = true;
      }
      expect(found, "no " + entry_text(expected.code, expected.node, expected.id, expected.line << LINE_OFS_W) +
                        " logged " + when);
    }
    for (size_t i = from; i < watch.log.size(); ++i) {
      const Watch::Entry& entry = watch.log[i];
      expect(used[i], entry_text(entry.code, entry.node, entry.id, entry.addr) + " logged " + when);
    }
    for (const Expected& expected : wanted) counted[expected.code]++;
    for (int code : {(int)ERR_RSP_UNEXPECTED, (int)ERR_DAT_UNEXPECTED, (int)ERR_TRK_TIMEOUT}) {
      u32 seen = err_count(env, HOME, code);
      expect(seen == counted[code], "ERR_COUNT[" + std::to_string(code) + "] is " + std::to_string(seen) + " " + when +
                                        ", expected " + std::to_string(counted[code]));
    }
  }

  // Every beat of one message that reached the home, in arrival order
  std::vector<const Watch::Seen*> beats_in(int opcode, int src, u64 line, size_t from) const {
    return watch.all(false, CH_DAT, [&](const Flit& flit) {
      return dat_opcode(flit) == opcode && dat_src(flit) == src && dat_line(flit) == line;
    }, from);
  }

  // Data grants of the home to one agent for one line
  std::vector<const Watch::Seen*> grants_out(int target, u64 line, size_t from) const {
    return watch.all(true, CH_DAT, [&](const Flit& flit) {
      return (dat_opcode(flit) == DAT_DATA_ACK || dat_opcode(flit) == DAT_OWN_ACK) && dat_tgt(flit) == target &&
             dat_line(flit) == line;
    }, from);
  }
};

// Byte by byte, naming the first byte that differs and byte 31 (the last of beat 0)
void expect_bytes(const LineData& seen, const LineData& wanted, const std::string& what) {
  int differ = 0;
  int first = -1;
  for (int i = 0; i < LINE_BYTES; ++i)
    if (seen.b[i] != wanted.b[i]) {
      differ++;
      if (first < 0) first = i;
    }
  if (!differ) return;
  tb_fail(what + ": " + std::to_string(differ) + " of " + std::to_string(LINE_BYTES) + " bytes differ, byte " +
          std::to_string(first) + " is " + byte_hex(seen.b[first]) + " where " + byte_hex(wanted.b[first]) +
          " was sent, byte 31 is " + byte_hex(seen.b[31]) + " (" + byte_hex(wanted.b[31]) + " sent); seen " +
          hex_line(seen) + ", sent " + hex_line(wanted));
}

// The two beats of one message, in order and each once
bool whole(const std::vector<const Watch::Seen*>& beats, LineData& data, const std::string& what) {
  if (beats.size() != BEATS) {
    tb_fail(what + ": " + std::to_string(beats.size()) + " beats, expected " + std::to_string(BEATS));
    return false;
  }
  for (int beat = 0; beat < BEATS; ++beat) {
    if (dat_beat(beats[(size_t)beat]->flit) != beat) {
      tb_fail(what + ": beat " + std::to_string(dat_beat(beats[(size_t)beat]->flit)) + " came in place " +
              std::to_string(beat));
      return false;
    }
    get_beat(beats[(size_t)beat]->flit, data, beat);
  }
  return true;
}

LineData memory_of(Env& env, u64 line) {
  LineData data;
  bool poison[2];
  env.mem[HOME]->read_line(line, data, poison);
  expect(!poison[0] && !poison[1], "memory of line " + hex(line) + " is poisoned");
  return data;
}

// Until the home has closed every tracker and memory has had no request for 100 cycles
void wait_written(Env& env) {
  settle(env);
  env.wait_until(
      [&] { return ((env.read_reg(HOME, REG_STATUS) >> STATUS_OPEN_TRACKERS_LSB) & 0x7f) == 0 && env.all_idle(); },
      20000, "the home's trackers to close");
  int quiet = 0;
  env.wait_until(
      [&] {
        bool idle = env.all_idle() && !env.mem[HOME]->address_waiting();
        quiet = idle ? quiet + 1 : 0;
        return quiet >= 100;
      },
      20000, "memory to stay idle");
}

// Every byte differs from the line's present value; agents store 7-bit bytes
LineData new_contents(Env& env, u64 line, u8 salt) {
  LineData data = env.ref.golden(line);
  for (int i = 0; i < LINE_BYTES; ++i) data.b[(size_t)i] = (u8)((data.b[(size_t)i] ^ salt) & 0x7f);
  return data;
}

// RdOwn, then stores to every word, leaving the line Modified
void store_line(Env& env, int id, u64 line, const LineData& data) {
  for (int word = 0; word < LINE_BYTES / 8; ++word) {
    u64 value = 0;
    for (int i = 0; i < 8; ++i) value |= (u64)data.b[(size_t)(8 * word + i)] << (8 * i);
    issue(env, id, OP_STORE, line, 8 * word, value);
  }
  wait_agent(env, id);
  expect_state(env, id, line, ST_M);
}

// A reader's RdShared downgrades the sender, whose DgdWB must feed the grant and memory
void next_writeback(Bench& bench, int sender, int reader, const std::string& after) {
  Env& env = bench.env;
  u64 line = fresh_line(env, HOME);
  LineData data = new_contents(env, line, 0x2a);
  store_line(env, sender, line, data);
  settle(env);
  size_t from = bench.watch.seen.size();
  size_t log_from = bench.watch.log.size();
  issue(env, reader, OP_LOAD, line, 24);
  wait_agent(env, reader);
  wait_written(env);
  if (tb_failed()) return;

  std::string what = "agent " + std::to_string(sender) + "'s DgdWB of line " + hex(line) + " " + after;
  LineData sent;
  if (!whole(bench.beats_in(DAT_DGD_WB, sender, line, from), sent, what)) return;
  expect_bytes(sent, data, what + " (as sent)");
  auto grants = bench.grants_out(reader, line, from);
  if (bench.forward) {
    expect(grants.empty(), "the home sent agent " + std::to_string(reader) + " " + std::to_string(grants.size()) +
                               " grant beats of line " + hex(line) + " after the DgdFwd " + after);
  } else {
    LineData granted;
    if (whole(grants, granted, "DataAck to agent " + std::to_string(reader) + " of line " + hex(line) + " " + after))
      expect_bytes(granted, data, "DataAck to agent " + std::to_string(reader) + " of line " + hex(line) + " " + after);
  }
  expect_bytes(memory_of(env, line), data, "memory of line " + hex(line) + " after " + what);
  expect_state(env, sender, line, ST_S);
  expect_state(env, reader, line, ST_S);
  bench.expect_entries(log_from, {}, "for " + what);
}

// The sender drops a Modified line, and its VictimWB must reach memory
void next_victim(Bench& bench, int sender, const std::string& after) {
  Env& env = bench.env;
  u64 line = fresh_line(env, HOME);
  LineData data = new_contents(env, line, 0x35);
  store_line(env, sender, line, data);
  wait_written(env);
  size_t from = bench.watch.seen.size();
  size_t log_from = bench.watch.log.size();
  issue(env, sender, OP_EVICT, line);
  wait_written(env);
  if (tb_failed()) return;

  std::string what = "agent " + std::to_string(sender) + "'s VictimWB of line " + hex(line) + " " + after;
  LineData sent;
  if (!whole(bench.beats_in(DAT_VICTIM_WB, sender, line, from), sent, what)) return;
  expect_bytes(sent, data, what + " (as sent)");
  expect_bytes(memory_of(env, line), data, "memory of line " + hex(line) + " after " + what);
  expect_state(env, sender, line, ST_I);
  bench.expect_entries(log_from, {}, "for " + what);
}

// A full-line WrIO of the sender, whose IoWrData must reach memory
void next_io_write(Bench& bench, int sender, const std::string& after) {
  Env& env = bench.env;
  u64 line = fresh_line(env, HOME);
  size_t from = bench.watch.seen.size();
  size_t log_from = bench.watch.log.size();
  issue(env, sender, OP_WRIO, line, 0, 0, ~0ULL);
  wait_agent(env, sender);
  wait_written(env);
  if (tb_failed()) return;

  std::string what = "agent " + std::to_string(sender) + "'s IoWrData of line " + hex(line) + " " + after;
  LineData sent;
  if (!whole(bench.beats_in(DAT_IO_WR_DATA, sender, line, from), sent, what)) return;
  expect_bytes(memory_of(env, line), sent, "memory of line " + hex(line) + " after " + what);
  auto done = bench.watch.all(true, CH_RSP, [&](const Flit& flit) {
    return rsp_opcode(flit) == RSP_WR_DONE && rsp_tgt(flit) == sender && rsp_line(flit) == line;
  }, from);
  expect(done.size() == 1, "WrDone to agent " + std::to_string(sender) + " for line " + hex(line) + " sent " +
                               std::to_string(done.size()) + " times");
  bench.expect_entries(log_from, {}, "for " + what);
}

// The sender's next writeback, VictimWB and IoWrData, in the order given (w, v, i)
void next_messages(Bench& bench, int sender, int reader, const std::string& order, const std::string& after) {
  for (char kind : order) {
    if (tb_failed()) return;
    if (kind == 'w') next_writeback(bench, sender, reader, after);
    if (kind == 'v') next_victim(bench, sender, after);
    if (kind == 'i') next_io_write(bench, sender, after);
  }
}

// Agent 6 answers the Dgd (DgdFwd with direct transfer) for agent 14's RdShared with DgdWB beat 0 in cycle n,
// a DgdAck in n+2 and beat 1 in n+5. The DgdWB is its answer, so the DgdAck is logged and dropped. 2,000 cycles
// later its DgdWB for agent 15's RdShared must be taken whole.
void test_beat_state_after_drop(Env& env) {
  Bench bench(env);
  const int owner = 6, first_reader = 14, second_reader = 15;

  // Exact arrival cycles for the stimulus
  int jitter = env.cfg.fabric_jitter;
  env.cfg.fabric_jitter = 0;

  u64 x = fresh_line(env, HOME);
  LineData x_data = new_contents(env, x, 0x2a);
  store_line(env, owner, x, x_data);
  wait_written(env);
  size_t from = bench.watch.seen.size();
  size_t log_from = bench.watch.log.size();

  auto home_beat = [x](int beat) {
    return [x, beat](const Flit& flit) {
      return dat_opcode(flit) == DAT_DGD_WB && dat_line(flit) == x && dat_beat(flit) == beat;
    };
  };
  int first = env.fabric.hold_one(owner, home_node(), CH_DAT, home_beat(0), 0);
  env.fabric.hold_one(owner, home_node(), CH_DAT, home_beat(1), 4);
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 1, 1);
  issue(env, first_reader, OP_LOAD, x, 24);
  if (!wait_for(env, [&] { return env.fabric.held_one(first).taken; }, 3000)) {
    tb_fail("agent 6 never sent its DgdWB of line " + hex(x));
    return;
  }
  int xid = dat_xid(env.fabric.held_one(first).flit);
  u64 sent = env.fabric.held_one(first).sent;
  env.fabric.inject(owner, home_node(), CH_RSP, ack_flit(RSP_DGD_ACK, owner, x, xid), sent + 2);
  wait_agent(env, first_reader);
  wait_written(env);
  if (tb_failed()) return;

  // The stimulus as it reached the home
  u64 beat0 = bench.watch.first_cycle(false, CH_DAT, home_beat(0), from);
  u64 beat1 = bench.watch.first_cycle(false, CH_DAT, home_beat(1), from);
  u64 ack = bench.watch.first_cycle(false, CH_RSP, [&](const Flit& flit) {
    return rsp_opcode(flit) == RSP_DGD_ACK && rsp_src(flit) == owner && rsp_xid(flit) == xid;
  }, from);
  if (!beat0 || !beat1 || !ack || ack != beat0 + 2 || beat1 != beat0 + 5) {
    tb_fail("stimulus not as built: DgdWB beat 0 in at cycle " + std::to_string(beat0) + ", DgdAck at " +
            std::to_string(ack) + ", beat 1 at " + std::to_string(beat1) + " (wanted n, n+2, n+5)");
    return;
  }
  int snoop = bench.forward ? SNP_DGD_FWD : SNP_DGD;
  expect(bench.watch.first_cycle(true, CH_SNP, [&](const Flit& flit) {
    return snp_opcode(flit) == snoop && snp_line(flit) == x;
  }, from) != 0, std::string("the home sent no ") + (bench.forward ? "DgdFwd" : "Dgd") + " for line " + hex(x));

  std::string when = "for agent 6's DgdWB (beat 0 at cycle " + std::to_string(beat0) + ") and DgdAck (cycle " +
                     std::to_string(ack) + ")";
  LineData got;
  if (whole(bench.beats_in(DAT_DGD_WB, owner, x, from), got, "agent 6's DgdWB of line " + hex(x)))
    expect_bytes(got, x_data, "agent 6's DgdWB of line " + hex(x) + " (as sent)");
  auto grants = bench.grants_out(first_reader, x, from);
  if (bench.forward) {
    expect(grants.empty(), "the home sent agent 14 " + std::to_string(grants.size()) + " grant beats of line " +
                               hex(x) + " after the DgdFwd had closed its request " + when);
  } else if (whole(grants, got, "DataAck to agent 14 of line " + hex(x) + " " + when)) {
    expect_bytes(got, x_data, "DataAck to agent 14 of line " + hex(x) + " " + when);
  }
  expect_bytes(memory_of(env, x), x_data, "memory of line " + hex(x) + " " + when);
  expect_state(env, owner, x, ST_S);
  expect_state(env, first_reader, x, ST_S);
  bench.expect_entries(log_from, {{ERR_RSP_UNEXPECTED, owner, xid, x}}, when);
  if (tb_failed()) return;

  env.cfg.fabric_jitter = jitter;
  env.run(2000);

  // A correct DgdWB of agent 6 must now be taken whole
  u64 y = fresh_line(env, HOME);
  LineData y_data = new_contents(env, y, 0x55);
  store_line(env, owner, y, y_data);
  wait_written(env);
  from = bench.watch.seen.size();
  log_from = bench.watch.log.size();
  issue(env, second_reader, OP_LOAD, y, 8);
  wait_agent(env, second_reader);
  wait_written(env);
  if (tb_failed()) return;
  when = "after agent 6's DgdAck between the beats of its earlier DgdWB";
  if (whole(bench.beats_in(DAT_DGD_WB, owner, y, from), got, "agent 6's DgdWB of line " + hex(y)))
    expect_bytes(got, y_data, "agent 6's DgdWB of line " + hex(y) + " (as sent)");
  grants = bench.grants_out(second_reader, y, from);
  if (bench.forward) {
    expect(grants.empty(), "the home sent agent 15 " + std::to_string(grants.size()) + " grant beats of line " +
                               hex(y) + " after the DgdFwd " + when);
  } else if (whole(grants, got, "DataAck to agent 15 of line " + hex(y) + " " + when)) {
    expect_bytes(got, y_data, "DataAck to agent 15 of line " + hex(y) + " " + when);
  }
  expect_bytes(memory_of(env, y), y_data, "memory of line " + hex(y) + " " + when);
  expect_state(env, owner, y, ST_S);
  expect_state(env, second_reader, y, ST_S);
  bench.expect_entries(log_from, {}, "for agent 6's DgdWB of line " + hex(y));

  // Agent 6's other messages, and later traffic on both lines
  next_messages(bench, owner, 16, "vi", when);
  if (tb_failed()) return;
  log_from = bench.watch.log.size();
  issue(env, 20, OP_STORE, x, 40, 0x1122334455667788ULL);
  issue(env, 21, OP_LOAD, y, 56);
  issue(env, 22, OP_RDIO, x);
  wait_written(env);
  issue(env, 23, OP_LOAD, x, 0);
  wait_written(env);
  expect_state(env, 20, x, ST_S);
  expect_state(env, 23, x, ST_S);
  expect_state(env, 6, x, ST_I);
  bench.expect_entries(log_from, {}, "for the later requests of lines " + hex(x) + " and " + hex(y));
}

// Sender's WrIO with its WrPull held, so that beats of our own reach the home before the agent's IoWrData
struct PulledWrite {
  u64 line = 0;
  int xid = -1;
  int txn = 0;
  int hold = -1;
};

bool pull_held(Bench& bench, int sender, PulledWrite& write, int cycles) {
  Env& env = bench.env;
  write.line = fresh_line(env, HOME);
  u64 line = write.line;
  write.hold = env.fabric.hold_one(home_node(), sender, CH_RSP, [line](const Flit& flit) {
    return rsp_opcode(flit) == RSP_WR_PULL && rsp_line(flit) == line;
  }, cycles);
  issue(env, sender, OP_WRIO, line, 0, 0, ~0ULL);
  auto pull = [&](const Flit& flit) {
    return rsp_opcode(flit) == RSP_WR_PULL && rsp_tgt(flit) == sender && rsp_line(flit) == line;
  };
  if (!wait_for(env, [&] { return !bench.watch.all(true, CH_RSP, pull).empty(); }, 3000)) {
    tb_fail("no WrPull to agent " + std::to_string(sender) + " for line " + hex(line));
    return false;
  }
  const Flit& flit = bench.watch.all(true, CH_RSP, pull).front()->flit;
  write.xid = rsp_xid(flit);
  write.txn = (int)flit.get(RSP_TXN_LSB, TXN_W);
  return true;
}

// After a pulled write: the agent's IoWrData is whole in memory and WrDone follows its last beat
void expect_pulled(Bench& bench, int sender, const PulledWrite& write, size_t from, const std::string& when) {
  Env& env = bench.env;
  wait_agent(env, sender);
  wait_written(env);
  if (tb_failed()) return;
  expect(env.fabric.held_one(write.hold).taken,
         "the flit held for the WrIO of line " + hex(write.line) + " never left");
  // Our beats come first, the agent's two beats last
  auto beats = bench.beats_in(DAT_IO_WR_DATA, sender, write.line, from);
  if (beats.size() < BEATS) {
    tb_fail("agent " + std::to_string(sender) + "'s IoWrData of line " + hex(write.line) + " never reached the home");
    return;
  }
  std::vector<const Watch::Seen*> own(beats.end() - BEATS, beats.end());
  LineData sent;
  if (!whole(own, sent, "agent " + std::to_string(sender) + "'s IoWrData of line " + hex(write.line))) return;
  expect_bytes(memory_of(env, write.line), sent, "memory of line " + hex(write.line) + " " + when);
  expect_bytes(memory_of(env, write.line), env.ref.golden(write.line), "memory of line " + hex(write.line) +
                                                                           " against the model " + when);
  auto done = bench.watch.all(true, CH_RSP, [&](const Flit& flit) {
    return rsp_opcode(flit) == RSP_WR_DONE && rsp_tgt(flit) == sender && rsp_line(flit) == write.line;
  }, from);
  expect(done.size() == 1, "WrDone to agent " + std::to_string(sender) + " for line " + hex(write.line) + " sent " +
                               std::to_string(done.size()) + " times " + when);
  if (done.size() == 1)
    expect(done.front()->cycle > own.back()->cycle, "WrDone to agent " + std::to_string(sender) + " left at cycle " +
                                                        std::to_string(done.front()->cycle) +
                                                        ", before its last IoWrData beat came in at cycle " +
                                                        std::to_string(own.back()->cycle) + " " + when);
}

// Another agent's WrIO with its IoWrData held, so that the sender can name its tracker
bool other_write_open(Bench& bench, int requester, PulledWrite& write) {
  Env& env = bench.env;
  write.line = fresh_line(env, HOME);
  u64 line = write.line;
  write.hold = env.fabric.hold_one(requester, home_node(), CH_DAT, [line](const Flit& flit) {
    return dat_opcode(flit) == DAT_IO_WR_DATA && dat_line(flit) == line;
  }, 200);
  issue(env, requester, OP_WRIO, line, 0, 0, ~0ULL);
  auto pull = [&](const Flit& flit) {
    return rsp_opcode(flit) == RSP_WR_PULL && rsp_tgt(flit) == requester && rsp_line(flit) == line;
  };
  if (!wait_for(env, [&] { return !bench.watch.all(true, CH_RSP, pull).empty(); }, 3000)) {
    tb_fail("no WrPull to agent " + std::to_string(requester) + " for line " + hex(line));
    return false;
  }
  const Flit& flit = bench.watch.all(true, CH_RSP, pull).front()->flit;
  write.xid = rsp_xid(flit);
  write.txn = (int)flit.get(RSP_TXN_LSB, TXN_W);
  return true;
}

void send_beats(Env& env, int sender, const std::vector<Flit>& beats) {
  for (const Flit& flit : beats) env.fabric.inject(sender, home_node(), CH_DAT, flit, tb_cycle);
}

// A whole dirty DgdWB naming an idle tracker: both beats dropped and logged
void case_writeback_idle(Bench& bench, int sender, int reader) {
  Env& env = bench.env;
  u64 line = fresh_line(env, HOME);
  size_t log_from = bench.watch.log.size();
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, BEATS, BEATS);
  LineData forged = filled(0x6e);
  send_beats(env, sender, {beat_flit(DAT_DGD_WB, sender, line, IDLE_TRACKER, 0, 0, forged),
                           beat_flit(DAT_DGD_WB, sender, line, IDLE_TRACKER, 0, 1, forged)});
  settle(env);
  const std::string when = "for a DgdWB of agent " + std::to_string(sender) + " naming idle tracker " +
                           std::to_string(IDLE_TRACKER);
  bench.expect_entries(log_from, {{ERR_DAT_UNEXPECTED, sender, DAT_DGD_WB, line},
                                  {ERR_DAT_UNEXPECTED, sender, DAT_DGD_WB, line}},
                       when);
  next_messages(bench, sender, reader, "wvi", "after its DgdWB to an idle tracker");
}

// A whole dirty InvWB naming a WrIO tracker that snooped nobody: both beats dropped and logged
void case_writeback_not_snooped(Bench& bench, int sender, int requester, int reader) {
  Env& env = bench.env;
  PulledWrite write;
  size_t from = bench.watch.seen.size();
  size_t log_from = bench.watch.log.size();
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, BEATS, BEATS);
  if (!other_write_open(bench, requester, write)) return;
  LineData forged = filled(0x5d);
  send_beats(env, sender, {beat_flit(DAT_INV_WB, sender, write.line, write.xid, 0, 0, forged),
                           beat_flit(DAT_INV_WB, sender, write.line, write.xid, 0, 1, forged)});
  expect_pulled(bench, requester, write, from, "after agent " + std::to_string(sender) + "'s InvWB to its tracker");
  bench.expect_entries(log_from, {{ERR_DAT_UNEXPECTED, sender, DAT_INV_WB, write.line},
                                  {ERR_DAT_UNEXPECTED, sender, DAT_INV_WB, write.line}},
                       "for an InvWB of agent " + std::to_string(sender) + " to tracker " + std::to_string(write.xid) +
                           ", which did not snoop it");
  next_messages(bench, sender, reader, "wvi", "after its InvWB to a tracker that did not snoop it");
}

// IoWrData from an agent that did not send the WrIO: both beats dropped and logged
void case_io_not_requester(Bench& bench, int sender, int requester, int reader) {
  Env& env = bench.env;
  PulledWrite write;
  size_t from = bench.watch.seen.size();
  size_t log_from = bench.watch.log.size();
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, BEATS, BEATS);
  if (!other_write_open(bench, requester, write)) return;
  LineData forged = filled(0xdd);
  send_beats(env, sender, {beat_flit(DAT_IO_WR_DATA, sender, write.line, write.xid, write.txn, 0, forged),
                           beat_flit(DAT_IO_WR_DATA, sender, write.line, write.xid, write.txn, 1, forged)});
  expect_pulled(bench, requester, write, from, "after agent " + std::to_string(sender) + "'s IoWrData to its tracker");
  bench.expect_entries(log_from, {{ERR_DAT_UNEXPECTED, sender, DAT_IO_WR_DATA, write.line},
                                  {ERR_DAT_UNEXPECTED, sender, DAT_IO_WR_DATA, write.line}},
                       "for IoWrData of agent " + std::to_string(sender) + " to the WrIO of agent " +
                           std::to_string(requester));
  next_messages(bench, sender, reader, "wvi", "after its IoWrData for another agent's WrIO");
}

// VictimWB beat 0, which ingress stages, then a beat 1 that names an idle tracker and is refused.
// The refused beat ends the message, so the sender's next VictimWB starts at beat 0.
void case_victim_beat1_refused(Bench& bench, int sender, int reader) {
  Env& env = bench.env;
  u64 line = fresh_line(env, HOME);
  size_t log_from = bench.watch.log.size();
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 1, 1);
  LineData forged = filled(0x4c);
  send_beats(env, sender, {beat_flit(DAT_VICTIM_WB, sender, line, 0, 0, 0, forged),
                           beat_flit(DAT_DGD_WB, sender, line, IDLE_TRACKER, 0, 1, forged)});
  settle(env);
  bench.expect_entries(log_from, {{ERR_DAT_UNEXPECTED, sender, DAT_DGD_WB, line}},
                       "for VictimWB beat 0 of agent " + std::to_string(sender) +
                           " followed by a DgdWB beat 1 naming idle tracker " + std::to_string(IDLE_TRACKER));
  expect_bytes(memory_of(env, line), initial_line(line),
               "memory of line " + hex(line) + " after the orphaned VictimWB beat 0");
  next_messages(bench, sender, reader, "vwi", "after its VictimWB beat 0 and a refused beat 1");
}

// IoWrData beat 0 taken into the WrIO's line, then a beat 1 naming an idle tracker. The agent's own IoWrData
// follows as a new message and must be taken whole, beat 0 included.
void case_io_beat1_refused(Bench& bench, int sender, int reader) {
  Env& env = bench.env;
  PulledWrite write;
  size_t from = bench.watch.seen.size();
  size_t log_from = bench.watch.log.size();
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 1, 1);
  if (!pull_held(bench, sender, write, 300)) return;
  LineData forged = filled(0xee);
  send_beats(env, sender, {beat_flit(DAT_IO_WR_DATA, sender, write.line, write.xid, write.txn, 0, forged),
                           beat_flit(DAT_IO_WR_DATA, sender, write.line, IDLE_TRACKER, write.txn, 1, forged)});
  const std::string when = "after IoWrData beat 0 of agent " + std::to_string(sender) + " to tracker " +
                           std::to_string(write.xid) + " and a beat 1 naming idle tracker " +
                           std::to_string(IDLE_TRACKER);
  expect_pulled(bench, sender, write, from, when);
  bench.expect_entries(log_from, {{ERR_DAT_UNEXPECTED, sender, DAT_IO_WR_DATA, write.line}}, when);
  next_messages(bench, sender, reader, "wvi", "after its IoWrData beat 1 was refused");
}

// A lone beat 1 of IoWrData for the sender's own waiting WrIO: out of order, dropped and logged
void case_lone_beat1(Bench& bench, int sender, int reader) {
  Env& env = bench.env;
  PulledWrite write;
  size_t from = bench.watch.seen.size();
  size_t log_from = bench.watch.log.size();
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 1, 1);
  if (!pull_held(bench, sender, write, 300)) return;
  send_beats(env, sender, {beat_flit(DAT_IO_WR_DATA, sender, write.line, write.xid, write.txn, 1, filled(0xd3))});
  const std::string when = "after a lone IoWrData beat 1 of agent " + std::to_string(sender) + " to tracker " +
                           std::to_string(write.xid);
  expect_pulled(bench, sender, write, from, when);
  bench.expect_entries(log_from, {{ERR_DAT_UNEXPECTED, sender, DAT_IO_WR_DATA, write.line}}, when);
  next_messages(bench, sender, reader, "wvi", "after its lone beat 1");
}

// The reader's RdShared of a line the sender holds Modified, with the Dgd (DgdFwd with direct transfer) to the
// sender held, so that beats of our own reach the home ahead of the sender's DgdWB
struct HeldSnoop {
  u64 line = 0;
  LineData data;
  int xid = -1;
  int hold = -1;
  bool invalidate = false;  // the reader sends RdOwn, so the sender gets Inv (InvFwd)
};

void dirty_for_snoop(Bench& bench, int sender, HeldSnoop& snoop) {
  Env& env = bench.env;
  snoop.line = fresh_line(env, HOME);
  snoop.data = new_contents(env, snoop.line, 0x3c);
  store_line(env, sender, snoop.line, snoop.data);
  wait_written(env);
}

bool hold_snoop(Bench& bench, int sender, int reader, HeldSnoop& snoop, int cycles) {
  Env& env = bench.env;
  u64 line = snoop.line;
  int opcode = snoop.invalidate ? (bench.forward ? SNP_INV_FWD : SNP_INV) : (bench.forward ? SNP_DGD_FWD : SNP_DGD);
  snoop.hold = env.fabric.hold_one(home_node(), sender, CH_SNP, [line, opcode](const Flit& flit) {
    return snp_opcode(flit) == opcode && snp_line(flit) == line;
  }, cycles);
  if (snoop.invalidate)
    issue(env, reader, OP_RDOWN, line);
  else
    issue(env, reader, OP_LOAD, line, 16);
  if (!wait_for(env, [&] { return env.fabric.held_one(snoop.hold).taken; }, 3000)) {
    std::string name = snoop.invalidate ? (bench.forward ? "InvFwd" : "Inv") : (bench.forward ? "DgdFwd" : "Dgd");
    tb_fail("no " + name + " to agent " + std::to_string(sender) + " for agent " + std::to_string(reader) + "'s " +
            (snoop.invalidate ? "RdOwn" : "RdShared") + " of line " + hex(line));
    return false;
  }
  snoop.xid = (int)env.fabric.held_one(snoop.hold).flit.get(SNP_XID_LSB, XID_W);
  return true;
}

bool snoop_held(Bench& bench, int sender, int reader, HeldSnoop& snoop, int cycles) {
  dirty_for_snoop(bench, sender, snoop);
  return !tb_failed() && hold_snoop(bench, sender, reader, snoop, cycles);
}

// After a held snoop: the sender's own DgdWB came last and whole, and the reader and memory got its data
void expect_snooped(Bench& bench, int sender, int reader, const HeldSnoop& snoop, size_t from,
                    const std::string& when) {
  Env& env = bench.env;
  wait_agent(env, reader);
  wait_written(env);
  if (tb_failed()) return;
  expect(env.fabric.held_one(snoop.hold).delivered != 0,
         "the snoop held for line " + hex(snoop.line) + " never reached agent " + std::to_string(sender));
  auto beats = bench.beats_in(DAT_DGD_WB, sender, snoop.line, from);
  if (beats.size() < BEATS) {
    tb_fail("agent " + std::to_string(sender) + "'s DgdWB of line " + hex(snoop.line) + " never reached the home " +
            when);
    return;
  }
  std::vector<const Watch::Seen*> own(beats.end() - BEATS, beats.end());
  LineData sent;
  std::string what = "agent " + std::to_string(sender) + "'s DgdWB of line " + hex(snoop.line);
  if (!whole(own, sent, what)) return;
  expect_bytes(sent, snoop.data, what + " (as sent)");
  auto grants = bench.grants_out(reader, snoop.line, from);
  if (bench.forward) {
    expect(grants.empty(), "the home sent agent " + std::to_string(reader) + " " + std::to_string(grants.size()) +
                               " grant beats of line " + hex(snoop.line) + " after the DgdFwd " + when);
  } else {
    LineData granted;
    std::string grant = "DataAck to agent " + std::to_string(reader) + " of line " + hex(snoop.line) + " " + when;
    if (whole(grants, granted, grant)) expect_bytes(granted, snoop.data, grant);
  }
  expect_bytes(memory_of(env, snoop.line), snoop.data, "memory of line " + hex(snoop.line) + " " + when);
  expect_state(env, sender, snoop.line, ST_S);
  expect_state(env, reader, snoop.line, ST_S);
}

// DgdWB beat 0 naming an idle tracker, then a beat 1 naming the tracker that waits for the sender's DgdWB. The
// beat 1 passes its own lookup but has no taken beat 0 ahead of it, so both are dropped and logged, and the
// sender's own DgdWB that follows must be taken whole.
void case_beat1_after_dropped_beat0(Bench& bench, int sender, int reader) {
  Env& env = bench.env;
  HeldSnoop snoop;
  size_t log_from = bench.watch.log.size();
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, BEATS, BEATS);
  if (!snoop_held(bench, sender, reader, snoop, 200)) return;
  size_t from = bench.watch.seen.size();
  LineData forged = filled(0xc6);
  send_beats(env, sender, {beat_flit(DAT_DGD_WB, sender, snoop.line, IDLE_TRACKER, 0, 0, forged),
                           beat_flit(DAT_DGD_WB, sender, snoop.line, snoop.xid, 0, 1, forged)});
  const std::string when = "after DgdWB beat 0 of agent " + std::to_string(sender) + " to idle tracker " +
                           std::to_string(IDLE_TRACKER) + " and a beat 1 to tracker " + std::to_string(snoop.xid);
  expect_snooped(bench, sender, reader, snoop, from, when);
  bench.expect_entries(log_from, {{ERR_DAT_UNEXPECTED, sender, DAT_DGD_WB, snoop.line},
                                  {ERR_DAT_UNEXPECTED, sender, DAT_DGD_WB, snoop.line}},
                       when);
  next_messages(bench, sender, reader, "wvi", "after a beat 1 behind its dropped beat 0");
}

// IoWrData beat 0 taken into the sender's own WrIO line, whose beat 1 never comes. A DgdWB follows, its beat 0
// out of order and its beat 1 naming the tracker that waits for the sender's writeback. That beat 1 arrives in
// order but belongs to another message than the taken beat 0, so both DgdWB beats are dropped and logged. The
// held Dgd and WrPull then let the sender's own DgdWB and IoWrData through, and both must be taken whole.
void case_beat1_of_other_message(Bench& bench, int sender, int reader) {
  Env& env = bench.env;
  HeldSnoop snoop;
  PulledWrite write;
  size_t log_from = bench.watch.log.size();
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, BEATS, BEATS);
  if (!snoop_held(bench, sender, reader, snoop, 300)) return;
  if (!pull_held(bench, sender, write, 500)) return;
  size_t from = bench.watch.seen.size();
  LineData forged = filled(0xa7);
  send_beats(env, sender, {beat_flit(DAT_IO_WR_DATA, sender, write.line, write.xid, write.txn, 0, forged),
                           beat_flit(DAT_DGD_WB, sender, snoop.line, snoop.xid, 0, 0, forged),
                           beat_flit(DAT_DGD_WB, sender, snoop.line, snoop.xid, 0, 1, forged)});
  const std::string when = "after IoWrData beat 0 of agent " + std::to_string(sender) + " to tracker " +
                           std::to_string(write.xid) + " and a DgdWB to tracker " + std::to_string(snoop.xid);
  expect_snooped(bench, sender, reader, snoop, from, when);
  expect_pulled(bench, sender, write, from, when);
  bench.expect_entries(log_from, {{ERR_DAT_UNEXPECTED, sender, DAT_DGD_WB, snoop.line},
                                  {ERR_DAT_UNEXPECTED, sender, DAT_DGD_WB, snoop.line}},
                       when);
  next_messages(bench, sender, reader, "wvi", "after a DgdWB behind its IoWrData beat 0");
}

// The sender holds a line Modified and sends a partial WrIO of it, so that one tracker waits for both its
// IoWrData and its InvWB under one XID. IoWrData beat 0 is taken, and a beat 1 with that XID and the InvWB
// opcode follows, which passes its own lookup but must be dropped. The held Inv and WrPull then let the
// sender's own InvWB and IoWrData through, and memory must hold the IoWrData's bytes under the mask and the
// sender's dirty bytes elsewhere.
void case_beat1_of_other_opcode(Bench& bench, int sender, int reader) {
  Env& env = bench.env;
  const u64 mask = 0x00ff00ff00ff00ffULL;
  u64 line = fresh_line(env, HOME);
  LineData dirty = new_contents(env, line, 0x47);
  size_t log_from = bench.watch.log.size();
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 1, 1);
  store_line(env, sender, line, dirty);
  wait_written(env);
  if (tb_failed()) return;

  int inv = env.fabric.hold_one(home_node(), sender, CH_SNP, [line](const Flit& flit) {
    return snp_opcode(flit) == SNP_INV && snp_line(flit) == line;
  }, 300);
  int pull = env.fabric.hold_one(home_node(), sender, CH_RSP, [line](const Flit& flit) {
    return rsp_opcode(flit) == RSP_WR_PULL && rsp_line(flit) == line;
  }, 500);
  issue(env, sender, OP_WRIO, line, 0, 0, mask);
  if (!wait_for(env, [&] { return env.fabric.held_one(inv).taken && env.fabric.held_one(pull).taken; }, 3000)) {
    tb_fail("no Inv and WrPull to agent " + std::to_string(sender) + " for its WrIO of line " + hex(line) +
            ", which it holds Modified");
    return;
  }
  const Flit& pulled = env.fabric.held_one(pull).flit;
  int xid = rsp_xid(pulled);
  int txn = (int)pulled.get(RSP_TXN_LSB, TXN_W);
  int snoop_xid = (int)env.fabric.held_one(inv).flit.get(SNP_XID_LSB, XID_W);
  if (snoop_xid != xid) {
    tb_fail("case not built: the Inv of agent " + std::to_string(sender) + "'s WrIO names XID " +
            std::to_string(snoop_xid) + " and its WrPull " + std::to_string(xid));
    return;
  }
  size_t from = bench.watch.seen.size();
  LineData forged = filled(0x95);
  send_beats(env, sender, {beat_flit(DAT_IO_WR_DATA, sender, line, xid, txn, 0, forged),
                           beat_flit(DAT_INV_WB, sender, line, xid, 0, 1, forged)});
  wait_agent(env, sender);
  wait_written(env);
  if (tb_failed()) return;

  const std::string when = "after IoWrData beat 0 of agent " + std::to_string(sender) + " to tracker " +
                           std::to_string(xid) + " and an InvWB beat 1 to the same tracker";
  expect(env.fabric.held_one(inv).delivered && env.fabric.held_one(pull).delivered,
         "the Inv or WrPull held for line " + hex(line) + " never reached agent " + std::to_string(sender));
  LineData owner_sent, io_sent;
  auto writeback = bench.beats_in(DAT_INV_WB, sender, line, from);
  auto io = bench.beats_in(DAT_IO_WR_DATA, sender, line, from);
  if (writeback.size() < BEATS || io.size() < BEATS) {
    tb_fail("agent " + std::to_string(sender) + "'s InvWB or IoWrData of line " + hex(line) +
            " never reached the home " + when);
    return;
  }
  std::string what = "agent " + std::to_string(sender) + "'s InvWB of line " + hex(line);
  std::vector<const Watch::Seen*> own_writeback(writeback.end() - BEATS, writeback.end());
  std::vector<const Watch::Seen*> own_io(io.end() - BEATS, io.end());
  if (!whole(own_writeback, owner_sent, what)) return;
  expect_bytes(owner_sent, dirty, what + " (as sent)");
  if (!whole(own_io, io_sent, "agent " + std::to_string(sender) + "'s IoWrData")) return;
  LineData merged;
  for (int i = 0; i < LINE_BYTES; ++i)
    merged.b[(size_t)i] = ((mask >> i) & 1) ? io_sent.b[(size_t)i] : dirty.b[(size_t)i];
  expect_bytes(memory_of(env, line), merged, "memory of line " + hex(line) + " " + when);
  expect_bytes(memory_of(env, line), env.ref.golden(line), "memory of line " + hex(line) + " against the model " +
                                                               when);
  auto done = bench.watch.all(true, CH_RSP, [&](const Flit& flit) {
    return rsp_opcode(flit) == RSP_WR_DONE && rsp_tgt(flit) == sender && rsp_line(flit) == line;
  }, from);
  expect(done.size() == 1, "WrDone to agent " + std::to_string(sender) + " for line " + hex(line) + " sent " +
                               std::to_string(done.size()) + " times " + when);
  expect_state(env, sender, line, ST_I);
  bench.expect_entries(log_from, {{ERR_DAT_UNEXPECTED, sender, DAT_INV_WB, line}}, when);
  next_messages(bench, sender, reader, "wvi", "after an InvWB beat 1 behind its IoWrData beat 0");
}

// What follows the ended writeback in each case
struct Ending {
  bool invalidate = false;  // RdOwn, answered with InvWB
  bool clean = false;       // the sender holds the first line Exclusive, so its own writeback is header-only
  bool ack = false;         // an InvAck or DgdAck for the first tracker comes between the ending beat and the resend
};

// The first tracker never closes, so its TRK_TIMEOUT has to come well inside the agents' request bound
const u32 PROGRESS_LIMIT = 4000;

// Two readers snoop the sender for two lines. A writeback beat 0 for the first tracker is taken, and a beat 1 of
// the same opcode naming the second tracker follows and is dropped, which ends the first writeback. That
// writeback stays the first tracker's answer, so the sender's own writeback to it (and the ack before it, when
// asked for) is logged and dropped, and the tracker grants nothing, writes nothing and logs TRK_TIMEOUT. The
// second tracker takes the sender's own writeback as usual. The home is reset at the end, because nothing else
// closes the first tracker.
void case_ended_writeback(Bench& bench, int sender, int first_reader, int second_reader, const Ending& ending) {
  Env& env = bench.env;
  if (env.mirror_active[HOME]) {
    tb_fail("case not built: mirroring is on at slice 0, and the reset at the end needs it off (+mirror_on=0)");
    return;
  }
  env.cfg.progress_timeout = (int)PROGRESS_LIMIT;
  env.write_reg(HOME, REG_PROGRESS_TIMEOUT, PROGRESS_LIMIT);

  // Sender's copies
  const bool forward = bench.forward;
  const int wb = ending.invalidate ? DAT_INV_WB : DAT_DGD_WB;
  const std::string wb_name = ending.invalidate ? "InvWB" : "DgdWB";
  const int first_own = ending.clean || (forward && ending.invalidate) ? 1 : BEATS;
  const int second_own = forward && ending.invalidate ? 1 : BEATS;
  HeldSnoop first, second;
  first.invalidate = second.invalidate = ending.invalidate;
  if (ending.clean) {
    first.line = fresh_line(env, HOME);
    issue(env, sender, OP_RDOWN, first.line);
    wait_agent(env, sender);
    expect_state(env, sender, first.line, ST_E);
  } else {
    dirty_for_snoop(bench, sender, first);
  }
  dirty_for_snoop(bench, sender, second);
  wait_written(env);
  if (tb_failed()) return;
  const LineData first_memory = memory_of(env, first.line);

  // Both snoops held, then our two beats
  size_t from = bench.watch.seen.size();
  size_t log_from = bench.watch.log.size();
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, 1 + first_own, 1 + first_own);
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, ending.ack, ending.ack);
  env.ref.expect_error(HOME, ERR_TRK_TIMEOUT, 1, 1);
  if (!hold_snoop(bench, sender, first_reader, first, 300) || !hold_snoop(bench, sender, second_reader, second, 300))
    return;
  if (first.xid == second.xid) {
    tb_fail("case not built: both snoops of agent " + std::to_string(sender) + " name tracker " +
            std::to_string(first.xid));
    return;
  }
  send_beats(env, sender, {beat_flit(wb, sender, first.line, first.xid, 0, 0, filled(0xb4)),
                           beat_flit(wb, sender, second.line, second.xid, 0, 1, filled(0xe1))});
  auto ending_beat = [&](const Flit& flit) {
    return dat_opcode(flit) == wb && dat_src(flit) == sender && dat_line(flit) == second.line && dat_beat(flit) == 1;
  };
  auto ack_in = [&](const Flit& flit) {
    return rsp_src(flit) == sender && rsp_xid(flit) == first.xid && rsp_line(flit) == first.line;
  };
  if (ending.ack) {
    if (!wait_for(env, [&] { return bench.watch.first_cycle(false, CH_DAT, ending_beat, from) != 0; }, 1000)) {
      tb_fail("case not built: the " + wb_name + " beat 1 to tracker " + std::to_string(second.xid) +
              " never reached the home");
      return;
    }
    int ack_opcode = ending.invalidate ? RSP_INV_ACK : RSP_DGD_ACK;
    env.fabric.inject(sender, home_node(), CH_RSP, ack_flit(ack_opcode, sender, first.line, first.xid), tb_cycle);
  }

  // Until the sender's own writebacks are in and the second reader is served
  auto first_flits = [&] { return bench.beats_in(wb, sender, first.line, from); };
  auto second_flits = [&] { return bench.beats_in(wb, sender, second.line, from); };
  if (!wait_for(env, [&] {
        return first_flits().size() >= (size_t)(1 + first_own) && second_flits().size() >= (size_t)(1 + second_own);
      }, 3000)) {
    tb_fail("agent " + std::to_string(sender) + "'s own " + wb_name + "s of lines " + hex(first.line) + " and " +
            hex(second.line) + " never reached the home");
    return;
  }
  wait_agent(env, second_reader);
  if (forward) wait_agent(env, first_reader);
  if (tb_failed()) return;

  // The stimulus as it reached the home
  u64 started = first_flits().front()->cycle;
  u64 ended = bench.watch.first_cycle(false, CH_DAT, ending_beat, from);
  u64 acked = ending.ack ? bench.watch.first_cycle(false, CH_RSP, ack_in, from) : ended;
  u64 resent = first_flits()[1]->cycle;
  if (!(started < ended && ended <= acked && acked < resent)) {
    tb_fail("case not built: " + wb_name + " beat 0 to tracker " + std::to_string(first.xid) + " in at cycle " +
            std::to_string(started) + ", beat 1 to tracker " + std::to_string(second.xid) + " at " +
            std::to_string(ended) + (ending.ack ? ", ack at " + std::to_string(acked) : std::string()) +
            ", own writeback at " + std::to_string(resent));
    return;
  }
  u64 requested = bench.watch.first_cycle(false, CH_REQ, [&](const Flit& flit) {
    return (int)flit.get(REQ_SRC_LSB, NODE_W) == first_reader &&
           flit.get(REQ_ADDR_LSB, ADDR_W) >> LINE_OFS_W == first.line;
  }, from);
  if (!requested) {
    tb_fail("agent " + std::to_string(first_reader) + "'s request of line " + hex(first.line) +
            " was not seen at the home");
    return;
  }

  std::string when = "after " + wb_name + " beat 0 of agent " + std::to_string(sender) + " to tracker " +
                     std::to_string(first.xid) + " (cycle " + std::to_string(started) + ") and a beat 1 to tracker " +
                     std::to_string(second.xid) + " (cycle " + std::to_string(ended) + ")";
  auto timed_out = [&] {
    for (size_t i = log_from; i < bench.watch.log.size(); ++i)
      if (bench.watch.log[i].code == ERR_TRK_TIMEOUT) return true;
    return false;
  };
  // The timer may restart on the tracker's last flit, so the bound counts from there
  u64 deadline = first_flits().back()->cycle + PROGRESS_LIMIT + 1000;
  wait_for(env, timed_out, deadline > tb_cycle ? deadline - tb_cycle : 0);

  // Log, from the ending beat on
  std::vector<Expected> wanted = {{ERR_DAT_UNEXPECTED, sender, wb, second.line}};
  if (ending.ack) wanted.push_back({ERR_RSP_UNEXPECTED, sender, first.xid, first.line});
  for (int flit = 0; flit < first_own; ++flit) wanted.push_back({ERR_DAT_UNEXPECTED, sender, wb, first.line});
  wanted.push_back({ERR_TRK_TIMEOUT, first_reader, first.xid, first.line});
  bench.expect_entries(log_from, wanted, when);
  for (size_t i = log_from; i < bench.watch.log.size(); ++i) {
    const Watch::Entry& entry = bench.watch.log[i];
    if (entry.code != ERR_TRK_TIMEOUT) continue;
    expect(entry.cycle >= requested + PROGRESS_LIMIT,
           "TRK_TIMEOUT read out at cycle " + std::to_string(entry.cycle) + ", less than PROGRESS_TIMEOUT (" +
               std::to_string(PROGRESS_LIMIT) + ") after agent " + std::to_string(first_reader) +
               "'s request reached the home at " + std::to_string(requested));
    expect(entry.cycle <= deadline, "TRK_TIMEOUT read out at cycle " + std::to_string(entry.cycle) +
                                        ", after the window that ends at " + std::to_string(deadline));
  }
  if (tb_failed()) return;

  // First tracker: no grant, no write, still open
  auto grants = bench.grants_out(first_reader, first.line, from);
  expect(grants.empty(), "the home sent agent " + std::to_string(first_reader) + " " +
                             std::to_string(grants.size()) + " grant beats of line " + hex(first.line) +
                             " by cycle " + std::to_string(tb_cycle) + " " + when);
  auto written = bench.watch.writes.find(first.line);
  if (written != bench.watch.writes.end())
    tb_fail("memory of line " + hex(first.line) + " written " + std::to_string(written->second.size()) +
            " times, first at cycle " + std::to_string(written->second.front()) + ", " + when);
  expect_bytes(memory_of(env, first.line), first_memory, "memory of line " + hex(first.line) + " " + when);
  int open = (int)((env.read_reg(HOME, REG_STATUS) >> STATUS_OPEN_TRACKERS_LSB) & 0x7f);
  expect(open == 1, "STATUS.OPEN_TRACKERS is " + std::to_string(open) + " at cycle " + std::to_string(tb_cycle) +
                        ", expected 1 (tracker " + std::to_string(first.xid) + ") " + when);

  // Second tracker: the sender's own writeback
  auto own = second_flits();
  own.erase(own.begin(), own.end() - second_own);
  std::string what = "agent " + std::to_string(sender) + "'s " + wb_name + " of line " + hex(second.line);
  LineData sent;
  if (second_own == BEATS) {
    if (!whole(own, sent, what)) return;
    expect_bytes(sent, second.data, what + " (as sent)");
  }
  grants = bench.grants_out(second_reader, second.line, from);
  if (forward) {
    expect(grants.empty(), "the home sent agent " + std::to_string(second_reader) + " " +
                               std::to_string(grants.size()) + " grant beats of line " + hex(second.line) +
                               " after the forward " + when);
  } else {
    LineData granted;
    std::string grant = (ending.invalidate ? "OwnAck" : "DataAck") + std::string(" to agent ") +
                        std::to_string(second_reader) + " of line " + hex(second.line) + " " + when;
    if (whole(grants, granted, grant)) expect_bytes(granted, second.data, grant);
  }
  if (ending.invalidate) {
    expect_state(env, sender, second.line, ST_I);
    int held = agent(env, second_reader).state(second.line);
    expect(held == ST_E || held == ST_M, "agent " + std::to_string(second_reader) + " holds line " +
                                             hex(second.line) + " in " + state_name(held) + " after its RdOwn");
  } else {
    expect_bytes(memory_of(env, second.line), second.data, "memory of line " + hex(second.line) + " " + when);
    expect_state(env, sender, second.line, ST_S);
    expect_state(env, second_reader, second.line, ST_S);
  }
  if (tb_failed()) return;

  env.reset_slice(HOME, 20, false);
}

// Beats dropped for other reasons than the order, each followed by the same agent's next messages.
// +case=N runs one case alone.
void test_beat_state_dropped_beats(Env& env) {
  Bench bench(env);
  int only = env.cfg.get_int("case", -1);
  std::vector<std::function<void()>> cases = {
      [&] { case_writeback_idle(bench, 8, 16); },
      [&] { case_writeback_not_snooped(bench, 9, 25, 17); },
      [&] { case_io_not_requester(bench, 10, 26, 18); },
      [&] { case_victim_beat1_refused(bench, 11, 19); },
      [&] { case_io_beat1_refused(bench, 12, 20); },
      [&] { case_lone_beat1(bench, 13, 21); },
      [&] { case_beat1_after_dropped_beat0(bench, 2, 27); },
      [&] { case_beat1_of_other_message(bench, 3, 28); },
      [&] { case_beat1_of_other_opcode(bench, 4, 29); },
  };
  for (size_t index = 0; index < cases.size() && !tb_failed(); ++index) {
    if (only >= 0 && (size_t)only != index) continue;
    tb_trace("beat order case %zu", index);
    cases[index]();
  }
}

// Each case runs alone, because the first tracker never closes and the home is reset after it
void test_beat_state_other_xid(Env& env) {
  Bench bench(env);
  case_ended_writeback(bench, 5, 30, 31, Ending());
}

void test_beat_state_ended_hdr(Env& env) {
  Bench bench(env);
  Ending ending;
  ending.clean = true;
  case_ended_writeback(bench, 5, 30, 31, ending);
}

void test_beat_state_ended_inv(Env& env) {
  Bench bench(env);
  Ending ending;
  ending.invalidate = true;
  case_ended_writeback(bench, 5, 30, 31, ending);
}

void test_beat_state_ended_twice(Env& env) {
  Bench bench(env);
  Ending ending;
  ending.ack = true;
  case_ended_writeback(bench, 5, 30, 31, ending);
}

}  // namespace

void add_beat_order_tests(std::map<std::string, std::function<void(Env&)>>& table) {
  table["beat_state_after_drop"] = test_beat_state_after_drop;
  table["beat_state_dropped_beats"] = test_beat_state_dropped_beats;
  table["beat_state_other_xid"] = test_beat_state_other_xid;
  table["beat_state_ended_hdr"] = test_beat_state_ended_hdr;
  table["beat_state_ended_inv"] = test_beat_state_ended_inv;
  table["beat_state_ended_twice"] = test_beat_state_ended_twice;
}
