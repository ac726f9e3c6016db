// Mirroring turned off, aborted and reset under traffic, errors at the mirror, random mirror traffic
#include <algorithm>
#include <map>
#include <tuple>

#include "tests.h"

namespace {

void start_random(Env& env, int slice, int ops) {
  env.pool.clear();
  for (int i = 0; i < env.cfg.lines; ++i) env.pool.push_back(env.random_line(slice));
  for (int a = 0; a < env.cfg.active_agents; ++a) {
    Agent& agent = *env.agents[(size_t)a];
    agent.pool = &env.pool;
    agent.ops_left = ops;
    agent.generating = true;
  }
}

// Fresh lines for one home (or both), so that the lines used so far keep a mirror
// copy that the check can still compare after mirroring was turned off
void rotate_pool(Env& env, int slice) {
  for (u64& line : env.pool)
    if (slice < 0 || home_slice_of(line) == slice) line = fresh_line(env, home_slice_of(line));
}

// Forged flits, sent into the fabric as if from another node
Flit record_flit(Env& env, int opcode, int from_slice, int seq, u64 line) {
  Flit flit;
  flit.set(SNP_OPC_LSB, SNP_OPC_W, (u64)opcode);
  flit.set(SNP_SRC_LSB, NODE_W, (u64)node_of(from_slice));
  flit.set(SNP_TGT_LSB, NODE_W, (u64)node_of(partner_of(from_slice)));
  flit.set(SNP_SEQ_LSB, SEQ_W, (u64)(seq & ((1 << SEQ_W) - 1)));
  flit.set(SNP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  flit.set(SNP_REC_SET_LSB, SF_SET_W_MAX, line & (u64)(env.sf_sets - 1));
  return flit;
}

Flit mirror_ack(int from_slice, int credits) {
  Flit flit;
  flit.set(RSP_OPC_LSB, RSP_OPC_W, RSP_MIRROR_ACK);
  flit.set(RSP_SRC_LSB, NODE_W, (u64)node_of(from_slice));
  flit.set(RSP_TGT_LSB, NODE_W, (u64)node_of(partner_of(from_slice)));
  flit.set(RSP_CREDITS_LSB, CREDIT_W, (u64)credits);
  return flit;
}

Flit fill_fail(int from_slice, int xid, u64 line) {
  Flit flit;
  flit.set(RSP_OPC_LSB, RSP_OPC_W, RSP_FILL_FAIL);
  flit.set(RSP_SRC_LSB, NODE_W, (u64)node_of(from_slice));
  flit.set(RSP_TGT_LSB, NODE_W, (u64)node_of(partner_of(from_slice)));
  flit.set(RSP_XID_LSB, XID_W, (u64)xid);
  flit.set(RSP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  return flit;
}

// A dirty VictimWB copy to the mirror, both beats 0xfe, which no store or IO write can produce
void forge_victim_copy(Env& env, int agent, u64 line) {
  int home = home_slice_of(line);
  Flit flit;
  flit.set(DAT_OPC_LSB, DAT_OPC_W, DAT_VICTIM_WB);
  flit.set(DAT_SRC_LSB, NODE_W, (u64)agent);
  flit.set(DAT_TGT_LSB, NODE_W, (u64)node_of(partner_of(home)));
  flit.set(DAT_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  flit.set(DAT_STATE_LSB, DAT_STATE_W, GRANT_M);
  flit.set(DAT_MIRRORED_LSB, 1, 1);
  LineData data;
  data.b.fill(0xfe);
  for (int beat = 0; beat < BEATS; ++beat) {
    flit.set(DAT_BEAT_LSB, 1, (u64)beat);
    put_beat(flit, data, beat);
    env.fabric.send(agent, node_of(partner_of(home)), CH_DAT, flit);
  }
}

// Interrupts, Stop records, the timeout timer, late mirror answers and the lines
// whose mirror copy may lag, as seen at the ports during a mode change
struct ModeWatch {
  Env& env;
  int irq_count[SLICES_IN_TB][IRQ_W] = {};
  u32 mirror_timeout = 0;
  bool timeout_allowed[SLICES_IN_TB] = {};
  u64 timer_start[SLICES_IN_TB] = {};
  int unretired[SLICES_IN_TB] = {};
  int stops[SLICES_IN_TB] = {};
  bool stop_at_mirror[SLICES_IN_TB] = {};
  bool off_pending[SLICES_IN_TB] = {};
  bool late_answers_logged[SLICES_IN_TB] = {};
  int late_answers[SLICES_IN_TB] = {};
  bool copies_may_log[SLICES_IN_TB] = {};
  // Per home, from the drain start until Stop reaches the mirror
  bool copies_before_stop[SLICES_IN_TB] = {};
  // Per home, from Stop's arrival at the mirror until its MirrorAck leaves
  bool stop_unretired[SLICES_IN_TB] = {};
  int copies_logged_budget[SLICES_IN_TB] = {};
  // Mirror copies that may differ from home: per home, from a cut-off on
  bool exempting[SLICES_IN_TB] = {};
  bool copies_late[SLICES_IN_TB] = {};
  std::set<u64> exempt;
  std::map<std::pair<int, u64>, bool> grant_mirrored;

  explicit ModeWatch(Env& environment) : env(environment) {
    auto before_out = env.on_slice_out;
    env.on_slice_out = [this, before_out](int s, int channel, const Flit& flit) {
      out(s, channel, flit);
      if (before_out) before_out(s, channel, flit);
    };
    auto before_in = env.on_slice_in;
    env.on_slice_in = [this, before_in](int s, int channel, const Flit& flit) {
      in(s, channel, flit);
      if (before_in) before_in(s, channel, flit);
    };
    env.on_irq_status = [this](int s, u32 status) { irq(s, status); };
    env.ref.on_change = [this](u64 line) {
      if (exempting[home_slice_of(line)]) exempt.insert(line);
    };
  }
  ~ModeWatch() {
    env.on_slice_out = nullptr;
    env.on_slice_in = nullptr;
    env.on_irq_status = nullptr;
    env.ref.on_change = nullptr;
    for (auto& memory : env.mem) memory->on_write = nullptr;
  }

  void out(int s, int channel, const Flit& flit) {
    if (stop_unretired[partner_of(s)] && channel == CH_RSP &&
        flit.get(RSP_OPC_LSB, RSP_OPC_W) == (u64)RSP_MIRROR_ACK && env.stream[partner_of(s)].unretired <= 0) {
      stop_unretired[partner_of(s)] = false;
      copies_before_stop[partner_of(s)] = false;
    }
    if (channel == CH_SNP) {
      int opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
      if (opcode < REC_INV) return;
      if (unretired[s] == 0) timer_start[s] = tb_cycle;
      unretired[s]++;
      if (opcode == REC_STOP) {
        stops[s]++;
        // Records after Stop fail in the environment's stream check
        if (off_pending[s]) env.mirror_active[s] = false;
        env.cov.hit("mirror.stop_sent");
      }
      return;
    }
    if (channel == CH_DAT) {
      int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
      if (opcode == DAT_OWN_ACK && !flit.bit(DAT_BEAT_LSB)) {
        u64 line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
        grant_mirrored[{(int)flit.get(DAT_TGT_LSB, NODE_W), line}] = flit.bit(DAT_MIRRORED_LSB);
      }
    }
  }

  void in(int s, int channel, const Flit& flit) {
    if (channel == CH_SNP && (int)flit.get(SNP_OPC_LSB, SNP_OPC_W) == REC_STOP &&
        (int)flit.get(SNP_SRC_LSB, NODE_W) == node_of(partner_of(s))) {
      stop_at_mirror[partner_of(s)] = true;
      // A copy that arrives while Stop waits to retire is still held, and logged when Stop retires
      if (copies_before_stop[partner_of(s)]) stop_unretired[partner_of(s)] = true;
      if (exempting[partner_of(s)]) copies_late[partner_of(s)] = true;
      return;
    }
    if (channel == CH_RSP) {
      int opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
      if ((int)flit.get(RSP_SRC_LSB, NODE_W) != node_of(partner_of(s))) return;
      if (opcode != RSP_MIRROR_ACK && opcode != RSP_FILL_FAIL) return;
      if (opcode == RSP_MIRROR_ACK) {
        timer_start[s] = tb_cycle;
        unretired[s] = std::max(0, unretired[s] - (int)flit.get(RSP_CREDITS_LSB, CREDIT_W));
      }
      if (late_answers_logged[s]) {
        late_answers[s]++;
        env.ref.expect_error(s, ERR_RSP_UNEXPECTED, 1, 1);
        env.cov.hit("mirror.late_answer");
      }
      return;
    }
    if (channel != CH_DAT) return;
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    int src = (int)flit.get(DAT_SRC_LSB, NODE_W);
    u64 line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    bool writeback = opcode == DAT_VICTIM_WB || opcode == DAT_INV_WB || opcode == DAT_DGD_WB;
    if (!writeback || !is_agent(src) || home_slice_of(line) == s) return;
    int home = partner_of(s);
    if (copies_late[home]) exempt.insert(line);
    if (copies_may_log[s] || copies_before_stop[home]) {
      copies_logged_budget[s]++;
      env.ref.expect_error(s, ERR_DAT_UNEXPECTED, 0, 1);
    }
  }

  void irq(int s, u32 status) {
    for (int bit = 0; bit < IRQ_W; ++bit)
      if (bit_of(status, bit)) irq_count[s][bit]++;
    if (!bit_of(status, IRQ_MIRROR_TIMEOUT)) return;
    if (!timeout_allowed[s]) {
      tb_fail("slice " + std::to_string(s) + " raised IRQ.MIRROR_TIMEOUT while its partner answered");
      return;
    }
    // The status is read a few cycles after the interrupt, later when the log is being drained
    u64 waited = tb_cycle - timer_start[s];
    if (waited + 8 < mirror_timeout || waited > mirror_timeout + 600)
      tb_fail("slice " + std::to_string(s) + " IRQ.MIRROR_TIMEOUT read " + std::to_string(waited) +
              " cycles after the last MirrorAck, MIRROR_TIMEOUT is " + std::to_string(mirror_timeout));
  }

  // From now on, changes to a home's lines leave their mirror copies out of the image check
  void begin_exempt(int home, bool from_now) {
    exempting[home] = true;
    copies_late[home] = from_now;
    for (u64 line : env.ref.touched)
      if (home_slice_of(line) == home && env.ref.home_view(line) == 'E') exempt.insert(line);
  }

  void end_exempt() {
    for (int s = 0; s < SLICES_IN_TB; ++s) exempting[s] = copies_late[s] = false;
    exempt.clear();
  }
};

// Lines that agent 28 writes and writes back, then partly reads again, so they
// reach a mode change with a settled mirror copy that nothing changes afterwards
const int QUIET_AGENT = 28;

std::vector<u64> quiet_lines(Env& env, int home, int count) {
  std::vector<u64> lines;
  for (int i = 0; i < count; ++i) lines.push_back(fresh_line(env, home));
  for (int i = 0; i < count; ++i) issue(env, QUIET_AGENT, OP_STORE, lines[(size_t)i], 8 * (i % 8), 0x0505050505050505ULL + (u64)i);
  wait_agent(env, QUIET_AGENT);
  for (u64 line : lines) issue(env, QUIET_AGENT, OP_EVICT, line);
  wait_agent(env, QUIET_AGENT);
  for (int i = 0; i < count; i += 2) issue(env, QUIET_AGENT, OP_LOAD, lines[(size_t)i], 0);
  wait_agent(env, QUIET_AGENT);
  env.run(400);
  return lines;
}

void check_mirror_copies(Env& env, const ModeWatch& watch, int home, const std::string& when,
                         const std::vector<u64>& required = {}) {
  int checked = check_mirror_region(env, home, watch.exempt, when, required);
  expect(checked > 0, when + ": no mirror copy of slice " + std::to_string(home) + " left to check");
}

void require_mirror_build(Env& env) {
  if (!env.cfg.mirror_en || !env.cfg.mirror_on || env.cfg.mirror_slices != 3)
    tb_fail("test needs the default build with mirroring on at both slices");
}

void set_mirror_timeout(Env& env, ModeWatch& watch, int cycles) {
  watch.mirror_timeout = (u32)cycles;
  for (int s = 0; s < SLICES_IN_TB; ++s) env.write_reg(s, REG_MIRROR_TIMEOUT, (u32)cycles);
}

// Clear CTRL.MIRROR_ON, so the home stops making records and drains. With abort,
// the same write also aborts the drain.
void begin_drain(Env& env, ModeWatch& watch, int s, bool abort = false) {
  steady_checks(env, false);
  watch.off_pending[s] = true;
  // A copy from an owner snooped after the drain began has no OwnerSnoop record, and the
  // interface does not say whether the mirror logs it when Stop ends its wait
  watch.copies_before_stop[s] = true;
  watch.stop_unretired[s] = false;
  tb_trace("test: slice %d clears CTRL.MIRROR_ON%s", s, abort ? " and aborts" : "");
  env.write_reg(s, REG_CTRL, abort ? 1u << CTRL_MIRROR_ABORT_BIT : 0);
  if (abort) return;
  u32 status = env.read_reg(s, REG_STATUS);
  expect(bit_of(status, STATUS_MIRROR_DRAINING_BIT), "STATUS.MIRROR_DRAINING clear after CTRL.MIRROR_ON was cleared");
  expect(bit_of(status, STATUS_MIRROR_ACTIVE_BIT), "STATUS.MIRROR_ACTIVE clear before Stop was retired");
}

// IRQ.MIRROR_OFF_DONE, then both status bits clear
void wait_off_done(Env& env, ModeWatch& watch, int s, int done_before, u64 limit) {
  if (!env.wait_until([&] { return watch.irq_count[s][IRQ_MIRROR_OFF_DONE] > done_before; }, limit,
                      "IRQ.MIRROR_OFF_DONE of slice " + std::to_string(s)))
    return;
  u32 status = env.read_reg(s, REG_STATUS);
  expect(!bit_of(status, STATUS_MIRROR_ACTIVE_BIT), "STATUS.MIRROR_ACTIVE set after IRQ.MIRROR_OFF_DONE");
  expect(!bit_of(status, STATUS_MIRROR_DRAINING_BIT), "STATUS.MIRROR_DRAINING set after IRQ.MIRROR_OFF_DONE");
  expect((env.read_reg(s, REG_CTRL) & (1u << CTRL_MIRROR_ON_BIT)) == 0, "CTRL.MIRROR_ON set after the drain");
  watch.off_pending[s] = false;
  env.mirror_active[s] = false;
  if (!watch.off_pending[partner_of(s)]) steady_checks(env, true);
}

// Drain every agent, check the mirror copies that must still match, make the copies
// identical as software would, and turn mirroring on again at both slices
void resync_and_turn_on(Env& env, ModeWatch& watch, const std::string& when, const std::vector<u64>& quiet = {}) {
  if (!env.drain()) return;
  for (int s = 0; s < SLICES_IN_TB; ++s) check_mirror_copies(env, watch, s, when, quiet);
  if (tb_failed()) return;
  watch.end_exempt();
  for (int s = 0; s < SLICES_IN_TB; ++s) {
    if (env.mirror_active[s]) continue;
    env.copy_to_mirror(s);
    env.mirror_on(s);
    watch.stops[s] = 0;
    watch.unretired[s] = 0;
  }
  steady_checks(env, true);
  env.cov.hit("mirror.turned_on_again");
}

// Mirroring of slice 0 turned off while traffic runs on both ranges
void test_mirror_off_mid_traffic(Env& env) {
  require_mirror_build(env);
  ModeWatch watch(env);
  if (tb_failed()) return;
  int ops = env.cfg.ops;
  start_random(env, -1, ops);
  env.run((u64)env.cfg.get_int("off_at", 2000));

  // Agent 31 holds four lines Modified from mirrored grants across the drain
  const int holder = AGENTS - 1;
  std::vector<u64> held;
  for (int i = 0; i < 4; ++i) held.push_back(fresh_line(env, 0));
  for (size_t i = 0; i < held.size(); ++i) issue(env, holder, OP_STORE, held[i], 8 * (int)i, 0x1111 * (i + 1));
  wait_agent(env, holder);
  for (u64 line : held)
    expect(watch.grant_mirrored[{holder, line}], "OwnAck of a line while mirroring was on without DAT_MIRRORED");

  std::vector<u64> quiet = quiet_lines(env, 0, 8);
  watch.begin_exempt(0, false);
  rotate_pool(env, 0);
  u64 drain_start = tb_cycle;
  begin_drain(env, watch, 0);
  wait_off_done(env, watch, 0, 0, 20000);
  expect(watch.stops[0] == 1, "slice 0 sent " + std::to_string(watch.stops[0]) + " Stop records for one drain");
  expect(watch.stop_at_mirror[0], "Stop did not reach the mirror before IRQ.MIRROR_OFF_DONE");
  printf("drain of slice 0 took %llu cycles\n", (unsigned long long)(tb_cycle - drain_start));

  // Writeback copies after Stop must not reach the mirror copy
  u64 off_cycle = tb_cycle;
  std::set<u64> held_copies;
  for (u64 line : held) held_copies.insert(mirror_line(line));
  int copies_sent = 0;
  env.mem[1]->on_write = [&](u64 axi_line, bool, u64 cycle) {
    if (!held_copies.count(axi_line) || cycle <= off_cycle) return;
    char text[120];
    snprintf(text, sizeof text, "mirror wrote a writeback copy that arrived after Stop (line 0x%llx)",
             (unsigned long long)(axi_line & ((1ULL << LINE_ADDR_W) - 1)));
    tb_fail(text);
  };
  auto before_in = env.on_slice_in;
  env.on_slice_in = [&](int s, int channel, const Flit& flit) {
    if (s == 1 && channel == CH_DAT && (int)flit.get(DAT_SRC_LSB, NODE_W) == holder &&
        (int)flit.get(DAT_OPC_LSB, DAT_OPC_W) == DAT_VICTIM_WB &&
        held_copies.count(mirror_line(flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W)))
      copies_sent++;
    if (before_in) before_in(s, channel, flit);
  };
  // An SF eviction may have taken a held line since, which leaves nothing to drop
  int dropped = 0;
  for (u64 line : held) {
    if (env.agents[(size_t)holder]->state(line) == ST_I) {
      printf("agent %d no longer holds 0x%llx after Stop\n", holder, (unsigned long long)line);
      continue;
    }
    issue(env, holder, OP_EVICT, line);
    dropped++;
  }
  expect(dropped > 0, "agent " + std::to_string(holder) + " had lost every held line to SF evictions");
  wait_random(env);
  env.run(500);
  expect(copies_sent >= dropped, "agent " + std::to_string(holder) + " sent no writeback copies after Stop");
  if (!env.drain()) return;
  env.mem[1]->on_write = nullptr;
  env.on_slice_in = before_in;
  check_mirror_copies(env, watch, 0, "after the drain of slice 0", quiet);
  check_mirror_copies(env, watch, 1, "slice 1 still mirrored");
  env.cov.require("irq.bit" + std::to_string(IRQ_MIRROR_OFF_DONE));
  env.cov.require("mirror.stop_sent");

  // On again after software made the copies identical, so the stream starts at SEQ 0
  resync_and_turn_on(env, watch, "before turning mirroring on again");
  start_random(env, -1, ops / 2);
  wait_random(env);
}

// The partner's MirrorAcks and FillFails are held in the fabric, so the home times out and aborts.
// The Fill and the Fetch get their data from the mirror and wait only for MirrorAcks, so no
// transaction owes a record and Stop must leave. A poisoned mirror read is left out here,
// because a Fill that fails reads home memory and may still owe a Fetch record.
void test_mirror_abort_answers_held(Env& env) {
  require_mirror_build(env);
  ModeWatch watch(env);
  if (tb_failed()) return;
  const int filler = AGENTS - 3, nearby = AGENTS - 2, fetcher = AGENTS - 1;
  if (!env.cfg.fill_en || !bit_of(env.cfg.nearby_mask, nearby) || bit_of(env.cfg.nearby_mask, filler)) {
    tb_fail("test needs +fill_en=1 with agent " + std::to_string(nearby) + " nearby and agent " + std::to_string(filler) +
            " not");
    return;
  }
  int timeout = env.cfg.get_int("mirror_timeout", 1500);
  set_mirror_timeout(env, watch, timeout);
  int ops = env.cfg.ops;
  start_random(env, -1, ops);
  env.run(2000);

  // Slice 0's range quiet apart from the directed requests, so Stop fits in the window
  u64 filled = fresh_line(env, 0);
  u64 fetched = fresh_line(env, 0);
  u64 owned = fresh_line(env, 0);
  issue(env, filler, OP_LOAD, filled, 0);
  wait_agent(env, filler);
  std::vector<u64> quiet = quiet_lines(env, 0, 8);
  pool_to_slice(env, 1);
  // Requests that slice 0 still holds in its retry list would otherwise be served during the hold
  env.wait_until(
      [&] {
        for (auto& agent : env.agents)
          if (agent->open_at_slice(0) > 0) return false;
        return true;
      },
      20000, "slice 0 requests to finish");
  env.wait_until([&] { return env.stream[0].unretired == 0 && watch.unretired[0] == 0; }, 5000,
                 "slice 0 records to retire");

  int node0 = node_of(0), node1 = node_of(1);
  tb_trace("test: RSP from slice 1 to slice 0 held");
  env.fabric.hold(node1, node0, CH_RSP, true);
  watch.timeout_allowed[0] = true;
  u64 hold_start = tb_cycle;
  issue(env, nearby, OP_LOAD, filled, 8);
  env.mem[0]->poison_next_read(fetched, 2);
  issue(env, fetcher, OP_LOAD, fetched, 16);
  issue(env, filler, OP_STORE, owned, 24, 0x2424);
  wait_agent(env, nearby);
  wait_agent(env, fetcher);
  wait_agent(env, filler);
  expect(!env.agents[fetcher]->line_poison(fetched, 0) && !env.agents[fetcher]->line_poison(fetched, 1),
         "the Fetch of a good mirror copy returned poison");

  env.wait_until([&] { return watch.irq_count[0][IRQ_MIRROR_TIMEOUT] > 0; }, (u64)timeout + 3000,
                 "IRQ.MIRROR_TIMEOUT of slice 0");
  // Raised again only after a MirrorAck or an empty window, and neither happens while held
  env.run((u64)timeout + 200);
  expect(watch.irq_count[0][IRQ_MIRROR_TIMEOUT] == 1, "IRQ.MIRROR_TIMEOUT raised again without a MirrorAck");

  watch.begin_exempt(0, false);
  begin_drain(env, watch, 0);
  env.run(200);
  expect(watch.stops[0] == 1, "slice 0 sent no Stop while its window had room");
  expect(bit_of(env.read_reg(0, REG_STATUS), STATUS_MIRROR_DRAINING_BIT), "drain ended without MirrorAcks");
  env.ref.expect_error(0, ERR_MIRROR_ABORT, 1, 1);
  tb_trace("test: slice 0 writes CTRL.MIRROR_ABORT");
  env.write_reg(0, REG_CTRL, 1u << CTRL_MIRROR_ABORT_BIT);
  wait_off_done(env, watch, 0, 0, 2000);
  watch.unretired[0] = 0;

  printf("hold to abort done: %llu cycles\n", (unsigned long long)(tb_cycle - hold_start));

  // Everything the partner sent meanwhile arrives late
  watch.late_answers_logged[0] = true;
  env.fabric.hold(node1, node0, CH_RSP, false);
  env.run(500);
  watch.late_answers_logged[0] = false;
  watch.timeout_allowed[0] = false;
  expect(watch.late_answers[0] >= 1, "no MirrorAck arrived after the abort");
  printf("late answers after the abort: %d\n", watch.late_answers[0]);

  for (size_t i = 0; i < env.pool.size(); i += 2) env.pool[i] = fresh_line(env, 0);
  wait_random(env);
  resync_and_turn_on(env, watch, "after the abort", quiet);
  start_random(env, -1, ops / 2);
  wait_random(env);
  env.cov.require("irq.bit" + std::to_string(IRQ_MIRROR_TIMEOUT));
  env.cov.require("mirror.late_answer");
  env.cov.require("agent.fill_data");
  env.cov.require("mirror.recovery_data");
  env.cov.require("errlog.code" + std::to_string(ERR_MIRROR_ABORT));
}

// The partner r stops taking records, its home aborts, then r turns its own
// mirroring off and is reset in mid-traffic
void test_mirror_partner_reset(Env& env, int reset) {
  require_mirror_build(env);
  ModeWatch watch(env);
  if (tb_failed()) return;
  int home = partner_of(reset);
  const int filler = AGENTS - 3, nearby = AGENTS - 2, fetcher = AGENTS - 1;
  if (!env.cfg.fill_en || !bit_of(env.cfg.nearby_mask, nearby) || bit_of(env.cfg.nearby_mask, filler)) {
    tb_fail("test needs +fill_en=1 with agent " + std::to_string(nearby) + " nearby and agent " + std::to_string(filler) +
            " not");
    return;
  }
  int timeout = env.cfg.get_int("mirror_timeout", 1500);
  set_mirror_timeout(env, watch, timeout);
  int ops = env.cfg.ops;
  start_random(env, -1, ops);
  env.run(1500);

  u64 filled = fresh_line(env, home);
  u64 fetched = fresh_line(env, home);
  issue(env, filler, OP_LOAD, filled, 0);
  wait_agent(env, filler);
  std::vector<u64> quiet = quiet_lines(env, home, 6);
  for (u64 line : quiet_lines(env, reset, 6)) quiet.push_back(line);

  // Records to the partner stop in the fabric, so its copies lag from here
  tb_trace("test: records from slice %d to slice %d held", home, reset);
  env.fabric.hold(node_of(home), node_of(reset), CH_SNP, true);
  watch.timeout_allowed[home] = true;
  watch.begin_exempt(home, true);
  rotate_pool(env, home);
  issue(env, nearby, OP_LOAD, filled, 8);
  env.mem[home]->poison_next_read(fetched, 1);
  issue(env, fetcher, OP_LOAD, fetched, 16);
  env.wait_until([&] { return watch.irq_count[home][IRQ_MIRROR_TIMEOUT] > 0; }, (u64)timeout + 3000,
                 "IRQ.MIRROR_TIMEOUT of slice " + std::to_string(home));
  expect(!env.agents[nearby]->idle(), "the Fill held in the fabric completed before the abort");
  expect(!env.agents[fetcher]->idle(), "the Fetch held in the fabric completed before the abort");

  // Slice 1 aborts in a second write, slice 0 in the write that clears CTRL.MIRROR_ON
  env.ref.expect_error(home, ERR_MIRROR_ABORT, 1, 1);
  if (home == 1) {
    begin_drain(env, watch, home);
    env.run(100);
    tb_trace("test: slice %d writes CTRL.MIRROR_ABORT", home);
    env.write_reg(home, REG_CTRL, 1u << CTRL_MIRROR_ABORT_BIT);
  } else {
    begin_drain(env, watch, home, true);
  }
  wait_off_done(env, watch, home, 0, 2000);
  watch.unretired[home] = 0;
  wait_agent(env, nearby);
  wait_agent(env, fetcher);
  expect(env.agents[nearby]->state(filled) == ST_S, "Fill turned into a home read did not grant Shared");
  expect(!env.agents[fetcher]->line_poison(fetched, 0) && !env.agents[fetcher]->line_poison(fetched, 1),
         "Fetch turned into a home read returned poison");

  // The partner turns its own mirroring off normally, then is reset in mid-traffic
  watch.begin_exempt(reset, false);
  rotate_pool(env, reset);
  begin_drain(env, watch, reset);
  wait_off_done(env, watch, reset, 0, 20000);
  expect(watch.stops[reset] == 1, "slice " + std::to_string(reset) + " sent no Stop");
  int open = 0;
  for (auto& agent : env.agents) open += agent->open_count();
  expect(open > 0, "no request open when the partner was reset");
  watch.copies_may_log[reset] = true;
  env.reset_slice(reset, 20, true);
  env.fabric.hold(node_of(home), node_of(reset), CH_SNP, false);
  watch.timeout_allowed[home] = false;
  env.cov.require("reset.apb_first_cycle");
  env.cov.require("reset.mid_traffic");
  u32 status = env.read_reg(reset, REG_STATUS);
  expect(!bit_of(status, STATUS_MIRROR_ACTIVE_BIT) && !bit_of(status, STATUS_MIRROR_DRAINING_BIT),
         "mirroring state survived the reset");

  wait_random(env);
  resync_and_turn_on(env, watch, "after the partner reset", quiet);
  watch.copies_may_log[reset] = false;
  printf("writeback copies into the reset mirror: %d\n", watch.copies_logged_budget[reset]);
  start_random(env, -1, ops / 2);
  wait_random(env);
  env.cov.require("irq.bit" + std::to_string(IRQ_MIRROR_TIMEOUT));
  env.cov.require("errlog.code" + std::to_string(ERR_MIRROR_ABORT));
}

// Both ranges turned off normally in mid-traffic, then one slice is reset
void test_mirror_reset(Env& env, int reset) {
  require_mirror_build(env);
  ModeWatch watch(env);
  if (tb_failed()) return;
  int ops = env.cfg.ops;
  start_random(env, -1, ops);
  env.run((u64)env.cfg.get_int("reset_at", 2000));
  std::vector<u64> quiet = quiet_lines(env, 0, 6);
  for (u64 line : quiet_lines(env, 1, 6)) quiet.push_back(line);
  for (int s = 0; s < SLICES_IN_TB; ++s) watch.begin_exempt(s, false);
  rotate_pool(env, -1);
  for (int s = 0; s < SLICES_IN_TB; ++s) begin_drain(env, watch, s);
  for (int s = 0; s < SLICES_IN_TB; ++s) wait_off_done(env, watch, s, 0, 20000);
  for (int s = 0; s < SLICES_IN_TB; ++s)
    expect(watch.stops[s] == 1, "slice " + std::to_string(s) + " sent " + std::to_string(watch.stops[s]) + " Stop records");
  int open = 0;
  for (auto& agent : env.agents) open += agent->open_count();
  expect(open > 0, "no request open when the slice was reset");
  watch.copies_may_log[reset] = true;
  env.reset_slice(reset, 20, true);
  env.cov.require("reset.apb_first_cycle");
  env.cov.require("reset.mid_traffic");
  wait_random(env);
  resync_and_turn_on(env, watch, "after the reset of slice " + std::to_string(reset), quiet);
  watch.copies_may_log[reset] = false;
  start_random(env, -1, ops / 2);
  wait_random(env);
}

// Forged flits at the mirror and the home: each logged with its code and dropped
void test_mirror_errors(Env& env) {
  require_mirror_build(env);
  ModeWatch watch(env);
  if (tb_failed()) return;
  int node0 = node_of(0), node1 = node_of(1);

  // In mid-traffic: a record far out of sequence
  start_random(env, -1, env.cfg.ops);
  env.run(1500);
  env.ref.expect_error(1, ERR_SNP_UNEXPECTED, 1, 1);
  env.fabric.send(node0, node1, CH_SNP, record_flit(env, REC_INV, 0, env.stream[0].next_seq + 32, fresh_line(env, 0)));
  wait_random(env);
  if (!env.drain()) return;

  // Idle, mirroring on
  u64 untouched = fresh_line(env, 0);
  std::set<u64> forged_copy{mirror_line(untouched)};
  env.mem[1]->on_write = [&](u64 axi_line, bool, u64) {
    if (forged_copy.count(axi_line)) tb_fail("mirror wrote a victim copy that matches no grant");
  };
  env.ref.expect_error(0, ERR_RSP_UNEXPECTED, 1, 1);
  env.fabric.send(node1, node0, CH_RSP, mirror_ack(1, 1));
  // A FillFail is an event of its own at the receiver, so one MIRROR_FILL_FAIL is allowed besides
  env.ref.expect_error(0, ERR_RSP_UNEXPECTED, 1, 1);
  env.ref.expect_error(0, ERR_MIRROR_FILL_FAIL, 0, 1);
  env.fabric.send(node1, node0, CH_RSP, fill_fail(1, 9, untouched));
  env.ref.expect_error(1, ERR_SNP_UNEXPECTED, 1, 1);
  env.fabric.send(node0, node1, CH_SNP, record_flit(env, REC_GRANT, 0, env.stream[0].next_seq + 5, untouched));
  // A record from a slice that is not the partner, and a snoop sent to a slice
  Flit stranger = record_flit(env, REC_INV, 0, env.stream[0].next_seq, untouched);
  stranger.set(SNP_SRC_LSB, NODE_W, (u64)(SLICE_NODE_BASE + 8));
  env.ref.expect_error(1, ERR_SNP_UNEXPECTED, 1, 1);
  env.fabric.send(SLICE_NODE_BASE + 8, node1, CH_SNP, stranger);
  Flit snoop;
  snoop.set(SNP_OPC_LSB, SNP_OPC_W, SNP_INV);
  snoop.set(SNP_SRC_LSB, NODE_W, (u64)node0);
  snoop.set(SNP_VEC_LSB, AGENTS, 1);
  snoop.set(SNP_ADDR_LSB, ADDR_W, untouched << LINE_OFS_W);
  env.ref.expect_error(1, ERR_SNP_UNEXPECTED, 1, 1);
  env.fabric.send(node0, node1, CH_SNP, snoop);
  // A victim copy from an agent that was never granted the line. The interface gives
  // no code for it at the mirror, so at most one DAT_UNEXPECTED per beat is allowed.
  env.ref.expect_error(1, ERR_DAT_UNEXPECTED, 0, BEATS);
  forge_victim_copy(env, 5, untouched);
  env.run(1000);

  // CTRL.MIRROR_ABORT without a drain is ignored
  u32 ctrl = env.read_reg(0, REG_CTRL);
  env.write_reg(0, REG_CTRL, ctrl | (1u << CTRL_MIRROR_ABORT_BIT));
  env.run(20);
  u32 status = env.read_reg(0, REG_STATUS);
  expect(bit_of(status, STATUS_MIRROR_ACTIVE_BIT) && !bit_of(status, STATUS_MIRROR_DRAINING_BIT),
         "CTRL.MIRROR_ABORT without a drain changed the mirroring state");
  expect(env.read_reg(0, REG_CTRL) == ctrl, "CTRL.MIRROR_ABORT without a drain changed CTRL");

  // The stream still works: traffic again, mirror copies checked at the end
  start_random(env, -1, env.cfg.ops / 2);
  wait_random(env);
  if (!env.drain()) return;

  // Mirroring off at slice 0: a late victim copy is dropped without a log entry,
  // and MirrorAck or FillFail while mirroring is off is logged
  watch.begin_exempt(0, false);
  begin_drain(env, watch, 0);
  wait_off_done(env, watch, 0, 0, 20000);
  env.run(env.sf_sets + 200);
  u32 dat_before = err_count(env, 1, ERR_DAT_UNEXPECTED);
  u64 after_stop = fresh_line(env, 0);
  forged_copy.insert(mirror_line(after_stop));
  forge_victim_copy(env, 6, after_stop);
  env.ref.expect_error(0, ERR_RSP_UNEXPECTED, 2, 2);
  env.ref.expect_error(0, ERR_MIRROR_FILL_FAIL, 0, 1);
  env.fabric.send(node1, node0, CH_RSP, mirror_ack(1, 3));
  env.fabric.send(node1, node0, CH_RSP, fill_fail(1, 3, after_stop));
  // After Stop the mirror expects SEQ 0, so any other number is out of sequence
  env.ref.expect_error(1, ERR_SNP_UNEXPECTED, 1, 1);
  env.fabric.send(node0, node1, CH_SNP, record_flit(env, REC_INV, 0, 7, after_stop));
  env.run(1000);
  expect(err_count(env, 1, ERR_DAT_UNEXPECTED) == dat_before, "writeback copy after Stop was logged");
  env.mem[1]->on_write = nullptr;
  env.cov.require("errlog.code" + std::to_string(ERR_SNP_UNEXPECTED));
  env.cov.require("errlog.code" + std::to_string(ERR_RSP_UNEXPECTED));
}

// CTRL.MIRROR_ON set again while the drain that clearing it started still runs:
// mirroring turns on again once the drain has ended, and the stream restarts at SEQ 0
void test_mirror_on_during_drain(Env& env) {
  require_mirror_build(env);
  ModeWatch watch(env);
  if (tb_failed()) return;
  int ops = env.cfg.ops;
  start_random(env, -1, ops);
  wait_random(env);
  if (!env.drain()) return;

  u32 ctrl = env.read_reg(0, REG_CTRL);
  begin_drain(env, watch, 0);
  tb_trace("test: slice 0 sets CTRL.MIRROR_ON again during the drain");
  env.write_reg(0, REG_CTRL, ctrl);
  expect(bit_of(env.read_reg(0, REG_STATUS), STATUS_MIRROR_DRAINING_BIT), "drain ended before a MirrorAck could arrive");
  if (!env.wait_until([&] { return watch.irq_count[0][IRQ_MIRROR_OFF_DONE] > 0; }, 5000, "IRQ.MIRROR_OFF_DONE of slice 0"))
    return;
  expect(watch.stops[0] == 1, "slice 0 sent " + std::to_string(watch.stops[0]) + " Stop records for one drain");
  env.stream[0] = Env::RecordStream();
  env.mirror_active[0] = true;
  watch.off_pending[0] = false;
  env.run(4);
  u32 status = env.read_reg(0, REG_STATUS);
  expect(bit_of(status, STATUS_MIRROR_ACTIVE_BIT) && !bit_of(status, STATUS_MIRROR_DRAINING_BIT),
         "mirroring not on again after the drain that CTRL.MIRROR_ON interrupted");
  steady_checks(env, true);

  // Nothing changed during the drain, so the copies are still identical
  start_random(env, -1, ops);
  wait_random(env);
  env.cov.require("irq.bit" + std::to_string(IRQ_MIRROR_OFF_DONE));
}

// Random traffic with mirroring on and the mirror's memory or stream slowed
void test_mirror_random(Env& env) {
  require_mirror_build(env);
  if (tb_failed()) return;
  int lag = env.cfg.get_int("record_lag", 0);
  for (int s = 0; s < SLICES_IN_TB; ++s) {
    if (lag > 0) env.fabric.lag(node_of(s), node_of(partner_of(s)), CH_SNP, lag);
    env.mem[s]->mirror_stall = env.cfg.get_int("mirror_stall", 0);
    int bound = env.cfg.get_int("starve_bound", -1);
    if (bound >= 0) env.write_reg(s, REG_STARVE_BOUND, (u32)bound);
  }
  start_random(env, -1, env.cfg.ops);
  wait_random(env);
  for (int s = 0; s < SLICES_IN_TB; ++s)
    printf("slice %d: DAT in waited for a credit %llu cycles, longest %llu\n", s,
           (unsigned long long)env.fabric.credit_wait[s][CH_DAT],
           (unsigned long long)env.fabric.credit_wait_longest[s][CH_DAT]);
}

// The random soak with every Retry counted: a request may be refused once, but its resend
// on the reservation must wait in its park entry rather than be refused again
void test_mirror_retry_once(Env& env) {
  std::map<std::tuple<int, int, int>, int> refusals;
  u64 retries = 0;
  u64 resends = 0;
  int worst = 0;
  env.on_slice_in = [&](int slice, int channel, const Flit& flit) {
    if (channel != CH_REQ) return;
    int source = (int)flit.get(REQ_SRC_LSB, NODE_W);
    if (!is_agent(source)) return;
    auto key = std::make_tuple(slice, source, (int)flit.get(REQ_TXN_LSB, TXN_W));
    if (flit.bit(REQ_RESEND_LSB))
      resends++;
    else
      refusals[key] = 0;
  };
  env.on_slice_out = [&](int slice, int channel, const Flit& flit) {
    if (channel != CH_RSP || flit.get(RSP_OPC_LSB, RSP_OPC_W) != (u64)RSP_RETRY) return;
    retries++;
    auto key = std::make_tuple(slice, (int)flit.get(RSP_TGT_LSB, NODE_W), (int)flit.get(RSP_TXN_LSB, TXN_W));
    int count = ++refusals[key];
    worst = std::max(worst, count);
    if (count == 2)
      tb_fail("slice " + std::to_string(slice) + " answered agent " + std::to_string(std::get<1>(key)) + " txn " +
              std::to_string(std::get<2>(key)) + " Retry a second time");
  };
  test_mirror_random(env);
  env.on_slice_in = nullptr;
  env.on_slice_out = nullptr;
  printf("measured: %llu Retry answers, %llu resends, at most %d Retry for one request\n",
         (unsigned long long)retries, (unsigned long long)resends, worst);
  expect(retries > 0 && resends > 0, "the soak refused no request, so the resend rule was not reached");
}

}  // namespace

const std::map<std::string, std::function<void(Env&)>>& mirror_mode_tests() {
  static const std::map<std::string, std::function<void(Env&)>> table = {
      {"mirror_off_mid_traffic", test_mirror_off_mid_traffic},
      {"mirror_abort_answers_held", test_mirror_abort_answers_held},
      {"mirror_partner_reset", [](Env& env) { test_mirror_partner_reset(env, 1); }},
      {"mirror_partner_reset_s0", [](Env& env) { test_mirror_partner_reset(env, 0); }},
      {"mirror_reset_s0", [](Env& env) { test_mirror_reset(env, 0); }},
      {"mirror_reset_s1", [](Env& env) { test_mirror_reset(env, 1); }},
      {"mirror_errors", test_mirror_errors},
      {"mirror_on_during_drain", test_mirror_on_during_drain},
      {"mirror_random", test_mirror_random},
      {"mirror_retry_once", test_mirror_retry_once},
  };
  return table;
}

int check_mirror_region(Env& env, int home, const std::set<u64>& exempt, const std::string& when,
                        const std::vector<u64>& settled) {
  for (u64 line : settled)
    if (exempt.count(line)) tb_fail(when + ": a line settled before the mode change was left out");
  int checked = 0;
  for (u64 line : env.ref.touched) {
    if (home_slice_of(line) != home || exempt.count(line)) continue;
    LineData copy;
    bool poison[2];
    env.mem[1 - home]->read_line(mirror_line(line), copy, poison);
    const LineData& expected = env.ref.golden(line);
    checked++;
    for (int i = 0; i < LINE_BYTES; ++i) {
      if (poison[i / BEAT_BYTES_TB] || copy.b[i] == expected.b[i]) continue;
      char text[400];
      snprintf(text, sizeof text, "%s: mirror copy of line 0x%llx expected %s, seen %s", when.c_str(),
               (unsigned long long)line, hex_line(expected).c_str(), hex_line(copy).c_str());
      tb_fail(text);
      return checked;
    }
  }
  printf("cycle %llu, %s: %d mirror copies of slice %d checked, %zu lines left out\n", (unsigned long long)tb_cycle,
         when.c_str(), checked, home, exempt.size());
  return checked;
}
