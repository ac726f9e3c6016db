// Fabric receivers of the slice. Each channel registers its flits into an
// 8-entry FIFO and returns a credit for every entry it frees. The heads are
// checked and routed: requests to the pipe, acks to the trackers, data into
// the data buffer and records to the mirror role. A bad flit is logged and
// dropped, and a bad request is answered. The retry list and its answers
// (Retry, RetryGrant, error responses) also live here, as do the per-agent
// counts of open requests, which egress closes as final answers leave.

module sch_ingress (
    clk,
    rst_n,
    strap_slice_id,
    strap_partner_id,
    sf_init_done,
    req_in_valid,
    req_in_flit,
    req_in_credit,
    snp_in_valid,
    snp_in_flit,
    snp_in_credit,
    rsp_in_valid,
    rsp_in_flit,
    rsp_in_credit,
    dat_in_valid,
    dat_in_flit,
    dat_in_credit,
    ing_pipe_req_valid,
    ing_pipe_req_flit,
    pipe_ing_req_ready,
    pipe_ing_retry_valid,
    pipe_ing_retry_agent,
    pipe_ing_retry_txn,
    pipe_ing_retry_addr,
    pipe_ing_retry_front,
    ing_trk_rsv_valid,
    ing_trk_rsv_agent,
    ing_trk_rsv_txn,
    ing_trk_rsv_addr,
    trk_ing_rsv_ready,
    trk_ing_rsv_trk,
    ing_egr_rsp_valid,
    ing_egr_rsp_flit,
    ing_egr_rsp_final,
    egr_ing_rsp_ready,
    egr_ing_close_rsp_valid,
    egr_ing_close_rsp_agent,
    egr_ing_close_dat_valid,
    egr_ing_close_dat_agent,
    egr_ing_close_snp_valid,
    egr_ing_close_snp_agent,
    ing_trk_rsp_valid,
    ing_trk_rsp_flit,
    ing_mout_rsp_valid,
    ing_mout_rsp_flit,
    ing_min_snp_valid,
    ing_min_snp_flit,
    min_ing_snp_ready,
    ing_trk_xid,
    trk_ing_buf,
    trk_ing_buf_ok,
    trk_ing_mask,
    ing_dbuf_wr_valid,
    ing_dbuf_wr_line,
    ing_dbuf_wr_beat,
    ing_dbuf_wr_data,
    ing_dbuf_wr_be,
    ing_dbuf_wr_merge,
    ing_dbuf_wr_poison,
    dbuf_ing_wr_ready,
    ing_trk_dat_valid,
    ing_trk_dat_flit,
    dbuf_ing_avail,
    ing_dbuf_alloc,
    dbuf_ing_line,
    ing_pipe_vic_valid,
    ing_pipe_vic_flit,
    ing_pipe_vic_buf,
    ing_pipe_vic_has_data,
    pipe_ing_vic_ready,
    ing_min_dat_valid,
    ing_min_dat_flit,
    min_ing_dat_ready,
    ing_ras_err_valid,
    ing_ras_err_event
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_regs.vh"
  `include "sch_hash.vh"

  parameter MIRROR_EN = 1;
  parameter AMO_EN = 1;

  // Channel indices for credits and error holding registers
  localparam CH_REQ = 0;
  localparam CH_SNP = 1;
  localparam CH_RSP = 2;
  localparam CH_DAT = 3;
  localparam CHANNELS = 4;
  localparam ERR_HOLDS = 5;
  localparam HOLD_OVERRUN = 4;
  localparam IN_DEPTH_W = 4;

  // Retry answers must always find room, so new headers stop while fewer
  // than PIPE_REPORT_SLACK entries are free. That covers every header the
  // pipe may still hold or wake and answer with Retry.
  localparam RETRY_ANSWER_DEPTH = 16;
  localparam PIPE_REPORT_SLACK = 8;
  localparam SIDE_ANSWER_DEPTH = 2;

  // Packed answer: {final, opcode, agent, txn, xid, addr, err, node}
  localparam ANS_FIELDS_W = RSP_OPC_W + AGENT_W + TXN_W + XID_W + ADDR_W + RSP_ERR_W + NODE_W;
  localparam ANS_W = 1 + ANS_FIELDS_W;


  input clk;
  input rst_n;
  input [SLICE_W-1:0] strap_slice_id;
  input [SLICE_W-1:0] strap_partner_id;
  input sf_init_done;
  input req_in_valid;
  input [REQ_W-1:0] req_in_flit;
  output req_in_credit;
  input snp_in_valid;
  input [SNP_W-1:0] snp_in_flit;
  output snp_in_credit;
  input rsp_in_valid;
  input [RSP_W-1:0] rsp_in_flit;
  output rsp_in_credit;
  input dat_in_valid;
  input [DAT_W-1:0] dat_in_flit;
  output dat_in_credit;
  output ing_pipe_req_valid;
  output [REQ_W-1:0] ing_pipe_req_flit;
  input pipe_ing_req_ready;
  input pipe_ing_retry_valid;
  input [AGENT_W-1:0] pipe_ing_retry_agent;
  input [TXN_W-1:0] pipe_ing_retry_txn;
  input [ADDR_W-1:0] pipe_ing_retry_addr;
  input pipe_ing_retry_front;
  output ing_trk_rsv_valid;
  output [AGENT_W-1:0] ing_trk_rsv_agent;
  output [TXN_W-1:0] ing_trk_rsv_txn;
  output [ADDR_W-1:0] ing_trk_rsv_addr;
  input trk_ing_rsv_ready;
  input [TRK_W-1:0] trk_ing_rsv_trk;
  output ing_egr_rsp_valid;
  output [RSP_W-1:0] ing_egr_rsp_flit;
  output ing_egr_rsp_final;
  input egr_ing_rsp_ready;
  input egr_ing_close_rsp_valid;
  input [AGENT_W-1:0] egr_ing_close_rsp_agent;
  input egr_ing_close_dat_valid;
  input [AGENT_W-1:0] egr_ing_close_dat_agent;
  input egr_ing_close_snp_valid;
  input [AGENT_W-1:0] egr_ing_close_snp_agent;
  output reg ing_trk_rsp_valid;
  output reg [RSP_W-1:0] ing_trk_rsp_flit;
  output reg ing_mout_rsp_valid;
  output reg [RSP_W-1:0] ing_mout_rsp_flit;
  output ing_min_snp_valid;
  output [SNP_W-1:0] ing_min_snp_flit;
  input min_ing_snp_ready;
  output [XID_W-1:0] ing_trk_xid;
  input [DBUF_W-1:0] trk_ing_buf;
  input trk_ing_buf_ok;
  input [MASK_W-1:0] trk_ing_mask;
  output ing_dbuf_wr_valid;
  output [DBUF_W-1:0] ing_dbuf_wr_line;
  output ing_dbuf_wr_beat;
  output [DATA_W-1:0] ing_dbuf_wr_data;
  output [BEAT_BYTES-1:0] ing_dbuf_wr_be;
  output ing_dbuf_wr_merge;
  output ing_dbuf_wr_poison;
  input dbuf_ing_wr_ready;
  output reg ing_trk_dat_valid;
  output reg [DAT_W-1:0] ing_trk_dat_flit;
  input dbuf_ing_avail;
  output ing_dbuf_alloc;
  input [DBUF_W-1:0] dbuf_ing_line;
  output reg ing_pipe_vic_valid;
  output reg [DAT_W-1:0] ing_pipe_vic_flit;
  output reg [DBUF_W-1:0] ing_pipe_vic_buf;
  output reg ing_pipe_vic_has_data;
  input pipe_ing_vic_ready;
  output ing_min_dat_valid;
  output [DAT_W-1:0] ing_min_dat_flit;
  input min_ing_dat_ready;
  output reg ing_ras_err_valid;
  output reg [ERR_EVENT_W-1:0] ing_ras_err_event;

  genvar gi;
  integer ch;

  wire [NODE_W-1:0] own_node = SLICE_NODE_BASE[NODE_W-1:0] + {{(NODE_W - SLICE_W) {1'b0}}, strap_slice_id};
  wire [NODE_W-1:0] partner_node = SLICE_NODE_BASE[NODE_W-1:0] + {{(NODE_W - SLICE_W) {1'b0}}, strap_partner_id};

  function [ERR_EVENT_W-1:0] err_event;
    input [ERR_CODE_W-1:0] code;
    input [ADDR_W-1:0] addr;
    input [NODE_W-1:0] node;
    input [ERR_ID_W-1:0] id;
    begin
      err_event = {code, addr, node, id};
    end
  endfunction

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

  // ---------------------------------------------------------------------
  // Input registers and receive FIFOs

  reg req_q_valid;
  reg [REQ_W-1:0] req_q_flit;
  reg snp_q_valid;
  reg [SNP_W-1:0] snp_q_flit;
  reg rsp_q_valid;
  reg [RSP_W-1:0] rsp_q_flit;
  reg dat_q_valid;
  reg [DAT_W-1:0] dat_q_flit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q_valid <= 1'b0;
      snp_q_valid <= 1'b0;
      rsp_q_valid <= 1'b0;
      dat_q_valid <= 1'b0;
    end else begin
      req_q_valid <= req_in_valid;
      snp_q_valid <= snp_in_valid;
      rsp_q_valid <= rsp_in_valid;
      dat_q_valid <= dat_in_valid;
    end
  end

  always @(posedge clk) begin
    req_q_flit <= req_in_flit;
    snp_q_flit <= snp_in_flit;
    rsp_q_flit <= rsp_in_flit;
    dat_q_flit <= dat_in_flit;
  end

  wire req_full;
  wire snp_full;
  wire rsp_full;
  wire dat_full;
  wire req_empty;
  wire snp_empty;
  wire rsp_empty;
  wire dat_empty;
  wire req_pop;
  wire snp_pop;
  wire rsp_pop;
  wire dat_pop;
  wire [REQ_W-1:0] req_head;
  wire [SNP_W-1:0] snp_head;
  wire [RSP_W-1:0] rsp_head;
  wire [DAT_W-1:0] dat_head;

  // A request that finds its FIFO empty is offered straight from the input
  // register, so the pipe sees it one cycle after the port (AR latency target)
  wire req_fifo_empty;
  wire [REQ_W-1:0] req_fifo_head;
  wire req_bypass = req_fifo_empty && req_q_valid;

  assign req_empty = req_fifo_empty && !req_q_valid;
  assign req_head  = req_fifo_empty ? req_q_flit : req_fifo_head;

  // Receive FIFO occupancy is not needed, the credits track it
  /* verilator lint_off PINCONNECTEMPTY */
  sch_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_IN_DEPTH)
  ) u_req_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(req_q_valid && !req_full && !(req_bypass && req_pop)),
      .push_data(req_q_flit),
      .pop(req_pop && !req_fifo_empty),
      .pop_data(req_fifo_head),
      .empty(req_fifo_empty),
      .full(req_full),
      .count()
  );

  sch_fifo #(
      .WIDTH(SNP_W),
      .DEPTH(SNP_IN_DEPTH)
  ) u_snp_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(snp_q_valid && !snp_full),
      .push_data(snp_q_flit),
      .pop(snp_pop),
      .pop_data(snp_head),
      .empty(snp_empty),
      .full(snp_full),
      .count()
  );

  sch_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_IN_DEPTH)
  ) u_rsp_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(rsp_q_valid && !rsp_full),
      .push_data(rsp_q_flit),
      .pop(rsp_pop),
      .pop_data(rsp_head),
      .empty(rsp_empty),
      .full(rsp_full),
      .count()
  );

  sch_fifo #(
      .WIDTH(DAT_W),
      .DEPTH(DAT_IN_DEPTH)
  ) u_dat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(dat_q_valid && !dat_full),
      .push_data(dat_q_flit),
      .pop(dat_pop),
      .pop_data(dat_head),
      .empty(dat_empty),
      .full(dat_full),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------
  // Credit return

  reg [IN_DEPTH_W-1:0] credit_owed[0:CHANNELS-1];
  reg [CHANNELS-1:0] credit_pulse;
  wire [CHANNELS-1:0] credit_enable = {2'b11, sf_init_done, sf_init_done};
  wire [CHANNELS-1:0] credit_freed = {dat_pop, rsp_pop, snp_pop, req_pop};
  reg [CHANNELS-1:0] credit_give;

  always @(*) begin
    for (ch = 0; ch < CHANNELS; ch = ch + 1) begin
      credit_give[ch] = credit_enable[ch] && (credit_owed[ch] != {IN_DEPTH_W{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_pulse <= {CHANNELS{1'b0}};
      credit_owed[CH_REQ] <= REQ_IN_DEPTH[IN_DEPTH_W-1:0];
      credit_owed[CH_SNP] <= SNP_IN_DEPTH[IN_DEPTH_W-1:0];
      credit_owed[CH_RSP] <= RSP_IN_DEPTH[IN_DEPTH_W-1:0];
      credit_owed[CH_DAT] <= DAT_IN_DEPTH[IN_DEPTH_W-1:0];
    end else begin
      credit_pulse <= credit_give;
      for (ch = 0; ch < CHANNELS; ch = ch + 1) begin
        credit_owed[ch] <= credit_owed[ch] + {{(IN_DEPTH_W - 1) {1'b0}}, credit_freed[ch]}
            - {{(IN_DEPTH_W - 1) {1'b0}}, credit_give[ch]};
      end
    end
  end

  assign req_in_credit = credit_pulse[CH_REQ];
  assign snp_in_credit = credit_pulse[CH_SNP];
  assign rsp_in_credit = credit_pulse[CH_RSP];
  assign dat_in_credit = credit_pulse[CH_DAT];

  // ---------------------------------------------------------------------
  // Error holding registers, one per channel plus one for overruns

  reg [ERR_HOLDS-1:0] hold_valid;
  reg [ERR_EVENT_W-1:0] hold_event[0:ERR_HOLDS-1];
  reg [ERR_HOLDS-1:0] hold_load;
  reg [ERR_EVENT_W-1:0] hold_new[0:ERR_HOLDS-1];
  wire [ERR_HOLDS-1:0] hold_grant;
  wire retry_list_full;

  // Open requests per agent, read by the limit check
  reg [AGENTS*OPEN_CNT_W-1:0] open_count;
  reg [AGENTS-1:0] open_full;

  // ---------------------------------------------------------------------
  // REQ checks

  wire req_valid = !req_empty;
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

  wire req_is_evict = (req_opc == REQ_CLEAN_EVICT);
  wire req_is_wrio = (req_opc == REQ_WR_IO);
  wire req_is_amo = (req_opc == REQ_AMO);
  wire req_has_amo_op = (req_amo_op != {REQ_AMO_OP_W{1'b0}});
  wire req_has_mask = (req_mask != {MASK_W{1'b0}});
  wire req_has_opa = (req_opa != {WORD_W{1'b0}});
  wire req_has_opb = (req_opb != {WORD_W{1'b0}});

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
  wire [SLICE_W-1:0] req_home = slice_of_line(req_addr[ADDR_W-1:LINE_OFS_W]);
  wire req_hash_bad = (req_home != strap_slice_id);

  // A resend continues a request that is already counted, and CleanEvict is
  // never open, so neither is held to the limit.
  wire req_counted = !req_is_evict && !req_resend;
  wire req_too_many = req_counted && open_full[req_src[AGENT_W-1:0]];

  // The first failing check decides the answer
  reg req_bad;
  reg req_answered;
  reg [RSP_ERR_W-1:0] req_err;
  reg [ERR_CODE_W-1:0] req_code;
  always @(*) begin
    req_bad = 1'b1;
    req_answered = !req_is_evict;
    req_err = RSP_ERR_MALFORMED;
    req_code = ERR_REQ_MALFORMED;
    if (req_src_bad) begin
      req_answered = 1'b0;
    end else if (req_opc_bad || req_fields_bad || req_tgt_bad) begin
      req_err = RSP_ERR_MALFORMED;
    end else if (req_amo_off) begin
      req_err = RSP_ERR_DISABLED;
    end else if (req_align_bad) begin
      req_err = RSP_ERR_MALFORMED;
    end else if (req_hash_bad) begin
      req_err  = RSP_ERR_WRONG_HOME;
      req_code = ERR_REQ_WRONG_SLICE;
    end else if (req_too_many) begin
      req_err  = RSP_ERR_TOO_MANY;
      req_code = ERR_REQ_TOO_MANY;
    end else begin
      req_bad = 1'b0;
      req_answered = 1'b0;
    end
  end

  wire check_answer_full;
  wire [4:0] retry_answer_count;
  wire req_pipe_room = (retry_answer_count <= (RETRY_ANSWER_DEPTH - PIPE_REPORT_SLACK));
  // Once offered, a header stays offered until the pipe takes it
  reg req_offered;
  assign ing_pipe_req_valid = req_valid && !req_bad && (req_pipe_room || req_offered);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_offered <= 1'b0;
    end else begin
      req_offered <= ing_pipe_req_valid && !pipe_ing_req_ready;
    end
  end

  assign ing_pipe_req_flit = req_head;
  wire req_drop = req_valid && req_bad && !hold_valid[CH_REQ]
      && !(req_answered && check_answer_full);
  assign req_pop = (ing_pipe_req_valid && pipe_ing_req_ready) || req_drop;

  wire [NODE_W-1:0] req_home_node = SLICE_NODE_BASE[NODE_W-1:0] + {{(NODE_W - SLICE_W) {1'b0}}, req_home};
  // An answer to a resend closes the request that the resend continues
  wire [ANS_W-1:0] check_answer = {
    req_resend,
    RSP_ERR_RESP,
    req_src[AGENT_W-1:0],
    req_txn,
    {XID_W{1'b0}},
    req_addr,
    req_err,
    (req_err == RSP_ERR_WRONG_HOME) ? req_home_node : {NODE_W{1'b0}}
  };

  // ---------------------------------------------------------------------
  // SNP in: mirror records from the partner

  wire snp_valid = !snp_empty;
  wire [SNP_OPC_W-1:0] snp_opc = snp_head[SNP_OPC_LSB+:SNP_OPC_W];
  wire [NODE_W-1:0] snp_src = snp_head[SNP_SRC_LSB+:NODE_W];
  wire [NODE_W-1:0] snp_tgt = snp_head[SNP_TGT_LSB+:NODE_W];
  wire snp_good = (MIRROR_EN != 0) && (snp_opc >= REC_INV) && (snp_opc <= REC_HANDOVER)
      && (snp_src == partner_node) && (snp_tgt == own_node);
  assign ing_min_snp_valid = snp_valid && snp_good;
  assign ing_min_snp_flit  = snp_head;
  wire snp_drop = snp_valid && !snp_good && !hold_valid[CH_SNP];
  assign snp_pop = (ing_min_snp_valid && min_ing_snp_ready) || snp_drop;

  // ---------------------------------------------------------------------
  // RSP in: acks to the trackers, mirror acks to the mirror sender

  wire rsp_valid = !rsp_empty;
  wire [RSP_OPC_W-1:0] rsp_opc = rsp_head[RSP_OPC_LSB+:RSP_OPC_W];
  wire [NODE_W-1:0] rsp_src = rsp_head[RSP_SRC_LSB+:NODE_W];
  wire [NODE_W-1:0] rsp_tgt = rsp_head[RSP_TGT_LSB+:NODE_W];
  wire [XID_W-1:0] rsp_xid = rsp_head[RSP_XID_LSB+:XID_W];
  wire [ADDR_W-1:0] rsp_addr = rsp_head[RSP_ADDR_LSB+:ADDR_W];
  wire rsp_from_agent = (rsp_src < AGENTS[NODE_W-1:0]);
  wire rsp_from_partner = (MIRROR_EN != 0) && (rsp_src == partner_node);
  wire rsp_tgt_ok = (rsp_tgt == own_node);
  wire rsp_snoop_ack = ((rsp_opc == RSP_INV_ACK) || (rsp_opc == RSP_DGD_ACK)) && rsp_from_agent
      && (rsp_xid < XIDS[XID_W-1:0]);
  wire rsp_comp_ack = (rsp_opc == RSP_COMP_ACK) && rsp_from_agent
      && (rsp_xid < TRACKERS[XID_W-1:0]);
  wire rsp_mirror_ack = (rsp_opc == RSP_MIRROR_ACK) && rsp_from_partner;
  wire rsp_fill_fail = (rsp_opc == RSP_FILL_FAIL) && rsp_from_partner
      && (rsp_xid < TRACKERS[XID_W-1:0]);
  wire rsp_to_trk = rsp_tgt_ok && (rsp_snoop_ack || rsp_comp_ack || rsp_fill_fail);
  wire rsp_to_mout = rsp_tgt_ok && (rsp_mirror_ack || rsp_fill_fail);
  wire rsp_bad = !rsp_to_trk && !rsp_to_mout;
  wire rsp_logs = rsp_bad || (rsp_tgt_ok && rsp_fill_fail);
  assign rsp_pop = rsp_valid && !(rsp_logs && hold_valid[CH_RSP]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_trk_rsp_valid  <= 1'b0;
      ing_mout_rsp_valid <= 1'b0;
    end else begin
      ing_trk_rsp_valid  <= rsp_pop && rsp_to_trk;
      ing_mout_rsp_valid <= rsp_pop && rsp_to_mout;
    end
  end

  always @(posedge clk) begin
    ing_trk_rsp_flit  <= rsp_head;
    ing_mout_rsp_flit <= rsp_head;
  end

  // ---------------------------------------------------------------------
  // DAT in

  wire dat_valid = !dat_empty;
  wire [DAT_OPC_W-1:0] dat_opc = dat_head[DAT_OPC_LSB+:DAT_OPC_W];
  wire [NODE_W-1:0] dat_src = dat_head[DAT_SRC_LSB+:NODE_W];
  wire [NODE_W-1:0] dat_tgt = dat_head[DAT_TGT_LSB+:NODE_W];
  wire [XID_W-1:0] dat_xid = dat_head[DAT_XID_LSB+:XID_W];
  wire [ADDR_W-1:0] dat_addr = dat_head[DAT_ADDR_LSB+:ADDR_W];
  wire dat_beat = dat_head[DAT_BEAT_LSB];
  wire dat_hdr_only = dat_head[DAT_HDR_ONLY_LSB];
  wire [SLICE_W-1:0] dat_slice = slice_of_line(dat_addr[ADDR_W-1:LINE_OFS_W]);
  wire dat_home = (dat_slice == strap_slice_id);
  wire dat_mirror = (MIRROR_EN != 0) && !dat_home && (dat_slice == strap_partner_id);
  wire dat_tgt_ok = (dat_tgt == own_node);
  wire dat_from_agent = (dat_src < AGENTS[NODE_W-1:0]);
  wire dat_from_partner = (MIRROR_EN != 0) && (dat_src == partner_node);
  wire [AGENT_W-1:0] dat_agent = dat_src[AGENT_W-1:0];

  // Per source: beat 0 taken and beat 1 awaited, and the victim's line
  reg [AGENTS-1:0] dat_mid;
  reg dat_mid_partner;
  reg [AGENTS-1:0] vic_alloc;
  reg [DBUF_W-1:0] vic_line[0:AGENTS-1];

  wire dat_in_msg = dat_from_agent ? dat_mid[dat_agent] : dat_mid_partner;
  wire dat_order_ok = dat_hdr_only ? (!dat_beat && !dat_in_msg) : (dat_beat == dat_in_msg);

  wire dat_owner_wb = ((dat_opc == DAT_INV_WB) || (dat_opc == DAT_DGD_WB)) && dat_from_agent
      && (dat_xid < XIDS[XID_W-1:0]);
  wire dat_io_wr = (dat_opc == DAT_IO_WR_DATA) && dat_from_agent && !dat_hdr_only
      && (dat_xid < TRACKERS[XID_W-1:0]);
  wire dat_recovery = (dat_opc == DAT_RECOVERY_DATA) && dat_from_partner && !dat_hdr_only
      && (dat_xid < TRACKERS[XID_W-1:0]);
  wire dat_to_trk = dat_home && dat_tgt_ok && dat_order_ok && trk_ing_buf_ok
      && (dat_owner_wb || dat_io_wr || dat_recovery);
  wire dat_victim = dat_home && dat_tgt_ok && dat_order_ok && (dat_opc == DAT_VICTIM_WB)
      && dat_from_agent;
  wire dat_copy = dat_mirror && dat_tgt_ok && ((dat_from_agent && ((dat_opc == DAT_VICTIM_WB)
      || (dat_opc == DAT_INV_WB) || (dat_opc == DAT_DGD_WB))) || (dat_from_partner
      && (dat_opc == DAT_HOME_DATA)));
  wire dat_bad = !dat_to_trk && !dat_victim && !dat_copy;

  wire vic_out_free = !ing_pipe_vic_valid;
  wire vic_has_line = vic_alloc[dat_agent];
  wire vic_data = dat_victim && !dat_hdr_only;

  assign ing_trk_xid = dat_xid;
  assign ing_dbuf_alloc = dat_valid && vic_data && !dat_beat && !vic_has_line && dbuf_ing_avail;
  assign ing_dbuf_wr_valid = dat_valid && ((dat_to_trk && !dat_hdr_only) || (vic_data && vic_has_line
      && (!dat_beat || vic_out_free)));
  assign ing_dbuf_wr_line = dat_victim ? vic_line[dat_agent] : trk_ing_buf;
  assign ing_dbuf_wr_beat = dat_beat;
  assign ing_dbuf_wr_data = dat_head[DAT_DATA_LSB+:DATA_W];
  assign ing_dbuf_wr_be = (dat_io_wr && dat_to_trk) ? trk_ing_mask[dat_beat*BEAT_BYTES+:BEAT_BYTES] :
      {BEAT_BYTES{1'b1}};
  assign ing_dbuf_wr_merge = dat_owner_wb;
  assign ing_dbuf_wr_poison = dat_head[DAT_POISON_LSB];

  assign ing_min_dat_valid = dat_valid && dat_copy;
  assign ing_min_dat_flit = dat_head;

  wire dat_written = ing_dbuf_wr_valid && dbuf_ing_wr_ready;
  wire dat_trk_header = dat_valid && dat_to_trk && dat_hdr_only;
  wire dat_vic_header = dat_valid && dat_victim && dat_hdr_only && vic_out_free;
  wire dat_drop = dat_valid && dat_bad && !hold_valid[CH_DAT];
  assign dat_pop = dat_written || dat_trk_header || dat_vic_header || dat_drop
      || (ing_min_dat_valid && min_ing_dat_ready);

  wire dat_last = dat_trk_header || (dat_written && dat_to_trk && dat_beat);
  wire vic_present = dat_vic_header || (dat_written && dat_victim && dat_beat);

  wire [DAT_W-1:0] dat_header = {{DATA_W{1'b0}}, dat_head[DAT_DATA_LSB-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_mid <= {AGENTS{1'b0}};
      dat_mid_partner <= 1'b0;
      vic_alloc <= {AGENTS{1'b0}};
      ing_trk_dat_valid <= 1'b0;
      ing_pipe_vic_valid <= 1'b0;
    end else begin
      if (dat_written) begin
        if (dat_from_agent) begin
          dat_mid[dat_agent] <= !dat_beat;
        end else begin
          dat_mid_partner <= !dat_beat;
        end
      end
      if (ing_dbuf_alloc) begin
        vic_alloc[dat_agent] <= 1'b1;
      end else if (dat_written && dat_victim && dat_beat) begin
        vic_alloc[dat_agent] <= 1'b0;
      end
      ing_trk_dat_valid <= dat_last;
      if (vic_present) begin
        ing_pipe_vic_valid <= 1'b1;
      end else if (pipe_ing_vic_ready) begin
        ing_pipe_vic_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_dbuf_alloc) begin
      vic_line[dat_agent] <= dbuf_ing_line;
    end
    if (dat_last) begin
      ing_trk_dat_flit <= dat_header;
    end
    if (vic_present) begin
      ing_pipe_vic_flit <= dat_header;
      ing_pipe_vic_buf <= dat_hdr_only ? {DBUF_W{1'b0}} : vic_line[dat_agent];
      ing_pipe_vic_has_data <= !dat_hdr_only;
    end
  end

  // ---------------------------------------------------------------------
  // Retry list and answers

  wire grant_answer_full;
  // Read only by the bound checker, which proves the report never finds it full
  /* verilator lint_off UNUSEDSIGNAL */
  wire retry_answer_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rsv_taken = ing_trk_rsv_valid && trk_ing_rsv_ready;

  sch_ingress_retry u_retry (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_ing_retry_valid(pipe_ing_retry_valid),
      .pipe_ing_retry_agent(pipe_ing_retry_agent),
      .pipe_ing_retry_txn(pipe_ing_retry_txn),
      .pipe_ing_retry_addr(pipe_ing_retry_addr),
      .pipe_ing_retry_front(pipe_ing_retry_front),
      .retry_list_full(retry_list_full),
      .grant_room(!grant_answer_full),
      .ing_trk_rsv_valid(ing_trk_rsv_valid),
      .ing_trk_rsv_agent(ing_trk_rsv_agent),
      .ing_trk_rsv_txn(ing_trk_rsv_txn),
      .ing_trk_rsv_addr(ing_trk_rsv_addr),
      .trk_ing_rsv_ready(trk_ing_rsv_ready)
  );

  wire [ANS_W-1:0] retry_answer = {
    retry_list_full,
    retry_list_full ? RSP_ERR_RESP : RSP_RETRY,
    pipe_ing_retry_agent,
    pipe_ing_retry_txn,
    {XID_W{1'b0}},
    pipe_ing_retry_addr,
    retry_list_full ? RSP_ERR_TOO_MANY : RSP_ERR_NONE,
    {NODE_W{1'b0}}
  };
  wire [ANS_W-1:0] grant_answer = {
    1'b0,
    RSP_RETRY_GRANT,
    ing_trk_rsv_agent,
    ing_trk_rsv_txn,
    {1'b0, trk_ing_rsv_trk},
    ing_trk_rsv_addr,
    RSP_ERR_NONE,
    {NODE_W{1'b0}}
  };

  localparam ANSWER_QUEUES = 3;
  wire [ANSWER_QUEUES-1:0] answer_empty;
  wire [ANSWER_QUEUES-1:0] answer_grant;
  wire [ANSWER_QUEUES-1:0] answer_pop;
  wire [ANS_W-1:0] answer_head[0:ANSWER_QUEUES-1];
  wire answer_valid = !(&answer_empty);

  sch_fifo #(
      .WIDTH(ANS_W),
      .DEPTH(RETRY_ANSWER_DEPTH)
  ) u_retry_answers (
      .clk(clk),
      .rst_n(rst_n),
      .push(pipe_ing_retry_valid),
      .push_data(retry_answer),
      .pop(answer_pop[0]),
      .pop_data(answer_head[0]),
      .empty(answer_empty[0]),
      .full(retry_answer_full),
      .count(retry_answer_count)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  sch_fifo #(
      .WIDTH(ANS_W),
      .DEPTH(SIDE_ANSWER_DEPTH)
  ) u_grant_answers (
      .clk(clk),
      .rst_n(rst_n),
      .push(rsv_taken),
      .push_data(grant_answer),
      .pop(answer_pop[1]),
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
      .push(req_drop && req_answered),
      .push_data(check_answer),
      .pop(answer_pop[2]),
      .pop_data(answer_head[2]),
      .empty(answer_empty[2]),
      .full(check_answer_full),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A RetryGrant waits while any Retry is queued. A resend that is retried
  // again is granted at once from the head of its list, and its agent must see
  // the new Retry before that RetryGrant.
  wire [ANSWER_QUEUES-1:0] answer_request = {
    !answer_empty[2], !answer_empty[1] && answer_empty[0], !answer_empty[0]
  };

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
  assign ing_egr_rsp_valid = answer_valid;
  assign ing_egr_rsp_flit  = answer_flit(answer_selected[ANS_FIELDS_W-1:0], own_node);
  assign ing_egr_rsp_final = answer_selected[ANS_W-1];
  generate
    for (gi = 0; gi < ANSWER_QUEUES; gi = gi + 1) begin : g_answer_pop
      assign answer_pop[gi] = answer_grant[gi] && egr_ing_rsp_ready;
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Open request counts

  // Up for a new request taken by the pipe, down for every final answer that
  // egress reports. Up to three answers (RSP, DAT and a forward on SNP) close in one cycle.
  wire open_up = ing_pipe_req_valid && pipe_ing_req_ready && req_counted;
  wire [AGENT_W-1:0] open_up_agent = req_src[AGENT_W-1:0];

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
      open_sum = {1'b0, open_old}
          + {{OPEN_CNT_W{1'b0}}, open_up && (open_up_agent == k[AGENT_W-1:0])};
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

  // ---------------------------------------------------------------------
  // Error events

  wire req_overrun = req_q_valid && req_full;
  wire snp_overrun = snp_q_valid && snp_full;
  wire rsp_overrun = rsp_q_valid && rsp_full;
  wire dat_overrun = dat_q_valid && dat_full;

  always @(*) begin
    hold_load = {ERR_HOLDS{1'b0}};
    for (ch = 0; ch < ERR_HOLDS; ch = ch + 1) begin
      hold_new[ch] = {ERR_EVENT_W{1'b0}};
    end

    hold_load[CH_REQ] = req_drop;
    hold_new[CH_REQ] =
        err_event(req_code, req_addr, req_src, {{(ERR_ID_W - REQ_OPC_W) {1'b0}}, req_opc});
    hold_load[CH_SNP] = snp_drop;
    hold_new[CH_SNP] = err_event(
      ERR_SNP_UNEXPECTED,
      snp_head[SNP_ADDR_LSB+:ADDR_W],
      snp_src,
      {
        {(ERR_ID_W - SNP_OPC_W) {1'b0}}, snp_opc
      }
    );
    hold_load[CH_RSP] = rsp_pop && rsp_logs;
    hold_new[CH_RSP] = rsp_bad ? err_event(ERR_RSP_UNEXPECTED, rsp_addr, rsp_src,
                                           {{(ERR_ID_W - RSP_OPC_W) {1'b0}}, rsp_opc}) :
        err_event(ERR_MIRROR_FILL_FAIL, rsp_addr, rsp_src, {{(ERR_ID_W - XID_W) {1'b0}}, rsp_xid});
    hold_load[CH_DAT] = dat_drop;
    hold_new[CH_DAT] = err_event(ERR_DAT_UNEXPECTED, dat_addr, dat_src,
                                 {{(ERR_ID_W - DAT_OPC_W) {1'b0}}, dat_opc});

    // A flit without a credit is dropped, and logged when the overrun holding
    // register is free.
    hold_load[HOLD_OVERRUN] = !hold_valid[HOLD_OVERRUN] &&
        (req_overrun || snp_overrun || rsp_overrun || dat_overrun);
    if (req_overrun) begin
      hold_new[HOLD_OVERRUN] = err_event(
        ERR_REQ_MALFORMED,
        req_q_flit[REQ_ADDR_LSB+:ADDR_W],
        req_q_flit[REQ_SRC_LSB+:NODE_W],
        {
          {(ERR_ID_W - REQ_OPC_W) {1'b0}}, req_q_flit[REQ_OPC_LSB+:REQ_OPC_W]
        }
      );
    end else if (snp_overrun) begin
      hold_new[HOLD_OVERRUN] = err_event(
        ERR_SNP_UNEXPECTED,
        snp_q_flit[SNP_ADDR_LSB+:ADDR_W],
        snp_q_flit[SNP_SRC_LSB+:NODE_W],
        {
          {(ERR_ID_W - SNP_OPC_W) {1'b0}}, snp_q_flit[SNP_OPC_LSB+:SNP_OPC_W]
        }
      );
    end else if (rsp_overrun) begin
      hold_new[HOLD_OVERRUN] = err_event(
        ERR_RSP_UNEXPECTED,
        rsp_q_flit[RSP_ADDR_LSB+:ADDR_W],
        rsp_q_flit[RSP_SRC_LSB+:NODE_W],
        {
          {(ERR_ID_W - RSP_OPC_W) {1'b0}}, rsp_q_flit[RSP_OPC_LSB+:RSP_OPC_W]
        }
      );
    end else begin
      hold_new[HOLD_OVERRUN] = err_event(
        ERR_DAT_UNEXPECTED,
        dat_q_flit[DAT_ADDR_LSB+:ADDR_W],
        dat_q_flit[DAT_SRC_LSB+:NODE_W],
        {
          {(ERR_ID_W - DAT_OPC_W) {1'b0}}, dat_q_flit[DAT_OPC_LSB+:DAT_OPC_W]
        }
      );
    end
  end

  // The list overflow comes from the pipe report, which can not wait, so it
  // goes out ahead of the channel events.
  wire hold_advance = !retry_list_full && (|hold_valid);

  sch_rr_arb #(
      .N(ERR_HOLDS)
  ) u_err_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(hold_valid),
      .advance(hold_advance),
      .grant(hold_grant)
  );

  reg [ERR_EVENT_W-1:0] hold_selected;
  always @(*) begin
    hold_selected = {ERR_EVENT_W{1'b0}};
    for (ch = 0; ch < ERR_HOLDS; ch = ch + 1) begin
      if (hold_grant[ch]) begin
        hold_selected = hold_event[ch];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= {ERR_HOLDS{1'b0}};
      ing_ras_err_valid <= 1'b0;
    end else begin
      for (ch = 0; ch < ERR_HOLDS; ch = ch + 1) begin
        if (hold_load[ch]) begin
          hold_valid[ch] <= 1'b1;
        end else if (hold_advance && hold_grant[ch]) begin
          hold_valid[ch] <= 1'b0;
        end
      end
      ing_ras_err_valid <= retry_list_full || hold_advance;
    end
  end

  always @(posedge clk) begin
    for (ch = 0; ch < ERR_HOLDS; ch = ch + 1) begin
      if (hold_load[ch]) begin
        hold_event[ch] <= hold_new[ch];
      end
    end
    if (retry_list_full) begin
      ing_ras_err_event <= err_event(ERR_REQ_TOO_MANY, pipe_ing_retry_addr,
                                     {1'b0, pipe_ing_retry_agent}, pipe_ing_retry_txn);
    end else begin
      ing_ras_err_event <= hold_selected;
    end
  end

endmodule
