// Caching agent with its own MESI cache, obeying the agent rules of the interface
#pragma once

#include "common.h"

class Fabric;
class RefModel;
class Coverage;

enum AgentOp { OP_NONE = 0, OP_LOAD, OP_STORE, OP_RDIO, OP_WRIO, OP_EVICT, OP_AMO, OP_RDOWN };

class Agent {
 public:
  struct CacheLine {
    int state = ST_I;
    LineData data;
    bool poison[2] = {false, false};
    bool busy = false;
    bool mirrored = false;
  };
  struct Request {
    int txn = 0;
    int opcode = 0;
    int home = 0;
    u64 line = 0;
    u64 addr = 0;
    u64 first_sent = 0;
    u64 sent = 0;
    bool retried = false;
    int rsv = -1;
    bool resend_due = false;
    u64 resend_at = 0;
    int beats = 0;
    LineData data;
    bool poison[2] = {false, false};
    u64 mask = 0;
    LineData wdata;
    int amo_op = 0;
    u64 opa = 0;
    u64 opb = 0;
    int op = OP_NONE;
    int offset = 0;
    u64 value = 0;
    int expect_error = 0;
    int target = -1;
    int stray_bit = -1;
    bool early_grant = false;
    bool waiting_grant = false;
    bool force_opb = false;
  };

  Agent(int id, const Config& config, Fabric& fabric, RefModel& ref, Coverage& cov, u64 seed);

  bool receive(int channel, const Flit& flit);
  void tick();

  // Directed use
  bool start(int op, u64 line, int offset = 0, u64 value = 0, u64 mask = 0);
  // A request outside the agent rules, answered with an error response
  bool start_faulty(int opcode, u64 line, int target_slice, int expect_error, int stray_bit);
  // AMO with chosen operands; a non-zero expect_error sends it malformed on purpose
  bool start_amo(u64 line, int byte_offset, int amo_op, u64 opa, u64 opb, int expect_error = 0, bool force_opb = false);
  bool idle() const { return open.empty() && resends_pending() == 0; }
  int state(u64 line) const;
  bool has_line(u64 line) const { return cache.count(line) != 0; }
  void flush_step();  // evicts one line per call when idle
  bool cache_empty() const { return cache.empty(); }
  void drop_slice(int slice);  // the slice was reset, so its lines are gone
  int open_count() const { return (int)open.size(); }
  int open_at_slice(int slice) const { return open_at[slice]; }
  bool tx_empty() const {
    for (auto& channel : txq)
      if (!channel.empty()) return false;
    return true;
  }
  int snoops_seen = 0;
  bool line_poison(u64 line, int beat) const {
    auto found = cache.find(line);
    return found != cache.end() && found->second.poison[beat];
  }
  void set_no_resend(bool on) { suppress_resend = on; }

  // Random traffic
  std::vector<u64>* pool = nullptr;
  std::function<u64()> fresh_line;
  int ops_left = 0;
  bool generating = false;
  int retries_seen = 0;
  int grants_seen = 0;
  // Last answers, for directed checks
  int last_grant_opcode = 0;
  int last_grant_state = 0;
  u64 last_amo_value = 0;
  bool last_amo_poison = false;
  int amo_answers = 0;
  u64 lines_received = 0;
  std::function<void(int agent, u64 line)> on_back_invalidate;

 private:
  int resends_pending() const;
  int free_txn();
  int set_of(u64 line) const { return (int)(line % (u64)cfg.agent_sets); }
  bool make_room(u64 line);
  void evict(u64 line);
  void set_state(u64 line, int state);
  void send(int dst, int channel, const Flit& flit);
  void send_request(Request& request);
  void finish(Request& request, bool error_answer = false);
  void perform(Request& request);
  void do_load(u64 line, int offset);
  void do_store(u64 line, int offset, u64 value);
  void snoop(const Flit& flit);
  void grant_data(const Flit& flit);
  void response(const Flit& flit);
  void write_back(int opcode, int home, u64 line, int xid, const CacheLine& entry, bool mirrored);
  void random_op();
  int partner_of(int home) const { return 1 - home; }

  int id;
  const Config& cfg;
  Fabric& fabric;
  RefModel& ref;
  Coverage& cov;
  Rng rng;
  std::map<u64, CacheLine> cache;
  std::map<int, Request> open;
  std::set<u64> victim_sent;
  std::set<u64> busy_lines;
  int open_at[SLICES_IN_TB] = {0, 0};
  std::deque<std::pair<int, Flit>> txq[CHANNELS];
  int next_txn = 0;
  bool suppress_resend = false;
};
