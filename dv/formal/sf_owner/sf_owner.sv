// SF entry written by the S4 decision: an owner is the only holder, and taking ownership
// snoops every other holder
module sf_owner (
    is_request,
    is_victim,
    is_recall,
    opcode,
    requester,
    woken,
    hold_any,
    hit,
    hit_way,
    hit_state,
    hit_sharers,
    victim_ok,
    victim_way,
    victim_state,
    tainted,
    tracker_ok,
    evict_avail,
    dbuf_avail,
    dbuf_avail_dat_wait,
    mem_rd_ok,
    park_room,
    vic_trk_capture,
    vic_trk_park,
    vic_trk_keep,
    vic_evict,
    vic_has_data,
    mirrored,
    fill_ok,
    early_ok,
    rec_room,
    wait_ok,
    blocked
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_dir.vh"

  input logic is_request;
  input logic is_victim;
  input logic is_recall;
  input logic [REQ_OPC_W-1:0] opcode;
  input logic [AGENT_W-1:0] requester;
  input logic woken;
  input logic hold_any;
  input logic hit;
  input logic [WAY_W-1:0] hit_way;
  input logic [SF_STATE_W-1:0] hit_state;
  input logic [AGENTS-1:0] hit_sharers;
  input logic victim_ok;
  input logic [WAY_W-1:0] victim_way;
  input logic [SF_STATE_W-1:0] victim_state;
  input logic tainted;
  input logic tracker_ok;
  input logic evict_avail;
  input logic dbuf_avail;
  input logic dbuf_avail_dat_wait;
  input logic mem_rd_ok;
  input logic park_room;
  input logic vic_trk_capture;
  input logic vic_trk_park;
  input logic vic_trk_keep;
  input logic vic_evict;
  input logic vic_has_data;
  input logic mirrored;
  input logic fill_ok;
  input logic early_ok;
  input logic rec_room;
  input logic wait_ok;
  input logic [SHORT_W-1:0] blocked;

  logic outcome_alloc;
  logic outcome_park;
  logic outcome_retry;
  logic outcome_wait;
  logic [SHORT_W-1:0] short;
  logic sf_change;
  logic [WAY_W-1:0] sf_way;
  logic [SF_STATE_W-1:0] sf_state;
  logic [AGENTS-1:0] sf_sharers;
  logic sf_touch;
  logic evict_alloc;
  logic [1:0] snp_kind;
  logic [AGENTS-1:0] snp_vec;
  logic owner_wait;
  logic any_owner;
  logic buf_need;
  logic buf_dat_wait;
  logic mem_read;
  logic read_after;
  logic [2:0] grant;
  logic pinned;
  logic [REQ_OPC_W-1:0] opcode_out;
  logic fwd;
  logic vic_to_trk;
  logic vic_capture;
  logic vic_to_evict;
  logic vic_write;
  logic vic_unexpected;
  logic [1:0] rec_first;
  logic rec_grant;
  logic rec_evict;
  logic rec_hold;
  logic fill;

  sch_pipe_decide dut (
      .is_request(is_request),
      .is_victim(is_victim),
      .is_recall(is_recall),
      .opcode(opcode),
      .requester(requester),
      .woken(woken),
      .hold_any(hold_any),
      .hit(hit),
      .hit_way(hit_way),
      .hit_state(hit_state),
      .hit_sharers(hit_sharers),
      .victim_ok(victim_ok),
      .victim_way(victim_way),
      .victim_state(victim_state),
      .tainted(tainted),
      .tracker_ok(tracker_ok),
      .evict_avail(evict_avail),
      .dbuf_avail(dbuf_avail),
      .dbuf_avail_dat_wait(dbuf_avail_dat_wait),
      .mem_rd_ok(mem_rd_ok),
      .park_room(park_room),
      .vic_trk_capture(vic_trk_capture),
      .vic_trk_park(vic_trk_park),
      .vic_trk_keep(vic_trk_keep),
      .vic_evict(vic_evict),
      .vic_has_data(vic_has_data),
      .mirrored(mirrored),
      .fill_ok(fill_ok),
      .early_ok(early_ok),
      .rec_room(rec_room),
      .wait_ok(wait_ok),
      .blocked(blocked),
      .outcome_alloc(outcome_alloc),
      .outcome_park(outcome_park),
      .outcome_retry(outcome_retry),
      .outcome_wait(outcome_wait),
      .short(short),
      .sf_change(sf_change),
      .sf_way(sf_way),
      .sf_state(sf_state),
      .sf_sharers(sf_sharers),
      .sf_touch(sf_touch),
      .evict_alloc(evict_alloc),
      .snp_kind(snp_kind),
      .snp_vec(snp_vec),
      .owner_wait(owner_wait),
      .any_owner(any_owner),
      .buf_need(buf_need),
      .buf_dat_wait(buf_dat_wait),
      .mem_read(mem_read),
      .read_after(read_after),
      .grant(grant),
      .pinned(pinned),
      .opcode_out(opcode_out),
      .fwd(fwd),
      .vic_to_trk(vic_to_trk),
      .vic_capture(vic_capture),
      .vic_to_evict(vic_to_evict),
      .vic_write(vic_write),
      .vic_unexpected(vic_unexpected),
      .rec_first(rec_first),
      .rec_grant(rec_grant),
      .rec_evict(rec_evict),
      .rec_hold(rec_hold),
      .fill(fill)
  );

  // Entry rules: an owner is the only holder, a Shared entry has a holder, an invalid one none
  function automatic logic entry_ok(input logic [SF_STATE_W-1:0] state, input logic [AGENTS-1:0] sharers);
    case (state)
      SF_EXCL: entry_ok = (sharers != '0) && ((sharers & (sharers - 1'b1)) == '0);
      SF_SHARED: entry_ok = sharers != '0;
      SF_INVALID: entry_ok = sharers == '0;
      default: entry_ok = 1'b0;
    endcase
  endfunction

  logic [AGENTS-1:0] requester_bit;
  assign requester_bit = AGENTS'(1) << requester;

  // S4 sees one kind of header, and a hit is on a Shared or Exclusive entry that keeps the rules
  always_comb begin
    assume (is_request + is_victim + is_recall <= 1);
    assume (!hit || ((hit_state == SF_SHARED || hit_state == SF_EXCL) && entry_ok(hit_state, hit_sharers)));
  end

  always_comb begin
    assert (!sf_change || entry_ok(sf_state, sf_sharers));
    // ownership granted: the requester is the only holder and every other holder is invalidated
    if (outcome_alloc && sf_change && sf_state == SF_EXCL) begin
      assert (sf_sharers == requester_bit);
      assert (!hit || (hit_sharers & ~requester_bit) == '0 || snp_kind == 2'd1);
      assert ((hit_sharers & ~requester_bit & ~snp_vec & {AGENTS{hit}}) == '0);
    end
    // a Shared grant over an owner downgrades it
    if (outcome_alloc && sf_change && sf_state == SF_SHARED && hit && hit_state == SF_EXCL &&
        (hit_sharers & requester_bit) == '0) begin
      assert (snp_kind == 2'd2 && snp_vec == hit_sharers);
    end
  end
endmodule
