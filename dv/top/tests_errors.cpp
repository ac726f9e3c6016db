// Poison, reservation timeout and reset release cases of the error and register rules
#include "tests.h"

namespace {

struct LogEntry {
  int slice;
  int code;
  int node;
  int id;
  u64 addr;
  u64 cycle;
};

// Every entry that leaves the error log, as the interrupt service pops it
void record_log(Env& env, std::vector<LogEntry>& entries) {
  env.on_log_entry = [&entries](int slice, int code, int node, int id, u64 addr) {
    entries.push_back({slice, code, node, id, addr, tb_cycle});
  };
}

// Until the interrupt service has emptied the log
void drain_log(Env& env) {
  env.run(200);
  for (int s = 0; s < SLICES_IN_TB; ++s)
    env.wait_until([&] { return env.apb[s].idle(); }, 5000, "the error log to drain");
  env.run(50);
}

// A failed check is printed and fails the test at its end, so that later cases still run
void check(bool condition, const std::string& what) {
  if (condition) return;
  printf("check failed at cycle %llu: %s\n", (unsigned long long)tb_cycle, what.c_str());
  tb_fail_later(what);
}

int logged(const std::vector<LogEntry>& entries, int slice, int code, u64 line) {
  int count = 0;
  for (auto& entry : entries)
    if (entry.slice == slice && entry.code == code && (entry.addr >> LINE_OFS_W) == line) count++;
  return count;
}

// WrIO over a poisoned memory read

struct WrioCase {
  const char* name;
  u64 mask;
  int poison_beats;
  bool data_first;  // IoWrData reaches the slice before the poisoned memory beat
  bool poisoned;    // a byte of a poisoned beat stays in the merged line
};

void wrio_case(Env& env, const WrioCase& test, std::vector<LogEntry>& entries) {
  const int writer = 4;
  const int reader = 5;
  u64 line = fresh_line(env, 0);
  int home = home_slice_of(line);
  int home_node = slice_node(home);
  check(!env.mirror_active[home], "the WrIO line is mirrored");
  std::string where = std::string(test.name) + " (line " + hex(line) + ")";

  bool written = false;
  bool wuser[2] = {false, false};
  u64 last_r = 0, data_in = 0;
  int poisoned_beats = 0;
  env.mem[home]->on_write = [&](u64 axi_line, bool, u64) {
    if (axi_line != line) return;
    if (written) tb_fail(where + ": a second memory write of the line");
    LineData image;
    env.mem[home]->read_line(line, image, wuser);
    written = true;
  };
  env.mem[home]->on_last_r = [&](u64 axi_line, u64 cycle) {
    if (axi_line == line && !last_r) last_r = cycle;
  };
  env.mem[home]->on_r_beat = [&](u64 axi_line, int, bool poisoned, u64) {
    if (axi_line == line && poisoned) poisoned_beats++;
  };
  env.on_slice_in = [&](int slice, int channel, const Flit& flit) {
    if (slice == home && channel == CH_DAT && flit.bit(DAT_BEAT_LSB) &&
        flit.get(DAT_OPC_LSB, DAT_OPC_W) == (u64)DAT_IO_WR_DATA && (flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == line)
      data_in = tb_cycle;
  };

  env.mem[home]->poison_next_read(line, test.poison_beats);
  if (test.data_first) {
    env.mem[home]->latency = 400;
    issue(env, writer, OP_WRIO, line, 0, 0, test.mask);
  } else {
    // IoWrData waits in the fabric until the read has returned, or for 800 cycles when none is issued
    env.fabric.hold(writer, home_node, CH_DAT, true);
    issue(env, writer, OP_WRIO, line, 0, 0, test.mask);
    for (int wait = 0; wait < 800 && !last_r && !tb_failed(); ++wait) env.step();
    env.run(20);
    env.fabric.hold(writer, home_node, CH_DAT, false);
  }
  wait_agent(env, writer);
  env.mem[home]->latency = env.cfg.mem_latency;
  // A slice that reads nothing for a full-line WrIO leaves the poison unused, so it is taken back
  env.mem[home]->poison_next_read(line, 0);
  settle(env);
  env.mem[home]->on_write = nullptr;
  env.mem[home]->on_last_r = nullptr;
  env.mem[home]->on_r_beat = nullptr;
  env.on_slice_in = nullptr;
  if (tb_failed()) return;
  printf("%s: memory data back at %llu, IoWrData in at %llu\n", where.c_str(), (unsigned long long)last_r,
         (unsigned long long)data_in);
  if (last_r && data_in) {
    bool data_was_first = data_in < last_r;
    check(data_was_first == test.data_first, where + ": the IoWrData and the memory read arrived in the wrong order");
  }
  check(written, where + ": the WrIO wrote nothing to memory");
  if (test.mask != ~0ULL) check(last_r != 0, where + ": no memory read for the bytes outside the mask");
  bool expect_user = test.poisoned;
  for (int beat = 0; beat < BEATS; ++beat)
    check(wuser[beat] == expect_user, where + ": merged line written with WUSER " + (wuser[beat] ? "set" : "clear") +
                                           " on beat " + std::to_string(beat) + ", expected " +
                                           (expect_user ? "set" : "clear"));
  LineData image;
  bool stored[2];
  env.mem[home]->read_line(line, image, stored);
  if (!test.poisoned)
    check(image == env.ref.golden(line), where + ": memory holds " + hex_line(image) + ", expected " +
                                              hex_line(env.ref.golden(line)));

  // A later read gets the WrIO's data, poisoned only when a poisoned byte was kept
  u64 installs = env.ref.installs_checked;
  issue(env, reader, OP_LOAD, line, 0);
  settle(env);
  check(env.ref.installs_checked == installs + 1, where + ": the later read installed no checked line");
  bool poison0 = agent(env, reader).line_poison(line, 0);
  bool poison1 = agent(env, reader).line_poison(line, 1);
  check(poison0 == test.poisoned && poison1 == test.poisoned,
         where + ": the later read is granted with DAT_POISON " + std::to_string(poison0) + std::to_string(poison1) +
             ", expected " + (test.poisoned ? "11" : "00"));
  issue(env, reader, OP_EVICT, line);
  settle(env);
  drain_log(env);

  // One MEM_POISON for each poisoned beat of the merge read, and none forwarded without a poisoned grant
  int beats = poisoned_beats;
  if (last_r)
    check(beats == __builtin_popcount((unsigned)test.poison_beats), where + ": the merge read returned " +
                                                                         std::to_string(beats) + " poisoned beats");
  int read_events = logged(entries, home, ERR_MEM_POISON, line);
  int forwarded = logged(entries, home, ERR_POISON_FORWARDED, line);
  int later_events = test.poisoned ? BEATS : 0;
  check(read_events == beats + later_events,
         where + ": " + std::to_string(read_events) + " MEM_POISON entries, expected " + std::to_string(beats + later_events));
  check(forwarded == (test.poisoned ? 1 : 0),
         where + ": " + std::to_string(forwarded) + " POISON_FORWARDED entries, expected " +
             std::to_string(test.poisoned ? 1 : 0));
}

void test_wrio_full_poison(Env& env) {
  std::vector<LogEntry> entries;
  record_log(env, entries);
  const u64 full = ~0ULL;
  const u64 low_beat = 0x00000000ffffffffULL;
  const WrioCase cases[] = {
      {"full mask, IoWrData first", full, 1, true, false},
      {"full mask, memory first", full, 1, false, false},
      {"full mask, both beats poisoned", full, 3, false, false},
      {"beat 0 covered, poison on beat 0", low_beat, 1, true, false},
      {"byte 5 kept, poison on beat 0", full & ~(1ULL << 5), 1, true, true},
      {"byte 5 kept, poison on beat 0, memory first", full & ~(1ULL << 5), 1, false, true},
      {"beat 0 covered, poison on beat 1", low_beat, 2, false, true},
  };
  for (const WrioCase& each : cases) {
    if (tb_failed()) break;
    wrio_case(env, each, entries);
  }
  env.on_log_entry = nullptr;
  env.cov.require("poison.memory_beat");
  env.cov.require("poison.memory_write");
}

// APB at the reset release

const u32 MASK_VALUE = 0x100;

struct ApbResult {
  bool done = false;
  u32 data = 0;
  bool error = false;
  u64 cycle = 0;
  bool in_reset = false;
};

std::function<void(u32, bool)> keep(Env& env, int slice, ApbResult& result) {
  return [&env, slice, &result](u32 data, bool error) {
    result.done = true;
    result.data = data;
    result.error = error;
    result.cycle = tb_cycle;
    result.in_reset = env.slice_in_reset(slice);
  };
}

// STATUS right after reset: the walk has only begun and nothing is open or turned on
u32 status_after_reset(int slice) {
  return ((u32)slice << STATUS_SLICE_ID_LSB) | ((u32)partner_of(slice) << STATUS_PARTNER_ID_LSB);
}

void finish_reset(Env& env, int slice) {
  env.apb[slice].drive_in_reset = false;
  env.wait_until([&] { return (env.read_reg(slice, REG_STATUS) >> STATUS_INIT_DONE_BIT) & 1; }, 20000,
                 "STATUS.INIT_DONE after reset");
  env.setup_registers(slice);
}

// A write whose setup cycle ends at the first rising clock edge after rst_n rises
void reset_release_write(Env& env, int slice) {
  std::string where = slice_name(slice) + ", write at the reset release";
  env.write_reg(slice, REG_NEARBY_MASK, 0x3);
  env.reset_assert(slice);
  env.run(20);
  u64 release = tb_cycle;
  env.reset_release(slice);
  ApbResult write;
  env.apb_write(slice, REG_NEARBY_MASK, MASK_VALUE, keep(env, slice, write));
  env.wait_until([&] { return write.done; }, 500, "the APB write at the reset release");
  if (tb_failed()) return;
  printf("%s: completed %lld cycles after the release\n", where.c_str(), (long long)write.cycle - (long long)release);
  check(!write.error, where + ": PSLVERR set");
  u32 seen = env.read_reg(slice, REG_NEARBY_MASK);
  check(seen == MASK_VALUE, where + ": NEARBY_MASK reads " + hex(seen) + ", expected " + hex(MASK_VALUE));
  finish_reset(env, slice);
}

// Setup and access cycles while rst_n is low: no PREADY until the release, and then the write lands
void write_in_reset(Env& env, int slice) {
  std::string where = slice_name(slice) + ", write while rst_n is low";
  env.reset_assert(slice);
  env.apb[slice].drive_in_reset = true;
  env.run(4);
  ApbResult write;
  env.apb_write(slice, REG_NEARBY_MASK, MASK_VALUE << 1, keep(env, slice, write));
  env.run(16);
  check(!write.done, where + ": acknowledged with PREADY while rst_n is low");
  u64 release = tb_cycle;
  env.reset_release(slice);
  env.wait_until([&] { return write.done; }, 500, "the APB write held over the reset release");
  if (tb_failed()) return;
  printf("%s: completed %lld cycles after the release\n", where.c_str(), (long long)write.cycle - (long long)release);
  check(!write.error, where + ": PSLVERR set");
  u32 seen = env.read_reg(slice, REG_NEARBY_MASK);
  check(seen == MASK_VALUE << 1, where + ": NEARBY_MASK reads " + hex(seen) + ", expected " + hex(MASK_VALUE << 1));
  finish_reset(env, slice);
}

// STATUS read at the release, and one held over it from inside reset. The walk writes every one of
// the SF sets, so it has not ended a few cycles after the release and INIT_DONE still reads zero.
void status_at_release(Env& env, int slice, bool from_reset) {
  std::string where = slice_name(slice) + (from_reset ? ", STATUS read from inside reset" : ", STATUS read at the reset release");
  env.reset_assert(slice);
  env.apb[slice].drive_in_reset = from_reset;
  env.run(10);
  ApbResult read;
  if (from_reset) {
    env.apb_read(slice, REG_STATUS, keep(env, slice, read));
    env.run(10);
    check(!read.done, where + ": acknowledged with PREADY while rst_n is low");
  }
  u64 release = tb_cycle;
  env.reset_release(slice);
  if (!from_reset) env.apb_read(slice, REG_STATUS, keep(env, slice, read));
  env.wait_until([&] { return read.done; }, 500, "the STATUS read at the reset release");
  if (tb_failed()) return;
  long long after = (long long)read.cycle - (long long)release;
  printf("%s: completed %lld cycles after the release, STATUS %s\n", where.c_str(), after, hex(read.data).c_str());
  check(!read.error, where + ": PSLVERR set");
  u32 wanted = status_after_reset(slice);
  u32 seen = read.data;
  // Past a few cycles the walk may have ended
  if (after > 8) seen &= ~(1u << STATUS_INIT_DONE_BIT);
  check(seen == wanted, where + ": STATUS reads " + hex(read.data) + ", expected " + hex(wanted));
  finish_reset(env, slice);
}

void test_apb_reset_release(Env& env) {
  for (int slice = 0; slice < SLICES_IN_TB && !tb_failed(); ++slice) {
    reset_release_write(env, slice);
    if (!tb_failed()) write_in_reset(env, slice);
    if (!tb_failed()) status_at_release(env, slice, false);
    if (!tb_failed()) status_at_release(env, slice, true);
  }
  // Traffic after the resets
  for (int a = 0; a < 8 && !tb_failed(); ++a) issue(env, a, a & 1 ? OP_STORE : OP_LOAD, env.random_line(a & 1), 8, 0x1234);
  settle(env);
}

// Reservation timer against RetryGrants that wait for an RSP credit

struct RetryWatch {
  std::map<std::pair<int, int>, u64> grant_out;  // (agent, txn) to the cycle its RetryGrant left
  int retries = 0;
  int grants = 0;
  int resends = 0;
  u64 longest_resend = 0;
  int twice = 0;
};

void watch_retries(Env& env, int home, RetryWatch& watch, std::vector<LogEntry>& entries) {
  record_log(env, entries);
  env.ref.expect_error(home, ERR_RSV_TIMEOUT, 0, 100000);
  env.on_slice_out = [&watch, home](int slice, int channel, const Flit& flit) {
    if (slice != home || channel != CH_RSP) return;
    int opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
    int agent_id = (int)flit.get(RSP_TGT_LSB, NODE_W);
    int txn = (int)flit.get(RSP_TXN_LSB, TXN_W);
    if (opcode == RSP_RETRY) watch.retries++;
    if (opcode == RSP_RETRY_GRANT) {
      watch.grants++;
      watch.grant_out[{agent_id, txn}] = tb_cycle;
    }
  };
  env.on_slice_in = [&watch, home](int slice, int channel, const Flit& flit) {
    if (slice != home || channel != CH_REQ || !flit.bit(REQ_RESEND_LSB)) return;
    auto found = watch.grant_out.find({(int)flit.get(REQ_SRC_LSB, NODE_W), (int)flit.get(REQ_TXN_LSB, TXN_W)});
    if (found == watch.grant_out.end()) return;
    watch.resends++;
    watch.longest_resend = std::max(watch.longest_resend, tb_cycle - found->second);
    watch.grant_out.erase(found);
  };
  for (auto& each : env.agents)
    each->on_retry = [&watch](int agent_id, int txn, u64 line, int count) {
      if (count < 2) return;
      watch.twice++;
      tb_trace("agent %d txn %d line 0x%llx answered Retry %d times", agent_id, txn, (unsigned long long)line, count);
      if (watch.twice == 1)
        printf("cycle %llu: agent %d txn %d line %s answered Retry a second time\n", (unsigned long long)tb_cycle,
               agent_id, txn, hex(line).c_str());
    };
}

// Every resend reached the slice within the bound, so no reservation may time out and no request is retried twice
void check_retries(Env& env, int home, const RetryWatch& watch, const std::vector<LogEntry>& entries, u32 bound) {
  drain_log(env);
  int timeouts = 0;
  for (auto& entry : entries) {
    if (entry.slice != home || entry.code != ERR_RSV_TIMEOUT) continue;
    if (!timeouts++)
      printf("RSV_TIMEOUT logged (node %d, id %d), popped at cycle %llu\n", entry.node, entry.id,
             (unsigned long long)entry.cycle);
  }
  u32 counted = err_count(env, home, ERR_RSV_TIMEOUT);
  printf("measured: %d Retry, %d RetryGrant, %d resends, longest RetryGrant to resend %llu cycles (bound %u), "
         "%d RSV_TIMEOUT logged, ERR_COUNT %u, %d requests retried twice\n",
         watch.retries, watch.grants, watch.resends, (unsigned long long)watch.longest_resend, bound, timeouts, counted,
         watch.twice);
  expect(watch.retries > 0 && watch.grants > 0, "no Retry and RetryGrant were sent, so the case was not built");
  expect(watch.longest_resend < bound, "a resend reached the slice " + std::to_string(watch.longest_resend) +
                                           " cycles after its RetryGrant left, not within the bound");
  expect(timeouts == 0 && counted == 0, std::to_string(timeouts) + " RSV_TIMEOUT logged and ERR_COUNT " +
                                            std::to_string(counted) + " for resends sent at once");
  expect(watch.twice == 0, std::to_string(watch.twice) + " requests answered Retry twice");
  env.cov.require("port.retry");
  env.cov.require("port.retry_grant");
  env.on_slice_out = nullptr;
  env.on_slice_in = nullptr;
  env.on_log_entry = nullptr;
  for (auto& each : env.agents) each->on_retry = nullptr;
}

// One line Busy behind a held memory read, and RdIOs enough to fill the park list and be refused
void test_rsv_timer_grant_wait(Env& env) {
  const int home = 0;
  const u32 bound = 150;
  const int requests = 45;
  expect(env.cfg.resend_delay == 1, "the test needs +resend_delay=1");
  RetryWatch watch;
  std::vector<LogEntry> entries;
  watch_retries(env, home, watch, entries);
  env.write_reg(home, REG_RSV_TIMEOUT, bound);

  u64 line = fresh_line(env, home);
  env.mem[home]->hold_ar = true;
  issue(env, 1, OP_RDIO, line);
  env.run(100);
  for (int i = 0; i < requests && !tb_failed(); ++i) {
    Agent& sender = agent(env, 2 + i % (AGENTS - 2));
    sender.repeat_rdio = true;
    expect(sender.start(OP_RDIO, line), "agent refused a RdIO");
    env.step();
  }
  // The memory read goes on once every refusal has left
  env.wait_until([&] { return watch.retries >= requests - PARK_ENTRIES + 1; }, 20000, "the Retry answers");
  printf("cycle %llu: %d Retry sent, memory released\n", (unsigned long long)tb_cycle, watch.retries);
  env.mem[home]->hold_ar = false;
  settle(env, 40000);
  for (auto& each : env.agents) each->repeat_rdio = false;
  check_retries(env, home, watch, entries, bound);
}

// Random traffic over few lines with RSP credits returned slowly, RSV_TIMEOUT at its reset value
void test_rsv_timer_grant_wait_random(Env& env) {
  const int home = 0;
  expect(env.cfg.resend_delay == 1, "the test needs +resend_delay=1");
  RetryWatch watch;
  std::vector<LogEntry> entries;
  watch_retries(env, home, watch, entries);
  u32 bound = env.read_reg(home, REG_RSV_TIMEOUT);
  expect(bound == 1024, "RSV_TIMEOUT reads " + std::to_string(bound) + ", not its reset value 1024");
  env.pool.clear();
  for (int i = 0; i < env.cfg.lines; ++i) env.pool.push_back(env.random_line(home));
  for (auto& each : env.agents) {
    each->pool = &env.pool;
    each->ops_left = env.cfg.ops;
    each->generating = true;
  }
  wait_random(env);
  settle(env, 200000);
  check_retries(env, home, watch, entries, bound);
}

// Poisoned owner data that the home forwards

struct PoisonedGrant {
  int slice;
  int agent;
  int opcode;
  int xid;
  u64 line;
};

// Grants that leave a slice with DAT_POISON, one per message, budgeted as forwarded poison
void watch_poisoned_grants(Env& env, std::vector<PoisonedGrant>& grants) {
  env.on_slice_out = [&env, &grants](int slice, int channel, const Flit& flit) {
    if (channel != CH_DAT || !flit.bit(DAT_BEAT_LSB)) return;
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    if (opcode != DAT_DATA_ACK && opcode != DAT_OWN_ACK && opcode != DAT_IO_RD_DATA) return;
    if (!flit.bit(DAT_POISON_LSB)) return;
    u64 line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    grants.push_back({slice, (int)flit.get(DAT_TGT_LSB, NODE_W), opcode, (int)flit.get(DAT_XID_LSB, XID_W), line});
    env.ref.expect_error(slice, ERR_POISON_FORWARDED, 0, 1);
  };
}

// z takes a line from a poisoned memory read and dirties it, then the follower reads it through the home
void poisoned_owner_case(Env& env, int owner, int follower, int follower_op, std::vector<PoisonedGrant>& grants) {
  u64 line = fresh_line(env, 0);
  size_t before = grants.size();
  env.mem[0]->poison_next_read(line, 1);
  issue(env, owner, OP_RDOWN, line);
  settle(env);
  check(agent(env, owner).line_poison(line, 0) && agent(env, owner).line_poison(line, 1),
        "agent " + std::to_string(owner) + " got line " + hex(line) + " without DAT_POISON from a poisoned read");
  if (agent(env, owner).state(line) != ST_E) {
    check(false, "agent " + std::to_string(owner) + " does not hold line " + hex(line) + " in E");
    return;
  }
  agent(env, owner).make_dirty(line);
  issue(env, follower, follower_op, line, 0);
  settle(env);
  bool through_home = follower_op == OP_RDIO || !env.cfg.dct_en;
  bool poisoned = agent(env, follower).line_poison(line, 0) || follower_op == OP_RDIO;
  printf("line %s: owner %d, follower %d (%s), %zu poisoned grants from the home\n", hex(line).c_str(), owner, follower,
         follower_op == OP_LOAD ? "RdShared" : follower_op == OP_RDOWN ? "RdOwn" : "RdIO", grants.size() - before);
  if (through_home)
    check(grants.size() == before + 2, "line " + hex(line) + ": " + std::to_string(grants.size() - before) +
                                           " poisoned grants from the home, expected 2");
  if (follower_op != OP_RDIO)
    check(poisoned, "agent " + std::to_string(follower) + " got the poisoned owner's line " + hex(line) + " without poison");
}

void test_poison_forwarded_owner(Env& env) {
  std::vector<LogEntry> entries;
  std::vector<PoisonedGrant> grants;
  record_log(env, entries);
  watch_poisoned_grants(env, grants);

  int followers[] = {OP_LOAD, OP_RDOWN, OP_LOAD, OP_RDOWN, OP_LOAD, OP_RDOWN, OP_RDIO, OP_RDIO};
  int index = 0;
  for (int op : followers) {
    if (tb_failed()) break;
    poisoned_owner_case(env, 2 * index, 2 * index + 1, op, grants);
    index++;
  }

  // Control: dirty owner data replaces a poisoned memory read, so the grant is clean and not counted
  u64 control = fresh_line(env, 0);
  issue(env, 20, OP_STORE, control, 0, 0x1122334455667788ULL);
  settle(env);
  env.mem[0]->poison_next_read(control, 3);
  size_t before = grants.size();
  issue(env, 21, OP_LOAD, control, 0);
  settle(env);
  check(grants.size() == before && !agent(env, 21).line_poison(control, 0),
        "the control line " + hex(control) + " was granted with poison although its owner had dirty data");
  env.mem[0]->poison_next_read(control, 0);
  drain_log(env);

  // One POISON_FORWARDED for every poisoned DataAck, OwnAck and IoRdData, naming the requester, tracker and line
  int forwarded = 0;
  std::vector<bool> matched(grants.size(), false);
  for (auto& entry : entries) {
    if (entry.code != ERR_POISON_FORWARDED) continue;
    forwarded++;
    bool found = false;
    for (size_t g = 0; g < grants.size() && !found; ++g) {
      const PoisonedGrant& grant = grants[g];
      if (matched[g] || grant.slice != entry.slice || grant.agent != entry.node || grant.line != entry.addr >> LINE_OFS_W)
        continue;
      if (grant.opcode != DAT_IO_RD_DATA && grant.xid != entry.id) continue;
      matched[g] = true;
      found = true;
    }
    check(found, "POISON_FORWARDED entry (node " + std::to_string(entry.node) + ", id " + std::to_string(entry.id) +
                     ", address " + hex(entry.addr) + ") matches no poisoned grant");
  }
  for (size_t g = 0; g < grants.size(); ++g)
    if (!matched[g])
      check(false, std::string(grants[g].opcode == DAT_DATA_ACK  ? "DataAck"
                               : grants[g].opcode == DAT_OWN_ACK ? "OwnAck"
                                                                 : "IoRdData") +
                       " with DAT_POISON to agent " + std::to_string(grants[g].agent) + " (line " + hex(grants[g].line) +
                       ", tracker " + std::to_string(grants[g].xid) + ") has no POISON_FORWARDED entry");
  u32 counted = err_count(env, 0, ERR_POISON_FORWARDED);
  printf("measured: %zu poisoned grants, %d POISON_FORWARDED entries, ERR_COUNT %u\n", grants.size(), forwarded, counted);
  check(counted == grants.size(), "ERR_COUNT of POISON_FORWARDED is " + std::to_string(counted) + " after " +
                                      std::to_string(grants.size()) + " poisoned grants");
  check(forwarded == (int)grants.size(), std::to_string(forwarded) + " POISON_FORWARDED entries after " +
                                            std::to_string(grants.size()) + " poisoned grants");
  env.on_slice_out = nullptr;
  env.on_log_entry = nullptr;
}

}  // namespace

const std::map<std::string, std::function<void(Env&)>>& error_tests() {
  static std::map<std::string, std::function<void(Env&)>> table = {
      {"wrio_full_poison", test_wrio_full_poison},
      {"apb_reset_release", test_apb_reset_release},
      {"rsv_timer_grant_wait", test_rsv_timer_grant_wait},
      {"rsv_timer_grant_wait_random", test_rsv_timer_grant_wait_random},
      {"poison_forwarded_owner", test_poison_forwarded_owner},
  };
  return table;
}
