#include "common.h"

#include <cstdarg>
#include <cstdlib>

u64 tb_cycle = 0;
int tb_range_home[SLICES_IN_TB] = {0, 1};

static bool failed = false;
static std::string failure;
static std::deque<std::string> trace_ring;
static bool trace_all = false;
static size_t trace_depth = 40;

const char* channel_name(int channel) {
  static const char* names[] = {"REQ", "SNP", "RSP", "DAT"};
  return channel >= 0 && channel < CHANNELS ? names[channel] : "?";
}

const char* state_name(int state) {
  static const char* names[] = {"I", "S", "E", "M"};
  return state >= 0 && state < 4 ? names[state] : "?";
}

std::string hex_line(const LineData& data) {
  std::string out;
  char text[4];
  for (int i = LINE_BYTES - 1; i >= 0; --i) {
    snprintf(text, sizeof text, "%02x", data.b[i]);
    out += text;
    if (i == BEAT_BYTES_TB) out += "_";
  }
  return out;
}

static u64 mix(u64 value) {
  value += 0x9e3779b97f4a7c15ULL;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ULL;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebULL;
  return value ^ (value >> 31);
}

u8 initial_byte(u64 line, int index) { return (u8)(mix(line * 64 + (u64)index) & 0x7f); }

LineData initial_line(u64 line) {
  LineData data;
  for (int i = 0; i < LINE_BYTES; ++i) data.b[i] = initial_byte(line, i);
  return data;
}

int home_slice_of(u64 line) {
  int hash = 0;
  for (int group = 0; group < 12; ++group) hash ^= (int)((line >> (4 * group)) & 0xf);
  return hash;
}

void tb_fail(const std::string& reason) {
  if (failed) return;
  failed = true;
  failure = reason;
  fprintf(stderr, "cycle %llu: %s\n", (unsigned long long)tb_cycle, reason.c_str());
  if (!trace_all) {
    fprintf(stderr, "last trace lines:\n");
    for (auto& line : trace_ring) fprintf(stderr, "  %s\n", line.c_str());
  }
}

static std::string deferred;

void tb_fail_later(const std::string& reason) {
  if (deferred.empty()) {
    deferred = reason;
    tb_trace("deferred failure: %s", reason.c_str());
  }
}

void tb_fail_deferred() {
  if (!deferred.empty()) tb_fail(deferred);
}

bool tb_failed() { return failed; }
const std::string& tb_failure() { return failure; }

void tb_trace_setup(bool all, int depth) {
  trace_all = all;
  trace_depth = (size_t)depth;
}

void tb_trace(const char* format, ...) {
  char text[512];
  int used = snprintf(text, sizeof text, "%8llu ", (unsigned long long)tb_cycle);
  va_list args;
  va_start(args, format);
  vsnprintf(text + used, sizeof text - (size_t)used, format, args);
  va_end(args);
  if (trace_all) {
    printf("%s\n", text);
    return;
  }
  trace_ring.push_back(text);
  while (trace_ring.size() > trace_depth) trace_ring.pop_front();
}

void Config::parse(int argc, char** argv) {
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.size() < 2 || arg[0] != '+') continue;
    size_t equals = arg.find('=');
    std::string key = arg.substr(1, equals == std::string::npos ? std::string::npos : equals - 1);
    std::string value = equals == std::string::npos ? "1" : arg.substr(equals + 1);
    extra[key] = value;
  }
  auto number = [&](const char* key, int& field) {
    auto found = extra.find(key);
    if (found != extra.end()) field = (int)strtol(found->second.c_str(), nullptr, 0);
  };
  auto flag = [&](const char* key, bool& field) {
    auto found = extra.find(key);
    if (found != extra.end()) field = strtol(found->second.c_str(), nullptr, 0) != 0;
  };
  if (extra.count("test")) test = extra["test"];
  // The build name sets its options and SF size; plusargs below may override them
  if (extra.count("build")) {
    const std::string& build = extra["build"];
    bool full = build.compare(0, 3, "def") == 0;
    mirror_en = amo_en = dct_en = mirror_on = full;
    size_t digits = build.find_first_of("0123456789");
    if (digits != std::string::npos) sf_sets = (int)strtol(build.c_str() + digits, nullptr, 10);
  }
  if (extra.count("seed")) seed = strtoull(extra["seed"].c_str(), nullptr, 0);
  if (extra.count("cycles")) max_cycles = strtoull(extra["cycles"].c_str(), nullptr, 0);
  number("fabric_latency", fabric_latency);
  number("fabric_jitter", fabric_jitter);
  number("agent_stall", agent_rx_stall);
  number("credit_bp", slice_out_credit_bp);
  number("credit_delay", slice_out_credit_delay);
  number("out_depth", out_depth);
  number("mem_latency", mem_latency);
  number("mem_latency_rand", mem_latency_rand);
  number("mem_bp", mem_ready_bp);
  flag("mem_interleave", mem_interleave);
  number("mem_poison", mem_poison_rate);
  number("agent_sets", agent_sets);
  number("agent_ways", agent_ways);
  number("agents", active_agents);
  number("lines", lines);
  number("ops", ops);
  number("issue", issue_rate);
  number("store", store_rate);
  number("io", io_rate);
  number("evict", evict_rate);
  number("max_open", max_open);
  number("progress_timeout", progress_timeout);
  number("resend_delay", resend_delay);
  number("request_bound", request_bound);
  number("slice", only_slice);
  number("sf_sets", sf_sets);
  flag("mirror_en", mirror_en);
  flag("amo_en", amo_en);
  flag("dct_en", dct_en);
  flag("mirror_on", mirror_on);
  number("mirror_slices", mirror_slices);
  flag("fill_en", fill_en);
  if (extra.count("nearby_mask")) nearby_mask = (u32)strtoul(extra["nearby_mask"].c_str(), nullptr, 0);
  flag("garble_poison", garble_poison);
  flag("trace", trace);
  number("trace_depth", trace_depth);
  flag("cov", verbose_cov);
}

int Config::get_int(const std::string& key, int fallback) const {
  auto found = extra.find(key);
  return found == extra.end() ? fallback : (int)strtol(found->second.c_str(), nullptr, 0);
}
