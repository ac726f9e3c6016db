#include "fabric.h"

static u32 queue_key(int src, int dst, int channel) { return (u32)((src * NODES + dst) * CHANNELS + channel); }

Fabric::Fabric(const Config& config, Rng& random)
    : out_depth(config.out_depth), out_credit_delay(config.slice_out_credit_delay), cfg(config), rng(random) {
  static const char* names[CHANNELS] = {"req", "snp", "rsp", "dat"};
  for (int channel = 0; channel < CHANNELS; ++channel) {
    out_credits[channel] = config.get_int(std::string(names[channel]) + "_credits", -1);
    out_return_lag[channel] = config.get_int(std::string(names[channel]) + "_credit_return", 1);
  }
}

Fabric::Queue& Fabric::queue(int src, int dst, int channel) {
  u32 key = queue_key(src, dst, channel);
  auto found = queues.find(key);
  if (found != queues.end()) return found->second;
  Queue& created = queues[key];
  created.src = src;
  created.dst = dst;
  created.channel = channel;
  by_dst[dst][channel].push_back(&created);
  return created;
}

u64 Fabric::delay() {
  int jitter = cfg.fabric_jitter > 0 ? rng.range(0, cfg.fabric_jitter) : 0;
  return (u64)(cfg.fabric_latency + jitter);
}

void Fabric::send(int src, int dst, int channel, const Flit& flit) {
  Queue& target = queue(src, dst, channel);
  u64 ready = tb_cycle + delay();
  auto extra = extra_delay.find(queue_key(src, dst, channel));
  if (extra != extra_delay.end()) ready += (u64)extra->second;
  // Order per pair and channel: never ahead of the previous message
  if (ready < target.last_ready) ready = target.last_ready;
  target.last_ready = ready;
  target.messages.push_back({ready, tb_cycle, flit});
}

void Fabric::hold(int src, int dst, int channel, bool on) {
  if (on)
    held.insert(queue_key(src, dst, channel));
  else
    held.erase(queue_key(src, dst, channel));
}

void Fabric::lag(int src, int dst, int channel, int cycles) {
  if (cycles > 0)
    extra_delay[queue_key(src, dst, channel)] = cycles;
  else
    extra_delay.erase(queue_key(src, dst, channel));
}

void Fabric::hold_credits(int slice, int channel, bool on) { credit_held[slice][channel] = on; }

bool Fabric::empty() const {
  for (auto& entry : queues)
    if (!entry.second.messages.empty()) return false;
  return true;
}

size_t Fabric::in_flight() const {
  size_t total = 0;
  for (auto& entry : queues) total += entry.second.messages.size();
  return total;
}

size_t Fabric::in_flight_to(int node) const {
  size_t total = 0;
  for (auto& entry : queues)
    if (entry.second.dst == node) total += entry.second.messages.size();
  return total;
}

std::vector<const Fabric::Message*> Fabric::waiting_for(int node, int channel) const {
  std::vector<const Message*> found;
  for (const Queue* candidate : by_dst[node][channel])
    for (const Message& message : candidate->messages) found.push_back(&message);
  return found;
}

Fabric::SliceDrive Fabric::drive_slice(int slice, bool in_reset, u64 cycles_out_of_reset) {
  SliceDrive out;
  if (in_reset) return out;
  int node = slice_node(slice);
  for (int channel = 0; channel < CHANNELS; ++channel) {
    // Inbound flit, one per cycle, against a slice credit
    std::vector<Queue*> ready;
    for (Queue* candidate : by_dst[node][channel]) {
      if (candidate->messages.empty()) continue;
      if (candidate->messages.front().ready > tb_cycle) continue;
      if (held.count(queue_key(candidate->src, candidate->dst, channel))) continue;
      ready.push_back(candidate);
    }
    u64& run = credit_wait_run[slice][channel];
    run = !ready.empty() && in_credits[slice][channel] == 0 ? run + 1 : 0;
    if (run > credit_wait_longest[slice][channel]) {
      credit_wait_longest[slice][channel] = run;
      credit_wait_longest_from[slice][channel] = tb_cycle + 1 - run;
    }
    if (run) credit_wait[slice][channel]++;
    if (in_credits[slice][channel] > 0) {
      if (!ready.empty()) {
        Queue* chosen = ready[rng.range(0, (int)ready.size() - 1)];
        out.valid[channel] = true;
        out.flit[channel] = chosen->messages.front().flit;
        if (on_deliver_slice) on_deliver_slice(chosen->src, node, channel, out.flit[channel]);
        chosen->messages.pop_front();
        in_credits[slice][channel]--;
        delivered[channel]++;
      }
    }

    // Outbound credit return, at most one pulse per cycle
    if (channel == CH_REQ) continue;
    if (out_initial_pending[slice] && cycles_out_of_reset >= (u64)out_credit_delay) {
      for (int c = 0; c < CHANNELS; ++c)
        out_to_return[slice][c] = c == CH_REQ ? 0 : out_credits[c] >= 0 ? out_credits[c] : out_depth;
      out_initial_pending[slice] = false;
    }
    auto& releases = out_release[slice][channel];
    while (!releases.empty() && *releases.begin() <= tb_cycle) {
      releases.erase(releases.begin());
      out_to_return[slice][channel]++;
    }
    if (out_to_return[slice][channel] > 0 && !credit_held[slice][channel]) {
      out.out_credit[channel] = true;
      out_to_return[slice][channel]--;
    }
  }
  return out;
}

void Fabric::slice_sent(int slice, int channel, const Flit& flit) {
  int node = slice_node(slice);
  // The buffer the flit took is freed later, sometimes much later
  u64 release = tb_cycle + (u64)out_return_lag[channel];
  if (rng.percent(cfg.slice_out_credit_bp)) release += (u64)rng.range(1, 30);
  out_release[slice][channel].insert(release);

  if (channel == CH_SNP) {
    int opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
    if (opcode >= REC_INV) {
      send(node, (int)flit.get(SNP_TGT_LSB, NODE_W), CH_SNP, flit);
      return;
    }
    u64 vector = flit.get(SNP_VEC_LSB, AGENTS);
    for (int agent = 0; agent < AGENTS; ++agent)
      if ((vector >> agent) & 1) send(node, agent, CH_SNP, flit);
    return;
  }
  int target = channel == CH_RSP ? (int)flit.get(RSP_TGT_LSB, NODE_W) : (int)flit.get(DAT_TGT_LSB, NODE_W);
  send(node, target, channel, flit);
}

void Fabric::slice_credit(int slice, int channel) { in_credits[slice][channel]++; }

void Fabric::deliver_agents(const AgentSink& sink) {
  for (int agent = 0; agent < AGENTS; ++agent) {
    for (int channel = 0; channel < CHANNELS; ++channel) {
      auto& list = by_dst[agent][channel];
      if (list.empty()) continue;
      if (rng.percent(cfg.agent_rx_stall)) continue;
      int count = (int)list.size();
      int start = rng.range(0, count - 1);
      for (int k = 0; k < count; ++k) {
        Queue* candidate = list[(start + k) % count];
        if (candidate->messages.empty()) continue;
        if (candidate->messages.front().ready > tb_cycle) continue;
        if (held.count(queue_key(candidate->src, candidate->dst, channel))) continue;
        if (!sink(agent, channel, candidate->messages.front().flit)) break;
        candidate->messages.pop_front();
        delivered[channel]++;
        break;
      }
    }
  }
}

void Fabric::reset_slice(int slice) {
  int node = slice_node(slice);
  for (auto& entry : queues) {
    Queue& target = entry.second;
    // FillData already sent answers a request of the partner's range, so it still arrives
    if (target.src == node && is_agent(target.dst) && target.channel == CH_DAT) {
      std::deque<Message> kept;
      for (auto& message : target.messages)
        if (message.flit.get(DAT_OPC_LSB, DAT_OPC_W) == (u64)DAT_FILL_DATA) kept.push_back(message);
      target.messages = kept;
    } else if (target.src == node || target.dst == node) {
      target.messages.clear();
    }
    // Forwarded data of the slice's lines goes with the agents' copies
    if (is_agent(target.src) && is_agent(target.dst) && target.channel == CH_DAT) {
      std::deque<Message> kept;
      for (auto& message : target.messages)
        if (home_slice_of(message.flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W) != slice) kept.push_back(message);
      target.messages = kept;
    }
  }
  for (int channel = 0; channel < CHANNELS; ++channel) {
    in_credits[slice][channel] = 0;
    out_to_return[slice][channel] = 0;
    out_release[slice][channel].clear();
  }
  out_initial_pending[slice] = true;
}
