// Shared types of the top-level testbench
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "interface_defs.h"

using u8 = uint8_t;
using u32 = uint32_t;
using u64 = uint64_t;

enum Channel { CH_REQ = 0, CH_SNP = 1, CH_RSP = 2, CH_DAT = 3, CHANNELS = 4 };
enum CacheState { ST_I = 0, ST_S = 1, ST_E = 2, ST_M = 3 };

constexpr int FLIT_WORDS = 11;
constexpr int NODES = 64;
constexpr int SLICES_IN_TB = 2;
constexpr int BEAT_BYTES_TB = 32;

inline int slice_node(int slice) { return SLICE_NODE_BASE + slice; }
// Address of a line's copy in its partner's memory (addr[52] set)
inline u64 mirror_line(u64 line) { return line | (1ULL << LINE_ADDR_W); }
inline bool is_agent(int node) { return node >= 0 && node < AGENTS; }
const char* channel_name(int channel);
const char* state_name(int state);

// One flit of any channel, bit 0 in the low bit of w[0]
struct Flit {
  std::array<u32, FLIT_WORDS> w{};

  u64 get(int lsb, int width) const {
    unsigned __int128 acc = 0;
    int word = lsb / 32;
    for (int k = 2; k >= 0; --k) {
      acc <<= 32;
      if (word + k < FLIT_WORDS) acc |= w[word + k];
    }
    acc >>= (lsb % 32);
    if (width >= 64) return (u64)acc;
    return (u64)acc & ((1ULL << width) - 1);
  }

  void set(int lsb, int width, u64 value) {
    for (int b = 0; b < width; ++b) {
      int bit = lsb + b;
      u32 mask = 1u << (bit % 32);
      if ((value >> b) & 1)
        w[bit / 32] |= mask;
      else
        w[bit / 32] &= ~mask;
    }
  }

  bool bit(int position) const { return (w[position / 32] >> (position % 32)) & 1; }

  // Bits of the flit from lsb up to the channel width
  bool any_from(int lsb, int width) const {
    for (int b = lsb; b < width; ++b)
      if (bit(b)) return true;
    return false;
  }
};

struct LineData {
  std::array<u8, LINE_BYTES> b{};
  bool operator==(const LineData& other) const { return b == other.b; }
  bool operator!=(const LineData& other) const { return b != other.b; }
};

std::string hex_line(const LineData& data);

// Beat payload of a DAT flit
inline void put_beat(Flit& flit, const LineData& line, int beat) {
  for (int i = 0; i < BEAT_BYTES_TB; ++i) flit.set(DAT_DATA_LSB + 8 * i, 8, line.b[beat * BEAT_BYTES_TB + i]);
}
inline void get_beat(const Flit& flit, LineData& line, int beat) {
  for (int i = 0; i < BEAT_BYTES_TB; ++i)
    line.b[beat * BEAT_BYTES_TB + i] = (u8)flit.get(DAT_DATA_LSB + 8 * i, 8);
}

// Test configuration from plusargs
struct Config {
  std::string test = "smoke";
  u64 seed = 1;
  u64 max_cycles = 200000;
  int fabric_latency = 20;
  int fabric_jitter = 6;
  int agent_rx_stall = 0;      // percent of cycles an agent refuses a channel
  int slice_out_credit_bp = 0; // percent of freed fabric buffers returned late
  int slice_out_credit_delay = 4;
  int out_depth = 8;
  int mem_latency = 40;
  int mem_latency_rand = 0;    // extra 0..N cycles
  int mem_ready_bp = 0;        // percent of cycles a ready is low
  bool mem_interleave = true;
  int mem_poison_rate = 0;     // per mille of read beats
  int agent_sets = 16;
  int agent_ways = 4;
  int active_agents = AGENTS;
  int lines = 64;              // size of the random address pool
  int ops = 2000;              // operations per agent in random tests
  int issue_rate = 20;         // percent per cycle
  int store_rate = 40;
  int io_rate = 5;
  int evict_rate = 3;
  int max_open = MAX_OPEN_PER_AGENT;
  int progress_timeout = 20000;
  int resend_delay = -1;       // cycles from RetryGrant to resend, random 0..4 when negative
  int request_bound = 20000;
  int only_slice = -1;         // -1: both slices
  int sf_sets = 64;
  bool mirror_en = false;
  bool amo_en = false;
  bool dct_en = false;
  bool mirror_on = false;
  int mirror_slices = 3;       // slices that turn mirroring of their range on
  bool fill_en = false;
  u32 nearby_mask = 0;
  bool garble_poison = false;  // poisoned read beats return corrupted bytes
  bool trace = false;
  int trace_depth = 40;
  bool verbose_cov = false;
  std::map<std::string, std::string> extra;

  void parse(int argc, char** argv);
  int get_int(const std::string& key, int fallback) const;
};

// Seeded generator used by every component
struct Rng {
  std::mt19937_64 engine;
  explicit Rng(u64 seed = 1) : engine(seed) {}
  u64 next() { return engine(); }
  int range(int lo, int hi) { return lo + (int)(engine() % (u64)(hi - lo + 1)); }
  bool percent(int p) { return p > 0 && (int)(engine() % 100) < p; }
  bool permille(int p) { return p > 0 && (int)(engine() % 1000) < p; }
};

// Deterministic memory contents before the first write. Bit 7 of every byte is
// clear so that IO write bytes (bit 7 set) can never be mistaken for them.
u8 initial_byte(u64 line, int index);
LineData initial_line(u64 line);

int home_slice_of(u64 line);

// Slice that is home of each hashed range, as the testbench last saw it. A
// handover moves a range to the partner, whose memory keeps it at addr[52] set.
extern int tb_range_home[SLICES_IN_TB];
inline int current_home(u64 line) { return tb_range_home[home_slice_of(line)]; }
inline u64 current_home_axi_line(u64 line) {
  return current_home(line) == home_slice_of(line) ? line : mirror_line(line);
}
inline bool tb_promoted(int slice) { return tb_range_home[1 - slice] == slice; }

// Failure and trace reporting
void tb_fail(const std::string& reason);
bool tb_failed();
void tb_trace(const char* format, ...) __attribute__((format(printf, 1, 2)));
extern u64 tb_cycle;
const std::string& tb_failure();
void tb_trace_setup(bool all, int depth);
void tb_fail_later(const std::string& reason);
void tb_fail_deferred();
