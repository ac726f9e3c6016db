#include "axi_mem.h"

#include "coverage.h"
#include "refmodel.h"

AxiMem::AxiMem(int slice_index, const Config& config, RefModel& model, Coverage& counters, u64 seed)
    : latency(config.mem_latency),
      latency_rand(config.mem_latency_rand),
      ready_bp(config.mem_ready_bp),
      poison_rate(config.mem_poison_rate),
      mirror_stall(config.get_int("mirror_stall", 0)),
      slice(slice_index),
      cfg(config),
      ref(model),
      cov(counters),
      rng(seed) {}

LineData AxiMem::line_or_initial(u64 axi_line) const {
  auto found = image.find(axi_line);
  if (found != image.end()) return found->second;
  // Mirror region lines start with the same contents as their home copy
  return initial_line(axi_line & ((1ULL << LINE_ADDR_W) - 1));
}

bool AxiMem::read_line(u64 axi_line, LineData& data, bool poison[2]) const {
  data = line_or_initial(axi_line);
  auto found = poisoned.find(axi_line);
  poison[0] = found != poisoned.end() && found->second[0];
  poison[1] = found != poisoned.end() && found->second[1];
  return true;
}

bool AxiMem::idle() const { return reads_open.empty() && aw_queue.empty() && w_queue.empty() && b_queue.empty(); }

void AxiMem::reset() {
  reads_open.clear();
  current_read = -1;
  aw_queue.clear();
  w_queue.clear();
  b_queue.clear();
  writes_open_per_line.clear();
  writes_open = 0;
  ar_waiting = Waiting();
  aw_waiting = Waiting();
}

AxiMem::Drive AxiMem::drive(bool in_reset) {
  Drive out;
  if (in_reset) return out;
  out.awready = !rng.percent(ready_bp);
  out.wready = !rng.percent(ready_bp);
  out.arready = !rng.percent(ready_bp) && (int)reads_open.size() < 64;
  if (mirror_stall > 0) {
    out.arready = out.arready && stall_ready(ar_waiting);
    out.awready = out.awready && stall_ready(aw_waiting);
  }
  // The address is known only from the cycle after valid rises, so a held write waits at least that long
  if (hold_mirror_writes) out.awready = out.awready && aw_waiting.seen && !aw_waiting.mirror;
  if (hold_aw) out.awready = false;
  if (hold_ar) out.arready = false;

  // A beat stays on the bus until taken
  if (current_read < 0 && !hold_reads) {
    std::vector<int> eligible;
    std::set<int> ids_seen;
    for (int i = 0; i < (int)reads_open.size(); ++i) {
      const Read& read = reads_open[(size_t)i];
      // Reads of one id return in order
      if (ids_seen.count(read.id)) continue;
      ids_seen.insert(read.id);
      if (read.ready > tb_cycle) continue;
      // Once a read has started it finishes unless interleaving is on
      if (!cfg.mem_interleave && read.beat > 0) {
        eligible.assign(1, i);
        break;
      }
      eligible.push_back(i);
    }
    if (!eligible.empty() && !rng.percent(ready_bp)) {
      bool started = false;
      for (int index : eligible)
        if (reads_open[(size_t)index].beat > 0 && !cfg.mem_interleave) started = true;
      current_read = started ? eligible[0] : eligible[(size_t)rng.range(0, (int)eligible.size() - 1)];
    }
  }
  if (current_read >= 0) {
    const Read& read = reads_open[(size_t)current_read];
    out.rvalid = true;
    out.rid = read.id;
    out.rline = line_or_initial(read.line);
    out.rbeat = read.beat;
    out.rlast = read.beat == 1;
    auto found = poisoned.find(read.line);
    bool stored_poison = found != poisoned.end() && found->second[(size_t)read.beat];
    out.ruser = stored_poison || ((read.poison_mask >> read.beat) & 1);
    out.rresp = read.resp;
    if (cfg.garble_poison && (out.ruser || read.resp != AXI_RESP_OKAY))
      for (int i = 0; i < BEAT_BYTES_TB; ++i) out.rline.b[read.beat * BEAT_BYTES_TB + i] ^= 0x5a;
  }

  if (!hold_b && !b_queue.empty() && b_queue.front().ready <= tb_cycle) {
    out.bvalid = true;
    out.bid = b_queue.front().id;
    out.bresp = b_queue.front().resp;
  }
  return out;
}

// An address is known from the cycle after valid rises, so every AR and AW
// waits at least one cycle and a mirror-region one waits mirror_stall cycles
bool AxiMem::stall_ready(const Waiting& waiting) const {
  return waiting.seen && (!waiting.mirror || waiting.cycles >= mirror_stall);
}

void AxiMem::note_waiting(Waiting& waiting, bool valid, bool ready, u64 addr) {
  if (!valid || ready) {
    waiting = Waiting();
    return;
  }
  waiting.seen = true;
  waiting.mirror = (addr >> AXI_MIRROR_BIT) & 1;
  waiting.cycles++;
}

void AxiMem::commit(const Sample& in, const Drive& driven) {
  note_waiting(ar_waiting, in.arvalid, driven.arready, in.araddr);
  note_waiting(aw_waiting, in.awvalid, driven.awready, in.awaddr);
  // Read address
  if (in.arvalid && driven.arready) {
    u64 line = in.araddr >> LINE_OFS_W;
    if (writes_open_per_line.count(line)) tb_fail("memory read of a line while a write of it is open");
    // The write is open from the master's side as soon as its AW is presented
    if (in.awvalid && (in.awaddr >> LINE_OFS_W) == line) tb_fail("memory read of a line while its write waits on AW");
    tb_trace("mem %d AR line 0x%llx", slice, (unsigned long long)line);
    if ((int)reads_open.size() >= MEM_READS) tb_fail("more than 32 memory reads open");
    Read read;
    read.id = in.arid;
    read.line = line;
    read.ready = tb_cycle + (u64)latency + (latency_rand > 0 ? (u64)rng.range(0, latency_rand) : 0);
    auto once = poison_once.find(line);
    if (once != poison_once.end()) {
      read.poison_mask = once->second;
      poison_once.erase(once);
    } else if (rng.permille(poison_rate)) {
      read.poison_mask = 1 << rng.range(0, 1);
    }
    auto error = error_once.find(line);
    if (error != error_once.end()) {
      read.resp = error->second;
      error_once.erase(error);
    }
    reads_open.push_back(read);
    reads++;
    if (on_ar) on_ar(line, tb_cycle);
  }

  // Read data
  if (driven.rvalid && in.rready) {
    Read& read = reads_open[(size_t)current_read];
    if (driven.ruser) {
      cov.hit("poison.memory_beat");
      ref.expect_error(slice, ERR_MEM_POISON, 0, 1);
      ref.expect_error(slice, ERR_POISON_FORWARDED, 0, 1);
    }
    if (driven.rresp == AXI_RESP_SLVERR) ref.expect_error(slice, ERR_MEM_SLVERR, 0, 1);
    if (driven.rresp == AXI_RESP_DECERR) ref.expect_error(slice, ERR_MEM_DECERR, 0, 1);
    if (driven.rresp != AXI_RESP_OKAY) ref.expect_error(slice, ERR_POISON_FORWARDED, 0, 1);
    if (driven.ruser || driven.rresp != AXI_RESP_OKAY) read.poison_mask |= 0x100;
    if (on_r_beat) on_r_beat(read.line, read.beat, driven.ruser || driven.rresp != AXI_RESP_OKAY, tb_cycle);
    read.beat++;
    if (read.beat == BEATS) {
      if (read.poison_mask & 0x100) {
        // At least one event per poisoned line read, at most one per beat
        if (read.resp == AXI_RESP_SLVERR) ref.expect_error(slice, ERR_MEM_SLVERR, 1, 0);
        else if (read.resp == AXI_RESP_DECERR) ref.expect_error(slice, ERR_MEM_DECERR, 1, 0);
        else ref.expect_error(slice, ERR_MEM_POISON, 1, 0);
        // A poisoned mirror read (Fill or Fetch) is answered FillFail, logged where sent and received
        // After a promotion the mirror region also holds home lines, whose reads are not Fills or Fetches
        if (((read.line >> LINE_ADDR_W) & 1) && !tb_promoted(slice)) {
          ref.expect_error(slice, ERR_MIRROR_FILL_FAIL, 1, 1);
          ref.expect_error(1 - slice, ERR_MIRROR_FILL_FAIL, 0, 1);
        }
      }
      if (on_last_r) on_last_r(read.line, tb_cycle);
      reads_open.erase(reads_open.begin() + current_read);
    }
    current_read = -1;
  }

  // Write address and data
  if (in.awvalid && driven.awready) {
    u64 line = in.awaddr >> LINE_OFS_W;
    tb_trace("mem %d AW line 0x%llx", slice, (unsigned long long)line);
    aw_queue.push_back({in.awid, line});
    writes_open_per_line[line]++;
    writes_open++;
    if (writes_open > MEM_WRITES) tb_fail("more than 16 memory writes open");
    if (on_aw) on_aw(line, tb_cycle);
  }
  if (in.wvalid && driven.wready) {
    u32 strb = in.wstrb;
    bool word = strb == 0xffu || strb == 0xff00u || strb == 0xff0000u || strb == 0xff000000u;
    if (strb != 0xffffffffu && strb != 0 && !word) {
      char text[120];
      snprintf(text, sizeof text, "memory write beat with strobes 0x%08x (line 0x%llx)", strb,
               aw_queue.empty() ? 0ULL : (unsigned long long)aw_queue.back().line);
      tb_fail(text);
    }
    w_queue.push_back({in.wstrb, in.wlast, in.wuser, in.wbeat});
  }
  while (!aw_queue.empty() && w_queue.size() >= 2) {
    Write write = aw_queue.front();
    aw_queue.pop_front();
    LineData& target = image.emplace(write.line, line_or_initial(write.line)).first->second;
    auto& poison = poisoned[write.line];
    u32 strobes[BEATS] = {};
    for (int beat = 0; beat < BEATS; ++beat) {
      WriteBeat data = w_queue.front();
      w_queue.pop_front();
      strobes[beat] = data.strb;
      if (data.last != (beat == 1)) tb_fail("WLAST on the wrong beat");
      for (int i = 0; i < BEAT_BYTES_TB; ++i)
        if ((data.strb >> i) & 1) target.b[beat * BEAT_BYTES_TB + i] = data.data.b[i];
      if (data.strb != 0) poison[(size_t)beat] = data.user;
    }
    if (poison[0] || poison[1]) cov.hit("poison.memory_write");
    if (on_write) on_write(write.line, poison[0] || poison[1], tb_cycle);
    if (on_write_strobes) on_write_strobes(write.line, strobes[0], strobes[1]);
    writes++;
    b_queue.push_back({write.id, tb_cycle + 4 + (u64)rng.range(0, latency_rand / 4 + 1), AXI_RESP_OKAY, write.line});
  }

  // Write response
  if (driven.bvalid && in.bready) {
    Response done = b_queue.front();
    b_queue.pop_front();
    auto count = writes_open_per_line.find(done.line);
    if (--count->second == 0) writes_open_per_line.erase(count);
    writes_open--;
    if (on_b) on_b(done.line, tb_cycle);
  }
}
