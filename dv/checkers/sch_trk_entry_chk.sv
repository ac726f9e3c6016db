// Bound assertions for one home tracker

module sch_trk_entry_chk (
    input logic clk,
    input logic rst_n,
    input logic alloc,
    input logic ack_load,
    input logic reserve,
    input logic active,
    input logic launched,
    input logic early_wait,
    input logic acks_loaded,
    input logic [31:0] pending,
    input logic [31:0] pending_base,
    input logic [31:0] pending_next,
    input logic [31:0] wb_owed,
    input logic wb_event,
    input logic [4:0] wb_event_src,
    input logic [4:0] lookup_src,
    input logic [4:0] lookup_opcode,
    input logic lookup_beat,
    input logic buf_ok,
    input logic buf_valid,
    input logic pending_none,
    input logic [31:0] ack_load_vec,
    input logic ack_unexpected,
    input logic ack_taken,
    input logic owner_wb,
    input logic snoop_ack,
    input logic snoop_ack_after_wb,
    input logic [4:0] rsp_src,
    input logic dat_notice,
    input logic [4:0] dat_notice_opcode,
    input logic [4:0] dat_notice_src,
    input logic io_wait,
    input logic io_data_in,
    input logic [5:0] requester,
    input logic comp_in_now,
    input logic comp_unexpected,
    input logic complete,
    input logic comp_owed,
    input logic comp_in,
    input logic done,
    input logic wake_req,
    input logic rsv,
    input logic [4:0] rsv_agent,
    input logic [7:0] rsv_txn,
    input logic rsv_claimed,
    input logic rsv_claim,
    input logic rsv_expired,
    input logic rsv_sent,
    input logic rsv_grant_out,
    input logic [19:0] timer,
    input logic [19:0] rsv_timeout,
    input logic dat_sent,
    input logic dat_sent_poison,
    input logic hw_dat,
    input logic rsp_taken,
    input logic poison_sent,
    input logic free_valid,
    input logic dat_req,
    input logic dat_taken,
    input logic rd_req,
    input logic rd_taken,
    input logic wr_req,
    input logic wr_taken,
    input logic vic_wr_req,
    input logic vic_wr_pend,
    input logic rsp_req,
    input logic [4:0] rsp_opcode,
    input logic rsp_poison,
    input logic wr_pend,
    input logic fwd,
    input logic fwd_done,
    input logic amo_req,
    input logic amo_taken,
    input logic amo_done,
    input logic mirrored,
    input logic [2:0] recs,
    input logic retire,
    input logic mirror_abort,
    input logic rec_req,
    input logic rec_taken,
    input logic rec_owed,
    input logic launch,
    input logic grant_rec_need,
    input logic grant_rec_done,
    input logic hold_pend,
    input logic fetch_buf,
    input logic fetch_rec,
    input logic fetch_wait,
    input logic fill_pend,
    input logic fill_open,
    input logic fill_left,
    input logic fill_held,
    input logic fill_fail,
    input logic fill_wait_end,
    input logic comp_ack,
    input logic buf_req,
    input logic buf_gnt
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  // Pending snoop answers: set only by the snoop load, cleared only by a taken answer
  a_pending_load_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ack_load |=> (pending & ~$past(pending)) == 0);
  a_pending_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && !alloc && ack_load && !snoop_ack && !dat_notice |=> pending == $past(ack_load_vec));
  a_pending_alloc_clear :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |=> pending == 0);
  a_ack_from_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ack_taken |-> pending_base[rsp_src]);
  a_wb_from_pending :
  assert property (@(posedge clk) disable iff (!rst_n) owner_wb |-> pending_base[dat_notice_src]);
  a_ack_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && !alloc && ack_taken |=> !pending[$past(rsp_src)]);
  a_ack_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      snoop_ack && !ack_taken |-> ack_unexpected);
  // An agent whose writeback has beat 0 in the line has answered already
  a_ack_after_wb_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      snoop_ack && snoop_ack_after_wb |-> !ack_taken && ack_unexpected);
  // A writeback whose beat 0 is in the line stays the agent's answer until its header comes.
  // The bit is set only by the event from ingress and cleared only by the header or allocation.
  a_wb_owed_pending :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> (wb_owed & ~pending) == 0);
  a_wb_owed_ack_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      snoop_ack && wb_owed[rsp_src] |-> !ack_taken && ack_unexpected);
  a_wb_owed_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && !alloc && wb_event && pending_next[wb_event_src] |=> wb_owed[$past(wb_event_src)]);
  a_wb_owed_set_by_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !wb_event |=> (wb_owed & ~$past(wb_owed)) == 0);
  a_wb_owed_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && !alloc |=> ($past(wb_owed) & ~wb_owed & ~($past(owner_wb) ? (32'd1 << $past(
      dat_notice_src
  )) : 32'd0)) == 0);
  a_wb_owed_alloc_clear :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |=> wb_owed == 0);
  // Beat 0 or a header-only flit of a second writeback finds no line, beat 1 of the owed one does
  a_wb_owed_lookup_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((lookup_opcode == DAT_INV_WB) || (lookup_opcode == DAT_DGD_WB)) && !lookup_beat &&
      wb_owed[lookup_src] |-> !buf_ok);
  a_wb_owed_beat1_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((lookup_opcode == DAT_INV_WB) || (lookup_opcode == DAT_DGD_WB)) && lookup_beat &&
      active && buf_valid && wb_owed[lookup_src] |-> buf_ok);
  a_pending_none_exact :
  assert property (@(posedge clk) disable iff (!rst_n) pending_none == (pending == 0));
  a_pending_only_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) !acks_loaded |-> pending == 0);

  // CompAck and IO data only from the requester
  a_comp_from_requester :
  assert property (@(posedge clk) disable iff (!rst_n) comp_in_now |-> requester == {1'b0, rsp_src});
  a_comp_once :
  assert property (@(posedge clk) disable iff (!rst_n) comp_in_now |-> !comp_in && !comp_unexpected);
  a_io_from_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_data_in |-> io_wait && requester == {1'b0, dat_notice_src});

  // Completion
  a_comp_ack_first :
  assert property (@(posedge clk) disable iff (!rst_n) complete && comp_owed |-> comp_in);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  a_done_drops_active :
  assert property (@(posedge clk) disable iff (!rst_n) complete |=> !active);

  // Allocation and reservation
  a_alloc_idle :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !active && !wake_req);
  a_reserve_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> !active && !wake_req && !rsv);
  a_rsv_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rsv && !reserve |=> !rsv || $stable(
      {rsv_agent, rsv_txn}
  ));
  // A reservation whose header is in the pipe never times out
  a_claimed_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rsv && (rsv_claimed || rsv_claim) |=> !rsv_expired);
  a_rsv_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rsv |-> !active);
  // The timer starts when the RetryGrant leaves on RSP, and expires only RSV_TIMEOUT later
  a_rsv_timer_held :
  assert property (@(posedge clk) disable iff (!rst_n) rsv && !rsv_grant_out |-> timer == 0);
  a_rsv_unsent_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv && !rsv_grant_out && !reserve |=> !rsv_expired);
  a_rsv_expiry_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_expired |-> $past(rsv_grant_out && (timer >= rsv_timeout)));
  a_rsv_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_sent |-> rsv && !rsv_grant_out);

  // One POISON_FORWARDED for each poisoned grant or AMO_RESP that leaves, and none otherwise
  a_poison_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && dat_sent && dat_sent_poison && !hw_dat |=> poison_sent);
  a_poison_sent_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_sent |-> $past(active && ((dat_sent && dat_sent_poison && !hw_dat) ||
      (rsp_taken && rsp_poison))));

  // Requests are taken only when raised
  a_dat_taken :
  assert property (@(posedge clk) disable iff (!rst_n) dat_taken && !alloc |-> active);
  a_rd_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rd_taken |-> rd_req);
  a_wr_taken :
  assert property (@(posedge clk) disable iff (!rst_n) wr_taken |-> wr_req);
  a_requests_active :
  assert property (@(posedge clk) disable iff (!rst_n) dat_req || rd_req || wr_req |-> active);
  a_free_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |=> !free_valid || active);

  // A WrIO that captured a victim writes the victim's line first
  a_own_write_after_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_taken && !vic_wr_req |-> !vic_wr_pend);
  a_wr_done_after_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_req && (rsp_opcode == RSP_WR_DONE) |-> !vic_wr_req && !vic_wr_pend);


  // A forwarded line is granted by its owner, or by us only when the owner had none to send
  a_fwd_done_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_done |-> fwd);
  a_fwd_no_home_grant :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_done |-> !dat_req && !dat_taken);

  // Atomics: one job at a time, the answer after the write or in place of it
  a_amo_taken :
  assert property (@(posedge clk) disable iff (!rst_n) amo_taken |-> amo_req && active);
  a_amo_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) amo_done |-> !amo_req && active);
  a_amo_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) amo_req |-> !dat_req);
  a_amo_resp_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_req && (rsp_opcode == RSP_AMO_RESP) |-> !wr_req && !wr_pend);
  a_amo_poison_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_req && (rsp_opcode == RSP_AMO_RESP) && rsp_poison |-> !$past(
      wr_taken
  ));

  // Mirror records: counted out and in, the line held until every one is retired
  a_done_retired :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> recs == 0 && !rec_req);
  a_retire_counted :
  assert property (@(posedge clk) disable iff (!rst_n) retire && !mirror_abort |-> recs != 0);
  // An idle entry keeps the mirrored mark of its last transaction, which means nothing there
  a_abort_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      mirror_abort && active && !alloc |=> recs == 0 && !mirrored);
  // A grant held for the first MirrorAck since turn-on has not left
  a_early_wait_holds :
  assert property (@(posedge clk) disable iff (!rst_n) active && early_wait |-> !launched);

  a_idle_no_records :
  assert property (@(posedge clk) disable iff (!rst_n) !active |-> recs == 0 && !rec_req);
  a_rec_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rec_taken |-> rec_req && active);
  // Stop may leave in any cycle in which no entry owes a record, so every record must
  // have been owed in the cycle before it is offered
  a_record_was_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rec_req && !$past(rec_req) |-> $past(rec_owed));
  a_unmirrored_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && !mirrored |-> !rec_req && !fetch_rec && !fetch_wait && (!fill_pend || fill_held));

  // At an abort a Fill that had not left becomes a home read. One that had left keeps the
  // mirror's grant, and we send no DataAck until its CompAck, a FillFail or the end of the wait.
  a_abort_unsent_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && mirror_abort && fill_open && !fill_left |=> !fill_pend && !launched);
  a_abort_sent_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && mirror_abort && fill_open && fill_left && !fill_fail && !fill_wait_end |=> fill_held);
  a_held_fill_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) fill_held |-> launched && !dat_req && !rd_req);
  a_held_fill_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_held && !fill_fail && !fill_wait_end && !comp_ack |=> fill_held);
  a_held_fill_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_held && (fill_fail || fill_wait_end) && !comp_ack |=> !fill_held && !launched);

  // An OwnAck follows its Grant record, and a held grant its first retirement
  a_grant_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) launch && grant_rec_need |-> grant_rec_done);
  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> !hold_pend);

  // Recovery steps one at a time, the new line only when asked for
  a_fetch_step :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({fetch_buf, fetch_rec, fetch_wait}));
  a_buf_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) buf_gnt |-> buf_req && fetch_buf);

endmodule

bind sch_trk_entry sch_trk_entry_chk u_trk_entry_chk (.*);
