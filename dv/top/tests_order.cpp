// Write order of one line at the home: SF evictions meeting their owner's victim with the data buffer
// full, later home writes behind a queued victim, and the memory master's issue order at the AXI port
#include "tests.h"

namespace {

const int HOME = 0;
const int READS_TO_FILL = TRACKERS - 1;

// A write that the slice still holds is not seen at the ports, so before a memory image is compared
// the ports must stay quiet for longer than the slice takes to issue its queued writes
void quiesce(Env& env) {
  u64 quiet = 0;
  env.wait_until(
      [&] {
        quiet = env.all_idle() ? quiet + 1 : 0;
        return quiet >= 300;
      },
      40000, "the ports to stay quiet");
}

// Every agent drops every line, so the next round starts with an empty SF
void flush_all(Env& env) {
  env.wait_until(
      [&] {
        bool empty = true;
        for (auto& each : env.agents) {
          each->flush_step();
          if (!each->cache_empty() || !each->idle()) empty = false;
        }
        return empty;
      },
      40000, "agents to flush");
  settle(env, 40000);
}

int open_trackers(Env& env, int slice) {
  return (int)((env.read_reg(slice, REG_STATUS) >> STATUS_OPEN_TRACKERS_LSB) & 0x7f);
}

bool wait_trackers(Env& env, int slice, int wanted, u64 limit) {
  u64 end = tb_cycle + limit;
  while (!tb_failed() && tb_cycle < end)
    if (open_trackers(env, slice) >= wanted) return true;
  return false;
}

u64 value_of(int round, int agent_id) { return 0x0123456789000000ULL + ((u64)round << 8) + (u64)agent_id; }

// Home memory and, when mirrored, the partner's copy must hold the model's value of the line
void expect_image(Env& env, u64 line, const std::string& when) {
  const LineData& expected = env.ref.golden(line);
  LineData copy;
  bool poison[2];
  int home = home_slice_of(line);
  env.mem[home]->read_line(line, copy, poison);
  expect(!poison[0] && !poison[1] && copy == expected,
         "memory of line " + hex(line) + " " + when + ": expected " + hex_line(expected) + ", seen " + hex_line(copy));
  if (!env.mirror_active[home]) return;
  env.mem[1 - home]->read_line(mirror_line(line), copy, poison);
  expect(!poison[0] && !poison[1] && copy == expected, "mirror copy of line " + hex(line) + " " + when +
                                                           ": expected " + hex_line(expected) + ", seen " +
                                                           hex_line(copy));
}

bool is_victim_beat1(const Flit& flit, int source, u64 line) {
  return flit.get(DAT_OPC_LSB, DAT_OPC_W) == (u64)DAT_VICTIM_WB && (int)flit.get(DAT_SRC_LSB, NODE_W) == source &&
         (flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == line && flit.bit(DAT_BEAT_LSB);
}

// Read lines that hold the data buffer: one line in each SF set after the eviction's set, four to an
// agent from agent 16 on, so that no agent set and no SF set overflows
u64 filler_read(Env& env, int set, int index) { return env.random_line(HOME, (set + 1 + index) % env.sf_sets); }
int filler_agent(int index) { return 16 + index / 4; }

// One owner and fifteen lines with two sharers each fill one SF set, so the owned line is the only
// way of the lowest sharer class and the next miss of the set evicts it. The owner has evicted it too,
// its VictimWB held in the fabric, and reads held by memory fill the data buffer.
// With 62 reads, the evicting read and the victim arrive a swept number of cycles apart and take the
// last two lines, so the victim can land before the eviction entry gets a line, in the same cycle or
// after. With 63 reads, the evicting read takes the last line and the entry waits for one, and each
// round lets the reads and the victim go a swept number of cycles apart.
void test_evict_dbuf_full(Env& env) {
  int home_node = slice_node(HOME);
  int from = env.cfg.get_int("sweep_from", -20);
  int to = env.cfg.get_int("sweep_to", 100);
  int step = env.cfg.get_int("sweep_step", 4);
  int release_after = env.cfg.get_int("release_after", 40);
  int set = env.cfg.get_int("evict_set", 5) % env.sf_sets;
  int fill_reads = env.cfg.get_int("fill_reads", READS_TO_FILL);
  const int owner = 0;
  const int requester = 31;
  int round = 0;
  int victims_seen = 0;

  for (int offset = from; offset <= to && !tb_failed(); offset += step, ++round) {
    std::vector<u64> lines;
    for (int i = 0; i <= SF_WAYS; ++i) lines.push_back(env.line_in_set(HOME, set, round * (SF_WAYS + 1) + i));

    // The owned line and the shared ones
    issue(env, owner, OP_STORE, lines[0], 8, value_of(round, owner));
    for (int j = 1; j < SF_WAYS; ++j) {
      issue(env, j, OP_LOAD, lines[(size_t)j]);
      issue(env, j % (SF_WAYS - 1) + 1, OP_LOAD, lines[(size_t)j]);
    }
    settle(env, 40000);
    env.fabric.hold(owner, home_node, CH_DAT, true);
    issue(env, owner, OP_EVICT, lines[0]);

    // Data buffer full, or all but the lines of the evicting read and the victim
    env.mem[HOME]->hold_reads = true;
    for (int n = 0; n < fill_reads; ++n) issue(env, filler_agent(n), OP_LOAD, filler_read(env, set, n));
    if (!wait_trackers(env, HOME, fill_reads, 3000)) {
      tb_fail("held reads did not open " + std::to_string(fill_reads) + " trackers");
      return;
    }

    u64 victim_in = 0, request_in = 0, first_grant = 0, inv_at = 0;
    agent(env, owner).on_back_invalidate = [&](int, u64 line) {
      if (line == lines[0] && !inv_at) inv_at = tb_cycle;
    };
    env.on_slice_in = [&](int slice, int channel, const Flit& flit) {
      if (slice != HOME) return;
      if (channel == CH_DAT && !victim_in && is_victim_beat1(flit, owner, lines[0])) victim_in = tb_cycle;
      if (channel == CH_REQ && !request_in && (flit.get(REQ_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == lines[SF_WAYS])
        request_in = tb_cycle;
    };
    env.on_slice_out = [&](int slice, int channel, const Flit& flit) {
      if (slice == HOME && channel == CH_DAT && !first_grant && flit.get(DAT_OPC_LSB, DAT_OPC_W) == (u64)DAT_DATA_ACK)
        first_grant = tb_cycle;
    };
    int retries_before = agent(env, requester).retries_seen;
    u64 start = 0, reads_at = 0, victim_at = 0;
    if (fill_reads == READS_TO_FILL) {
      // The evicting read takes the last line, then the reads and the victim are released offset apart
      issue(env, requester, OP_LOAD, lines[SF_WAYS]);
      if (!wait_trackers(env, HOME, TRACKERS, 2000)) {
        tb_fail("the read of the 17th line of the set did not open the last tracker");
        return;
      }
      start = tb_cycle;
      reads_at = start + (u64)std::max(release_after, release_after - offset);
      victim_at = start + (u64)std::max(release_after, release_after + offset);
    } else {
      // The evicting read and the victim arrive offset apart and take the last two lines
      start = tb_cycle;
      u64 request_at = start + (u64)std::max(0, -offset);
      victim_at = start + (u64)env.cfg.fabric_latency + (u64)std::max(0, offset);
      reads_at = std::max(request_at, victim_at) + (u64)release_after;
      while (!tb_failed() && tb_cycle < request_at) env.step();
      issue(env, requester, OP_LOAD, lines[SF_WAYS]);
    }
    while (!tb_failed() && tb_cycle <= std::max(reads_at, victim_at)) {
      if (tb_cycle == reads_at) env.mem[HOME]->hold_reads = false;
      if (tb_cycle == victim_at) env.fabric.hold(owner, home_node, CH_DAT, false);
      env.step();
    }
    settle(env, 40000);
    agent(env, owner).on_back_invalidate = nullptr;
    env.on_slice_in = nullptr;
    env.on_slice_out = nullptr;
    if (tb_failed()) return;
    if (victim_in) victims_seen++;
    auto since = [&](u64 cycle) { return cycle ? (long long)cycle - (long long)start : -1LL; };
    printf("round %d: reads released at +%llu, victim at +%llu; evicting read in at +%lld, victim beat 1 in at "
           "+%lld, first DataAck out at +%lld, back-invalidation at +%lld, evicting read retried %d times\n",
           round, (unsigned long long)(reads_at - start), (unsigned long long)(victim_at - start), since(request_in),
           since(victim_in), since(first_grant), since(inv_at), agent(env, requester).retries_seen - retries_before);

    // The owned line was the one evicted, and its victim's data is in memory and is read back
    for (int j = 1; j < SF_WAYS; ++j) {
      int second = j % (SF_WAYS - 1) + 1;
      expect(agent(env, j).state(lines[(size_t)j]) == ST_S && agent(env, second).state(lines[(size_t)j]) == ST_S,
             "round " + std::to_string(round) + ": shared line " + hex(lines[(size_t)j]) + " lost a sharer");
    }
    quiesce(env);
    expect_image(env, lines[0], "after its eviction crossed the owner's victim (round " + std::to_string(round) + ")");
    issue(env, 17, OP_LOAD, lines[0], 8);
    settle(env, 40000);
    flush_all(env);

    // Every buffer line came back: 64 held reads open 64 trackers
    env.mem[HOME]->hold_reads = true;
    for (int n = 0; n < TRACKERS; ++n) issue(env, filler_agent(n), OP_LOAD, filler_read(env, set, n));
    bool all_open = wait_trackers(env, HOME, TRACKERS, 2000);
    int opened = open_trackers(env, HOME);
    env.mem[HOME]->hold_reads = false;
    expect(all_open, "round " + std::to_string(round) + ": 64 held reads opened " + std::to_string(opened) +
                         " trackers, so data buffer lines were lost");
    settle(env, 40000);
    flush_all(env);
  }
  expect(victims_seen == round, "the owner's victim was not seen at the home port in every round");
  env.cov.require("agent.victim_dirty");
  env.cov.require("snoop.back_invalidate");
  env.cov.require("snoop.victim_sent_answer");
}

// A VictimWB waits in the victim-write queue while memory refuses writes, and later requests of other
// agents write the same line, either meeting the victim with their snoops or finding the line idle.
// Memory must end with the newest data.
enum LaterKind { LATER_IOWR_FULL, LATER_IOWR_PARTIAL, LATER_AMO, LATER_RDOWN, LATER_ALL, LATER_UPGRADE };

const int VICTIM_AGENT = 0;
const int FULL_WRITER = 4;
const int PARTIAL_WRITER = 5;
const int AMO_AGENT = 6;
const int NEW_OWNER = 7;
const int READER = 8;
const int QUEUE_AHEAD_MAX = 3;

// The RdOwn goes first in its kinds. Once its store is done, the owner's dirty data is taken by a
// read (rdown) or by the IO writes and the AMO (all), which then write the line without reading it.
// In upgrade, the new owner first reads the line, which is granted from a victim that met the read's
// snoop, then upgrades and stores, and a full WrIO and a read take its dirty data.
int owner_stages(LaterKind kind) {
  if (kind == LATER_UPGRADE) return 2;
  return kind == LATER_RDOWN || kind == LATER_ALL ? 1 : 0;
}

void later_requests(Env& env, LaterKind kind, u64 line, int round) {
  if (kind == LATER_RDOWN || kind == LATER_ALL) issue(env, NEW_OWNER, OP_STORE, line, 24, value_of(round, NEW_OWNER));
  if (kind == LATER_UPGRADE) issue(env, NEW_OWNER, OP_LOAD, line, 24);
  if (kind == LATER_IOWR_FULL) issue(env, FULL_WRITER, OP_WRIO, line, 0, 0, ~0ULL);
  if (kind == LATER_IOWR_PARTIAL) issue(env, PARTIAL_WRITER, OP_WRIO, line, 0, 0, 0x00ff0000000000f0ULL);
  if (kind == LATER_AMO && env.cfg.amo_en) issue(env, AMO_AGENT, OP_AMO, line, 16, 3 + (u64)round, AMO_ADD);
}

void after_owner(Env& env, LaterKind kind, u64 line, int round, int stage) {
  if (kind == LATER_UPGRADE && stage == 0) issue(env, NEW_OWNER, OP_STORE, line, 24, value_of(round, NEW_OWNER));
  if (kind == LATER_UPGRADE && stage == 1) {
    issue(env, FULL_WRITER, OP_WRIO, line, 0, 0, ~0ULL);
    issue(env, READER + 3, OP_LOAD, line, 24);
  }
  if (kind == LATER_RDOWN) issue(env, READER + 3, OP_LOAD, line, 24);
  if (kind != LATER_ALL) return;
  issue(env, FULL_WRITER, OP_WRIO, line, 0, 0, ~0ULL);
  issue(env, PARTIAL_WRITER, OP_WRIO, line, 0, 0, 0x00ff0000000000f0ULL);
  if (env.cfg.amo_en) issue(env, AMO_AGENT, OP_AMO, line, 16, 3 + (u64)round, AMO_ADD);
}

void test_queued_victim(Env& env, LaterKind kind) {
  int first = env.cfg.get_int("first_round", 0);
  int rounds = env.cfg.get_int("rounds", 16);
  int refuse_percent = env.cfg.get_int("refuse_percent", 100);
  int saved_bp = env.mem[HOME]->ready_bp;
  int victims_seen = 0;
  bool crossing = false;

  for (int round = first; round < first + rounds && !tb_failed(); ++round) {
    // Sweep, eight timings a block: the later requests sent before the victim (so that their snoops
    // meet it, the victim held in the fabric for some rounds so that it lands after the IO data) or
    // after it (so that they find the line idle). Across blocks: victims queued ahead of the line's
    // own, memory refusing every cycle or most, and the cycles until memory takes writes again.
    static const int shifts[] = {-24, -24, -24, -8, -8, 0, 8, 16};
    static const int lags[] = {0, 50, 100, 0, 60, 0, 0, 0};
    int timing = round % 8;
    int ahead = (round + round / 8) % (QUEUE_AHEAD_MAX + 1);
    int refusing = ((round / 8) & 1) ? std::min(refuse_percent, 90) : refuse_percent;
    int shift = shifts[timing];
    int lag = lags[timing];
    if (shift < 0) crossing = true;
    int hold = 30 + (round * 53) % 250 + lag;

    u64 line = env.random_line(HOME);
    std::vector<u64> fillers, ahead_lines;
    for (int i = 0; i < 16; ++i) fillers.push_back(env.random_line(HOME));
    for (int i = 0; i < ahead; ++i) ahead_lines.push_back(env.random_line(HOME));

    issue(env, VICTIM_AGENT, OP_STORE, line, 0, value_of(round, VICTIM_AGENT));
    for (int i = 0; i < 16; ++i) issue(env, 16 + i, OP_STORE, fillers[(size_t)i], 8, value_of(round, 16 + i));
    for (int i = 0; i < ahead; ++i) issue(env, 1 + i, OP_STORE, ahead_lines[(size_t)i], 8, value_of(round, 1 + i));
    settle(env, 40000);

    // Memory stalls every channel, so sixteen victims take every write slot and the rest wait in the queue
    env.mem[HOME]->ready_bp = refusing;
    for (int i = 0; i < 16; ++i) issue(env, 16 + i, OP_EVICT, fillers[(size_t)i]);
    env.run(80);
    for (int i = 0; i < ahead; ++i) issue(env, 1 + i, OP_EVICT, ahead_lines[(size_t)i]);
    env.run(4);
    u64 victim_in = 0;
    env.on_slice_in = [&](int slice, int channel, const Flit& flit) {
      if (slice == HOME && channel == CH_DAT && !victim_in && is_victim_beat1(flit, VICTIM_AGENT, line))
        victim_in = tb_cycle;
    };
    u64 later_at = 0, evict_at = 0;
    if (shift < 0) {
      later_at = tb_cycle;
      later_requests(env, kind, line, round);
      env.run((u64)-shift);
    }
    evict_at = tb_cycle;
    if (lag) env.fabric.hold(VICTIM_AGENT, slice_node(HOME), CH_DAT, true);
    issue(env, VICTIM_AGENT, OP_EVICT, line);
    if (shift >= 0) {
      env.run((u64)shift);
      later_at = tb_cycle;
      later_requests(env, kind, line, round);
    }
    u64 release_at = std::max(later_at, evict_at) + (u64)hold;
    int stage = 0;
    u64 owner_at = 0;
    while (!tb_failed() && tb_cycle < release_at) {
      if (lag && tb_cycle >= evict_at + (u64)lag) env.fabric.hold(VICTIM_AGENT, slice_node(HOME), CH_DAT, false);
      if (stage < owner_stages(kind) && tb_cycle > later_at && agent(env, NEW_OWNER).idle()) {
        owner_at = tb_cycle;
        after_owner(env, kind, line, round, stage++);
      }
      env.step();
    }
    env.mem[HOME]->ready_bp = saved_bp;
    while (!tb_failed() && stage < owner_stages(kind)) {
      env.wait_until([&] { return agent(env, NEW_OWNER).idle(); }, 20000, "the new owner's request");
      owner_at = tb_cycle;
      after_owner(env, kind, line, round, stage++);
    }
    if (!env.wait_until([&] { return victim_in != 0; }, 2000, "the victim at the home")) return;
    env.on_slice_in = nullptr;
    victims_seen++;
    printf("round %d: line 0x%llx, %d victims queued ahead, memory stalled in %d%% of cycles; later requests "
           "at %+lld from the victim's send, victim beat 1 in at +%llu, new owner's last request done at %+lld, "
           "stall ends at +%llu\n",
           round, (unsigned long long)line, ahead, refusing, (long long)later_at - (long long)evict_at,
           (unsigned long long)(victim_in - evict_at), owner_at ? (long long)owner_at - (long long)evict_at : 0LL,
           (unsigned long long)(release_at - evict_at));
    settle(env, 40000);
    quiesce(env);
    expect_image(env, line, "after round " + std::to_string(round));
    issue(env, READER, OP_LOAD, line, 0);
    issue(env, READER + 1, OP_LOAD, line, 16);
    issue(env, READER + 2, OP_LOAD, line, 24);
    settle(env, 40000);
    flush_all(env);
  }
  expect(victims_seen == rounds, "the victim did not reach the home in every round");
  env.cov.require("agent.victim_dirty");
  if (crossing) env.cov.require("snoop.victim_sent_answer");
  if (kind == LATER_IOWR_FULL || kind == LATER_ALL || kind == LATER_UPGRADE) env.cov.require("agent.issue.wrio_full");
  if (kind == LATER_IOWR_PARTIAL || kind == LATER_ALL) env.cov.require("agent.issue.wrio_partial");
  if ((kind == LATER_AMO || kind == LATER_ALL) && env.cfg.amo_en) env.cov.require("agent.issue.amo");
}


// Issue order of the memory master, seen at the AXI ports of both slices. A write of a line leaves
// only when no earlier write of it is open, a read only when no write of it is open, and reads of
// other lines go past a read that waits.
enum IssueKind { ISSUE_READ, ISSUE_WRITE_FULL, ISSUE_WRITE_PARTIAL };

const int BLOCKING_OWNER = 9;
const int WAITING_READER = 1;
const int FREE_READER_A = 2;
const int FREE_READER_B = 3;
const int IO_WRITER = 4;
const int LATE_READER = 10;

struct PortLog {
  std::map<u64, std::vector<u64>> ar, aw, b;
  std::map<u64, int> open;
};

u64 first_after(const std::vector<u64>& cycles, u64 from) {
  for (u64 cycle : cycles)
    if (cycle >= from) return cycle;
  return 0;
}

int count_after(const std::vector<u64>& cycles, u64 from) {
  int count = 0;
  for (u64 cycle : cycles)
    if (cycle >= from) count++;
  return count;
}

void watch_ports(Env& env, PortLog* log) {
  for (int s = 0; s < SLICES_IN_TB; ++s) {
    AxiMem& memory = *env.mem[s];
    PortLog& port = log[s];
    memory.on_ar = [&port](u64 line, u64 cycle) { port.ar[line].push_back(cycle); };
    memory.on_aw = [&port, s](u64 line, u64 cycle) {
      if (port.open[line] > 0) {
        char text[200];
        snprintf(text, sizeof text, "slice %d: AW of line 0x%llx at cycle %llu while its write of cycle %llu has no B",
                 s, (unsigned long long)line, (unsigned long long)cycle, (unsigned long long)port.aw[line].back());
        tb_fail(text);
      }
      port.open[line]++;
      port.aw[line].push_back(cycle);
    };
    memory.on_b = [&port](u64 line, u64 cycle) {
      port.open[line]--;
      port.b[line].push_back(cycle);
    };
  }
}

void hold_writes(Env& env, bool at_aw, bool on) {
  for (int s = 0; s < SLICES_IN_TB; ++s) {
    if (at_aw) env.mem[s]->hold_aw = on;
    else env.mem[s]->hold_b = on;
  }
}

const char* kind_name(IssueKind kind) {
  return kind == ISSUE_READ ? "read" : kind == ISSUE_WRITE_FULL ? "full WrIO" : "partial WrIO";
}

// The mirror's writeback copy of A is held in the partner's memory, and a poisoned home read of A
// then sends a Fetch, which the mirror reads at home priority. The Fetch read must wait for the copy's
// write of the other class, and a read of a free line of the partner's own range must go past it.
void issue_order_at_mirror(Env& env, PortLog* log) {
  const int partner = 1 - HOME;
  int rounds = env.cfg.get_int("mirror_rounds", 4);
  for (int round = 0; round < rounds && !tb_failed(); ++round) {
    bool at_aw = round % 2 == 1;
    u64 hold = (u64)env.cfg.get_int(round / 2 ? "long_hold" : "short_hold", round / 2 ? 400 : 150);
    u64 line = env.random_line(HOME);
    u64 copy = mirror_line(line);
    u64 blocker = env.random_line(partner);
    u64 free_line = env.random_line(partner);
    std::string where = "mirror round " + std::to_string(round) + " (writes held at " + (at_aw ? "AW" : "B") +
                        ", line " + hex(line) + ")";

    issue(env, VICTIM_AGENT, OP_STORE, line, 8, value_of(round + 100, VICTIM_AGENT));
    if (at_aw) issue(env, BLOCKING_OWNER, OP_STORE, blocker, 8, value_of(round + 100, BLOCKING_OWNER));
    settle(env, 40000);

    AxiMem& mirror_memory = *env.mem[partner];
    if (at_aw) {
      mirror_memory.hold_aw = true;
      issue(env, BLOCKING_OWNER, OP_EVICT, blocker);
      if (!env.wait_until([&] { return mirror_memory.address_waiting(); }, 1000, "the blocking write at AW")) return;
    } else {
      mirror_memory.hold_b = true;
    }
    u64 evict_at = tb_cycle;
    issue(env, VICTIM_AGENT, OP_EVICT, line);
    if (!env.wait_until([&] { return first_after(log[HOME].b[line], evict_at) != 0; }, 2000,
                        "the home write of the victim"))
      return;
    if (!at_aw &&
        !env.wait_until([&] { return first_after(log[partner].aw[copy], evict_at) != 0; }, 2000, "the copy's AW"))
      return;
    env.run(100);

    // A poisoned home read of A, then a younger read at the partner
    env.mem[HOME]->poison_next_read(line, 1);
    u64 later_at = tb_cycle;
    issue(env, WAITING_READER, OP_LOAD, line, 8);
    env.run(30);
    u64 free_at = tb_cycle;
    issue(env, FREE_READER_A, OP_LOAD, free_line);
    while (!tb_failed() && tb_cycle < later_at + hold) env.step();
    if (tb_failed()) return;

    PortLog& port = log[partner];
    expect(first_after(port.ar[free_line], free_at) != 0,
           where + ": a read of a free line at the partner did not reach AR while the Fetch waited");
    expect(first_after(port.ar[copy], later_at) == 0,
           where + ": mirror copy read at cycle " + std::to_string(first_after(port.ar[copy], later_at)) +
               " while its write was held");
    if (at_aw) mirror_memory.hold_aw = false;
    else mirror_memory.hold_b = false;
    settle(env, 40000);
    quiesce(env);
    if (tb_failed()) return;

    u64 copy_b = first_after(port.b[copy], evict_at);
    u64 fetch_ar = first_after(port.ar[copy], later_at);
    expect(copy_b != 0, where + ": no write of the mirror copy");
    expect(fetch_ar != 0, where + ": no Fetch read of the mirror copy");
    expect(fetch_ar > copy_b, where + ": Fetch read at cycle " + std::to_string(fetch_ar) +
                                  ", before the B of the copy's write at cycle " + std::to_string(copy_b));
    printf("%s: copy AW +%llu B +%llu, poisoned read at +%llu, Fetch AR %+lld, free read AR +%llu\n", where.c_str(),
           (unsigned long long)(first_after(port.aw[copy], evict_at) - evict_at),
           (unsigned long long)(copy_b - evict_at), (unsigned long long)(later_at - evict_at),
           fetch_ar ? (long long)(fetch_ar - evict_at) : -1LL,
           (unsigned long long)(first_after(port.ar[free_line], free_at) - evict_at));

    expect_image(env, line, "after " + where);
    issue(env, LATE_READER, OP_LOAD, line, 8);
    settle(env, 40000);
    flush_all(env);
  }
  env.cov.require("mirror.recovery_data");
}

// Each round holds the memory's writes, either at AW (so that they wait inside the slice, after an
// earlier write of another line) or at B (so that they are open at the port), and evicts a dirty
// line A into them. A read of A, a full WrIO or a partial WrIO of A follows, and then reads of two
// free lines. While writes are held the free reads must reach AR and nothing of A may. Once they
// are let go, A's second write and its read must come after the B of its victim write.
void test_issue_order(Env& env) {
  int rounds = env.cfg.get_int("rounds", 12);
  PortLog log[SLICES_IN_TB];
  watch_ports(env, log);
  int victims_seen = 0;

  for (int round = 0; round < rounds && !tb_failed(); ++round) {
    IssueKind kind = (IssueKind)(round % 3);
    bool at_aw = (round / 3) % 2 == 1;
    u64 hold = (u64)env.cfg.get_int((round / 6) % 2 ? "long_hold" : "short_hold", (round / 6) % 2 ? 400 : 150);
    u64 line = env.random_line(HOME);
    u64 blocker = env.random_line(HOME);
    u64 free_a = env.random_line(HOME);
    u64 free_b = env.random_line(HOME);
    std::string where = "round " + std::to_string(round) + " (" + kind_name(kind) + ", writes held at " +
                        (at_aw ? "AW" : "B") + ", line " + hex(line) + ")";

    issue(env, VICTIM_AGENT, OP_STORE, line, 8, value_of(round, VICTIM_AGENT));
    if (at_aw) issue(env, BLOCKING_OWNER, OP_STORE, blocker, 8, value_of(round, BLOCKING_OWNER));
    settle(env, 40000);

    // Writes held, and with AW held a write of another line waiting in front
    hold_writes(env, at_aw, true);
    if (at_aw) {
      issue(env, BLOCKING_OWNER, OP_EVICT, blocker);
      if (!env.wait_until([&] { return env.mem[HOME]->address_waiting(); }, 1000, "the blocking write at AW")) return;
    }
    u64 victim_in = 0;
    env.on_slice_in = [&](int slice, int channel, const Flit& flit) {
      if (slice == HOME && channel == CH_DAT && !victim_in && is_victim_beat1(flit, VICTIM_AGENT, line))
        victim_in = tb_cycle;
    };
    u64 evict_at = tb_cycle;
    issue(env, VICTIM_AGENT, OP_EVICT, line);
    if (!env.wait_until([&] { return victim_in != 0; }, 1000, "the victim at the home")) return;
    env.on_slice_in = nullptr;
    victims_seen++;
    if (!at_aw &&
        !env.wait_until([&] { return count_after(log[HOME].aw[line], evict_at) == 1; }, 1000, "the victim's AW"))
      return;
    env.run(20);

    // The request of A, then younger reads of two free lines
    u64 later_at = tb_cycle;
    if (kind == ISSUE_READ) issue(env, WAITING_READER, OP_LOAD, line, 8);
    if (kind == ISSUE_WRITE_FULL) issue(env, IO_WRITER, OP_WRIO, line, 0, 0, ~0ULL);
    if (kind == ISSUE_WRITE_PARTIAL) issue(env, IO_WRITER, OP_WRIO, line, 0, 0, 0x00ff00000000f0f0ULL);
    env.run(30);
    u64 free_at = tb_cycle;
    issue(env, FREE_READER_A, OP_LOAD, free_a);
    issue(env, FREE_READER_B, OP_LOAD, free_b);
    while (!tb_failed() && tb_cycle < later_at + hold) env.step();
    if (tb_failed()) return;

    u64 release_at = tb_cycle;
    PortLog& home = log[HOME];
    expect(first_after(home.ar[free_a], free_at) != 0 && first_after(home.ar[free_b], free_at) != 0,
           where + ": a read of a free line did not reach AR within " + std::to_string(hold) +
               " cycles while the read or write of the held line waited");
    expect(first_after(home.ar[line], later_at) == 0, where + ": line read at cycle " +
                                                          std::to_string(first_after(home.ar[line], later_at)) +
                                                          " while its victim write was open");
    expect(count_after(home.aw[line], evict_at) <= 1, where + ": second write of the line issued while its victim "
                                                              "write was open");
    hold_writes(env, at_aw, false);
    settle(env, 40000);
    quiesce(env);
    if (tb_failed()) return;

    // Victim write, then the line's read or second write, each after the B before it
    u64 victim_aw = first_after(home.aw[line], evict_at);
    u64 victim_b = first_after(home.b[line], evict_at);
    u64 read_ar = first_after(home.ar[line], later_at);
    u64 second_aw = victim_aw ? first_after(home.aw[line], victim_aw + 1) : 0;
    expect(victim_aw != 0 && victim_b != 0, where + ": no victim write of the line");
    // A full WrIO may read the line too, and that read waits like any other
    if (kind != ISSUE_WRITE_FULL) expect(read_ar != 0, where + ": the line was not read");
    if (read_ar)
      expect(read_ar > victim_b, where + ": line read at cycle " + std::to_string(read_ar) +
                                     ", before the B of its victim write at cycle " + std::to_string(victim_b));
    if (kind != ISSUE_READ) {
      expect(second_aw > victim_b, where + ": second write of the line at cycle " + std::to_string(second_aw) +
                                       ", before the B of its victim write at cycle " + std::to_string(victim_b));
      if (kind == ISSUE_WRITE_PARTIAL) expect(read_ar < second_aw, where + ": merged line written before its read");
    }
    printf("%s: victim AW +%llu B +%llu, request at +%llu, line AR %+lld, second AW %+lld, free reads AR +%llu "
           "and +%llu, writes let go at +%llu\n",
           where.c_str(), (unsigned long long)(victim_aw - evict_at), (unsigned long long)(victim_b - evict_at),
           (unsigned long long)(later_at - evict_at), read_ar ? (long long)(read_ar - evict_at) : -1LL,
           second_aw ? (long long)(second_aw - evict_at) : -1LL,
           (unsigned long long)(first_after(home.ar[free_a], free_at) - evict_at),
           (unsigned long long)(first_after(home.ar[free_b], free_at) - evict_at),
           (unsigned long long)(release_at - evict_at));

    expect_image(env, line, "after " + where);
    issue(env, LATE_READER, OP_LOAD, line, 8);
    settle(env, 40000);
    flush_all(env);
  }
  if (env.mirror_active[HOME]) issue_order_at_mirror(env, log);
  for (int s = 0; s < SLICES_IN_TB; ++s) {
    env.mem[s]->on_ar = nullptr;
    env.mem[s]->on_aw = nullptr;
    env.mem[s]->on_b = nullptr;
  }
  expect(victims_seen == rounds, "the victim did not reach the home in every round");
  env.cov.require("agent.victim_dirty");
  env.cov.require("agent.issue.wrio_full");
  env.cov.require("agent.issue.wrio_partial");
}

}  // namespace

const std::map<std::string, std::function<void(Env&)>>& order_tests() {
  static const std::map<std::string, std::function<void(Env&)>> table = {
      {"order_evict_dbuf_full", test_evict_dbuf_full},
      {"order_victim_iowr_full", [](Env& env) { test_queued_victim(env, LATER_IOWR_FULL); }},
      {"order_victim_iowr_partial", [](Env& env) { test_queued_victim(env, LATER_IOWR_PARTIAL); }},
      {"order_victim_amo", [](Env& env) { test_queued_victim(env, LATER_AMO); }},
      {"order_victim_rdown", [](Env& env) { test_queued_victim(env, LATER_RDOWN); }},
      {"order_victim_all", [](Env& env) { test_queued_victim(env, LATER_ALL); }},
      {"order_victim_upgrade", [](Env& env) { test_queued_victim(env, LATER_UPGRADE); }},
      {"order_issue", test_issue_order},
  };
  return table;
}
