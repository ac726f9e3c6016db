// Mesh model: per (source, destination, channel) order, random delay, credits at slice ports
#pragma once

#include "common.h"

class Fabric {
 public:
  struct Message {
    u64 ready;
    u64 sent;
    Flit flit;
  };
  struct Queue {
    int src, dst, channel;
    u64 last_ready = 0;
    std::deque<Message> messages;
  };
  // What a slice port sees in one cycle
  struct SliceDrive {
    bool valid[CHANNELS] = {};
    Flit flit[CHANNELS];
    bool out_credit[CHANNELS] = {};
  };
  using AgentSink = std::function<bool(int agent, int channel, const Flit& flit)>;
  using Observer = std::function<void(int src, int dst, int channel, const Flit& flit)>;

  Fabric(const Config& config, Rng& rng);

  void send(int src, int dst, int channel, const Flit& flit);
  void hold(int src, int dst, int channel, bool on);
  // Extra latency for every later message of one pair and channel
  void lag(int src, int dst, int channel, int cycles);
  void hold_credits(int slice, int channel, bool on);
  bool empty() const;
  size_t in_flight() const;
  size_t in_flight_to(int node) const;
  // Messages still in the fabric for one node and channel
  std::vector<const Message*> waiting_for(int node, int channel) const;

  // Per cycle, before the clock edge
  SliceDrive drive_slice(int slice, bool in_reset, u64 cycles_out_of_reset);
  // Per cycle, values sampled before the edge
  void slice_sent(int slice, int channel, const Flit& flit);
  void slice_credit(int slice, int channel);
  void deliver_agents(const AgentSink& sink);
  void reset_slice(int slice);

  Observer on_deliver_slice;  // flit entering a slice port
  int out_depth;
  int out_credit_delay;
  // Per outbound channel: credits given after reset, and cycles from a flit to the return of its credit
  int out_credits[CHANNELS];
  int out_return_lag[CHANNELS];
  u64 delivered[CHANNELS] = {};
  // Cycles in which a flit was ready for a slice port that had no credit out
  u64 credit_wait[SLICES_IN_TB][CHANNELS] = {};
  u64 credit_wait_longest[SLICES_IN_TB][CHANNELS] = {};
  u64 credit_wait_longest_from[SLICES_IN_TB][CHANNELS] = {};
  // Length of the wait that is still running, zero when the port took a flit or had none waiting
  u64 credit_wait_now(int slice, int channel) const { return credit_wait_run[slice][channel]; }

 private:
  Queue& queue(int src, int dst, int channel);
  u64 delay();

  const Config& cfg;
  Rng& rng;
  std::map<u32, Queue> queues;
  std::vector<Queue*> by_dst[NODES][CHANNELS];
  std::set<u32> held;
  std::map<u32, int> extra_delay;
  bool credit_held[SLICES_IN_TB][CHANNELS] = {};
  int in_credits[SLICES_IN_TB][CHANNELS] = {};
  int out_to_return[SLICES_IN_TB][CHANNELS] = {};
  std::multiset<u64> out_release[SLICES_IN_TB][CHANNELS];
  bool out_initial_pending[SLICES_IN_TB] = {true, true};
  u64 credit_wait_run[SLICES_IN_TB][CHANNELS] = {};
};
