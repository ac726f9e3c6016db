// Fabric senders of the slice. SNP and RSP pick one client flit per cycle
// by round robin and send it from a register when a credit is in hand. DAT
// sends lines read from the data buffer (two beats back to back, started
// only with two credits) and flits passed whole by the mirror receiver.
// Every final answer to an agent is reported to ingress, which keeps the
// agents' open request counts, and the trackers learn when each RetryGrant
// leaves and whether a line left poisoned.

module sch_egress (
    clk,
    rst_n,
    snp_out_valid,
    snp_out_flit,
    snp_out_credit,
    rsp_out_valid,
    rsp_out_flit,
    rsp_out_credit,
    dat_out_valid,
    dat_out_flit,
    dat_out_credit,
    snp_egr_valid,
    snp_egr_flit,
    egr_snp_ready,
    mout_egr_snp_valid,
    mout_egr_snp_flit,
    egr_mout_snp_ready,
    ing_egr_rsp_valid,
    ing_egr_rsp_flit,
    ing_egr_rsp_final,
    egr_ing_rsp_ready,
    egr_trk_retry_grant_sent,
    egr_trk_retry_grant_trk,
    egr_ing_close_rsp_valid,
    egr_ing_close_rsp_agent,
    egr_ing_close_dat_valid,
    egr_ing_close_dat_agent,
    egr_ing_close_snp_valid,
    egr_ing_close_snp_agent,
    trk_egr_rsp_valid,
    trk_egr_rsp_flit,
    egr_trk_rsp_ready,
    min_egr_rsp_valid,
    min_egr_rsp_flit,
    egr_min_rsp_ready,
    trk_egr_dat_valid,
    trk_egr_dat_hdr,
    trk_egr_dat_buf,
    trk_egr_dat_hdr_only,
    trk_egr_dat_fwd,
    egr_trk_dat_ready,
    egr_trk_dat_sent,
    egr_trk_dat_poison,
    mout_egr_dat_valid,
    mout_egr_dat_hdr,
    mout_egr_dat_buf,
    mout_egr_dat_hdr_only,
    egr_mout_dat_ready,
    egr_mout_dat_sent,
    min_egr_dat_valid,
    min_egr_dat_flit,
    egr_min_dat_ready,
    egr_dbuf_rd_valid,
    egr_dbuf_rd_line,
    egr_dbuf_rd_beat,
    dbuf_egr_rd_ready,
    dbuf_egr_rd_data,
    dbuf_egr_rd_poison
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  parameter MIRROR_EN = 1;

  localparam [CREDIT_W-1:0] CREDIT_MAX = {CREDIT_W{1'b1}};
  localparam [CREDIT_W-1:0] ONE_CREDIT = {{(CREDIT_W - 1) {1'b0}}, 1'b1};
  localparam [CREDIT_W-1:0] TWO_CREDITS = {{(CREDIT_W - 2) {1'b0}}, 2'b10};
  localparam HDR_W = DAT_DATA_LSB;

  // DAT clients
  localparam DAT_TRK = 0;
  localparam DAT_MOUT = 1;
  localparam DAT_MIN = 2;
  localparam DAT_CLIENTS = 3;

  input clk;
  input rst_n;
  output reg snp_out_valid;
  output reg [SNP_W-1:0] snp_out_flit;
  input snp_out_credit;
  output reg rsp_out_valid;
  output reg [RSP_W-1:0] rsp_out_flit;
  input rsp_out_credit;
  output reg dat_out_valid;
  output reg [DAT_W-1:0] dat_out_flit;
  input dat_out_credit;
  input snp_egr_valid;
  input [SNP_W-1:0] snp_egr_flit;
  output egr_snp_ready;
  input mout_egr_snp_valid;
  input [SNP_W-1:0] mout_egr_snp_flit;
  output egr_mout_snp_ready;
  input ing_egr_rsp_valid;
  input [RSP_W-1:0] ing_egr_rsp_flit;
  input ing_egr_rsp_final;
  output egr_ing_rsp_ready;
  output reg egr_trk_retry_grant_sent;
  output reg [TRK_W-1:0] egr_trk_retry_grant_trk;
  output reg egr_ing_close_rsp_valid;
  output reg [AGENT_W-1:0] egr_ing_close_rsp_agent;
  output reg egr_ing_close_dat_valid;
  output reg [AGENT_W-1:0] egr_ing_close_dat_agent;
  output reg egr_ing_close_snp_valid;
  output reg [AGENT_W-1:0] egr_ing_close_snp_agent;
  input trk_egr_rsp_valid;
  input [RSP_W-1:0] trk_egr_rsp_flit;
  output egr_trk_rsp_ready;
  input min_egr_rsp_valid;
  input [RSP_W-1:0] min_egr_rsp_flit;
  output egr_min_rsp_ready;
  input trk_egr_dat_valid;
  // Line headers come as whole flits, and egress fills in the data field
  /* verilator lint_off UNUSEDSIGNAL */
  input [DAT_W-1:0] trk_egr_dat_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [DBUF_W-1:0] trk_egr_dat_buf;
  input trk_egr_dat_hdr_only;
  input trk_egr_dat_fwd;
  output egr_trk_dat_ready;
  output reg egr_trk_dat_sent;
  output reg egr_trk_dat_poison;
  input mout_egr_dat_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input [DAT_W-1:0] mout_egr_dat_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [DBUF_W-1:0] mout_egr_dat_buf;
  input mout_egr_dat_hdr_only;
  output egr_mout_dat_ready;
  output reg egr_mout_dat_sent;
  input min_egr_dat_valid;
  input [DAT_W-1:0] min_egr_dat_flit;
  output egr_min_dat_ready;
  output egr_dbuf_rd_valid;
  output [DBUF_W-1:0] egr_dbuf_rd_line;
  output egr_dbuf_rd_beat;
  input dbuf_egr_rd_ready;
  input [DATA_W-1:0] dbuf_egr_rd_data;
  input dbuf_egr_rd_poison;

  wire mirror_on = (MIRROR_EN != 0);

  // Final answers from the trackers. Ingress marks its own, because only an
  // ERR_RESP to a counted request closes one there.
  function rsp_final;
    input [RSP_W-1:0] flit;
    reg [RSP_OPC_W-1:0] opc;
    begin
      opc = flit[RSP_OPC_LSB+:RSP_OPC_W];
      rsp_final = !flit[RSP_TGT_LSB+NODE_W-1] && ((opc == RSP_UPGRADE_ACK)
          || (opc == RSP_WR_DONE) || (opc == RSP_AMO_RESP) || (opc == RSP_ERR_RESP));
    end
  endfunction

  function dat_final;
    input [HDR_W-1:0] hdr;
    reg [DAT_OPC_W-1:0] opc;
    begin
      opc = hdr[DAT_OPC_LSB+:DAT_OPC_W];
      dat_final = !hdr[DAT_TGT_LSB+NODE_W-1] && ((opc == DAT_DATA_ACK) || (opc == DAT_OWN_ACK)
          || (opc == DAT_IO_RD_DATA));
    end
  endfunction

  // ---------------------------------------------------------------------
  // SNP sender

  reg [CREDIT_W-1:0] snp_credits;
  wire [1:0] snp_req = {mout_egr_snp_valid && mirror_on, snp_egr_valid};
  wire [1:0] snp_grant;
  wire snp_send = (|snp_req) && (snp_credits != {CREDIT_W{1'b0}});

  sch_rr_arb #(
      .N(2)
  ) u_snp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(snp_req),
      .advance(snp_send),
      .grant(snp_grant)
  );

  assign egr_snp_ready = snp_send && snp_grant[0];

  assign egr_mout_snp_ready = snp_send && snp_grant[1];

  // A forward or a Fill record closes its requester's request, because another
  // node sends the grant
  wire [SNP_OPC_W-1:0] snp_opc = snp_egr_flit[SNP_OPC_LSB+:SNP_OPC_W];
  wire [SNP_OPC_W-1:0] rec_opc = mout_egr_snp_flit[SNP_OPC_LSB+:SNP_OPC_W];
  wire fwd_closes = egr_snp_ready && ((snp_opc == SNP_INV_FWD) || (snp_opc == SNP_DGD_FWD));
  wire fill_closes = egr_mout_snp_ready && (rec_opc == REC_FILL);
  wire snp_closes = fwd_closes || fill_closes;

  // The counter saturates: the fabric never returns more than it holds
  wire snp_credit_overflow = snp_out_credit && !snp_send && (snp_credits == CREDIT_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_credits <= {CREDIT_W{1'b0}};
      snp_out_valid <= 1'b0;
      egr_ing_close_snp_valid <= 1'b0;
    end else begin
      egr_ing_close_snp_valid <= snp_closes;
      if (!snp_credit_overflow) begin
        snp_credits <= snp_credits + {{(CREDIT_W - 1) {1'b0}}, snp_out_credit}
            - {{(CREDIT_W - 1) {1'b0}}, snp_send};
      end
      snp_out_valid <= snp_send;
    end
  end

  always @(posedge clk) begin
    if (snp_send) begin
      snp_out_flit <= snp_grant[1] ? mout_egr_snp_flit : snp_egr_flit;
    end
    if (snp_closes) begin
      egr_ing_close_snp_agent <= fill_closes ? mout_egr_snp_flit[SNP_REC_NODE_LSB+:AGENT_W] :
          snp_egr_flit[SNP_FWD_NODE_LSB+:AGENT_W];
    end
  end

  // ---------------------------------------------------------------------
  // RSP sender

  reg [CREDIT_W-1:0] rsp_credits;
  wire [2:0] rsp_req = {min_egr_rsp_valid && mirror_on, trk_egr_rsp_valid, ing_egr_rsp_valid};
  wire [2:0] rsp_grant;
  wire rsp_send = (|rsp_req) && (rsp_credits != {CREDIT_W{1'b0}});

  sch_rr_arb #(
      .N(3)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_req),
      .advance(rsp_send),
      .grant(rsp_grant)
  );

  assign egr_ing_rsp_ready = rsp_send && rsp_grant[0];
  assign egr_trk_rsp_ready = rsp_send && rsp_grant[1];
  assign egr_min_rsp_ready = rsp_send && rsp_grant[2];

  wire rsp_credit_overflow = rsp_out_credit && !rsp_send && (rsp_credits == CREDIT_MAX);

  // The mirror receiver answers for its partner, whose requests are not open here
  wire rsp_closes = rsp_send && ((rsp_grant[0] && ing_egr_rsp_final) || (rsp_grant[1] && rsp_final(
      trk_egr_rsp_flit
  )));
  wire [AGENT_W-1:0] rsp_agent = rsp_grant[0] ? ing_egr_rsp_flit[RSP_TGT_LSB+:AGENT_W] :
      trk_egr_rsp_flit[RSP_TGT_LSB+:AGENT_W];

  // A RetryGrant is reported to its tracker with the flit, which starts the reservation timer
  wire retry_grant_send = egr_ing_rsp_ready &&
      (ing_egr_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W] == RSP_RETRY_GRANT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_credits <= {CREDIT_W{1'b0}};
      rsp_out_valid <= 1'b0;
      egr_ing_close_rsp_valid <= 1'b0;
      egr_trk_retry_grant_sent <= 1'b0;
    end else begin
      if (!rsp_credit_overflow) begin
        rsp_credits <= rsp_credits + {{(CREDIT_W - 1) {1'b0}}, rsp_out_credit}
            - {{(CREDIT_W - 1) {1'b0}}, rsp_send};
      end
      rsp_out_valid <= rsp_send;
      egr_ing_close_rsp_valid <= rsp_closes;
      egr_trk_retry_grant_sent <= retry_grant_send;
    end
  end

  always @(posedge clk) begin
    if (rsp_send) begin
      rsp_out_flit <= rsp_grant[0] ? ing_egr_rsp_flit :
          (rsp_grant[1] ? trk_egr_rsp_flit : min_egr_rsp_flit);
      egr_ing_close_rsp_agent <= rsp_agent;
    end
    if (retry_grant_send) begin
      egr_trk_retry_grant_trk <= ing_egr_rsp_flit[RSP_XID_LSB+:TRK_W];
    end
  end

  // ---------------------------------------------------------------------
  // DAT sender

  // Line engine: beat 0 read in flight, beat 1 read still to issue, beat 1
  // read in flight
  reg line_rd0;
  reg line_b1_wait;
  reg line_rd1;
  reg line_client;
  reg line_fwd;
  reg [HDR_W-1:0] line_hdr;
  reg [DBUF_W-1:0] line_buf;
  reg [DATA_W-1:0] hold_data;
  reg hold_poison;
  reg min_locked;

  reg [CREDIT_W-1:0] dat_credits;

  wire trk_hdr_only = trk_egr_dat_hdr_only;
  wire mout_hdr_only = mout_egr_dat_hdr_only;
  wire min_hdr_only = min_egr_dat_flit[DAT_HDR_ONLY_LSB];
  wire min_beat = min_egr_dat_flit[DAT_BEAT_LSB];

  // A new line may start while beat 1 of the last one is read, because its
  // beat 0 reaches the port register one cycle later. A header-only line or
  // a mirror flit goes to the port register at once and must wait.
  wire line_open = !line_rd0 && !line_b1_wait && !min_locked;
  wire port_idle = line_open && !line_rd1;
  wire trk_fits = trk_hdr_only ? (port_idle && (dat_credits >= ONE_CREDIT)) :
      (line_open && dbuf_egr_rd_ready && (dat_credits >= TWO_CREDITS));
  wire mout_fits = mout_hdr_only ? (port_idle && (dat_credits >= ONE_CREDIT)) :
      (line_open && dbuf_egr_rd_ready && (dat_credits >= TWO_CREDITS));
  wire min_fits = min_locked ? (!line_rd0 && !line_b1_wait && !line_rd1 && min_beat) :
      (port_idle && !min_beat && (dat_credits >= (min_hdr_only ? ONE_CREDIT : TWO_CREDITS)));

  wire [DAT_CLIENTS-1:0] dat_req = {
    min_egr_dat_valid && mirror_on && min_fits,
    mout_egr_dat_valid && mirror_on && mout_fits,
    trk_egr_dat_valid && trk_fits
  };
  wire [DAT_CLIENTS-1:0] dat_grant;
  wire dat_accept = |dat_req;

  sch_rr_arb #(
      .N(DAT_CLIENTS)
  ) u_dat_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(dat_req),
      .advance(dat_accept),
      .grant(dat_grant)
  );

  assign egr_trk_dat_ready  = dat_grant[DAT_TRK] && dat_req[DAT_TRK];
  assign egr_mout_dat_ready = dat_grant[DAT_MOUT] && dat_req[DAT_MOUT];
  assign egr_min_dat_ready  = dat_grant[DAT_MIN] && dat_req[DAT_MIN];

  wire accept_line = egr_trk_dat_ready || egr_mout_dat_ready;
  wire accept_hdr_only = accept_line && (egr_trk_dat_ready ? trk_hdr_only : mout_hdr_only);
  wire accept_data = accept_line && !accept_hdr_only;
  wire [HDR_W-1:0] accept_hdr = egr_trk_dat_ready ? trk_egr_dat_hdr[HDR_W-1:0] :
      mout_egr_dat_hdr[HDR_W-1:0];
  wire [DBUF_W-1:0] accept_buf = egr_trk_dat_ready ? trk_egr_dat_buf : mout_egr_dat_buf;

  // Data buffer reads: beat 0 of a new line, or beat 1 of the current one
  wire need_b1 = line_rd0 || line_b1_wait;
  assign egr_dbuf_rd_valid = need_b1 || accept_data;
  assign egr_dbuf_rd_line  = need_b1 ? line_buf : accept_buf;
  assign egr_dbuf_rd_beat  = need_b1;
  wire b1_issued = need_b1 && dbuf_egr_rd_ready;

  // Credits taken when a message is accepted, two for a line
  wire [CREDIT_W-1:0] dat_take = accept_hdr_only ? ONE_CREDIT : (accept_data ? TWO_CREDITS :
      (egr_min_dat_ready && !min_locked ? (min_hdr_only ? ONE_CREDIT : TWO_CREDITS) :
      {CREDIT_W{1'b0}}));
  wire dat_credit_overflow = dat_out_credit && (dat_take == {CREDIT_W{1'b0}})
      && (dat_credits == CREDIT_MAX);

  function [DAT_W-1:0] line_flit;
    input [HDR_W-1:0] hdr;
    input beat;
    input hdr_only;
    input poison;
    input [DATA_W-1:0] data;
    begin
      line_flit = {data, hdr};
      line_flit[DAT_BEAT_LSB] = beat;
      line_flit[DAT_HDR_ONLY_LSB] = hdr_only;
      line_flit[DAT_POISON_LSB] = poison;
    end
  endfunction

  // Port register
  wire load_beat0 = (line_rd0 || line_b1_wait) && dbuf_egr_rd_ready;
  wire load_any = load_beat0 || line_rd1 || accept_hdr_only || egr_min_dat_ready;

  // A tracker line closes its request with the last flit, beat 1 or the header. A home grant
  // after a forward or a Fill closes nothing, because the forward or the Fill record closed the
  // request when it left.
  wire dat_closes = (line_rd1 && !line_client && !line_fwd && dat_final(
      line_hdr
  )) || (accept_hdr_only && egr_trk_dat_ready && !trk_egr_dat_fwd && dat_final(
      accept_hdr
  ));
  wire [AGENT_W-1:0] dat_agent = line_rd1 ? line_hdr[DAT_TGT_LSB+:AGENT_W] :
      accept_hdr[DAT_TGT_LSB+:AGENT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_credits <= {CREDIT_W{1'b0}};
      dat_out_valid <= 1'b0;
      line_rd0 <= 1'b0;
      line_b1_wait <= 1'b0;
      line_rd1 <= 1'b0;
      line_client <= 1'b0;
      min_locked <= 1'b0;
      egr_trk_dat_sent <= 1'b0;
      egr_trk_dat_poison <= 1'b0;
      egr_mout_dat_sent <= 1'b0;
      egr_ing_close_dat_valid <= 1'b0;
    end else begin
      if (!dat_credit_overflow) begin
        dat_credits <= dat_credits + {{(CREDIT_W - 1) {1'b0}}, dat_out_credit} - dat_take;
      end
      dat_out_valid <= load_any;
      line_rd0 <= accept_data;
      line_b1_wait <= need_b1 && !dbuf_egr_rd_ready;
      line_rd1 <= b1_issued;
      if (accept_line) begin
        line_client <= egr_mout_dat_ready;
      end
      if (egr_min_dat_ready) begin
        min_locked <= !min_locked && !min_hdr_only;
      end
      egr_trk_dat_sent <= (line_rd1 && !line_client) || (accept_hdr_only && egr_trk_dat_ready);
      egr_trk_dat_poison <= line_rd1 && !line_client && (hold_poison || dbuf_egr_rd_poison);
      egr_mout_dat_sent <= (line_rd1 && line_client) || (accept_hdr_only && egr_mout_dat_ready);
      egr_ing_close_dat_valid <= dat_closes;
    end
  end

  always @(posedge clk) begin
    if (accept_line) begin
      line_hdr <= accept_hdr;
      line_buf <= accept_buf;
      line_fwd <= egr_trk_dat_ready && trk_egr_dat_fwd;
    end
    if (dat_closes) begin
      egr_ing_close_dat_agent <= dat_agent;
    end
    if (line_rd0) begin
      hold_data   <= dbuf_egr_rd_data;
      hold_poison <= dbuf_egr_rd_poison;
    end
    if (line_rd1) begin
      dat_out_flit <= line_flit(line_hdr, 1'b1, 1'b0, dbuf_egr_rd_poison, dbuf_egr_rd_data);
    end else if (load_beat0) begin
      dat_out_flit <= line_rd0 ?
          line_flit(line_hdr, 1'b0, 1'b0, dbuf_egr_rd_poison, dbuf_egr_rd_data) :
          line_flit(line_hdr, 1'b0, 1'b0, hold_poison, hold_data);
    end else if (accept_hdr_only) begin
      dat_out_flit <= line_flit(accept_hdr, 1'b0, 1'b1, 1'b0, {DATA_W{1'b0}});
    end else if (egr_min_dat_ready) begin
      dat_out_flit <= min_egr_dat_flit;
    end
  end

endmodule
