// Bound assertions for sch_egress

module sch_egress_chk (
    input logic clk,
    input logic rst_n,
    input logic snp_out_valid,
    input logic snp_out_credit,
    input logic rsp_out_valid,
    input logic rsp_out_credit,
    input logic dat_out_valid,
    input logic [345:0] dat_out_flit,
    input logic dat_out_credit,
    input logic snp_credit_overflow,
    input logic rsp_credit_overflow,
    input logic dat_credit_overflow,
    input logic [5:0] dat_credits,
    input logic trk_egr_dat_valid,
    input logic egr_trk_dat_ready,
    input logic egr_trk_dat_sent,
    input logic egr_trk_dat_poison,
    input logic egr_trk_retry_grant_sent,
    input logic [5:0] egr_trk_retry_grant_trk,
    input logic egr_dbuf_rd_valid,
    input logic dbuf_egr_rd_ready,
    input logic [164:0] rsp_out_flit,
    input logic egr_ing_close_rsp_valid,
    input logic [4:0] egr_ing_close_rsp_agent,
    input logic egr_ing_close_dat_valid,
    input logic [4:0] egr_ing_close_dat_agent
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  // Credits held, as seen from the ports
  int snp_held;
  int rsp_held;
  int dat_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_held <= 0;
      rsp_held <= 0;
      dat_held <= 0;
    end else begin
      snp_held <= snp_held + int'(snp_out_credit) - int'(snp_out_valid);
      rsp_held <= rsp_held + int'(rsp_out_credit) - int'(rsp_out_valid);
      dat_held <= dat_held + int'(dat_out_credit) - int'(dat_out_valid);
    end
  end

  // Credit accounting
  a_snp_valid_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) snp_out_valid |-> snp_held > 0);
  a_rsp_valid_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_out_valid |-> rsp_held > 0);
  a_dat_valid_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_out_valid |-> dat_held > 0);
  a_dat_counter_within_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(dat_credits) <= dat_held);
  a_no_credit_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(snp_credit_overflow || rsp_credit_overflow || dat_credit_overflow));

  // Flops reset at the first clock edge in reset when the simulation starts from a
  // random state with reset already low, so the checks below start one edge later
  bit reset_edge_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_edge_seen <= 1'b1;

  // No valid in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) reset_edge_seen && !rst_n |-> !(snp_out_valid || rsp_out_valid || dat_out_valid));

  // Beats of one line are contiguous
  a_beat1_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_out_valid && !dat_out_flit[DAT_HDR_ONLY_LSB] && !dat_out_flit[DAT_BEAT_LSB]
      |=> dat_out_valid && dat_out_flit[DAT_BEAT_LSB]
      && dat_out_flit[DAT_BEAT_LSB-1:0] == $past(
      dat_out_flit[DAT_BEAT_LSB-1:0]
  ));
  a_beat1_preceded :
  assert property (@(posedge clk) disable iff (!rst_n) dat_out_valid && dat_out_flit[DAT_BEAT_LSB]
      |-> $past(
      dat_out_valid && !dat_out_flit[DAT_BEAT_LSB] && !dat_out_flit[DAT_HDR_ONLY_LSB]
  ));
  a_header_only_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_out_valid && dat_out_flit[DAT_HDR_ONLY_LSB] |-> !dat_out_flit[DAT_BEAT_LSB]);

  // Line client handshake and completion
  a_trk_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) trk_egr_dat_valid && !egr_trk_dat_ready
      |=> trk_egr_dat_valid);
  a_sent_on_last_flit :
  assert property (@(posedge clk) disable iff (!rst_n) egr_trk_dat_sent |-> dat_out_valid
      && (dat_out_flit[DAT_BEAT_LSB] || dat_out_flit[DAT_HDR_ONLY_LSB]));
  // A tracker line is reported poisoned when either of its beats carried DAT_POISON
  a_sent_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_trk_dat_sent && !dat_out_flit[DAT_HDR_ONLY_LSB] |-> egr_trk_dat_poison ==
      (dat_out_flit[DAT_POISON_LSB] || $past(
      dat_out_flit[DAT_POISON_LSB]
  )));
  a_sent_poison_with_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_trk_dat_poison |-> egr_trk_dat_sent && !dat_out_flit[DAT_HDR_ONLY_LSB]);
  // Every RetryGrant is reported to its tracker in the cycle it leaves
  a_retry_grant_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_trk_retry_grant_sent == (rsp_out_valid &&
      rsp_out_flit[RSP_OPC_LSB+:RSP_OPC_W] == RSP_RETRY_GRANT));
  a_retry_grant_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_trk_retry_grant_sent |-> rsp_out_flit[RSP_XID_LSB+:7] == {1'b0, egr_trk_retry_grant_trk});
  // A final answer is reported with its flit, for the agent it goes to
  a_rsp_close_with_flit :
  assert property (@(posedge clk) disable iff (!rst_n) egr_ing_close_rsp_valid |-> rsp_out_valid
      && rsp_out_flit[RSP_TGT_LSB+:6] == {1'b0, egr_ing_close_rsp_agent});
  a_dat_close_with_last_flit :
  assert property (@(posedge clk) disable iff (!rst_n) egr_ing_close_dat_valid |-> dat_out_valid
      && (dat_out_flit[DAT_BEAT_LSB] || dat_out_flit[DAT_HDR_ONLY_LSB])
      && dat_out_flit[DAT_TGT_LSB+:6] == {1'b0, egr_ing_close_dat_agent});

  a_read_accepted_when_line_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_trk_dat_ready |-> dbuf_egr_rd_ready || !egr_dbuf_rd_valid);

endmodule

bind sch_egress sch_egress_chk u_egress_chk (.*);
