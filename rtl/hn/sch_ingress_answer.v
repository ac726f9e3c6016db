// Answers that ingress sends on RSP: Retry for refused requests, RetryGrant for their
// reservations, and error responses from the request checks. The retry list's answers (Retry, and
// the few error responses it gives) share one queue, the grants and the checks have one each, and
// a round-robin picks among them.

module sch_ingress_answer (
    clk,
    rst_n,
    own_node,
    list_answer_valid,
    list_answer_err,
    list_answer_node,
    list_answer_agent,
    list_answer_txn,
    list_answer_addr,
    list_answer_room,
    refuse_room,
    refuse_full,
    grant_valid,
    grant_agent,
    grant_txn,
    grant_addr,
    grant_trk,
    grant_room,
    grant_hold,
    grant_queued,
    grant_queued_agent,
    grant_queued_txn,
    grant_queued_addr,
    grant_queued_trk,
    grant_cut,
    check_valid,
    check_final,
    check_agent,
    check_txn,
    check_addr,
    check_err,
    check_node,
    check_full,
    ing_egr_rsp_valid,
    ing_egr_rsp_flit,
    ing_egr_rsp_final,
    egr_ing_rsp_ready
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  // Refusals come from the pipe, which can not wait, so new headers enter the pipe only while
  // the Retry queue has room for every header that S1 to S4 may still refuse.
  localparam RETRY_ANSWER_DEPTH = 16;
  localparam PIPE_REPORT_SLACK = 8;
  localparam SIDE_ANSWER_DEPTH = 2;
  localparam ANSWER_QUEUES = 3;

  // Packed answer: {final, opcode, agent, txn, xid, addr, err, node}
  localparam ANS_FIELDS_W = RSP_OPC_W + AGENT_W + TXN_W + XID_W + ADDR_W + RSP_ERR_W + NODE_W;
  localparam ANS_W = 1 + ANS_FIELDS_W;
  localparam ANS_ADDR_LSB = NODE_W + RSP_ERR_W;
  localparam ANS_XID_LSB = ANS_ADDR_LSB + ADDR_W;
  localparam ANS_TXN_LSB = ANS_XID_LSB + XID_W;
  localparam ANS_AGENT_LSB = ANS_TXN_LSB + TXN_W;

  input clk;
  input rst_n;
  input [NODE_W-1:0] own_node;
  input list_answer_valid;
  input [RSP_ERR_W-1:0] list_answer_err;
  input [NODE_W-1:0] list_answer_node;
  input [AGENT_W-1:0] list_answer_agent;
  input [TXN_W-1:0] list_answer_txn;
  input [ADDR_W-1:0] list_answer_addr;
  output list_answer_room;
  output refuse_room;
  output refuse_full;
  input grant_valid;
  input [AGENT_W-1:0] grant_agent;
  input [TXN_W-1:0] grant_txn;
  input [ADDR_W-1:0] grant_addr;
  input [TRK_W-1:0] grant_trk;
  output grant_room;
  input grant_hold;
  output grant_queued;
  output [AGENT_W-1:0] grant_queued_agent;
  output [TXN_W-1:0] grant_queued_txn;
  output [ADDR_W-1:0] grant_queued_addr;
  output [TRK_W-1:0] grant_queued_trk;
  input grant_cut;
  input check_valid;
  input check_final;
  input [AGENT_W-1:0] check_agent;
  input [TXN_W-1:0] check_txn;
  input [ADDR_W-1:0] check_addr;
  input [RSP_ERR_W-1:0] check_err;
  input [NODE_W-1:0] check_node;
  output check_full;
  output ing_egr_rsp_valid;
  output [RSP_W-1:0] ing_egr_rsp_flit;
  output ing_egr_rsp_final;
  input egr_ing_rsp_ready;

  genvar gi;

  function [RSP_W-1:0] answer_flit;
    input [ANS_FIELDS_W-1:0] answer;
    input [NODE_W-1:0] sender;
    reg [RSP_OPC_W-1:0] opc;
    reg [AGENT_W-1:0] agent;
    reg [TXN_W-1:0] txn;
    reg [XID_W-1:0] xid;
    reg [ADDR_W-1:0] addr;
    reg [RSP_ERR_W-1:0] err;
    reg [NODE_W-1:0] node;
    begin
      {opc, agent, txn, xid, addr, err, node} = answer;
      answer_flit = {RSP_W{1'b0}};
      answer_flit[RSP_OPC_LSB+:RSP_OPC_W] = opc;
      answer_flit[RSP_SRC_LSB+:NODE_W] = sender;
      answer_flit[RSP_TGT_LSB+:NODE_W] = {1'b0, agent};
      answer_flit[RSP_TXN_LSB+:TXN_W] = txn;
      answer_flit[RSP_XID_LSB+:XID_W] = xid;
      answer_flit[RSP_ADDR_LSB+:ADDR_W] = addr;
      answer_flit[RSP_ERR_LSB+:RSP_ERR_W] = err;
      answer_flit[RSP_NODE_LSB+:NODE_W] = node;
    end
  endfunction

  // An error response from the list closes its request
  wire list_answer_error = (list_answer_err != RSP_ERR_NONE);
  wire [ANS_W-1:0] retry_answer = {
    list_answer_error,
    list_answer_error ? RSP_ERR_RESP : RSP_RETRY,
    list_answer_agent,
    list_answer_txn,
    {XID_W{1'b0}},
    list_answer_addr,
    list_answer_err,
    list_answer_node
  };
  wire [ANS_W-1:0] grant_answer = {
    1'b0,
    RSP_RETRY_GRANT,
    grant_agent,
    grant_txn,
    {1'b0, grant_trk},
    grant_addr,
    RSP_ERR_NONE,
    {NODE_W{1'b0}}
  };
  wire [ANS_W-1:0] check_answer = {
    check_final,
    RSP_ERR_RESP,
    check_agent,
    check_txn,
    {XID_W{1'b0}},
    check_addr,
    check_err,
    check_node
  };

  wire [ANSWER_QUEUES-1:0] answer_empty;
  wire [ANSWER_QUEUES-1:0] answer_grant;
  wire [ANSWER_QUEUES-1:0] answer_pop;
  wire [ANS_W-1:0] answer_head[0:ANSWER_QUEUES-1];
  wire [4:0] retry_answer_count;
  wire grant_answer_full;

  // Answers that can wait are queued one short of the limit for new headers, so they never eat
  // into the slack either
  assign refuse_room = (retry_answer_count <= (RETRY_ANSWER_DEPTH - PIPE_REPORT_SLACK));
  assign list_answer_room = (retry_answer_count < (RETRY_ANSWER_DEPTH - PIPE_REPORT_SLACK));
  assign grant_room = !grant_answer_full;

  sch_fifo #(
      .WIDTH(ANS_W),
      .DEPTH(RETRY_ANSWER_DEPTH)
  ) u_retry_answers (
      .clk(clk),
      .rst_n(rst_n),
      .push(list_answer_valid),
      .push_data(retry_answer),
      .pop(answer_pop[0]),
      .pop_data(answer_head[0]),
      .empty(answer_empty[0]),
      .full(refuse_full),
      .count(retry_answer_count)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  sch_fifo #(
      .WIDTH(ANS_W),
      .DEPTH(SIDE_ANSWER_DEPTH)
  ) u_grant_answers (
      .clk(clk),
      .rst_n(rst_n),
      .push(grant_valid),
      .push_data(grant_answer),
      .pop(answer_pop[1] || grant_cut),
      .pop_data(answer_head[1]),
      .empty(answer_empty[1]),
      .full(grant_answer_full),
      .count()
  );

  sch_fifo #(
      .WIDTH(ANS_W),
      .DEPTH(SIDE_ANSWER_DEPTH)
  ) u_check_answers (
      .clk(clk),
      .rst_n(rst_n),
      .push(check_valid),
      .push_data(check_answer),
      .pop(answer_pop[2]),
      .pop_data(answer_head[2]),
      .empty(answer_empty[2]),
      .full(check_full),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A RetryGrant waits while any Retry is queued. A request refused again is granted at once from
  // the head of its list, and its agent must see the new Retry before that RetryGrant. No
  // RetryGrant leaves during a failover drain.
  wire [ANSWER_QUEUES-1:0] answer_request = {
    !answer_empty[2], !answer_empty[1] && answer_empty[0] && !grant_hold, !answer_empty[0]
  };

  // The queued RetryGrant, which the drain takes back
  assign grant_queued = !answer_empty[1];
  assign grant_queued_agent = answer_head[1][ANS_AGENT_LSB+:AGENT_W];
  assign grant_queued_txn = answer_head[1][ANS_TXN_LSB+:TXN_W];
  assign grant_queued_addr = answer_head[1][ANS_ADDR_LSB+:ADDR_W];
  assign grant_queued_trk = answer_head[1][ANS_XID_LSB+:TRK_W];

  sch_rr_arb #(
      .N(ANSWER_QUEUES)
  ) u_answer_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(answer_request),
      .advance(ing_egr_rsp_valid && egr_ing_rsp_ready),
      .grant(answer_grant)
  );

  wire [ANS_W-1:0] answer_selected = answer_grant[0] ? answer_head[0] :
      (answer_grant[1] ? answer_head[1] : answer_head[2]);
  assign ing_egr_rsp_valid = |answer_request;
  assign ing_egr_rsp_flit  = answer_flit(answer_selected[ANS_FIELDS_W-1:0], own_node);
  assign ing_egr_rsp_final = answer_selected[ANS_W-1];
  generate
    for (gi = 0; gi < ANSWER_QUEUES; gi = gi + 1) begin : g_answer_pop
      assign answer_pop[gi] = answer_grant[gi] && egr_ing_rsp_ready;
    end
  endgenerate

endmodule
