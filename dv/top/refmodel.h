// Transaction-level reference model of the coherent memory seen by the agents
#pragma once

#include "common.h"

class RefModel {
 public:
  // An IO write or an AMO, performed at home at a point the model learns later
  struct PendingWrite {
    int agent;
    int txn;
    u64 mask;
    LineData data;
    u64 issued;
    bool amo = false;
    int amo_op = 0;
    int offset = 0;
    u64 opa = 0;
    u64 opb = 0;
  };
  struct Version {
    u64 cycle;
    LineData data;
  };
  struct LineRecord {
    LineData golden;
    std::vector<Version> history;
    std::vector<PendingWrite> pending;
    std::array<u8, AGENTS> holder{};
    u8 io_tag = 0;
    bool poisoned_in_memory = false;
  };
  struct ErrorExpect {
    long min = 0;
    long max = 0;
    long logged = 0;
  };

  explicit RefModel(const Config& config);

  // Values
  void on_store(int agent, u64 line, int offset, u64 value);
  void check_load(int agent, u64 line, int offset, u64 value);
  void check_install(int agent, u64 line, const LineData& data, const bool poison[2], const char* what);
  void check_io_read(int agent, u64 line, u64 issued, const LineData& data, const bool poison[2]);
  void io_write_issued(int agent, int txn, u64 line, u64 mask, const LineData& data);
  void io_write_done(int agent, int txn, u64 line);
  void amo_issued(int agent, int txn, u64 line, int offset, int op, u64 opa, u64 opb);
  void amo_done(int agent, int txn, u64 line, u64 old_value, bool poisoned);
  LineData io_write_pattern(u64 line);
  const LineData& golden(u64 line) { return record(line).golden; }
  // The home dropped an owner's dirty data, which it may do when the owner also answered with an ack, so
  // the line goes back to the value the home kept
  void owner_data_dropped(u64 line, const LineData& kept) { commit(line, kept); }
  bool writes_pending(u64 line) { return !record(line).pending.empty(); }

  // Single writer or many readers, on every state change
  void on_state(int agent, u64 line, int state);
  int holder_state(int agent, u64 line) { return record(line).holder[agent]; }
  // Home view of a line from the agents' copies: U, S or E
  char home_view(u64 line) {
    LineRecord& entry = record(line);
    char view = 'U';
    for (int a = 0; a < AGENTS; ++a) {
      if (entry.holder[a] == ST_E || entry.holder[a] == ST_M) return 'E';
      if (entry.holder[a] == ST_S) view = 'S';
    }
    return view;
  }

  // Error log and counters
  void expect_error(int slice, int code, long min_add, long max_add);
  void on_log_entry(int slice, int code, int node, int id, u64 addr);
  void check_counts(int slice, const std::vector<u32>& counts);
  void reset_errors(int slice) {
    for (auto& entry : errors[slice]) entry = ErrorExpect();
  }
  bool error_budget(int slice, int code) const { return errors[slice][code].max > 0; }

  // A slice reset loses the directory, so its lines restart from memory
  void slice_reset(int slice, const std::function<LineData(u64)>& memory_line);
  void mark_poisoned(u64 line) { record(line).poisoned_in_memory = true; }

  // After drain every home image must hold the model value
  void final_check(const std::function<bool(u64, LineData&, bool[2])>& memory_line);

  std::set<u64> touched;
  // Called when a line's value may change: a commit, an E or M holder, an IO write or AMO issued
  std::function<void(u64 line)> on_change;
  u64 loads_checked = 0;
  u64 installs_checked = 0;
  u64 io_reads_checked = 0;
  u64 poisoned_seen = 0;

 private:
  LineRecord& record(u64 line);
  void commit(u64 line, LineData data);
  bool match(const LineData& expected, const LineData& seen, const bool poison[2]) const;
  bool resolve(u64 line, const std::vector<LineData>& bases, const LineData& seen, const bool poison[2]);

  const Config& cfg;
  std::map<u64, LineRecord> lines;
  std::map<std::pair<int, int>, u64> amo_old;
  std::set<std::pair<int, int>> io_seen;  // IO writes committed by an observation before their WrDone  // (agent, txn) -> old word at the point it took effect
  ErrorExpect errors[SLICES_IN_TB][64];
};
