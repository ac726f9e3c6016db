#include "env.h"

#include "Vtb_pair.h"
#include "verilated.h"

#define SP(slice, name) (*((slice) ? &top->s1_##name : &top->s0_##name))

template <std::size_t N>
static void to_port(VlWide<N>& port, const Flit& flit) {
  for (std::size_t i = 0; i < N; ++i) port[i] = flit.w[i];
}
template <std::size_t N>
static void from_port(const VlWide<N>& port, Flit& flit) {
  flit = Flit();
  for (std::size_t i = 0; i < N; ++i) flit.w[i] = port[i];
}

Env::Env(const Config& config, VerilatedContext* context)
    : cfg(config), rng(config.seed), ref(cfg), fabric(cfg, rng), ctx(context) {
  top = new Vtb_pair(ctx);
  check_mirrored_bits = cfg.get_int("check_mirrored", 1) != 0;
  check_record_order = cfg.get_int("check_record_order", 1) != 0;
  for (int a = 0; a < AGENTS; ++a)
    agents.emplace_back(new Agent(a, cfg, fabric, ref, cov, cfg.seed * 1000003ULL + (u64)a * 7919ULL));
  for (int s = 0; s < SLICES_IN_TB; ++s) mem[s].reset(new AxiMem(s, cfg, ref, cov, cfg.seed * 31ULL + (u64)s));
  fabric.on_deliver_slice = [this](int src, int dst, int channel, const Flit& flit) {
    if (channel == CH_REQ) count_request(dst - SLICE_NODE_BASE, flit);
    if (channel == CH_RSP && flit.get(RSP_OPC_LSB, RSP_OPC_W) == (u64)RSP_MIRROR_ACK) {
      int home = dst - SLICE_NODE_BASE;
      stream[home].unretired_at_home -= (int)flit.get(RSP_CREDITS_LSB, CREDIT_W);
      // Handover is the last record, so the MirrorAck that empties the window retires it
      if (handover_sent[home] && stream[home].unretired_at_home <= 0 && tb_range_home[home] == home) handover(home);
    }
    if (channel == CH_RSP && flit.get(RSP_OPC_LSB, RSP_OPC_W) == (u64)RSP_HANDOVER_REFUSED) {
      // It retires every record still counted, Handover last
      int home = dst - SLICE_NODE_BASE;
      int credits = (int)flit.get(RSP_CREDITS_LSB, CREDIT_W);
      if (!handover_sent[home]) tb_fail("HandoverRefused reached slice " + std::to_string(home) + ", which has no Handover open");
      if (credits != stream[home].unretired_at_home)
        tb_fail("HandoverRefused to slice " + std::to_string(home) + " retires " + std::to_string(credits) + " records of " +
                std::to_string(stream[home].unretired_at_home));
      stream[home].unretired_at_home -= credits;
      handover_sent[home] = false;
      handovers_refused[home]++;
      tb_trace("slice %d: its Handover was refused", home);
      if (on_handover_refused) on_handover_refused(home);
    }
    int txn = channel == CH_REQ ? (int)flit.get(REQ_TXN_LSB, TXN_W)
              : channel == CH_RSP   ? (int)flit.get(RSP_TXN_LSB, TXN_W)
                                    : (int)flit.get(DAT_TXN_LSB, TXN_W);
    tb_trace("slice %d %s in from %d opc %d txn %d", dst - SLICE_NODE_BASE, channel_name(channel), src,
             (int)flit.get(0, channel == CH_REQ ? REQ_OPC_W : 5), txn);
    if (on_slice_in) on_slice_in(dst - SLICE_NODE_BASE, channel, flit);
  };
}

Env::~Env() {
  top->final();
  delete top;
}

bool Env::all_idle() const {
  for (auto& agent : agents)
    if (!agent->idle() || !agent->tx_empty()) return false;
  if (!fabric.empty()) return false;
  for (int s = 0; s < SLICES_IN_TB; ++s)
    if (!mem[s]->idle()) return false;
  return true;
}

void Env::drive_slice(int s) {
  bool reset = in_reset[s];
  SP(s, rst_n) = reset ? 0 : 1;
  u64 since = reset ? 0 : tb_cycle - release_cycle[s];
  Fabric::SliceDrive drive = fabric.drive_slice(s, reset, since);
  SP(s, req_in_valid) = drive.valid[CH_REQ];
  to_port(SP(s, req_in_flit), drive.flit[CH_REQ]);
  SP(s, snp_in_valid) = drive.valid[CH_SNP];
  to_port(SP(s, snp_in_flit), drive.flit[CH_SNP]);
  SP(s, rsp_in_valid) = drive.valid[CH_RSP];
  to_port(SP(s, rsp_in_flit), drive.flit[CH_RSP]);
  SP(s, dat_in_valid) = drive.valid[CH_DAT];
  to_port(SP(s, dat_in_flit), drive.flit[CH_DAT]);
  SP(s, snp_out_credit) = drive.out_credit[CH_SNP];
  SP(s, rsp_out_credit) = drive.out_credit[CH_RSP];
  SP(s, dat_out_credit) = drive.out_credit[CH_DAT];

  AxiMem::Drive& axi = mem_drive[s];
  axi = mem[s]->drive(reset);
  SP(s, m_axi_awready) = axi.awready;
  SP(s, m_axi_wready) = axi.wready;
  SP(s, m_axi_arready) = axi.arready;
  SP(s, m_axi_rvalid) = axi.rvalid;
  SP(s, m_axi_rid) = (CData)axi.rid;
  SP(s, m_axi_rresp) = (CData)axi.rresp;
  SP(s, m_axi_rlast) = axi.rlast;
  SP(s, m_axi_ruser) = axi.ruser;
  for (int i = 0; i < 8; ++i) {
    u32 word = 0;
    for (int k = 0; k < 4; ++k) word |= (u32)axi.rline.b[axi.rbeat * BEAT_BYTES_TB + 4 * i + k] << (8 * k);
    SP(s, m_axi_rdata)[i] = axi.rvalid ? word : 0;
  }
  SP(s, m_axi_bvalid) = axi.bvalid;
  SP(s, m_axi_bid) = (CData)axi.bid;
  SP(s, m_axi_bresp) = (CData)axi.bresp;

  // APB
  Apb& bus = apb[s];
  if (reset && !bus.drive_in_reset) {
    bus.phase = 0;
  } else if (bus.phase == 0 && !bus.ops.empty()) {
    bus.phase = 1;
  }
  const Apb::Op* op = bus.phase ? &bus.ops.front() : nullptr;
  SP(s, apb_psel) = op != nullptr;
  SP(s, apb_penable) = bus.phase == 2;
  SP(s, apb_pwrite) = op && op->write;
  SP(s, apb_paddr) = op ? (SData)op->addr : 0;
  SP(s, apb_pwdata) = op && op->write ? op->data : 0;
}

// Message type by the line state that the agents' copies give at arrival
void Env::count_request(int slice, const Flit& flit) {
  static const char* names[] = {"none", "rdshared", "rdown", "upgrade", "clean_evict", "rdio", "wrio", "amo"};
  int opcode = (int)flit.get(REQ_OPC_LSB, REQ_OPC_W);
  u64 line = flit.get(REQ_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
  (void)slice;
  if (opcode < 1 || opcode > 7) return;
  cov.hit(std::string("req.") + names[opcode] + ".home_" + ref.home_view(line));
  if (flit.bit(REQ_RESEND_LSB)) cov.hit("req.resend");
  if (opcode == REQ_CLEAN_EVICT) return;
  int& open = open_at_home[line];
  if (open > 0) cov.hit("park.same_line_arrival");
  open++;
}

void Env::count_answer(int channel, const Flit& flit) {
  u64 line = 0;
  bool final_answer = false;
  if (channel == CH_RSP) {
    int opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
    line = flit.get(RSP_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    final_answer = opcode == RSP_UPGRADE_ACK || opcode == RSP_WR_DONE || opcode == RSP_AMO_RESP ||
                   opcode == RSP_ERR_RESP || opcode == RSP_RETRY;
  } else if (channel == CH_DAT) {
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    final_answer = flit.bit(DAT_BEAT_LSB) && (opcode == DAT_DATA_ACK || opcode == DAT_OWN_ACK ||
                                              opcode == DAT_IO_RD_DATA || opcode == DAT_FILL_DATA);
  } else if (channel == CH_SNP) {
    // A forward makes the owner send the grant, so it closes the request at the home
    int opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
    line = flit.get(SNP_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    final_answer = opcode == SNP_INV_FWD || opcode == SNP_DGD_FWD;
  }
  if (!final_answer) return;
  auto found = open_at_home.find(line);
  if (found != open_at_home.end() && --found->second <= 0) open_at_home.erase(found);
}

// Fields each outbound message may use; every other bit must be zero
static bool reserved_clear(int channel, const Flit& flit, std::string& what) {
  Flit allowed;
  auto field = [&](int lsb, int width) { allowed.set(lsb, width, ~0ULL); };
  int width = 0;
  int opcode = 0;
  if (channel == CH_SNP) {
    width = SNP_W;
    opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
    field(SNP_OPC_LSB, SNP_OPC_W);
    field(SNP_SRC_LSB, NODE_W);
    field(SNP_ADDR_LSB, ADDR_W);
    if (opcode >= REC_INV) {
      field(SNP_TGT_LSB, NODE_W);
      field(SNP_SEQ_LSB, SEQ_W);
      if (opcode == REC_STOP || opcode == REC_HANDOVER) {
        allowed.set(SNP_ADDR_LSB, ADDR_W, 0);
      } else {
        field(SNP_REC_SET_LSB, SF_SET_W_MAX);
        field(SNP_REC_WAY_LSB, WAY_W);
        field(SNP_XID_LSB, XID_W);
      }
      if (opcode == REC_GRANT || opcode == REC_OWNER_SNOOP) field(SNP_REC_OWNER_LSB, NODE_W);
      if (opcode == REC_FILL) {
        field(SNP_REC_NODE_LSB, NODE_W);
        field(SNP_REC_TXN_LSB, TXN_W);
      }
    } else {
      field(SNP_VEC_LSB, AGENTS);
      field(SNP_XID_LSB, XID_W);
      field(SNP_MIRRORED_LSB, 1);
      if (opcode == SNP_INV_FWD || opcode == SNP_DGD_FWD) {
        field(SNP_FWD_NODE_LSB, NODE_W);
        field(SNP_FWD_TXN_LSB, TXN_W);
        field(SNP_FWD_STATE_LSB, DAT_STATE_W);
      }
    }
  } else if (channel == CH_RSP) {
    width = RSP_W;
    opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
    field(RSP_OPC_LSB, RSP_OPC_W);
    field(RSP_SRC_LSB, NODE_W);
    field(RSP_TGT_LSB, NODE_W);
    field(RSP_ADDR_LSB, ADDR_W);
    field(RSP_TXN_LSB, TXN_W);
    if (opcode == RSP_UPGRADE_ACK || opcode == RSP_RETRY_GRANT || opcode == RSP_WR_PULL) field(RSP_XID_LSB, XID_W);
    if (opcode == RSP_AMO_RESP) {
      field(RSP_VALUE_LSB, WORD_W);
      field(RSP_POISON_LSB, 1);
    }
    if (opcode == RSP_ERR_RESP) {
      field(RSP_ERR_LSB, RSP_ERR_W);
      field(RSP_NODE_LSB, NODE_W);
    }
    if (opcode == RSP_MIRROR_ACK || opcode == RSP_FILL_FAIL || opcode == RSP_HANDOVER_REFUSED) {
      allowed = Flit();
      field(RSP_OPC_LSB, RSP_OPC_W);
      field(RSP_SRC_LSB, NODE_W);
      field(RSP_TGT_LSB, NODE_W);
      if (opcode == RSP_MIRROR_ACK || opcode == RSP_HANDOVER_REFUSED) {
        field(RSP_CREDITS_LSB, CREDIT_W);
      } else {
        field(RSP_ADDR_LSB, ADDR_W);
        field(RSP_XID_LSB, XID_W);
      }
    } else if (opcode >= RSP_MIRROR_ACK && opcode != RSP_WR_DONE) {
      return true;
    }
  } else if (channel == CH_DAT) {
    width = DAT_W;
    opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    field(DAT_OPC_LSB, DAT_OPC_W);
    field(DAT_SRC_LSB, NODE_W);
    field(DAT_TGT_LSB, NODE_W);
    field(DAT_ADDR_LSB, ADDR_W);
    field(DAT_BEAT_LSB, 1);
    field(DAT_POISON_LSB, 1);
    field(DAT_DATA_LSB, DATA_W);
    if (opcode == DAT_DATA_ACK || opcode == DAT_OWN_ACK) {
      field(DAT_TXN_LSB, TXN_W);
      field(DAT_XID_LSB, XID_W);
      field(DAT_STATE_LSB, DAT_STATE_W);
      field(DAT_MIRRORED_LSB, 1);
    } else if (opcode == DAT_IO_RD_DATA) {
      field(DAT_TXN_LSB, TXN_W);
    } else if (opcode == DAT_FILL_DATA) {
      field(DAT_TXN_LSB, TXN_W);
      field(DAT_XID_LSB, XID_W);
      field(DAT_STATE_LSB, DAT_STATE_W);
      field(DAT_MIRRORED_LSB, 1);
    } else if (opcode == DAT_RECOVERY_DATA || opcode == DAT_HOME_DATA) {
      field(DAT_XID_LSB, XID_W);
    } else {
      return true;
    }
  }
  for (int bit = 0; bit < width; ++bit) {
    if (flit.bit(bit) && !allowed.bit(bit)) {
      what = std::string(channel_name(channel)) + " opcode " + std::to_string(opcode) + " sets reserved bit " +
             std::to_string(bit);
      return false;
    }
  }
  return true;
}

void Env::observe_out(int s, int channel, const Flit& flit) {
  count_answer(channel, flit);
  if (channel == CH_RSP)
    tb_trace("slice %d RSP out opc %d tgt %d txn %d xid %d addr 0x%llx", s, (int)flit.get(RSP_OPC_LSB, RSP_OPC_W),
             (int)flit.get(RSP_TGT_LSB, NODE_W), (int)flit.get(RSP_TXN_LSB, TXN_W), (int)flit.get(RSP_XID_LSB, XID_W),
             (unsigned long long)flit.get(RSP_ADDR_LSB, ADDR_W));
  else if (channel == CH_DAT)
    tb_trace("slice %d DAT out opc %d tgt %d txn %d xid %d beat %d poison %d line 0x%llx", s, (int)flit.get(DAT_OPC_LSB, DAT_OPC_W),
             (int)flit.get(DAT_TGT_LSB, NODE_W), (int)flit.get(DAT_TXN_LSB, TXN_W), (int)flit.get(DAT_XID_LSB, XID_W),
             (int)flit.get(DAT_BEAT_LSB, 1), (int)flit.bit(DAT_POISON_LSB), (unsigned long long)(flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W));
  else
    tb_trace("slice %d SNP out opc %d vec 0x%llx xid %d line 0x%llx", s, (int)flit.get(SNP_OPC_LSB, SNP_OPC_W),
             (unsigned long long)flit.get(SNP_VEC_LSB, AGENTS), (int)flit.get(SNP_XID_LSB, XID_W),
             (unsigned long long)(flit.get(SNP_ADDR_LSB, ADDR_W) >> LINE_OFS_W));
  std::string what;
  if (!reserved_clear(channel, flit, what)) tb_fail("slice " + std::to_string(s) + ": " + what);
  if (channel == CH_DAT) {
    int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
    if ((opcode == DAT_DATA_ACK || opcode == DAT_OWN_ACK) && !flit.bit(DAT_BEAT_LSB)) dat_grants_out[s]++;
    if (flit.bit(DAT_POISON_LSB)) cov.hit("port.dat_out_poison");
  }
  if (channel == CH_RSP) {
    int opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
    if (opcode == RSP_RETRY) cov.hit("port.retry_out");
    // The line is Busy until the home answers, so an IO write or AMO takes effect
    // at the latest when its answer leaves the slice
    int agent = (int)flit.get(RSP_TGT_LSB, NODE_W);
    int txn = (int)flit.get(RSP_TXN_LSB, TXN_W);
    u64 line = flit.get(RSP_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    if (opcode == RSP_WR_DONE) ref.io_write_done(agent, txn, line);
    // A request refused by the range check is logged, and the agents' own faulty requests say so beforehand
    if (opcode == RSP_ERR_RESP && flit.get(RSP_ERR_LSB, RSP_ERR_W) == (u64)RSP_ERR_WRONG_HOME && is_agent(agent) &&
        !agents[(size_t)agent]->expects_error(txn)) {
      ref.expect_error(s, ERR_REQ_WRONG_SLICE, 1, 1);
      cov.hit("port.wrong_home_after_handover");
    }
    if (opcode == RSP_AMO_RESP)
      ref.amo_done(agent, txn, line, flit.get(RSP_VALUE_LSB, WORD_W), flit.bit(RSP_POISON_LSB));
  }
  if (channel == CH_SNP) {
    int xid = (int)flit.get(SNP_XID_LSB, XID_W);
    if (xid >= EVICT_XID_BASE) cov.hit("port.back_invalidate_xid");
    // A build without mirroring sends no record
    if (!cfg.mirror_en && flit.get(SNP_OPC_LSB, SNP_OPC_W) >= (u64)REC_INV) tb_fail("record sent by a build without mirroring");
  }
  observe_mirror(s, channel, flit);
  if (on_slice_out) on_slice_out(s, channel, flit);
}

// Record stream, mirror answers and mirrored bits against what the testbench turned on
void Env::observe_mirror(int s, int channel, const Flit& flit) {
  static const char* records[] = {"inv", "grant", "owner_snoop", "fill", "fetch", "home_write", "stop", "handover"};
  int partner = 1 - s;
  char text[240];
  auto fail = [&](const char* what, u64 line) {
    snprintf(text, sizeof text, "slice %d: %s (line 0x%llx)", s, what, (unsigned long long)line);
    tb_fail(text);
  };

  if (channel == CH_SNP) {
    int opcode = (int)flit.get(SNP_OPC_LSB, SNP_OPC_W);
    u64 line = flit.get(SNP_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    if (opcode < REC_INV) {
      if (check_mirrored_bits && flit.bit(SNP_MIRRORED_LSB) != mirror_active[s])
        fail(mirror_active[s] ? "snoop of a mirrored line without SNP_MIRRORED"
                                                : "snoop with SNP_MIRRORED while mirroring is off",
             line);
      // The owner that a Grant record named is snooped only after an OwnerSnoop naming it,
      // and a forward after the Grant record of its requester. A broadcast knows no owner.
      RecordStream& records_out = stream[s];
      u64 vector = flit.get(SNP_VEC_LSB, AGENTS);
      if (!check_record_order || !mirror_active[s] || vector == (u64)0xffffffffULL) return;
      auto named = records_out.owner.find(line);
      if (named != records_out.owner.end() && ((vector >> named->second) & 1)) {
        int state = ref.holder_state(named->second, line);
        if (state == ST_E || state == ST_M) {
          if (!records_out.owner_snooped.erase({line, named->second})) {
            cov.hit("mirror.snoop_ahead_of_record");
            records_out.snoop_early.insert({line, named->second});
          }
        }
      }
      // The Grant record stays usable, because an owner whose victim crossed the
      // InvFwd forwards nothing and the home then grants with OwnAck itself
      if (opcode == SNP_INV_FWD) {
        auto unsent = records_out.grant_unsent.find(line);
        // The Grant record stays usable for the home's own OwnAck after a crossed victim
        if (unsent == records_out.grant_unsent.end() || unsent->second != (int)flit.get(SNP_FWD_NODE_LSB, NODE_W)) {
          if (records_out.grant_early.count(line)) fail("a second grant of a line ahead of its Grant record", line);
          records_out.grant_early[line] = (int)flit.get(SNP_FWD_NODE_LSB, NODE_W);
        }
      }
      return;
    }
    if (opcode > REC_HANDOVER) {
      fail("unknown record opcode", line);
      return;
    }
    cov.hit(std::string("mirror.rec.") + records[opcode - REC_INV]);
    RecordStream& records_out = stream[s];
    if (!mirror_active[s] && opcode != REC_STOP && opcode != REC_HANDOVER)
      fail("record sent while mirroring is off", line);
    if ((int)flit.get(SNP_TGT_LSB, NODE_W) != slice_node(partner)) fail("record not addressed to the partner", line);
    int seq = (int)flit.get(SNP_SEQ_LSB, SEQ_W);
    if (seq != records_out.next_seq) {
      snprintf(text, sizeof text, "slice %d: record SEQ %d, expected %d", s, seq, records_out.next_seq);
      tb_fail(text);
    }
    records_out.next_seq = (seq + 1) % (1 << SEQ_W);
    if (++records_out.unretired > MIRROR_WINDOW) fail("more than 32 records unretired", line);
    records_out.unretired_at_home++;
    if (opcode == REC_HANDOVER) {
      if (handover_sent[s]) fail("a second Handover record", 0);
      handover_sent[s] = true;
      handover_cycle[s] = tb_cycle;
      tb_trace("slice %d sends Handover", s);
    }
    if (handover_sent[s] && opcode != REC_HANDOVER) fail("record sent after Handover", line);
    if (opcode == REC_STOP || opcode == REC_HANDOVER) return;
    if (home_slice_of(line) != s) fail("record for a line homed elsewhere", line);
    int named = (int)flit.get(SNP_REC_OWNER_LSB, NODE_W);
    if (opcode == REC_GRANT) {
      records_out.owner[line] = named;
      auto early = records_out.grant_early.find(line);
      if (early != records_out.grant_early.end() && early->second == named) records_out.grant_early.erase(early);
      records_out.grant_unsent[line] = named;
      for (int a = 0; a < AGENTS; ++a) records_out.owner_snooped.erase({line, a});
    }
    if (opcode == REC_OWNER_SNOOP && !records_out.snoop_early.erase({line, named}))
      records_out.owner_snooped.insert({line, named});
    if (flit.get(SNP_REC_SET_LSB, SF_SET_W_MAX) != (line & (u64)(sf_sets - 1)))
      fail("record SET is not the line's SF set", line);
    if (opcode == REC_FILL || opcode == REC_FETCH || opcode == REC_HOME_WRITE) {
      int xid = (int)flit.get(SNP_XID_LSB, XID_W);
      MirrorRequest request{opcode, line, (int)flit.get(SNP_REC_NODE_LSB, NODE_W),
                            (int)flit.get(SNP_REC_TXN_LSB, TXN_W)};
      if (records_out.open.count(xid)) fail("Fill, Fetch or HomeWrite for a tracker that already has one open", line);
      records_out.open[xid] = request;
      if (opcode == REC_FILL && (!cfg.fill_en || !is_agent(request.node) || !((cfg.nearby_mask >> request.node) & 1)))
        fail("Fill record for an agent outside NEARBY_MASK or with fills off", line);
    }
    return;
  }

  // An ownership grant of a mirrored line leaves after the Grant record naming its requester
  auto granted = [&](u64 line, int requester, const char* what) {
    if (!check_record_order || !mirror_active[s]) return;
    auto unsent = stream[s].grant_unsent.find(line);
    if (unsent != stream[s].grant_unsent.end() && unsent->second == requester) {
      stream[s].grant_unsent.erase(unsent);
      return;
    }
    // The Grant record may still be queued at the home, and must follow
    cov.hit("mirror.grant_ahead_of_record");
    auto early = stream[s].grant_early.find(line);
    if (early != stream[s].grant_early.end() && early->second != requester) fail(what, line);
    stream[s].grant_early[line] = requester;
  };

  if (channel == CH_RSP) {
    int opcode = (int)flit.get(RSP_OPC_LSB, RSP_OPC_W);
    u64 line = flit.get(RSP_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
    if (opcode == RSP_UPGRADE_ACK)
      granted(line, (int)flit.get(RSP_TGT_LSB, NODE_W), "a second UpgradeAck of a mirrored line ahead of its Grant record");
    if (opcode == RSP_MIRROR_ACK) {
      cov.hit("mirror.mirror_ack");
      int credits = (int)flit.get(RSP_CREDITS_LSB, CREDIT_W);
      if ((int)flit.get(RSP_TGT_LSB, NODE_W) != slice_node(partner)) fail("MirrorAck not addressed to the partner", 0);
      if (credits < 1 || credits > MIRROR_WINDOW) fail("MirrorAck with RSP_CREDITS outside 1 to 32", 0);
      stream[partner].unretired -= credits;
      if (stream[partner].unretired < 0) fail("MirrorAck retires more records than were sent", 0);
    } else if (opcode == RSP_HANDOVER_REFUSED) {
      int credits = (int)flit.get(RSP_CREDITS_LSB, CREDIT_W);
      if ((int)flit.get(RSP_TGT_LSB, NODE_W) != slice_node(partner)) fail("HandoverRefused not addressed to the partner", 0);
      if (credits < 1 || credits > MIRROR_WINDOW) fail("HandoverRefused with RSP_CREDITS outside 1 to 32", 0);
      stream[partner].unretired -= credits;
      if (stream[partner].unretired != 0) fail("HandoverRefused leaves records of the partner unretired", 0);
    } else if (opcode == RSP_FILL_FAIL) {
      cov.hit("mirror.fill_fail");
      int xid = (int)flit.get(RSP_XID_LSB, XID_W);
      auto found = stream[partner].open.find(xid);
      if ((int)flit.get(RSP_TGT_LSB, NODE_W) != slice_node(partner)) fail("FillFail not addressed to the home", line);
      if (found == stream[partner].open.end() || found->second.kind == REC_HOME_WRITE || found->second.line != line)
        fail("FillFail for no open Fill or Fetch of its line", line);
      else
        stream[partner].open.erase(found);
    }
    return;
  }

  if (channel != CH_DAT) return;
  int opcode = (int)flit.get(DAT_OPC_LSB, DAT_OPC_W);
  u64 line = flit.get(DAT_ADDR_LSB, ADDR_W) >> LINE_OFS_W;
  int xid = (int)flit.get(DAT_XID_LSB, XID_W);
  bool last = flit.bit(DAT_BEAT_LSB);
  if (opcode == DAT_DATA_ACK || opcode == DAT_OWN_ACK) {
    if (check_mirrored_bits && flit.bit(DAT_MIRRORED_LSB) != mirror_active[s])
      fail(mirror_active[s] ? "grant of a mirrored line without DAT_MIRRORED"
                            : "grant with DAT_MIRRORED while mirroring is off",
           line);
    if (opcode == DAT_OWN_ACK && !last)
      granted(line, (int)flit.get(DAT_TGT_LSB, NODE_W), "a second OwnAck of a mirrored line ahead of its Grant record");
    return;
  }
  int kind = opcode == DAT_FILL_DATA       ? REC_FILL
             : opcode == DAT_RECOVERY_DATA ? REC_FETCH
             : opcode == DAT_HOME_DATA     ? REC_HOME_WRITE
                                           : 0;
  if (!kind) return;
  // FillData and RecoveryData answer the partner's records, HomeData follows this slice's own
  RecordStream& owner = stream[kind == REC_HOME_WRITE ? s : partner];
  auto found = owner.open.find(xid);
  if (found == owner.open.end() || found->second.kind != kind || found->second.line != line) {
    fail(kind == REC_FILL ? "FillData for no open Fill" : kind == REC_FETCH ? "RecoveryData for no open Fetch"
                                                                            : "HomeData for no open HomeWrite",
         line);
    return;
  }
  int target = (int)flit.get(DAT_TGT_LSB, NODE_W);
  if (kind == REC_FILL) {
    if (target != found->second.node || (int)flit.get(DAT_TXN_LSB, TXN_W) != found->second.txn)
      fail("FillData not sent to the Fill record's node and transaction", line);
    if (flit.get(DAT_STATE_LSB, DAT_STATE_W) != (u64)GRANT_S || !flit.bit(DAT_MIRRORED_LSB))
      fail("FillData not in state S with DAT_MIRRORED", line);
  } else if (target != slice_node(partner)) {
    fail(kind == REC_FETCH ? "RecoveryData not sent to the home" : "HomeData not sent to the mirror", line);
  }
  if (last) {
    cov.hit(kind == REC_FILL ? "mirror.fill_data" : kind == REC_FETCH ? "mirror.recovery_data" : "mirror.home_data");
    owner.open.erase(found);
  }
}

void Env::sample_slice(int s) {
  bool reset = in_reset[s];
  Flit flit;
  if (!reset) {
    if (SP(s, snp_out_valid)) {
      from_port(SP(s, snp_out_flit), flit);
      observe_out(s, CH_SNP, flit);
      fabric.slice_sent(s, CH_SNP, flit);
    }
    if (SP(s, rsp_out_valid)) {
      from_port(SP(s, rsp_out_flit), flit);
      observe_out(s, CH_RSP, flit);
      fabric.slice_sent(s, CH_RSP, flit);
    }
    if (SP(s, dat_out_valid)) {
      from_port(SP(s, dat_out_flit), flit);
      observe_out(s, CH_DAT, flit);
      fabric.slice_sent(s, CH_DAT, flit);
    }
    if (SP(s, req_in_credit)) fabric.slice_credit(s, CH_REQ);
    if (SP(s, snp_in_credit)) fabric.slice_credit(s, CH_SNP);
    if (SP(s, rsp_in_credit)) fabric.slice_credit(s, CH_RSP);
    if (SP(s, dat_in_credit)) fabric.slice_credit(s, CH_DAT);
  }

  AxiMem::Sample& axi = mem_sample[s];
  axi.awvalid = SP(s, m_axi_awvalid);
  axi.wvalid = SP(s, m_axi_wvalid);
  axi.arvalid = SP(s, m_axi_arvalid);
  axi.rready = SP(s, m_axi_rready);
  axi.bready = SP(s, m_axi_bready);
  axi.awid = SP(s, m_axi_awid);
  axi.arid = SP(s, m_axi_arid);
  axi.awaddr = SP(s, m_axi_awaddr);
  axi.araddr = SP(s, m_axi_araddr);
  axi.wstrb = SP(s, m_axi_wstrb);
  axi.wlast = SP(s, m_axi_wlast);
  axi.wuser = SP(s, m_axi_wuser);
  for (int i = 0; i < 8; ++i) {
    u32 word = SP(s, m_axi_wdata)[i];
    for (int k = 0; k < 4; ++k) axi.wbeat.b[4 * i + k] = (u8)(word >> (8 * k));
  }
  apb_ready[s] = SP(s, apb_pready);
  apb_rdata[s] = SP(s, apb_prdata);
  apb_err[s] = SP(s, apb_pslverr);
  irq_seen[s] = SP(s, irq);
}

void Env::commit_slice(int s) {
  if (!in_reset[s]) mem[s]->commit(mem_sample[s], mem_drive[s]);
  Apb& bus = apb[s];
  if (bus.phase == 1) {
    bus.phase = 2;
  } else if (bus.phase == 2 && apb_ready[s]) {
    Apb::Op op = bus.ops.front();
    bus.ops.pop_front();
    bus.phase = 0;
    if (op.done) op.done(apb_rdata[s], apb_err[s]);
  }
  if (!in_reset[s] && irq_seen[s] && !irq_busy[s]) service_irq(s);
}

void Env::step() {
  for (int s = 0; s < SLICES_IN_TB; ++s) drive_slice(s);
  top->clk = 0;
  top->eval();
  for (int s = 0; s < SLICES_IN_TB; ++s) sample_slice(s);
  top->clk = 1;
  top->eval();
  ctx->timeInc(1);
  for (int s = 0; s < SLICES_IN_TB; ++s) commit_slice(s);
  fabric.deliver_agents([this](int agent, int channel, const Flit& flit) {
    return agents[(size_t)agent]->receive(channel, flit);
  });
  for (auto& agent : agents) agent->tick();
  tb_cycle++;
  if (tb_cycle >= cfg.max_cycles && !tb_failed())
    tb_fail("cycle watchdog expired at " + std::to_string(tb_cycle) + " cycles");
}

void Env::run(u64 cycles) {
  for (u64 i = 0; i < cycles && !tb_failed(); ++i) step();
}

bool Env::wait_until(const std::function<bool()>& done, u64 limit, const std::string& what) {
  u64 end = tb_cycle + limit;
  while (!done()) {
    if (tb_failed()) return false;
    if (tb_cycle >= end) {
      tb_fail("timed out waiting for " + what);
      return false;
    }
    step();
  }
  return true;
}

void Env::apb_read(int slice, u32 addr, std::function<void(u32, bool)> done) {
  apb[slice].ops.push_back({false, addr, 0, std::move(done)});
}

void Env::apb_write(int slice, u32 addr, u32 data, std::function<void(u32, bool)> done) {
  apb[slice].ops.push_back({true, addr, data, std::move(done)});
}

u32 Env::read_reg(int slice, u32 addr, bool* slverr) {
  bool finished = false;
  u32 value = 0;
  apb_read(slice, addr, [&](u32 data, bool error) {
    finished = true;
    value = data;
    if (slverr) *slverr = error;
  });
  wait_until([&] { return finished; }, 2000, "APB read");
  return value;
}

void Env::write_reg(int slice, u32 addr, u32 data) {
  bool finished = false;
  apb_write(slice, addr, data, [&](u32, bool) { finished = true; });
  wait_until([&] { return finished; }, 2000, "APB write");
}

void Env::service_irq(int s) {
  irq_busy[s] = true;
  apb_read(s, REG_IRQ_STATUS, [this, s](u32 status, bool) {
    if (on_irq_status) on_irq_status(s, status);
    for (int bit = 0; bit < IRQ_W; ++bit)
      if ((status >> bit) & 1) cov.hit("irq.bit" + std::to_string(bit));
    drain_log(s, status);
  });
}

void Env::drain_log(int s, u32 status) {
  apb_read(s, REG_ERRLOG_STATUS, [this, s, status](u32 log_status, bool) {
    if (log_status & (1u << ERRLOG_STATUS_VALID_BIT)) {
      auto entry = std::make_shared<std::array<u32, 3>>();
      apb_read(s, REG_ERRLOG_CODE, [entry](u32 value, bool) { (*entry)[0] = value; });
      apb_read(s, REG_ERRLOG_ADDR_LO, [entry](u32 value, bool) { (*entry)[1] = value; });
      apb_read(s, REG_ERRLOG_ADDR_HI, [entry](u32 value, bool) { (*entry)[2] = value; });
      apb_write(s, REG_ERRLOG_POP, 1, [this, s, status, entry](u32, bool) {
        u32 code_word = (*entry)[0];
        u64 addr = (u64)(*entry)[1] | ((u64)((*entry)[2] & 0xfffff) << 32);
        ref.on_log_entry(s, (int)((code_word >> ERRLOG_CODE_LSB) & 0x3f), (int)((code_word >> ERRLOG_NODE_LSB) & 0x3f),
                         (int)((code_word >> ERRLOG_ID_LSB) & 0xff), addr);
        if (on_log_entry)
          on_log_entry(s, (int)((code_word >> ERRLOG_CODE_LSB) & 0x3f), (int)((code_word >> ERRLOG_NODE_LSB) & 0x3f),
                       (int)((code_word >> ERRLOG_ID_LSB) & 0xff), addr);
        cov.hit("errlog.entry");
        cov.hit("errlog.code" + std::to_string((code_word >> ERRLOG_CODE_LSB) & 0x3f));
        drain_log(s, status);
      });
      return;
    }
    if (log_status & (1u << ERRLOG_STATUS_OVERFLOW_BIT)) {
      cov.hit("errlog.overflow");
      apb_write(s, REG_ERRLOG_STATUS, 1u << ERRLOG_STATUS_OVERFLOW_BIT);
    }
    apb_write(s, REG_IRQ_STATUS, status, [this, s](u32, bool) { irq_busy[s] = false; });
  });
}

void Env::setup_registers(int s) {
  write_reg(s, REG_PROGRESS_TIMEOUT, (u32)cfg.progress_timeout);
  write_reg(s, REG_IRQ_ENABLE, (1u << IRQ_W) - 1);
  int bound = cfg.get_int("starve_bound", -1);
  if (bound >= 0) write_reg(s, REG_STARVE_BOUND, (u32)bound);
}

void Env::start(bool check_build) {
  // Flops start random and a reset that is low from time zero gives the
  // asynchronous reset logic no edge, so assertions are enabled only once a
  // few clocks in reset have cleared every flop.
  ctx->assertOn(false);
  top->clk = 0;
  top->s0_rst_n = 1;
  top->s1_rst_n = 1;
  top->eval();
  for (int s = 0; s < SLICES_IN_TB; ++s) in_reset[s] = true;
  for (int s = 0; s < SLICES_IN_TB; ++s) drive_slice(s);
  top->eval();
  run(3);
  ctx->assertOn(true);
  run(8);
  for (int s = 0; s < SLICES_IN_TB; ++s) {
    in_reset[s] = false;
    release_cycle[s] = tb_cycle;
  }
  for (int s = 0; s < SLICES_IN_TB; ++s) {
    u32 id = read_reg(s, REG_ID);
    if (id != (u32)REG_ID_VALUE) tb_fail("ID register reads " + std::to_string(id));
    u32 build = read_reg(s, REG_BUILD);
    sf_sets = 1 << ((build >> BUILD_SET_LOG2_LSB) & 0xf);
    if (check_build) {
      if (((build >> BUILD_MIRROR_BIT) & 1) != (cfg.mirror_en ? 1u : 0u)) tb_fail("BUILD.MIRROR does not match the build");
      if (((build >> BUILD_AMO_BIT) & 1) != (cfg.amo_en ? 1u : 0u)) tb_fail("BUILD.AMO does not match the build");
      if (((build >> BUILD_DCT_BIT) & 1) != (cfg.dct_en ? 1u : 0u)) tb_fail("BUILD.DCT does not match the build");
      if (((build >> BUILD_TRACKERS_LSB) & 0xff) != (u32)TRACKERS) tb_fail("BUILD.TRACKERS is not 64");
      if (sf_sets != cfg.sf_sets) tb_fail("BUILD.SET_LOG2 gives " + std::to_string(sf_sets) + " sets");
    }
    setup_registers(s);
  }
  for (int s = 0; s < SLICES_IN_TB; ++s)
    wait_until([&] { return (read_reg(s, REG_STATUS) >> STATUS_INIT_DONE_BIT) & 1; }, 20000, "STATUS.INIT_DONE");
  // Both copies start identical because unwritten memory is a function of the line address
  if (cfg.mirror_on)
    for (int s = 0; s < SLICES_IN_TB; ++s)
      if ((cfg.mirror_slices >> s) & 1) mirror_on(s);
}

void Env::mirror_on(int s) {
  stream[s] = RecordStream();
  if (cfg.nearby_mask) write_reg(s, REG_NEARBY_MASK, cfg.nearby_mask);
  u32 ctrl = (1u << CTRL_MIRROR_ON_BIT) | (cfg.fill_en ? 1u << CTRL_FILL_EN_BIT : 0u);
  write_reg(s, REG_CTRL, ctrl);
  mirror_active[s] = true;
  if (!wait_until([&] { return (read_reg(s, REG_STATUS) >> STATUS_MIRROR_ACTIVE_BIT) & 1; }, 2000,
                  "STATUS.MIRROR_ACTIVE after CTRL.MIRROR_ON"))
    return;
  u32 seen = read_reg(s, REG_CTRL);
  if (seen != ctrl) tb_fail("CTRL reads " + std::to_string(seen) + " after writing " + std::to_string(ctrl));
}

void Env::copy_to_mirror(int s) {
  for (u64 line : ref.touched)
    if (home_slice_of(line) == s) mem[1 - s]->write_line(mirror_line(line), mem[s]->line_or_initial(line));
}

void Env::reset_slice(int s, int cycles, bool apb_in_first_cycle) {
  reset_assert(s);
  run((u64)cycles);
  reset_release(s);
  if (apb_in_first_cycle) {
    bool finished = false;
    u64 started = tb_cycle;
    apb_read(s, REG_ID, [&](u32 value, bool error) {
      finished = true;
      if (value != (u32)REG_ID_VALUE || error) tb_fail("APB read in the first cycle after reset failed");
    });
    wait_until([&] { return finished; }, 50, "first APB access after reset");
    if (tb_cycle - started > 3) tb_fail("first APB access after reset took wait states");
    cov.hit("reset.apb_first_cycle");
  }
  setup_registers(s);
}

void Env::reset_assert(int s) {
  tb_trace("reset of slice %d", s);
  int open = 0;
  for (auto& agent : agents) open += agent->open_count();
  if (open > 0) cov.hit("reset.mid_traffic");
  in_reset[s] = true;
  fabric.reset_slice(s);
  mem[s]->reset();
  apb[s].ops.clear();
  apb[s].phase = 0;
  irq_busy[s] = false;
  for (auto& agent : agents) agent->drop_slice(s);
  stream[s] = RecordStream();
  handover_sent[s] = false;
  // A slice out of reset is home for its own range only
  tb_range_home[s] = s;
  if (tb_range_home[1 - s] == s) tb_range_home[1 - s] = 1 - s;
  ref.slice_reset(s, [this, s](u64 line) { return mem[s]->line_or_initial(line); });
  ref.reset_errors(s);
}

void Env::reset_release(int s) {
  in_reset[s] = false;
  release_cycle[s] = tb_cycle;
}

bool Env::drain() {
  for (auto& agent : agents) agent->generating = false;
  if (!wait_until([&] {
        for (auto& agent : agents)
          if (!agent->idle()) return false;
        return true;
      },
      (u64)cfg.request_bound * 2, "agents to finish their requests"))
    return false;
  // Flush every copy
  if (!wait_until([&] {
        bool empty = true;
        for (auto& agent : agents) {
          agent->flush_step();
          if (!agent->cache_empty() || !agent->idle()) empty = false;
        }
        return empty;
      },
      100000, "agents to flush"))
    return false;
  if (!wait_until([&] { return all_idle(); }, 100000, "fabric and memory to drain")) return false;
  for (int s = 0; s < SLICES_IN_TB; ++s) {
    if (!wait_until([&] { return ((read_reg(s, REG_STATUS) >> STATUS_OPEN_TRACKERS_LSB) & 0x7f) == 0 && all_idle(); },
                    100000, "trackers to close"))
      return false;
  }
  // Queued victims are written without a tracker, and an AW that memory holds leaves the bus
  // looking idle, so the images are read only once memory has seen no address for 100 cycles
  int quiet = 0;
  if (!wait_until(
          [&] {
            bool idle = all_idle() && !mem[0]->address_waiting() && !mem[1]->address_waiting();
            quiet = idle ? quiet + 1 : 0;
            return quiet >= 100;
          },
          100000, "memory to stay idle"))
    return false;
  run(50);
  for (int s = 0; s < SLICES_IN_TB; ++s)
    wait_until([&] { return apb[s].idle() && !irq_busy[s] && !irq_seen[s]; }, 5000, "interrupt service");
  return !tb_failed();
}

void Env::finish_checks() {
  if (tb_failed()) return;
  for (int s = 0; s < SLICES_IN_TB; ++s) {
    std::vector<u32> counts;
    for (int code = 0; code < ERR_COUNTERS; ++code) counts.push_back(read_reg(s, (u32)(REG_ERR_COUNT_BASE + 4 * code)) & 0xffff);
    ref.check_counts(s, counts);
  }
  ref.final_check([this](u64 line, LineData& data, bool poison[2]) {
    return mem[current_home(line)]->read_line(current_home_axi_line(line), data, poison);
  });
  // Every grant and owner snoop that left ahead of its record has seen that record by now
  // An abort discards the records not yet sent, so a slice whose mirroring was turned off is left out
  for (int s = 0; s < SLICES_IN_TB && check_record_order; ++s) {
    if (!mirror_active[s]) continue;
    char text[200];
    for (auto& early : stream[s].grant_early) {
      snprintf(text, sizeof text, "slice %d: grant of line 0x%llx to %d never followed by its Grant record", s,
               (unsigned long long)early.first, early.second);
      tb_fail(text);
    }
    for (auto& early : stream[s].snoop_early) {
      snprintf(text, sizeof text, "slice %d: snoop of owner %d of line 0x%llx never followed by its OwnerSnoop record",
               s, early.second, (unsigned long long)early.first);
      tb_fail(text);
    }
  }
  // No line is Exclusive after the drain, so every mirror copy holds the model value
  if (tb_failed()) return;
  for (u64 line : ref.touched) {
    int home = home_slice_of(line);
    if (!mirror_active[home]) continue;
    LineData copy;
    bool poison[2];
    mem[1 - home]->read_line(mirror_line(line), copy, poison);
    const LineData& expected = ref.golden(line);
    for (int i = 0; i < LINE_BYTES; ++i) {
      if (poison[i / BEAT_BYTES_TB] || copy.b[i] == expected.b[i]) continue;
      char text[400];
      snprintf(text, sizeof text, "mirror copy of line 0x%llx after the drain: expected %s, seen %s",
               (unsigned long long)line, hex_line(expected).c_str(), hex_line(copy).c_str());
      tb_fail(text);
      return;
    }
  }
}

// The MirrorAck of Handover has reached the old home. Every line of its range is
// now in the partner's mirror region, and no agent may hold one of them.
void Env::handover(int old_home) {
  int new_home = 1 - old_home;
  tb_trace("handover of slice %d's range to slice %d", old_home, new_home);
  cov.hit("failover.handover");
  tb_range_home[old_home] = new_home;
  mirror_active[old_home] = false;
  for (auto& agent : agents) {
    for (u64 line : ref.touched) {
      if (home_slice_of(line) != old_home || agent->state(line) == ST_I) continue;
      char text[200];
      snprintf(text, sizeof text, "agent holds line 0x%llx of slice %d's range in %s at the handover",
               (unsigned long long)line, old_home, state_name(agent->state(line)));
      tb_fail(text);
      return;
    }
  }
  int checked = 0;
  for (u64 line : ref.touched) {
    if (home_slice_of(line) != old_home || ref.writes_pending(line)) continue;
    LineData copy;
    bool poison[2];
    mem[new_home]->read_line(mirror_line(line), copy, poison);
    const LineData& expected = ref.golden(line);
    checked++;
    for (int i = 0; i < LINE_BYTES; ++i) {
      if (poison[i / BEAT_BYTES_TB] || copy.b[i] == expected.b[i]) continue;
      char text[400];
      snprintf(text, sizeof text, "line 0x%llx in the new home's memory at the handover: expected %s, seen %s",
               (unsigned long long)line, hex_line(expected).c_str(), hex_line(copy).c_str());
      tb_fail(text);
      return;
    }
  }
  tb_trace("handover: %d lines of the old range checked in the new home's memory", checked);
  if (on_handover) on_handover(old_home);
}

u64 Env::random_line(int slice, int set) {
  u64 line = rng.next() & ((1ULL << 34) - 1);
  if (set >= 0) line = (line & ~(u64)(sf_sets - 1)) | (u64)set;
  int target = slice < 0 ? rng.range(0, 1) : slice;
  // Bits 11:8 are above any test set index, so fixing the hash there keeps the set
  int hash = home_slice_of(line) ^ target;
  line ^= (u64)hash << 8;
  return line;
}

u64 Env::line_in_set(int slice, int set, int index) {
  u64 line = ((u64)(index + 1) << 12) | (u64)set;
  int hash = home_slice_of(line) ^ slice;
  line ^= (u64)hash << 8;
  return line;
}
