// Fills open at a mirroring abort: served late, ended by the wait, unsent, failed, and in a failover drain
#include <algorithm>

#include "tests.h"

namespace {

const int HOME = 0;
const int PARTNER = 1;
const int READER = 30;  // nearby, the requester R of the directed tests
const int WRITER = 9;
const u32 NEARBY = 0x40ff0000u;  // agents 16 to 23 and 30

// A DataAck that the end of the fill wait causes may leave this many cycles after
// the wait. It covers the home read of the line (40 cycles in these tests), the
// data path and the APB access that the abort cycle is taken from.
const u64 WAIT_MARGIN = 200;
// An unsent Fill turned into a home read is answered within this many cycles of the abort
const u64 UNSENT_BOUND = 500;

// Every RdShared of the home's range as the ports see it: its Fill record, the
// answers that leave for it, FillFails, and the MirrorAcks that come after an abort
struct FillWatch {
  struct Read {
    int agent = 0;
    int txn = 0;
    u64 line = 0;
    u64 arrived = 0;
    bool fill_sent = false;
    u64 fill_cycle = 0;
    int xid = -1;
    bool fill_failed = false;
    u64 fill_fail_cycle = 0;
    // Open when an abort took effect, with or without its Fill record sent
    bool sent_at_abort = false;
    bool open_at_abort = false;
    u64 abort_cycle = 0;
    int data_acks = 0;
    int fill_datas = 0;
    // A forward leaves the grant to the owner, or to the home when the owner's victim crossed it
    bool forwarded = false;
    u64 answer_cycle = 0;
    int answers() const { return data_acks + fill_datas; }
  };

  Env& env;
  u64 timeout = 0;
  std::vector<Read> reads;
  std::map<std::pair<int, int>, size_t> last_read;  // by agent and txn, until the txn is used again
  bool off = false;  // from an abort until mirroring is turned on again
  u64 abort_cycle = 0;
  int aborts = 0;
  int late_acks = 0;
  std::vector<u64> ack_cycles;
  int fill_fails = 0;
  int irq_count[SLICES_IN_TB][IRQ_W] = {};
  // A FillData whose first beat has left the partner and whose last has not
  int fill_data_half = 0;
  static const u64 ACK_SLACK = 8;
  static const u64 ABORT_SLACK = 4;

  explicit FillWatch(Env& environment) : env(environment) {
    env.on_slice_out = [this](int s, int channel, const Flit& flit) { out(s, channel, flit); };
    env.on_slice_in = [this](int s, int channel, const Flit& flit) { in(s, channel, flit); };
    env.on_irq_status = [this](int s, u32 status) {
      for (int bit = 0; bit < IRQ_W; ++bit)
        if (bit_of(status, bit)) irq_count[s][bit]++;
    };
  }
  ~FillWatch() {
    env.on_slice_out = nullptr;
    env.on_slice_in = nullptr;
    env.on_irq_status = nullptr;
  }

  Read* find(int agent_id, int txn) {
    auto found = last_read.find({agent_id, txn});
    return found == last_read.end() ? nullptr : &reads[found->second];
  }

  Read* find_xid(int xid) {
    for (auto it = reads.rbegin(); it != reads.rend(); ++it)
      if (it->fill_sent && it->xid == xid && it->answers() == 0) return &*it;
    return nullptr;
  }

  std::string name(const Read& read) const {
    return "agent " + std::to_string(read.agent) + " txn " + std::to_string(read.txn) + " line " + hex(read.line);
  }

  void in(int s, int channel, const Flit& flit) {
    if (s != HOME) return;
    if (channel == CH_REQ) {
      int opcode = (int)flit.get(REQ_OPC_LSB, REQ_OPC_W);
      int src = (int)flit.get(REQ_SRC_LSB, NODE_W);
      if (opcode != REQ_RD_SHARED || !is_agent(src) || flit.bit(REQ_RESEND_LSB)) return;
      Read read;
      read.agent = src;
      read.txn = (int)flit.get(REQ_TXN_LSB, TXN_W);
      read.line = flit.get(REQ_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
      read.arrived = tb_cycle;
      last_read[{read.agent, read.txn}] = reads.size();
      reads.push_back(read);
      return;
    }
    if (channel != CH_RSP || (int)flit.get(RSP_SRC_LSB, NODE_W) != node_of(PARTNER)) return;
    int opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
    if (opcode == RSP_MIRROR_ACK && off) {
      late_acks++;
      env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 1, 1);
      env.cov.hit("fill_abort.late_mirror_ack");
    } else if (opcode == RSP_MIRROR_ACK) {
      while (!ack_cycles.empty() && ack_cycles.front() + ACK_SLACK < tb_cycle) ack_cycles.erase(ack_cycles.begin());
      ack_cycles.push_back(tb_cycle);
    }
    if (opcode != RSP_FILL_FAIL) return;
    fill_fails++;
    // A FillFail for a Fill that still waits is taken without a log entry, before the abort or after it
    Read* read = find_xid((int)flit.get(RSP_XID_LSB, XID_W));
    if (!read) {
      env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 1, 1);
      return;
    }
    read->fill_failed = true;
    read->fill_fail_cycle = tb_cycle;
    if (read->sent_at_abort) env.cov.hit("fill_abort.fill_fail_after_abort");
  }

  void out(int s, int channel, const Flit& flit) {
    if (channel == CH_SNP && s == HOME && (int)flit.get(SNP_OPC_LSB, SNP_OPC_W) == REC_FILL) {
      Read* read = find((int)flit.get(SNP_REC_NODE_LSB, NODE_W), (int)flit.get(SNP_REC_TXN_LSB, TXN_W));
      if (!read || read->fill_sent || read->answers() > 0) {
        tb_fail("Fill record for no open RdShared");
        return;
      }
      if (off && tb_cycle > abort_cycle + ABORT_SLACK) tb_fail("Fill record sent after the abort (" + name(*read) + ")");
      // A record that leaves while the CTRL write still reaches the record queue had left before the abort
      if (off && read->open_at_abort) read->sent_at_abort = true;
      read->fill_sent = true;
      read->fill_cycle = tb_cycle;
      read->xid = (int)flit.get(SNP_XID_LSB, XID_W);
      return;
    }
    if (channel == CH_SNP && s == HOME) {
      int opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
      if (opcode != SNP_DGD_FWD && opcode != SNP_INV_FWD) return;
      Read* read = find((int)flit.get(SNP_FWD_NODE_LSB, NODE_W), (int)flit.get(SNP_FWD_TXN_LSB, TXN_W));
      if (read && read->answers() == 0) read->forwarded = true;
      return;
    }
    if (channel != CH_DAT) return;
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    bool fill_data = opcode == DAT_FILL_DATA && s == PARTNER;
    bool data_ack = opcode == DAT_DATA_ACK && s == HOME;
    if (!fill_data && !data_ack) return;
    int target = (int)flit.get(DAT_TGT_LSB, NODE_W);
    Read* read = find(target, (int)flit.get(DAT_TXN_LSB, TXN_W));
    if (fill_data) fill_data_half += flit.bit(DAT_BEAT_LSB) ? -1 : 1;
    if (!read || flit.bit(DAT_BEAT_LSB)) return;
    if (read->answers() > 0) {
      tb_fail(std::string("second answer (") + (fill_data ? "FillData" : "DataAck") + " after " +
              (read->fill_datas ? "FillData" : "DataAck") + ") to " + name(*read));
      return;
    }
    read->answer_cycle = tb_cycle;
    if (fill_data) {
      read->fill_datas++;
      if (read->sent_at_abort) {
        env.cov.hit("fill_abort.sent_served");
        // Software keeps the partner from serving later than the wait, so this is a test fault
        if (tb_cycle > read->abort_cycle + timeout)
          tb_fail("test fault: FillData for " + name(*read) + " left after the fill wait ended");
      }
      return;
    }
    read->data_acks++;
    if (!read->fill_sent || !read->sent_at_abort) {
      if (read->open_at_abort) env.cov.hit("fill_abort.unsent_home_read");
      return;
    }
    u64 since = tb_cycle - read->abort_cycle;
    if (read->fill_failed) {
      env.cov.hit("fill_abort.fill_fail_home_read");
      if (since > timeout + WAIT_MARGIN)
        late_failure("DataAck after FillFail for " + name(*read) + " " + std::to_string(since) + " cycles after the abort");
      return;
    }
    env.cov.hit("fill_abort.wait_home_read");
    // Failed at the end, so that a second answer from the partner still shows
    if (since < timeout || since > timeout + WAIT_MARGIN)
      late_failure("DataAck for the sent Fill of " + name(*read) + " left " + std::to_string(since) +
              " cycles after the abort, without FillFail; the fill wait is " + std::to_string(timeout) + " cycles");
  }

  void late_failure(const std::string& what) {
    printf("cycle %llu: %s\n", (unsigned long long)tb_cycle, what.c_str());
    tb_fail_later(what);
  }

  // Taken in the cycle in which the APB write completes
  void aborted() {
    off = true;
    aborts++;
    abort_cycle = tb_cycle;
    // A MirrorAck that entered in the last few cycles may still be in ingress when the abort takes effect
    for (u64 cycle : ack_cycles)
      if (cycle + ACK_SLACK >= tb_cycle) env.ref.expect_error(HOME, ERR_RSP_UNEXPECTED, 0, 1);
    ack_cycles.clear();
    for (Read& read : reads) {
      if (read.answers() > 0 || read.forwarded || read.open_at_abort) continue;
      read.open_at_abort = true;
      read.sent_at_abort = read.fill_sent;
      read.abort_cycle = tb_cycle;
    }
  }
};

void require_fill_build(Env& env) {
  if (!env.cfg.mirror_en || !env.cfg.mirror_on || env.cfg.mirror_slices != 1 || !env.cfg.fill_en ||
      env.cfg.nearby_mask != NEARBY)
    tb_fail("test needs the default build with mirroring on at slice 0 only, +fill_en=1 and +nearby_mask=" + hex(NEARBY));
}

void set_timeout(Env& env, FillWatch& watch) {
  watch.timeout = (u64)env.cfg.get_int("mirror_timeout", 4096);
  env.write_reg(HOME, REG_MIRROR_TIMEOUT, (u32)watch.timeout);
}

void hold_records(Env& env, bool on) {
  tb_trace("test: records from slice %d %s", HOME, on ? "held" : "released");
  env.fabric.hold(node_of(HOME), node_of(PARTNER), CH_SNP, on);
}

// Agent `sharer`, outside NEARBY_MASK, reads the line from memory, so it is Shared
void make_shared(Env& env, int sharer, u64 line) {
  issue(env, sharer, OP_LOAD, line, 0);
  wait_agent(env, sharer);
  expect(env.ref.home_view(line) == 'S', "line " + hex(line) + " is not Shared after a read");
}

// The nearby reader's RdShared leaves a Fill record, which the fabric holds
FillWatch::Read* held_fill(Env& env, FillWatch& watch, int reader, u64 line) {
  size_t before = watch.reads.size();
  issue(env, reader, OP_LOAD, line, 8);
  env.wait_until(
      [&] {
        for (size_t i = before; i < watch.reads.size(); ++i)
          if (watch.reads[i].agent == reader && watch.reads[i].line == line && watch.reads[i].fill_sent) return true;
        return false;
      },
      2000, "the Fill record of agent " + std::to_string(reader));
  for (size_t i = before; i < watch.reads.size(); ++i)
    if (watch.reads[i].agent == reader && watch.reads[i].line == line) return &watch.reads[i];
  return nullptr;
}

// CTRL.MIRROR_ABORT in the write that clears MIRROR_ON, or with the failover's CTRL kept
void abort_mirroring(Env& env, FillWatch& watch, bool keep_ctrl) {
  u32 ctrl = keep_ctrl ? env.read_reg(HOME, REG_CTRL) : 0;
  steady_checks(env, false);
  env.ref.expect_error(HOME, ERR_MIRROR_ABORT, 1, 1);
  tb_trace("test: slice %d writes CTRL.MIRROR_ABORT", HOME);
  bool done = false;
  env.apb_write(HOME, REG_CTRL, ctrl | (1u << CTRL_MIRROR_ABORT_BIT), [&](u32, bool) {
    watch.aborted();
    done = true;
  });
  env.wait_until([&] { return done; }, 2000, "the CTRL write");
}

// The drain ends at the abort, whatever Fills still wait
void expect_off_at_once(Env& env, FillWatch& watch, int off_before) {
  if (!env.wait_until([&] { return watch.irq_count[HOME][IRQ_MIRROR_OFF_DONE] > off_before; }, 1000,
                      "IRQ.MIRROR_OFF_DONE after the abort"))
    return;
  u32 status = env.read_reg(HOME, REG_STATUS);
  expect(!bit_of(status, STATUS_MIRROR_ACTIVE_BIT), "STATUS.MIRROR_ACTIVE set after the abort");
  expect(!bit_of(status, STATUS_MIRROR_DRAINING_BIT), "STATUS.MIRROR_DRAINING set after the abort");
  expect((env.read_reg(HOME, REG_CTRL) & (1u << CTRL_MIRROR_ON_BIT)) == 0, "CTRL.MIRROR_ON set after the abort");
  env.mirror_active[HOME] = false;
  printf("IRQ.MIRROR_OFF_DONE read %llu cycles after the abort\n", (unsigned long long)(tb_cycle - watch.abort_cycle));
}

// Runs past the end of the fill wait, so that a late second answer would show
void past_wait(Env& env, FillWatch& watch) {
  u64 end = watch.abort_cycle + watch.timeout + WAIT_MARGIN + 200;
  if (tb_cycle < end) env.run(end - tb_cycle);
}

void expect_answer(const FillWatch::Read* read, bool fill_data, const std::string& what) {
  if (!read) return;
  expect(read->answers() == 1, what + ": " + std::to_string(read->answers()) + " answers");
  expect(fill_data ? read->fill_datas == 1 : read->data_acks == 1,
         what + ": answered by " + (read->fill_datas ? "FillData" : read->data_acks ? "DataAck" : "nothing"));
}

// After the abort the line is used by others: a store that invalidates R, then
// loads, each checked by the reference model
void use_line(Env& env, u64 line, int round) {
  issue(env, WRITER, OP_STORE, line, 16, 0x3131313131313131ULL + (u64)round);
  wait_agent(env, WRITER);
  expect(agent(env, READER).state(line) == ST_I, "R kept its copy after another agent's store");
  for (int id : {3, READER, 4}) issue(env, id, OP_LOAD, line, 16);
  for (int id : {3, READER, 4}) wait_agent(env, id);
  issue(env, 4, OP_STORE, line, 0, 0x4242424242424242ULL + (u64)round);
  wait_agent(env, 4);
  issue(env, WRITER, OP_LOAD, line, 0);
  wait_agent(env, WRITER);
}

// The partner serves the held Fill 300 cycles after the abort: R gets FillData and no DataAck
void fill_served(Env& env, bool failover) {
  require_fill_build(env);
  FillWatch watch(env);
  if (tb_failed()) return;
  set_timeout(env, watch);
  u64 line = fresh_line(env, HOME);
  make_shared(env, 2, line);

  hold_records(env, true);
  FillWatch::Read* read = held_fill(env, watch, READER, line);
  if (!read) return;
  int off_before = watch.irq_count[HOME][IRQ_MIRROR_OFF_DONE];
  if (failover) {
    u32 ctrl = env.read_reg(HOME, REG_CTRL);
    tb_trace("test: slice %d writes CTRL.FAILOVER_START", HOME);
    env.write_reg(HOME, REG_CTRL, ctrl | (1u << CTRL_FAILOVER_START_BIT));
    env.run(20);
    u32 status = env.read_reg(HOME, REG_STATUS);
    expect(bit_of(status, STATUS_FAILOVER_DRAINING_BIT), "STATUS.FAILOVER_DRAINING clear after CTRL.FAILOVER_START");
    // The Fill's tracker keeps the drain from its SF walk, so no back-invalidation may come
    env.run(200);
    expect(agent(env, 2).state(line) == ST_S, "the sharer lost the line while a Fill of it was open");
  } else {
    env.run(100);
  }
  expect(read->answers() == 0, "R was answered while its Fill record was held");

  abort_mirroring(env, watch, failover);
  expect_off_at_once(env, watch, off_before);
  if (failover) {
    u32 status = env.read_reg(HOME, REG_STATUS);
    expect(!bit_of(status, STATUS_FAILOVER_DRAINING_BIT), "STATUS.FAILOVER_DRAINING set after the abort");
    expect(!bit_of(status, STATUS_HANDED_OVER_BIT), "STATUS.HANDED_OVER set after the abort");
  }
  env.run(300 - std::min<u64>(300, tb_cycle - watch.abort_cycle));
  if (read->answers() != 0)
    watch.late_failure("R was answered before the partner took its Fill record (" +
                       std::to_string(read->answer_cycle - watch.abort_cycle) + " cycles after the abort)");
  hold_records(env, false);
  // Time for the partner to read its copy and serve, so a second answer shows here
  env.run(300);
  wait_agent(env, READER);
  expect_answer(read, true, "R's RdShared served by the partner after the abort");
  expect(agent(env, READER).state(line) == ST_S, "R does not hold the line Shared after FillData");
  printf("R's first answer (%s) left %llu cycles after the abort\n", read->fill_datas ? "FillData" : "DataAck",
         (unsigned long long)(read->answer_cycle - watch.abort_cycle));

  // The CompAck ends the transaction, so the line is free long before the wait would end
  use_line(env, line, 0);
  expect(tb_cycle < watch.abort_cycle + watch.timeout,
         "the line was Busy after R's CompAck, until " + std::to_string(tb_cycle - watch.abort_cycle) +
             " cycles after the abort");
  past_wait(env, watch);
  expect_answer(read, true, "R's RdShared after the end of the wait");
  if (failover) expect(watch.irq_count[HOME][IRQ_FAILOVER_DONE] == 0, "IRQ.FAILOVER_DONE raised after the abort");
  steady_checks(env, true);
  use_line(env, line, 1);
  printf("late MirrorAcks logged: %d\n", watch.late_acks);
  expect(watch.late_acks >= 1, "no MirrorAck reached the home after the abort");
  env.cov.require("fill_abort.sent_served");
  env.cov.require("fill_abort.late_mirror_ack");
  env.cov.require("errlog.code" + std::to_string(ERR_MIRROR_ABORT));
}

// The partner is reset 200 cycles after the abort, with the Fill record still held,
// so R gets the home's DataAck at the end of the wait
void test_fill_reset(Env& env) {
  require_fill_build(env);
  FillWatch watch(env);
  if (tb_failed()) return;
  set_timeout(env, watch);
  u64 line = fresh_line(env, HOME);
  make_shared(env, 2, line);

  hold_records(env, true);
  FillWatch::Read* read = held_fill(env, watch, READER, line);
  if (!read) return;
  int off_before = watch.irq_count[HOME][IRQ_MIRROR_OFF_DONE];
  env.run(100);
  abort_mirroring(env, watch, false);
  expect_off_at_once(env, watch, off_before);

  env.run(200 - std::min<u64>(200, tb_cycle - watch.abort_cycle));
  tb_trace("test: slice %d reset", PARTNER);
  env.reset_slice(PARTNER, 200, false);
  hold_records(env, false);

  // A store during the wait is held until R's transaction ends
  env.run(500);
  u64 store_issued = tb_cycle;
  issue(env, WRITER, OP_STORE, line, 24, 0x1717171717171717ULL);
  env.wait_until([&] { return read->answers() > 0; }, watch.timeout + WAIT_MARGIN + 1000, "R's answer");
  if (tb_failed()) return;
  u64 since = read->answer_cycle - watch.abort_cycle;
  printf("DataAck left the home %llu cycles after the abort (wait %llu, margin %llu)\n", (unsigned long long)since,
         (unsigned long long)watch.timeout, (unsigned long long)WAIT_MARGIN);
  expect(!agent(env, WRITER).idle(), "a store issued during the wait completed before R was answered");
  wait_agent(env, READER);
  wait_agent(env, WRITER);
  printf("the store issued during the wait completed %llu cycles after it was issued\n",
         (unsigned long long)(tb_cycle - store_issued));
  expect_answer(read, false, "R's RdShared after the partner reset");
  past_wait(env, watch);
  expect_answer(read, false, "R's RdShared after the end of the wait");
  steady_checks(env, true);
  use_line(env, line, 0);
  env.cov.require("fill_abort.wait_home_read");
  env.cov.require("errlog.code" + std::to_string(ERR_MIRROR_ABORT));
}

// MirrorAcks are held, so 32 Fills fill the window, eight more queue at the home,
// and R's Fill queues behind them. The abort drops the queued records and each
// of those reads is answered by the home at once.
void test_fill_unsent(Env& env) {
  require_fill_build(env);
  FillWatch watch(env);
  if (tb_failed()) return;
  set_timeout(env, watch);
  const int sent_fills = MIRROR_WINDOW + 8;
  std::vector<u64> lines;
  for (int i = 0; i < sent_fills; ++i) lines.push_back(fresh_line(env, HOME));
  u64 target = fresh_line(env, HOME);
  for (int i = 0; i < sent_fills; ++i) issue(env, i % 8, OP_LOAD, lines[(size_t)i], 0);
  issue(env, 2, OP_LOAD, target, 0);
  for (int id = 0; id < 8; ++id) wait_agent(env, id);
  for (u64 line : lines) expect(env.ref.home_view(line) == 'S', "line " + hex(line) + " not Shared before the fills");
  expect(env.ref.home_view(target) == 'S', "R's line not Shared before the fills");
  env.wait_until([&] { return env.stream[HOME].unretired_at_home <= 0; }, 5000, "the records of slice 0 to retire");

  tb_trace("test: MirrorAcks to slice %d held", HOME);
  env.fabric.hold(node_of(PARTNER), node_of(HOME), CH_RSP, true);
  size_t first = watch.reads.size();
  for (int i = 0; i < sent_fills; ++i) issue(env, 16 + i % 8, OP_LOAD, lines[(size_t)i], 8);
  env.wait_until([&] { return watch.reads.size() >= first + (size_t)sent_fills; }, 5000, "the nearby reads to arrive");
  env.run(300);
  int sent = 0;
  for (size_t i = first; i < watch.reads.size(); ++i) sent += watch.reads[i].fill_sent ? 1 : 0;
  expect(sent == MIRROR_WINDOW, std::to_string(sent) + " Fill records left with the MirrorAcks held");

  issue(env, READER, OP_LOAD, target, 8);
  env.wait_until([&] { return watch.reads.size() > first + (size_t)sent_fills; }, 2000, "R's read to arrive");
  env.run(200);
  FillWatch::Read* read = &watch.reads.back();
  expect(read->agent == READER && read->line == target, "the last read at the home is not R's");
  expect(!read->fill_sent && read->answers() == 0, "R's read was not held behind the full window");
  if (tb_failed()) return;
  // The sent Fills were served by the partner, only their MirrorAcks are held
  for (size_t i = first; i < first + (size_t)sent_fills; ++i)
    if (watch.reads[i].fill_sent)
      env.wait_until([&] { return watch.reads[i].answers() > 0; }, 2000, "FillData of a sent Fill");

  int off_before = watch.irq_count[HOME][IRQ_MIRROR_OFF_DONE];
  abort_mirroring(env, watch, false);
  env.wait_until([&] { return read->answers() > 0; }, UNSENT_BOUND, "R's DataAck after the abort");
  if (tb_failed()) return;
  printf("DataAck for the unsent Fill left %llu cycles after the abort\n",
         (unsigned long long)(read->answer_cycle - watch.abort_cycle));
  expect_off_at_once(env, watch, off_before);
  for (int id = 16; id < 24; ++id) wait_agent(env, id, UNSENT_BOUND);
  wait_agent(env, READER);

  tb_trace("test: MirrorAcks to slice %d released", HOME);
  env.fabric.hold(node_of(PARTNER), node_of(HOME), CH_RSP, false);
  past_wait(env, watch);
  expect_answer(read, false, "R's unsent Fill");
  int unsent = 0;
  for (size_t i = first; i < first + (size_t)sent_fills; ++i) {
    const FillWatch::Read& other = watch.reads[i];
    expect_answer(&other, other.fill_sent, "the nearby read of " + hex(other.line));
    if (!other.fill_sent) {
      unsent++;
      expect(other.answer_cycle >= watch.abort_cycle && other.answer_cycle <= watch.abort_cycle + UNSENT_BOUND,
             "an unsent Fill answered " + std::to_string((long long)(other.answer_cycle - watch.abort_cycle)) +
                 " cycles from the abort");
    }
  }
  printf("%d Fills sent, %d unsent besides R's, %d late MirrorAcks\n", sent, unsent, watch.late_acks);
  expect(unsent == sent_fills - MIRROR_WINDOW, std::to_string(unsent) + " unsent Fills besides R's");
  expect(watch.late_acks >= 1, "no MirrorAck reached the home after the abort");
  steady_checks(env, true);
  use_line(env, target, 0);
  env.cov.require("fill_abort.unsent_home_read");
  env.cov.require("fill_abort.late_mirror_ack");
  env.cov.require("errlog.code" + std::to_string(ERR_MIRROR_ABORT));
}

// The mirror copy is poisoned, so the held Fill fails after the abort and the home
// answers with DataAck once the FillFail is in, before the wait ends
void test_fill_fail(Env& env) {
  require_fill_build(env);
  FillWatch watch(env);
  if (tb_failed()) return;
  set_timeout(env, watch);
  u64 line = fresh_line(env, HOME);
  make_shared(env, 2, line);
  env.mem[PARTNER]->poison_stored(mirror_line(line), 1);

  hold_records(env, true);
  FillWatch::Read* read = held_fill(env, watch, READER, line);
  if (!read) return;
  int off_before = watch.irq_count[HOME][IRQ_MIRROR_OFF_DONE];
  env.run(100);
  abort_mirroring(env, watch, false);
  expect_off_at_once(env, watch, off_before);
  env.run(300 - std::min<u64>(300, tb_cycle - watch.abort_cycle));
  if (read->answers() != 0)
    watch.late_failure("R was answered before the partner took its Fill record (" +
                       std::to_string(read->answer_cycle - watch.abort_cycle) + " cycles after the abort)");
  hold_records(env, false);
  env.wait_until([&] { return read->answers() > 0; }, watch.timeout + WAIT_MARGIN + 1000, "R's answer");
  env.run(300);
  wait_agent(env, READER);
  if (tb_failed()) return;
  expect(read->fill_failed, "no FillFail reached the home before R's answer");
  if (tb_failed()) return;
  expect(read->fill_fail_cycle < read->answer_cycle, "DataAck left ahead of the FillFail");
  expect(read->answer_cycle < watch.abort_cycle + watch.timeout, "DataAck after FillFail waited for the end of the wait");
  printf("FillFail in %llu cycles after the abort, DataAck out %llu cycles after the FillFail\n",
         (unsigned long long)(read->fill_fail_cycle - watch.abort_cycle),
         (unsigned long long)(read->answer_cycle - read->fill_fail_cycle));
  expect(!agent(env, READER).line_poison(line, 0) && !agent(env, READER).line_poison(line, 1),
         "DataAck after FillFail delivered with poison");
  past_wait(env, watch);
  expect_answer(read, false, "R's RdShared after FillFail");
  expect(watch.fill_fails == 1, std::to_string(watch.fill_fails) + " FillFails reached the home");
  steady_checks(env, true);
  use_line(env, line, 0);
  env.cov.require("fill_abort.fill_fail_after_abort");
  env.cov.require("fill_abort.fill_fail_home_read");
  env.cov.require("mirror.fill_fail");
  env.cov.require("errlog.code" + std::to_string(ERR_MIRROR_ABORT));
}

// Random reads and stores on slice 0 with the record stream lagging, aborted again
// and again. After each abort the partner either serves what it has or is reset
// within the wait, and mirroring is turned on again once the traffic has drained.
void test_random_fills(Env& env) {
  require_fill_build(env);
  FillWatch watch(env);
  if (tb_failed()) return;
  set_timeout(env, watch);
  int rounds = env.cfg.get_int("rounds", 4);
  int lag = env.cfg.get_int("record_lag", 300);
  int resets = 0;
  env.pool.clear();
  for (int i = 0; i < env.cfg.lines; ++i) env.pool.push_back(env.random_line(HOME));
  // Writeback copies and HomeData that reach the partner between an abort and its reset may find no record
  int copies_unmatched = 0;
  env.on_slice_in = [&](int s, int channel, const Flit& flit) {
    watch.in(s, channel, flit);
    if (s != PARTNER || channel != CH_DAT || !watch.off) return;
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    if (opcode == DAT_VICTIM_WB || opcode == DAT_INV_WB || opcode == DAT_DGD_WB || opcode == DAT_HOME_DATA) {
      copies_unmatched++;
      env.ref.expect_error(PARTNER, ERR_DAT_UNEXPECTED, 0, 1);
    }
  };

  for (int round = 0; round < rounds && !tb_failed(); ++round) {
    env.fabric.lag(node_of(HOME), node_of(PARTNER), CH_SNP, lag);
    for (int a = 0; a < env.cfg.active_agents; ++a) {
      Agent& each = agent(env, a);
      each.pool = &env.pool;
      each.ops_left = env.cfg.ops;
      each.generating = true;
    }
    env.run((u64)env.rng.range(1500, 4000));
    int off_before = watch.irq_count[HOME][IRQ_MIRROR_OFF_DONE];
    abort_mirroring(env, watch, false);
    expect_off_at_once(env, watch, off_before);
    int waiting = 0;
    for (auto& read : watch.reads) waiting += read.sent_at_abort && read.abort_cycle == watch.abort_cycle ? 1 : 0;
    printf("round %d: abort with %d sent Fills open\n", round, waiting);

    // Even rounds reset the partner early in the wait, never between FillData beats, odd ones let it serve
    bool reset_now = round % 2 == 0;
    if (reset_now) {
      // Soon enough that some lagging Fill records are lost with the partner's links
      env.run((u64)env.rng.range(20, 150));
      env.wait_until([&] { return watch.fill_data_half == 0; }, 1000, "a FillData to finish");
      env.reset_slice(PARTNER, 50, false);
      resets++;
    }
    env.fabric.lag(node_of(HOME), node_of(PARTNER), CH_SNP, 0);
    for (auto& each : env.agents) each->generating = false;
    past_wait(env, watch);
    env.wait_until(
        [&] {
          for (auto& each : env.agents)
            if (!each->idle()) return false;
          return true;
        },
        (u64)env.cfg.request_bound, "the requests of round " + std::to_string(round));
    for (auto& read : watch.reads)
      if (read.open_at_abort)
        expect(read.answers() == (read.forwarded ? read.answers() : 1) && read.answers() <= 1, "read open at the abort of round " + std::to_string(round) + " (" + watch.name(read) +
                                        ") got " + std::to_string(read.answers()) + " answers");
    // The partner is reset before the flush, so the writeback copies of the flush find it empty
    if (!reset_now) {
      env.wait_until([&] { return watch.fill_data_half == 0; }, 1000, "a FillData to finish");
      env.reset_slice(PARTNER, 50, false);
      resets++;
    }
    if (!env.drain()) return;

    // As software would: copies identical, then mirroring on again with fills
    env.copy_to_mirror(HOME);
    watch.off = false;
    env.mirror_on(HOME);
    steady_checks(env, true);
    for (u64& line : env.pool)
      if (env.rng.percent(25)) line = fresh_line(env, HOME);
  }
  printf("%d aborts, %d partner resets, %d late MirrorAcks, %d writeback copies after an abort\n", watch.aborts, resets,
         watch.late_acks, copies_unmatched);
  env.cov.require("fill_abort.sent_served");
  env.cov.require("fill_abort.wait_home_read");
  env.cov.require("errlog.code" + std::to_string(ERR_MIRROR_ABORT));
}

}  // namespace

const std::map<std::string, std::function<void(Env&)>>& fill_abort_tests() {
  static const std::map<std::string, std::function<void(Env&)>> table = {
      {"mirror_abort_fill_served", [](Env& env) { fill_served(env, false); }},
      {"mirror_abort_fill_reset", test_fill_reset},
      {"mirror_abort_fill_unsent", test_fill_unsent},
      {"mirror_abort_fill_fail", test_fill_fail},
      {"failover_abort_fill", [](Env& env) { fill_served(env, true); }},
      {"random_mirror_abort_fills", test_random_fills},
  };
  return table;
}
