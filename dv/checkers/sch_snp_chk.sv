// Bound assertions for the snoop sender and answer router

module sch_snp_chk (
    input logic clk,
    input logic rst_n,
    input logic pipe_snp_valid_s4,
    input logic [6:0] pipe_snp_xid_s4,
    input logic evict_snp_valid,
    input logic [6:0] evict_xid,
    input logic send,
    input logic [6:0] head_xid,
    input logic [6:0] trk_count,
    input logic [3:0] evict_count,
    input logic snp_trk_rsp_valid,
    input logic [164:0] snp_trk_rsp_flit,
    input logic snp_evict_rsp_valid,
    input logic [164:0] snp_evict_rsp_flit,
    input logic snp_trk_dat_valid,
    input logic snp_evict_dat_valid,
    input logic ing_trk_rsp_valid,
    input logic ing_trk_dat_valid,
    input logic pipe_snp_mirrored_s4,
    input logic evict_snp_mirrored,
    input logic head_mirrored
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

a_trk_room :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_snp_valid_s4 |-> trk_count < TRACKERS);
  a_evict_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_snp_valid |-> evict_count < EVICT_ENTRIES);
  a_pipe_xid :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_snp_valid_s4 |-> pipe_snp_xid_s4 < TRACKERS);
  a_rsp_routed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_rsp_valid |-> snp_trk_rsp_valid ^ snp_evict_rsp_valid);
  a_dat_routed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_dat_valid |-> snp_trk_dat_valid ^ snp_evict_dat_valid);
  a_trk_xid :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_trk_rsp_valid |-> snp_trk_rsp_flit[RSP_XID_LSB+:XID_W] < TRACKERS);
  a_evict_xid :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_evict_rsp_valid |-> snp_evict_rsp_flit[RSP_XID_LSB+:XID_W] >= EVICT_XID_BASE);

  // A snoop keeps the mirrored bit it was queued with
  logic [XIDS-1:0] queued_mirrored;
  always @(posedge clk) begin
    if (rst_n && send) begin
      a_mirrored_kept :
      assert (head_mirrored == queued_mirrored[head_xid])
      else $error("snoop for id %0d sent with another mirrored bit", head_xid);
    end
    if (pipe_snp_valid_s4) queued_mirrored[pipe_snp_xid_s4] <= pipe_snp_mirrored_s4;
    if (evict_snp_valid) queued_mirrored[evict_xid] <= evict_snp_mirrored;
  end

  // At most one queued snoop per id
  logic [XIDS-1:0] queued;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      logic [XIDS-1:0] next;
      next = queued;
      if (send) next[head_xid] = 1'b0;
      if (pipe_snp_valid_s4) begin
        a_one_per_tracker :
        assert (!next[pipe_snp_xid_s4])
        else $error("second snoop queued for id %0d", pipe_snp_xid_s4);
        next[pipe_snp_xid_s4] = 1'b1;
      end
      if (evict_snp_valid) begin
        a_one_per_entry :
        assert (!next[evict_xid])
        else $error("second snoop queued for id %0d", evict_xid);
        next[evict_xid] = 1'b1;
      end
      queued <= next;
    end
  end

endmodule

bind sch_snp sch_snp_chk u_snp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pipe_snp_valid_s4(pipe_snp_valid_s4),
    .pipe_snp_xid_s4(pipe_snp_xid_s4),
    .evict_snp_valid(evict_snp_valid),
    .evict_xid(evict_xid),
    .send(send),
    .head_xid(head_xid),
    .trk_count(u_trk_queue.count),
    .evict_count(u_evict_queue.count),
    .snp_trk_rsp_valid(snp_trk_rsp_valid),
    .snp_trk_rsp_flit(snp_trk_rsp_flit),
    .snp_evict_rsp_valid(snp_evict_rsp_valid),
    .snp_evict_rsp_flit(snp_evict_rsp_flit),
    .snp_trk_dat_valid(snp_trk_dat_valid),
    .snp_evict_dat_valid(snp_evict_dat_valid),
    .ing_trk_rsp_valid(ing_trk_rsp_valid),
    .ing_trk_dat_valid(ing_trk_dat_valid),
    .pipe_snp_mirrored_s4(pipe_snp_mirrored_s4),
    .evict_snp_mirrored(evict_snp_mirrored),
    .head_mirrored(head_mirrored)
);
