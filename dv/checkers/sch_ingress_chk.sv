// Bound assertions for sch_ingress

module sch_ingress_chk (
    input logic clk,
    input logic rst_n,
    input logic req_in_valid,
    input logic req_in_credit,
    input logic snp_in_valid,
    input logic snp_in_credit,
    input logic rsp_in_valid,
    input logic rsp_in_credit,
    input logic dat_in_valid,
    input logic dat_in_credit,
    input logic req_q_valid,
    input logic snp_q_valid,
    input logic rsp_q_valid,
    input logic dat_q_valid,
    input logic req_full,
    input logic snp_full,
    input logic rsp_full,
    input logic dat_full,
    input logic req_empty,
    input logic snp_empty,
    input logic rsp_empty,
    input logic dat_empty,
    input logic req_pop,
    input logic snp_pop,
    input logic rsp_pop,
    input logic dat_pop,
    input logic ing_pipe_req_valid,
    input logic pipe_ing_req_ready,
    input logic refuse_valid,
    input logic refuse_full,
    input logic ing_dbuf_wr_valid,
    input logic dbuf_ing_wr_ready,
    input logic ing_dbuf_alloc,
    input logic dbuf_ing_avail,
    input logic ing_pipe_vic_valid,
    input logic pipe_ing_vic_ready,
    input logic ing_min_snp_valid,
    input logic min_ing_snp_ready,
    input logic ing_min_dat_valid,
    input logic min_ing_dat_ready,
    input logic fo_draining,
    input logic ing_egr_rsp_valid,
    input logic [164:0] ing_egr_rsp_flit
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  localparam int DEPTH = 8;
  localparam int AGENT_COUNT = 32;
  localparam int OPEN_LIMIT = 8;

  // Credits the sender holds, as seen from the ports
  int req_held;
  int snp_held;
  int rsp_held;
  int dat_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_held <= 0;
      snp_held <= 0;
      rsp_held <= 0;
      dat_held <= 0;
    end else begin
      req_held <= req_held + int'(req_in_credit) - int'(req_in_valid);
      snp_held <= snp_held + int'(snp_in_credit) - int'(snp_in_valid);
      rsp_held <= rsp_held + int'(rsp_in_credit) - int'(rsp_in_valid);
      dat_held <= dat_held + int'(dat_in_credit) - int'(dat_in_valid);
    end
  end

  // Credit accounting
  a_req_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) req_held >= 0 && req_held <= DEPTH);
  a_snp_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) snp_held >= 0 && snp_held <= DEPTH);
  a_rsp_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_held >= 0 && rsp_held <= DEPTH);
  a_dat_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) dat_held >= 0 && dat_held <= DEPTH);

  a_req_flit_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) req_in_valid |-> req_held > 0);
  a_snp_flit_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) snp_in_valid |-> snp_held > 0);
  a_rsp_flit_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_in_valid |-> rsp_held > 0);
  a_dat_flit_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_in_valid |-> dat_held > 0);

  // Flops reset at the first clock edge in reset when the simulation starts from a
  // random state with reset already low, so the checks below start one edge later
  bit reset_edge_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_edge_seen <= 1'b1;

  // No credit while in reset
  a_no_credit_in_reset :
  assert property (@(posedge clk) reset_edge_seen && !rst_n |-> !(req_in_credit || snp_in_credit || rsp_in_credit
      || dat_in_credit));

  // Receive FIFOs
  a_req_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_q_valid && req_full));
  a_snp_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !(snp_q_valid && snp_full));
  a_rsp_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_q_valid && rsp_full));
  a_dat_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !(dat_q_valid && dat_full));
  a_req_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_pop && req_empty));
  a_snp_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) !(snp_pop && snp_empty));
  a_rsp_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_pop && rsp_empty));
  a_dat_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) !(dat_pop && dat_empty));

  // Pipe reports always find room
  a_retry_report_room :
  assert property (@(posedge clk) disable iff (!rst_n) refuse_valid |-> !refuse_full);

  // Handshakes hold until taken
  a_vic_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ing_pipe_vic_valid && !pipe_ing_vic_ready
      |=> ing_pipe_vic_valid);
  a_dbuf_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ing_dbuf_wr_valid && !dbuf_ing_wr_ready
      |=> ing_dbuf_wr_valid);
  a_min_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ing_min_snp_valid && !min_ing_snp_ready
      |=> ing_min_snp_valid);
  a_min_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ing_min_dat_valid && !min_ing_dat_ready
      |=> ing_min_dat_valid);
  a_alloc_needs_line :
  assert property (@(posedge clk) disable iff (!rst_n) ing_dbuf_alloc |-> dbuf_ing_avail);

  // Failover drain
  a_no_retry_grant_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) fo_draining && ing_egr_rsp_valid
      |-> ing_egr_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W] != RSP_RETRY_GRANT);

endmodule

// Request routing and open request counts
module sch_ingress_req_chk (
    input logic clk,
    input logic rst_n,
    input logic ing_pipe_req_valid,
    input logic pipe_ing_req_ready,
    input logic req_hold,
    input logic hold_valid,
    input logic replay_valid,
    input logic replay_taken,
    input logic list_busy,
    input logic refuse_valid,
    input logic pipe_ing_credit_ok,
    input logic req_direct,
    input logic [5:0] req_src,
    input logic req_counted,
    input logic [127:0] open_count,
    input logic [31:0] open_full,
    input logic draining,
    input logic req_is_evict,
    input logic req_resend,
    input logic req_live,
    input logic replay_offer,
    input logic drain_valid,
    input logic release_valid,
    input logic release_busy,
    input logic req_unsure
);
  localparam int AGENT_COUNT = 32;
  localparam int OPEN_LIMIT = 8;

  // An offer stays up until taken, unless a new header is moved into the list or the drain starts
  a_pipe_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ing_pipe_req_valid && !pipe_ing_req_ready
      |=> ing_pipe_req_valid || req_hold || draining);

  // During the drain only CleanEvicts go to S0: no replay, no resend and no new request
  a_drain_offers_evicts_only :
  assert property (@(posedge clk) disable iff (!rst_n) draining && ing_pipe_req_valid
      |-> !replay_offer && req_is_evict);

  a_drain_never_holds :
  assert property (@(posedge clk) disable iff (!rst_n) draining |-> !hold_valid);

  // Whether a resend's reservation is live is known only when no replay is offered and the list
  // gives no tracker back
  a_drain_knows_live :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid && req_resend
      |-> !replay_valid && !release_busy);

  a_head_release_known :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> req_resend && req_live
      && !replay_valid && !release_busy);

  // A header that needs a tracker goes to S0 only with a credit and the list empty
  a_no_tracker_ahead_of_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_pipe_req_valid && pipe_ing_req_ready && !replay_valid && !req_direct
      |-> pipe_ing_credit_ok && !list_busy && !refuse_valid);

  a_replay_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid && ing_pipe_req_valid && pipe_ing_req_ready |-> replay_taken);

  a_hold_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> !(ing_pipe_req_valid
      && pipe_ing_req_ready && !replay_valid));

  // Open request counts
  // The counts go in as an argument, so the assertions see sampled values
  function automatic int open_of(logic [127:0] counts, int agent);
    return int'(counts[agent*4+:4]);
  endfunction

  generate
    for (genvar g = 0; g < AGENT_COUNT; g++) begin : g_open
      a_open_within_limit :
      assert property (@(posedge clk) disable iff (!rst_n) open_of(open_count, g) <= OPEN_LIMIT);
      a_open_full_flag :
      assert property (@(posedge clk) disable iff (!rst_n) open_full[g] == (open_of(open_count, g) == OPEN_LIMIT));
    end
  endgenerate

  a_new_request_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ing_pipe_req_valid && pipe_ing_req_ready && !replay_valid) || hold_valid) && req_counted
      |-> open_of(open_count, int'(req_src[4:0])) < OPEN_LIMIT);

endmodule

// Retry list. A shadow of the slots checks that every push lands in a free slot of its agent,
// every reservation takes the agent's oldest entry, and no entry is lost or read twice.
module sch_ingress_retry_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic push_front,
    input logic [4:0] push_agent,
    input logic [2:0] push_slot,
    input logic pick_fire,
    input logic [4:0] pick_agent,
    input logic [2:0] pick_slot,
    input logic pop,
    input logic stage_valid,
    input logic [4:0] stage_agent,
    input logic stage_cancel,
    input logic refuse_valid,
    input logic hold_valid,
    input logic replay_valid,
    input logic replay_taken,
    input logic [3:0] list_count[32],
    input logic [2:0] list_head[32],
    input logic [31:0] list_full,
    input logic [3:0] list_refused[32],
    input logic [31:0] list_held,
    input logic push_refused,
    input logic fo_draining,
    input logic fo_handed_over,
    input logic min_promoted,
    input logic stage_drain,
    input logic stage_refused,
    input logic stage_in_range,
    input logic stage_convert,
    input logic stage_reject,
    input logic ing_trk_rsv_valid,
    input logic reserved,
    input logic grant_valid,
    input logic replay_load,
    input logic replay_cut,
    input logic grant_cut,
    input logic drain_take,
    input logic release_valid,
    input logic answer_valid,
    input logic answer_room
);
  localparam int AGENT_COUNT = 32;
  localparam int SLOTS = 8;

  logic [SLOTS-1:0] used[AGENT_COUNT];
  logic [SLOTS-1:0] refused[AGENT_COUNT];
  logic [2:0] staged_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < AGENT_COUNT; a++) used[a] <= '0;
    end else begin
      if (pop) used[stage_agent][staged_slot] <= 1'b0;
      if (push) used[push_agent][push_slot] <= 1'b1;
    end
  end

  // Kind of every slot
  always_ff @(posedge clk) begin
    if (push) refused[push_agent][push_slot] <= push_refused;
    if (stage_convert) refused[stage_agent][staged_slot] <= 1'b1;
  end

  // The refused entries of an agent are the first list_refused of its ring
  function automatic bit prefix_ok(logic [SLOTS-1:0] u, logic [SLOTS-1:0] r, logic [2:0] head,
                                   logic [3:0] count, logic [3:0] nref);
    for (int i = 0; i < SLOTS; i++) begin
      logic [2:0] slot = 3'(head + 3'(i));
      if (i < int'(count)) begin
        if (!u[slot]) return 1'b0;
        if (r[slot] != (i < int'(nref))) return 1'b0;
      end
    end
    return nref <= count;
  endfunction

  always_ff @(posedge clk) begin
    if (pick_fire) staged_slot <= pick_slot;
  end

  generate
    for (genvar g = 0; g < AGENT_COUNT; g++) begin : g_list
      a_count_within_slots :
      assert property (@(posedge clk) disable iff (!rst_n) list_count[g] <= 4'(SLOTS));
      a_count_matches_slots :
      assert property (@(posedge clk) disable iff (!rst_n) int'(list_count[g]) == $countones(used[g]));
      a_full_flag :
      assert property (@(posedge clk) disable iff (!rst_n) list_full[g] == (list_count[g] == 4'(SLOTS)));
      a_refused_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          prefix_ok(used[g], refused[g], list_head[g], list_count[g], list_refused[g]));
      a_held_flag :
      assert property (@(posedge clk) disable iff (!rst_n) list_held[g] == (list_count[g] != list_refused[g]));
    end
  endgenerate

  a_push_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !used[push_agent][push_slot]);

  a_push_beside_ring :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_slot == (push_front ?
      3'(list_head[push_agent] - 3'd1) : 3'(list_head[push_agent] + list_count[push_agent][2:0])));

  a_pick_reads_head :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire && !fo_draining
      && !(pop && stage_agent == pick_agent)
      |-> pick_slot == list_head[pick_agent] && used[pick_agent][pick_slot]);

  // During the drain the pick reads the oldest held header of an agent, and the stage turns
  // exactly that entry into a refused one
  a_pick_reads_held :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire && fo_draining
      |-> pick_slot == 3'(list_head[pick_agent] + list_refused[pick_agent][2:0])
      && used[pick_agent][pick_slot] && !refused[pick_agent][pick_slot]);

  a_convert_takes_held :
  assert property (@(posedge clk) disable iff (!rst_n) stage_convert |-> stage_valid && stage_drain
      && fo_draining && staged_slot == 3'(list_head[stage_agent] + list_refused[stage_agent][2:0])
      && used[stage_agent][staged_slot] && !refused[stage_agent][staged_slot]);

  // Nothing is reserved during the drain, so no replay and no RetryGrant leave the list
  a_no_reservation_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) fo_draining |-> !ing_trk_rsv_valid
      && !grant_valid && !replay_load);

  // Only the drain takes replays and RetryGrants back, and gives trackers back for them
  a_cut_only_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (replay_cut || grant_cut || drain_take)
      |-> fo_draining);

  a_release_from_cut :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> replay_cut || grant_cut);

  // Every replay passes the range check, and only a header out of range is turned away
  a_replay_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) reserved && !stage_refused |-> stage_in_range);

  a_reject_out_of_range :
  assert property (@(posedge clk) disable iff (!rst_n) stage_reject |-> !fo_draining && !stage_refused
      && !stage_in_range && (fo_handed_over || !min_promoted));

  // Answers other than the pipe's refusals leave the pipe its slack
  a_side_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid && !refuse_valid |-> answer_room);

  // A refused request pushed by ingress always finds a slot
  a_drain_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) (replay_cut || grant_cut || drain_take)
      |-> list_count[push_agent] != 4'(SLOTS));

  a_pop_takes_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> stage_valid && !stage_cancel
      && staged_slot == list_head[stage_agent] && used[stage_agent][staged_slot]);

  a_one_push_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(refuse_valid && hold_valid)
      && $onehot0({refuse_valid, replay_cut, grant_cut, drain_take, hold_valid}));

  a_replay_stable :
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid && !replay_taken && !replay_cut
      |=> replay_valid);

endmodule

// Victim staging. Beat 0 of a victim is always taken into its agent's staging entry, a line is
// taken only for a victim whose beat 1 is at the head, and ingress never holds more than one line
// that is still being written. A shadow of the entries checks the beat that comes back.
module sch_ingress_dat_chk (
    clk,
    rst_n,
    dat_pop,
    dat_agent,
    dat_head,
    vic_open,
    vic_close,
    vic_closed,
    vic_staged,
    dat_mid,
    dat_xid,
    wb_now,
    ing_wb_valid,
    ing_wb_src,
    ing_wb_xid,
    ack_from_agent,
    ack_agent,
    ack_xid,
    ack_wb_open,
    vic_line_held,
    vic_fill_valid,
    ing_dbuf_alloc,
    ing_dbuf_wr_valid,
    ing_dbuf_wr_beat,
    ing_dbuf_wr_data,
    ing_dbuf_wr_poison,
    ing_pipe_vic_valid
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  input clk;
  input rst_n;
  input dat_pop;
  input [AGENT_W-1:0] dat_agent;
  input [DAT_W-1:0] dat_head;
  input vic_open;
  input vic_close;
  input vic_closed;
  input [AGENTS-1:0] vic_staged;
  input [AGENTS-1:0] dat_mid;
  input [XID_W-1:0] dat_xid;
  input wb_now;
  input ing_wb_valid;
  input [AGENT_W-1:0] ing_wb_src;
  input [XID_W-1:0] ing_wb_xid;
  input ack_from_agent;
  input [AGENT_W-1:0] ack_agent;
  input [XID_W-1:0] ack_xid;
  input ack_wb_open;
  input vic_line_held;
  input vic_fill_valid;
  input ing_dbuf_alloc;
  input ing_dbuf_wr_valid;
  input ing_dbuf_wr_beat;
  input [DATA_W-1:0] ing_dbuf_wr_data;
  input ing_dbuf_wr_poison;
  input ing_pipe_vic_valid;

  logic [DATA_W:0] shadow[AGENTS];
  logic [DATA_W:0] fill_expected;

  // The agent's next beat 0 may be staged while its last one is still being written
  always_ff @(posedge clk) begin
    if (vic_open) shadow[dat_agent] <= {dat_head[DAT_POISON_LSB], dat_head[DAT_DATA_LSB+:DATA_W]};
    if (vic_closed) fill_expected <= shadow[dat_agent];
  end

  // Beat 0 never waits for a line
  a_open_taken :
  assert property (@(posedge clk) disable iff (!rst_n) vic_open |-> dat_pop);
  a_open_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) vic_open |-> !vic_staged[dat_agent]);
  a_staged_in_msg :
  assert property (@(posedge clk) disable iff (!rst_n) (vic_staged & ~dat_mid) == '0);

  // A taken writeback is announced the next cycle, and a second one for the same agent and id is
  // never taken in that cycle. Acks to it are flagged in both cycles.
  a_wb_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_now |=> ing_wb_valid && ing_wb_src == $past(dat_agent) && ing_wb_xid == $past(dat_xid));
  a_wb_event_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !wb_now |=> !ing_wb_valid);
  a_wb_not_again :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_wb_valid && wb_now |-> !(dat_agent == ing_wb_src && dat_xid == ing_wb_xid));
  a_ack_flag_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_wb_valid && ack_from_agent && ack_agent == ing_wb_src && ack_xid == ing_wb_xid
      |-> ack_wb_open);
  a_ack_flag_now :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_now && ack_from_agent && ack_agent == dat_agent && ack_xid == dat_xid |-> ack_wb_open);

  // A line only for a whole victim, written from the cycle it is taken
  a_alloc_at_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_dbuf_alloc |-> vic_close && ing_dbuf_wr_valid && ing_dbuf_wr_beat);
  a_held_line_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      vic_line_held |-> vic_close && ing_dbuf_wr_valid && !ing_dbuf_alloc);
  a_one_line_open :
  assert property (@(posedge clk) disable iff (!rst_n) !(vic_line_held && vic_fill_valid));

  // The staged beat follows, and the pipe register is free for the victim
  a_fill_follows :
  assert property (@(posedge clk) disable iff (!rst_n) vic_closed |=> vic_fill_valid);
  a_fill_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      vic_fill_valid |-> ing_dbuf_wr_valid && !ing_dbuf_wr_beat && !ing_pipe_vic_valid);
  a_fill_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      vic_fill_valid |-> {ing_dbuf_wr_poison, ing_dbuf_wr_data} == fill_expected);
  a_no_close_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n) vic_fill_valid |-> !vic_close);

endmodule

bind sch_ingress sch_ingress_chk u_ingress_chk (.*);
bind sch_ingress_req sch_ingress_req_chk u_req_chk (.*);
bind sch_ingress_retry sch_ingress_retry_chk u_retry_chk (.*);
bind sch_ingress_dat sch_ingress_dat_chk u_dat_chk (.*);
