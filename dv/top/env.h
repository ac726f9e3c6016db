// Testbench environment: two slices, 32 agents, fabric, memories and APB
#pragma once

#include <memory>

#include "agent.h"
#include "axi_mem.h"
#include "common.h"
#include "coverage.h"
#include "fabric.h"
#include "refmodel.h"

class Vtb_pair;
class VerilatedContext;

class Apb {
 public:
  struct Op {
    bool write;
    u32 addr;
    u32 data;
    std::function<void(u32, bool)> done;
  };
  std::deque<Op> ops;
  int phase = 0;  // 0 idle, 1 setup, 2 access
  // Accesses go on while rst_n is low instead of waiting for its release
  bool drive_in_reset = false;
  bool idle() const { return ops.empty() && phase == 0; }
};

class Env {
 public:
  Env(const Config& config, VerilatedContext* context);
  ~Env();

  void step();
  void run(u64 cycles);
  bool wait_until(const std::function<bool()>& done, u64 limit, const std::string& what);

  // Registers
  void apb_read(int slice, u32 addr, std::function<void(u32, bool)> done);
  void apb_write(int slice, u32 addr, u32 data, std::function<void(u32, bool)> done = nullptr);
  u32 read_reg(int slice, u32 addr, bool* slverr = nullptr);
  void write_reg(int slice, u32 addr, u32 data);

  // Phases of a test
  void start(bool check_build = true);
  void setup_registers(int slice);
  void reset_slice(int slice, int cycles, bool apb_in_first_cycle);
  // The two edges of a slice reset, for tests that act between them. rst_n rises between two
  // clock edges, so the first step after reset_release() is the first cycle out of reset.
  void reset_assert(int slice);
  void reset_release(int slice);
  bool slice_in_reset(int slice) const { return in_reset[slice]; }
  // CTRL.MIRROR_ON, CTRL.FILL_EN and NEARBY_MASK from the configuration, then STATUS.MIRROR_ACTIVE
  void mirror_on(int slice);
  // Software copy of every touched line of a slice's range into its partner's mirror region
  void copy_to_mirror(int slice);
  bool drain();
  void finish_checks();
  bool all_idle() const;

  // Addresses homed at a slice (or either slice when slice < 0)
  u64 random_line(int slice, int set = -1);
  u64 line_in_set(int slice, int set, int index);

  Config cfg;
  Rng rng;
  RefModel ref;
  Coverage cov;
  Fabric fabric;
  std::vector<std::unique_ptr<Agent>> agents;
  std::unique_ptr<AxiMem> mem[SLICES_IN_TB];
  Apb apb[SLICES_IN_TB];
  int sf_sets = 0;
  std::vector<u64> pool;

  // Port monitors
  std::function<void(int slice, int channel, const Flit& flit)> on_slice_out;
  std::function<void(int slice, int channel, const Flit& flit)> on_slice_in;
  std::function<void(int slice, u32 irq_status)> on_irq_status;
  std::function<void(int slice, int code, int node, int id, u64 addr)> on_log_entry;
  u64 dat_grants_out[SLICES_IN_TB] = {};

  // Mirroring as the testbench set it, and the record stream of each home
  struct MirrorRequest {
    int kind;
    u64 line;
    int node;
    int txn;
  };
  struct RecordStream {
    int next_seq = 0;
    int unretired = 0;
    int unretired_at_home = 0;  // by the MirrorAcks that have reached the home
    std::map<int, MirrorRequest> open;  // Fill, Fetch and HomeWrite by home tracker
    std::map<u64, int> owner;            // agent named by the last Grant record of a line
    std::map<u64, int> grant_unsent;     // Grant records whose grant has not left yet
    std::set<std::pair<u64, int>> owner_snooped;
    // Grants and owner snoops that left ahead of their records, which may still be queued at the home
    std::map<u64, int> grant_early;
    std::set<std::pair<u64, int>> snoop_early;
  };
  bool mirror_active[SLICES_IN_TB] = {};
  // Failover as seen at the ports: the Handover record sent, and the MirrorAck that retired it
  bool handover_sent[SLICES_IN_TB] = {};
  u64 handover_cycle[SLICES_IN_TB] = {};
  std::function<void(int old_home)> on_handover;
  // HandoverRefused has reached a slice that sent Handover
  std::function<void(int slice)> on_handover_refused;
  int handovers_refused[SLICES_IN_TB] = {};
  bool check_mirrored_bits = true;
  bool check_record_order = true;
  RecordStream stream[SLICES_IN_TB];

 private:
  void drive_slice(int slice);
  void sample_slice(int slice);
  void commit_slice(int slice);
  void service_irq(int slice);
  void drain_log(int slice, u32 status);
  void observe_out(int slice, int channel, const Flit& flit);
  void observe_mirror(int slice, int channel, const Flit& flit);

  Vtb_pair* top;
  VerilatedContext* ctx;
  bool in_reset[SLICES_IN_TB] = {true, true};
  u64 release_cycle[SLICES_IN_TB] = {};
  bool irq_busy[SLICES_IN_TB] = {};
  bool irq_seen[SLICES_IN_TB] = {};
  AxiMem::Drive mem_drive[SLICES_IN_TB];
  AxiMem::Sample mem_sample[SLICES_IN_TB];
  bool apb_ready[SLICES_IN_TB] = {};
  u32 apb_rdata[SLICES_IN_TB] = {};
  bool apb_err[SLICES_IN_TB] = {};
  std::map<u64, int> open_at_home;
  void count_request(int slice, const Flit& flit);
  void count_answer(int channel, const Flit& flit);
  void handover(int old_home);
};
