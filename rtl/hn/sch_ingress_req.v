// REQ in: checks the request at the head of the receive FIFO and routes it. A bad request is
// logged and answered. A good one goes to S0 when it needs no tracker, when it resends on a live
// reservation, or when a tracker credit is free and the retry list is empty; any other is written
// into the retry list. A replay from the list goes to S0 ahead of the FIFO. During a failover
// drain every good request but CleanEvict is answered Retry and joins the list as refused. The
// per-agent counts of open requests are kept here.

module sch_ingress_req (
    clk,
    rst_n,
    strap_slice_id,
    strap_partner_id,
    own_node,
    partner_node,
    fo_draining,
    fo_handed_over,
    min_promoted,
    req_valid,
    req_head,
    req_pop,
    req_drop,
    hold_busy,
    check_full,
    refuse_room,
    refuse_valid,
    list_busy,
    list_full,
    hold_valid,
    hold_partner,
    drain_valid,
    drain_front,
    drain_room,
    list_held,
    release_valid,
    release_trk,
    release_busy,
    replay_valid,
    replay_flit,
    replay_taken,
    pipe_ing_credit_ok,
    trk_ing_rsv_live,
    trk_ing_rsv_live_agent,
    trk_ing_rsv_live_txn,
    ing_pipe_req_valid,
    ing_pipe_req_flit,
    pipe_ing_req_ready,
    check_valid,
    check_final,
    check_err,
    check_node,
    req_code,
    egr_ing_close_rsp_valid,
    egr_ing_close_rsp_agent,
    egr_ing_close_dat_valid,
    egr_ing_close_dat_agent,
    egr_ing_close_snp_valid,
    egr_ing_close_snp_agent
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_regs.vh"
  `include "sch_hash.vh"

  parameter MIRROR_EN = 1;
  parameter AMO_EN = 1;

  input clk;
  input rst_n;
  input [SLICE_W-1:0] strap_slice_id;
  input [SLICE_W-1:0] strap_partner_id;
  input [NODE_W-1:0] own_node;
  input [NODE_W-1:0] partner_node;
  input fo_draining;
  input fo_handed_over;
  input min_promoted;
  input req_valid;
  input [REQ_W-1:0] req_head;
  output req_pop;
  output req_drop;
  input hold_busy;
  input check_full;
  input refuse_room;
  input refuse_valid;
  input list_busy;
  input [AGENTS-1:0] list_full;
  output hold_valid;
  output hold_partner;
  output drain_valid;
  output drain_front;
  input drain_room;
  input [AGENTS-1:0] list_held;
  output release_valid;
  output [TRK_W-1:0] release_trk;
  input release_busy;
  input replay_valid;
  input [REQ_W-1:0] replay_flit;
  output replay_taken;
  input pipe_ing_credit_ok;
  input trk_ing_rsv_live;
  input [AGENT_W-1:0] trk_ing_rsv_live_agent;
  input [TXN_W-1:0] trk_ing_rsv_live_txn;
  output ing_pipe_req_valid;
  output [REQ_W-1:0] ing_pipe_req_flit;
  input pipe_ing_req_ready;
  output check_valid;
  output check_final;
  output reg [RSP_ERR_W-1:0] check_err;
  output [NODE_W-1:0] check_node;
  output reg [ERR_CODE_W-1:0] req_code;
  input egr_ing_close_rsp_valid;
  input [AGENT_W-1:0] egr_ing_close_rsp_agent;
  input egr_ing_close_dat_valid;
  input [AGENT_W-1:0] egr_ing_close_dat_agent;
  input egr_ing_close_snp_valid;
  input [AGENT_W-1:0] egr_ing_close_snp_agent;

  // Open requests per agent, read by the limit check
  reg [AGENTS*OPEN_CNT_W-1:0] open_count;
  reg [AGENTS-1:0] open_full;

  // Fields
  wire [REQ_OPC_W-1:0] req_opc = req_head[REQ_OPC_LSB+:REQ_OPC_W];
  wire [NODE_W-1:0] req_src = req_head[REQ_SRC_LSB+:NODE_W];
  wire [NODE_W-1:0] req_tgt = req_head[REQ_TGT_LSB+:NODE_W];
  wire [TXN_W-1:0] req_txn = req_head[REQ_TXN_LSB+:TXN_W];
  wire [ADDR_W-1:0] req_addr = req_head[REQ_ADDR_LSB+:ADDR_W];
  wire req_resend = req_head[REQ_RESEND_LSB];
  wire [TRK_W-1:0] req_rsv_trk = req_head[REQ_RSV_TRK_LSB+:TRK_W];
  wire [REQ_AMO_OP_W-1:0] req_amo_op = req_head[REQ_AMO_OP_LSB+:REQ_AMO_OP_W];
  wire [MASK_W-1:0] req_mask = req_head[REQ_MASK_LSB+:MASK_W];
  wire [WORD_W-1:0] req_opa = req_head[REQ_OPA_LSB+:WORD_W];
  wire [WORD_W-1:0] req_opb = req_head[REQ_OPB_LSB+:WORD_W];
  wire [AGENT_W-1:0] req_agent = req_src[AGENT_W-1:0];

  wire req_is_evict = (req_opc == REQ_CLEAN_EVICT);
  wire req_is_wrio = (req_opc == REQ_WR_IO);
  wire req_is_amo = (req_opc == REQ_AMO);
  wire req_has_amo_op = (req_amo_op != {REQ_AMO_OP_W{1'b0}});
  wire req_has_mask = (req_mask != {MASK_W{1'b0}});
  wire req_has_opa = (req_opa != {WORD_W{1'b0}});
  wire req_has_opb = (req_opb != {WORD_W{1'b0}});

  // Checks
  wire req_src_bad = (req_src >= AGENTS[NODE_W-1:0]);
  wire req_opc_bad = (req_opc == {REQ_OPC_W{1'b0}}) || (req_opc > REQ_AMO);

  reg req_fields_bad;
  always @(*) begin
    req_fields_bad = !req_resend && (req_rsv_trk != {TRK_W{1'b0}});
    if (req_is_evict) begin
      req_fields_bad = req_fields_bad || req_resend || req_has_amo_op || req_has_mask
          || req_has_opa || req_has_opb;
    end else if (req_is_wrio) begin
      req_fields_bad = req_fields_bad || req_has_amo_op || req_has_opa || req_has_opb;
    end else if (req_is_amo) begin
      req_fields_bad = req_fields_bad || req_has_mask || (req_has_opb && (req_amo_op != AMO_CAS));
    end else begin
      req_fields_bad = req_fields_bad || req_has_amo_op || req_has_mask || req_has_opa
          || req_has_opb;
    end
  end

  wire req_tgt_bad = (req_tgt != own_node);
  wire req_amo_off = req_is_amo && (AMO_EN == 0);
  wire req_align_bad = req_is_amo ? ((req_addr[WORD_IDX_W-1:0] != {WORD_IDX_W{1'b0}}) ||
      (req_amo_op > AMO_UMAX)) : ((req_addr[LINE_OFS_W-1:0] != {LINE_OFS_W{1'b0}}) ||
      (req_is_wrio && !req_has_mask));
  // After a handover the own range is the partner's, and after promotion the partner's range is
  // ours as well
  wire [SLICE_W-1:0] req_home = slice_of_line(req_addr[ADDR_W-1:LINE_OFS_W]);
  wire req_own = (req_home == strap_slice_id);
  wire req_partner = (MIRROR_EN != 0) && (req_home == strap_partner_id);
  wire req_given = (MIRROR_EN != 0) && fo_handed_over;
  wire req_taken_over = req_partner && min_promoted;
  wire req_hash_bad = req_own ? req_given : !req_taken_over;
  assign hold_partner = !req_own;

  // A resend continues a request that is already counted, and CleanEvict is
  // never open, so neither is held to the limit.
  wire req_counted = !req_is_evict && !req_resend;
  wire req_too_many = req_counted && open_full[req_agent];

  // A resend on no live reservation is held like a new request. Its agent can hold no more than
  // 8, and only an agent that resends without a RetryGrant can find them full.
  wire req_live = req_resend && trk_ing_rsv_live && (trk_ing_rsv_live_agent == req_agent)
      && (trk_ing_rsv_live_txn == req_txn);
  wire req_slots_full = req_resend && !req_live && list_full[req_agent];

  // The first failing check decides the answer
  reg req_bad;
  reg req_answered;
  always @(*) begin
    req_bad = 1'b1;
    req_answered = !req_is_evict;
    check_err = RSP_ERR_MALFORMED;
    req_code = ERR_REQ_MALFORMED;
    if (req_src_bad) begin
      req_answered = 1'b0;
    end else if (req_opc_bad || req_fields_bad || req_tgt_bad) begin
      check_err = RSP_ERR_MALFORMED;
    end else if (req_amo_off) begin
      check_err = RSP_ERR_DISABLED;
    end else if (req_align_bad) begin
      check_err = RSP_ERR_MALFORMED;
    end else if (req_hash_bad) begin
      check_err = RSP_ERR_WRONG_HOME;
      req_code  = ERR_REQ_WRONG_SLICE;
    end else if (req_too_many || (req_slots_full && !replay_valid)) begin
      check_err = RSP_ERR_TOO_MANY;
      req_code  = ERR_REQ_TOO_MANY;
    end else begin
      req_bad = 1'b0;
      req_answered = 1'b0;
    end
  end

  // The reservation lookup follows the header offered to S0, so a resend waits while a replay is
  // offered, and while the list gives a tracker back
  wire req_unsure = (replay_valid || release_busy) && req_resend;
  assign req_drop = req_valid && req_bad && !req_unsure && !hold_busy
      && !(req_answered && check_full);
  assign check_valid = req_drop && req_answered;

  // An answer to a resend closes the request that the resend continues
  wire [NODE_W-1:0] req_home_node = SLICE_NODE_BASE[NODE_W-1:0] +
      {{(NODE_W - SLICE_W) {1'b0}}, req_home};
  assign check_final = req_resend;
  wire [NODE_W-1:0] wrong_home_node = req_own ? partner_node : req_home_node;
  assign check_node = (check_err == RSP_ERR_WRONG_HOME) ? wrong_home_node : {NODE_W{1'b0}};

  // Route
  // Nothing takes a tracker credit ahead of the list, and nothing is held in a cycle in which a
  // refused request joins it.
  wire req_good = req_valid && !req_bad;
  wire draining = (MIRROR_EN != 0) && fo_draining;
  wire req_drained = draining && !req_is_evict;
  wire req_direct = req_is_evict || (req_live && !draining);
  wire req_hold = req_good && !req_direct && !req_drained
      && (list_busy || refuse_valid || !pipe_ing_credit_ok);
  assign hold_valid = req_good && !req_unsure && req_hold && !refuse_valid;

  // Drain
  // A resend on a live reservation goes to the head of its agent's list and frees the tracker.
  // Any other request goes to the tail once its agent holds no header, so the refused requests
  // of an agent stay ahead of its held ones.
  assign drain_valid = req_good && req_drained && !req_unsure && (req_live || !list_held[req_agent]);
  assign drain_front = req_live;
  wire drain_taken = drain_valid && drain_room;

  // A resend answered WRONG_HOME gives its reservation back with the answer
  wire wrong_home_live = check_valid && (check_err == RSP_ERR_WRONG_HOME) && req_live;
  assign release_valid = (drain_taken && req_live) || wrong_home_live;
  assign release_trk   = req_rsv_trk;

  // Once offered, a header stays offered until the pipe takes it, until it is held or until the
  // drain starts
  reg req_offered;
  wire replay_offer = replay_valid && !draining && (refuse_room || req_offered);
  wire head_offer = req_good && !replay_valid && !req_hold && !req_drained
      && (refuse_room || req_offered);
  assign ing_pipe_req_valid = replay_offer || head_offer;
  assign ing_pipe_req_flit = replay_valid ? replay_flit : req_head;
  assign replay_taken = replay_offer && pipe_ing_req_ready;
  wire head_taken = head_offer && pipe_ing_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_offered <= 1'b0;
    end else begin
      req_offered <= ing_pipe_req_valid && !pipe_ing_req_ready;
    end
  end

  assign req_pop = head_taken || hold_valid || req_drop || drain_taken;

  // Open request counts
  // Up for a new request taken from the FIFO, whether to S0 or into the list, down for every
  // final answer that egress reports. Up to three answers (RSP, DAT and a forward on SNP) close
  // in one cycle.
  wire open_up = (head_taken || hold_valid || drain_taken) && req_counted;

  reg [OPEN_CNT_W-1:0] open_old;
  reg [OPEN_CNT_W:0] open_sum;
  reg [1:0] open_down;
  reg [AGENTS*OPEN_CNT_W-1:0] open_next;
  integer k;

  always @(*) begin
    for (k = 0; k < AGENTS; k = k + 1) begin
      open_old = open_count[k*OPEN_CNT_W+:OPEN_CNT_W];
      open_down = {1'b0, egr_ing_close_rsp_valid && (egr_ing_close_rsp_agent == k[AGENT_W-1:0])}
          + {1'b0, egr_ing_close_dat_valid && (egr_ing_close_dat_agent == k[AGENT_W-1:0])}
          + {1'b0, egr_ing_close_snp_valid && (egr_ing_close_snp_agent == k[AGENT_W-1:0])};
      open_sum = {1'b0, open_old} + {{OPEN_CNT_W{1'b0}}, open_up && (req_agent == k[AGENT_W-1:0])};
      // An answer to a request that was never counted (a resend the agent
      // made up) must not wrap the count, so it stops at zero.
      if (open_sum < {{(OPEN_CNT_W - 1) {1'b0}}, open_down}) begin
        open_next[k*OPEN_CNT_W+:OPEN_CNT_W] = {OPEN_CNT_W{1'b0}};
      end else begin
        open_next[k*OPEN_CNT_W+:OPEN_CNT_W] =
            open_sum[OPEN_CNT_W-1:0] - {{(OPEN_CNT_W - 2) {1'b0}}, open_down};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count <= {(AGENTS * OPEN_CNT_W) {1'b0}};
      open_full  <= {AGENTS{1'b0}};
    end else begin
      open_count <= open_next;
      for (k = 0; k < AGENTS; k = k + 1) begin
        open_full[k] <= (open_next[k*OPEN_CNT_W+:OPEN_CNT_W] >= MAX_OPEN_PER_AGENT[OPEN_CNT_W-1:0]);
      end
    end
  end

endmodule
