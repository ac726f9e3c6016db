// Snoop answers, CompAck and data from the wrong agent, held back by the fabric while a rogue agent answers
#include "tests.h"

namespace {

const int HOME = 0;

int home_node() { return node_of(HOME); }

int xid_of(int channel, const Flit& flit) {
  if (channel == CH_SNP) return (int)flit.get(SNP_XID_LSB, XID_W);
  if (channel == CH_RSP) return (int)flit.get(RSP_XID_LSB, XID_W);
  return (int)flit.get(DAT_XID_LSB, XID_W);
}

bool snoops(const Flit& flit, int agent_id) { return (flit.get(SNP_VEC_LSB, AGENTS) >> agent_id) & 1; }

Flit rsp_flit(int opcode, int src, u64 line, int xid, int txn = 0) {
  Flit flit;
  flit.set(RSP_OPC_LSB, RSP_OPC_W, (u64)opcode);
  flit.set(RSP_SRC_LSB, NODE_W, (u64)src);
  flit.set(RSP_TGT_LSB, NODE_W, (u64)home_node());
  flit.set(RSP_TXN_LSB, TXN_W, (u64)txn);
  flit.set(RSP_XID_LSB, XID_W, (u64)xid);
  flit.set(RSP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  return flit;
}

Flit dat_flit(int opcode, int src, u64 line, int xid, int txn, int state, int beat, const LineData& data) {
  Flit flit;
  flit.set(DAT_OPC_LSB, DAT_OPC_W, (u64)opcode);
  flit.set(DAT_SRC_LSB, NODE_W, (u64)src);
  flit.set(DAT_TGT_LSB, NODE_W, (u64)home_node());
  flit.set(DAT_TXN_LSB, TXN_W, (u64)txn);
  flit.set(DAT_XID_LSB, XID_W, (u64)xid);
  flit.set(DAT_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  flit.set(DAT_STATE_LSB, DAT_STATE_W, (u64)state);
  flit.set(DAT_BEAT_LSB, 1, (u64)beat);
  put_beat(flit, data, beat);
  return flit;
}

LineData filled(u8 value) {
  LineData data;
  data.b.fill(value);
  return data;
}

// Flits at the home's ports and its log entries, in the order seen
struct Ports {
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

  explicit Ports(Env& environment) : env(environment) {
    env.on_slice_in = [this](int s, int channel, const Flit& flit) {
      if (s == HOME) seen.push_back({tb_cycle, false, channel, flit});
    };
    env.on_slice_out = [this](int s, int channel, const Flit& flit) {
      if (s == HOME) seen.push_back({tb_cycle, true, channel, flit});
    };
    env.on_log_entry = [this](int s, int code, int node, int id, u64 addr) {
      if (s == HOME) log.push_back({code, node, id, addr});
    };
  }
  ~Ports() {
    env.on_slice_in = nullptr;
    env.on_slice_out = nullptr;
    env.on_log_entry = nullptr;
  }

  // First flit of a channel and opcode that fits, or none
  const Seen* first(bool out, int channel, int opcode, const std::function<bool(const Flit&)>& fits) const {
    for (const Seen& each : seen)
      if (each.out == out && each.channel == channel && opcode_of(channel, each.flit) == opcode && fits(each.flit))
        return &each;
    return nullptr;
  }
  u64 cycle(bool out, int channel, int opcode, const std::function<bool(const Flit&)>& fits) const {
    const Seen* found = first(out, channel, opcode, fits);
    return found ? found->cycle : 0;
  }
  int logged(int code) const {
    int count = 0;
    for (const Entry& entry : log) count += entry.code == code;
    return count;
  }
};

// Exactly count log entries of the code, each naming the sender and the line, with an ID from the list, and
// the same count in ERR_COUNT
void expect_logged(Env& env, Ports& ports, int code, int node, u64 line, int count, const std::vector<int>& ids) {
  if (tb_failed()) return;
  wait_for(env, [&] { return ports.logged(code) >= count; }, 3000);
  env.run(200);
  std::string what = std::string(code == ERR_RSP_UNEXPECTED ? "RSP_UNEXPECTED" : "DAT_UNEXPECTED") + " of node " +
                     std::to_string(node);
  expect(ports.logged(code) == count, std::to_string(ports.logged(code)) + " log entries of code " +
                                          std::to_string(code) + ", expected " + std::to_string(count) + " " + what);
  for (const Ports::Entry& entry : ports.log) {
    if (entry.code != code) continue;
    expect(entry.node == node, what + " logged with node " + std::to_string(entry.node));
    expect(entry.addr == line << LINE_OFS_W, what + " logged with address " + hex(entry.addr) + ", the flit's is " +
                                                 hex(line << LINE_OFS_W));
    bool listed = false;
    for (int id : ids) listed = listed || entry.id == id;
    expect(listed, what + " logged with ID " + std::to_string(entry.id));
  }
  u32 counted = err_count(env, HOME, code);
  expect(counted == (u32)count, "ERR_COUNT[" + std::to_string(code) + "] is " + std::to_string(counted) + ", expected " +
                                    std::to_string(count));
}

// An answer that must wait for the held one: the first must leave after the second has come in
void expect_after(u64 answer, u64 held_in, const std::string& answer_name, const std::string& held_name) {
  if (tb_failed()) return;
  expect(held_in != 0, held_name + " never reached the home");
  expect(answer != 0, answer_name + " never left the home");
  expect(answer > held_in, answer_name + " left at cycle " + std::to_string(answer) + ", before " + held_name +
                               " came in at cycle " + std::to_string(held_in));
}

// Waits for the held flit to be sent, and fails the test when it is not
bool wait_held(Env& env, int hold, const std::string& what) {
  if (wait_for(env, [&] { return env.fabric.held_one(hold).taken; }, 3000)) return true;
  tb_fail(what + " was never sent");
  return false;
}

// Agent 1 holds the line Shared and its Inv for agent 2's RdOwn is held, while agent 9 answers it
void test_wrong_snoop_src(Env& env) {
  Ports ports(env);
  u64 line = fresh_line(env, HOME);
  issue(env, 1, OP_LOAD, line);
  settle(env);

  int hold = env.fabric.hold_one(home_node(), 1, CH_SNP, [line](const Flit& flit) {
    return opcode_of(CH_SNP, flit) == SNP_INV && line_of(CH_SNP, flit) == line;
  }, 300);
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 1, 1);
  issue(env, 2, OP_RDOWN, line);
  if (!wait_held(env, hold, "the Inv to agent 1")) return;
  int xid = xid_of(CH_SNP, env.fabric.held_one(hold).flit);
  env.fabric.inject(9, home_node(), CH_RSP, rsp_flit(RSP_INV_ACK, 9, line, xid), tb_cycle);
  wait_agent(env, 2, 5000);
  settle(env);

  u64 real = ports.cycle(false, CH_RSP, RSP_INV_ACK, [&](const Flit& flit) {
    return src_of(CH_RSP, flit) == 1 && xid_of(CH_RSP, flit) == xid;
  });
  u64 rogue = ports.cycle(false, CH_RSP, RSP_INV_ACK, [&](const Flit& flit) { return src_of(CH_RSP, flit) == 9; });
  u64 grant = ports.cycle(true, CH_DAT, DAT_OWN_ACK, [&](const Flit& flit) {
    return tgt_of(CH_DAT, flit) == 2 && line_of(CH_DAT, flit) == line;
  });
  expect_after(real, rogue, "agent 1's InvAck", "agent 9's InvAck");
  expect_after(grant, real, "OwnAck to agent 2", "agent 1's InvAck");
  expect_state(env, 2, line, ST_E);
  expect_state(env, 1, line, ST_I);
  expect_logged(env, ports, ERR_RSP_UNEXPECTED, 9, line, 1, {RSP_INV_ACK, xid});
}

// An SF eviction's Inv to the victim's holder is held, and agent 25 answers it. A RdOwn of the victim
// line must park until the holder's InvAck has ended the eviction.
void test_evict_wrong_src(Env& env) {
  Ports ports(env);
  int set = 9 % env.sf_sets;
  std::vector<u64> lines;
  for (int i = 0; i <= SF_WAYS; ++i) lines.push_back(env.line_in_set(HOME, set, i));
  for (int i = 0; i < SF_WAYS; ++i) issue(env, i, OP_LOAD, lines[(size_t)i]);
  settle(env);

  int hold = env.fabric.hold_one(home_node(), -1, CH_SNP, [](const Flit& flit) {
    return opcode_of(CH_SNP, flit) == SNP_INV && xid_of(CH_SNP, flit) >= EVICT_XID_BASE;
  }, 300);
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 1, 1);
  issue(env, 20, OP_LOAD, lines[SF_WAYS]);
  if (!wait_held(env, hold, "the eviction's Inv")) return;
  const Fabric::Hold& held = env.fabric.held_one(hold);
  int holder = held.to;
  int entry = xid_of(CH_SNP, held.flit);
  u64 victim = line_of(CH_SNP, held.flit);
  env.fabric.inject(25, home_node(), CH_RSP, rsp_flit(RSP_INV_ACK, 25, victim, entry), tb_cycle);
  auto from_rogue = [](const Flit& flit) { return src_of(CH_RSP, flit) == 25; };
  if (!wait_for(env, [&] { return ports.cycle(false, CH_RSP, RSP_INV_ACK, from_rogue) != 0; }, 500)) {
    tb_fail("agent 25's InvAck never reached the home");
    return;
  }
  env.run(20);
  issue(env, 21, OP_RDOWN, victim);
  wait_agent(env, 21, 5000);
  wait_agent(env, 20, 5000);
  settle(env);

  u64 real = ports.cycle(false, CH_RSP, RSP_INV_ACK, [&](const Flit& flit) {
    return src_of(CH_RSP, flit) == holder && xid_of(CH_RSP, flit) == entry;
  });
  u64 grant = ports.cycle(true, CH_DAT, DAT_OWN_ACK, [&](const Flit& flit) {
    return tgt_of(CH_DAT, flit) == 21 && line_of(CH_DAT, flit) == victim;
  });
  expect_after(grant, real, "OwnAck of the victim line to agent 21",
               "the InvAck of holder " + std::to_string(holder) + " to eviction entry " + std::to_string(entry));
  expect_state(env, 21, victim, ST_E);
  expect_state(env, holder, victim, ST_I);
  expect_state(env, 20, lines[SF_WAYS], ST_S);
  expect_logged(env, ports, ERR_RSP_UNEXPECTED, 25, victim, 1, {RSP_INV_ACK, entry});
  env.cov.require("snoop.back_invalidate");
}

// Agent 1's OwnAck is held and agent 7 sends its CompAck. The line stays Busy, so agent 2's RdOwn
// snoops agent 1 only once agent 1's own CompAck is in.
void test_comp_ack_wrong_src(Env& env) {
  Ports ports(env);
  u64 line = fresh_line(env, HOME);
  int hold = env.fabric.hold_one(home_node(), 1, CH_DAT, [line](const Flit& flit) {
    return opcode_of(CH_DAT, flit) == DAT_OWN_ACK && line_of(CH_DAT, flit) == line;
  }, 300);
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 1, 1);
  issue(env, 1, OP_RDOWN, line);
  if (!wait_held(env, hold, "the OwnAck to agent 1")) return;
  const Flit grant = env.fabric.held_one(hold).flit;
  int xid = xid_of(CH_DAT, grant);
  int txn = (int)grant.get(DAT_TXN_LSB, TXN_W);
  env.fabric.inject(7, home_node(), CH_RSP, rsp_flit(RSP_COMP_ACK, 7, line, xid, txn), tb_cycle);
  auto from_rogue = [](const Flit& flit) { return src_of(CH_RSP, flit) == 7; };
  if (!wait_for(env, [&] { return ports.cycle(false, CH_RSP, RSP_COMP_ACK, from_rogue) != 0; }, 500)) {
    tb_fail("agent 7's CompAck never reached the home");
    return;
  }
  env.run(20);
  issue(env, 2, OP_RDOWN, line);
  wait_agent(env, 1, 5000);
  wait_agent(env, 2, 5000);
  settle(env);

  u64 real = ports.cycle(false, CH_RSP, RSP_COMP_ACK, [&](const Flit& flit) {
    return src_of(CH_RSP, flit) == 1 && xid_of(CH_RSP, flit) == xid;
  });
  u64 snoop = 0;
  for (int opcode : {SNP_INV, SNP_INV_FWD}) {
    u64 at = ports.cycle(true, CH_SNP, opcode, [&](const Flit& flit) {
      return snoops(flit, 1) && line_of(CH_SNP, flit) == line;
    });
    if (at && (!snoop || at < snoop)) snoop = at;
  }
  expect_after(snoop, real, "the snoop of agent 1 for agent 2's RdOwn", "agent 1's CompAck");
  expect_state(env, 2, line, ST_E);
  expect_state(env, 1, line, ST_I);
  expect_logged(env, ports, ERR_RSP_UNEXPECTED, 7, line, 1, {RSP_COMP_ACK, xid});
}

// Agent 3 holds the line Modified and its Dgd (DgdFwd with direct transfer) is held, while agent 11
// sends a dirty DgdWB of 0xEE. Memory and agent 4's grant must get agent 3's data.
void test_owner_wb_wrong_src(Env& env) {
  Ports ports(env);
  u64 line = fresh_line(env, HOME);
  issue(env, 3, OP_STORE, line, 8, 0x3131313131313131ULL);
  settle(env);

  env.mem[HOME]->on_write = [&env, line](u64 axi_line, bool, u64) {
    if (axi_line != line) return;
    LineData data;
    bool poison[2];
    env.mem[HOME]->read_line(axi_line, data, poison);
    if (data == filled(0xee)) tb_fail("memory of line " + hex(line) + " written with agent 11's DgdWB data");
  };
  int hold = env.fabric.hold_one(home_node(), 3, CH_SNP, [line](const Flit& flit) {
    int opcode = opcode_of(CH_SNP, flit);
    return (opcode == SNP_DGD || opcode == SNP_DGD_FWD) && line_of(CH_SNP, flit) == line;
  }, 300);
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, BEATS, BEATS);
  issue(env, 4, OP_LOAD, line, 8);
  if (!wait_held(env, hold, "the Dgd to agent 3")) {
    env.mem[HOME]->on_write = nullptr;
    return;
  }
  int xid = xid_of(CH_SNP, env.fabric.held_one(hold).flit);
  for (int beat = 0; beat < BEATS; ++beat)
    env.fabric.inject(11, home_node(), CH_DAT, dat_flit(DAT_DGD_WB, 11, line, xid, 0, GRANT_M, beat, filled(0xee)),
                      tb_cycle);
  wait_agent(env, 4, 5000);
  settle(env);
  env.run(300);
  env.mem[HOME]->on_write = nullptr;

  LineData memory;
  bool poison[2];
  env.mem[HOME]->read_line(line, memory, poison);
  expect(memory == env.ref.golden(line), "memory of line " + hex(line) + " after the downgrade: expected " +
                                             hex_line(env.ref.golden(line)) + ", seen " + hex_line(memory));
  expect_state(env, 3, line, ST_S);
  expect_state(env, 4, line, ST_S);
  expect_logged(env, ports, ERR_DAT_UNEXPECTED, 11, line, BEATS, {DAT_DGD_WB});
}

// Agent 5's IoWrData is held and agent 12 sends IoWrData for its WrPull. The merge must take agent 5's
// bytes, and WrDone must wait for them.
void test_io_data_wrong_src(Env& env) {
  Ports ports(env);
  u64 line = fresh_line(env, HOME);
  const u64 mask = 0xffff;
  const u8 forged = 0xdd;

  env.mem[HOME]->on_write = [&env, line](u64 axi_line, bool, u64) {
    if (axi_line != line) return;
    LineData data;
    bool poison[2];
    env.mem[HOME]->read_line(axi_line, data, poison);
    for (int i = 0; i < 16; ++i)
      if (data.b[i] == 0xdd) {
        tb_fail("memory of line " + hex(line) + " written with agent 12's IoWrData bytes");
        return;
      }
  };
  int hold = env.fabric.hold_one(5, home_node(), CH_DAT, [line](const Flit& flit) {
    return opcode_of(CH_DAT, flit) == DAT_IO_WR_DATA && line_of(CH_DAT, flit) == line;
  }, 200);
  env.ref.expect_error(HOME, ERR_DAT_UNEXPECTED, BEATS, BEATS);
  issue(env, 5, OP_WRIO, line, 0, 0, mask);
  auto pull_to_5 = [&](const Flit& flit) { return tgt_of(CH_RSP, flit) == 5 && line_of(CH_RSP, flit) == line; };
  if (!wait_for(env, [&] { return ports.first(true, CH_RSP, RSP_WR_PULL, pull_to_5) != nullptr; }, 3000)) {
    env.mem[HOME]->on_write = nullptr;
    tb_fail("no WrPull to agent 5");
    return;
  }
  const Flit pull = ports.first(true, CH_RSP, RSP_WR_PULL, pull_to_5)->flit;
  int xid = xid_of(CH_RSP, pull);
  int txn = (int)pull.get(RSP_TXN_LSB, TXN_W);
  for (int beat = 0; beat < BEATS; ++beat)
    env.fabric.inject(12, home_node(), CH_DAT,
                      dat_flit(DAT_IO_WR_DATA, 12, line, xid, txn, GRANT_I, beat, filled(forged)), tb_cycle);
  wait_agent(env, 5, 5000);
  settle(env);
  env.run(300);
  env.mem[HOME]->on_write = nullptr;

  u64 done = ports.cycle(true, CH_RSP, RSP_WR_DONE, pull_to_5);
  u64 real = ports.cycle(false, CH_DAT, DAT_IO_WR_DATA, [&](const Flit& flit) {
    return src_of(CH_DAT, flit) == 5 && flit.bit(DAT_BEAT_LSB);
  });
  expect(env.fabric.held_one(hold).taken, "agent 5's IoWrData was never sent");
  expect_after(done, real, "WrDone to agent 5", "agent 5's last IoWrData beat");
  LineData memory;
  bool poison[2];
  env.mem[HOME]->read_line(line, memory, poison);
  expect(memory == env.ref.golden(line), "memory of line " + hex(line) + " after the WrIO: expected " +
                                             hex_line(env.ref.golden(line)) + ", seen " + hex_line(memory));
  expect_logged(env, ports, ERR_DAT_UNEXPECTED, 12, line, BEATS, {DAT_IO_WR_DATA});
}

// Agents 6 and 7 share the line, agent 6's Inv is held, and agent 7 sends its InvAck twice
void test_second_ack(Env& env) {
  Ports ports(env);
  u64 line = fresh_line(env, HOME);
  issue(env, 6, OP_LOAD, line);
  issue(env, 7, OP_LOAD, line);
  settle(env);

  int hold = env.fabric.hold_one(home_node(), 6, CH_SNP, [line](const Flit& flit) {
    return opcode_of(CH_SNP, flit) == SNP_INV && line_of(CH_SNP, flit) == line;
  }, 400);
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 1, 1);
  issue(env, 8, OP_RDOWN, line);
  if (!wait_held(env, hold, "the Inv to agent 6")) return;
  int xid = xid_of(CH_SNP, env.fabric.held_one(hold).flit);
  auto from_7 = [&](const Flit& flit) { return src_of(CH_RSP, flit) == 7 && xid_of(CH_RSP, flit) == xid; };
  if (!wait_for(env, [&] { return ports.first(false, CH_RSP, RSP_INV_ACK, from_7) != nullptr; }, 3000)) {
    tb_fail("agent 7 never answered its Inv");
    return;
  }
  const Flit again = ports.first(false, CH_RSP, RSP_INV_ACK, from_7)->flit;
  env.fabric.inject(7, home_node(), CH_RSP, again, tb_cycle);
  wait_agent(env, 8, 5000);
  settle(env);

  u64 real = ports.cycle(false, CH_RSP, RSP_INV_ACK, [&](const Flit& flit) {
    return src_of(CH_RSP, flit) == 6 && xid_of(CH_RSP, flit) == xid;
  });
  u64 grant = ports.cycle(true, CH_DAT, DAT_OWN_ACK, [&](const Flit& flit) {
    return tgt_of(CH_DAT, flit) == 8 && line_of(CH_DAT, flit) == line;
  });
  int answers = 0;
  for (const Ports::Seen& each : ports.seen)
    answers += !each.out && each.channel == CH_RSP && opcode_of(CH_RSP, each.flit) == RSP_INV_ACK && from_7(each.flit);
  expect(answers == 2, "agent 7's InvAck reached the home " + std::to_string(answers) + " times, 2 were sent");
  expect_after(grant, real, "OwnAck to agent 8", "agent 6's InvAck");
  expect_state(env, 8, line, ST_E);
  expect_state(env, 6, line, ST_I);
  expect_state(env, 7, line, ST_I);
  expect_logged(env, ports, ERR_RSP_UNEXPECTED, 7, line, 1, {RSP_INV_ACK, xid});
}

// InvAck and DgdAck naming each eviction entry, and two naming trackers, reach an idle slice. Each is
// logged with its sender and XID. An SF eviction afterwards must still wait for its holder.
void test_ack_idle_evict(Env& env) {
  Ports ports(env);
  u64 line = fresh_line(env, HOME);
  struct Rogue {
    int node, opcode, xid;
  };
  std::vector<Rogue> rogues;
  for (int entry = 0; entry < EVICT_ENTRIES; ++entry) {
    rogues.push_back({entry, RSP_INV_ACK, (int)EVICT_XID_BASE + entry});
    rogues.push_back({entry + 8, RSP_DGD_ACK, (int)EVICT_XID_BASE + entry});
  }
  rogues.push_back({30, RSP_INV_ACK, 3});
  rogues.push_back({31, RSP_DGD_ACK, TRACKERS - 1});
  int count = (int)rogues.size();

  // Spaced so that the interrupt service drains the log between them
  env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, count, count);
  u64 start = tb_cycle + 10;
  for (int i = 0; i < count; ++i) {
    const Rogue& rogue = rogues[(size_t)i];
    env.fabric.inject(rogue.node, home_node(), CH_RSP, rsp_flit(rogue.opcode, rogue.node, line, rogue.xid),
                      start + 150 * (u64)i);
  }
  wait_for(env, [&] { return ports.logged(ERR_RSP_UNEXPECTED) >= count; }, 150 * (u64)count + 3000);
  env.run(200);

  for (const Rogue& rogue : rogues) {
    int found = 0;
    for (const Ports::Entry& entry : ports.log)
      if (entry.code == ERR_RSP_UNEXPECTED && entry.node == rogue.node) {
        found++;
        expect(entry.id == rogue.xid, "RSP_UNEXPECTED of node " + std::to_string(rogue.node) + " logged with ID " +
                                          std::to_string(entry.id) + ", expected its XID " + std::to_string(rogue.xid));
        expect(entry.addr == line << LINE_OFS_W, "RSP_UNEXPECTED of node " + std::to_string(rogue.node) +
                                                     " logged with address " + hex(entry.addr));
      }
    expect(found == 1, std::string(rogue.opcode == RSP_INV_ACK ? "InvAck" : "DgdAck") + " of node " +
                           std::to_string(rogue.node) + " with RSP_XID " + std::to_string(rogue.xid) + " logged " +
                           std::to_string(found) + " times, expected once as RSP_UNEXPECTED");
  }
  u32 counted = err_count(env, HOME, ERR_RSP_UNEXPECTED);
  expect(counted == (u32)count, "ERR_COUNT of RSP_UNEXPECTED is " + std::to_string(counted) + ", expected " +
                                    std::to_string(count));
  if (tb_failed()) return;

  // Every eviction entry still starts from nothing
  int set = 11 % env.sf_sets;
  std::vector<u64> lines;
  for (int i = 0; i <= SF_WAYS; ++i) lines.push_back(env.line_in_set(HOME, set, i));
  for (int i = 0; i < SF_WAYS; ++i) issue(env, i, OP_LOAD, lines[(size_t)i]);
  settle(env);
  int hold = env.fabric.hold_one(home_node(), -1, CH_SNP, [](const Flit& flit) {
    return opcode_of(CH_SNP, flit) == SNP_INV && xid_of(CH_SNP, flit) >= EVICT_XID_BASE;
  }, 300);
  issue(env, 20, OP_LOAD, lines[SF_WAYS]);
  if (!wait_held(env, hold, "the eviction's Inv")) return;
  u64 victim = line_of(CH_SNP, env.fabric.held_one(hold).flit);
  int holder = env.fabric.held_one(hold).to;
  env.run(40);
  issue(env, 21, OP_RDOWN, victim);
  wait_agent(env, 21, 5000);
  settle(env);
  u64 real = ports.cycle(false, CH_RSP, RSP_INV_ACK, [&](const Flit& flit) {
    return src_of(CH_RSP, flit) == holder && line_of(CH_RSP, flit) == victim;
  });
  u64 grant = ports.cycle(true, CH_DAT, DAT_OWN_ACK, [&](const Flit& flit) {
    return tgt_of(CH_DAT, flit) == 21 && line_of(CH_DAT, flit) == victim;
  });
  expect_after(grant, real, "OwnAck of the victim line to agent 21", "the holder's InvAck");
  expect_state(env, 21, victim, ST_E);
  expect_state(env, holder, victim, ST_I);
}

}  // namespace

const std::map<std::string, std::function<void(Env&)>>& answer_tests() {
  static const std::map<std::string, std::function<void(Env&)>> table = {
      {"answer_wrong_snoop_src", test_wrong_snoop_src},
      {"answer_evict_wrong_src", test_evict_wrong_src},
      {"answer_comp_ack_wrong_src", test_comp_ack_wrong_src},
      {"answer_owner_wb_wrong_src", test_owner_wb_wrong_src},
      {"answer_io_data_wrong_src", test_io_data_wrong_src},
      {"answer_second_ack", test_second_ack},
      {"ack_idle_evict", test_ack_idle_evict},
  };
  return table;
}
