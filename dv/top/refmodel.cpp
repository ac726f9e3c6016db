#include "refmodel.h"

#include <algorithm>

RefModel::RefModel(const Config& config) : cfg(config) {}

RefModel::LineRecord& RefModel::record(u64 line) {
  auto found = lines.find(line);
  if (found != lines.end()) return found->second;
  LineRecord& created = lines[line];
  created.golden = initial_line(line);
  created.history.push_back({0, created.golden});
  touched.insert(line);
  return created;
}

void RefModel::commit(u64 line, LineData data) {
  LineRecord& entry = record(line);
  tb_trace("model: line 0x%llx now %s", (unsigned long long)line, hex_line(data).c_str());
  entry.golden = data;
  entry.history.push_back({tb_cycle, data});
  if (on_change) on_change(line);
  // Old versions matter only to IO reads still open
  if (entry.history.size() > 64) entry.history.erase(entry.history.begin(), entry.history.begin() + 32);
}

bool RefModel::match(const LineData& expected, const LineData& seen, const bool poison[2]) const {
  for (int i = 0; i < LINE_BYTES; ++i) {
    if (poison[i / BEAT_BYTES_TB]) continue;
    if (expected.b[i] != seen.b[i]) return false;
  }
  return true;
}

static u64 word_at(const LineData& data, int offset) {
  u64 value = 0;
  for (int i = 0; i < 8; ++i) value |= (u64)data.b[offset + i] << (8 * i);
  return value;
}

static u64 amo_result(int op, u64 old, u64 a, u64 b) {
  switch (op) {
    case AMO_ADD: return old + a;
    case AMO_AND: return old & a;
    case AMO_OR: return old | a;
    case AMO_XOR: return old ^ a;
    case AMO_SWAP: return a;
    case AMO_CAS: return old == a ? b : old;
    case AMO_SMIN: return (int64_t)old < (int64_t)a ? old : a;
    case AMO_SMAX: return (int64_t)old > (int64_t)a ? old : a;
    case AMO_UMIN: return old < a ? old : a;
    case AMO_UMAX: return old > a ? old : a;
    default: return old;
  }
}

static LineData apply_write(const LineData& base, const RefModel::PendingWrite& write) {
  LineData out = base;
  if (write.amo) {
    u64 next = amo_result(write.amo_op, word_at(base, write.offset), write.opa, write.opb);
    for (int i = 0; i < 8; ++i) out.b[write.offset + i] = (u8)(next >> (8 * i));
    return out;
  }
  for (int i = 0; i < LINE_BYTES; ++i)
    if ((write.mask >> i) & 1) out.b[i] = write.data.b[i];
  return out;
}

// Find an order of the open IO writes that explains the value seen, and commit
// the writes that it needs. bases[0] is the present value.
bool RefModel::resolve(u64 line, const std::vector<LineData>& bases, const LineData& seen, const bool poison[2]) {
  LineRecord& entry = record(line);
  for (const LineData& base : bases)
    if (match(base, seen, poison)) return true;

  std::vector<int> order(entry.pending.size());
  for (size_t i = 0; i < order.size(); ++i) order[i] = (int)i;
  size_t count = order.size();
  if (count == 0) return false;
  // Every ordered subset, smallest first, on top of the present value. With
  // many AMOs open on one contended line we try only one or two of them, which
  // covers an answer still queued behind the next grant of the line.
  size_t largest = count > 5 ? 2 : count;
  for (size_t size = 1; size <= largest; ++size) {
    std::vector<bool> pick(count, false);
    std::fill(pick.begin(), pick.begin() + size, true);
    do {
      std::vector<int> chosen;
      for (size_t i = 0; i < count; ++i)
        if (pick[i]) chosen.push_back((int)i);
      do {
        LineData value = bases[0];
        for (int index : chosen) value = apply_write(value, entry.pending[index]);
        if (match(value, seen, poison)) {
          for (int index : chosen) {
            const PendingWrite& write = entry.pending[(size_t)index];
            if (write.amo) amo_old[{write.agent, write.txn}] = word_at(entry.golden, write.offset);
            else io_seen.insert({write.agent, write.txn});
            commit(line, apply_write(entry.golden, write));
          }
          std::vector<PendingWrite> rest;
          for (size_t i = 0; i < count; ++i)
            if (!pick[i]) rest.push_back(entry.pending[i]);
          entry.pending = rest;
          return true;
        }
      } while (std::next_permutation(chosen.begin(), chosen.end()));
    } while (std::prev_permutation(pick.begin(), pick.end()));
  }
  return false;
}

void RefModel::on_store(int agent, u64 line, int offset, u64 value) {
  LineRecord& entry = record(line);
  if (entry.holder[agent] != ST_M && entry.holder[agent] != ST_E) {
    char text[160];
    snprintf(text, sizeof text, "agent %d stored to line 0x%llx in state %s", agent, (unsigned long long)line,
             state_name(entry.holder[agent]));
    tb_fail(text);
  }
  LineData next = entry.golden;
  for (int i = 0; i < 8; ++i) next.b[offset + i] = (u8)(value >> (8 * i));
  commit(line, next);
}

void RefModel::check_load(int agent, u64 line, int offset, u64 value) {
  LineRecord& entry = record(line);
  u64 expected = 0;
  for (int i = 0; i < 8; ++i) expected |= (u64)entry.golden.b[offset + i] << (8 * i);
  loads_checked++;
  if (expected != value) {
    char text[200];
    snprintf(text, sizeof text, "agent %d load line 0x%llx offset %d: expected 0x%016llx, seen 0x%016llx", agent,
             (unsigned long long)line, offset, (unsigned long long)expected, (unsigned long long)value);
    tb_fail(text);
  }
}

void RefModel::check_install(int agent, u64 line, const LineData& data, const bool poison[2], const char* what) {
  installs_checked++;
  if (poison[0] || poison[1]) poisoned_seen++;
  LineRecord& entry = record(line);
  if (resolve(line, {entry.golden}, data, poison)) return;
  char text[400];
  snprintf(text, sizeof text, "agent %d %s line 0x%llx: expected %s, seen %s (poison %d%d, %zu IO writes open)", agent,
           what, (unsigned long long)line, hex_line(entry.golden).c_str(), hex_line(data).c_str(), poison[0],
           poison[1], entry.pending.size());
  tb_fail(text);
}

void RefModel::check_io_read(int agent, u64 line, u64 issued, const LineData& data, const bool poison[2]) {
  io_reads_checked++;
  if (poison[0] || poison[1]) poisoned_seen++;
  LineRecord& entry = record(line);
  // Legal: the value at issue, any value made while the read was open, or an open IO write
  std::vector<LineData> bases{entry.golden};
  for (size_t i = 0; i < entry.history.size(); ++i) {
    bool current_at_issue = i + 1 == entry.history.size() || entry.history[i + 1].cycle > issued;
    if (entry.history[i].cycle >= issued || current_at_issue) bases.push_back(entry.history[i].data);
  }
  if (resolve(line, bases, data, poison)) return;
  char text[400];
  snprintf(text, sizeof text, "agent %d IO read line 0x%llx: latest %s, seen %s", agent, (unsigned long long)line,
           hex_line(entry.golden).c_str(), hex_line(data).c_str());
  tb_fail(text);
}

LineData RefModel::io_write_pattern(u64 line) {
  LineRecord& entry = record(line);
  u8 tag = entry.io_tag++;
  LineData pattern;
  for (int i = 0; i < LINE_BYTES; ++i) pattern.b[i] = (u8)(0x80 | ((tag * 7 + i) & 0x7f));
  return pattern;
}

void RefModel::io_write_issued(int agent, int txn, u64 line, u64 mask, const LineData& data) {
  tb_trace("model: agent %d txn %d IO write line 0x%llx mask 0x%016llx tag byte 0x%02x", agent, txn,
           (unsigned long long)line, (unsigned long long)mask, data.b[0]);
  record(line).pending.push_back({agent, txn, mask, data, tb_cycle});
  if (on_change) on_change(line);
}

void RefModel::io_write_done(int agent, int txn, u64 line) {
  LineRecord& entry = record(line);
  bool open = false;
  for (auto& write : entry.pending)
    if (write.agent == agent && write.txn == txn && !write.amo) open = true;
  if (!open && !io_seen.count({agent, txn})) {
    tb_fail("WrDone for agent " + std::to_string(agent) + " txn " + std::to_string(txn) + " with no IO write open");
    return;
  }
  io_seen.erase({agent, txn});
  for (size_t i = 0; i < entry.pending.size(); ++i) {
    if (entry.pending[i].agent != agent || entry.pending[i].txn != txn) continue;
    // Not seen by anyone yet, so it takes effect now
    PendingWrite write = entry.pending[i];
    entry.pending.erase(entry.pending.begin() + (long)i);
    commit(line, apply_write(entry.golden, write));
    return;
  }
}

void RefModel::amo_issued(int agent, int txn, u64 line, int offset, int op, u64 opa, u64 opb) {
  PendingWrite write{agent, txn, 0, LineData(), tb_cycle};
  write.amo = true;
  write.amo_op = op;
  write.offset = offset & ~7;
  write.opa = opa;
  write.opb = opb;
  record(line).pending.push_back(write);
  if (on_change) on_change(line);
}

void RefModel::amo_done(int agent, int txn, u64 line, u64 old_value, bool poisoned) {
  LineRecord& entry = record(line);
  u64 expected = 0;
  bool known = false;
  auto seen = amo_old.find({agent, txn});
  if (seen != amo_old.end()) {
    expected = seen->second;
    known = true;
    amo_old.erase(seen);
  }
  for (size_t i = 0; i < entry.pending.size() && !known; ++i) {
    if (entry.pending[i].agent != agent || entry.pending[i].txn != txn) continue;
    PendingWrite write = entry.pending[i];
    entry.pending.erase(entry.pending.begin() + (long)i);
    expected = word_at(entry.golden, write.offset);
    known = true;
    // A poisoned word is left alone
    if (!poisoned) commit(line, apply_write(entry.golden, write));
  }
  if (poisoned) return;
  if (!known || expected != old_value) {
    char text[200];
    snprintf(text, sizeof text, "agent %d AMO line 0x%llx: old value expected 0x%016llx, seen 0x%016llx", agent,
             (unsigned long long)line, (unsigned long long)expected, (unsigned long long)old_value);
    tb_fail(text);
  }
}

void RefModel::on_state(int agent, u64 line, int state) {
  LineRecord& entry = record(line);
  entry.holder[agent] = (u8)state;
  if (on_change && (state == ST_E || state == ST_M)) on_change(line);
  int writers = 0;
  int readers = 0;
  for (int a = 0; a < AGENTS; ++a) {
    if (entry.holder[a] == ST_E || entry.holder[a] == ST_M) writers++;
    if (entry.holder[a] == ST_S) readers++;
  }
  if (writers > 1 || (writers == 1 && readers > 0)) {
    std::string holders;
    for (int a = 0; a < AGENTS; ++a)
      if (entry.holder[a] != ST_I) holders += " " + std::to_string(a) + ":" + state_name(entry.holder[a]);
    char text[300];
    snprintf(text, sizeof text, "line 0x%llx has %d writers and %d readers after agent %d went %s; holders%s",
             (unsigned long long)line, writers, readers, agent, state_name(state), holders.c_str());
    tb_fail(text);
  }
}

void RefModel::expect_error(int slice, int code, long min_add, long max_add) {
  errors[slice][code].min += min_add;
  errors[slice][code].max += max_add;
}

void RefModel::on_log_entry(int slice, int code, int node, int id, u64 addr) {
  tb_trace("slice %d log code %d node %d id %d addr 0x%llx", slice, code, node, id, (unsigned long long)addr);
  if (code <= 0 || code >= 64) {
    tb_fail("error log entry with code " + std::to_string(code));
    return;
  }
  ErrorExpect& expect = errors[slice][code];
  expect.logged++;
  if (expect.logged > expect.max) {
    char text[200];
    snprintf(text, sizeof text, "slice %d logged unexpected error code %d (node %d, id %d, addr 0x%llx)", slice, code,
             node, id, (unsigned long long)addr);
    tb_fail(text);
  }
}

void RefModel::check_counts(int slice, const std::vector<u32>& counts) {
  for (int code = 0; code < (int)counts.size(); ++code) {
    const ErrorExpect& expect = errors[slice][code];
    long seen = counts[code];
    if (seen < expect.min || seen > expect.max) {
      char text[200];
      snprintf(text, sizeof text, "slice %d ERR_COUNT[%d] is %ld, expected %ld to %ld", slice, code, seen, expect.min,
               expect.max);
      tb_fail(text);
      return;
    }
  }
}

void RefModel::slice_reset(int slice, const std::function<LineData(u64)>& memory_line) {
  for (auto& entry : lines) {
    if (home_slice_of(entry.first) != slice) continue;
    LineRecord& line = entry.second;
    line.pending.clear();
    line.holder.fill(ST_I);
    // An IO write or AMO whose answer the reset dropped may already be in memory
    LineData restarted = memory_line(entry.first);
    bool changed = restarted != line.golden;
    line.golden = restarted;
    line.history.clear();
    line.history.push_back({tb_cycle, line.golden});
    if (changed && on_change) on_change(entry.first);
  }
}

void RefModel::final_check(const std::function<bool(u64, LineData&, bool[2])>& memory_line) {
  for (auto& entry : lines) {
    LineRecord& line = entry.second;
    for (int a = 0; a < AGENTS; ++a) {
      if (line.holder[a] != ST_I) {
        tb_fail("agent " + std::to_string(a) + " still holds a line after the drain");
        return;
      }
    }
    if (!line.pending.empty()) {
      tb_fail("IO write still open after the drain");
      return;
    }
    LineData memory;
    bool poison[2] = {false, false};
    if (!memory_line(entry.first, memory, poison)) continue;
    if (!match(line.golden, memory, poison)) {
      char text[400];
      snprintf(text, sizeof text, "memory line 0x%llx after drain: expected %s, seen %s",
               (unsigned long long)entry.first, hex_line(line.golden).c_str(), hex_line(memory).c_str());
      tb_fail(text);
      return;
    }
  }
}
