// Directed mirroring tests and measured mirroring figures of the default build
#include <algorithm>

#include "tests.h"

namespace {

const int HOME = 0;
const int MIRROR = 1;

void finish(Env& env, int id, const std::string& what, u64 limit = 20000) {
  env.wait_until([&] { return agent(env, id).idle(); }, limit, what);
}

bool poisoned(Env& env, int id, u64 line) { return agent(env, id).line_poison(line, 0) || agent(env, id).line_poison(line, 1); }

// Once traffic is quiet, the mirror copy of every touched line of a mirrored home
// that no agent holds E or M must hold the model value
void check_mirror_copies(Env& env, const std::string& when) {
  settle(env);
  env.run(200);
  for (u64 line : env.ref.touched) {
    int home = home_slice_of(line);
    if (!env.mirror_active[home]) continue;
    bool owned = false;
    for (int a = 0; a < AGENTS; ++a) {
      int state = env.ref.holder_state(a, line);
      if (state == ST_E || state == ST_M) owned = true;
    }
    if (owned) continue;
    LineData copy;
    bool poison[2];
    env.mem[1 - home]->read_line(mirror_line(line), copy, poison);
    const LineData& expected = env.ref.golden(line);
    for (int i = 0; i < LINE_BYTES; ++i) {
      if (poison[i / BEAT_BYTES_TB] || copy.b[i] == expected.b[i]) continue;
      char text[200];
      snprintf(text, sizeof text, "mirror copy of line 0x%llx, which no agent owns, is stale %s", (unsigned long long)line,
               when.c_str());
      tb_fail(text);
      return;
    }
  }
}

u64 value_of(int id, int round) { return 0x0101010101010101ULL * (u64)(id + 1) + (u64)round * 0x100; }

// Records leaving each home and entering each mirror, and writeback copies entering a mirror.
// Every port and memory hook that a test sets is cleared with the log, before the drain.
struct StreamLog {
  Env* env = nullptr;
  ~StreamLog() {
    if (!env) return;
    env->on_slice_out = nullptr;
    env->on_slice_in = nullptr;
    for (auto& memory : env->mem) {
      memory->on_ar = nullptr;
      memory->on_last_r = nullptr;
      memory->on_r_beat = nullptr;
      memory->on_write = nullptr;
    }
  }

  struct Record {
    u64 cycle;
    int slice;
    int opcode;
    u64 line;
    int owner;
    int set;
    int way;
    int seq;
  };
  struct Copy {
    u64 cycle;
    int src;
    int opcode;
    u64 line;
  };
  std::vector<Record> sent;
  std::vector<Record> received;
  std::vector<Copy> copies;
  std::function<void(int, int, const Flit&)> also_out;
  std::function<void(int, int, const Flit&)> also_in;

  static Record decode(int slice, const Flit& flit) {
    return {tb_cycle,
            slice,
            (int)flit.get(SNP_OPC_LSB, SNP_OPC_W),
            flit.get(SNP_ADDR_LSB, ADDR_W) >> LINE_OFS_W,
            (int)flit.get(SNP_REC_OWNER_LSB, NODE_W),
            (int)flit.get(SNP_REC_SET_LSB, SF_SET_W_MAX),
            (int)flit.get(SNP_REC_WAY_LSB, WAY_W),
            (int)flit.get(SNP_SEQ_LSB, SEQ_W)};
  }

  void attach(Env& target) {
    env = &target;
    env->on_slice_out = [this](int slice, int channel, const Flit& flit) {
      if (channel == CH_SNP && flit.get(SNP_OPC_LSB, SNP_OPC_W) >= (u64)REC_INV) sent.push_back(decode(slice, flit));
      if (also_out) also_out(slice, channel, flit);
    };
    env->on_slice_in = [this](int slice, int channel, const Flit& flit) {
      if (channel == CH_SNP && flit.get(SNP_OPC_LSB, SNP_OPC_W) >= (u64)REC_INV) received.push_back(decode(slice, flit));
      if (channel == CH_DAT) {
        int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
        int src = (int)flit.get(DAT_SRC_LSB, NODE_W);
        bool writeback = opcode == DAT_VICTIM_WB || opcode == DAT_INV_WB || opcode == DAT_DGD_WB;
        u64 line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
        // Only the first beat, and only copies: a mirror is not the home of the line
        if (writeback && is_agent(src) && !flit.bit(DAT_BEAT_LSB) && home_slice_of(line) != slice)
          copies.push_back({tb_cycle, src, opcode, line});
      }
      if (also_in) also_in(slice, channel, flit);
    };
  }

  static int find(const std::vector<Record>& list, int opcode, u64 line, int owner = -1) {
    for (size_t i = 0; i < list.size(); ++i)
      if (list[i].opcode == opcode && list[i].line == line && (owner < 0 || list[i].owner == owner)) return (int)i;
    return -1;
  }
  int count_sent(int opcode, u64 line) const {
    int count = 0;
    for (auto& record : sent)
      if (record.opcode == opcode && record.line == line) count++;
    return count;
  }
};

// Cycles of a poisoned home read and of what follows it for one line
struct RecoveryProbe {
  u64 line = 0;
  u64 poisoned_beat = 0;
  u64 grant_beat1 = 0;
  bool grant_poison = false;
  u64 rewrite = 0;
  bool rewrite_poisoned = false;

  void attach(Env& env, StreamLog& log) {
    env.mem[HOME]->on_r_beat = [this](u64 axi_line, int, bool poison, u64 cycle) {
      if (axi_line == line && poison && !poisoned_beat) poisoned_beat = cycle;
    };
    env.mem[HOME]->on_write = [this](u64 axi_line, bool poison, u64 cycle) {
      if (axi_line == line && poisoned_beat && !rewrite) {
        rewrite = cycle;
        rewrite_poisoned = poison;
      }
    };
    log.also_out = [this](int slice, int channel, const Flit& flit) {
      if (slice != HOME || channel != CH_DAT || !flit.bit(DAT_BEAT_LSB)) return;
      int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
      if ((opcode == DAT_DATA_ACK || opcode == DAT_OWN_ACK) && (flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == line &&
          !grant_beat1) {
        grant_beat1 = tb_cycle;
        grant_poison = flit.bit(DAT_POISON_LSB);
      }
    };
  }
  void arm(u64 target) {
    line = target;
    poisoned_beat = grant_beat1 = rewrite = 0;
    grant_poison = rewrite_poisoned = false;
  }
};

// Three agents take turns writing and reading one line while the record stream
// lags and each owner's copies reach the mirror at a different delay
void test_worked_timeline(Env& env) {
  u64 line = env.random_line(HOME);
  int home = slice_node(HOME), mirror = slice_node(MIRROR);
  StreamLog log;
  log.attach(env);
  env.fabric.lag(home, mirror, CH_SNP, 300);
  env.fabric.lag(0, mirror, CH_DAT, 150);
  env.fabric.lag(2, mirror, CH_DAT, 400);
  struct Step {
    int id;
    int op;
  };
  const Step steps[] = {{0, OP_STORE}, {1, OP_STORE}, {2, OP_LOAD}, {2, OP_STORE},
                        {0, OP_LOAD},  {3, OP_LOAD},  {1, OP_LOAD}, {1, OP_STORE}};
  int round = 0;
  for (const Step& step : steps) {
    issue(env, step.id, step.op, line, 8 * (round % 8), value_of(step.id, round));
    finish(env, step.id, "timeline step " + std::to_string(round), 30000);
    round++;
  }
  settle(env, 40000);
  check_mirror_copies(env, "after the timeline");

  // Every owner's writeback reached the mirror, and most of them before the record that takes it
  int waited = 0;
  std::string summary;
  for (int owner = 0; owner < 3; ++owner) {
    int record = StreamLog::find(log.received, REC_OWNER_SNOOP, line, owner);
    int copy = -1;
    for (size_t i = 0; i < log.copies.size(); ++i)
      if (log.copies[i].src == owner && log.copies[i].line == line && log.copies[i].opcode != DAT_VICTIM_WB) copy = (int)i;
    if (record < 0 || copy < 0) {
      tb_fail("no OwnerSnoop record or no writeback copy at the mirror for owner " + std::to_string(owner));
      return;
    }
    long gap = (long)log.received[(size_t)record].cycle - (long)log.copies[(size_t)copy].cycle;
    if (gap > 0) waited++;
    summary += " agent " + std::to_string(owner) + " " + std::to_string(gap);
  }
  printf("measured: writeback copies waited at the mirror for their OwnerSnoop (cycles, negative when the record waited):%s\n",
         summary.c_str());
  expect(waited >= 2, "fewer than two writeback copies reached the mirror ahead of their record");
  env.cov.require("mirror.fill_data");
  env.cov.require("mirror.rec.owner_snoop");
  expect_state(env, 1, line, ST_M);
  env.fabric.lag(home, mirror, CH_SNP, 0);
  env.fabric.lag(0, mirror, CH_DAT, 0);
  env.fabric.lag(2, mirror, CH_DAT, 0);
}

// The owner's victim crosses the Inv of another agent's RdOwn, and the mirror
// has written the victim copy before the lagging OwnerSnoop arrives
void test_victim_crosses_inv(Env& env) {
  u64 line = env.random_line(HOME);
  int home = slice_node(HOME), mirror = slice_node(MIRROR);
  int owner = 4, requester = 5;
  StreamLog log;
  log.attach(env);
  issue(env, owner, OP_STORE, line, 0, value_of(owner, 1));
  settle(env);
  env.fabric.lag(home, mirror, CH_SNP, 200);
  env.fabric.hold(owner, home, CH_DAT, true);
  issue(env, owner, OP_EVICT, line);
  env.run(5);
  issue(env, requester, OP_STORE, line, 8, value_of(requester, 1));

  bool retired = wait_for(env, [&] {
    return StreamLog::find(log.received, REC_OWNER_SNOOP, line, owner) >= 0 && env.stream[HOME].unretired == 0;
  }, 3000);
  expect(retired, "OwnerSnoop of an owner whose victim copy the mirror already had was not retired");
  expect(!agent(env, requester).idle(), "RdOwn completed without the crossing victim");
  LineData copy;
  bool copy_poison[2];
  env.mem[MIRROR]->read_line(mirror_line(line), copy, copy_poison);
  expect(copy == env.ref.golden(line), "mirror copy does not hold the victim data while the home waits for the victim");

  env.fabric.hold(owner, home, CH_DAT, false);
  settle(env);
  env.fabric.lag(home, mirror, CH_SNP, 0);
  expect_state(env, requester, line, ST_M);
  env.cov.require("snoop.victim_sent_answer");
  env.cov.require("mirror.rec.owner_snoop");
  issue(env, 6, OP_LOAD, line, 0);
  check_mirror_copies(env, "after the read that downgraded the new owner");
}

// The victim copy of a mirrored line is held in the fabric while a Fill and then
// a Fetch of its line reach the mirror, which must take the victim first
void test_victim_held_in_fabric(Env& env) {
  int mirror = slice_node(MIRROR);
  int owner = 3, reader = 5, nearby = 6, recovering = 7;
  StreamLog log;
  log.attach(env);

  u64 line = env.random_line(HOME);
  issue(env, owner, OP_STORE, line, 16, value_of(owner, 3));
  settle(env);
  env.fabric.hold(owner, mirror, CH_DAT, true);
  issue(env, owner, OP_EVICT, line);
  env.run(200);
  issue(env, reader, OP_LOAD, line, 16);
  finish(env, reader, "read from memory after the victim");
  env.run(50);
  issue(env, nearby, OP_LOAD, line, 16);
  env.run(400);
  expect(StreamLog::find(log.sent, REC_FILL, line) >= 0, "no Fill record for a nearby RdShared of a Shared line");
  expect(!agent(env, nearby).idle(), "FillData sent before the mirror had the held victim copy of its line");
  env.fabric.hold(owner, mirror, CH_DAT, false);
  finish(env, nearby, "FillData after the victim copy");
  settle(env);
  env.cov.require("mirror.fill_data");

  u64 second = env.random_line(HOME);
  issue(env, owner, OP_STORE, second, 40, value_of(owner, 4));
  settle(env);
  env.fabric.hold(owner, mirror, CH_DAT, true);
  issue(env, owner, OP_EVICT, second);
  env.run(200);
  env.mem[HOME]->poison_next_read(second, 1);
  issue(env, recovering, OP_LOAD, second, 40);
  env.run(400);
  expect(StreamLog::find(log.sent, REC_FETCH, second) >= 0, "no Fetch record for a poisoned home read of a mirrored line");
  expect(!agent(env, recovering).idle(), "RecoveryData sent before the mirror had the held victim copy of its line");
  env.fabric.hold(owner, mirror, CH_DAT, false);
  finish(env, recovering, "recovered read after the victim copy");
  settle(env);
  expect(!poisoned(env, recovering, second), "recovered read delivered with poison");
  env.cov.require("mirror.recovery_data");

  // Another line takes the victim's SF way: fifteen Shared lines and the
  // victim's line fill one set, so the new line gets the way the victim freed
  int set = 11 % env.sf_sets;
  std::vector<u64> lines;
  for (int i = 0; i <= SF_WAYS; ++i) lines.push_back(env.line_in_set(HOME, set, i));
  issue(env, owner, OP_STORE, lines[0], 0, value_of(owner, 5));
  for (int i = 1; i < SF_WAYS; ++i) issue(env, 16 + i % 15, OP_LOAD, lines[(size_t)i], 0);
  settle(env);
  int granted = StreamLog::find(log.sent, REC_GRANT, lines[0], owner);
  env.fabric.hold(owner, mirror, CH_DAT, true);
  issue(env, owner, OP_EVICT, lines[0]);
  env.run(200);
  size_t mark = log.sent.size();
  issue(env, 31, OP_STORE, lines[SF_WAYS], 8, value_of(31, 5));
  env.run(400);
  std::vector<StreamLog::Record> later(log.sent.begin() + (long)mark, log.sent.end());
  int taking = StreamLog::find(later, REC_INV, lines[SF_WAYS]);
  if (granted < 0 || taking < 0) {
    tb_fail("no Grant record for the owner or no Inv record for the line taking the way");
    return;
  }
  expect(later[(size_t)taking].way == log.sent[(size_t)granted].way, "the new line did not take the way the victim freed");
  expect(env.stream[HOME].unretired > 0, "a record of a line taking the way of a held victim was retired before the victim");
  env.fabric.hold(owner, mirror, CH_DAT, false);
  settle(env);
  issue(env, reader, OP_LOAD, lines[0], 0);
  settle(env);
  issue(env, nearby, OP_LOAD, lines[0], 0);
  settle(env);
  expect(log.count_sent(REC_FILL, lines[0]) == 1, "no Fill record for the victim's line");
}

// Grants on RSP and DAT overtake a held snoop on SNP, so the owner's early
// victims sit ahead of its InvWB in the mirror's queue for that agent
void test_early_victims(Env& env) {
  int home = slice_node(HOME);
  int owner = 8, requester = 9;
  StreamLog log;
  log.attach(env);
  u64 line = env.random_line(HOME);
  issue(env, owner, OP_STORE, line, 0, value_of(owner, 0));
  u64 other = env.random_line(HOME);
  int other_owner = 11, other_requester = 10;
  issue(env, other_owner, OP_STORE, other, 0, value_of(other_owner, 0));
  u64 read_line = env.random_line(HOME);
  int read_owner = 13, reader = 12;
  issue(env, read_owner, OP_STORE, read_line, 0, value_of(read_owner, 0));
  settle(env);
  env.fabric.hold(home, owner, CH_SNP, true);
  issue(env, requester, OP_STORE, line, 8, value_of(requester, 0));
  env.run(150);

  int early = 0;
  for (int i = 0; i < 20; ++i) {
    u64 next = env.random_line(HOME);
    issue(env, owner, OP_STORE, next, 8 * (i % 8), value_of(owner, i + 1));
    if (!wait_for(env, [&] { return agent(env, owner).state(next) == ST_M; }, 1500)) break;
    early++;
    issue(env, owner, OP_EVICT, next);
  }
  env.run(200);
  int ahead = 0;
  for (auto& copy : log.copies)
    if (copy.src == owner && copy.opcode == DAT_VICTIM_WB) ahead++;
  printf("measured: %d grants reached agent %d while its snoop was held, %d victim copies reached the mirror ahead of its InvWB\n",
         early, owner, ahead);
  // The window holds the OwnerSnoop and Grant of the snooped line and two records for each of 15 lines
  expect(early >= 15, "only " + std::to_string(early) + " early grants while the snoop was held, 15 fit the window");
  expect(ahead >= 15, "only " + std::to_string(ahead) + " victim copies reached the mirror ahead of the InvWB");

  // With the window full, the OwnerSnoop of another owner can not leave, so neither may its snoop
  int snoops_before = agent(env, other_owner).snoops_seen;
  int read_snoops_before = agent(env, read_owner).snoops_seen;
  issue(env, other_requester, OP_STORE, other, 8, value_of(other_requester, 0));
  issue(env, reader, OP_LOAD, read_line, 8);
  env.run(400);
  expect(agent(env, other_owner).snoops_seen == snoops_before, "owner invalidated while the record window was full");
  expect(agent(env, read_owner).snoops_seen == read_snoops_before, "owner downgraded while the record window was full");
  env.fabric.hold(home, owner, CH_SNP, false);
  settle(env, 60000);
  expect_state(env, requester, line, ST_M);
  expect_state(env, other_requester, other, ST_M);
  expect_state(env, reader, read_line, ST_S);
  check_mirror_copies(env, "after the held snoop was answered");
}

// Poisoned home reads of mirrored lines whose owner has a writeback pending
void test_poison_wb_pending(Env& env) {
  int home = slice_node(HOME), mirror = slice_node(MIRROR);
  u64 line = env.random_line(HOME);
  issue(env, 1, OP_STORE, line, 0, value_of(1, 12));
  settle(env);
  env.mem[HOME]->poison_next_read(line, 3);
  issue(env, 0, OP_LOAD, line, 0);
  settle(env);
  expect(!poisoned(env, 0, line), "poisoned data granted although the owner had dirty data");

  u64 second = env.random_line(HOME);
  issue(env, 1, OP_STORE, second, 8, value_of(1, 13));
  settle(env);
  env.fabric.hold(1, home, CH_DAT, true);
  env.fabric.hold(1, mirror, CH_DAT, true);
  issue(env, 1, OP_EVICT, second);
  env.mem[HOME]->poison_next_read(second, 3);
  issue(env, 2, OP_STORE, second, 16, value_of(2, 13));
  env.run(300);
  env.fabric.hold(1, home, CH_DAT, false);
  env.run(300);
  env.fabric.hold(1, mirror, CH_DAT, false);
  settle(env);
  expect(!poisoned(env, 2, second), "poisoned data granted although a dirty victim was pending");

  // A poisoned read after the victim, with the victim copy still on its way to the mirror
  u64 third = env.random_line(HOME);
  issue(env, 1, OP_STORE, third, 24, value_of(1, 14));
  settle(env);
  env.fabric.hold(1, mirror, CH_DAT, true);
  issue(env, 1, OP_EVICT, third);
  env.run(200);
  env.mem[HOME]->poison_next_read(third, 3);
  issue(env, 3, OP_LOAD, third, 24);
  env.run(300);
  env.fabric.hold(1, mirror, CH_DAT, false);
  settle(env);
  expect(!poisoned(env, 3, third), "poisoned data granted although the mirror had the victim's data");
  env.mem[HOME]->poison_next_read(line, 0);
  env.mem[HOME]->poison_next_read(second, 0);
  env.mem[HOME]->poison_next_read(third, 0);
}

// One poisoned home read, repaired from the mirror. Returns the cycles from the
// poisoned beat to beat 1 of the grant, or -1 on a failure already reported.
long poison_round(Env& env, StreamLog& log, RecoveryProbe& probe, int requester, bool own, int beat_mask, int round) {
  u64 line = env.random_line(HOME);
  int writer = (requester + 1) % AGENTS;
  // New data in both copies first, so that the repaired line differs from the initial image
  issue(env, writer, OP_STORE, line, 8 * (round % 8), value_of(writer, round));
  settle(env);
  issue(env, writer, OP_EVICT, line);
  settle(env);
  if (!own) {
    // A sharer that is not nearby, so the read goes to memory
    issue(env, writer, OP_LOAD, line, 0);
    settle(env);
  }
  LineData before = env.ref.golden(line);
  size_t sent_before = log.sent.size();
  probe.arm(line);
  env.mem[HOME]->poison_next_read(line, beat_mask);
  issue(env, requester, own ? OP_STORE : OP_LOAD, line, 8 * (round % 8), value_of(requester, round + 50));
  finish(env, requester, "poisoned read of a mirrored line");
  settle(env);
  if (tb_failed()) return -1;
  std::string what = std::string(own ? "RdOwn" : "RdShared") + " of a mirrored line with a poisoned home read";
  if (!probe.poisoned_beat || !probe.grant_beat1) {
    tb_fail(what + ": no poisoned beat or no grant seen");
    return -1;
  }
  expect(!probe.grant_poison && !poisoned(env, requester, line), what + " was granted with poison");
  expect(probe.rewrite && !probe.rewrite_poisoned, what + ": home copy not rewritten with good data");
  LineData home_copy;
  bool home_poison[2];
  env.mem[HOME]->read_line(line, home_copy, home_poison);
  expect(home_copy == before && !home_poison[0] && !home_poison[1], what + ": home copy not repaired");

  std::vector<StreamLog::Record> records(log.sent.begin() + (long)sent_before, log.sent.end());
  int fetch = StreamLog::find(records, REC_FETCH, line);
  expect(fetch >= 0, what + ": no Fetch record");
  if (own) {
    // The Grant record waits for good data, and the OwnAck for the Grant record
    int grant = StreamLog::find(records, REC_GRANT, line, requester);
    expect(grant > fetch, what + ": Grant record not after the Fetch");
    expect(grant >= 0 && records[(size_t)grant].cycle <= probe.grant_beat1, what + ": OwnAck before its Grant record");
  }
  return (long)(probe.grant_beat1 - probe.poisoned_beat);
}

void test_poison_recovery(Env& env, bool own) {
  StreamLog log;
  log.attach(env);
  RecoveryProbe probe;
  probe.attach(env, log);
  for (int round = 0; round < 3 && !tb_failed(); ++round) poison_round(env, log, probe, 10 + round, own, round + 1, round);
  env.cov.require("mirror.recovery_data");
}

// Poisoned home reads behind IoRdData, and with the mirror copy poisoned too
void test_poison_both(Env& env) {
  StreamLog log;
  log.attach(env);

  // An RdIO is repaired like a grant
  u64 line = env.random_line(HOME);
  u64 forwarded = env.cov.get("poison.forwarded_to_agent");
  env.mem[HOME]->poison_next_read(line, 1);
  issue(env, 3, OP_RDIO, line);
  settle(env);
  expect(log.count_sent(REC_FETCH, line) == 1, "no Fetch record for a poisoned RdIO of a mirrored line");
  expect(env.cov.get("poison.forwarded_to_agent") == forwarded, "RdIO of a mirrored line delivered with poison");

  // Mirror copy poisoned too, the home's second read is good: FillFail, then good data
  u64 second = env.random_line(HOME);
  env.mem[HOME]->poison_next_read(second, 2);
  env.mem[MIRROR]->poison_stored(mirror_line(second), 2);
  issue(env, 4, OP_LOAD, second, 40);
  settle(env);
  expect(log.count_sent(REC_FETCH, second) == 1, "no Fetch record for a poisoned home read");
  expect(env.cov.get("mirror.fill_fail") == 1, "no FillFail for a Fetch of a poisoned mirror copy");
  expect(!poisoned(env, 4, second), "grant poisoned although the home's second read was good");

  // Both copies stored poisoned: the grant carries the poison
  u64 third = env.random_line(HOME);
  env.mem[HOME]->poison_stored(third, 1);
  env.mem[MIRROR]->poison_stored(mirror_line(third), 1);
  issue(env, 5, OP_LOAD, third, 0);
  settle(env);
  expect(env.cov.get("mirror.fill_fail") == 2, "no FillFail for the second poisoned mirror copy");
  expect(poisoned(env, 5, third), "grant of a line poisoned in both copies delivered without poison");
  env.run(500);
  env.cov.require("errlog.code" + std::to_string(ERR_POISON_FORWARDED));
}

// With direct transfer, a RdOwn whose owner answers the InvFwd with victim-sent falls back to a
// home read. Its Grant record has already gone out with the InvFwd, so a poisoned read is granted
// with its poison and no Fetch is sent.
void test_dct_fallback_poison(Env& env) {
  StreamLog log;
  log.attach(env);
  int home = slice_node(HOME);
  u64 line = env.random_line(HOME);
  issue(env, 1, OP_RDOWN, line);
  settle(env);
  expect_state(env, 1, line, ST_E);

  // The clean victim is held in the fabric, so the InvFwd finds the line already gone
  env.fabric.hold(1, home, CH_DAT, true);
  issue(env, 1, OP_EVICT, line);
  env.run(50);
  u64 reads = env.mem[HOME]->reads;
  u64 forwarded = env.cov.get("errlog.code" + std::to_string(ERR_POISON_FORWARDED));
  u64 fwd_seen = env.cov.get("snoop.inv_fwd.I");
  env.mem[HOME]->poison_next_read(line, 2);
  issue(env, 0, OP_RDOWN, line);
  env.run(300);
  expect(!agent(env, 0).idle(), "RdOwn completed without the crossing victim");
  env.fabric.hold(1, home, CH_DAT, false);
  settle(env);
  env.run(500);

  expect(env.cov.get("snoop.inv_fwd.I") > fwd_seen, "the owner got no InvFwd after its victim left");
  expect(env.mem[HOME]->reads == reads + 1, "the fallback did not read home memory exactly once");
  expect(agent(env, 0).last_grant_opcode == DAT_OWN_ACK, "the fallback was not granted by OwnAck");
  expect(poisoned(env, 0, line), "the poisoned fallback read was granted without poison");
  expect(log.count_sent(REC_FETCH, line) == 0, "the fallback read sent a Fetch");
  expect(log.count_sent(REC_GRANT, line) == 2, "the forward did not send its Grant record");
  expect(env.cov.get("errlog.code" + std::to_string(ERR_POISON_FORWARDED)) > forwarded,
         "the poisoned fallback grant was not logged as POISON_FORWARDED");
}

// Poisoned read of a mirrored line, corrected within 150 cycles of the poisoned beat
void test_poison_time(Env& env) {
  StreamLog log;
  log.attach(env);
  RecoveryProbe probe;
  probe.attach(env, log);
  long worst = 0;
  for (int round = 0; round < 8 && !tb_failed(); ++round) {
    long cycles = poison_round(env, log, probe, 12 + round, round & 1, 1 + (round >> 1) % 3, round);
    worst = std::max(worst, cycles);
  }
  if (tb_failed()) return;
  printf("measured: poisoned beat to beat 1 of the corrected grant %ld cycles (target 150), home copy rewritten\n", worst);
  expect(worst <= 150, "poison recovery took " + std::to_string(worst) + " cycles, target 150");
}

// RdIO and WrIO of lines owned by another agent: OwnerSnoop before the snoop,
// then HomeWrite and its HomeData for the write
void test_io_owned(Env& env) {
  StreamLog log;
  log.attach(env);
  for (int round = 0; round < 4; ++round) {
    u64 line = env.random_line(HOME);
    int owner = 5 + round, writer = 14 + round;
    issue(env, owner, OP_STORE, line, 8 * round, value_of(owner, round));
    settle(env);
    if (round & 1) {
      issue(env, writer, OP_RDIO, line);
      settle(env);
      expect_state(env, owner, line, ST_S);
      issue(env, owner, OP_STORE, line, 8, value_of(owner, round + 10));
      settle(env);
    }
    issue(env, writer, OP_WRIO, line, 0, 0, round < 2 ? ~0ULL : 0x0ff000000000ff0fULL);
    settle(env);
    expect_state(env, owner, line, ST_I);
    expect(log.count_sent(REC_OWNER_SNOOP, line) == 1 + (round & 1), "no OwnerSnoop record for each snoop of the owner");
    expect(log.count_sent(REC_HOME_WRITE, line) == 1, "no HomeWrite record for a WrIO of a mirrored line");
    issue(env, 20, OP_LOAD, line, 8);
    settle(env);
  }
  // The same requests parked behind the owner's own RdOwn, which the lagging
  // record stream keeps Busy, so they are served when the park list wakes them
  env.fabric.lag(slice_node(HOME), slice_node(MIRROR), CH_SNP, 200);
  for (int round = 0; round < 4; ++round) {
    u64 line = env.random_line(HOME);
    int owner = 9 + round, other = 24 + round;
    issue(env, owner, OP_STORE, line, 16, value_of(owner, round + 20));
    env.run(60);
    issue(env, other, round & 1 ? OP_RDIO : OP_WRIO, line, 0, 0, 0x00ff00ff00ff00ffULL);
    settle(env);
    expect(log.count_sent(REC_OWNER_SNOOP, line) == 1, "no OwnerSnoop record for the snoop of the owner");
  }
  env.fabric.lag(slice_node(HOME), slice_node(MIRROR), CH_SNP, 0);
  check_mirror_copies(env, "after the IO requests");
  env.cov.require("mirror.home_data");
}

// A double-bit SF error loses the Exclusive entry of a mirrored line. The
// tainted miss of the next RdOwn invalidates every agent, the old owner answers
// with its InvWB, and the stream must keep moving.
void test_tainted_owner(Env& env) {
  u64 line = env.random_line(HOME);
  u32 inject = (1u << ECC_INJECT_ARM_BIT) | (1u << ECC_INJECT_DOUBLE_BIT) | (3u << ECC_INJECT_BIT_A_LSB) |
               (9u << ECC_INJECT_BIT_B_LSB);
  env.write_reg(HOME, REG_ECC_INJECT, inject);
  issue(env, 0, OP_STORE, line, 0, value_of(0, 70));
  settle(env);
  env.ref.expect_error(HOME, ERR_SF_UNCORRECTABLE, 1, 4);
  // The old owner's InvWB copy answers a record that names no owner
  env.ref.expect_error(MIRROR, ERR_DAT_UNEXPECTED, 0, 1);
  issue(env, 1, OP_STORE, line, 8, value_of(1, 70));
  finish(env, 1, "the RdOwn of a tainted mirrored line whose lost owner answers with InvWB");
  settle(env);
  expect_state(env, 1, line, ST_M);
  expect_state(env, 0, line, ST_I);
  issue(env, 2, OP_LOAD, line, 0);
  settle(env);
  check_mirror_copies(env, "after the tainted miss");
  issue(env, 3, OP_STORE, line, 16, value_of(3, 70));
  settle(env);
  env.run(500);
}

// The same lost entry, but the tainted miss is a RdShared. The old owner's InvWB copy must be
// taken at the mirror before 48 more records retire, or a later Fill or Inv record of the line
// waits for it for good.
void test_tainted_rdshared(Env& env) {
  u64 line = env.random_line(HOME);
  u64 set_mask = (u64)(env.sf_sets - 1);
  int nearby = 4;
  expect((env.cfg.nearby_mask >> nearby) & 1, "test needs agent 4 in NEARBY_MASK");
  u32 inject = (1u << ECC_INJECT_ARM_BIT) | (1u << ECC_INJECT_DOUBLE_BIT) | (3u << ECC_INJECT_BIT_A_LSB) |
               (9u << ECC_INJECT_BIT_B_LSB);
  env.write_reg(HOME, REG_ECC_INJECT, inject);
  issue(env, 0, OP_STORE, line, 8, value_of(0, 71));
  settle(env);
  env.ref.expect_error(HOME, ERR_SF_UNCORRECTABLE, 1, 4);
  expect_state(env, 0, line, ST_M);

  StreamLog log;
  log.attach(env);
  std::vector<int> seen(AGENTS);
  for (int a = 0; a < AGENTS; ++a) seen[(size_t)a] = agent(env, a).snoops_seen;
  u64 loads = env.ref.loads_checked;
  issue(env, 1, OP_LOAD, line, 8);
  finish(env, 1, "the RdShared that misses in the tainted set");
  settle(env);
  expect(env.ref.loads_checked == loads + 1, "the RdShared in a tainted set returned no checked load");
  for (int a = 0; a < AGENTS; ++a)
    expect(agent(env, a).snoops_seen > seen[(size_t)a],
           "agent " + std::to_string(a) + " got no snoop from a RdShared miss in a tainted set");
  expect_state(env, 0, line, ST_I);
  expect_state(env, 1, line, ST_S);
  expect(log.copies.size() == 1 && log.copies[0].src == 0 && log.copies[0].opcode == DAT_INV_WB &&
             log.copies[0].line == line,
         "expected one InvWB copy of the line from agent 0 at the mirror");

  // At least 48 records of lines outside the tainted set, so an untaken copy would be dropped
  size_t before = log.received.size();
  int filler = 0;
  while (filler < 32) {
    u64 other = env.random_line(HOME);
    if ((other & set_mask) == (line & set_mask)) continue;
    int id = 8 + filler % 16;
    issue(env, id, OP_STORE, other, 0, value_of(id, 72 + filler));
    filler++;
  }
  settle(env, 40000);
  env.run(300);
  expect(log.received.size() >= before + 48, "fewer than 48 records after the tainted RdShared");
  check_mirror_copies(env, "after the records that follow the tainted RdShared");

  // The line is asked for again: a Fill record, then an ownership grant and a Dgd of the new owner
  issue(env, nearby, OP_LOAD, line, 8);
  finish(env, nearby, "the nearby RdShared of the line after the tainted miss");
  issue(env, 2, OP_STORE, line, 16, value_of(2, 71));
  finish(env, 2, "the RdOwn of the line after the tainted miss");
  issue(env, 3, OP_LOAD, line, 16);
  finish(env, 3, "the RdShared of the new owner's line");
  settle(env);
  expect_state(env, 2, line, ST_S);
  expect(log.count_sent(REC_FILL, line) == 1, "no Fill record for the nearby read of the Shared line");
  expect(env.ref.loads_checked == loads + 3, "a load of the line after the tainted miss was not checked");

  // Home and mirror copy agree once traffic is quiet
  check_mirror_copies(env, "after the line was asked for again");
  LineData home_copy, mirror_copy;
  bool home_poison[2], mirror_poison[2];
  env.mem[HOME]->read_line(line, home_copy, home_poison);
  env.mem[MIRROR]->read_line(mirror_line(line), mirror_copy, mirror_poison);
  expect(!home_poison[0] && !home_poison[1] && home_copy == env.ref.golden(line),
         "home copy: expected " + hex_line(env.ref.golden(line)) + ", seen " + hex_line(home_copy));
  expect(!mirror_poison[0] && !mirror_poison[1] && mirror_copy == home_copy,
         "mirror copy " + hex_line(mirror_copy) + " differs from the home copy " + hex_line(home_copy));
  env.run(500);
}

// Mirror fills: nearby RdShared of a Shared line, a reader that is not nearby,
// a nearby miss and a nearby read with fills turned off
void test_fill(Env& env) {
  StreamLog log;
  log.attach(env);
  std::map<u64, int> reads;
  env.mem[HOME]->on_ar = [&](u64 axi_line, u64) { reads[axi_line]++; };
  int nearby = 4;
  expect((env.cfg.nearby_mask >> nearby) & 1, "test needs agent 4 in NEARBY_MASK");

  u64 line = env.random_line(HOME);
  issue(env, 1, OP_STORE, line, 0, value_of(1, 20));
  settle(env);
  issue(env, 2, OP_LOAD, line, 0);
  settle(env);
  int before = reads[line];
  issue(env, nearby, OP_LOAD, line, 0);
  settle(env);
  expect(log.count_sent(REC_FILL, line) == 1, "no Fill record for a nearby read of a Shared line");
  expect(reads[line] == before, "home read memory for a mirror fill");
  expect_state(env, nearby, line, ST_S);
  env.cov.require("agent.fill_data");

  before = reads[line];
  issue(env, 6, OP_LOAD, line, 0);
  settle(env);
  expect(log.count_sent(REC_FILL, line) == 1, "Fill record for a reader outside NEARBY_MASK");
  expect(reads[line] == before + 1, "read outside NEARBY_MASK not served from home memory");

  u64 miss = env.random_line(HOME);
  issue(env, 5, OP_LOAD, miss, 0);
  settle(env);
  expect(log.count_sent(REC_FILL, miss) == 0, "a nearby miss used a mirror fill");
  expect(reads[miss] == 1, "nearby miss did not read home memory");

  // Fills off, mirroring still on
  env.cfg.fill_en = false;
  env.write_reg(HOME, REG_CTRL, 1u << CTRL_MIRROR_ON_BIT);
  u64 other = env.random_line(HOME);
  issue(env, 2, OP_LOAD, other, 0);
  settle(env);
  issue(env, nearby, OP_LOAD, other, 0);
  settle(env);
  expect(log.count_sent(REC_FILL, other) == 0, "Fill record with CTRL.FILL_EN clear");
  expect(reads[other] == 2, "nearby read with fills off not served from home memory");
  env.cfg.fill_en = true;
  env.write_reg(HOME, REG_CTRL, (1u << CTRL_MIRROR_ON_BIT) | (1u << CTRL_FILL_EN_BIT));
  env.mem[HOME]->on_ar = nullptr;

  // A Fill record closes the request at the home, so eight fills and then
  // eight open misses never make a ninth open request
  for (int i = 0; i < MAX_OPEN_PER_AGENT; ++i) {
    u64 shared = env.random_line(HOME);
    issue(env, 2, OP_LOAD, shared, 0);
    settle(env);
    issue(env, nearby, OP_LOAD, shared, 0);
    settle(env);
  }
  env.mem[HOME]->latency = 400;
  for (int i = 0; i < MAX_OPEN_PER_AGENT; ++i) issue(env, nearby, OP_LOAD, env.random_line(HOME), 0);
  settle(env);
  env.mem[HOME]->latency = env.cfg.mem_latency;
  expect(env.cov.get("agent.fill_data") >= 1 + MAX_OPEN_PER_AGENT, "fewer fills than nearby reads of Shared lines");
}

// The mirror copy is poisoned in the partner's memory: FillFail, then a home read
void test_fill_fail(Env& env) {
  StreamLog log;
  log.attach(env);
  int nearby = 4;
  u64 line = env.random_line(HOME);
  issue(env, 1, OP_LOAD, line, 0);
  settle(env);
  env.mem[MIRROR]->poison_stored(mirror_line(line), 1);
  int reads = 0;
  env.mem[HOME]->on_ar = [&](u64 axi_line, u64) {
    if (axi_line == line) reads++;
  };
  issue(env, nearby, OP_LOAD, line, 0);
  settle(env);
  expect(log.count_sent(REC_FILL, line) == 1, "no Fill record for a nearby read of a Shared line");
  expect(reads == 1, "home did not read its memory after FillFail");
  expect(!poisoned(env, nearby, line), "read after FillFail delivered with poison");
  expect_state(env, nearby, line, ST_S);
  env.cov.require("mirror.fill_fail");
  env.mem[HOME]->on_ar = nullptr;

  // A new owner's writeback rewrites the mirror copy and clears its poison
  issue(env, 2, OP_STORE, line, 8, value_of(2, 30));
  settle(env);
  issue(env, 2, OP_EVICT, line);
  settle(env);
  env.run(300);
  LineData copy;
  bool copy_poison[2];
  env.mem[MIRROR]->read_line(mirror_line(line), copy, copy_poison);
  expect(!copy_poison[0] && !copy_poison[1] && copy == env.ref.golden(line), "mirror copy not rewritten by the next writeback");
}

// Sixteen owned lines fill one SF set and further lines of the set take their
// ways. Each evicted owner's OwnerSnoop must reach the stream before any record
// of the line that takes its way.
void test_evict_owned_way_reuse(Env& env) {
  int home = slice_node(HOME), mirror = slice_node(MIRROR);
  int set = 9 % env.sf_sets;
  StreamLog log;
  log.attach(env);
  std::vector<u64> lines;
  for (int i = 0; i < SF_WAYS + 4; ++i) lines.push_back(env.line_in_set(HOME, set, i));
  for (int i = 0; i < SF_WAYS; ++i) issue(env, i, OP_STORE, lines[(size_t)i], 0, value_of(i, 40));
  settle(env);
  env.fabric.lag(home, mirror, CH_SNP, 150);
  for (int i = 0; i < 4; ++i) env.fabric.lag(i, mirror, CH_DAT, 100 * i);
  for (int i = SF_WAYS; i < SF_WAYS + 4; ++i) {
    issue(env, i, OP_STORE, lines[(size_t)i], 8, value_of(i, 41));
    finish(env, i, "RdOwn that evicts an owned line");
  }
  settle(env, 40000);
  for (int i = 0; i < 4; ++i) env.fabric.lag(i, mirror, CH_DAT, 0);
  env.fabric.lag(home, mirror, CH_SNP, 0);

  // Replay the stream of the set: a way named by a Grant stays owned until its OwnerSnoop
  std::map<int, std::pair<u64, int>> owned;
  int reused = 0;
  for (auto& record : log.sent) {
    if (record.set != set || record.slice != HOME) continue;
    auto held = owned.find(record.way);
    if (record.opcode == REC_OWNER_SNOOP && held != owned.end() && held->second.first == record.line) {
      owned.erase(held);
      continue;
    }
    if ((record.opcode == REC_INV || record.opcode == REC_GRANT) && held != owned.end() && held->second.first != record.line) {
      char text[200];
      snprintf(text, sizeof text, "record of line 0x%llx takes way %d before the OwnerSnoop of owned line 0x%llx",
               (unsigned long long)record.line, record.way, (unsigned long long)held->second.first);
      tb_fail(text);
      return;
    }
    for (int i = SF_WAYS; i < SF_WAYS + 4; ++i)
      if (record.opcode == REC_INV && record.line == lines[(size_t)i]) reused++;
    if (record.opcode == REC_GRANT) owned[record.way] = {record.line, record.owner};
  }
  expect(reused == 4, "expected one Inv record for each of the four lines that take a way");
  check_mirror_copies(env, "after the evictions");
  for (int i = SF_WAYS; i < SF_WAYS + 4; ++i) expect_state(env, i, lines[(size_t)i], ST_M);
  env.cov.require("snoop.back_invalidate");
  env.cov.require("mirror.rec.owner_snoop");
}

// Mirror-side memory events of one line, for a read that must not pass a write
struct MirrorWriteProbe {
  Env& env;
  u64 line = 0;
  u64 aw = 0, b = 0, ar = 0;
  bool ar_before_b = false;

  explicit MirrorWriteProbe(Env& environment) : env(environment) {
    AxiMem& memory = *env.mem[MIRROR];
    memory.on_aw = [this](u64 axi_line, u64 cycle) {
      if (axi_line == mirror_line(line) && !aw) aw = cycle;
    };
    memory.on_b = [this](u64 axi_line, u64 cycle) {
      if (axi_line == mirror_line(line) && !b) b = cycle;
    };
    memory.on_ar = [this](u64 axi_line, u64 cycle) {
      if (axi_line != mirror_line(line) || ar) return;
      ar = cycle;
      ar_before_b = !b;
    };
  }
  ~MirrorWriteProbe() {
    env.mem[MIRROR]->on_aw = nullptr;
    env.mem[MIRROR]->on_b = nullptr;
    env.mem[MIRROR]->on_ar = nullptr;
    env.mem[MIRROR]->hold_mirror_writes = false;
  }
  void arm(u64 target) {
    line = target;
    aw = b = ar = 0;
    ar_before_b = false;
  }
};

// A poisoned home read of a line whose last owner's victim is in the mirror's
// pool while mirror writes wait at AW. In the first round the victim copy is
// held in the fabric until the Fetch has reached the mirror, so the Fetch takes
// it. In the second the copy arrives first and is written on arrival.
void test_poison_victim_pool(Env& env) {
  int mirror = slice_node(MIRROR);
  const int owner = 3;
  StreamLog log;
  log.attach(env);
  MirrorWriteProbe probe(env);
  u64 hold = (u64)env.cfg.get_int("aw_hold", 400);

  for (int round = 0; round < 2 && !tb_failed(); ++round) {
    int requester = 7 + round;
    bool copy_late = round == 0;
    std::string what = copy_late ? "victim copy taken by the Fetch" : "victim copy written on arrival";
    u64 line = env.random_line(HOME);
    issue(env, owner, OP_STORE, line, 24, value_of(owner, 19 + round));
    settle(env);
    LineData before = env.ref.golden(line);
    LineData mirror_before;
    bool mirror_poison[2];
    env.mem[MIRROR]->read_line(mirror_line(line), mirror_before, mirror_poison);
    expect(mirror_before != before, what + ": the mirror copy already holds the victim's data");

    // Victim out, home copy current, mirror copy stale
    probe.arm(line);
    env.mem[MIRROR]->hold_mirror_writes = true;
    if (copy_late) env.fabric.hold(owner, mirror, CH_DAT, true);
    issue(env, owner, OP_EVICT, line);
    env.run(200);
    expect(!probe.aw, what + ": the mirror write of the victim passed AW while held");

    size_t received = log.received.size();
    env.mem[HOME]->poison_next_read(line, 1 + round);
    issue(env, requester, OP_LOAD, line, 24);
    auto fetch_in = [&] {
      for (size_t i = received; i < log.received.size(); ++i)
        if (log.received[i].opcode == REC_FETCH && log.received[i].line == line) return true;
      return false;
    };
    if (!wait_for(env, fetch_in, 3000)) {
      tb_fail(what + ": no Fetch record reached the mirror after the poisoned home read");
      return;
    }
    if (copy_late) {
      env.run(100);
      expect(!agent(env, requester).idle(), what + ": RecoveryData sent before the victim copy reached the mirror");
      env.fabric.hold(owner, mirror, CH_DAT, false);
    }
    env.run(hold);
    expect(!probe.ar, what + ": mirror read of the line issued while the victim's write waited at AW");
    expect(!agent(env, requester).idle(), what + ": the read was granted while the victim's mirror write waited at AW");
    env.mem[MIRROR]->hold_mirror_writes = false;
    finish(env, requester, what + ": recovered read");
    settle(env);
    if (tb_failed()) return;

    printf("%s: mirror AW at %llu, B at %llu, mirror AR at %llu\n", what.c_str(), (unsigned long long)probe.aw,
           (unsigned long long)probe.b, (unsigned long long)probe.ar);
    expect(probe.aw && probe.b && probe.ar, what + ": no mirror write or no mirror read of the line");
    expect(!probe.ar_before_b, what + ": mirror read of the line issued before the B of the victim's write");
    expect(StreamLog::find(log.sent, REC_FETCH, line) >= 0, what + ": no Fetch record");
    expect(!poisoned(env, requester, line), what + ": the read was granted with poison");
    LineData home_copy;
    bool home_poison[2];
    env.mem[HOME]->read_line(line, home_copy, home_poison);
    expect(home_copy == before && !home_poison[0] && !home_poison[1],
           what + ": the home copy does not hold the victim's data after the recovery");
  }
  check_mirror_copies(env, "after the recoveries");
  env.cov.require("mirror.recovery_data");
}

// 64 poisoned home reads of mirrored lines at once while owners' victims arrive
void test_recovery_burst(Env& env) {
  int burst = env.cfg.get_int("burst", 64);
  StreamLog log;
  log.attach(env);
  std::vector<u64> owned;
  int owners = env.cfg.get_int("burst_owners", 16);
  for (int a = AGENTS - owners; a < AGENTS; ++a)
    for (int k = 0; k < 2; ++k) {
      u64 line = env.random_line(HOME);
      owned.push_back(line);
      issue(env, a, OP_STORE, line, 8 * k, value_of(a, 60 + k));
    }
  settle(env);
  std::vector<u64> reads;
  std::set<u64> rewritten;
  for (int i = 0; i < burst; ++i) {
    u64 line = env.random_line(HOME);
    reads.push_back(line);
    env.mem[HOME]->poison_next_read(line, 1 + i % 3);
  }
  env.mem[HOME]->on_write = [&](u64 axi_line, bool poison, u64) {
    if (!poison) rewritten.insert(axi_line);
  };
  u64 start = tb_cycle;
  for (int i = 0; i < burst; ++i) issue(env, i % AGENTS, OP_LOAD, reads[(size_t)i], 8 * (i % 8));
  // An owned line may already have left to make room for a read
  for (size_t k = 0; k < owned.size(); ++k) {
    int id = AGENTS - owners + (int)k / 2;
    if (agent(env, id).state(owned[k]) != ST_I) issue(env, id, OP_EVICT, owned[k]);
  }
  settle(env, 60000);
  u64 took = tb_cycle - start;
  int clean = 0, repaired = 0;
  for (int i = 0; i < burst; ++i) {
    u64 line = reads[(size_t)i];
    if (agent(env, i % AGENTS).state(line) == ST_S && !poisoned(env, i % AGENTS, line)) clean++;
    if (rewritten.count(line)) repaired++;
  }
  printf("measured: %d poisoned reads of mirrored lines with %d victims arriving: %d granted clean, %d home copies rewritten, %llu cycles\n",
         burst, 2 * owners, clean, repaired, (unsigned long long)took);
  expect(clean == burst, std::to_string(burst - clean) + " poisoned reads not repaired from the mirror");
  expect(repaired == burst, std::to_string(burst - repaired) + " home copies not rewritten");
  expect(env.cov.get("mirror.recovery_data") >= (u64)burst, "fewer RecoveryData than poisoned reads");
  env.mem[HOME]->on_write = nullptr;
}

void start_random(Env& env, int slice, int ops) {
  env.pool.clear();
  for (int i = 0; i < env.cfg.lines; ++i) env.pool.push_back(env.random_line(slice));
  for (auto& each : env.agents) {
    each->pool = &env.pool;
    each->ops_left = ops;
    each->generating = true;
  }
}

// Traffic from the first cycles of mirroring, then mirroring off, a reset of
// slice 1 with credits and an APB access in its first cycle, and mirroring on again
void test_first_cycle(Env& env) {
  start_random(env, -1, env.cfg.ops);
  wait_random(env);
  if (!env.drain()) return;
  env.finish_checks();
  if (tb_failed()) return;
  for (int s = 0; s < SLICES_IN_TB; ++s) env.write_reg(s, REG_CTRL, 0);
  for (int s = 0; s < SLICES_IN_TB; ++s) {
    env.wait_until([&] { return ((env.read_reg(s, REG_STATUS) >> STATUS_MIRROR_ACTIVE_BIT) & 1) == 0; }, 5000,
                   "STATUS.MIRROR_ACTIVE to clear");
    env.mirror_active[s] = false;
  }
  env.run(200);
  env.cov.require("irq.bit" + std::to_string(IRQ_MIRROR_OFF_DONE));
  env.reset_slice(MIRROR, 5, true);
  env.wait_until([&] { return (env.read_reg(MIRROR, REG_STATUS) >> STATUS_INIT_DONE_BIT) & 1; }, 20000,
                 "STATUS.INIT_DONE after the reset");
  for (int s = 0; s < SLICES_IN_TB; ++s) env.copy_to_mirror(s);
  for (int s = 0; s < SLICES_IN_TB; ++s) env.mirror_on(s);
  start_random(env, -1, env.cfg.ops);
  wait_random(env);
}

// Unloaded read misses from nearby agents with fills on: AR within 6 cycles, no fill
void test_latency(Env& env) {
  u64 request_cycle = 0, ar_cycle = 0, last_r_cycle = 0, beat_cycle = 0, target = 0;
  u64 worst_ar = 0, worst_beat = 0;
  StreamLog log;
  log.attach(env);
  log.also_in = [&](int slice, int channel, const Flit& flit) {
    if (slice == HOME && channel == CH_REQ && (flit.get(REQ_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == target) request_cycle = tb_cycle;
  };
  log.also_out = [&](int slice, int channel, const Flit& flit) {
    if (slice == HOME && channel == CH_DAT && !flit.bit(DAT_BEAT_LSB) &&
        (flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == target && !beat_cycle)
      beat_cycle = tb_cycle;
  };
  env.mem[HOME]->on_ar = [&](u64 line, u64 cycle) {
    if (line == target && !ar_cycle) ar_cycle = cycle;
  };
  env.mem[HOME]->on_last_r = [&](u64 line, u64 cycle) {
    if (line == target) last_r_cycle = cycle;
  };
  expect(env.mirror_active[HOME] && env.cfg.fill_en, "test needs mirroring and fills on");
  for (int round = 0; round < 8; ++round) {
    int id = round;
    expect((env.cfg.nearby_mask >> id) & 1, "test needs agents 0 to 7 in NEARBY_MASK");
    target = env.random_line(HOME);
    request_cycle = ar_cycle = last_r_cycle = beat_cycle = 0;
    issue(env, id, OP_LOAD, target);
    settle(env);
    if (!request_cycle || !ar_cycle || !last_r_cycle || !beat_cycle) {
      tb_fail("latency probe saw no request, AR, R or DAT");
      return;
    }
    expect(log.count_sent(REC_FILL, target) == 0, "a nearby read miss used a mirror fill");
    worst_ar = std::max(worst_ar, ar_cycle - request_cycle);
    worst_beat = std::max(worst_beat, beat_cycle - last_r_cycle);
  }
  printf("measured: request to AR %llu cycles (target 6), last R beat to first DAT beat %llu cycles (target 3), "
         "mirroring on, nearby requesters, fills on\n",
         (unsigned long long)worst_ar, (unsigned long long)worst_beat);
  expect(worst_ar <= 6, "request to AR took " + std::to_string(worst_ar) + " cycles, target 6");
  expect(worst_beat <= 3, "last R beat to first DAT beat took " + std::to_string(worst_beat) + " cycles, target 3");
  env.mem[HOME]->on_ar = nullptr;
  env.mem[HOME]->on_last_r = nullptr;
}

// Upgrade from the sole sharer with mirroring on (slice 0) and off (slice 1) in one build
void test_upgrade_delta(Env& env) {
  expect(env.mirror_active[0] && !env.mirror_active[1], "test needs mirroring on at slice 0 only (+mirror_slices=1)");
  u64 target = 0;
  u64 request_cycle = 0, ack_cycle = 0;
  StreamLog log;
  log.attach(env);
  log.also_in = [&](int, int channel, const Flit& flit) {
    if (channel == CH_REQ && flit.get(REQ_OPC_LSB, REQ_OPC_W) == (u64)REQ_UPGRADE &&
        (flit.get(REQ_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == target)
      request_cycle = tb_cycle;
  };
  log.also_out = [&](int, int channel, const Flit& flit) {
    if (channel == CH_RSP && flit.get(RSP_OPC_LSB, RSP_OPC_W) == (u64)RSP_UPGRADE_ACK &&
        (flit.get(RSP_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == target && !ack_cycle)
      ack_cycle = tb_cycle;
  };
  // The first grant after turn-on waits for the first MirrorAck, so one store runs before the rounds
  issue(env, 15, OP_STORE, env.random_line(0), 0, value_of(15, 99));
  settle(env);
  u64 worst[2] = {0, 0}, best[2] = {~0ULL, ~0ULL};
  for (int round = 0; round < 16; ++round) {
    int slice = round & 1;
    int id = round / 2;
    target = env.random_line(slice);
    issue(env, id, OP_LOAD, target);
    settle(env);
    request_cycle = ack_cycle = 0;
    issue(env, id, OP_STORE, target, 0, value_of(id, round));
    settle(env);
    if (!request_cycle || !ack_cycle) {
      tb_fail("upgrade probe saw no Upgrade or no UpgradeAck");
      return;
    }
    worst[slice] = std::max(worst[slice], ack_cycle - request_cycle);
    best[slice] = std::min(best[slice], ack_cycle - request_cycle);
  }
  printf("measured: sole-sharer upgrade %llu to %llu cycles with mirroring on, %llu to %llu with it off (target at most 2 more)\n",
         (unsigned long long)best[0], (unsigned long long)worst[0], (unsigned long long)best[1], (unsigned long long)worst[1]);
  expect(worst[0] <= worst[1] + 2, "mirror-on upgrade is " + std::to_string((long)worst[0] - (long)worst[1]) +
                                       " cycles slower than mirror-off, target 2");
  env.cov.require("mirror.rec.grant");
}


// Owners of many dirty lines write them back at once while the mirror's memory
// holds every mirror-region write at AW, so the pool fills with copies that wait
// on memory and DAT in stops. AMOs and IO writes started then need HomeData that
// queues behind the copies. The second round slows the mirror's writes instead.
void test_pool_full_home_write(Env& env) {
  int owners = env.cfg.get_int("pool_owners", 24);
  int per_owner = env.cfg.get_int("pool_lines", 4);
  u64 hold = (u64)env.cfg.get_int("aw_hold", 3000);
  int slowed = env.cfg.get_int("slow_stall", 96);
  const int first_writer = 26, writers = 4;
  StreamLog log;
  log.attach(env);
  int home_data_in = 0;
  log.also_in = [&](int slice, int channel, const Flit& flit) {
    if (slice == MIRROR && channel == CH_DAT && flit.get(DAT_OPC_LSB, DAT_OPC_W) == (u64)DAT_HOME_DATA &&
        flit.bit(DAT_BEAT_LSB))
      home_data_in++;
  };

  std::vector<std::pair<int, u64>> dirty;
  for (int a = 0; a < owners; ++a)
    for (int k = 0; k < per_owner; ++k) dirty.push_back({a, env.random_line(HOME)});

  for (int round = 0; round < 2 && !tb_failed(); ++round) {
    bool refused = round == 0;
    std::string what = refused ? "mirror writes held" : "mirror writes slowed";
    for (size_t i = 0; i < dirty.size(); ++i)
      issue(env, dirty[i].first, OP_STORE, dirty[i].second, 8 * (int)(i % 8), value_of(dirty[i].first, 40 + 8 * round + (int)(i % 8)));
    settle(env, 40000);
    if (tb_failed()) return;

    // Every owner writes back at once
    AxiMem& mirror_memory = *env.mem[MIRROR];
    if (refused)
      mirror_memory.hold_mirror_writes = true;
    else
      mirror_memory.mirror_stall = slowed;
    u64 refused_before = env.fabric.credit_wait[MIRROR][CH_DAT];
    for (auto& entry : dirty) issue(env, entry.first, OP_EVICT, entry.second);
    if (!wait_for(env, [&] { return env.fabric.credit_wait_now(MIRROR, CH_DAT) >= 64; }, 6000)) {
      tb_fail(what + ": the mirror's DAT input never went 64 cycles without a credit, so its pool did not fill");
      return;
    }
    u64 full_at = tb_cycle;

    // HomeWrite records whose HomeData waits behind the copies
    int home_data_before = home_data_in;
    size_t records_before = log.sent.size();
    for (int w = 0; w < writers; ++w) {
      int id = first_writer + w;
      issue(env, id, OP_AMO, env.random_line(HOME), 8 * w, 0x11ULL * (u64)(w + 1), AMO_ADD);
      issue(env, id, OP_WRIO, env.random_line(HOME), 0, 0, (w & 1) ? ~0ULL : 0x00ff00000000ff00ULL);
    }
    if (refused) {
      env.run(hold);
      printf("%s: %d HomeData reached the mirror in the %llu cycles of the hold after its pool filled\n", what.c_str(),
             home_data_in - home_data_before, (unsigned long long)(tb_cycle - full_at));
      mirror_memory.hold_mirror_writes = false;
    }
    for (int w = 0; w < writers; ++w) finish(env, first_writer + w, what + ": AMO and IO write", 40000);
    settle(env, 60000);
    mirror_memory.mirror_stall = 0;
    if (tb_failed()) return;

    int home_writes = 0;
    for (size_t i = records_before; i < log.sent.size(); ++i)
      if (log.sent[i].opcode == REC_HOME_WRITE) home_writes++;
    u64 refused_cycles = env.fabric.credit_wait[MIRROR][CH_DAT] - refused_before;
    report_dat_refusal(env, MIRROR, what);
    printf("%s: pool full from cycle %llu, %d HomeWrite records, %d HomeData at the mirror, %llu cycles without a DAT credit\n",
           what.c_str(), (unsigned long long)full_at, home_writes, home_data_in - home_data_before,
           (unsigned long long)refused_cycles);
    expect(home_writes == 2 * writers, what + ": " + std::to_string(home_writes) + " HomeWrite records for " +
                                           std::to_string(writers) + " AMOs and as many IO writes");
    expect(home_data_in - home_data_before == home_writes, what + ": HomeData at the mirror does not match the HomeWrite records");
    expect(env.stream[HOME].unretired == 0, what + ": " + std::to_string(env.stream[HOME].unretired) + " records never retired");
    expect(env.stream[HOME].open.empty(), what + ": a HomeWrite record never sent its HomeData");
    expect(refused_cycles >= (refused ? hold / 2 : 1000), what + ": the mirror's DAT input was refused for only " +
                                                              std::to_string(refused_cycles) + " cycles");
    check_mirror_copies(env, "after the pool drained, " + what);
  }
  env.cov.require("mirror.home_data");
}

// Records to the mirror lag while owners take fresh lines and write them back at
// once, so their victim copies wait in the pool for Grant records still in the
// fabric, and AMOs add HomeData that waits for its HomeWrite. Mirror writes are
// held at AW meanwhile, so the copies that can be written wait as well.
void test_pool_full_early_copies(Env& env) {
  int lag = env.cfg.get_int("pool_lag", 1500);
  u64 hold = (u64)env.cfg.get_int("aw_hold", 2500);
  int owners = env.cfg.get_int("pool_owners", 24);
  const int first_writer = 26, writers = 4;
  int home = slice_node(HOME), mirror = slice_node(MIRROR);
  StreamLog log;
  log.attach(env);

  // Dirty lines whose copies can be written at once, and a first MirrorAck so that grants go early
  std::vector<std::pair<int, u64>> settled;
  for (int a = 0; a < owners; ++a)
    for (int k = 0; k < 2; ++k) {
      settled.push_back({a, env.random_line(HOME)});
      issue(env, a, OP_STORE, settled.back().second, 16 * k, value_of(a, 70 + k));
    }
  settle(env, 40000);
  if (tb_failed()) return;

  env.fabric.lag(home, mirror, CH_SNP, lag);
  env.mem[MIRROR]->hold_mirror_writes = true;
  for (auto& entry : settled) issue(env, entry.first, OP_EVICT, entry.second);

  // Fresh lines, each written back as soon as its owner holds it
  std::vector<std::pair<int, u64>> fresh;
  for (int k = 0; k < 3; ++k)
    for (int a = 0; a < owners; ++a) {
      fresh.push_back({a, env.random_line(HOME)});
      issue(env, a, OP_STORE, fresh.back().second, 8 * k, value_of(a, 80 + k));
    }
  for (int w = 0; w < writers; ++w)
    issue(env, first_writer + w, OP_AMO, env.random_line(HOME), 8 * w, 0x21ULL * (u64)(w + 1), AMO_ADD);
  std::vector<bool> evicted(fresh.size(), false);
  size_t left = fresh.size();
  u64 full_at = 0;
  wait_for(env,
           [&] {
             for (size_t i = 0; i < fresh.size(); ++i) {
               if (evicted[i] || agent(env, fresh[i].first).state(fresh[i].second) != ST_M) continue;
               if (agent(env, fresh[i].first).start(OP_EVICT, fresh[i].second)) {
                 evicted[i] = true;
                 left--;
               }
             }
             if (!full_at && env.fabric.credit_wait_now(MIRROR, CH_DAT) >= 64) full_at = tb_cycle;
             return left == 0 && full_at;
           },
           (u64)lag * 6);
  printf("early copies: %zu of %zu fresh lines written back while records lagged, pool full from cycle %llu\n",
         fresh.size() - left, fresh.size(), (unsigned long long)full_at);
  if (!full_at) {
    tb_fail("the mirror's DAT input never went 64 cycles without a credit, so its pool did not fill");
    return;
  }
  env.run(hold);
  env.mem[MIRROR]->hold_mirror_writes = false;
  env.fabric.lag(home, mirror, CH_SNP, 0);
  if (!wait_for(env,
                [&] {
                  for (size_t i = 0; i < fresh.size(); ++i)
                    if (!evicted[i] && agent(env, fresh[i].first).state(fresh[i].second) == ST_M &&
                        agent(env, fresh[i].first).start(OP_EVICT, fresh[i].second))
                      evicted[i] = true;
                  return std::all_of(evicted.begin(), evicted.end(), [](bool done) { return done; });
                },
                40000)) {
    tb_fail("a fresh line was never granted after the pool drained");
    return;
  }
  for (int w = 0; w < writers; ++w) finish(env, first_writer + w, "AMO behind the early copies", 40000);
  settle(env, 60000);
  if (tb_failed()) return;

  // Copies that reached the mirror ahead of the Grant record naming their sender
  int ahead = 0;
  for (auto& copy : log.copies) {
    if (copy.opcode != DAT_VICTIM_WB) continue;
    for (auto& record : log.received)
      if (record.opcode == REC_GRANT && record.line == copy.line && record.owner == copy.src) {
        if (record.cycle > copy.cycle) ahead++;
        break;
      }
  }
  report_dat_refusal(env, MIRROR, "early copies");
  printf("early copies: %d victim copies reached the mirror ahead of their Grant record\n", ahead);
  expect(ahead >= 16, "only " + std::to_string(ahead) + " victim copies reached the mirror ahead of their Grant record");
  expect(env.stream[HOME].unretired == 0, std::to_string(env.stream[HOME].unretired) + " records never retired");
  expect(env.stream[HOME].open.empty(), "a HomeWrite record never sent its HomeData");
  check_mirror_copies(env, "after the early copies drained");
}

}  // namespace

u64 report_dat_refusal(Env& env, int slice, const std::string& when) {
  const Fabric& fabric = env.fabric;
  printf("cycle %llu, %s: DAT in of slice %d went %llu cycles in a row without a credit for a waiting flit (from cycle %llu), "
         "%llu cycles now, %llu cycles in all\n",
         (unsigned long long)tb_cycle, when.c_str(), slice, (unsigned long long)fabric.credit_wait_longest[slice][CH_DAT],
         (unsigned long long)fabric.credit_wait_longest_from[slice][CH_DAT],
         (unsigned long long)fabric.credit_wait_now(slice, CH_DAT), (unsigned long long)fabric.credit_wait[slice][CH_DAT]);

  // What waits in the fabric for that port
  int waiting = 0, copies = 0;
  u64 oldest = ~0ULL;
  std::string home_data;
  for (const Fabric::Message* message : fabric.waiting_for(slice_node(slice), CH_DAT)) {
    const Flit& flit = message->flit;
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    waiting++;
    oldest = std::min(oldest, message->sent);
    if (opcode == DAT_VICTIM_WB || opcode == DAT_INV_WB || opcode == DAT_DGD_WB) copies++;
    if (opcode == DAT_HOME_DATA && !flit.bit(DAT_BEAT_LSB)) {
      char text[120];
      snprintf(text, sizeof text, " HomeData of line 0x%llx from node %d sent at cycle %llu;",
               (unsigned long long)(flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W), (int)flit.get(DAT_SRC_LSB, NODE_W),
               (unsigned long long)message->sent);
      home_data += text;
    }
  }
  if (waiting)
    printf("cycle %llu, %s: %d DAT flits wait in the fabric for slice %d, %d of them writeback beats, the oldest sent at "
           "cycle %llu;%s\n",
           (unsigned long long)tb_cycle, when.c_str(), waiting, slice, copies, (unsigned long long)oldest, home_data.c_str());
  return fabric.credit_wait_longest[slice][CH_DAT];
}

const std::map<std::string, std::function<void(Env&)>>& mirror_test_table() {
  static const std::map<std::string, std::function<void(Env&)>> table = {
      {"mirror_worked_timeline", test_worked_timeline},
      {"mirror_victim_crosses_inv", test_victim_crosses_inv},
      {"mirror_victim_held_in_fabric", test_victim_held_in_fabric},
      {"mirror_early_victims", test_early_victims},
      {"mirror_poison_wb_pending", test_poison_wb_pending},
      {"mirror_poison_rdshared", [](Env& env) { test_poison_recovery(env, false); }},
      {"mirror_poison_rdown_recovery", [](Env& env) { test_poison_recovery(env, true); }},
      {"mirror_poison_time", test_poison_time},
      {"mirror_poison_both", test_poison_both},
      {"dct_fallback_poison", test_dct_fallback_poison},
      {"mirror_io_owned", test_io_owned},
      {"mirror_tainted_owner", test_tainted_owner},
      {"mirror_tainted_rdshared", test_tainted_rdshared},
      {"mirror_fill", test_fill},
      {"mirror_fill_fail", test_fill_fail},
      {"mirror_evict_owned_way_reuse", test_evict_owned_way_reuse},
      {"dbuf_poison_recovery_burst", test_recovery_burst},
      {"mirror_poison_victim_pool", test_poison_victim_pool},
      {"mirror_first_cycle", test_first_cycle},
      {"mirror_latency", test_latency},
      {"mirror_upgrade_delta", test_upgrade_delta},
      {"mirror_pool_full_home_write", test_pool_full_home_write},
      {"mirror_pool_full_early_copies", test_pool_full_early_copies},
  };
  return table;
}
