#include "agent.h"

#include "coverage.h"
#include "fabric.h"
#include "refmodel.h"

Agent::Agent(int agent_id, const Config& config, Fabric& mesh, RefModel& model, Coverage& counters, u64 seed)
    : id(agent_id), cfg(config), fabric(mesh), ref(model), cov(counters), rng(seed) {}

int Agent::state(u64 line) const {
  auto found = cache.find(line);
  return found == cache.end() ? ST_I : found->second.state;
}

int Agent::resends_pending() const {
  int count = 0;
  for (auto& entry : open)
    if (entry.second.resend_due || entry.second.redirect_due) count++;
  return count;
}

int Agent::redirects_waiting(int home) const {
  int count = 0;
  for (auto& entry : open)
    if (entry.second.redirect_due && entry.second.home == home) count++;
  return count;
}

int Agent::free_txn() {
  for (int k = 0; k < 256; ++k) {
    int txn = (next_txn + k) & 0xff;
    if (!open.count(txn)) {
      next_txn = (txn + 1) & 0xff;
      return txn;
    }
  }
  return -1;
}

void Agent::set_state(u64 line, int next) {
  CacheLine& entry = cache[line];
  entry.state = next;
  ref.on_state(id, line, next);
  if (next == ST_I && !busy_lines.count(line)) cache.erase(line);
}

void Agent::send(int dst, int channel, const Flit& flit) { txq[channel].push_back({dst, flit}); }

// Make a way for a line about to be requested
bool Agent::make_room(u64 line) {
  if (cache.count(line)) return true;
  int set = set_of(line);
  std::vector<u64> members;
  std::vector<u64> victims;
  for (auto& entry : cache) {
    if (set_of(entry.first) != set) continue;
    members.push_back(entry.first);
    if (!busy_lines.count(entry.first) && entry.second.state != ST_I) victims.push_back(entry.first);
  }
  if ((int)members.size() >= cfg.agent_ways) {
    if (victims.empty()) return false;
    evict(victims[rng.range(0, (int)victims.size() - 1)]);
  }
  cache[line] = CacheLine();
  return true;
}

void Agent::write_back(int opcode, int home, u64 line, int xid, const CacheLine& entry, bool mirrored) {
  int targets[2] = {slice_node(home), slice_node(partner_of(home))};
  for (int t = 0; t < (mirrored ? 2 : 1); ++t) {
    Flit flit;
    flit.set(DAT_OPC_LSB, DAT_OPC_W, (u64)opcode);
    flit.set(DAT_SRC_LSB, NODE_W, (u64)id);
    flit.set(DAT_TGT_LSB, NODE_W, (u64)targets[t]);
    flit.set(DAT_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
    flit.set(DAT_MIRRORED_LSB, 1, mirrored ? 1 : 0);
    if (opcode != DAT_VICTIM_WB) flit.set(DAT_XID_LSB, XID_W, (u64)xid);
    if (entry.state == ST_M) {
      flit.set(DAT_STATE_LSB, DAT_STATE_W, GRANT_M);
      for (int beat = 0; beat < BEATS; ++beat) {
        flit.set(DAT_BEAT_LSB, 1, (u64)beat);
        flit.set(DAT_POISON_LSB, 1, entry.poison[beat] ? 1 : 0);
        put_beat(flit, entry.data, beat);
        send(targets[t], CH_DAT, flit);
      }
    } else {
      flit.set(DAT_STATE_LSB, DAT_STATE_W, GRANT_E);
      flit.set(DAT_HDR_ONLY_LSB, 1, 1);
      send(targets[t], CH_DAT, flit);
    }
  }
}

void Agent::evict(u64 line) {
  auto found = cache.find(line);
  if (found == cache.end() || found->second.state == ST_I) return;
  CacheLine entry = found->second;
  int home = home_for(line);
  if (entry.state == ST_S) {
    Flit flit;
    flit.set(REQ_OPC_LSB, REQ_OPC_W, REQ_CLEAN_EVICT);
    flit.set(REQ_SRC_LSB, NODE_W, (u64)id);
    flit.set(REQ_TGT_LSB, NODE_W, (u64)slice_node(home));
    flit.set(REQ_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
    send(slice_node(home), CH_REQ, flit);
    cov.hit("agent.clean_evict");
  } else {
    write_back(DAT_VICTIM_WB, home, line, 0, entry, entry.mirrored);
    cov.hit(entry.state == ST_M ? "agent.victim_dirty" : "agent.victim_clean");
  }
  victim_sent.insert(line);
  tb_trace("agent %d evicts 0x%llx from %s", id, (unsigned long long)line, state_name(entry.state));
  set_state(line, ST_I);
}

void Agent::send_request(Request& request) {
  Flit flit;
  flit.set(REQ_OPC_LSB, REQ_OPC_W, (u64)request.opcode);
  flit.set(REQ_SRC_LSB, NODE_W, (u64)id);
  int target = request.target >= 0 ? request.target : request.home;
  flit.set(REQ_TGT_LSB, NODE_W, (u64)slice_node(target));
  flit.set(REQ_TXN_LSB, TXN_W, (u64)request.txn);
  if (request.stray_bit >= 0) flit.set(request.stray_bit, 1, 1);
  flit.set(REQ_ADDR_LSB, ADDR_W, request.addr);
  if (request.rsv >= 0) {
    flit.set(REQ_RESEND_LSB, 1, 1);
    flit.set(REQ_RSV_TRK_LSB, TRK_W, (u64)request.rsv);
  }
  if (request.opcode == REQ_WR_IO) flit.set(REQ_MASK_LSB, MASK_W, request.mask);
  if (request.opcode == REQ_AMO) {
    flit.set(REQ_AMO_OP_LSB, REQ_AMO_OP_W, (u64)request.amo_op);
    flit.set(REQ_OPA_LSB, WORD_W, request.opa);
    if (request.amo_op == AMO_CAS || request.force_opb) flit.set(REQ_OPB_LSB, WORD_W, request.opb);
  }
  request.sent = tb_cycle;
  send(slice_node(target), CH_REQ, flit);
  tb_trace("agent %d sends opc %d txn %d line 0x%llx%s", id, request.opcode, request.txn,
           (unsigned long long)request.line, request.rsv >= 0 ? " (resend)" : "");
}

bool Agent::start(int op, u64 line, int offset, u64 value, u64 mask) {
  if (busy_lines.count(line) && !(op == OP_RDIO && repeat_rdio)) return false;
  int home = home_for(line);
  int current = state(line);
  if (op == OP_LOAD && current != ST_I) {
    do_load(line, offset);
    return true;
  }
  if (op == OP_STORE && (current == ST_E || current == ST_M)) {
    do_store(line, offset, value);
    return true;
  }
  if (op == OP_EVICT) {
    if (current == ST_I) return false;
    evict(line);
    return true;
  }
  if (open_at[home] + redirects_waiting(home) >= cfg.max_open) return false;
  int txn = free_txn();
  if (txn < 0) return false;

  Request request;
  request.txn = txn;
  request.home = home;
  request.line = line;
  request.addr = line << LINE_OFS_W;
  request.op = op;
  request.offset = offset;
  request.value = value;
  switch (op) {
    case OP_LOAD:
      if (!make_room(line)) return false;
      request.opcode = REQ_RD_SHARED;
      break;
    case OP_STORE:
    case OP_RDOWN:
      if (current == ST_S) {
        request.opcode = REQ_UPGRADE;
      } else {
        if (!make_room(line)) return false;
        request.opcode = REQ_RD_OWN;
      }
      break;
    case OP_RDIO:
      request.opcode = REQ_RD_IO;
      break;
    case OP_WRIO:
      request.opcode = REQ_WR_IO;
      request.mask = mask;
      request.wdata = ref.io_write_pattern(line);
      ref.io_write_issued(id, txn, line, mask, request.wdata);
      break;
    case OP_AMO:
      request.opcode = REQ_AMO;
      request.addr = (line << LINE_OFS_W) + (u64)(offset & ~7);
      request.amo_op = (int)mask;
      request.opa = value;
      request.opb = value ^ 0x5a5a5a5a5a5a5a5aULL;
      if (!cfg.amo_en) request.expect_error = RSP_ERR_DISABLED;
      else ref.amo_issued(id, txn, line, offset, (int)mask, request.opa, request.opb);
      break;
    default:
      return false;
  }
  request.first_sent = tb_cycle;
  open[txn] = request;
  busy_lines.insert(line);
  open_at[home]++;
  send_request(open[txn]);
  cov.hit(std::string("agent.issue.") + (op == OP_LOAD     ? "load"
                                         : op == OP_STORE  ? "store"
                                         : op == OP_RDIO   ? "rdio"
                                         : op == OP_WRIO   ? (mask == ~0ULL ? "wrio_full" : "wrio_partial")
                                         : op == OP_AMO    ? "amo"
                                                           : "rdown"));
  return true;
}

bool Agent::start_faulty(int opcode, u64 line, int target_slice, int expect_error, int stray_bit) {
  if (busy_lines.count(line) || open_at[target_slice] >= cfg.max_open + 1) return false;
  int txn = free_txn();
  if (txn < 0) return false;
  Request request;
  request.txn = txn;
  request.opcode = opcode;
  request.home = target_slice;
  request.target = target_slice;
  request.line = line;
  request.addr = line << LINE_OFS_W;
  request.expect_error = expect_error;
  request.stray_bit = stray_bit;
  request.first_sent = tb_cycle;
  open[txn] = request;
  busy_lines.insert(line);
  open_at[target_slice]++;
  send_request(open[txn]);
  return true;
}

bool Agent::start_amo(u64 line, int byte_offset, int amo_op, u64 opa, u64 opb, int expect_error, bool force_opb) {
  int home = home_for(line);
  if (busy_lines.count(line) || open_at[home] + redirects_waiting(home) >= cfg.max_open) return false;
  int txn = free_txn();
  if (txn < 0) return false;
  Request request;
  request.txn = txn;
  request.opcode = REQ_AMO;
  request.op = OP_AMO;
  request.home = home;
  request.line = line;
  request.addr = (line << LINE_OFS_W) + (u64)byte_offset;
  request.amo_op = amo_op;
  request.opa = opa;
  request.opb = opb;
  request.force_opb = force_opb;
  request.expect_error = expect_error;
  if (!cfg.amo_en && !expect_error) request.expect_error = RSP_ERR_DISABLED;
  if (!request.expect_error) ref.amo_issued(id, txn, line, byte_offset, amo_op, opa, opb);
  request.first_sent = tb_cycle;
  open[txn] = request;
  busy_lines.insert(line);
  open_at[home]++;
  send_request(open[txn]);
  cov.hit("agent.issue.amo");
  return true;
}

u64 Agent::resend_delay() { return cfg.resend_delay >= 0 ? (u64)cfg.resend_delay : (u64)rng.range(0, 4); }

void Agent::make_dirty(u64 line) {
  if (state(line) != ST_E) {
    tb_fail("agent " + std::to_string(id) + " asked to dirty a line that it does not hold in E");
    return;
  }
  set_state(line, ST_M);
}

void Agent::do_load(u64 line, int offset) {
  CacheLine& entry = cache[line];
  if (entry.poison[offset / BEAT_BYTES_TB]) {
    cov.hit("agent.load_poisoned");
    return;
  }
  u64 value = 0;
  for (int i = 0; i < 8; ++i) value |= (u64)entry.data.b[offset + i] << (8 * i);
  ref.check_load(id, line, offset, value);
}

void Agent::do_store(u64 line, int offset, u64 value) {
  CacheLine& entry = cache[line];
  // A poisoned line is never written, it is only dropped
  if (entry.poison[0] || entry.poison[1]) {
    cov.hit("agent.store_skipped_poison");
    return;
  }
  value &= 0x7f7f7f7f7f7f7f7fULL;
  for (int i = 0; i < 8; ++i) entry.data.b[offset + i] = (u8)(value >> (8 * i));
  if (entry.state == ST_E) set_state(line, ST_M);
  ref.on_store(id, line, offset, value);
}

void Agent::finish(Request& request, bool error_answer) {
  Request done = request;
  if (done.expect_error && !error_answer)
    tb_fail("agent " + std::to_string(id) + " expected ERR_RESP " + std::to_string(done.expect_error) +
            " for opcode " + std::to_string(done.opcode) + " and got another answer");
  open.erase(done.txn);
  closed[done.txn] = {done.line, tb_cycle};
  auto busy = busy_lines.find(done.line);
  if (busy != busy_lines.end()) busy_lines.erase(busy);
  open_at[done.home]--;
  if (done.op == OP_LOAD || done.op == OP_STORE) {
    int current = state(done.line);
    if (done.op == OP_LOAD && current != ST_I) do_load(done.line, done.offset);
    if (done.op == OP_STORE && (current == ST_E || current == ST_M)) do_store(done.line, done.offset, done.value);
  }
  auto found = cache.find(done.line);
  if (found != cache.end() && found->second.state == ST_I) cache.erase(found);
  u64 latency = tb_cycle - done.first_sent;
  cov.hit("agent.requests_done");
  if (latency > (u64)cfg.request_bound) {
    tb_fail("agent " + std::to_string(id) + " request txn " + std::to_string(done.txn) + " took " +
            std::to_string(latency) + " cycles");
  }
}

// Every final answer must find its request open, so a second answer to one request fails here
std::string Agent::unmatched_answer(const char* channel, int opcode, int txn, u64 line) const {
  char text[240];
  auto last = closed.find(txn);
  if (last != closed.end() && last->second.first == line)
    snprintf(text, sizeof text,
             "agent %d got %s opcode %d for txn %d line 0x%llx, a second answer to the request closed at cycle %llu",
             id, channel, opcode, txn, (unsigned long long)line, (unsigned long long)last->second.second);
  else
    snprintf(text, sizeof text, "agent %d got %s opcode %d for no open request (txn %d line 0x%llx)", id, channel, opcode,
             txn, (unsigned long long)line);
  return text;
}

void Agent::snoop(const Flit& flit) {
  int opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
  int src = (int)flit.get(SNP_SRC_LSB, NODE_W);
  int xid = (int)flit.get(SNP_XID_LSB, XID_W);
  u64 line = flit.get(SNP_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
  bool mirrored = flit.bit(SNP_MIRRORED_LSB);
  if (!((flit.get(SNP_VEC_LSB, AGENTS) >> id) & 1)) tb_fail("snoop delivered to an agent outside its vector");
  int home = home_for(line);
  if (src != slice_node(home)) tb_fail("agent " + std::to_string(id) + ": snoop from a slice that is not home of its line");
  int current = state(line);
  snoops_seen++;
  if (xid >= EVICT_XID_BASE) {
    cov.hit("snoop.back_invalidate");
    if (on_back_invalidate) on_back_invalidate(id, line);
  }
  cov.hit(std::string("snoop.") + (opcode == SNP_INV ? "inv" : opcode == SNP_DGD ? "dgd" : "fwd") + "." +
          state_name(current));
  tb_trace("agent %d snoop opc %d xid %d line 0x%llx in %s", id, opcode, xid, (unsigned long long)line,
           state_name(current));

  bool forwarding = opcode == SNP_INV_FWD || opcode == SNP_DGD_FWD;
  if (forwarding) {
    int wanted = opcode == SNP_DGD_FWD ? GRANT_S : GRANT_E;
    int requester = (int)flit.get(SNP_FWD_NODE_LSB, NODE_W);
    if ((int)flit.get(SNP_FWD_STATE_LSB, DAT_STATE_W) != wanted) tb_fail("forward snoop with the wrong SNP_FWD_STATE");
    if (!is_agent(requester) || requester == id) tb_fail("forward snoop names requester " + std::to_string(requester));
    if (flit.get(SNP_VEC_LSB, AGENTS) != (1ULL << id)) tb_fail("forward snoop to more than the owner");
    if (current == ST_S || (current == ST_I && !victim_sent.count(line)))
      tb_fail("agent " + std::to_string(id) + " got a forward snoop for a line it does not own");
    cov.hit(std::string(opcode == SNP_INV_FWD ? "snoop.inv_fwd." : "snoop.dgd_fwd.") + state_name(current));
  }

  Flit answer;
  answer.set(RSP_SRC_LSB, NODE_W, (u64)id);
  answer.set(RSP_TGT_LSB, NODE_W, (u64)src);
  answer.set(RSP_XID_LSB, XID_W, (u64)xid);
  answer.set(RSP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  bool invalidate = opcode == SNP_INV || opcode == SNP_INV_FWD;
  answer.set(RSP_OPC_LSB, RSP_OPC_W, invalidate ? RSP_INV_ACK : RSP_DGD_ACK);

  if (current == ST_I) {
    bool crossed = victim_sent.count(line) != 0;
    victim_sent.erase(line);
    answer.set(RSP_VICTIM_SENT_LSB, 1, crossed ? 1 : 0);
    if (crossed) cov.hit("snoop.victim_sent_answer");
    send(src, CH_RSP, answer);
    return;
  }
  CacheLine& entry = cache[line];
  if (mirrored) entry.mirrored = true;
  if (current == ST_S) {
    send(src, CH_RSP, answer);
    if (invalidate) set_state(line, ST_I);
    return;
  }

  // Owner
  bool forward = opcode == SNP_INV_FWD || opcode == SNP_DGD_FWD;
  if (forward) {
    int requester = (int)flit.get(SNP_FWD_NODE_LSB, NODE_W);
    Flit data;
    data.set(DAT_OPC_LSB, DAT_OPC_W, DAT_FWD_DATA);
    data.set(DAT_SRC_LSB, NODE_W, (u64)id);
    data.set(DAT_TGT_LSB, NODE_W, (u64)requester);
    data.set(DAT_TXN_LSB, TXN_W, flit.get(SNP_FWD_TXN_LSB, TXN_W));
    data.set(DAT_XID_LSB, XID_W, (u64)xid);
    data.set(DAT_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
    data.set(DAT_MIRRORED_LSB, 1, entry.mirrored ? 1 : 0);
    int grant = opcode == SNP_DGD_FWD ? GRANT_S : (!entry.mirrored && current == ST_M) ? GRANT_M : GRANT_E;
    data.set(DAT_STATE_LSB, DAT_STATE_W, (u64)grant);
    for (int beat = 0; beat < BEATS; ++beat) {
      data.set(DAT_BEAT_LSB, 1, (u64)beat);
      data.set(DAT_POISON_LSB, 1, entry.poison[beat] ? 1 : 0);
      put_beat(data, entry.data, beat);
      send(requester, CH_DAT, data);
    }
    CacheLine reply = entry;
    if (opcode == SNP_INV_FWD && !entry.mirrored) reply.state = ST_E;  // header-only answer
    write_back(invalidate ? DAT_INV_WB : DAT_DGD_WB, home, line, xid, reply, entry.mirrored);
  } else {
    write_back(invalidate ? DAT_INV_WB : DAT_DGD_WB, home, line, xid, entry, entry.mirrored);
  }
  // A downgraded copy keeps its mirrored mark, because an UpgradeAck carries no
  // mirrored bit and the owner it makes must still copy its writebacks
  if (invalidate) {
    entry.mirrored = false;
    set_state(line, ST_I);
  } else {
    set_state(line, ST_S);
  }
}

void Agent::grant_data(const Flit& flit) {
  int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
  int txn = (int)flit.get(DAT_TXN_LSB, TXN_W);
  int beat = (int)flit.get(DAT_BEAT_LSB, 1);
  u64 line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
  auto found = open.find(txn);
  if (found == open.end() || found->second.line != line) {
    tb_fail(unmatched_answer("DAT", opcode, txn, line));
    return;
  }
  Request& request = found->second;
  if (beat != request.beats) {
    tb_fail("agent " + std::to_string(id) + " got DAT beats out of order");
    return;
  }
  if (flit.bit(DAT_HDR_ONLY_LSB)) tb_fail("header-only DAT to a requester");
  get_beat(flit, request.data, beat);
  request.poison[beat] = flit.bit(DAT_POISON_LSB);
  request.beats++;
  if (request.beats < BEATS) return;
  // Poison in FwdData comes from the owner's copy, whose grant was logged already
  if ((request.poison[0] || request.poison[1]) && opcode != DAT_FWD_DATA) {
    cov.hit("poison.forwarded_to_agent");
    ref.expect_error(request.home, ERR_POISON_FORWARDED, 1, 0);
  }

  if (opcode == DAT_IO_RD_DATA) {
    if (request.opcode != REQ_RD_IO) tb_fail("IoRdData for a request that is not RdIO");
    ref.check_io_read(id, line, request.first_sent, request.data, request.poison);
    finish(request);
    return;
  }
  bool grant = opcode == DAT_DATA_ACK || opcode == DAT_OWN_ACK || opcode == DAT_FWD_DATA || opcode == DAT_FILL_DATA;
  if (!grant) {
    tb_fail("agent got DAT opcode " + std::to_string(opcode));
    return;
  }
  int granted = (int)flit.get(DAT_STATE_LSB, DAT_STATE_W);
  bool wants_owner = request.opcode == REQ_RD_OWN || request.opcode == REQ_UPGRADE;
  if (request.opcode == REQ_RD_SHARED && granted != GRANT_S) tb_fail("RdShared granted other than Shared");
  if (wants_owner && granted != GRANT_E && granted != GRANT_M) tb_fail("ownership request granted without ownership");
  if (!wants_owner && request.opcode != REQ_RD_SHARED) tb_fail("grant for a non-caching request");
  if (opcode == DAT_DATA_ACK && granted != GRANT_S) tb_fail("DataAck with a state other than S");
  if (opcode == DAT_OWN_ACK && !wants_owner) tb_fail("OwnAck for RdShared");
  // M is granted only for dirty data that memory has not seen, which never happens on a mirrored line
  if (granted == GRANT_M && flit.bit(DAT_MIRRORED_LSB)) tb_fail("grant of a mirrored line in M");
  if (opcode == DAT_FWD_DATA) {
    if (!cfg.dct_en) tb_fail("forwarded data in a build without direct transfer");
    cov.hit(std::string("agent.fwd_data.") + state_name(granted));
  }
  last_grant_opcode = opcode;
  last_grant_state = granted;
  if (request.opcode == REQ_UPGRADE) cov.hit("upgrade.served_as_rdown");
  // A mirror fill comes from the home's partner and answers only RdShared
  if (opcode == DAT_FILL_DATA) {
    if ((int)flit.get(DAT_SRC_LSB, NODE_W) != slice_node(partner_of(request.home)))
      tb_fail("agent " + std::to_string(id) + " got FillData from node " +
              std::to_string(flit.get(DAT_SRC_LSB, NODE_W)) + ", not from the home's partner");
    if (request.opcode != REQ_RD_SHARED) tb_fail("FillData for a request that is not RdShared");
    cov.hit("agent.fill_data");
  }

  const char* what = opcode == DAT_DATA_ACK  ? "DataAck"
                     : opcode == DAT_OWN_ACK ? "OwnAck"
                     : opcode == DAT_FILL_DATA ? "FillData"
                                               : "forwarded data";
  ref.check_install(id, line, request.data, request.poison, what);
  CacheLine& entry = cache[line];
  entry.data = request.data;
  entry.poison[0] = request.poison[0];
  entry.poison[1] = request.poison[1];
  entry.mirrored = flit.bit(DAT_MIRRORED_LSB);
  victim_sent.erase(line);
  if (entry.state != ST_I && request.opcode != REQ_UPGRADE) tb_fail("grant for a line already held");
  // Drop any Shared copy first so the model never sees S and E at once in one agent
  set_state(line, granted == GRANT_S ? ST_S : granted == GRANT_M ? ST_M : ST_E);

  Flit ack;
  ack.set(RSP_OPC_LSB, RSP_OPC_W, RSP_COMP_ACK);
  ack.set(RSP_SRC_LSB, NODE_W, (u64)id);
  ack.set(RSP_TGT_LSB, NODE_W, (u64)slice_node(request.home));
  ack.set(RSP_TXN_LSB, TXN_W, (u64)txn);
  ack.set(RSP_XID_LSB, XID_W, flit.get(DAT_XID_LSB, XID_W));
  ack.set(RSP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
  send(slice_node(request.home), CH_RSP, ack);
  grants_seen++;
  lines_received++;
  finish(request);
}

void Agent::response(const Flit& flit) {
  int opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
  int txn = (int)flit.get(RSP_TXN_LSB, TXN_W);
  int xid = (int)flit.get(RSP_XID_LSB, XID_W);
  auto found = open.find(txn);
  if (found == open.end()) {
    tb_fail(unmatched_answer("RSP", opcode, txn, flit.get(RSP_ADDR_LSB, ADDR_W) >> LINE_OFS_W));
    return;
  }
  Request& request = found->second;
  u64 line = request.line;
  tb_trace("agent %d rsp opc %d txn %d xid %d", id, opcode, txn, xid);
  switch (opcode) {
    case RSP_UPGRADE_ACK: {
      if (request.opcode != REQ_UPGRADE) {
        tb_fail("UpgradeAck for a request that is not Upgrade");
        return;
      }
      if (state(line) != ST_S) {
        tb_fail("agent " + std::to_string(id) + " got UpgradeAck without a Shared copy");
        return;
      }
      CacheLine& entry = cache[line];
      ref.check_install(id, line, entry.data, entry.poison, "UpgradeAck");
      set_state(line, ST_E);
      Flit ack;
      ack.set(RSP_OPC_LSB, RSP_OPC_W, RSP_COMP_ACK);
      ack.set(RSP_SRC_LSB, NODE_W, (u64)id);
      ack.set(RSP_TGT_LSB, NODE_W, (u64)slice_node(request.home));
      ack.set(RSP_TXN_LSB, TXN_W, (u64)txn);
      ack.set(RSP_XID_LSB, XID_W, (u64)xid);
      ack.set(RSP_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
      send(slice_node(request.home), CH_RSP, ack);
      cov.hit("upgrade.ack");
      grants_seen++;
      finish(request);
      return;
    }
    case RSP_RETRY:
      retries_seen++;
      request.retries++;
      if (on_retry) on_retry(id, txn, line, request.retries);
      cov.hit("port.retry");
      if (request.waiting_grant) tb_fail("agent " + std::to_string(id) + " got a second Retry for txn " +
                                         std::to_string(txn) + " before a RetryGrant");
      // A RetryGrant that overtook its Retry is used now
      if (request.early_grant) {
        request.early_grant = false;
        request.resend_due = true;
        request.resend_at = tb_cycle + resend_delay();
        return;
      }
      request.retried = true;
      request.waiting_grant = true;
      return;
    case RSP_RETRY_GRANT:
      cov.hit("port.retry_grant");
      request.rsv = xid;
      if (!request.waiting_grant) {
        // Recorded and the test failed at its end, so that later faults still show
        tb_fail_later("agent " + std::to_string(id) + " got RetryGrant for txn " + std::to_string(txn) +
                      " before its Retry");
        cov.hit("port.retry_grant_before_retry");
        request.early_grant = true;
        return;
      }
      request.waiting_grant = false;
      request.resend_due = true;
      request.resend_at = tb_cycle + resend_delay();
      return;
    case RSP_WR_PULL: {
      if (request.opcode != REQ_WR_IO) {
        tb_fail("WrPull for a request that is not WrIO");
        return;
      }
      Flit data;
      data.set(DAT_OPC_LSB, DAT_OPC_W, DAT_IO_WR_DATA);
      data.set(DAT_SRC_LSB, NODE_W, (u64)id);
      data.set(DAT_TGT_LSB, NODE_W, (u64)slice_node(request.home));
      data.set(DAT_TXN_LSB, TXN_W, (u64)txn);
      data.set(DAT_XID_LSB, XID_W, (u64)xid);
      data.set(DAT_ADDR_LSB, ADDR_W, line << LINE_OFS_W);
      for (int beat = 0; beat < BEATS; ++beat) {
        data.set(DAT_BEAT_LSB, 1, (u64)beat);
        put_beat(data, request.wdata, beat);
        send(slice_node(request.home), CH_DAT, data);
      }
      return;
    }
    case RSP_WR_DONE:
      if (request.opcode != REQ_WR_IO) {
        tb_fail("WrDone for a request that is not WrIO");
        return;
      }
      finish(request);
      return;
    case RSP_AMO_RESP:
      if (request.opcode != REQ_AMO) tb_fail("AMO response for a request that is not AMO");
      last_amo_value = flit.get(RSP_VALUE_LSB, WORD_W);
      last_amo_poison = flit.bit(RSP_POISON_LSB);
      amo_answers++;
      // A poisoned AMO is logged as forwarded poison
      if (last_amo_poison) {
        cov.hit("poison.amo_response");
        ref.expect_error(request.home, ERR_POISON_FORWARDED, 1, 0);
      }
      finish(request);
      return;
    case RSP_ERR_RESP: {
      int code = (int)flit.get(RSP_ERR_LSB, RSP_ERR_W);
      if (code == RSP_ERR_WRONG_HOME && !request.expect_error) {
        int sender = (int)flit.get(RSP_SRC_LSB, NODE_W) - SLICE_NODE_BASE;
        int named = (int)flit.get(RSP_NODE_LSB, NODE_W) - SLICE_NODE_BASE;
        int home = current_home(line);
        char text[240];
        if (sender != request.home || home == request.home || named != home) {
          snprintf(text, sizeof text,
                   "agent %d txn %d line 0x%llx: WRONG_HOME from slice %d naming node %d, while slice %d is home",
                   id, txn, (unsigned long long)line, sender, named + SLICE_NODE_BASE, home);
          tb_fail(text);
          return;
        }
        redirect(request, named);
        return;
      }
      if (code != request.expect_error) {
        tb_fail("agent " + std::to_string(id) + " got ERR_RESP code " + std::to_string(code) + " for opcode " +
                std::to_string(request.opcode));
        return;
      }
      if (code == RSP_ERR_WRONG_HOME && flit.get(RSP_NODE_LSB, NODE_W) != (u64)slice_node(current_home(line)))
        tb_fail("WRONG_HOME error response names node " + std::to_string(flit.get(RSP_NODE_LSB, NODE_W)));
      cov.hit("port.err_resp_expected");
      finish(request, true);
      return;
    }
    default:
      tb_fail("agent got RSP opcode " + std::to_string(opcode));
  }
}

// The old home has handed its range over: the request goes again, as new, to the
// slice that WRONG_HOME names, and later requests of the range go there too
void Agent::redirect(Request& request, int new_home) {
  int old_home = request.home;
  redirects_seen++;
  if (++request.redirects > 1)
    tb_fail("agent " + std::to_string(id) + " txn " + std::to_string(request.txn) + " answered WRONG_HOME twice");
  cov.hit(request.retried ? "agent.redirect_after_retry" : "agent.redirect");
  open_at[old_home]--;
  home_map[home_slice_of(request.line)] = new_home;
  request.home = new_home;
  request.rsv = -1;
  request.retried = false;
  request.waiting_grant = false;
  request.early_grant = false;
  request.resend_due = false;
  request.beats = 0;
  request.redirect_due = true;
  tb_trace("agent %d txn %d line 0x%llx redirected from slice %d to slice %d", id, request.txn,
           (unsigned long long)request.line, old_home, new_home);
  if (on_redirect) on_redirect(id, request.txn, request.line, old_home, new_home);
}

bool Agent::receive(int channel, const Flit& flit) {
  switch (channel) {
    case CH_SNP:
      snoop(flit);
      break;
    case CH_RSP:
      response(flit);
      break;
    case CH_DAT:
      grant_data(flit);
      break;
    default:
      tb_fail("agent received a REQ flit");
  }
  return true;
}

void Agent::random_op() {
  u64 line = fresh_line ? fresh_line() : (*pool)[(size_t)rng.range(0, (int)pool->size() - 1)];
  int roll = rng.range(0, 99);
  int offset = rng.range(0, 7) * 8;
  bool done;
  if (roll < cfg.evict_rate) {
    done = start(OP_EVICT, line);
  } else if (roll < cfg.evict_rate + cfg.io_rate) {
    int kind = rng.range(0, cfg.amo_en ? 2 : 1);
    if (kind == 2) {
      done = start(OP_AMO, line, offset, rng.next() & 0xffff, (u64)rng.range(0, 9));
    } else if (kind == 1) {
      done = start(OP_RDIO, line);
    } else {
      u64 mask = rng.range(0, 2) == 0 ? ~0ULL : rng.next();
      if (mask == 0) mask = 1;
      done = start(OP_WRIO, line, 0, 0, mask);
    }
  } else if (roll < cfg.evict_rate + cfg.io_rate + cfg.store_rate) {
    done = start(OP_STORE, line, offset, rng.next());
  } else {
    done = start(OP_LOAD, line, offset);
  }
  if (done) ops_left--;
}

void Agent::tick() {
  for (auto& entry : open) {
    Request& request = entry.second;
    if (request.resend_due && tb_cycle >= request.resend_at && !suppress_resend) {
      request.resend_due = false;
      send_request(request);
    }
    if (request.redirect_due && open_at[request.home] < cfg.max_open) {
      request.redirect_due = false;
      open_at[request.home]++;
      send_request(request);
    }
  }
  if (generating && ops_left > 0 && rng.percent(cfg.issue_rate)) random_op();

  for (int channel = 0; channel < CHANNELS; ++channel) {
    if (txq[channel].empty()) continue;
    if (rng.percent(cfg.agent_rx_stall)) continue;
    auto& head = txq[channel].front();
    fabric.send(id, head.first, channel, head.second);
    txq[channel].pop_front();
  }

  for (auto& entry : open) {
    if (tb_cycle - entry.second.first_sent > (u64)cfg.request_bound) {
      char text[160];
      snprintf(text, sizeof text, "agent %d request txn %d opcode %d line 0x%llx open past the bound of %d cycles", id,
               entry.first, entry.second.opcode, (unsigned long long)entry.second.line, cfg.request_bound);
      tb_fail(text);
      return;
    }
  }
}

void Agent::flush_step() {
  if (!open.empty()) return;
  for (auto& entry : cache) {
    if (entry.second.state != ST_I) {
      evict(entry.first);
      return;
    }
  }
}

bool Agent::evict_home_step(int slice) {
  for (auto& entry : cache) {
    if (entry.second.state == ST_I || home_for(entry.first) != slice || busy_lines.count(entry.first)) continue;
    evict(entry.first);
    return true;
  }
  return false;
}

void Agent::drop_slice(int slice) {
  std::vector<u64> gone;
  for (auto& entry : cache)
    if (home_for(entry.first) == slice) gone.push_back(entry.first);
  for (u64 line : gone) {
    ref.on_state(id, line, ST_I);
    cache.erase(line);
    victim_sent.erase(line);
  }
  std::vector<int> dropped;
  for (auto& entry : open)
    if (entry.second.home == slice) dropped.push_back(entry.first);
  for (int txn : dropped) {
    auto busy = busy_lines.find(open[txn].line);
    if (busy != busy_lines.end()) busy_lines.erase(busy);
    open.erase(txn);
  }
  open_at[slice] = 0;
  for (int channel = 0; channel < CHANNELS; ++channel) {
    std::deque<std::pair<int, Flit>> kept;
    for (auto& item : txq[channel]) {
      bool forward = channel == CH_DAT && is_agent(item.first) &&
                     home_for(item.second.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W) == slice;
      if (item.first != slice_node(slice) && !forward) kept.push_back(item);
    }
    txq[channel] = kept;
  }
}
