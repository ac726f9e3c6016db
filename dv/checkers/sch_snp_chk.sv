// Bound assertions for the snoop sender and answer router

module sch_snp_chk (
    input logic clk,
    input logic rst_n,
    input logic queue_push,
    input logic [6:0] queue_in_xid,
    input logic queue_empty,
    input logic egr_snp_ready,
    input logic [6:0] head_xid,
    input logic [6:0] queue_count,
    input logic snp_trk_rsp_valid,
    input logic [164:0] snp_trk_rsp_flit,
    input logic snp_evict_rsp_valid,
    input logic [164:0] snp_evict_rsp_flit,
    input logic snp_trk_dat_valid,
    input logic snp_evict_dat_valid,
    input logic ing_trk_rsp_valid,
    input logic ing_trk_dat_valid
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> queue_count < XIDS || (egr_snp_ready && !queue_empty));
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

  // At most one queued snoop per id
  logic [XIDS-1:0] queued;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      logic [XIDS-1:0] next;
      next = queued;
      if (egr_snp_ready && !queue_empty) next[head_xid] = 1'b0;
      if (queue_push) begin
        a_one_per_id :
        assert (!next[queue_in_xid])
        else $error("second snoop queued for id %0d", queue_in_xid);
        next[queue_in_xid] = 1'b1;
      end
      queued <= next;
    end
  end

endmodule

bind sch_snp sch_snp_chk u_snp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .queue_push(queue_push),
    .queue_in_xid(queue_in[LINE_ADDR_W+:XID_W]),
    .queue_empty(queue_empty),
    .egr_snp_ready(egr_snp_ready),
    .head_xid(head_xid),
    .queue_count(u_queue.count),
    .snp_trk_rsp_valid(snp_trk_rsp_valid),
    .snp_trk_rsp_flit(snp_trk_rsp_flit),
    .snp_evict_rsp_valid(snp_evict_rsp_valid),
    .snp_evict_rsp_flit(snp_evict_rsp_flit),
    .snp_trk_dat_valid(snp_trk_dat_valid),
    .snp_evict_dat_valid(snp_evict_dat_valid),
    .ing_trk_rsp_valid(ing_trk_rsp_valid),
    .ing_trk_dat_valid(ing_trk_dat_valid)
);
