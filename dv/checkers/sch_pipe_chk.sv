// Request pipeline checker, bound into every sch_pipe

module sch_pipe_chk #(
    parameter int SF_SETS = 2048,
    parameter int TRACKERS = 64,
    parameter int TRK_W = 6,
    parameter int EVICT_ENTRIES = 8,
    parameter int EVICT_W = 3,
    parameter int LINE_ADDR_W = 46,
    parameter int ADDR_W = 52,
    parameter int PARK_ENTRIES = 32,
    parameter int PARK_W = 5,
    parameter int XID_W = 7,
    parameter int EVICT_XID_BASE = 64,
    parameter int SNP_FLIT_W = 166,
    parameter int SHORT_W = 5,
    parameter int SHORT_REC = 0,
    parameter int SHORT_BUF = 1
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_trk_alloc_s4,
    input logic [TRK_W-1:0] pipe_trk_id_s4,
    input logic [ADDR_W-1:0] pipe_trk_addr_s4,
    input logic [TRACKERS-1:0] trk_pipe_active,
    input logic [TRACKERS*LINE_ADDR_W-1:0] trk_pipe_line,
    input logic [TRACKERS-1:0] trk_pipe_done,
    input logic [TRK_W:0] trk_pipe_free_count,
    input logic [EVICT_ENTRIES-1:0] evict_pipe_active,
    input logic [EVICT_ENTRIES*LINE_ADDR_W-1:0] evict_pipe_line,
    input logic [EVICT_ENTRIES-1:0] evict_pipe_done,
    input logic pipe_evict_alloc_s4,
    input logic [EVICT_W-1:0] evict_next_id,
    input logic valid_s3,
    input logic valid_s4,
    input logic [LINE_ADDR_W-1:0] line_s3,
    input logic [LINE_ADDR_W-1:0] line_s4,
    input logic credit_free,
    input logic load_credit,
    input logic take_woken,
    input logic [2:0] credits_held,
    input logic [PARK_ENTRIES-1:0] park_valid,
    input logic [PARK_ENTRIES-1:0] park_has_prev,
    input logic [PARK_ENTRIES-1:0] park_hold,
    input logic [PARK_ENTRIES-1:0] park_in_pipe,
    input logic [PARK_ENTRIES*PARK_W-1:0] park_prev,
    input logic [PARK_ENTRIES*XID_W-1:0] park_holder,
    input logic [PARK_W:0] park_count,
    input logic park_new,
    input logic park_room,
    input logic pipe_ing_retry_valid,
    input logic outcome_retry,
    input logic [1:0] rec_valid,
    input logic [2*SNP_FLIT_W-1:0] rec_flits,
    input logic rec_room,
    input logic mirrored,
    input logic evict_rec,
    input logic [1:0] trk_rec_count,
    input logic take_req,
    input logic ing_reserved,
    input logic pipe_trk_rsv_claim,
    input logic pipe_trk_rsv_release_s4,
    input logic pipe_trk_alloc_s4_any,
    input logic reserved_s4,
    input logic park_pick_valid,
    input logic pipe_ing_credit_ok,
    input logic mout_fo_draining,
    input logic fo_recall_done,
    input logic recall_op_s4,
    input logic take_recall,
    input logic load_s1,
    input logic outcome_park,
    input logic valid_s1,
    input logic valid_s2,
    input logic woken_s4,
    input logic park_held_s4,
    input logic claim_valid,
    input logic claim_own_s4,
    input logic [SHORT_W-1:0] claim_short,
    input logic dbuf_alloc_s4,
    input logic [PARK_ENTRIES-1:0] park_wait
);
  localparam int SET_W = $clog2(SF_SETS);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [LINE_ADDR_W-1:0] alloc_line;
  assign alloc_line = pipe_trk_addr_s4[ADDR_W-1:ADDR_W-LINE_ADDR_W];

  // Mirror records: written only by a mirrored allocation with room, slot 0 first, the
  // victim's OwnerSnoop ahead of the record of the line that takes its way, and one record
  // counted by the tracker for every record of the transaction
  `include "sch_msg.vh"
  wire [SNP_OPC_W-1:0] slot0_opc = rec_flits[SNP_OPC_LSB+:SNP_OPC_W];
  wire [XID_W-1:0] slot0_xid = rec_flits[SNP_XID_LSB+:XID_W];
  wire [XID_W-1:0] slot1_xid = rec_flits[SNP_W+SNP_XID_LSB+:XID_W];
  wire [1:0] trans_count = 2'(rec_valid[0]) + 2'(rec_valid[1]) - 2'(pipe_evict_alloc_s4 && evict_rec);

  a_rec_alloc :
  assert property (rec_valid != 0 |-> (pipe_trk_alloc_s4 || (recall_op_s4 && pipe_evict_alloc_s4))
      && mirrored && rec_room)
  else $error("sch_pipe: records written without a mirrored allocation or recall with room");
  a_rec_order :
  assert property (rec_valid[1] |-> rec_valid[0])
  else $error("sch_pipe: record slot 1 written without slot 0");
  a_rec_evict_first :
  assert property (pipe_evict_alloc_s4 && evict_rec |->
      rec_valid[0] && slot0_opc == REC_OWNER_SNOOP && slot0_xid == XID_W'(EVICT_XID_BASE) + XID_W'(evict_next_id))
  else $error("sch_pipe: owned victim's OwnerSnoop not in slot 0");
  a_rec_evict_only :
  assert property (rec_valid[0] && slot0_xid >= XID_W'(EVICT_XID_BASE) |-> pipe_evict_alloc_s4 && evict_rec)
  else $error("sch_pipe: eviction record without an owned victim");
  a_rec_tracker_xid :
  assert property (rec_valid[1] |-> slot1_xid == {1'b0, pipe_trk_id_s4})
  else $error("sch_pipe: record slot 1 names another tracker");
  a_rec_count :
  assert property (pipe_trk_alloc_s4 && mirrored |-> trk_rec_count == trans_count)
  else $error("sch_pipe: tracker record count %0d, %0d records written", trk_rec_count, trans_count);

  // Allocation
  logic line_open;
  always_comb begin
    line_open = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (trk_pipe_active[i] && !trk_pipe_done[i] && trk_pipe_line[i*LINE_ADDR_W+:LINE_ADDR_W] == alloc_line) begin
        line_open = 1'b1;
      end
    end
    for (int i = 0; i < EVICT_ENTRIES; i++) begin
      if (evict_pipe_active[i] && !evict_pipe_done[i] &&
          evict_pipe_line[i*LINE_ADDR_W+:LINE_ADDR_W] == alloc_line) begin
        line_open = 1'b1;
      end
    end
  end

  a_alloc_line_free :
  assert property (pipe_trk_alloc_s4 |-> !line_open)
  else $error("sch_pipe: tracker allocated for a line with an open tracker or eviction entry");

  a_alloc_tracker_free :
  assert property (pipe_trk_alloc_s4 |-> !trk_pipe_active[pipe_trk_id_s4])
  else $error("sch_pipe: allocated tracker %0d is still active", pipe_trk_id_s4);

  a_alloc_not_repeated :
  assert property (pipe_trk_alloc_s4 |=> !(pipe_trk_alloc_s4 && pipe_trk_id_s4 == $past(
      pipe_trk_id_s4
  )))
  else $error("sch_pipe: one tracker allocated in two cycles in a row");

  a_alloc_has_header :
  assert property (pipe_trk_alloc_s4 |-> valid_s4)
  else $error("sch_pipe: allocation without a header in S4");

  a_evict_entry_predicted :
  assert property (pipe_evict_alloc_s4 |-> !evict_pipe_active[evict_next_id])
  else $error("sch_pipe: predicted eviction entry %0d is busy", evict_next_id);

  a_evict_entry_taken :
  assert property (pipe_evict_alloc_s4 |=> evict_pipe_active[$past(evict_next_id)])
  else $error("sch_pipe: the eviction buffer took another entry than the one predicted");

  // Same set never in S3 and S4 together
  a_s3_s4_sets :
  assert property (valid_s3 && valid_s4 |-> line_s3[SET_W-1:0] != line_s4[SET_W-1:0])
  else $error("sch_pipe: S3 and S4 hold the same set");

  // Credits
  a_credit_taken_free :
  assert property (load_credit |-> credit_free)
  else $error("sch_pipe: credit taken with none free");

  a_credit_count :
  assert property ({1'b0, credits_held} <= 4'd4)
  else $error("sch_pipe: more than four credits held");

  a_woken_with_credit :
  assert property (take_woken |-> load_credit)
  else $error("sch_pipe: woken header entered S1 without a credit");

  // Park list
  a_park_count :
  assert property (park_count <= PARK_ENTRIES[PARK_W:0])
  else $error("sch_pipe: park count %0d", park_count);

  a_park_room :
  assert property (park_new |-> park_room)
  else $error("sch_pipe: parked into a full list");

  a_retry_reported :
  assert property (outcome_retry == pipe_ing_retry_valid)
  else $error("sch_pipe: Retry not reported, or reported without an S4 refusal");

  // Reservations: claimed by their own header at S0, released only by it in S4
  a_claim_reserved :
  assert property (pipe_trk_rsv_claim == (take_req && ing_reserved))
  else $error("sch_pipe: reservation claimed without its header");

  a_release_unallocated :
  assert property (pipe_trk_rsv_release_s4 |-> valid_s4 && reserved_s4 && !pipe_trk_alloc_s4_any)
  else $error("sch_pipe: reservation released by a header that allocated or held none");

  a_reserved_allocates_or_releases :
  assert property (valid_s4 && reserved_s4 && !pipe_trk_alloc_s4_any |-> pipe_trk_rsv_release_s4)
  else $error("sch_pipe: reserved header left S4 keeping its reservation");

  // A woken head comes before new headers for a credit
  a_credit_ok_after_woken :
  assert property (pipe_ing_credit_ok |-> credit_free && (!park_pick_valid ||
      trk_pipe_free_count > {4'b0, credits_held} + 7'd1))
  else $error("sch_pipe: new header offered the credit of a woken head");

  // Recall walk: ops only during the failover drain, last in S0, and each one at most moves one
  // way into the eviction buffer
  a_recall_in_drain :
  assert property (take_recall |-> mout_fo_draining)
  else $error("sch_pipe: recall op outside the failover drain");

  a_recall_alone :
  assert property (take_recall |-> load_s1 && !take_req && !take_woken)
  else $error("sch_pipe: recall op taken beside another header");

  a_recall_outcome :
  assert property (recall_op_s4 |-> !pipe_trk_alloc_s4 && !outcome_park && !outcome_retry &&
      !pipe_trk_rsv_release_s4)
  else $error("sch_pipe: recall op allocated, parked, was retried or released a reservation");

  a_recall_done_quiet :
  assert property (fo_recall_done && mout_fo_draining |-> trk_pipe_active == '0 &&
      evict_pipe_active == '0 && park_count == '0)
  else $error("sch_pipe: recall walk reported done with work still open");

  a_recall_done_cleared :
  assert property (!mout_fo_draining |=> !fo_recall_done)
  else $error("sch_pipe: recall walk done outside the failover drain");

  a_recall_done_held :
  assert property (fo_recall_done && mout_fo_draining |=> fo_recall_done || !mout_fo_draining)
  else $error("sch_pipe: recall walk done fell during the drain");

  // A header that holds a park entry waits there for resources, it is never retried
  a_held_not_retried :
  assert property (outcome_retry |-> !woken_s4 && !park_held_s4)
  else $error("sch_pipe: a header holding a park entry was answered Retry");

  // What the claim waits for goes to no other header
  a_claim_buf :
  assert property (pipe_trk_alloc_s4_any && claim_valid && !claim_own_s4 && claim_short[SHORT_BUF] |->
                   !dbuf_alloc_s4)
  else $error("sch_pipe: a data buffer line the claim waits for went to another header");

  a_claim_rec :
  assert property (pipe_trk_alloc_s4_any && claim_valid && !claim_own_s4 && claim_short[SHORT_REC] |->
                   rec_valid == 2'b00)
  else $error("sch_pipe: record room the claim waits for went to another header");

  // A waiting entry is the head of its line and waits on no holder
  generate
    for (genvar w = 0; w < PARK_ENTRIES; w++) begin : g_wait
      a_wait_head :
      assert property (park_valid[w] && park_wait[w] |-> !park_has_prev[w] && !park_hold[w])
      else $error("sch_pipe: waiting park entry %0d is not a free-standing head", w);
    end
  endgenerate

  // Every parked header waits on a live holder, on an older entry of its line, or is woken
  localparam int XIDS = TRACKERS + EVICT_ENTRIES;
  logic [XIDS-1:0] live;
  assign live = {evict_pipe_active | evict_pipe_done, trk_pipe_active | trk_pipe_done};

  generate
    for (genvar e = 0; e < PARK_ENTRIES; e++) begin : g_entry
      logic [ XID_W-1:0] holder;
      logic [PARK_W-1:0] prev;
      assign holder = park_holder[e*XID_W+:XID_W];
      assign prev   = park_prev[e*PARK_W+:PARK_W];
      logic holder_live;
      assign holder_live = (int'(holder) < XIDS) ? live[holder] : 1'b0;

      a_holder_live :
      assert property (park_valid[e] && !park_has_prev[e] && park_hold[e] && !park_in_pipe[e] |-> holder_live)
      else $error("sch_pipe: park entry %0d waits on holder %0d, which is gone", e, holder);

      a_prev_live :
      assert property (park_valid[e] && park_has_prev[e] |-> park_valid[prev] && prev != e)
      else $error("sch_pipe: park entry %0d follows entry %0d, which is free", e, prev);

      a_holder_range :
      assert property (park_valid[e] && park_hold[e] |-> holder < XID_W'(XIDS))
      else $error("sch_pipe: park entry %0d holder %0d out of range", e, holder);
    end
  endgenerate

endmodule

bind sch_pipe sch_pipe_chk #(
    .SF_SETS(SF_SETS)
) u_sch_pipe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pipe_trk_alloc_s4(pipe_trk_alloc_s4),
    .pipe_trk_id_s4(pipe_trk_id_s4),
    .pipe_trk_addr_s4(pipe_trk_addr_s4),
    .trk_pipe_active(trk_pipe_active),
    .trk_pipe_line(trk_pipe_line),
    .trk_pipe_done(trk_pipe_done),
    .trk_pipe_free_count(trk_pipe_free_count),
    .evict_pipe_active(evict_pipe_active),
    .evict_pipe_line(evict_pipe_line),
    .evict_pipe_done(evict_pipe_done),
    .pipe_evict_alloc_s4(pipe_evict_alloc_s4),
    .evict_next_id(evict_next_id),
    .valid_s3(u_look.valid_s3),
    .valid_s4(valid_s4),
    .line_s3(line_s3),
    .line_s4(line_s4),
    .credit_free(u_pick.credit_free),
    .load_credit(u_pick.load_credit),
    .take_woken(take_woken),
    .credits_held(u_pick.credits_held),
    .park_valid(u_dispatch.u_park.valid_q),
    .park_has_prev(u_dispatch.u_park.has_prev_q),
    .park_hold(u_dispatch.u_park.hold_q),
    .park_in_pipe(u_dispatch.u_park.in_pipe_q),
    .park_prev(u_dispatch.u_park.prev_flat),
    .park_holder(u_dispatch.u_park.holder_flat),
    .park_count(u_dispatch.park_count),
    .park_new(s4_park_new),
    .park_room(u_dispatch.park_free_valid),
    .pipe_ing_retry_valid(pipe_ing_retry_valid),
    .outcome_retry(u_dispatch.outcome_retry),
    .rec_valid(pipe_mout_rec_valid_s4),
    .rec_flits(pipe_mout_rec_s4),
    .rec_room(mout_pipe_room),
    .mirrored(u_dispatch.mirrored_s4),
    .evict_rec(pipe_evict_rec_s4),
    .trk_rec_count(pipe_trk_rec_count_s4),
    .take_req(u_pick.take_req),
    .ing_reserved(u_pick.ing_reserved),
    .pipe_trk_rsv_claim(pipe_trk_rsv_claim),
    .pipe_trk_rsv_release_s4(pipe_trk_rsv_release_s4),
    .pipe_trk_alloc_s4_any(pipe_trk_alloc_s4),
    .reserved_s4(reserved_s4),
    .park_pick_valid(park_pick_valid),
    .pipe_ing_credit_ok(pipe_ing_credit_ok),
    .mout_fo_draining(mout_fo_draining),
    .fo_recall_done(fo_recall_done),
    .recall_op_s4(u_dispatch.recall_op_s4),
    .take_recall(u_pick.take_recall),
    .load_s1(u_pick.load_s1),
    .outcome_park(u_dispatch.outcome_park),
    .valid_s1(valid_s1),
    .valid_s2(u_look.valid_s2),
    .woken_s4(woken_s4),
    .park_held_s4(u_dispatch.park_held_s4),
    .claim_valid(u_dispatch.park_claim_valid),
    .claim_own_s4(u_dispatch.claim_own_s4),
    .claim_short(u_dispatch.park_claim_short),
    .dbuf_alloc_s4(pipe_dbuf_alloc_s4),
    .park_wait(u_dispatch.u_park.wait_q)
);

// S4 decision: the entry it writes keeps an owner as the only holder
module sch_pipe_decide_chk (
    input logic clk,
    input logic rst_n,
    input logic valid_s4,
    input logic [4:0] agent_s4,
    input logic hit_s4,
    input logic [1:0] hit_state_s4,
    input logic [31:0] hit_sharers_s4,
    input logic outcome_alloc,
    input logic sf_change,
    input logic [1:0] sf_state,
    input logic [31:0] sf_sharers,
    input logic [1:0] snp_kind,
    input logic [31:0] snp_vec
);
  `include "sch_params.vh"
  `include "sch_dir.vh"

  localparam logic [1:0] SNP_KIND_INV = 2'd1;
  localparam logic [1:0] SNP_KIND_DGD = 2'd2;

  function automatic logic entry_ok(input logic [SF_STATE_W-1:0] state, input logic [AGENTS-1:0] sharers);
    case (state)
      SF_EXCL: entry_ok = $onehot(sharers);
      SF_SHARED: entry_ok = sharers != '0;
      SF_INVALID: entry_ok = sharers == '0;
      default: entry_ok = 1'b0;
    endcase
  endfunction

  logic [AGENTS-1:0] requester_bit;
  logic hit_ok;
  assign requester_bit = AGENTS'(1) << agent_s4;
  assign hit_ok = !hit_s4 || ((hit_state_s4 == SF_SHARED || hit_state_s4 == SF_EXCL) &&
      entry_ok(hit_state_s4, hit_sharers_s4));

  a_entry_rules :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s4 && hit_ok && sf_change |-> entry_ok(sf_state, sf_sharers));
  a_owner_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s4 && hit_ok && outcome_alloc && sf_change && sf_state == SF_EXCL |->
      sf_sharers == requester_bit &&
      (!hit_s4 || (hit_sharers_s4 & ~requester_bit) == '0 || snp_kind == SNP_KIND_INV) &&
      (hit_sharers_s4 & ~requester_bit & ~snp_vec & {AGENTS{hit_s4}}) == '0);
  a_owner_downgraded :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s4 && hit_ok && outcome_alloc && sf_change && sf_state == SF_SHARED && hit_s4 &&
      hit_state_s4 == SF_EXCL && (hit_sharers_s4 & requester_bit) == '0 |->
      snp_kind == SNP_KIND_DGD && snp_vec == hit_sharers_s4);

endmodule

bind sch_pipe_dispatch sch_pipe_decide_chk u_decide_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid_s4(valid_s4),
    .agent_s4(agent_s4),
    .hit_s4(hit_s4),
    .hit_state_s4(hit_state_s4),
    .hit_sharers_s4(hit_sharers_s4),
    .outcome_alloc(outcome_alloc),
    .sf_change(sf_change),
    .sf_state(sf_state),
    .sf_sharers(sf_sharers),
    .snp_kind(snp_kind),
    .snp_vec(snp_vec)
);

// Park list: a header is offered only once every older header of its line has left
module sch_pipe_park_chk #(
    parameter int ENTRIES = 32,
    parameter int INDEX_W = 5,
    parameter int LINE_W = 46
) (
    input logic clk,
    input logic rst_n,
    input logic park_valid,
    input logic [INDEX_W-1:0] park_index,
    input logic [LINE_W-1:0] park_line,
    input logic release_valid,
    input logic [INDEX_W-1:0] release_index,
    input logic pick_valid,
    input logic [INDEX_W-1:0] pick_index,
    input logic [ENTRIES-1:0] valid_q,
    input logic [ENTRIES-1:0] has_prev_q,
    input logic [ENTRIES*INDEX_W-1:0] prev_flat,
    input logic [ENTRIES*LINE_W-1:0] entry_lines
);

  // older[i][j]: entry i held a header of j's line when j parked
  logic [ENTRIES-1:0] older[ENTRIES];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) older[i] <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (release_valid && release_index == INDEX_W'(i)) older[i] <= '0;
        if (park_valid && park_index == INDEX_W'(i)) begin
          older[i] <= '0;
          for (int j = 0; j < ENTRIES; j++) begin
            older[j][i] <= valid_q[j] && entry_lines[j*LINE_W+:LINE_W] == park_line;
          end
        end
      end
    end
  end

  generate
    for (genvar j = 0; j < ENTRIES; j++) begin : g_order
      logic [ENTRIES-1:0] ahead;
      always_comb for (int i = 0; i < ENTRIES; i++) ahead[i] = older[i][j];
      a_arrival_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          pick_valid && pick_index == INDEX_W'(j) |-> (valid_q & ahead) == '0);
      a_prev_older :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_q[j] && has_prev_q[j] |->
          valid_q[prev_flat[j*INDEX_W+:INDEX_W]] && older[prev_flat[j*INDEX_W+:INDEX_W]][j]);
    end
  endgenerate

endmodule

bind sch_pipe_park sch_pipe_park_chk #(
    .ENTRIES(PARK_ENTRIES),
    .INDEX_W(PARK_W),
    .LINE_W(LINE_ADDR_W)
) u_park_chk (
    .clk(clk),
    .rst_n(rst_n),
    .park_valid(park_valid),
    .park_index(park_index),
    .park_line(park_line),
    .release_valid(release_valid),
    .release_index(release_index),
    .pick_valid(pick_valid),
    .pick_index(pick_index),
    .valid_q(valid_q),
    .has_prev_q(has_prev_q),
    .prev_flat(prev_flat),
    .entry_lines(entry_lines)
);
