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
      if (retire_evict && !abort) begin
        a_retire_owed :
        assert (active[retire_id] && rec_pend[retire_id])
        else $error("retirement for eviction entry %0d, which owes no record", retire_id);
      end
    end
  end

  // A pending bit is set only at allocation
  logic [31:0] pending_q[8];
  logic [7:0] alloc_q;
  logic past_valid;
  always @(posedge clk) begin
    pending_q <= pending;
    alloc_q <= alloc_vec;
    past_valid <= rst_n;
    if (rst_n && past_valid) begin
      for (int e = 0; e < 8; e++) begin
        a_pending_set_at_alloc :
        assert ((pending[e] & ~pending_q[e]) == 0 || alloc_q[e])
        else $error("eviction entry %0d set a pending bit outside its allocation", e);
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
