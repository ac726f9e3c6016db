// Fabric senders: a flit goes only against a credit, and no credit count overflows while the
// fabric keeps to its depth
module egress_credits (
    clk,
    rst_n,
    snp_out_credit,
    rsp_out_credit,
    dat_out_credit,
    snp_egr_valid,
    snp_egr_flit,
    mout_egr_snp_valid,
    mout_egr_snp_flit,
    ing_egr_rsp_valid,
    ing_egr_rsp_flit,
    ing_egr_rsp_final,
    trk_egr_rsp_valid,
    trk_egr_rsp_flit,
    min_egr_rsp_valid,
    min_egr_rsp_flit,
    trk_egr_dat_valid,
    trk_egr_dat_hdr,
    trk_egr_dat_buf,
    trk_egr_dat_hdr_only,
    trk_egr_dat_fwd,
    mout_egr_dat_valid,
    mout_egr_dat_hdr,
    mout_egr_dat_buf,
    mout_egr_dat_hdr_only,
    min_egr_dat_valid,
    min_egr_dat_flit,
    dbuf_egr_rd_ready,
    dbuf_egr_rd_data,
    dbuf_egr_rd_poison
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  parameter int DEPTH = 63;

  input logic clk;
  input logic rst_n;
  input logic snp_out_credit;
  input logic rsp_out_credit;
  input logic dat_out_credit;
  input logic snp_egr_valid;
  input logic [SNP_W-1:0] snp_egr_flit;
  input logic mout_egr_snp_valid;
  input logic [SNP_W-1:0] mout_egr_snp_flit;
  input logic ing_egr_rsp_valid;
  input logic [RSP_W-1:0] ing_egr_rsp_flit;
  input logic ing_egr_rsp_final;
  input logic trk_egr_rsp_valid;
  input logic [RSP_W-1:0] trk_egr_rsp_flit;
  input logic min_egr_rsp_valid;
  input logic [RSP_W-1:0] min_egr_rsp_flit;
  input logic trk_egr_dat_valid;
  input logic [DAT_W-1:0] trk_egr_dat_hdr;
  input logic [DBUF_W-1:0] trk_egr_dat_buf;
  input logic trk_egr_dat_hdr_only;
  input logic trk_egr_dat_fwd;
  input logic mout_egr_dat_valid;
  input logic [DAT_W-1:0] mout_egr_dat_hdr;
  input logic [DBUF_W-1:0] mout_egr_dat_buf;
  input logic mout_egr_dat_hdr_only;
  input logic min_egr_dat_valid;
  input logic [DAT_W-1:0] min_egr_dat_flit;
  input logic dbuf_egr_rd_ready;
  input logic [DATA_W-1:0] dbuf_egr_rd_data;
  input logic dbuf_egr_rd_poison;

  logic snp_out_valid;
  logic [SNP_W-1:0] snp_out_flit;
  logic rsp_out_valid;
  logic [RSP_W-1:0] rsp_out_flit;
  logic dat_out_valid;
  logic [DAT_W-1:0] dat_out_flit;
  logic egr_snp_ready;
  logic egr_mout_snp_ready;
  logic egr_ing_rsp_ready;
  logic egr_ing_close_rsp_valid;
  logic [AGENT_W-1:0] egr_ing_close_rsp_agent;
  logic egr_ing_close_dat_valid;
  logic [AGENT_W-1:0] egr_ing_close_dat_agent;
  logic egr_ing_close_snp_valid;
  logic [AGENT_W-1:0] egr_ing_close_snp_agent;
  logic egr_trk_rsp_ready;
  logic egr_min_rsp_ready;
  logic egr_trk_dat_ready;
  logic egr_trk_dat_sent;
  logic egr_mout_dat_ready;
  logic egr_mout_dat_sent;
  logic egr_min_dat_ready;
  logic egr_dbuf_rd_valid;
  logic [DBUF_W-1:0] egr_dbuf_rd_line;
  logic egr_dbuf_rd_beat;

  sch_egress #(
      .MIRROR_EN(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .snp_out_valid(snp_out_valid),
      .snp_out_flit(snp_out_flit),
      .snp_out_credit(snp_out_credit),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit(rsp_out_flit),
      .rsp_out_credit(rsp_out_credit),
      .dat_out_valid(dat_out_valid),
      .dat_out_flit(dat_out_flit),
      .dat_out_credit(dat_out_credit),
      .snp_egr_valid(snp_egr_valid),
      .snp_egr_flit(snp_egr_flit),
      .egr_snp_ready(egr_snp_ready),
      .mout_egr_snp_valid(mout_egr_snp_valid),
      .mout_egr_snp_flit(mout_egr_snp_flit),
      .egr_mout_snp_ready(egr_mout_snp_ready),
      .ing_egr_rsp_valid(ing_egr_rsp_valid),
      .ing_egr_rsp_flit(ing_egr_rsp_flit),
      .ing_egr_rsp_final(ing_egr_rsp_final),
      .egr_ing_rsp_ready(egr_ing_rsp_ready),
      .egr_trk_retry_grant_sent(),
      .egr_trk_retry_grant_trk(),
      .egr_ing_close_rsp_valid(egr_ing_close_rsp_valid),
      .egr_ing_close_rsp_agent(egr_ing_close_rsp_agent),
      .egr_ing_close_dat_valid(egr_ing_close_dat_valid),
      .egr_ing_close_dat_agent(egr_ing_close_dat_agent),
      .egr_ing_close_snp_valid(egr_ing_close_snp_valid),
      .egr_ing_close_snp_agent(egr_ing_close_snp_agent),
      .trk_egr_rsp_valid(trk_egr_rsp_valid),
      .trk_egr_rsp_flit(trk_egr_rsp_flit),
      .egr_trk_rsp_ready(egr_trk_rsp_ready),
      .min_egr_rsp_valid(min_egr_rsp_valid),
      .min_egr_rsp_flit(min_egr_rsp_flit),
      .egr_min_rsp_ready(egr_min_rsp_ready),
      .trk_egr_dat_valid(trk_egr_dat_valid),
      .trk_egr_dat_hdr(trk_egr_dat_hdr),
      .trk_egr_dat_buf(trk_egr_dat_buf),
      .trk_egr_dat_hdr_only(trk_egr_dat_hdr_only),
      .trk_egr_dat_fwd(trk_egr_dat_fwd),
      .egr_trk_dat_ready(egr_trk_dat_ready),
      .egr_trk_dat_sent(egr_trk_dat_sent),
      .egr_trk_dat_poison(),
      .mout_egr_dat_valid(mout_egr_dat_valid),
      .mout_egr_dat_hdr(mout_egr_dat_hdr),
      .mout_egr_dat_buf(mout_egr_dat_buf),
      .mout_egr_dat_hdr_only(mout_egr_dat_hdr_only),
      .egr_mout_dat_ready(egr_mout_dat_ready),
      .egr_mout_dat_sent(egr_mout_dat_sent),
      .min_egr_dat_valid(min_egr_dat_valid),
      .min_egr_dat_flit(min_egr_dat_flit),
      .egr_min_dat_ready(egr_min_dat_ready),
      .egr_dbuf_rd_valid(egr_dbuf_rd_valid),
      .egr_dbuf_rd_line(egr_dbuf_rd_line),
      .egr_dbuf_rd_beat(egr_dbuf_rd_beat),
      .dbuf_egr_rd_ready(dbuf_egr_rd_ready),
      .dbuf_egr_rd_data(dbuf_egr_rd_data),
      .dbuf_egr_rd_poison(dbuf_egr_rd_poison)
  );

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Credits as seen at the ports, and buffers the fabric has yet to return
  logic [6:0] snp_held;
  logic [6:0] rsp_held;
  logic [6:0] dat_held;
  logic [6:0] snp_owed;
  logic [6:0] rsp_owed;
  logic [6:0] dat_owed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_held <= '0;
      rsp_held <= '0;
      dat_held <= '0;
      snp_owed <= 7'(DEPTH);
      rsp_owed <= 7'(DEPTH);
      dat_owed <= 7'(DEPTH);
    end else begin
      snp_held <= snp_held + snp_out_credit - snp_out_valid;
      rsp_held <= rsp_held + rsp_out_credit - rsp_out_valid;
      dat_held <= dat_held + dat_out_credit - dat_out_valid;
      snp_owed <= snp_owed - snp_out_credit + snp_out_valid;
      rsp_owed <= rsp_owed - rsp_out_credit + rsp_out_valid;
      dat_owed <= dat_owed - dat_out_credit + dat_out_valid;
    end
  end

  // The fabric returns a credit only for a buffer it holds, and clients hold what they offer
  always_comb begin
    if (!started) assume (!rst_n);
    if (!rst_n) assume (!snp_out_credit && !rsp_out_credit && !dat_out_credit);
    if (rst_n) begin
      assume (!snp_out_credit || snp_owed != 0);
      assume (!rsp_out_credit || rsp_owed != 0);
      assume (!dat_out_credit || dat_owed != 0);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!snp_out_valid || snp_held != 0);
      assert (!rsp_out_valid || rsp_held != 0);
      assert (!dat_out_valid || dat_held != 0);
      assert (!dut.snp_credit_overflow && !dut.rsp_credit_overflow && !dut.dat_credit_overflow);
    end
  end

  // Flits whose credit is taken and which have not left the port yet. A line
  // takes two credits at its accept, and the second beat of a mirror flit
  // none.
  logic [2:0] dat_pending;
  assign dat_pending = 3'(dat_out_valid) + ((dut.line_rd0 || dut.line_b1_wait) ? 3'd2 : 3'd0)
      + 3'(dut.line_rd1) + 3'(dut.min_locked);

  // Lemmas: every credit is in the counter, on its way out or at the fabric.
  // They are proved like the other assertions and give abc pdr an almost
  // inductive property, so depth 63 takes seconds instead of minutes.
  always_comb begin
    if (rst_n) begin
      assert (snp_held + snp_owed == 7'(DEPTH));
      assert (rsp_held + rsp_owed == 7'(DEPTH));
      assert (dat_held + dat_owed == 7'(DEPTH));
      assert (snp_held == 7'(dut.snp_credits) + 7'(snp_out_valid));
      assert (rsp_held == 7'(dut.rsp_credits) + 7'(rsp_out_valid));
      assert (dat_held == 7'(dut.dat_credits) + 7'(dat_pending));
    end
  end
endmodule
