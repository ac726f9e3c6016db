// AXI4 slave memory of one slice, with latency, backpressure and error injection
#pragma once

#include "common.h"

// AXI4 response codes. "Scilla-HN interface" names these responses but gives no values, so they are
// the AXI4 protocol's own.
constexpr int AXI_RESP_OKAY = 0;
constexpr int AXI_RESP_SLVERR = 2;
constexpr int AXI_RESP_DECERR = 3;

class RefModel;
class Coverage;

class AxiMem {
 public:
  struct Drive {
    bool awready = false, wready = false, arready = false;
    bool rvalid = false, rlast = false, ruser = false;
    int rid = 0, rresp = 0;
    LineData rline;  // beat data is taken from rbeat of this line
    int rbeat = 0;
    bool bvalid = false;
    int bid = 0, bresp = 0;
  };
  struct Sample {
    bool awvalid, wvalid, arvalid, rready, bready;
    int awid, arid;
    u64 awaddr, araddr;
    u32 wstrb;
    bool wlast, wuser;
    LineData wbeat;  // bytes 0..31 hold the beat
  };

  AxiMem(int slice, const Config& config, RefModel& ref, Coverage& cov, u64 seed);

  Drive drive(bool in_reset);
  void commit(const Sample& sample, const Drive& driven);
  void reset();
  bool idle() const;

  bool read_line(u64 axi_line, LineData& data, bool poison[2]) const;
  LineData line_or_initial(u64 axi_line) const;

  // Injection for directed tests: next read of the line poisons these beats
  void poison_next_read(u64 axi_line, int beat_mask) { poison_once[axi_line] = beat_mask; }
  void error_next_read(u64 axi_line, int resp) { error_once[axi_line] = resp; }
  // Stored poison: every read returns it until the beat is written again
  void poison_stored(u64 axi_line, int beat_mask) {
    for (int beat = 0; beat < BEATS; ++beat)
      if ((beat_mask >> beat) & 1) poisoned[axi_line][(size_t)beat] = true;
  }
  // Backdoor write, as software copying a line
  void write_line(u64 axi_line, const LineData& data) {
    image[axi_line] = data;
    poisoned.erase(axi_line);
  }
  int latency;
  int latency_rand;
  int ready_bp;
  int poison_rate;
  bool hold_reads = false;
  int mirror_stall = 0;  // cycles a mirror-region AR or AW waits for ready
  // Mirror-region writes wait at AW for as long as this is set
  bool hold_mirror_writes = false;
  // Every AW or AR waits for ready, or every B stays back, for as long as these are set
  bool hold_aw = false;
  bool hold_ar = false;
  bool hold_b = false;

  u64 reads = 0, writes = 0;
  std::function<void(u64 axi_line, u64 cycle)> on_ar;
  std::function<void(u64 axi_line, u64 cycle)> on_last_r;
  std::function<void(u64 axi_line, int beat, bool poisoned, u64 cycle)> on_r_beat;
  std::function<void(u64 axi_line, bool poisoned, u64 cycle)> on_write;
  // Strobes of both beats of a line write, when its data is taken
  std::function<void(u64 axi_line, u32 strobe0, u32 strobe1)> on_write_strobes;
  std::function<void(u64 axi_line, u64 cycle)> on_aw;
  std::function<void(u64 axi_line, u64 cycle)> on_b;
  bool write_open(u64 axi_line) const { return writes_open_per_line.count(axi_line) != 0; }
  // An AR or AW is presented and not yet taken
  bool address_waiting() const { return ar_waiting.seen || aw_waiting.seen; }

 private:
  struct Read {
    int id;
    u64 line;
    u64 ready;
    int beat = 0;
    int poison_mask = 0;
    int resp = 0;
  };
  struct Write {
    int id;
    u64 line;
  };
  struct WriteBeat {
    u32 strb;
    bool last, user;
    LineData data;
  };
  struct Response {
    int id;
    u64 ready;
    int resp;
    u64 line;
  };

  int slice;
  const Config& cfg;
  RefModel& ref;
  Coverage& cov;
  Rng rng;
  std::map<u64, LineData> image;
  std::map<u64, std::array<bool, 2>> poisoned;
  std::map<u64, int> poison_once;
  std::map<u64, int> error_once;
  std::deque<Read> reads_open;
  int current_read = -1;  // index of the read whose beat is on the bus
  std::deque<Write> aw_queue;
  std::deque<WriteBeat> w_queue;
  std::deque<Response> b_queue;
  std::map<u64, int> writes_open_per_line;
  int writes_open = 0;
  bool ready_aw = false, ready_w = false, ready_ar = false;
  struct Waiting {
    bool seen = false;
    bool mirror = false;
    int cycles = 0;
  };
  Waiting ar_waiting, aw_waiting;
  bool stall_ready(const Waiting& waiting) const;
  static void note_waiting(Waiting& waiting, bool valid, bool ready, u64 addr);
};
