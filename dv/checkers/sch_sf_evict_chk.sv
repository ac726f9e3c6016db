// Bound assertions for the eviction buffer

module sch_sf_evict_chk (
    input logic clk,
    input logic rst_n,
    input logic pipe_evict_alloc_s4,
    input logic evict_pipe_avail,
    input logic [7:0] active,
    input logic [7:0] finish,
    input logic [7:0] owner_pend,
    input logic [7:0] snoop_req,
    input logic [7:0] buf_wait,
    input logic [7:0] buf_valid,
    input logic [5:0] data_line[8],
    input logic pipe_evict_vic_s4,
    input logic [2:0] pipe_evict_vic_id_s4,
    input logic [5:0] pipe_evict_vic_buf_s4,
    input logic pipe_evict_vic_has_data_s4,
    input logic [2:0] next_id,
    input logic [31:0] pending[8],
    input logic [31:0] pending_next[8],
    input logic [31:0] wb_owed[8],
    input logic wb_event,
    input logic [2:0] wb_event_id,
    input logic [4:0] ing_wb_src,
    input logic [2:0] snp_evict_xid,
    input logic [4:0] snp_evict_src,
    input logic snp_evict_beat,
    input logic evict_snp_buf_ok,
    input logic [4:0] rsp_opc,
    input logic [2:0] rsp_id,
    input logic [7:0] alloc_vec,
    input logic [7:0] ack_take,
    input logic [7:0] wb_take,
    input logic [4:0] rsp_src,
    input logic [4:0] dat_src,
    input logic snp_evict_rsp_valid,
    input logic ing_rsp_wb_open,
    input logic evict_trk_rsp_bad,
    input logic evict_dbuf_alloc_req,
    input logic evict_dbuf_alloc_gnt,
    input logic evict_trk_wr_valid,
    input logic trk_evict_wr_ready,
    input logic [2:0] evict_trk_wr_id,
    input logic [45:0] evict_trk_wr_line_addr,
    input logic [5:0] evict_trk_wr_buf,
    input logic [7:0] evict_pipe_done,
    input logic [7:0] rec_pend,
    input logic retire_evict,
    input logic [2:0] retire_id,
    input logic abort
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  a_alloc_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_evict_alloc_s4 |-> evict_pipe_avail && !active[next_id]);
  a_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_dbuf_alloc_gnt |-> evict_dbuf_alloc_req);
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_trk_wr_valid && !trk_evict_wr_ready |=> evict_trk_wr_valid && $stable(
      {evict_trk_wr_id, evict_trk_wr_line_addr, evict_trk_wr_buf}
  ));
  // An entry that holds a data buffer line never asks for another
  a_buf_one :
  assert property (@(posedge clk) disable iff (!rst_n) (active & buf_wait & buf_valid) == 0);
  // A victim with data that lands in an entry is what the entry writes
  a_vic_buf :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_evict_vic_s4 && pipe_evict_vic_has_data_s4 && active[pipe_evict_vic_id_s4] |=>
      data_line[$past(pipe_evict_vic_id_s4)] == $past(pipe_evict_vic_buf_s4));
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_pipe_done != 0 |-> (evict_pipe_done & active) == 0);

  // An entry completes only with every answer in and its record retired
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < 8; e++) begin
        if (finish[e]) begin
          a_done_acks :
          assert (pending[e] == 0 && !owner_pend[e] && !snoop_req[e])
          else $error("eviction entry %0d completes with answers outstanding", e);
          a_done_retired :
          assert (!rec_pend[e] || abort || (retire_evict && retire_id == 3'(e)))
          else $error("eviction entry %0d completes with its OwnerSnoop unretired", e);
        end
      end
      for (int e = 0; e < 8; e++) begin
        if (ack_take[e]) begin
          a_ack_from_pending :
          assert (active[e] && !snoop_req[e] && pending[e][rsp_src])
          else $error("eviction entry %0d took an ack from agent %0d it is not waiting for", e,
                      rsp_src);
        end
        if (wb_take[e]) begin
          a_wb_from_pending :
          assert (active[e] && !snoop_req[e] && pending[e][dat_src])
          else $error("eviction entry %0d took a writeback from agent %0d it is not waiting for",
                      e, dat_src);
        end
      end
      for (int e = 0; e < 8; e++) begin
        if (active[e]) begin
          a_wb_owed_pending :
          assert ((wb_owed[e] & ~pending[e]) == 0)
          else $error("eviction entry %0d owes a writeback from an agent that has answered", e);
        end
      end
      if (snp_evict_rsp_valid && (rsp_opc == RSP_INV_ACK || rsp_opc == RSP_DGD_ACK) &&
          wb_owed[rsp_id][rsp_src]) begin
        a_wb_owed_ack_refused :
        assert (ack_take == 0 && evict_trk_rsp_bad)
        else $error("eviction entry %0d took an ack from agent %0d, whose writeback it holds",
                    rsp_id, rsp_src);
      end
      if (!snp_evict_beat && wb_owed[snp_evict_xid][snp_evict_src]) begin
        a_wb_owed_lookup_refused :
        assert (!evict_snp_buf_ok)
        else $error("eviction entry %0d found a line for a second writeback from agent %0d",
                    snp_evict_xid, snp_evict_src);
      end
      if (retire_evict && !abort) begin
        a_retire_owed :
        assert (active[retire_id] && rec_pend[retire_id])
        else $error("retirement for eviction entry %0d, which owes no record", retire_id);
      end
    end
  end

  // A pending bit is set only at allocation. An owed writeback is set only by the event from
  // ingress and ends only with its header or a new allocation.
  logic [31:0] pending_q[8];
  logic [31:0] pending_next_q[8];
  logic [31:0] wb_owed_q[8];
  logic [7:0] alloc_q;
  logic [7:0] active_q;
  logic [7:0] wb_take_q;
  logic [4:0] dat_src_q;
  logic wb_event_q;
  logic [2:0] wb_event_id_q;
  logic [4:0] wb_src_q;
  logic past_valid;
  always @(posedge clk) begin
    pending_q <= pending;
    pending_next_q <= pending_next;
    wb_owed_q <= wb_owed;
    alloc_q <= alloc_vec;
    active_q <= active;
    wb_take_q <= wb_take;
    dat_src_q <= dat_src;
    wb_event_q <= wb_event;
    wb_event_id_q <= wb_event_id;
    wb_src_q <= ing_wb_src;
    past_valid <= rst_n;
    if (rst_n && past_valid) begin
      for (int e = 0; e < 8; e++) begin
        a_pending_set_at_alloc :
        assert ((pending[e] & ~pending_q[e]) == 0 || alloc_q[e])
        else $error("eviction entry %0d set a pending bit outside its allocation", e);
        if (alloc_q[e]) begin
          a_wb_owed_alloc_clear :
          assert (wb_owed[e] == 0)
          else $error("eviction entry %0d allocated with a writeback owed", e);
        end else begin
          a_wb_owed_set_by_event :
          assert ((wb_owed[e] & ~wb_owed_q[e]) == 0 || (wb_event_q && wb_event_id_q == 3'(e)))
          else $error("eviction entry %0d set wb_owed without a taken writeback", e);
          if (active_q[e]) begin
            a_wb_owed_kept :
            assert ((wb_owed_q[e] & ~wb_owed[e] & ~(wb_take_q[e] ? (32'd1 << dat_src_q) : 32'd0))
                == 0)
            else $error("eviction entry %0d dropped an owed writeback before its header", e);
            if (wb_event_q && wb_event_id_q == 3'(e) && pending_next_q[e][wb_src_q]) begin
              a_wb_owed_set :
              assert (wb_owed[e][wb_src_q])
              else $error("eviction entry %0d did not record the writeback of agent %0d", e,
                          wb_src_q);
            end
          end
        end
      end
    end
  end

  // Every RSP is either taken or reported
  a_rsp_taken_or_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_evict_rsp_valid |-> ($onehot0(ack_take) && (ack_take == 0) == evict_trk_rsp_bad));
  // An owner whose writeback has beat 0 in the line has answered already
  a_ack_after_wb_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_evict_rsp_valid && ing_rsp_wb_open |-> ack_take == 0 && evict_trk_rsp_bad);

endmodule

bind sch_sf_evict sch_sf_evict_chk u_sf_evict_chk (.*);
