// Failover of a home to its partner: drain, recall walk, handover, refusals, abort and reset
#include <algorithm>
#include <chrono>

#include "tests.h"

namespace {

// Progress lines, so that a run stopped by the wall clock still shows how far it got
void phase(const std::string& what) {
  static const auto began = std::chrono::steady_clock::now();
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - began).count();
  printf("cycle %llu (%.0f s): %s\n", (unsigned long long)tb_cycle, seconds, what.c_str());
  fflush(stdout);
}

u64 open_trackers(Env& env, int slice) { return (env.read_reg(slice, REG_STATUS) >> STATUS_OPEN_TRACKERS_LSB) & 0x7f; }

void start_random(Env& env, int ops, int first_agent = 0, int last_agent = AGENTS - 1) {
  for (int a = first_agent; a <= last_agent && a < env.cfg.active_agents; ++a) {
    Agent& agent = *env.agents[(size_t)a];
    agent.pool = &env.pool;
    agent.ops_left = ops;
    agent.generating = true;
  }
}

void random_pool(Env& env, int slice) {
  env.pool.clear();
  for (int i = 0; i < env.cfg.lines; ++i) env.pool.push_back(env.random_line(slice));
}

void require_mirror_build(Env& env) {
  if (!env.cfg.mirror_en || !env.cfg.mirror_on || env.cfg.mirror_slices != 3)
    tb_fail("test needs the default build with mirroring on at both slices");
}

// An outbound SNP, RSP or DAT flit as the failover watches read it. A message serves a
// request when it hands the requester its line or its answer: a grant, a forward, a Fill
// record, or an UpgradeAck, WrPull or AMO_RESP to an agent.
struct OutMessage {
  int opcode = 0;
  u64 line = 0;
  bool record = false;
  bool back_invalidation = false;
  bool serves = false;
  const char* how = "";
  int agent = -1;
  int txn = 0;
  bool wrong_home = false;
};

OutMessage decode_out(int channel, const Flit& flit) {
  OutMessage message;
  auto serve = [&](int node_lsb, int txn_lsb, const char* how) {
    message.serves = true;
    message.how = how;
    message.agent = (int)flit.get(node_lsb, NODE_W);
    message.txn = (int)flit.get(txn_lsb, TXN_W);
  };

  if (channel == CH_SNP) {
    message.opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
    message.line = flit.get(SNP_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    message.record = message.opcode >= REC_INV;
    if (!message.record) {
      message.back_invalidation = (int)flit.get(SNP_XID_LSB, XID_W) >= EVICT_XID_BASE;
      if (message.opcode == SNP_INV_FWD || message.opcode == SNP_DGD_FWD)
        serve(SNP_FWD_NODE_LSB, SNP_FWD_TXN_LSB, "a forward");
    } else if (message.opcode == REC_FILL) {
      serve(SNP_REC_NODE_LSB, SNP_REC_TXN_LSB, "a Fill");
    }
  } else if (channel == CH_DAT) {
    message.opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    message.line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    // A grant is counted at its first beat
    bool grant = message.opcode == DAT_DATA_ACK || message.opcode == DAT_OWN_ACK || message.opcode == DAT_IO_RD_DATA;
    if (grant && !flit.bit(DAT_BEAT_LSB)) serve(DAT_TGT_LSB, DAT_TXN_LSB, "a grant");
  } else if (channel == CH_RSP) {
    message.opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
    message.line = flit.get(RSP_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    message.agent = (int)flit.get(RSP_TGT_LSB, NODE_W);
    message.txn = (int)flit.get(RSP_TXN_LSB, TXN_W);
    message.wrong_home = message.opcode == RSP_ERR_RESP && flit.get(RSP_ERR_LSB, RSP_ERR_W) == (u64)RSP_ERR_WRONG_HOME;
    if (is_agent(message.agent)) {
      if (message.opcode == RSP_UPGRADE_ACK) serve(RSP_TGT_LSB, RSP_TXN_LSB, "UpgradeAck");
      if (message.opcode == RSP_WR_PULL) serve(RSP_TGT_LSB, RSP_TXN_LSB, "WrPull");
      if (message.opcode == RSP_AMO_RESP) serve(RSP_TGT_LSB, RSP_TXN_LSB, "AMO_RESP");
    }
  }
  return message;
}

// What the ports show of a failover of slice `home` to `partner`: the rules of
// the drain on every request at the old home, the record streams, the
// interrupts, and the writeback copies that a mirror may log when a stream stops
struct FailoverWatch {
  struct Request {
    u64 arrived = 0;
    bool in_drain = false;
    bool answered = false;
    int opcode = 0;
    u64 line = 0;
  };

  // Requests that reach the port this many cycles after the CTRL write completed are new to the drain
  static const u64 START_SLACK = 3;
  // A RetryGrant decided before the start may still wait for an RSP credit in egress
  static const u64 GRANT_SLACK = 64;

  Env& env;
  int home;
  int partner;
  int irq_count[SLICES_IN_TB][IRQ_W] = {};
  bool timeout_allowed[SLICES_IN_TB] = {};
  bool started = false;
  u64 start_cycle = 0;
  bool aborted = false;
  bool promoted = false;
  bool handed_over = false;
  u64 handover_cycle = 0;
  int stops[SLICES_IN_TB] = {};
  int handovers = 0;
  bool off_pending[SLICES_IN_TB] = {};
  // Per mirror slice: arriving writeback copies may be logged DAT_UNEXPECTED
  bool copies_may_log[SLICES_IN_TB] = {};
  // Stop has reached this mirror slice and is not retired yet
  bool stop_unretired[SLICES_IN_TB] = {};
  int copies_budget[SLICES_IN_TB] = {};
  std::map<std::pair<int, int>, Request> open;
  std::set<std::pair<int, int>> retried_in_drain;
  int retry_new = 0;
  int retry_held = 0;
  int ran_to_end = 0;
  int records_in_drain = 0;
  int wrong_home = 0;
  int served_after_abort = 0;
  int back_invalidations[SLICES_IN_TB] = {};
  int recalls = 0;
  std::function<void(int, int, const Flit&)> extra_out;

  FailoverWatch(Env& environment, int failing) : env(environment), home(failing), partner(1 - failing) {
    env.on_slice_out = [this](int s, int channel, const Flit& flit) {
      out(s, channel, flit);
      if (extra_out) extra_out(s, channel, flit);
    };
    env.on_slice_in = [this](int s, int channel, const Flit& flit) { in(s, channel, flit); };
    env.on_irq_status = [this](int s, u32 status) { irq(s, status); };
    env.on_handover = [this](int old_home) {
      if (old_home != home) tb_fail("handover of " + slice_name(old_home) + ", which was not failing");
      if (aborted) tb_fail("handover after the failover was aborted");
      handed_over = true;
      handover_cycle = tb_cycle;
    };
  }
  ~FailoverWatch() {
    env.on_slice_out = nullptr;
    env.on_slice_in = nullptr;
    env.on_irq_status = nullptr;
    env.on_handover = nullptr;
  }

  bool draining() const { return started && !aborted && !handed_over; }

  void in(int s, int channel, const Flit& flit) {
    if (channel == CH_REQ && s == home) {
      int opcode = (int)flit.get(REQ_OPC_LSB, REQ_OPC_W);
      if (opcode == REQ_CLEAN_EVICT) return;
      Request request;
      request.arrived = tb_cycle;
      request.in_drain = draining() && tb_cycle >= start_cycle + START_SLACK;
      request.opcode = opcode;
      request.line = flit.get(REQ_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
      open[{(int)flit.get(REQ_SRC_LSB, NODE_W), (int)flit.get(REQ_TXN_LSB, TXN_W)}] = request;
      return;
    }
    if (channel == CH_SNP) {
      int opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
      int src = (int)flit.get(SNP_SRC_LSB, NODE_W);
      if (opcode == REC_HANDOVER && s == partner && src == node_of(home)) {
        // The partner turns its own mirroring off from here, so the steady checks pause
        promoted = true;
        steady_checks(env, false);
        off_pending[partner] = true;
        copies_may_log[home] = true;
        env.cov.hit("failover.handover_at_partner");
      }
      // A copy that arrives while Stop waits to retire is still held, and logged when Stop retires
      if (opcode == REC_STOP && src == node_of(1 - s) && copies_may_log[s]) stop_unretired[s] = true;
      return;
    }
    if (channel != CH_DAT) return;
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    u64 line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    bool writeback = opcode == DAT_VICTIM_WB || opcode == DAT_INV_WB || opcode == DAT_DGD_WB;
    if (!writeback || !is_agent((int)flit.get(DAT_SRC_LSB, NODE_W)) || home_slice_of(line) == s) return;
    // After the promotion the partner's copies of the old range are home data
    if (tb_promoted(s)) return;
    if (copies_may_log[s]) {
      copies_budget[s]++;
      env.ref.expect_error(s, ERR_DAT_UNEXPECTED, 0, 1);
    }
  }

  void served(int s, int agent, int txn, const char* what) {
    if (s != home) return;
    if (handed_over) {
      tb_fail(std::string("old home sent ") + what + " to agent " + std::to_string(agent) + " txn " +
              std::to_string(txn) + " after the handover");
      return;
    }
    auto found = open.find({agent, txn});
    if (found == open.end()) return;
    Request& request = found->second;
    if (!request.answered && request.in_drain) {
      char text[200];
      snprintf(text, sizeof text, "agent %d txn %d (opcode %d, line 0x%llx) arrived during the failover drain and got %s",
               agent, txn, request.opcode, (unsigned long long)request.line, what);
      tb_fail(text);
    }
    if (draining() && request.arrived < start_cycle) ran_to_end++;
    if (aborted && retried_in_drain.count({agent, txn})) served_after_abort++;
    request.answered = true;
  }

  void out(int s, int channel, const Flit& flit) {
    OutMessage message = decode_out(channel, flit);
    if (message.serves) served(s, message.agent, message.txn, message.how);
    if (stop_unretired[s] && channel == CH_RSP && flit.get(RSP_OPC_LSB, RSP_OPC_W) == (u64)RSP_MIRROR_ACK &&
        env.stream[1 - s].unretired == 0) {
      stop_unretired[s] = false;
      copies_may_log[s] = false;
    }

    if (channel == CH_SNP && !message.record) {
      if (message.back_invalidation) {
        back_invalidations[s]++;
        if (s == home && draining()) recalls++;
      }
      return;
    }
    if (channel == CH_SNP) {
      if (s == home && draining()) records_in_drain++;
      if (message.opcode == REC_HANDOVER) {
        handovers++;
        if (s != home || !draining()) tb_fail(slice_name(s) + " sent Handover outside a failover drain");
      }
      if (message.opcode == REC_STOP) {
        stops[s]++;
        // Records after Stop fail in the environment's stream check
        if (off_pending[s]) env.mirror_active[s] = false;
      }
      return;
    }

    // Answers of the old home to agents
    int agent = message.agent;
    int txn = message.txn;
    if (channel != CH_RSP || !is_agent(agent) || s != home) return;
    switch (message.opcode) {
      case RSP_RETRY: {
        if (handed_over && tb_cycle > handover_cycle + 10)
          tb_fail("old home answered Retry to agent " + std::to_string(agent) + " after the handover");
        auto found = open.find({agent, txn});
        if (!draining() || found == open.end()) return;
        if (!found->second.answered) {
          if (found->second.arrived + START_SLACK <= start_cycle) {
            retry_held++;
            env.cov.hit("failover.retry_to_earlier_request");
          } else {
            retry_new++;
            env.cov.hit("failover.retry_to_new_request");
          }
        }
        found->second.answered = true;
        retried_in_drain.insert({agent, txn});
        return;
      }
      case RSP_RETRY_GRANT:
        if (draining() && tb_cycle > start_cycle + GRANT_SLACK)
          tb_fail("RetryGrant to agent " + std::to_string(agent) + " during the failover drain");
        if (draining()) env.cov.hit("failover.retry_grant_right_after_start");
        if (handed_over) env.cov.hit("failover.retry_grant_after_handover");
        return;
      case RSP_ERR_RESP:
        if (message.wrong_home) {
          wrong_home++;
          if (!handed_over) tb_fail("WRONG_HOME from the failing home before the handover");
        }
        open.erase({agent, txn});
        return;
      default:
        return;
    }
  }

  void irq(int s, u32 status) {
    for (int bit = 0; bit < IRQ_W; ++bit)
      if (bit_of(status, bit)) irq_count[s][bit]++;
    if (bit_of(status, IRQ_MIRROR_TIMEOUT) && !timeout_allowed[s])
      tb_fail(slice_name(s) + " raised IRQ.MIRROR_TIMEOUT while its partner answered");
    if (bit_of(status, IRQ_FAILOVER_DONE) && (s != home || !handed_over))
      tb_fail(slice_name(s) + " raised IRQ.FAILOVER_DONE without a handover of its range");
  }
};

void expect_bit(int s, u32 status, int bit, bool wanted, const char* name, const std::string& when) {
  if (bit_of(status, bit) != wanted)
    tb_fail(slice_name(s) + " STATUS." + name + " is " + (wanted ? "clear" : "set") + " " + when);
}

// CTRL.FAILOVER_START with the other CTRL fields kept
void start_failover(Env& env, FailoverWatch& watch) {
  int s = watch.home;
  u32 before = env.read_reg(s, REG_STATUS);
  expect_bit(s, before, STATUS_MIRROR_ACTIVE_BIT, true, "MIRROR_ACTIVE", "before the failover start");
  expect_bit(s, before, STATUS_FAILOVER_DRAINING_BIT, false, "FAILOVER_DRAINING", "before the failover start");
  u32 ctrl = env.read_reg(s, REG_CTRL);
  tb_trace("test: %s writes CTRL.FAILOVER_START", slice_name(s).c_str());
  phase("failover start at " + slice_name(s));
  env.write_reg(s, REG_CTRL, ctrl | (1u << CTRL_FAILOVER_START_BIT));
  watch.started = true;
  watch.start_cycle = tb_cycle;
  u32 status = env.read_reg(s, REG_STATUS);
  expect_bit(s, status, STATUS_FAILOVER_DRAINING_BIT, true, "FAILOVER_DRAINING", "after CTRL.FAILOVER_START");
  expect_bit(s, status, STATUS_MIRROR_ACTIVE_BIT, true, "MIRROR_ACTIVE", "during the failover drain");
  expect_bit(s, status, STATUS_MIRROR_DRAINING_BIT, false, "MIRROR_DRAINING", "during the failover drain");
  expect_bit(s, status, STATUS_HANDED_OVER_BIT, false, "HANDED_OVER", "during the failover drain");
  expect(env.read_reg(s, REG_CTRL) == ctrl, "CTRL changed by the failover start, or FAILOVER_START reads as one");
}

// The handover at the old home, then the promoted partner's own mirroring drain. A caller that
// lets the handover happen before the wait passes the interrupt counts it took beforehand.
void wait_handover(Env& env, FailoverWatch& watch, u64 limit, int done_before = -1, int off_before = -1) {
  int home = watch.home, partner = watch.partner;
  if (done_before < 0) done_before = watch.irq_count[home][IRQ_FAILOVER_DONE];
  if (off_before < 0) off_before = watch.irq_count[partner][IRQ_MIRROR_OFF_DONE];
  u64 began = tb_cycle;
  if (!env.wait_until([&] { return watch.handed_over; }, limit, "the handover of " + slice_name(home))) return;
  phase("handover of " + slice_name(home));
  printf("handover of slice %d: %llu cycles after the start, %d records and %d back-invalidations during the drain\n",
         home, (unsigned long long)(watch.handover_cycle - watch.start_cycle), watch.records_in_drain, watch.recalls);
  if (!env.wait_until([&] { return watch.irq_count[home][IRQ_FAILOVER_DONE] > done_before; }, 3000,
                      "IRQ.FAILOVER_DONE of " + slice_name(home)))
    return;
  u32 status = env.read_reg(home, REG_STATUS);
  std::string when = "after the handover";
  expect_bit(home, status, STATUS_HANDED_OVER_BIT, true, "HANDED_OVER", when);
  expect_bit(home, status, STATUS_FAILOVER_DRAINING_BIT, false, "FAILOVER_DRAINING", when);
  expect_bit(home, status, STATUS_MIRROR_ACTIVE_BIT, false, "MIRROR_ACTIVE", when);
  expect_bit(home, status, STATUS_MIRROR_DRAINING_BIT, false, "MIRROR_DRAINING", when);
  expect_bit(home, status, STATUS_PROMOTED_BIT, false, "PROMOTED", when);
  expect((env.read_reg(home, REG_CTRL) & (1u << CTRL_MIRROR_ON_BIT)) == 0, "CTRL.MIRROR_ON of the old home set after the handover");
  status = env.read_reg(partner, REG_STATUS);
  expect_bit(partner, status, STATUS_PROMOTED_BIT, true, "PROMOTED", when);
  expect_bit(partner, status, STATUS_HANDED_OVER_BIT, false, "HANDED_OVER", when);
  expect_bit(partner, status, STATUS_FAILOVER_DRAINING_BIT, false, "FAILOVER_DRAINING", when);
  expect((env.read_reg(partner, REG_CTRL) & (1u << CTRL_MIRROR_ON_BIT)) == 0, "CTRL.MIRROR_ON of the promoted slice set");
  expect(watch.handovers == 1, std::to_string(watch.handovers) + " Handover records for one failover");

  // The promoted slice turns its own mirroring off as if software had cleared CTRL.MIRROR_ON
  if (!env.wait_until([&] { return watch.irq_count[partner][IRQ_MIRROR_OFF_DONE] > off_before; }, limit,
                      "IRQ.MIRROR_OFF_DONE of the promoted " + slice_name(partner)))
    return;
  status = env.read_reg(partner, REG_STATUS);
  when = "after the promoted slice's drain";
  expect_bit(partner, status, STATUS_MIRROR_ACTIVE_BIT, false, "MIRROR_ACTIVE", when);
  expect_bit(partner, status, STATUS_MIRROR_DRAINING_BIT, false, "MIRROR_DRAINING", when);
  expect_bit(partner, status, STATUS_PROMOTED_BIT, true, "PROMOTED", when);
  expect(watch.stops[partner] >= 1, "the promoted " + slice_name(partner) + " sent no Stop");
  expect(watch.irq_count[partner][IRQ_FAILOVER_DONE] == 0, "the promoted slice raised IRQ.FAILOVER_DONE");
  expect(watch.irq_count[home][IRQ_FAILOVER_DONE] == done_before + 1, "IRQ.FAILOVER_DONE raised more than once");
  watch.off_pending[partner] = false;
  env.mirror_active[partner] = false;
  steady_checks(env, true);
  printf("promoted slice %d: mirroring off %llu cycles after the start of the wait; IRQ.MIRROR_OFF_DONE at the old home %d\n",
         partner, (unsigned long long)(tb_cycle - began), watch.irq_count[home][IRQ_MIRROR_OFF_DONE]);
  env.cov.hit("failover.done");
}

// HANDED_OVER and PROMOTED stay set until reset, whatever ran since
void expect_still_failed_over(Env& env, const FailoverWatch& watch) {
  std::string when = "at the end of the traffic after the failover";
  expect_bit(watch.home, env.read_reg(watch.home, REG_STATUS), STATUS_HANDED_OVER_BIT, true, "HANDED_OVER", when);
  expect_bit(watch.partner, env.read_reg(watch.partner, REG_STATUS), STATUS_PROMOTED_BIT, true, "PROMOTED", when);
}

// Mirroring of a range turned off by software, as in the mirroring tests
void begin_mirror_drain(Env& env, FailoverWatch& watch, int s) {
  steady_checks(env, false);
  watch.off_pending[s] = true;
  watch.copies_may_log[1 - s] = true;
  tb_trace("test: %s clears CTRL.MIRROR_ON", slice_name(s).c_str());
  u32 ctrl = env.read_reg(s, REG_CTRL);
  env.write_reg(s, REG_CTRL, ctrl & ~(1u << CTRL_MIRROR_ON_BIT));
}

void wait_mirror_off(Env& env, FailoverWatch& watch, int s, int done_before, u64 limit) {
  if (!env.wait_until([&] { return watch.irq_count[s][IRQ_MIRROR_OFF_DONE] > done_before; }, limit,
                      "IRQ.MIRROR_OFF_DONE of " + slice_name(s)))
    return;
  u32 status = env.read_reg(s, REG_STATUS);
  expect_bit(s, status, STATUS_MIRROR_ACTIVE_BIT, false, "MIRROR_ACTIVE", "after IRQ.MIRROR_OFF_DONE");
  expect_bit(s, status, STATUS_MIRROR_DRAINING_BIT, false, "MIRROR_DRAINING", "after IRQ.MIRROR_OFF_DONE");
  watch.off_pending[s] = false;
  env.mirror_active[s] = false;
  if (!watch.off_pending[1 - s]) steady_checks(env, true);
}

// Every agent drops its copies of a slice's lines, and the slice goes idle
void flush_home(Env& env, int slice) {
  env.wait_until(
      [&] {
        bool done = true;
        for (auto& agent : env.agents) {
          if (agent->open_at_slice(slice) > 0 || agent->holds_home(slice)) done = false;
          agent->evict_home_step(slice);
        }
        return done;
      },
      60000, "agents to flush the lines of " + slice_name(slice));
  env.run(50);
  env.wait_until([&] { return env.fabric.in_flight_to(node_of(slice)) == 0 && env.mem[slice]->idle(); }, 20000,
                 "writebacks to reach memory");
  env.wait_until([&] { return open_trackers(env, slice) == 0 && env.mem[slice]->idle(); }, 20000,
                 "trackers of " + slice_name(slice) + " to close");
}

// Requests of the old range that were retried in the drain end at the new home
void check_redirects(Env& env, FailoverWatch& watch, int at_least) {
  int redirects = 0;
  for (auto& agent : env.agents) redirects += agent->redirects_seen;
  printf("drain: %d Retries to new requests, %d to earlier ones, %d earlier requests ran to their end; "
         "%d WRONG_HOME answers, %d redirects\n",
         watch.retry_new, watch.retry_held, watch.ran_to_end, watch.wrong_home, redirects);
  expect(redirects >= at_least, "only " + std::to_string(redirects) + " requests were sent again to the new home");
}

// ------------------------------------------------------------------ tests

// Random traffic on both ranges with hot lines, set conflicts and victims; the
// home's memory slows down so that trackers fill and requests wait in the retry
// list, and the failover starts in the middle of it
void test_failover_mid_traffic(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("failover_slice", 0);
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  int partner = 1 - home;
  int ops = env.cfg.ops;

  const int crowded_set = 5;
  random_pool(env, -1);
  for (int i = 0; i < 24; ++i) env.pool.push_back(env.line_in_set(home, crowded_set, i));
  for (int i = 0; i < 4; ++i) {
    u64 hot = env.random_line(home);
    for (int copy = 0; copy < 8; ++copy) env.pool.push_back(hot);
  }
  start_random(env, ops, 0, AGENTS - 2);
  env.run(2000);

  // Agent 31 keeps four dirty lines of the home to drop during the drain. They stay
  // out of the crowded set, whose SF evictions would back-invalidate them before the drain.
  const int holder = AGENTS - 1;
  std::vector<u64> held;
  while (held.size() < 4) {
    u64 line = fresh_line(env, home);
    if ((int)(line & (u64)(env.sf_sets - 1)) != crowded_set) held.push_back(line);
  }
  for (size_t i = 0; i < held.size(); ++i) issue(env, holder, OP_STORE, held[i], 8 * (int)i, 0x3131 * (i + 1));
  wait_agent(env, holder, 40000);

  // Slow memory until every tracker is taken and requests wait without a message
  int slow = env.cfg.get_int("slow_latency", 3000);
  // Random traffic pauses while misses of distinct lines take the trackers, because
  // requests parked on hot lines hold none
  for (auto& agent : env.agents) agent->generating = false;
  env.mem[home]->latency = slow;
  for (int round = 0; round < 4; ++round)
    for (int a = 0; a < holder; ++a) issue(env, a, OP_LOAD, fresh_line(env, home), 8 * round);
  for (int a = 0; a < holder; ++a) env.agents[(size_t)a]->generating = true;
  u64 most = 0;
  for (u64 until = tb_cycle + 8000; most < (u64)TRACKERS && tb_cycle < until && !tb_failed();)
    most = std::max(most, open_trackers(env, home));
  if (most < (u64)TRACKERS) {
    std::string counts;
    for (auto& agent : env.agents) counts += " " + std::to_string(agent->open_at_slice(home));
    printf("open at the home per agent:%s; %zu flits in flight to it; %llu reads\n", counts.c_str(),
           env.fabric.in_flight_to(node_of(home)), (unsigned long long)env.mem[home]->reads);
  }
  expect(most >= (u64)TRACKERS, "at most " + std::to_string(most) + " trackers of the home were taken");
  if (tb_failed()) return;
  int evictions_before = watch.back_invalidations[home];
  env.run(200);
  start_failover(env, watch);
  expect(evictions_before > 0, "no SF eviction before the failover start");
  // An SF eviction in another set may still have taken a held line, which leaves nothing to drop
  int dropped = 0;
  for (u64 line : held) {
    if (env.agents[(size_t)holder]->state(line) == ST_I) {
      printf("agent 31 no longer holds 0x%llx at the failover start\n", (unsigned long long)line);
      continue;
    }
    issue(env, holder, OP_EVICT, line);
    dropped++;
  }
  expect(dropped > 0, "agent 31 had lost every held line to SF evictions before the failover start");
  env.run(400);
  env.mem[home]->latency = env.cfg.mem_latency;
  u32 status = env.read_reg(home, REG_STATUS);
  expect_bit(home, status, STATUS_MIRROR_ACTIVE_BIT, true, "MIRROR_ACTIVE", "in the middle of the failover drain");

  wait_handover(env, watch, 50000);
  if (tb_failed()) return;
  // Agent 31 has not heard of the handover, so its next request goes to the old home
  u64 after = fresh_line(env, home);
  issue(env, holder, OP_LOAD, after, 8);
  wait_agent(env, holder, 40000);
  expect(env.agents[(size_t)holder]->mapped_home(home) == partner, "agent 31 did not move the old range to the new home");
  // The pool keeps lines of the old range, so traffic goes on at the new home for a while
  env.run((u64)env.cfg.get_int("run_after", 3000));
  for (auto& agent : env.agents) agent->ops_left = 0;
  expect_still_failed_over(env, watch);
  check_redirects(env, watch, 1);
  expect(watch.records_in_drain > 0, "no record sent during the failover drain");
  expect(watch.recalls > 0, "the recall walk sent no back-invalidation");
  expect(watch.retry_held > 0, "no request held before the start was answered Retry");
  expect(watch.ran_to_end > 0, "no open transaction ran to its end in the drain");
  env.cov.require("failover.retry_to_new_request");
  env.cov.require("failover.retry_grant_after_handover");
  env.cov.require("agent.redirect_after_retry");
  env.cov.require("agent.redirect");
  env.cov.require("park.same_line_arrival");
  env.cov.require("agent.victim_dirty");
  env.cov.require("failover.done");
}

// An RdOwn waits in the retry list when the drain starts. It must be answered
// Retry at once, never replayed after the handover into the emptied SF, and
// after its RetryGrant its resend must be answered WRONG_HOME and be served by
// the new home with the line's last value.
void test_failover_retry_list(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("failover_slice", 0);
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  int partner = 1 - home;
  const int owner = AGENTS - 1, writer = AGENTS - 2, later = AGENTS - 3;

  // The line's last value reaches memory and the mirror copy through a mirrored victim
  u64 target = fresh_line(env, home);
  const u64 value = 0x1818181818181818ULL;
  issue(env, writer, OP_STORE, target, 16, value);
  wait_agent(env, writer, 40000);
  issue(env, writer, OP_EVICT, target);
  wait_agent(env, writer, 40000);
  env.run(300);

  // Messages to the owner's request, in order, from either slice
  std::vector<std::string> seen;
  int txn = -1;
  watch.extra_out = [&](int s, int channel, const Flit& flit) {
    if (channel == CH_RSP && (int)flit.get(RSP_TGT_LSB, NODE_W) == owner &&
        (int)flit.get(RSP_TXN_LSB, TXN_W) == txn) {
      int opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
      std::string name = opcode == RSP_RETRY         ? "Retry"
                         : opcode == RSP_RETRY_GRANT ? "RetryGrant"
                         : opcode == RSP_ERR_RESP    ? "ERR_RESP" + std::to_string(flit.get(RSP_ERR_LSB, RSP_ERR_W))
                                                     : "RSP" + std::to_string(opcode);
      seen.push_back(name + "@" + std::to_string(s));
    }
    if (channel == CH_DAT && (int)flit.get(DAT_TGT_LSB, NODE_W) == owner && !flit.bit(DAT_BEAT_LSB) &&
        (flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == target) {
      int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
      seen.push_back((opcode == DAT_OWN_ACK ? std::string("OwnAck") : "DAT" + std::to_string(opcode)) + "@" +
                     std::to_string(s));
    }
  };
  bool started = false;
  env.mem[home]->on_ar = [&](u64 line, u64) {
    if (started && line == target) tb_fail("old home read the held RdOwn's line after the failover start");
  };
  auto resend_seen = std::make_shared<int>(0);
  auto new_at_partner = std::make_shared<int>(0);
  env.on_slice_in = [&, resend_seen, new_at_partner](int s, int channel, const Flit& flit) {
    watch.in(s, channel, flit);
    if (channel != CH_REQ || (int)flit.get(REQ_SRC_LSB, NODE_W) != owner ||
        (flit.get(REQ_ADDR_LSB, ADDR_W) >> LINE_OFS_W) != target)
      return;
    if (s == home && flit.bit(REQ_RESEND_LSB)) (*resend_seen)++;
    if (s == partner && !flit.bit(REQ_RESEND_LSB)) (*new_at_partner)++;
  };

  // Slow misses from 28 agents take every tracker
  int slow = env.cfg.get_int("slow_latency", 3000);
  env.mem[home]->latency = slow;
  for (int round = 0; round < 3; ++round)
    for (int a = 0; a < later; ++a) issue(env, a, OP_LOAD, fresh_line(env, home), 8 * round);
  env.wait_until([&] { return open_trackers(env, home) == (u64)TRACKERS; }, 4000, "every tracker of the home to be taken");
  if (tb_failed()) return;

  issue(env, owner, OP_RDOWN, target);
  env.run(60);
  txn = -1;
  for (auto& entry : watch.open)
    if (entry.first.first == owner && entry.second.line == target) txn = entry.first.second;
  expect(txn >= 0, "the owner's RdOwn did not reach the home");
  env.run(300);
  expect(seen.empty(), "the RdOwn was answered while every tracker was taken (" +
                           (seen.empty() ? std::string() : seen.front()) + ")");
  expect(open_trackers(env, home) == (u64)TRACKERS, "a tracker came free before the failover start");
  if (tb_failed()) return;

  start_failover(env, watch);
  started = true;
  env.wait_until([&] { return !seen.empty(); }, 2000, "an answer to the held RdOwn after the failover start");
  expect(!seen.empty() && seen.front() == "Retry@" + std::to_string(home),
         "the held RdOwn's first answer is " + (seen.empty() ? std::string("none") : seen.front()) + ", not Retry");
  expect(open_trackers(env, home) + 8 >= (u64)TRACKERS, "the held RdOwn was answered only after the trackers had drained");
  env.mem[home]->latency = env.cfg.mem_latency;

  wait_handover(env, watch, 40000);
  wait_agent(env, owner, 60000);
  if (tb_failed()) return;
  std::string order;
  for (auto& name : seen) order += " " + name;
  printf("held RdOwn:%s\n", order.c_str());
  std::vector<std::string> wanted = {"Retry@" + std::to_string(home), "RetryGrant@" + std::to_string(home),
                                     "ERR_RESP" + std::to_string(RSP_ERR_WRONG_HOME) + "@" + std::to_string(home),
                                     "OwnAck@" + std::to_string(partner)};
  expect(seen == wanted, "the held RdOwn saw" + order + ", expected Retry, RetryGrant and WRONG_HOME from the old home and "
                         "OwnAck from the new one");
  expect(*resend_seen == 1, "the owner resent the RdOwn " + std::to_string(*resend_seen) + " times to the old home");
  expect(*new_at_partner == 1, "the RdOwn did not go to the new home as a new request");
  expect(env.agents[(size_t)owner]->state(target) == ST_E, "the owner does not hold the line Exclusive");

  // The new home is the only home: a second writer takes the line from the owner
  issue(env, owner, OP_STORE, target, 24, 0x2424242424242424ULL);
  issue(env, later, OP_STORE, target, 32, 0x2525252525252525ULL);
  wait_agent(env, later, 40000);
  expect(env.agents[(size_t)owner]->state(target) == ST_I, "the first owner kept the line after the second RdOwn");
  issue(env, later, OP_LOAD, target, 16);
  issue(env, later, OP_LOAD, target, 24);
  wait_agent(env, later, 40000);
  for (int a = 0; a < later; ++a) wait_agent(env, a, 60000);
  check_redirects(env, watch, 1);
  env.mem[home]->on_ar = nullptr;
  watch.extra_out = nullptr;
  env.cov.require("failover.retry_to_earlier_request");
}

// Poisoned home reads open when the drain starts are repaired by Fetch from the
// partner's mirror copy, and the lines then move to the new home intact
void test_failover_poison(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("failover_slice", 0);
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  int partner = 1 - home;
  const int writer = 20;

  std::vector<u64> lines;
  for (int i = 0; i < 6; ++i) lines.push_back(fresh_line(env, home));
  for (size_t i = 0; i < lines.size(); ++i) issue(env, writer, OP_STORE, lines[i], 8 * (int)i, 0x0a0a0a0a0a0a0a0aULL + i);
  wait_agent(env, writer, 40000);
  for (u64 line : lines) issue(env, writer, OP_EVICT, line);
  wait_agent(env, writer, 40000);
  env.run(400);

  int fetches = 0, recoveries = 0;
  watch.extra_out = [&](int s, int channel, const Flit& flit) {
    if (channel == CH_SNP && s == home && flit.get(SNP_OPC_LSB, SNP_OPC_W) == (u64)REC_FETCH && watch.draining())
      fetches++;
    if (channel == CH_DAT && s == partner && flit.get(DAT_OPC_LSB, DAT_OPC_W) == (u64)DAT_RECOVERY_DATA &&
        flit.bit(DAT_BEAT_LSB))
      recoveries++;
  };
  u32 forwarded_before = err_count(env, home, ERR_POISON_FORWARDED);

  // Reads and one RdOwn in flight at the start, each coming back poisoned
  env.mem[home]->latency = env.cfg.get_int("slow_latency", 800);
  for (size_t i = 0; i < lines.size(); ++i) {
    env.mem[home]->poison_next_read(lines[i], 1 + (int)(i % 3));
    int agent = 10 + (int)i;
    if (i + 1 == lines.size())
      issue(env, agent, OP_STORE, lines[i], 40, 0x4040404040404040ULL);
    else
      issue(env, agent, OP_LOAD, lines[i], 8 * (int)i);
  }
  env.run(100);
  start_failover(env, watch);
  env.mem[home]->latency = env.cfg.mem_latency;
  for (size_t i = 0; i < lines.size(); ++i) wait_agent(env, 10 + (int)i, 40000);
  if (tb_failed()) return;
  for (size_t i = 0; i < lines.size(); ++i) {
    int agent = 10 + (int)i;
    expect(!env.agents[(size_t)agent]->line_poison(lines[i], 0) && !env.agents[(size_t)agent]->line_poison(lines[i], 1),
           "agent " + std::to_string(agent) + " got a poisoned line during the drain");
  }
  wait_handover(env, watch, 40000);
  if (tb_failed()) return;
  printf("poison in the drain: %d Fetch records, %d lines of RecoveryData\n", fetches, recoveries);
  expect(fetches >= (int)lines.size(), "only " + std::to_string(fetches) + " Fetch records for " +
                                           std::to_string(lines.size()) + " poisoned reads");
  expect(recoveries >= (int)lines.size(), "only " + std::to_string(recoveries) + " recoveries");
  expect(err_count(env, home, ERR_POISON_FORWARDED) == forwarded_before, "poison forwarded during the drain");

  // Read again at the new home
  for (size_t i = 0; i < lines.size(); ++i) issue(env, writer, OP_LOAD, lines[i], 8 * (int)i);
  wait_agent(env, writer, 40000);
  for (u64 line : lines)
    expect(!env.agents[(size_t)writer]->line_poison(line, 0) && !env.agents[(size_t)writer]->line_poison(line, 1),
           "a repaired line reads poisoned at the new home");
  check_redirects(env, watch, 0);
  watch.extra_out = nullptr;
  env.cov.require("mirror.recovery_data");
}

// A poisoned home read open when the drain starts, of a line whose last owner's
// victim copy reaches the mirror only after the Fetch, with mirror writes held at
// AW. The recovery must carry the victim's data, and so must the new home.
void test_failover_poison_victim_pool(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("failover_slice", 0);
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  int partner = 1 - home;
  const int owner = 4, requester = 9, later = 12;
  u64 hold = (u64)env.cfg.get_int("aw_hold", 400);

  u64 line = fresh_line(env, home);
  issue(env, owner, OP_STORE, line, 32, 0x1919191919191919ULL);
  wait_agent(env, owner, 40000);
  env.run(300);
  LineData victim = env.ref.golden(line);

  // Mirror-side memory events of the line
  u64 aw = 0, b = 0, ar = 0;
  bool ar_before_b = false;
  AxiMem& mirror_memory = *env.mem[partner];
  mirror_memory.on_aw = [&](u64 axi_line, u64 cycle) {
    if (axi_line == mirror_line(line) && !aw) aw = cycle;
  };
  mirror_memory.on_b = [&](u64 axi_line, u64 cycle) {
    if (axi_line == mirror_line(line) && !b) b = cycle;
  };
  mirror_memory.on_ar = [&](u64 axi_line, u64 cycle) {
    if (axi_line != mirror_line(line) || ar) return;
    ar = cycle;
    ar_before_b = !b;
  };
  bool fetch_in = false;
  env.on_slice_in = [&](int s, int channel, const Flit& flit) {
    watch.in(s, channel, flit);
    if (s == partner && channel == CH_SNP && flit.get(SNP_OPC_LSB, SNP_OPC_W) == (u64)REC_FETCH &&
        (flit.get(SNP_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == line)
      fetch_in = true;
  };

  // Victim copy held on its way to the mirror, then a slow poisoned read
  mirror_memory.hold_mirror_writes = true;
  env.fabric.hold(owner, node_of(partner), CH_DAT, true);
  issue(env, owner, OP_EVICT, line);
  env.run(200);
  env.mem[home]->latency = env.cfg.get_int("slow_latency", 600);
  env.mem[home]->poison_next_read(line, 2);
  issue(env, requester, OP_LOAD, line, 32);
  env.run(100);
  start_failover(env, watch);
  env.mem[home]->latency = env.cfg.mem_latency;

  if (!env.wait_until([&] { return fetch_in; }, 3000, "the Fetch record at the mirror")) return;
  env.run(100);
  expect(!env.agents[(size_t)requester]->idle(), "RecoveryData sent before the victim copy reached the mirror");
  env.fabric.hold(owner, node_of(partner), CH_DAT, false);
  env.run(hold);
  expect(!ar, "mirror read of the line issued while the victim's write waited at AW");
  expect(!env.agents[(size_t)requester]->idle(), "the read was granted while the victim's mirror write waited at AW");
  mirror_memory.hold_mirror_writes = false;
  wait_agent(env, requester, 40000);
  if (tb_failed()) return;
  printf("failover drain: mirror AW at %llu, B at %llu, mirror AR at %llu\n", (unsigned long long)aw,
         (unsigned long long)b, (unsigned long long)ar);
  expect(aw && b && ar, "no mirror write or no mirror read of the line");
  expect(!ar_before_b, "mirror read of the line issued before the B of the victim's write");
  expect(!env.agents[(size_t)requester]->line_poison(line, 0) && !env.agents[(size_t)requester]->line_poison(line, 1),
         "the read in the drain was granted with poison");
  LineData home_copy;
  bool home_poison[2];
  env.mem[home]->read_line(line, home_copy, home_poison);
  expect(home_copy == victim && !home_poison[0] && !home_poison[1],
         "the old home's copy does not hold the victim's data after the recovery");

  // The handover checks the new home's image of every line, then a read there
  wait_handover(env, watch, 50000);
  if (tb_failed()) return;
  issue(env, later, OP_LOAD, line, 32);
  wait_agent(env, later, 40000);
  expect(env.agents[(size_t)later]->mapped_home(home) == partner, "the later read did not move to the new home");
  mirror_memory.on_aw = nullptr;
  mirror_memory.on_b = nullptr;
  mirror_memory.on_ar = nullptr;
  watch.extra_out = nullptr;
  env.cov.require("mirror.recovery_data");
}

// ERR_THRESHOLD starts the failover when one memory error counter reaches it
void test_failover_threshold(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("failover_slice", 0);
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  const int threshold = 3;
  env.write_reg(home, REG_ERR_THRESHOLD, threshold);
  expect(env.read_reg(home, REG_ERR_THRESHOLD) == (u32)threshold, "ERR_THRESHOLD does not read back");
  random_pool(env, 1 - home);
  start_random(env, env.cfg.ops, 0, 23);
  env.run(1000);

  auto load = [&](int agent, u64 line) {
    issue(env, agent, OP_LOAD, line, 0);
    wait_agent(env, agent, 40000);
  };
  auto quiet = [&](const std::string& when) {
    env.run(200);
    u32 status = env.read_reg(home, REG_STATUS);
    expect_bit(home, status, STATUS_FAILOVER_DRAINING_BIT, false, "FAILOVER_DRAINING", when);
    expect(watch.handovers == 0 && !watch.handed_over, "failover ran " + when);
  };

  // Two poisoned beats, then SLVERR and DECERR reads: no counter reaches three
  u64 first = fresh_line(env, home);
  env.mem[home]->poison_next_read(first, 3);
  load(28, first);
  expect(err_count(env, home, ERR_MEM_POISON) == 2, "a line with both beats poisoned did not count two MEM_POISON");
  quiet("with MEM_POISON at 2");
  u64 second = fresh_line(env, home);
  env.mem[home]->error_next_read(second, AXI_RESP_SLVERR);
  load(29, second);
  u64 third = fresh_line(env, home);
  env.mem[home]->error_next_read(third, AXI_RESP_DECERR);
  load(30, third);
  u32 slverr = err_count(env, home, ERR_MEM_SLVERR);
  u32 decerr = err_count(env, home, ERR_MEM_DECERR);
  printf("threshold %d: MEM_POISON 2, MEM_SLVERR %u, MEM_DECERR %u\n", threshold, slverr, decerr);
  expect(slverr >= 1 && slverr < (u32)threshold && decerr >= 1 && decerr < (u32)threshold,
         "SLVERR or DECERR counted outside 1 to 2 events for one line");
  quiet("with no counter at the threshold");

  // The third poisoned beat reaches it
  u64 last = fresh_line(env, home);
  u64 beat_cycle = 0;
  env.mem[home]->on_r_beat = [&](u64 line, int, bool poisoned, u64 cycle) {
    if (line == last && poisoned && !beat_cycle) beat_cycle = cycle;
  };
  env.mem[home]->poison_next_read(last, 2);
  int done_before = watch.irq_count[home][IRQ_FAILOVER_DONE];
  issue(env, 31, OP_LOAD, last, 8);
  env.wait_until([&] { return beat_cycle != 0; }, 5000, "the third poisoned beat");
  watch.started = true;
  watch.start_cycle = tb_cycle;
  env.wait_until([&] { return bit_of(env.read_reg(home, REG_STATUS), STATUS_FAILOVER_DRAINING_BIT) || watch.handed_over; },
                 400, "STATUS.FAILOVER_DRAINING after the error count reached ERR_THRESHOLD");
  printf("failover started %llu cycles after the poisoned beat\n", (unsigned long long)(tb_cycle - beat_cycle));
  env.mem[home]->on_r_beat = nullptr;
  wait_agent(env, 31, 40000);
  expect(!env.agents[31]->line_poison(last, 0) && !env.agents[31]->line_poison(last, 1),
         "the read that reached the threshold was not repaired");
  wait_handover(env, watch, 40000);
  expect(watch.irq_count[home][IRQ_FAILOVER_DONE] == done_before + 1, "no IRQ.FAILOVER_DONE after the threshold start");

  // Traffic on both ranges afterwards, the old range at the new home
  random_pool(env, -1);
  for (u64 line : {first, second, third, last}) env.pool.push_back(line);
  start_random(env, env.cfg.ops / 2);
  wait_random(env);
  check_redirects(env, watch, 1);
}

// The partner stops taking records during the drain. Software sees
// IRQ.MIRROR_TIMEOUT and aborts, the old home stays home with mirroring off and
// serves the agents it retried, and the partner is reset afterwards.
void test_failover_abort_partner_reset(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("failover_slice", 0);
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  int partner = 1 - home;
  int timeout = env.cfg.get_int("mirror_timeout", 1500);
  for (int s = 0; s < SLICES_IN_TB; ++s) env.write_reg(s, REG_MIRROR_TIMEOUT, (u32)timeout);
  random_pool(env, -1);
  start_random(env, env.cfg.ops);
  env.run(1500);

  tb_trace("test: records from slice %d to slice %d held", home, partner);
  env.fabric.hold(node_of(home), node_of(partner), CH_SNP, true);
  watch.timeout_allowed[home] = true;
  watch.copies_may_log[partner] = true;
  start_failover(env, watch);
  env.wait_until([&] { return watch.irq_count[home][IRQ_MIRROR_TIMEOUT] > 0; }, (u64)timeout + 5000,
                 "IRQ.MIRROR_TIMEOUT of " + slice_name(home));
  if (tb_failed()) return;
  expect(bit_of(env.read_reg(home, REG_STATUS), STATUS_FAILOVER_DRAINING_BIT), "the drain ended without MirrorAcks");
  expect(!bit_of(env.read_reg(partner, REG_STATUS), STATUS_PROMOTED_BIT), "the partner was promoted without records");
  expect(watch.retry_new > 0, "no request was answered Retry before the abort");

  int off_before = watch.irq_count[home][IRQ_MIRROR_OFF_DONE];
  env.ref.expect_error(home, ERR_MIRROR_ABORT, 1, 1);
  steady_checks(env, false);
  watch.off_pending[home] = true;
  tb_trace("test: %s writes CTRL.MIRROR_ABORT", slice_name(home).c_str());
  // Marked first, because a RetryGrant may leave in the cycle after the write
  u32 ctrl_now = env.read_reg(home, REG_CTRL);
  watch.aborted = true;
  env.write_reg(home, REG_CTRL, ctrl_now | (1u << CTRL_MIRROR_ABORT_BIT));
  u32 status = env.read_reg(home, REG_STATUS);
  std::string when = "after the failover abort";
  expect_bit(home, status, STATUS_FAILOVER_DRAINING_BIT, false, "FAILOVER_DRAINING", when);
  expect_bit(home, status, STATUS_HANDED_OVER_BIT, false, "HANDED_OVER", when);
  expect((env.read_reg(home, REG_CTRL) & (1u << CTRL_MIRROR_ON_BIT)) == 0, "CTRL.MIRROR_ON set " + when);
  wait_mirror_off(env, watch, home, off_before, 2000);
  env.run(200);
  expect(watch.irq_count[home][IRQ_FAILOVER_DONE] == 0, "IRQ.FAILOVER_DONE raised by an abort");
  expect(!bit_of(env.read_reg(partner, REG_STATUS), STATUS_PROMOTED_BIT), "the partner was promoted after the abort");

  // The partner turns its own mirroring off and is reset in mid-traffic
  int partner_off_before = watch.irq_count[partner][IRQ_MIRROR_OFF_DONE];
  begin_mirror_drain(env, watch, partner);
  wait_mirror_off(env, watch, partner, partner_off_before, 20000);
  int open = 0;
  for (auto& agent : env.agents) open += agent->open_count();
  expect(open > 0, "no request open when the partner was reset");
  env.reset_slice(partner, 20, true);
  env.fabric.hold(node_of(home), node_of(partner), CH_SNP, false);
  watch.timeout_allowed[home] = false;
  watch.copies_may_log[partner] = false;
  status = env.read_reg(partner, REG_STATUS);
  expect(!bit_of(status, STATUS_PROMOTED_BIT) && !bit_of(status, STATUS_MIRROR_ACTIVE_BIT),
         "the partner's failover or mirroring state survived its reset");

  wait_random(env);
  for (int a = 0; a < AGENTS; ++a) wait_agent(env, a, 60000);
  printf("abort: %d requests retried in the drain were served by the old home afterwards\n", watch.served_after_abort);
  expect(watch.served_after_abort > 0, "no request retried in the drain was served by the old home after the abort");
  expect(watch.wrong_home == 0, "WRONG_HOME answered although the failover was aborted");
  check_redirects(env, watch, 0);
  env.cov.require("reset.apb_first_cycle");
  env.cov.require("reset.mid_traffic");
  env.cov.require("errlog.code" + std::to_string(ERR_MIRROR_ABORT));
}

// Abort, then the old home is reset with its lines flushed from every agent,
// and traffic runs again from the first cycle after the reset
void test_failover_home_reset(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("failover_slice", 0);
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  int partner = 1 - home;
  int timeout = env.cfg.get_int("mirror_timeout", 1500);
  for (int s = 0; s < SLICES_IN_TB; ++s) env.write_reg(s, REG_MIRROR_TIMEOUT, (u32)timeout);
  random_pool(env, -1);
  start_random(env, env.cfg.ops);
  env.run(1500);

  env.fabric.hold(node_of(home), node_of(partner), CH_SNP, true);
  watch.timeout_allowed[home] = true;
  watch.copies_may_log[partner] = true;
  start_failover(env, watch);
  env.wait_until([&] { return watch.irq_count[home][IRQ_MIRROR_TIMEOUT] > 0; }, (u64)timeout + 5000,
                 "IRQ.MIRROR_TIMEOUT of " + slice_name(home));
  if (tb_failed()) return;
  env.ref.expect_error(home, ERR_MIRROR_ABORT, 1, 1);
  steady_checks(env, false);
  watch.off_pending[home] = true;
  // Marked first, because a RetryGrant may leave in the cycle after the write
  u32 ctrl_now = env.read_reg(home, REG_CTRL);
  watch.aborted = true;
  env.write_reg(home, REG_CTRL, ctrl_now | (1u << CTRL_MIRROR_ABORT_BIT));
  wait_mirror_off(env, watch, home, 0, 2000);

  // The partner mirrors into the home, so it turns that off before the reset
  begin_mirror_drain(env, watch, partner);
  wait_mirror_off(env, watch, partner, 0, 20000);

  // Only the partner's range from here, and the home's lines flushed to memory
  pool_to_slice(env, partner);
  flush_home(env, home);
  if (tb_failed()) return;
  int checked = 0;
  for (u64 line : env.ref.touched) {
    if (home_slice_of(line) != home || env.ref.writes_pending(line)) continue;
    LineData data;
    bool poison[2];
    env.mem[home]->read_line(line, data, poison);
    checked++;
    if (data != env.ref.golden(line)) {
      char text[300];
      snprintf(text, sizeof text, "line 0x%llx in the old home's memory before its reset: expected %s, seen %s",
               (unsigned long long)line, hex_line(env.ref.golden(line)).c_str(), hex_line(data).c_str());
      tb_fail(text);
      return;
    }
  }
  printf("before the reset of slice %d: %d lines in its memory checked\n", home, checked);
  expect(checked > 0, "no line of the old home to check before its reset");

  env.reset_slice(home, 20, true);
  env.fabric.hold(node_of(home), node_of(partner), CH_SNP, false);
  watch.timeout_allowed[home] = false;
  watch.copies_may_log[partner] = false;
  u32 status = env.read_reg(home, REG_STATUS);
  std::string when = "after the reset of the old home";
  expect_bit(home, status, STATUS_HANDED_OVER_BIT, false, "HANDED_OVER", when);
  expect_bit(home, status, STATUS_PROMOTED_BIT, false, "PROMOTED", when);
  expect_bit(home, status, STATUS_FAILOVER_DRAINING_BIT, false, "FAILOVER_DRAINING", when);
  expect_bit(home, status, STATUS_MIRROR_ACTIVE_BIT, false, "MIRROR_ACTIVE", when);
  expect(env.read_reg(home, REG_CTRL) == 0, "CTRL not zero " + when);
  env.wait_until([&] { return bit_of(env.read_reg(home, REG_STATUS), STATUS_INIT_DONE_BIT); }, 5000,
                 "STATUS.INIT_DONE after the reset");

  // Both ranges again, with mirroring off
  u32 grants_before = (u32)env.dat_grants_out[home];
  random_pool(env, -1);
  start_random(env, env.cfg.ops / 2);
  wait_random(env);
  expect(env.dat_grants_out[home] > grants_before, "the reset home granted nothing afterwards");
  expect(watch.wrong_home == 0, "WRONG_HOME answered although the failover was aborted");
  env.cov.require("reset.apb_first_cycle");
}

// Starts that must be refused: while mirroring drains, while it is off, a
// second start in the drain, and a start in either slice after the handover
void test_failover_refused(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("failover_slice", 0);
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  int partner = 1 - home;
  int node_home = node_of(home), node_partner = node_of(partner);

  auto refused = [&](int s, u32 write, const std::string& when) {
    u32 before = err_count(env, s, ERR_FAILOVER_REFUSED);
    u32 status_before = env.read_reg(s, REG_STATUS);
    u64 grants = env.dat_grants_out[s];
    env.ref.expect_error(s, ERR_FAILOVER_REFUSED, 1, 1);
    tb_trace("test: %s refused start %s", slice_name(s).c_str(), when.c_str());
    env.write_reg(s, REG_CTRL, write | (1u << CTRL_FAILOVER_START_BIT));
    env.run(20);
    expect(err_count(env, s, ERR_FAILOVER_REFUSED) == before + 1,
           slice_name(s) + ": a failover start " + when + " was not logged FAILOVER_REFUSED");
    u32 status = env.read_reg(s, REG_STATUS);
    expect(bit_of(status, STATUS_FAILOVER_DRAINING_BIT) == bit_of(status_before, STATUS_FAILOVER_DRAINING_BIT) &&
               bit_of(status, STATUS_HANDED_OVER_BIT) == bit_of(status_before, STATUS_HANDED_OVER_BIT),
           slice_name(s) + ": a refused failover start " + when + " changed STATUS");
    env.run(400);
    expect(!bit_of(env.read_reg(s, REG_STATUS), STATUS_HANDED_OVER_BIT) || bit_of(status_before, STATUS_HANDED_OVER_BIT),
           slice_name(s) + " handed over after a refused start");
    // A slice in the failover drain or handed over grants no new request anyway
    bool serving = !bit_of(status_before, STATUS_FAILOVER_DRAINING_BIT) && !bit_of(status_before, STATUS_HANDED_OVER_BIT);
    expect(!serving || env.dat_grants_out[s] > grants, slice_name(s) + " granted nothing after a refused start " + when);
    env.cov.hit("failover.refused");
  };
  auto mirror_on_ignored = [&](int s) {
    env.write_reg(s, REG_CTRL, 1u << CTRL_MIRROR_ON_BIT);
    env.run(10);
    expect((env.read_reg(s, REG_CTRL) & (1u << CTRL_MIRROR_ON_BIT)) == 0,
           slice_name(s) + " took CTRL.MIRROR_ON after the failover");
    expect(!bit_of(env.read_reg(s, REG_STATUS), STATUS_MIRROR_ACTIVE_BIT),
           slice_name(s) + " turned mirroring on after the failover");
  };

  random_pool(env, -1);
  start_random(env, env.cfg.ops);
  env.run(1500);

  // While mirroring drains: MirrorAcks held so that Stop cannot retire
  env.fabric.hold(node_partner, node_home, CH_RSP, true);
  begin_mirror_drain(env, watch, home);
  env.run(50);
  expect(bit_of(env.read_reg(home, REG_STATUS), STATUS_MIRROR_DRAINING_BIT), "mirroring drain ended without MirrorAcks");
  refused(home, 0, "while mirroring drains");
  env.fabric.hold(node_partner, node_home, CH_RSP, false);
  wait_mirror_off(env, watch, home, 0, 20000);

  phase("mirroring of the home is off");
  refused(home, 0, "while mirroring is off");
  if (tb_failed()) return;

  // Mirroring on again once software has made the copies identical
  if (!env.drain()) return;
  phase("traffic drained");
  env.copy_to_mirror(home);
  env.mirror_on(home);
  watch.stops[home] = 0;
  steady_checks(env, true);
  watch.copies_may_log[partner] = false;
  start_random(env, env.cfg.ops);
  env.run(1000);

  // A second start during the drain, and CTRL.MIRROR_ON cleared in it, change nothing
  env.fabric.hold(node_partner, node_home, CH_RSP, true);
  start_failover(env, watch);
  u32 ctrl = env.read_reg(home, REG_CTRL);
  refused(home, ctrl, "during the failover drain");
  env.write_reg(home, REG_CTRL, ctrl & ~(1u << CTRL_MIRROR_ON_BIT));
  env.run(20);
  u32 status = env.read_reg(home, REG_STATUS);
  expect_bit(home, status, STATUS_FAILOVER_DRAINING_BIT, true, "FAILOVER_DRAINING",
             "after CTRL.MIRROR_ON was cleared in the failover drain");
  expect_bit(home, status, STATUS_MIRROR_DRAINING_BIT, false, "MIRROR_DRAINING",
             "after CTRL.MIRROR_ON was cleared in the failover drain");
  env.fabric.hold(node_partner, node_home, CH_RSP, false);
  phase("MirrorAcks released in the failover drain");
  wait_handover(env, watch, 50000);
  if (tb_failed()) return;

  // After the handover, in either slice
  refused(home, 0, "after the handover");
  refused(partner, 0, "in the promoted slice");
  mirror_on_ignored(home);
  mirror_on_ignored(partner);
  wait_random(env);
  check_redirects(env, watch, 1);
  u32 count = err_count(env, home, ERR_FAILOVER_REFUSED) + err_count(env, partner, ERR_FAILOVER_REFUSED);
  expect(count == 5, std::to_string(count) + " FAILOVER_REFUSED events for five refused starts");
}

// Random traffic with credit backpressure and fabric jitter, failover of a
// random slice at a random time
void test_failover_random(Env& env) {
  require_mirror_build(env);
  Rng pick(env.cfg.seed * 7 + 3);
  int home = env.cfg.get_int("failover_slice", pick.range(0, 1));
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  // Traffic runs by time, from before the start until well after the handover
  random_pool(env, -1);
  start_random(env, 1 << 30);
  u64 at = (u64)pick.range(1000, env.cfg.get_int("latest_start", 8000));
  printf("failover of slice %d at cycle %llu of the traffic\n", home, (unsigned long long)at);
  env.run(at);
  start_failover(env, watch);
  wait_handover(env, watch, 50000);
  env.run((u64)env.cfg.get_int("run_after", 4000));
  for (auto& agent : env.agents) agent->ops_left = 0;
  expect_still_failed_over(env, watch);
  check_redirects(env, watch, 1);
  env.cov.require("failover.done");
}

// ------------------------------------------------------ failover at both slices

// What the ports show when failover is started at both slices: Handovers and
// their answers, which slice grants lines of which range, the drain rule for
// requests at each draining slice, and the interrupts
struct BothWatch {
  static const u64 START_SLACK = 3;
  static const u64 GRANT_SLACK = 64;

  Env& env;
  bool started[SLICES_IN_TB] = {};
  u64 start_cycle[SLICES_IN_TB] = {};
  // The drain of a slice ends at its handover, or when it learns that its start was refused
  u64 drain_end[SLICES_IN_TB] = {~0ULL, ~0ULL};
  int handover_out[SLICES_IN_TB] = {};
  u64 handover_out_cycle[SLICES_IN_TB] = {};
  int handover_in[SLICES_IN_TB] = {};
  u64 handover_in_cycle[SLICES_IN_TB] = {};
  int refused_out[SLICES_IN_TB] = {};
  int refused_in[SLICES_IN_TB] = {};
  bool handed_over[SLICES_IN_TB] = {};
  u64 handed_over_cycle[SLICES_IN_TB] = {};
  // Handover records held in the fabric from the cycle they leave
  bool hold_handover[SLICES_IN_TB] = {};
  int irq_count[SLICES_IN_TB][IRQ_W] = {};
  int stops[SLICES_IN_TB] = {};
  bool off_pending[SLICES_IN_TB] = {};
  bool copies_may_log[SLICES_IN_TB] = {};
  // Stop has reached this mirror slice and is not retired yet
  bool stop_unretired[SLICES_IN_TB] = {};
  int retried_in_drain[SLICES_IN_TB] = {};
  int wrong_home[SLICES_IN_TB] = {};
  int grants_of_other_range[SLICES_IN_TB] = {};
  struct Request {
    u64 arrived = 0;
    bool answered = false;
    int opcode = 0;
    u64 line = 0;
  };
  std::map<std::pair<int, int>, Request> open[SLICES_IN_TB];
  // FAILOVER_REFUSED events: reason, node and address of each
  std::vector<int> refusal_ids[SLICES_IN_TB];
  int refusal_bad_fields = 0;
  int late_drain_clears = 0;
  // A request that arrived in a drain may be served once the drain has ended, which the ports show
  // only through STATUS. Such serves after the Handover or HandoverRefused reached the slice wait
  // here until a STATUS read settles them: one read with FAILOVER_DRAINING still set after the serve
  // fails it, and the first read with it clear lets the rest go.
  struct Serve {
    u64 cycle;
    std::string text;
  };
  std::vector<Serve> unsettled[SLICES_IN_TB];
  bool drain_seen_clear[SLICES_IN_TB] = {};

  explicit BothWatch(Env& environment) : env(environment) {
    env.on_log_entry = [this](int s, int code, int node, int id, u64 addr) {
      if (code != ERR_FAILOVER_REFUSED) return;
      refusal_ids[s].push_back(id);
      if (node != node_of(1 - s) || addr != 0) refusal_bad_fields++;
    };
    env.on_slice_out = [this](int s, int channel, const Flit& flit) { out(s, channel, flit); };
    env.on_slice_in = [this](int s, int channel, const Flit& flit) { in(s, channel, flit); };
    env.on_irq_status = [this](int s, u32 status) { irq(s, status); };
    env.on_handover = [this](int old_home) {
      handed_over[old_home] = true;
      handed_over_cycle[old_home] = tb_cycle;
      drain_end[old_home] = std::min(drain_end[old_home], tb_cycle);
      if (old_home != 0) tb_fail("slice 1 handed its range over, although slice 0 has the lower id and failed over as well");
    };
    env.on_handover_refused = [this](int s) {
      refused_in[s]++;
      drain_end[s] = std::min(drain_end[s], tb_cycle);
      poll_drain(s, tb_cycle);
    };
  }
  ~BothWatch() {
    env.on_slice_out = nullptr;
    env.on_slice_in = nullptr;
    env.on_irq_status = nullptr;
    env.on_handover = nullptr;
    env.on_handover_refused = nullptr;
    env.on_log_entry = nullptr;
  }

  // FAILOVER_DRAINING must read clear within 40 cycles of the HandoverRefused at the port. A
  // read returns what the register held in its access cycle, which is the cycle it completes.
  void settle(int s, bool still_draining) {
    if (!still_draining) {
      drain_seen_clear[s] = true;
      unsettled[s].clear();
      return;
    }
    for (const Serve& serve : unsettled[s])
      if (serve.cycle <= tb_cycle) tb_fail(serve.text + " while STATUS.FAILOVER_DRAINING was still set");
    unsettled[s].clear();
  }

  // A yielding slice ends its drain before it takes the partner's Handover, in a cycle that only
  // STATUS shows
  void poll_yield(int s) {
    env.apb_read(s, REG_STATUS, [this, s](u32 status, bool) {
      bool still_draining = bit_of(status, STATUS_FAILOVER_DRAINING_BIT);
      settle(s, still_draining);
      if (still_draining) poll_yield(s);
    });
  }

  void poll_drain(int s, u64 refused) {
    env.apb_read(s, REG_STATUS, [this, s, refused](u32 status, bool) {
      settle(s, bit_of(status, STATUS_FAILOVER_DRAINING_BIT));
      if (!bit_of(status, STATUS_FAILOVER_DRAINING_BIT)) return;
      if (tb_cycle > refused + 40) {
        late_drain_clears++;
        tb_fail(slice_name(s) + " STATUS.FAILOVER_DRAINING still set " + std::to_string(tb_cycle - refused) +
                " cycles after the HandoverRefused reached it");
        return;
      }
      poll_drain(s, refused);
    });
  }

  bool draining(int s) const { return started[s] && tb_cycle < drain_end[s]; }
  bool accepted(int s) const { return handover_in[s] > refused_out[s]; }

  void in(int s, int channel, const Flit& flit) {
    if (channel == CH_REQ) {
      int opcode = (int)flit.get(REQ_OPC_LSB, REQ_OPC_W);
      if (opcode == REQ_CLEAN_EVICT) return;
      Request request;
      request.arrived = tb_cycle;
      request.opcode = opcode;
      request.line = flit.get(REQ_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
      open[s][{(int)flit.get(REQ_SRC_LSB, NODE_W), (int)flit.get(REQ_TXN_LSB, TXN_W)}] = request;
      return;
    }
    if (channel == CH_SNP) {
      int opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
      int src = (int)flit.get(SNP_SRC_LSB, NODE_W);
      if (opcode == REC_HANDOVER && src == node_of(1 - s)) {
        handover_in[s]++;
        handover_in_cycle[s] = tb_cycle;
        // The drain of a yielding mirror ends before it retires the Handover, in a cycle the ports do not
        // show, so requests that arrive from here on are not held to the drain rule
        if (started[s] && tb_cycle < drain_end[s]) poll_yield(s);
        drain_end[s] = std::min(drain_end[s], tb_cycle);
        steady_checks(env, false);
        env.cov.hit("failover.handover_at_partner");
        // Slice 1, the higher id, takes slice 0's Handover in the end and turns its own mirroring off
        if (s == 1) {
          off_pending[s] = true;
          copies_may_log[1 - s] = true;
        }
      }
      // A copy that arrives while Stop waits to retire is still held, and logged when Stop retires
      if (opcode == REC_STOP && src == node_of(1 - s) && copies_may_log[s]) stop_unretired[s] = true;
      return;
    }
    if (channel != CH_DAT) return;
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    u64 line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    bool writeback = opcode == DAT_VICTIM_WB || opcode == DAT_INV_WB || opcode == DAT_DGD_WB;
    if (!writeback || !is_agent((int)flit.get(DAT_SRC_LSB, NODE_W)) || home_slice_of(line) == s) return;
    if (tb_promoted(s) || accepted(s)) return;
    if (copies_may_log[s]) env.ref.expect_error(s, ERR_DAT_UNEXPECTED, 0, 1);
  }

  // Grants, forwards and Fills of a line by slice s
  void served(int s, int agent, int txn, u64 line, const char* what) {
    int range = home_slice_of(line);
    char text[240];
    if (range == s && handed_over[s]) {
      snprintf(text, sizeof text, "slice %d sent %s for line 0x%llx of its own range after handing it over", s, what,
               (unsigned long long)line);
      tb_fail(text);
      return;
    }
    if (range != s) {
      grants_of_other_range[s]++;
      if (!accepted(s)) {
        snprintf(text, sizeof text, "slice %d sent %s for line 0x%llx of slice %d's range without taking its Handover", s,
                 what, (unsigned long long)line, range);
        tb_fail(text);
        return;
      }
    }
    auto found = open[s].find({agent, txn});
    if (found == open[s].end()) return;
    Request& request = found->second;
    bool in_drain = started[s] && request.arrived >= start_cycle[s] + START_SLACK && request.arrived < drain_end[s];
    if (!request.answered && in_drain) {
      snprintf(text, sizeof text,
               "agent %d txn %d (opcode %d, line 0x%llx) arrived in the drain of slice %d and got %s without Retry",
               agent, txn, request.opcode, (unsigned long long)request.line, s, what);
      if (tb_cycle < drain_end[s])
        tb_fail(text);
      else if (!drain_seen_clear[s])
        unsettled[s].push_back({tb_cycle, text});
    }
    request.answered = true;
  }

  void out(int s, int channel, const Flit& flit) {
    OutMessage message = decode_out(channel, flit);
    if (message.serves) served(s, message.agent, message.txn, message.line, message.how);
    if (stop_unretired[s] && channel == CH_RSP && flit.get(RSP_OPC_LSB, RSP_OPC_W) == (u64)RSP_MIRROR_ACK &&
        env.stream[1 - s].unretired == 0) {
      stop_unretired[s] = false;
      copies_may_log[s] = false;
    }

    if (channel == CH_SNP) {
      if (message.opcode == REC_HANDOVER) {
        handover_out[s]++;
        handover_out_cycle[s] = tb_cycle;
        if (!started[s] || handed_over[s] || refused_in[s] > 0)
          tb_fail(slice_name(s) + " sent Handover outside its failover drain");
        if (hold_handover[s]) env.fabric.hold(node_of(s), node_of(1 - s), CH_SNP, true);
      }
      if (message.opcode == REC_STOP) {
        stops[s]++;
        if (off_pending[s]) env.mirror_active[s] = false;
      }
      return;
    }
    if (channel != CH_RSP) return;
    if (message.opcode == RSP_HANDOVER_REFUSED) {
      refused_out[s]++;
      if (handover_in[s] < refused_out[s]) tb_fail(slice_name(s) + " sent HandoverRefused with no Handover to answer");
      env.cov.hit("failover.handover_refused");
      return;
    }

    // Answers to agents
    int target = message.agent;
    int txn = message.txn;
    if (!is_agent(target)) return;
    switch (message.opcode) {
      case RSP_RETRY: {
        if (handed_over[s] && tb_cycle > handed_over_cycle[s] + 10)
          tb_fail(slice_name(s) + " answered Retry to agent " + std::to_string(target) + " after its handover");
        auto found = open[s].find({target, txn});
        if (found == open[s].end()) return;
        if (draining(s) && !found->second.answered) retried_in_drain[s]++;
        found->second.answered = true;
        return;
      }
      case RSP_RETRY_GRANT:
        if (draining(s) && tb_cycle > start_cycle[s] + GRANT_SLACK)
          tb_fail("RetryGrant from " + slice_name(s) + " to agent " + std::to_string(target) + " in its failover drain");
        return;
      case RSP_ERR_RESP:
        if (message.wrong_home && !env.agents[(size_t)target]->expects_error(txn)) {
          wrong_home[s]++;
          if (home_slice_of(message.line) == s && !handed_over[s])
            tb_fail("WRONG_HOME from " + slice_name(s) + " for its own range before its handover");
        }
        open[s].erase({target, txn});
        return;
      default:
        return;
    }
  }

  void irq(int s, u32 status) {
    for (int bit = 0; bit < IRQ_W; ++bit)
      if (bit_of(status, bit)) irq_count[s][bit]++;
    if (bit_of(status, IRQ_MIRROR_TIMEOUT)) tb_fail(slice_name(s) + " raised IRQ.MIRROR_TIMEOUT while its partner answered");
    if (bit_of(status, IRQ_FAILOVER_DONE) && !handed_over[s])
      tb_fail(slice_name(s) + " raised IRQ.FAILOVER_DONE without a handover of its range");
  }
};

enum BothMode { BOTH_SAME_CYCLE, BOTH_SKEW, BOTH_SKEW_DRAIN, BOTH_CROSSING };

// CTRL.FAILOVER_START at one or both slices, written in the same cycle when both
void start_both(Env& env, BothWatch& watch, const std::vector<int>& slices) {
  u32 ctrl[SLICES_IN_TB] = {};
  for (int s : slices) {
    u32 status = env.read_reg(s, REG_STATUS);
    expect_bit(s, status, STATUS_MIRROR_ACTIVE_BIT, true, "MIRROR_ACTIVE", "before the failover start");
    expect_bit(s, status, STATUS_FAILOVER_DRAINING_BIT, false, "FAILOVER_DRAINING", "before the failover start");
    expect_bit(s, status, STATUS_HANDED_OVER_BIT, false, "HANDED_OVER", "before the failover start");
    expect_bit(s, status, STATUS_PROMOTED_BIT, false, "PROMOTED", "before the failover start");
    ctrl[s] = env.read_reg(s, REG_CTRL);
  }
  env.wait_until([&] { return env.apb[0].idle() && env.apb[1].idle(); }, 2000, "both APB ports idle");
  int pending = (int)slices.size();
  for (int s : slices) {
    tb_trace("test: %s writes CTRL.FAILOVER_START", slice_name(s).c_str());
    env.apb_write(s, REG_CTRL, ctrl[s] | (1u << CTRL_FAILOVER_START_BIT), [&, s](u32, bool) {
      watch.started[s] = true;
      watch.start_cycle[s] = tb_cycle;
      pending--;
    });
  }
  env.wait_until([&] { return pending == 0; }, 2000, "the CTRL.FAILOVER_START writes");
  std::string names;
  for (int s : slices) names += " " + std::to_string(s);
  phase("failover start at slice" + names);
}

bool failing_pair(const BothWatch& watch) { return watch.handed_over[0] || watch.handed_over[1]; }

// The failover of the lower slice id completes, and the other start ends as a refused one
void check_both_outcome(Env& env, BothWatch& watch, BothMode mode, u64 limit) {
  const int winner = 0, loser = 1;
  if (!env.wait_until([&] { return failing_pair(watch); }, limit, "a handover after the failover starts at both slices"))
    return;
  phase("handover of " + std::string(watch.handed_over[winner] ? "slice 0" : "slice 1"));
  expect(watch.handed_over[winner] && !watch.handed_over[loser],
         "slice 1 handed its range over, although slice 0 has the lower id and failed over as well");
  if (tb_failed()) return;
  printf("handover of slice 0: %llu cycles after its start; Handover records %d and %d, HandoverRefused sent %d and %d\n",
         (unsigned long long)(watch.handed_over_cycle[winner] - watch.start_cycle[winner]), watch.handover_out[0],
         watch.handover_out[1], watch.refused_out[0], watch.refused_out[1]);

  if (!env.wait_until([&] { return watch.irq_count[winner][IRQ_FAILOVER_DONE] > 0; }, 3000,
                      "IRQ.FAILOVER_DONE of slice 0"))
    return;
  if (!env.wait_until([&] { return watch.irq_count[loser][IRQ_MIRROR_OFF_DONE] > 0; }, limit,
                      "IRQ.MIRROR_OFF_DONE of the promoted slice 1"))
    return;
  // The refused start may still be ending if the answer to slice 1's Handover is on its way
  env.wait_until([&] { return !bit_of(env.read_reg(loser, REG_STATUS), STATUS_FAILOVER_DRAINING_BIT); }, limit,
                 "slice 1's FAILOVER_DRAINING to clear");
  env.run(200);
  watch.off_pending[loser] = false;
  env.mirror_active[loser] = false;
  env.mirror_active[winner] = false;

  std::string when = "after the failover at both slices";
  u32 status = env.read_reg(winner, REG_STATUS);
  expect_bit(winner, status, STATUS_HANDED_OVER_BIT, true, "HANDED_OVER", when);
  expect_bit(winner, status, STATUS_PROMOTED_BIT, false, "PROMOTED", when);
  expect_bit(winner, status, STATUS_FAILOVER_DRAINING_BIT, false, "FAILOVER_DRAINING", when);
  expect_bit(winner, status, STATUS_MIRROR_ACTIVE_BIT, false, "MIRROR_ACTIVE", when);
  status = env.read_reg(loser, REG_STATUS);
  expect_bit(loser, status, STATUS_PROMOTED_BIT, true, "PROMOTED", when);
  expect_bit(loser, status, STATUS_HANDED_OVER_BIT, false, "HANDED_OVER", when);
  expect_bit(loser, status, STATUS_FAILOVER_DRAINING_BIT, false, "FAILOVER_DRAINING", when);
  expect_bit(loser, status, STATUS_MIRROR_ACTIVE_BIT, false, "MIRROR_ACTIVE", when);
  expect_bit(loser, status, STATUS_MIRROR_DRAINING_BIT, false, "MIRROR_DRAINING", when);
  for (int s = 0; s < SLICES_IN_TB; ++s)
    expect((env.read_reg(s, REG_CTRL) & (1u << CTRL_MIRROR_ON_BIT)) == 0, slice_name(s) + " CTRL.MIRROR_ON set " + when);
  expect(watch.irq_count[winner][IRQ_FAILOVER_DONE] == 1, "IRQ.FAILOVER_DONE of slice 0 raised more than once");
  expect(watch.irq_count[loser][IRQ_FAILOVER_DONE] == 0, "slice 1 raised IRQ.FAILOVER_DONE");
  expect(watch.handover_out[winner] == 1, std::to_string(watch.handover_out[winner]) + " Handover records from slice 0");
  expect(watch.handover_out[loser] <= 1, std::to_string(watch.handover_out[loser]) + " Handover records from slice 1");
  expect(watch.refused_out[loser] == 0, "slice 1 refused slice 0's Handover");
  // Every Handover of slice 1 that reached slice 0 was refused there
  expect(watch.refused_out[winner] == watch.handover_in[winner],
         std::to_string(watch.handover_in[winner]) + " Handovers of slice 1 reached slice 0 and " +
             std::to_string(watch.refused_out[winner]) + " were refused");
  expect(watch.refused_in[loser] == watch.refused_out[winner], "a HandoverRefused did not reach slice 1");
  expect(tb_range_home[0] == loser && tb_range_home[1] == loser, "the ranges do not both have slice 1 as their home");

  // Slice 1's start ended as a refused one: by slice 0's answer (1) or by yielding before its own Handover (2)
  expect(watch.irq_count[loser][IRQ_FAILOVER_REFUSED] == 1,
         "slice 1 raised IRQ.FAILOVER_REFUSED " + std::to_string(watch.irq_count[loser][IRQ_FAILOVER_REFUSED]) + " times");
  expect(watch.irq_count[winner][IRQ_FAILOVER_REFUSED] == 0, "slice 0 raised IRQ.FAILOVER_REFUSED");
  expect(watch.refusal_ids[winner].empty(), "slice 0 logged FAILOVER_REFUSED");
  expect(watch.refusal_bad_fields == 0, "a FAILOVER_REFUSED event does not name the partner with a zero address");
  if (watch.refusal_ids[loser].size() == 1) {
    int id = watch.refusal_ids[loser][0];
    bool answered = watch.refused_in[loser] > 0;
    printf("slice 1's start ended as a refused one, FAILOVER_REFUSED ID %d, %s\n", id,
           answered ? "after slice 0 refused its Handover" : "by yielding before its own Handover");
    expect(id == (answered ? 1 : 2), "slice 1 logged FAILOVER_REFUSED with ID " + std::to_string(id) + " after " +
                                         (answered ? "a HandoverRefused" : "yielding without a Handover of its own"));
    expect(answered == (watch.handover_out[loser] == 1), "slice 1 sent a Handover that was never answered");
    // Slice 1 refused by slice 0 when its Handover came first, and yielding before its own when slice 0's did
    bool slice1_first = mode == BOTH_CROSSING || (mode == BOTH_SKEW_DRAIN && env.cfg.get_int("first", 1) == 1);
    bool slice0_first = mode == BOTH_SKEW_DRAIN && env.cfg.get_int("first", 1) == 0;
    if (slice1_first) expect(answered, "slice 0 did not refuse slice 1's Handover, which reached it while slice 0 drained");
    if (slice0_first) expect(!answered, "slice 1 sent a Handover after slice 0's had reached it");
    env.cov.hit(answered ? "failover.both_refused_by_answer" : "failover.both_refused_by_yield");
  } else {
    expect(false, "slice 1 logged FAILOVER_REFUSED " + std::to_string(watch.refusal_ids[loser].size()) + " times");
  }
  env.cov.hit("failover.both_done");
}

// Each range has one home: slice 0 sends both ranges to slice 1, which serves both
void probe_homes(Env& env, int agent) {
  for (int range = 0; range < SLICES_IN_TB; ++range) {
    u64 line = fresh_line(env, range);
    env.ref.expect_error(0, ERR_REQ_WRONG_SLICE, 1, 1);
    env.wait_until([&] { return env.agents[(size_t)agent]->start_faulty(REQ_RD_SHARED, line, 0, RSP_ERR_WRONG_HOME, -1); },
                   2000, "a request of range " + std::to_string(range) + " to slice 0");
    wait_agent(env, agent, 40000);
    u64 grants = env.dat_grants_out[1];
    issue(env, agent, OP_LOAD, line, 8);
    wait_agent(env, agent, 40000);
    expect(env.dat_grants_out[1] > grants, "slice 1 did not serve a read of range " + std::to_string(range));
  }
}

// Random traffic on both ranges while failover is started at both slices
void test_failover_both(Env& env, BothMode mode) {
  require_mirror_build(env);
  BothWatch watch(env);
  if (tb_failed()) return;
  u64 limit = 60000;
  env.ref.expect_error(1, ERR_FAILOVER_REFUSED, 1, 1);
  random_pool(env, -1);
  start_random(env, 1 << 30, 0, AGENTS - 2);
  env.run((u64)env.cfg.get_int("start_at", 2000));

  switch (mode) {
    case BOTH_SAME_CYCLE:
      start_both(env, watch, {0, 1});
      break;
    case BOTH_SKEW: {
      int first = env.cfg.get_int("first", 1);
      int skew = env.cfg.get_int("skew", 300);
      start_both(env, watch, {first});
      env.run((u64)skew);
      start_both(env, watch, {1 - first});
      printf("slice %d started %llu cycles after slice %d\n", 1 - first,
             (unsigned long long)(watch.start_cycle[1 - first] - watch.start_cycle[first]), first);
      break;
    }
    case BOTH_SKEW_DRAIN: {
      // The second slice starts once the first one's drain has ended, and the first one's Handover
      // waits in the fabric until the second slice drains
      int first = env.cfg.get_int("first", 1);
      int second = 1 - first;
      watch.hold_handover[first] = true;
      start_both(env, watch, {first});
      if (!env.wait_until([&] { return watch.handover_out[first] > 0; }, limit, "the first slice's Handover")) return;
      start_both(env, watch, {second});
      expect(bit_of(env.read_reg(second, REG_STATUS), STATUS_FAILOVER_DRAINING_BIT),
             slice_name(second) + " not in its failover drain after its start");
      env.run((u64)env.cfg.get_int("handover_hold", 40));
      env.fabric.hold(node_of(first), node_of(second), CH_SNP, false);
      printf("slice %d started %llu cycles after slice %d, whose drain took %llu\n", second,
             (unsigned long long)(watch.start_cycle[second] - watch.start_cycle[first]), first,
             (unsigned long long)(watch.handover_out_cycle[first] - watch.start_cycle[first]));
      break;
    }
    case BOTH_CROSSING:
      // Both Handovers are held as they leave and released together
      watch.hold_handover[0] = watch.hold_handover[1] = true;
      start_both(env, watch, {0, 1});
      if (!env.wait_until([&] { return watch.handover_out[0] > 0 && watch.handover_out[1] > 0; }, limit,
                          "both Handover records"))
        return;
      expect(watch.handover_in[0] == 0 && watch.handover_in[1] == 0, "a Handover arrived while both were held");
      env.run(10);
      env.fabric.hold(node_of(0), node_of(1), CH_SNP, false);
      env.fabric.hold(node_of(1), node_of(0), CH_SNP, false);
      printf("Handovers left at %llu and %llu and were released together at %llu\n",
             (unsigned long long)watch.handover_out_cycle[0], (unsigned long long)watch.handover_out_cycle[1],
             (unsigned long long)tb_cycle);
      break;
  }
  watch.hold_handover[0] = watch.hold_handover[1] = false;

  check_both_outcome(env, watch, mode, limit);
  if (tb_failed()) return;
  env.run((u64)env.cfg.get_int("run_after", 3000));
  for (auto& agent : env.agents) agent->ops_left = 0;
  for (int a = 0; a < AGENTS - 1; ++a) wait_agent(env, a, 60000);
  steady_checks(env, true);
  probe_homes(env, AGENTS - 1);

  int redirects = 0;
  for (auto& agent : env.agents) redirects += agent->redirects_seen;
  printf("drains: %d and %d requests retried, %d WRONG_HOME answers from slice 0, %d redirects, "
         "%d grants of slice 0's range from slice 1\n",
         watch.retried_in_drain[0], watch.retried_in_drain[1], watch.wrong_home[0], redirects,
         watch.grants_of_other_range[1]);
  expect(watch.retried_in_drain[0] > 0 && watch.retried_in_drain[1] > 0, "no request was retried in one of the drains");
  expect(watch.grants_of_other_range[1] > 0, "slice 1 served no line of slice 0's range");
  expect(watch.grants_of_other_range[0] == 0, "slice 0 served a line of slice 1's range");
  env.cov.require("failover.both_done");
}

// ------------------------------------------------------- mirror data pool

// An AMO of a fresh line whose memory read is slowed, so that its HomeWrite comes late
void slow_amo(Env& env, int slice, int agent, u64 line, int latency) {
  AxiMem& memory = *env.mem[slice];
  bool read = false;
  memory.on_ar = [&](u64 axi_line, u64) {
    if (axi_line == line || axi_line == mirror_line(line)) read = true;
  };
  int before = memory.latency;
  memory.latency = latency;
  issue(env, agent, OP_AMO, line, 16, 0x7777, AMO_ADD);
  env.wait_until([&] { return read; }, 4000, "the memory read of the slowed AMO");
  memory.latency = before;
  memory.on_ar = nullptr;
}

// Dirty lines of one range, `per_owner` for each agent from 0 to `owners` - 1
std::vector<std::pair<int, u64>> own_dirty(Env& env, int range, int owners, int per_owner) {
  std::vector<std::pair<int, u64>> owned;
  for (int a = 0; a < owners; ++a)
    for (int k = 0; k < per_owner; ++k) {
      owned.push_back({a, fresh_line(env, range)});
      issue(env, a, OP_STORE, owned.back().second, 8 * k, 0x0100010001000100ULL * (u64)(a + 1) + (u64)k);
    }
  for (int a = 0; a < owners; ++a) wait_agent(env, a, 40000);
  return owned;
}

// Writebacks with the mirrored mark at a home port. Each one has a copy on its way to the mirror.
struct CopyCount {
  int slice;
  bool counting = false;
  int copies = 0;
  void in(int s, int channel, const Flit& flit) {
    if (!counting || s != slice || channel != CH_DAT || flit.bit(DAT_BEAT_LSB) || !flit.bit(DAT_MIRRORED_LSB)) return;
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    if (opcode == DAT_VICTIM_WB || opcode == DAT_INV_WB || opcode == DAT_DGD_WB) copies++;
  }
};

// False when the slice's DAT input has not gone `cycles` in a row without a credit by the limit
bool wait_dat_refused(Env& env, int slice, u64 cycles, u64 limit) {
  u64 end = tb_cycle + limit;
  while (env.fabric.credit_wait_now(slice, CH_DAT) < cycles && tb_cycle < end && !tb_failed()) env.step();
  return env.fabric.credit_wait_now(slice, CH_DAT) >= cycles;
}

// Mirroring of a home is turned off while an AMO of its range still reads memory,
// so Stop waits for the AMO's HomeWrite. Readers then snoop lines that agents own
// with the mirrored mark, and each DgdWB copy reaches the mirror with no record to
// match, while the HomeData is held in the fabric. The drain must end, and
// mirroring must come back on and fill the pool once more.
void test_mirror_off_late_copies(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("mirror_slice", 0);
  int mirror = 1 - home;
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  const int owners = 24, first_reader = 24, readers = 6, amo_agent = 30, io_agent = 31;
  u64 limit = (u64)env.cfg.get_int("drain_limit", 20000);
  u64 data_hold = (u64)env.cfg.get_int("data_hold", 1500);
  CopyCount count{home};
  env.on_slice_in = [&](int s, int channel, const Flit& flit) {
    watch.in(s, channel, flit);
    count.in(s, channel, flit);
  };

  int per_owner = env.cfg.get_int("late_lines", 4);
  std::vector<std::pair<int, u64>> owned = own_dirty(env, home, owners, per_owner);
  env.run(300);
  if (tb_failed()) return;

  slow_amo(env, home, amo_agent, fresh_line(env, home), env.cfg.get_int("slow_latency", 2500));
  int off_before = watch.irq_count[home][IRQ_MIRROR_OFF_DONE];
  phase("mirroring of slice " + std::to_string(home) + " turned off behind a slow AMO");
  begin_mirror_drain(env, watch, home);
  env.fabric.hold(node_of(home), node_of(mirror), CH_DAT, true);
  count.counting = true;
  u64 held_at = tb_cycle;
  for (size_t i = 0; i < owned.size(); ++i) issue(env, first_reader + (int)(i % readers), OP_LOAD, owned[i].second, 8);
  bool full = wait_dat_refused(env, mirror, 200, 4000);
  wait_agent(env, amo_agent, 40000);
  env.run(held_at + data_hold > tb_cycle ? held_at + data_hold - tb_cycle : 0);
  count.counting = false;
  printf("drain: %d writebacks with a copy to the mirror while the HomeData was held for %llu cycles; "
         "mirror DAT in refused 200 cycles in a row: %s\n",
         count.copies, (unsigned long long)(tb_cycle - held_at), full ? "yes" : "no");
  report_dat_refusal(env, mirror, "HomeData released");
  env.fabric.hold(node_of(home), node_of(mirror), CH_DAT, false);
  wait_mirror_off(env, watch, home, off_before, limit);
  report_dat_refusal(env, mirror, tb_failed() ? "drain did not end" : "mirroring off");
  if (tb_failed()) return;
  for (int r = 0; r < readers; ++r) wait_agent(env, first_reader + r, 40000);
  expect(count.copies >= 72, "only " + std::to_string(count.copies) + " copies went to the mirror behind the held HomeData");
  expect(watch.stops[home] == 1, std::to_string(watch.stops[home]) + " Stop records for one drain");
  expect(env.stream[home].unretired == 0, "records of the drain left unretired");
  if (tb_failed()) return;

  // Mirroring on again once the copies are identical
  if (!env.drain()) return;
  phase("traffic drained");
  env.copy_to_mirror(home);
  env.mirror_on(home);
  watch.stops[home] = 0;
  watch.copies_may_log[mirror] = false;
  steady_checks(env, true);

  // The pool fills again with mirroring on, this time with copies that wait on memory
  owned = own_dirty(env, home, owners, 4);
  env.run(300);
  env.mem[mirror]->hold_mirror_writes = true;
  for (auto& entry : owned) issue(env, entry.first, OP_EVICT, entry.second);
  if (!wait_dat_refused(env, mirror, 64, 6000)) {
    report_dat_refusal(env, mirror, "mirroring on again");
    tb_fail("the mirror's DAT input never went 64 cycles without a credit after mirroring came back on");
    return;
  }
  issue(env, amo_agent, OP_AMO, fresh_line(env, home), 24, 0x55, AMO_ADD);
  issue(env, io_agent, OP_WRIO, fresh_line(env, home), 0, 0, 0x0000ffff0000ffffULL);
  env.run((u64)env.cfg.get_int("aw_hold", 2000));
  env.mem[mirror]->hold_mirror_writes = false;
  wait_agent(env, amo_agent, 40000);
  wait_agent(env, io_agent, 40000);
  for (int a = 0; a < owners; ++a) wait_agent(env, a, 40000);
  env.wait_until([&] { return env.all_idle() && env.stream[home].unretired == 0; }, 40000,
                 "the records of the refilled pool to retire");
  report_dat_refusal(env, mirror, "mirroring on again");
  if (tb_failed()) return;
  expect(env.stream[home].open.empty(), "a HomeWrite record never sent its HomeData after mirroring came back on");
  env.run(200);
  check_mirror_region(env, home, {}, "after the pool filled again", {});
}

// The promoted slice's last HomeWrite, with Stop behind it, goes to the old home,
// whose mirror role lasts until that Stop retires. Agents' DgdWB copies of the
// promoted slice's lines reach the old home there with no record to match, ahead
// of the HomeData held in the fabric. The promoted slice's drain must end.
void test_failover_late_copies(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("failover_slice", 0);
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  int partner = 1 - home;
  const int owners = 24, first_reader = 24, readers = 6, amo_agent = 30;
  u64 data_hold = (u64)env.cfg.get_int("data_hold", 1500);
  CopyCount count{partner};
  env.on_slice_in = [&](int s, int channel, const Flit& flit) {
    watch.in(s, channel, flit);
    count.in(s, channel, flit);
  };

  // Partner lines mirrored into the failing home, and a few of the home's own for the walk
  std::vector<std::pair<int, u64>> owned = own_dirty(env, partner, owners, env.cfg.get_int("late_lines", 4));
  for (int a = first_reader; a < first_reader + 4; ++a) {
    issue(env, a, OP_STORE, fresh_line(env, home), 8, 0x2424ULL * (u64)a);
    wait_agent(env, a, 40000);
  }
  env.run(300);
  if (tb_failed()) return;

  // Handover is held as it leaves, so that the slow AMO is decided while the partner still mirrors
  bool handover_out = false;
  watch.extra_out = [&](int s, int channel, const Flit& flit) {
    if (s != home || channel != CH_SNP || flit.get(SNP_OPC_LSB, SNP_OPC_W) != (u64)REC_HANDOVER) return;
    env.fabric.hold(node_of(home), node_of(partner), CH_SNP, true);
    handover_out = true;
  };
  start_failover(env, watch);
  if (!env.wait_until([&] { return handover_out; }, 40000, "the Handover record")) return;
  slow_amo(env, partner, amo_agent, fresh_line(env, partner), env.cfg.get_int("slow_latency", 2500));
  env.fabric.hold(node_of(partner), node_of(home), CH_DAT, true);
  int done_before = watch.irq_count[home][IRQ_FAILOVER_DONE];
  int off_before = watch.irq_count[partner][IRQ_MIRROR_OFF_DONE];
  env.fabric.hold(node_of(home), node_of(partner), CH_SNP, false);
  u64 held_at = tb_cycle;
  if (!env.wait_until([&] { return bit_of(env.read_reg(partner, REG_STATUS), STATUS_PROMOTED_BIT); }, 5000,
                      "STATUS.PROMOTED of " + slice_name(partner)))
    return;
  phase(slice_name(partner) + " promoted, its AMO still reading memory");
  count.counting = true;
  for (size_t i = 0; i < owned.size(); ++i) issue(env, first_reader + (int)(i % readers), OP_LOAD, owned[i].second, 8);
  bool full = wait_dat_refused(env, home, 200, 4000);
  wait_agent(env, amo_agent, 40000);
  env.run(held_at + data_hold > tb_cycle ? held_at + data_hold - tb_cycle : 0);
  count.counting = false;
  printf("promoted slice %d: %d writebacks with a copy to slice %d while its HomeData was held for %llu cycles; "
         "DAT in of slice %d refused 200 cycles in a row: %s\n",
         partner, count.copies, home, (unsigned long long)(tb_cycle - held_at), home, full ? "yes" : "no");
  report_dat_refusal(env, home, "HomeData released");
  env.fabric.hold(node_of(partner), node_of(home), CH_DAT, false);
  watch.extra_out = nullptr;

  wait_handover(env, watch, (u64)env.cfg.get_int("drain_limit", 20000), done_before, off_before);
  report_dat_refusal(env, home, tb_failed() ? "promoted slice's drain did not end" : "promoted slice's drain ended");
  if (tb_failed()) return;
  for (int r = 0; r < readers; ++r) wait_agent(env, first_reader + r, 40000);
  expect(count.copies >= 72, "only " + std::to_string(count.copies) + " copies went to the old home behind the held HomeData");
  expect(env.stream[partner].unretired == 0, "records of the promoted slice's drain left unretired");

  // Both ranges at the promoted slice afterwards
  random_pool(env, -1);
  start_random(env, env.cfg.get_int("ops_after", 60), 0, AGENTS - 1);
  wait_random(env);
  expect_still_failed_over(env, watch);
  check_redirects(env, watch, 0);
  env.cov.require("failover.done");
}

// Owners drop most of their dirty lines as a failover starts while the partner's
// memory holds its mirror-region writes, so the victim copies fill the partner's
// pool. An AMO decided before the start reads memory slowly, so its HomeData
// comes behind the copies, and the recall walk then adds the InvWB copies of the
// lines still held. Handover waits for the writes and then completes.
void test_failover_recall_pool_held(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("failover_slice", 0);
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  int partner = 1 - home;
  const int owners = 28, amo_agent = 30;
  u64 hold = (u64)env.cfg.get_int("aw_hold", 3000);

  std::vector<std::pair<int, u64>> owned = own_dirty(env, home, owners, 4);
  env.run(300);
  if (tb_failed()) return;

  env.mem[partner]->hold_mirror_writes = true;
  slow_amo(env, home, amo_agent, fresh_line(env, home), env.cfg.get_int("slow_latency", 1500));
  start_failover(env, watch);
  for (size_t i = 0; i < owned.size(); ++i)
    if (i % 4 != 3) issue(env, owned[i].first, OP_EVICT, owned[i].second);
  bool full = wait_dat_refused(env, partner, 200, 8000);
  report_dat_refusal(env, partner, "failover into held mirror writes");
  if (!full) {
    tb_fail("the partner's DAT input never went 200 cycles without a credit in the failover drain");
    return;
  }
  env.run(hold);
  int done_before = watch.irq_count[home][IRQ_FAILOVER_DONE];
  int off_before = watch.irq_count[partner][IRQ_MIRROR_OFF_DONE];
  expect(!watch.handed_over, "handover while the partner's mirror writes were held");
  expect(!bit_of(env.read_reg(partner, REG_STATUS), STATUS_PROMOTED_BIT), "the partner promoted with its mirror writes held");
  env.mem[partner]->hold_mirror_writes = false;
  phase("mirror writes released");
  wait_handover(env, watch, (u64)env.cfg.get_int("drain_limit", 30000), done_before, off_before);
  report_dat_refusal(env, partner, tb_failed() ? "handover did not complete" : "handover complete");
  if (tb_failed()) return;
  expect(watch.recalls >= owners / 2, "only " + std::to_string(watch.recalls) + " back-invalidations in the walk");
  expect(env.stream[home].unretired == 0, "records of the failing home left unretired");
  for (int a = 0; a < owners; ++a) wait_agent(env, a, 40000);

  // The old range is read back at the new home
  for (size_t i = 0; i < owned.size(); i += 4) issue(env, 29, OP_LOAD, owned[i].second, 8);
  wait_agent(env, 29, 40000);
  check_redirects(env, watch, 1);
  env.cov.require("failover.done");
}

// Records of a home's stream as they leave, and the window they fill
struct StreamWatch {
  int slice;
  int home_writes = 0;
  u64 first_home_write = 0, last_home_write = 0;
  int grants = 0;
  u64 last_grant = 0;
  bool stop_out = false;
  u64 stop_cycle = 0;
  int most_unretired = 0;
  u64 window_full_at = 0;
  void out(int s, int channel, const Flit& flit) {
    if (s != slice || channel != CH_SNP) return;
    int opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
    if (opcode == REC_HOME_WRITE) {
      if (home_writes++ == 0) first_home_write = tb_cycle;
      last_home_write = tb_cycle;
    }
    if (opcode == REC_GRANT) {
      grants++;
      last_grant = tb_cycle;
    }
    if (opcode == REC_STOP && !stop_out) {
      stop_out = true;
      stop_cycle = tb_cycle;
    }
  }
  void sample(Env& env) {
    int unretired = env.stream[slice].unretired;
    most_unretired = std::max(most_unretired, unretired);
    if (unretired >= 32 && window_full_at == 0) window_full_at = tb_cycle;
  }
  void report(Env& env, const std::string& when) {
    char stop[60], full[60];
    snprintf(stop, sizeof stop, "left at cycle %llu", (unsigned long long)stop_cycle);
    snprintf(full, sizeof full, "32 first at cycle %llu", (unsigned long long)window_full_at);
    printf("cycle %llu, %s: %d HomeWrite records left slice %d (cycles %llu to %llu), %d unretired now and %d at most "
           "(%s), %d unretired by the MirrorAcks at the home, Stop %s\n",
           (unsigned long long)tb_cycle, when.c_str(), home_writes, slice, (unsigned long long)first_home_write,
           (unsigned long long)last_home_write, env.stream[slice].unretired, most_unretired,
           window_full_at ? full : "window never full", env.stream[slice].unretired_at_home, stop_out ? stop : "has not left");
  }
};

// Many AMOs of mirrored lines read memory slowly as mirroring of their home is
// turned off. Readers then snoop lines that agents own with the mirrored mark,
// and the copies fill the mirror's data pool while the window is still empty.
// The AMOs' HomeWrite records come later and fill the window, and their HomeData
// queues behind the copies, so Stop waits at the home for window room. The drain
// must still end with Stop retired.
void test_mirror_off_window_full(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("mirror_slice", 0);
  int mirror = 1 - home;
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  const int owners = 20, first_reader = 20, readers = 6, first_amo_agent = 26, amo_agents = 6;
  int amos = std::min(env.cfg.get_int("late_amos", 40), amo_agents * env.cfg.max_open);
  u64 limit = (u64)env.cfg.get_int("drain_limit", 20000);
  CopyCount count{home};
  StreamWatch stream{home};
  env.on_slice_in = [&](int s, int channel, const Flit& flit) {
    watch.in(s, channel, flit);
    count.in(s, channel, flit);
  };
  watch.extra_out = [&](int s, int channel, const Flit& flit) { stream.out(s, channel, flit); };

  std::vector<std::pair<int, u64>> owned = own_dirty(env, home, owners, env.cfg.get_int("late_lines", 4));
  env.run(300);
  if (tb_failed()) return;

  // Slow AMOs, each decided and reading memory before the drain starts
  AxiMem& memory = *env.mem[home];
  std::set<u64> amo_lines;
  int slow_reads = 0;
  memory.on_ar = [&](u64 axi_line, u64) {
    for (u64 line : amo_lines)
      if (axi_line == line || axi_line == mirror_line(line)) slow_reads++;
  };
  int latency = memory.latency;
  memory.latency = env.cfg.get_int("slow_latency", 3000);
  u64 amos_from = tb_cycle;
  for (int i = 0; i < amos; ++i) {
    u64 line = fresh_line(env, home);
    amo_lines.insert(line);
    issue(env, first_amo_agent + i % amo_agents, OP_AMO, line, 8 * (i % 8), 0x101ULL * (u64)(i + 1), AMO_ADD);
  }
  env.wait_until([&] { return slow_reads >= amos; }, 8000, "the memory reads of the slow AMOs");
  memory.latency = latency;
  memory.on_ar = nullptr;
  if (tb_failed()) return;
  printf("%d AMOs read memory from cycles %llu to %llu with a read latency of %d cycles\n", slow_reads,
         (unsigned long long)amos_from, (unsigned long long)tb_cycle, env.cfg.get_int("slow_latency", 3000));

  int off_before = watch.irq_count[home][IRQ_MIRROR_OFF_DONE];
  phase("mirroring of slice " + std::to_string(home) + " turned off behind " + std::to_string(amos) + " slow AMOs");
  begin_mirror_drain(env, watch, home);
  env.fabric.hold(node_of(home), node_of(mirror), CH_DAT, true);
  count.counting = true;
  u64 drain_at = tb_cycle;
  for (size_t i = 0; i < owned.size(); ++i) issue(env, first_reader + (int)(i % readers), OP_LOAD, owned[i].second, 8);

  // HomeData is let go once the copies hold DAT in and the first HomeWrite record has left
  bool full = wait_dat_refused(env, mirror, 200, 6000);
  u64 full_at = tb_cycle;
  printf("drain: %d writebacks with a copy to the mirror by cycle %llu, mirror DAT in refused 200 cycles in a row: %s, "
         "%d unretired records\n",
         count.copies, (unsigned long long)tb_cycle, full ? "yes" : "no", env.stream[home].unretired);
  env.wait_until([&] { return stream.home_writes > 0; }, (u64)env.cfg.get_int("slow_latency", 3000) + 4000,
                 "the first HomeWrite record");
  if (tb_failed()) return;
  env.fabric.hold(node_of(home), node_of(mirror), CH_DAT, false);
  phase("HomeData released");
  report_dat_refusal(env, mirror, "HomeData released");

  bool ended = env.wait_until(
      [&] {
        stream.sample(env);
        return watch.irq_count[home][IRQ_MIRROR_OFF_DONE] > off_before;
      },
      limit, "IRQ.MIRROR_OFF_DONE of " + slice_name(home));
  count.counting = false;
  stream.report(env, ended ? "mirroring off" : "drain did not end");
  report_dat_refusal(env, mirror, ended ? "mirroring off" : "drain did not end");
  printf("drain began at cycle %llu, copies held DAT in from cycle %llu\n", (unsigned long long)drain_at,
         (unsigned long long)full_at);
  if (!ended) return;
  wait_mirror_off(env, watch, home, off_before, limit);
  if (tb_failed()) return;

  for (int r = 0; r < readers; ++r) wait_agent(env, first_reader + r, 40000);
  for (int a = 0; a < amo_agents; ++a) wait_agent(env, first_amo_agent + a, 40000);
  expect(count.copies >= 64, "only " + std::to_string(count.copies) + " copies went to the mirror in the drain");
  expect(stream.home_writes == amos, std::to_string(stream.home_writes) + " HomeWrite records for " + std::to_string(amos) + " AMOs");
  expect(watch.stops[home] == 1, std::to_string(watch.stops[home]) + " Stop records for one drain");
  expect(env.stream[home].unretired == 0, "records of the drain left unretired");
}

// Mirroring of a home is turned off behind a slow AMO and, after it in the stream,
// the Grant records of slow RdOwns in a few SF sets. Agents hold 14 lines of
// each of those sets dirty with the mirrored mark, and readers snoop them in the
// drain. Stop reaches the mirror, but the sweep keeps every copy in the set of a
// Grant ahead of it, and the copies fill the pool while the AMO's HomeData waits
// behind them. The drain must still end.
void test_mirror_off_set_kept(Env& env) {
  require_mirror_build(env);
  int home = env.cfg.get_int("mirror_slice", 0);
  int mirror = 1 - home;
  FailoverWatch watch(env, home);
  if (tb_failed()) return;
  const int owners = 20, first_reader = 20, readers = 6, first_owner_agent = 26, amo_agent = 31;
  int sets = std::min(env.cfg.get_int("crowded_sets", 5), 5);
  int per_set = SF_WAYS - 2;
  int latency = env.cfg.get_int("slow_latency", 2500);
  u64 limit = (u64)env.cfg.get_int("drain_limit", 20000);
  CopyCount count{home};
  StreamWatch stream{home};
  env.on_slice_in = [&](int s, int channel, const Flit& flit) {
    watch.in(s, channel, flit);
    count.in(s, channel, flit);
  };
  watch.extra_out = [&](int s, int channel, const Flit& flit) { stream.out(s, channel, flit); };

  // Crowded sets, spread over the owners so that no agent cache set overflows
  int first_set = (int)env.rng.range(0, env.sf_sets - sets);
  std::vector<std::pair<int, u64>> owned;
  for (int k = 0; k < sets; ++k)
    for (int j = 0; j < per_set; ++j) {
      int owner = (k * per_set + j) % owners;
      u64 line = env.line_in_set(home, first_set + k, j);
      owned.push_back({owner, line});
      issue(env, owner, OP_STORE, line, 8 * (j % 8), 0x0200020002000200ULL * (u64)(owner + 1) + (u64)j);
    }
  for (int a = 0; a < owners; ++a) wait_agent(env, a, 40000);
  env.run(300);
  if (tb_failed()) return;

  // The AMO's read goes first, so its HomeWrite is ahead of the Grants
  slow_amo(env, home, amo_agent, fresh_line(env, home), latency);
  AxiMem& memory = *env.mem[home];
  std::set<u64> own_lines;
  int slow_reads = 0;
  memory.on_ar = [&](u64 axi_line, u64) {
    for (u64 line : own_lines)
      if (axi_line == line || axi_line == mirror_line(line)) slow_reads++;
  };
  int before = memory.latency;
  memory.latency = latency;
  // With grant_apart the Grants name sets that hold no copy, so the sweep must drop every copy
  bool apart = env.cfg.get_int("grant_apart", 0) != 0;
  for (int k = 0; k < sets; ++k) {
    int set = apart ? (first_set + sets + k) % env.sf_sets : first_set + k;
    u64 line = env.line_in_set(home, set, per_set);
    own_lines.insert(line);
    issue(env, first_owner_agent + k, OP_STORE, line, 16, 0x3131ULL * (u64)(k + 1));
  }
  env.wait_until([&] { return slow_reads >= sets; }, 4000, "the memory reads of the slow RdOwns");
  memory.latency = before;
  memory.on_ar = nullptr;
  if (tb_failed()) return;
  printf("%d copies to come in SF sets %d to %d, an AMO and %d RdOwns %s reading memory for %d cycles\n",
         (int)owned.size(), first_set, first_set + sets - 1, sets, apart ? "of other sets" : "of those sets", latency);
  int grants_before = stream.grants;

  int off_before = watch.irq_count[home][IRQ_MIRROR_OFF_DONE];
  phase("mirroring of slice " + std::to_string(home) + " turned off behind a slow AMO and " + std::to_string(sets) +
        " slow RdOwns");
  begin_mirror_drain(env, watch, home);
  env.fabric.hold(node_of(home), node_of(mirror), CH_DAT, true);
  count.counting = true;
  for (size_t i = 0; i < owned.size(); ++i) issue(env, first_reader + (int)(i % readers), OP_LOAD, owned[i].second, 8);
  bool full = wait_dat_refused(env, mirror, 200, 6000);
  printf("drain: %d writebacks with a copy to the mirror by cycle %llu, mirror DAT in refused 200 cycles in a row: %s\n",
         count.copies, (unsigned long long)tb_cycle, full ? "yes" : "no");

  // HomeData is let go once Stop has left behind the Grants
  env.wait_until([&] { return stream.stop_out; }, (u64)latency + 6000, "Stop to leave the home");
  if (tb_failed()) return;
  env.fabric.hold(node_of(home), node_of(mirror), CH_DAT, false);
  stream.report(env, "HomeData released");
  report_dat_refusal(env, mirror, "HomeData released");

  bool ended = env.wait_until(
      [&] {
        stream.sample(env);
        return watch.irq_count[home][IRQ_MIRROR_OFF_DONE] > off_before;
      },
      limit, "IRQ.MIRROR_OFF_DONE of " + slice_name(home));
  count.counting = false;
  printf("%d Grant records left after the RdOwns were issued, the last at cycle %llu\n", stream.grants - grants_before,
         (unsigned long long)stream.last_grant);
  stream.report(env, ended ? "mirroring off" : "drain did not end");
  report_dat_refusal(env, mirror, ended ? "mirroring off" : "drain did not end");
  if (!ended) return;
  wait_mirror_off(env, watch, home, off_before, limit);
  if (tb_failed()) return;

  for (int r = 0; r < readers; ++r) wait_agent(env, first_reader + r, 40000);
  for (int k = 0; k < sets; ++k) wait_agent(env, first_owner_agent + k, 40000);
  wait_agent(env, amo_agent, 40000);
  expect(count.copies >= 64, "only " + std::to_string(count.copies) + " copies went to the mirror in the drain");
  expect(stream.grants - grants_before == sets,
         std::to_string(stream.grants - grants_before) + " Grant records for " + std::to_string(sets) + " RdOwns");
  expect(watch.stops[home] == 1, std::to_string(watch.stops[home]) + " Stop records for one drain");
  expect(env.stream[home].unretired == 0, "records of the drain left unretired");
}

}  // namespace

const std::map<std::string, std::function<void(Env&)>>& failover_tests() {
  static const std::map<std::string, std::function<void(Env&)>> table = {
      {"failover_mid_traffic", test_failover_mid_traffic},
      {"failover_retry_list", test_failover_retry_list},
      {"failover_poison", test_failover_poison},
      {"failover_poison_victim_pool", test_failover_poison_victim_pool},
      {"failover_threshold", test_failover_threshold},
      {"failover_abort_partner_reset", test_failover_abort_partner_reset},
      {"failover_home_reset", test_failover_home_reset},
      {"failover_refused", test_failover_refused},
      {"failover_random", test_failover_random},
      {"failover_both_same_cycle", [](Env& env) { test_failover_both(env, BOTH_SAME_CYCLE); }},
      {"failover_both_skew", [](Env& env) { test_failover_both(env, BOTH_SKEW); }},
      {"failover_both_skew_drain", [](Env& env) { test_failover_both(env, BOTH_SKEW_DRAIN); }},
      {"failover_both_crossing", [](Env& env) { test_failover_both(env, BOTH_CROSSING); }},
      {"mirror_off_late_copies", test_mirror_off_late_copies},
      {"failover_late_copies", test_failover_late_copies},
      {"failover_recall_pool_held", test_failover_recall_pool_held},
      {"mirror_off_window_full", test_mirror_off_window_full},
      {"mirror_off_set_kept", test_mirror_off_set_kept},
  };
  return table;
}
