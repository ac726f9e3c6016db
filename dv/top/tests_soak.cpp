// Soak tests of mixed traffic across mirroring mode changes, a partner reset and a failover
#include <algorithm>

#include "tests.h"

namespace {

// Every agent issues random operations over a pool of both ranges until stopped
void start_traffic(Env& env) {
  env.pool.clear();
  for (int i = 0; i < env.cfg.lines; ++i) env.pool.push_back(env.random_line(-1));
  for (int a = 0; a < env.cfg.active_agents; ++a) {
    Agent& agent = *env.agents[(size_t)a];
    agent.pool = &env.pool;
    agent.ops_left = 1 << 30;
    agent.generating = true;
  }
}

void resume_traffic(Env& env) {
  for (auto& agent : env.agents) {
    agent->ops_left = 1 << 30;
    agent->generating = true;
  }
}

// The pool lines of a home are replaced, so the old ones keep a mirror copy to check
void rotate_pool(Env& env, int home) {
  for (u64& line : env.pool)
    if (home_slice_of(line) == home) line = fresh_line(env, home);
}

// Lines that one agent writes, writes back and partly reads again while the traffic runs,
// so that they reach a mode change with a settled mirror copy
const int SETTLING_AGENT = 28;

std::vector<u64> settled_lines(Env& env, int home, int count) {
  Agent& agent = *env.agents[SETTLING_AGENT];
  auto finish = [&] {
    env.wait_until([&] { return agent.idle() && agent.tx_empty(); }, 40000, "the settling agent to finish");
  };
  bool generating = agent.generating;
  agent.generating = false;
  finish();
  std::vector<u64> lines;
  for (int i = 0; i < count; ++i) lines.push_back(fresh_line(env, home));
  for (int i = 0; i < count; ++i) issue(env, SETTLING_AGENT, OP_STORE, lines[(size_t)i], 8 * (i % 8), 0x0707070707070707ULL + (u64)i);
  finish();
  // With small agent caches a later store of the list can already have evicted an earlier line
  for (u64 line : lines)
    if (agent.state(line) != ST_I) issue(env, SETTLING_AGENT, OP_EVICT, line);
  finish();
  for (int i = 0; i < count; i += 2) issue(env, SETTLING_AGENT, OP_LOAD, lines[(size_t)i], 0);
  finish();
  agent.generating = generating;
  return lines;
}

void require_mirror_build(Env& env) {
  if (!env.cfg.mirror_en || !env.cfg.mirror_on || env.cfg.mirror_slices != 3 || !env.cfg.fill_en || !env.cfg.amo_en ||
      !env.cfg.dct_en)
    tb_fail("test needs the default build with mirroring and fills on at both slices");
}

void lag_streams(Env& env) {
  int lag = env.cfg.get_int("record_lag", 0);
  if (lag <= 0) return;
  for (int s = 0; s < SLICES_IN_TB; ++s) env.fabric.lag(node_of(s), node_of(partner_of(s)), CH_SNP, lag);
}

// What the ports show of mirroring being turned off, aborted and turned on again:
// Stop records, interrupts, late mirror answers, writeback copies that a mirror may
// log, and the lines whose mirror copy may lag behind the model
struct SoakWatch {
  static const u64 ABORT_SLACK = 4;
  Env& env;
  int irq_count[SLICES_IN_TB][IRQ_W] = {};
  bool timeout_allowed[SLICES_IN_TB] = {};
  int stops[SLICES_IN_TB] = {};
  bool off_pending[SLICES_IN_TB] = {};
  // Per home
  bool stop_at_mirror[SLICES_IN_TB] = {};
  bool answers_late[SLICES_IN_TB] = {};
  u64 abort_written[SLICES_IN_TB] = {};
  int late_answers[SLICES_IN_TB] = {};
  bool copies_before_stop[SLICES_IN_TB] = {};
  // Per home, from Stop's arrival at the mirror until its MirrorAck leaves
  bool stop_unretired[SLICES_IN_TB] = {};
  bool exempting[SLICES_IN_TB] = {};
  bool copies_late[SLICES_IN_TB] = {};
  // Per mirror slice
  bool copies_may_log[SLICES_IN_TB] = {};
  int copies_allowed[SLICES_IN_TB] = {};
  std::set<u64> exempt;

  explicit SoakWatch(Env& environment) : env(environment) {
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
  ~SoakWatch() {
    env.on_slice_out = nullptr;
    env.on_slice_in = nullptr;
    env.on_irq_status = nullptr;
    env.ref.on_change = nullptr;
  }

  void out(int s, int channel, const Flit& flit) {
    if (stop_unretired[partner_of(s)] && channel == CH_RSP &&
        flit.get(RSP_OPC_LSB, RSP_OPC_W) == (u64)RSP_MIRROR_ACK && env.stream[partner_of(s)].unretired <= 0) {
      stop_unretired[partner_of(s)] = false;
      copies_before_stop[partner_of(s)] = false;
    }
    if (channel != CH_SNP || (int)flit.get(SNP_OPC_LSB, SNP_OPC_W) != REC_STOP) return;
    stops[s]++;
    // Any record after Stop then fails in the environment's stream check
    if (off_pending[s]) env.mirror_active[s] = false;
  }

  void in(int s, int channel, const Flit& flit) {
    if (channel == CH_SNP && (int)flit.get(SNP_OPC_LSB, SNP_OPC_W) == REC_STOP &&
        (int)flit.get(SNP_SRC_LSB, NODE_W) == node_of(partner_of(s))) {
      int home = partner_of(s);
      stop_at_mirror[home] = true;
      // A copy that arrives while Stop waits to retire is still held, and logged when Stop retires
      if (copies_before_stop[home]) stop_unretired[home] = true;
      if (exempting[home]) copies_late[home] = true;
      return;
    }
    if (channel == CH_RSP) {
      int opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
      if ((int)flit.get(RSP_SRC_LSB, NODE_W) != node_of(partner_of(s)) || !answers_late[s]) return;
      if (opcode == RSP_MIRROR_ACK) {
        // One that enters while the CTRL write is still on APB, or just after, may still be taken
        bool settled_abort = abort_written[s] && tb_cycle > abort_written[s] + ABORT_SLACK;
        late_answers[s]++;
        env.ref.expect_error(s, ERR_RSP_UNEXPECTED, settled_abort ? 1 : 0, 1);
        env.cov.hit("soak.late_mirror_ack");
      } else if (opcode == RSP_FILL_FAIL) {
        // Taken without a log entry while a Fill whose record had left still waits for it
        env.ref.expect_error(s, ERR_RSP_UNEXPECTED, 0, 1);
      }
      return;
    }
    if (channel != CH_DAT) return;
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    u64 line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    bool writeback = opcode == DAT_VICTIM_WB || opcode == DAT_INV_WB || opcode == DAT_DGD_WB;
    if (!writeback || !is_agent((int)flit.get(DAT_SRC_LSB, NODE_W)) || home_slice_of(line) == s) return;
    int home = partner_of(s);
    if (copies_late[home]) exempt.insert(line);
    if (copies_may_log[s] || copies_before_stop[home]) {
      copies_allowed[s]++;
      env.ref.expect_error(s, ERR_DAT_UNEXPECTED, 0, 1);
    }
  }

  void irq(int s, u32 status) {
    for (int bit = 0; bit < IRQ_W; ++bit)
      if (bit_of(status, bit)) irq_count[s][bit]++;
    if (bit_of(status, IRQ_MIRROR_TIMEOUT) && !timeout_allowed[s])
      tb_fail(slice_name(s) + " raised IRQ.MIRROR_TIMEOUT while its partner answered");
  }

  // From here on, a home's lines that are Exclusive or change are left out of the mirror check
  void begin_exempt(int home) {
    exempting[home] = true;
    for (u64 line : env.ref.touched)
      if (home_slice_of(line) == home && env.ref.home_view(line) == 'E') exempt.insert(line);
  }

  // Every line of a home touched so far, for a drain whose unsent records were dropped
  void exempt_all(int home) {
    begin_exempt(home);
    copies_late[home] = true;
    for (u64 line : env.ref.touched)
      if (home_slice_of(line) == home) exempt.insert(line);
  }
};

void set_mirror_timeout(Env& env, int cycles) {
  for (int s = 0; s < SLICES_IN_TB; ++s) env.write_reg(s, REG_MIRROR_TIMEOUT, (u32)cycles);
}

// Clear CTRL.MIRROR_ON, and with abort set CTRL.MIRROR_ABORT in the same write
void begin_drain(Env& env, SoakWatch& watch, int s, bool abort) {
  steady_checks(env, false);
  watch.off_pending[s] = true;
  watch.copies_before_stop[s] = true;
  watch.stop_unretired[s] = false;
  watch.begin_exempt(s);
  tb_trace("test: %s clears CTRL.MIRROR_ON%s", slice_name(s).c_str(), abort ? " and aborts" : "");
  if (abort) {
    env.ref.expect_error(s, ERR_MIRROR_ABORT, 1, 1);
    watch.answers_late[s] = true;
    watch.abort_written[s] = 0;
  }
  env.write_reg(s, REG_CTRL, abort ? 1u << CTRL_MIRROR_ABORT_BIT : 0);
  if (abort) watch.abort_written[s] = tb_cycle;
}

void abort_drain(Env& env, SoakWatch& watch, int s) {
  tb_trace("test: %s writes CTRL.MIRROR_ABORT", slice_name(s).c_str());
  env.ref.expect_error(s, ERR_MIRROR_ABORT, 1, 1);
  watch.answers_late[s] = true;
  watch.abort_written[s] = 0;
  env.write_reg(s, REG_CTRL, 1u << CTRL_MIRROR_ABORT_BIT);
  watch.abort_written[s] = tb_cycle;
}

bool wait_off_done(Env& env, SoakWatch& watch, int s, int done_before, u64 limit) {
  if (!env.wait_until([&] { return watch.irq_count[s][IRQ_MIRROR_OFF_DONE] > done_before; }, limit,
                      "IRQ.MIRROR_OFF_DONE of " + slice_name(s)))
    return false;
  u32 status = env.read_reg(s, REG_STATUS);
  expect(!bit_of(status, STATUS_MIRROR_ACTIVE_BIT), slice_name(s) + " STATUS.MIRROR_ACTIVE set after IRQ.MIRROR_OFF_DONE");
  expect(!bit_of(status, STATUS_MIRROR_DRAINING_BIT), slice_name(s) + " STATUS.MIRROR_DRAINING set after IRQ.MIRROR_OFF_DONE");
  expect((env.read_reg(s, REG_CTRL) & (1u << CTRL_MIRROR_ON_BIT)) == 0, slice_name(s) + " CTRL.MIRROR_ON set after the drain");
  watch.off_pending[s] = false;
  env.mirror_active[s] = false;
  if (!watch.off_pending[partner_of(s)]) steady_checks(env, true);
  return true;
}

// Mirror copies of a home's lines that the interface still promises equal to the model
int check_mirror_copies(Env& env, const SoakWatch& watch, int home, const std::string& when,
                        const std::vector<u64>& settled = {}) {
  return check_mirror_region(env, home, watch.exempt, when, settled);
}

// Software's part after the drain: copy each home image into its partner's mirror
// region, then turn mirroring on again wherever it is off
void resync_and_turn_on(Env& env, SoakWatch& watch) {
  for (int s = 0; s < SLICES_IN_TB; ++s) {
    watch.exempting[s] = watch.copies_late[s] = watch.copies_before_stop[s] = false;
    watch.answers_late[s] = watch.copies_may_log[s] = false;
    watch.abort_written[s] = 0;
    watch.stop_at_mirror[s] = false;
  }
  watch.exempt.clear();
  for (int s = 0; s < SLICES_IN_TB; ++s) {
    if (env.mirror_active[s]) continue;
    env.copy_to_mirror(s);
    env.mirror_on(s);
    watch.stops[s] = 0;
  }
  steady_checks(env, true);
  env.cov.hit("soak.turned_on_again");
}

void require_mixed_cover(Env& env) {
  for (const char* point : {"agent.fill_data", "agent.issue.amo", "agent.issue.wrio_partial", "agent.issue.rdio",
                            "mirror.rec.home_write", "mirror.rec.fill", "mirror.rec.owner_snoop", "agent.fwd_data.S",
                            "agent.fwd_data.E", "agent.victim_dirty"})
    env.cov.require(point);
}

// ------------------------------------------------------------------ tests

// Mixed traffic on both ranges. One home turns mirroring off and aborts the drain
// once its Stop has left, while the partner still answers. After a resync the other
// home turns mirroring off with a normal drain, and mirroring comes on once more.
void test_random_mirror_mixed_abort(Env& env) {
  require_mirror_build(env);
  SoakWatch watch(env);
  if (tb_failed()) return;
  Rng pick(env.cfg.seed * 13 + 5);
  int home = pick.range(0, 1);
  set_mirror_timeout(env, env.cfg.get_int("mirror_timeout", 4000));
  lag_streams(env);
  start_traffic(env);
  env.run((u64)pick.range(1500, 4000));

  // Turn-off with an abort while the Stop is on its way to the partner
  int done_before = watch.irq_count[home][IRQ_MIRROR_OFF_DONE];
  std::vector<u64> settled = settled_lines(env, home, 8);
  env.run(400);
  rotate_pool(env, home);
  begin_drain(env, watch, home, false);
  if (!env.wait_until([&] { return watch.stops[home] > 0; }, 20000, "Stop from " + slice_name(home))) return;
  expect(!watch.stop_at_mirror[home], "Stop reached the mirror before the abort could be written");
  env.run((u64)pick.range(0, 40));
  u64 abort_cycle = tb_cycle;
  abort_drain(env, watch, home);
  if (!wait_off_done(env, watch, home, done_before, 1000)) return;
  printf("cycle %llu: %s aborted its drain, IRQ.MIRROR_OFF_DONE %llu cycles after the abort\n",
         (unsigned long long)tb_cycle, slice_name(home).c_str(), (unsigned long long)(tb_cycle - abort_cycle));
  expect(!watch.stop_at_mirror[home], "drain ended only after Stop reached the mirror, so the abort did nothing");
  env.run((u64)env.cfg.get_int("run_mid", 3000));

  // Every record left before the abort, so the copies of lines settled before the drain still match
  if (!env.drain()) return;
  expect(watch.late_answers[home] > 0, "no MirrorAck reached " + slice_name(home) + " after its abort");
  check_mirror_copies(env, watch, home, "after the abort", settled);
  check_mirror_copies(env, watch, partner_of(home), "still mirrored");
  resync_and_turn_on(env, watch);

  // Normal turn-off of the other home in mid-traffic
  int other = partner_of(home);
  resume_traffic(env);
  env.run((u64)pick.range(1500, 3000));
  done_before = watch.irq_count[other][IRQ_MIRROR_OFF_DONE];
  settled = settled_lines(env, other, 8);
  env.run(400);
  rotate_pool(env, other);
  begin_drain(env, watch, other, false);
  if (!wait_off_done(env, watch, other, done_before, 30000)) return;
  expect(watch.stops[other] == 1, slice_name(other) + " sent " + std::to_string(watch.stops[other]) + " Stop records");
  env.run((u64)env.cfg.get_int("run_mid", 3000));
  if (!env.drain()) return;
  check_mirror_copies(env, watch, other, "after the drain", settled);
  resync_and_turn_on(env, watch);
  resume_traffic(env);
  env.run((u64)env.cfg.get_int("run_after", 3000));
  for (auto& agent : env.agents) agent->ops_left = 0;
  env.cov.require("soak.late_mirror_ack");
  env.cov.require("soak.turned_on_again");
  env.cov.require("errlog.code" + std::to_string(ERR_MIRROR_ABORT));
  require_mixed_cover(env);
}

// Mixed traffic on both ranges, then a reset of one slice in mid-traffic. Before it,
// the slice to be reset turns its own mirroring off with a normal drain, and the
// other home turns mirroring off with an abort in the same write.
void test_random_mirror_mixed_partner_reset(Env& env) {
  require_mirror_build(env);
  SoakWatch watch(env);
  if (tb_failed()) return;
  Rng pick(env.cfg.seed * 17 + 1);
  int reset = pick.range(0, 1);
  int home = partner_of(reset);
  int timeout = env.cfg.get_int("mirror_timeout", 4000);
  set_mirror_timeout(env, timeout);
  lag_streams(env);
  start_traffic(env);
  env.run((u64)pick.range(1500, 4000));

  // The slice to be reset turns its own mirroring off first
  std::vector<u64> settled = settled_lines(env, reset, 8);
  env.run(400);
  int done_before = watch.irq_count[reset][IRQ_MIRROR_OFF_DONE];
  rotate_pool(env, reset);
  begin_drain(env, watch, reset, false);
  if (!wait_off_done(env, watch, reset, done_before, 30000)) return;
  expect(watch.stops[reset] == 1, slice_name(reset) + " sent " + std::to_string(watch.stops[reset]) + " Stop records");

  // The abort drops the records not yet sent, so no copy of this home is promised
  done_before = watch.irq_count[home][IRQ_MIRROR_OFF_DONE];
  watch.exempt_all(home);
  watch.copies_may_log[reset] = true;
  begin_drain(env, watch, home, true);
  u64 abort_cycle = tb_cycle;
  if (!wait_off_done(env, watch, home, done_before, 2000)) return;
  printf("cycle %llu: %s aborted, IRQ.MIRROR_OFF_DONE %llu cycles later\n", (unsigned long long)tb_cycle,
         slice_name(home).c_str(), (unsigned long long)(tb_cycle - abort_cycle));
  // FillData that the partner sent for the last Fills reaches its agents first
  env.run(300);
  // A partner that is aborted must send no FillData later than MIRROR_TIMEOUT after the abort
  expect(tb_cycle - abort_cycle < (u64)timeout, "partner reset later than MIRROR_TIMEOUT after the abort");
  int open = 0;
  for (auto& agent : env.agents) open += agent->open_at_slice(reset);
  expect(open > 0, "no request open at " + slice_name(reset) + " when it was reset");
  printf("cycle %llu: reset of %s with %d requests open at it\n", (unsigned long long)tb_cycle,
         slice_name(reset).c_str(), open);
  env.reset_slice(reset, 20, true);
  u32 status = env.read_reg(reset, REG_STATUS);
  expect(!bit_of(status, STATUS_MIRROR_ACTIVE_BIT) && !bit_of(status, STATUS_MIRROR_DRAINING_BIT),
         "mirroring state survived the reset");
  env.run((u64)env.cfg.get_int("run_mid", 3000));

  if (!env.drain()) return;
  check_mirror_copies(env, watch, reset, "after the drain before the reset", settled);
  printf("writeback copies allowed to log at the reset slice: %d\n", watch.copies_allowed[reset]);
  resync_and_turn_on(env, watch);
  resume_traffic(env);
  env.run((u64)env.cfg.get_int("run_after", 3000));
  for (auto& agent : env.agents) agent->ops_left = 0;
  env.cov.require("reset.mid_traffic");
  env.cov.require("reset.apb_first_cycle");
  env.cov.require("soak.turned_on_again");
  env.cov.require("errlog.code" + std::to_string(ERR_MIRROR_ABORT));
  require_mixed_cover(env);
}

// Mixed traffic and a failover at a random cycle, then traffic on both ranges at the
// promoted slice. The failover checks are those of failover_random. On top of them,
// the old home's mirror copies of the promoted slice's own range must match the model
// for every line that the promoted slice's drain left untouched.
void test_random_failover_mixed(Env& env) {
  require_mirror_build(env);
  if (tb_failed()) return;
  std::set<u64> exempt;
  bool exempting[SLICES_IN_TB] = {};
  bool copies_late[SLICES_IN_TB] = {};
  int promoted = -1;
  env.ref.on_change = [&](u64 line) {
    if (exempting[home_slice_of(line)]) exempt.insert(line);
  };
  auto before = env.fabric.on_deliver_slice;
  env.fabric.on_deliver_slice = [&, before](int src, int dst, int channel, const Flit& flit) {
    before(src, dst, channel, flit);
    int s = dst - SLICE_NODE_BASE;
    if (channel == CH_SNP && src == node_of(partner_of(s))) {
      int opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
      // The promoted slice's own drain starts once it takes the Handover
      if (opcode == REC_HANDOVER && promoted < 0) {
        promoted = s;
        exempting[s] = true;
        for (u64 line : env.ref.touched)
          if (home_slice_of(line) == s && env.ref.home_view(line) == 'E') exempt.insert(line);
        for (u64& line : env.pool)
          if (home_slice_of(line) == s) line = fresh_line(env, s);
      }
      if (opcode == REC_STOP && partner_of(s) == promoted) copies_late[promoted] = true;
      return;
    }
    if (channel != CH_DAT || !is_agent(src)) return;
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    u64 line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    bool writeback = opcode == DAT_VICTIM_WB || opcode == DAT_INV_WB || opcode == DAT_DGD_WB;
    if (writeback && home_slice_of(line) != s && copies_late[home_slice_of(line)]) exempt.insert(line);
  };
  set_mirror_timeout(env, env.cfg.get_int("mirror_timeout", 4000));
  lag_streams(env);
  int failing = env.cfg.get_int("failover_slice", -1);
  if (failing < 0) {
    tb_fail("test needs +failover_slice");
    return;
  }
  std::vector<u64> settled = settled_lines(env, partner_of(failing), 8);
  failover_tests().at("failover_random")(env);
  env.fabric.on_deliver_slice = before;
  env.ref.on_change = nullptr;
  if (tb_failed()) return;
  expect(promoted >= 0, "no Handover reached the partner");
  if (!env.drain()) return;

  int old_home = partner_of(promoted);
  for (u64 line : settled)
    if (exempt.count(line)) tb_fail("a line settled before the failover was left out of the mirror check");
  int checked = 0;
  for (u64 line : env.ref.touched) {
    if (home_slice_of(line) != promoted || exempt.count(line)) continue;
    LineData copy;
    bool poison[2];
    env.mem[old_home]->read_line(mirror_line(line), copy, poison);
    const LineData& expected = env.ref.golden(line);
    checked++;
    for (int i = 0; i < LINE_BYTES; ++i) {
      if (poison[i / BEAT_BYTES_TB] || copy.b[i] == expected.b[i]) continue;
      char text[400];
      snprintf(text, sizeof text, "old home's mirror copy of line 0x%llx of the promoted range expected %s, seen %s",
               (unsigned long long)line, hex_line(expected).c_str(), hex_line(copy).c_str());
      tb_fail(text);
      return;
    }
  }
  printf("%d mirror copies of the promoted %s's range checked at the old home, %zu lines left out\n", checked,
         slice_name(promoted).c_str(), exempt.size());
  expect(checked > 0, "no mirror copy of the promoted range left to check");
  env.cov.require("failover.done");
  env.cov.require("agent.redirect_after_retry");
  require_mixed_cover(env);
}

// Design review row 2: a Retry for a full eviction buffer must be granted later.
// Sixteen agents hold every way of nine SF sets and their InvAcks to the home are
// held, so the first eight misses fill the eviction buffer and the ninth is refused.
// No tracker frees while the answers are held, so only a free unreserved tracker
// can lead to its RetryGrant.
void test_retry_evict_full(Env& env) {
  const int sets = EVICT_ENTRIES + 1;
  const int first_requester = SF_WAYS;
  int home = slice_node(0);
  std::vector<std::vector<u64>> lines((size_t)sets);
  for (int k = 0; k < sets; ++k)
    for (int i = 0; i <= SF_WAYS; ++i) lines[(size_t)k].push_back(env.line_in_set(0, 1 + k, i));
  for (int k = 0; k < sets; ++k)
    for (int i = 0; i < SF_WAYS; ++i) issue(env, i, OP_LOAD, lines[(size_t)k][(size_t)i]);
  env.wait_until([&] { return env.all_idle(); }, 40000, "the sets to fill");

  std::map<int, int> retries;
  std::map<int, u64> grants;
  u64 first_retry = 0;
  bool holding = true;
  env.on_slice_out = [&](int, int channel, const Flit& flit) {
    if (channel != CH_RSP) return;
    int opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
    int agent = (int)flit.get(RSP_TGT_LSB, NODE_W);
    if (opcode == RSP_RETRY) {
      if (++retries[agent] > 1) tb_fail("agent " + std::to_string(agent) + " answered Retry twice for one miss");
      if (!first_retry) first_retry = tb_cycle;
    }
    if (opcode == RSP_RETRY_GRANT && holding) grants[agent] = tb_cycle;
  };
  for (int i = 0; i < SF_WAYS; ++i) env.fabric.hold(i, home, CH_RSP, true);
  for (int k = 0; k < sets; ++k) issue(env, first_requester + k, OP_LOAD, lines[(size_t)k][SF_WAYS]);
  u64 hold = (u64)env.cfg.get_int("hold", 3000);
  env.wait_until([&] { return first_retry != 0; }, hold, "a Retry for the full eviction buffer");
  env.run(hold);
  holding = false;
  for (int i = 0; i < SF_WAYS; ++i) env.fabric.hold(i, home, CH_RSP, false);
  env.wait_until([&] { return env.all_idle(); }, 40000, "the misses to complete");
  env.on_slice_out = nullptr;

  printf("%zu misses refused, %zu granted while the eviction buffer was full\n", retries.size(), grants.size());
  for (auto& grant : grants)
    printf("agent %d: RetryGrant %llu cycles after the first Retry\n", grant.first,
           (unsigned long long)(grant.second - first_retry));
  expect(!retries.empty(), "no miss was refused for the full eviction buffer");
  expect(!grants.empty(), "no RetryGrant while the eviction buffer stayed full and trackers were free");
  for (int k = 0; k < sets; ++k)
    expect(env.agents[(size_t)(first_requester + k)]->state(lines[(size_t)k][SF_WAYS]) == ST_S,
           "agent " + std::to_string(first_requester + k) + " does not hold its line Shared");
  env.cov.require("snoop.back_invalidate");
  env.cov.require("port.retry");
  env.cov.require("port.retry_grant");
}

}  // namespace

const std::map<std::string, std::function<void(Env&)>>& soak_tests() {
  static const std::map<std::string, std::function<void(Env&)>> table = {
      {"random_mirror_mixed_abort", test_random_mirror_mixed_abort},
      {"random_mirror_mixed_partner_reset", test_random_mirror_mixed_partner_reset},
      {"random_failover_mixed", test_random_failover_mixed},
      {"retry_evict_full", test_retry_evict_full},
  };
  return table;
}
