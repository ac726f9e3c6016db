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
    int retries = 0;
    bool force_opb = false;
    // Answered WRONG_HOME, to be sent again as new once the new home has room
    bool redirect_due = false;
    int redirects = 0;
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
  int open_at_slice(int slice) const { return open_at[slice] + redirects_waiting(slice); }
  // Drops one line whose home is the slice, when the agent has nothing open for it
  bool evict_home_step(int slice);
  bool holds_home(int slice) const {
    for (auto& entry : cache)
      if (entry.second.state != ST_I && home_for(entry.first) == slice) return true;
    return false;
  }
  bool expects_error(int txn) const {
    auto found = open.find(txn);
    return found != open.end() && found->second.expect_error != 0;
  }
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
  // A second RdIO of a line that already has a request open, which the agent rules allow
  bool repeat_rdio = false;
  // Called for every Retry, with the count of Retries that request has had
  std::function<void(int agent, int txn, u64 line, int retries)> on_retry;
  // An Exclusive copy goes Modified without a store, keeping its data and poison
  void make_dirty(u64 line);
  // Home of a line as this agent knows it: the hashed slice until a WRONG_HOME moves its range
  int home_for(u64 line) const { return home_map[home_slice_of(line)]; }
  int mapped_home(int range) const { return home_map[range]; }
  void reset_home_map() {
    for (int s = 0; s < SLICES_IN_TB; ++s) home_map[s] = s;
  }
  int redirects_seen = 0;
  // Called for every ERR_RESP WRONG_HOME that moves a request to a new home
  std::function<void(int agent, int txn, u64 line, int old_home, int new_home)> on_redirect;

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
  u64 resend_delay();
  int redirects_waiting(int home) const;
  void redirect(Request& request, int new_home);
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
  std::string unmatched_answer(const char* channel, int opcode, int txn, u64 line) const;

  int id;
  const Config& cfg;
  Fabric& fabric;
  RefModel& ref;
  Coverage& cov;
  Rng rng;
  std::map<u64, CacheLine> cache;
  std::map<int, Request> open;
  // Line and cycle of the last final answer of each txn, to name a second answer
  std::map<int, std::pair<u64, u64>> closed;
  std::set<u64> victim_sent;
  std::multiset<u64> busy_lines;
  int open_at[SLICES_IN_TB] = {0, 0};
  int home_map[SLICES_IN_TB] = {0, 1};
  std::deque<std::pair<int, Flit>> txq[CHANNELS];
  int next_txn = 0;
  bool suppress_resend = false;
};
