// Fabric receivers of the slice. Each channel registers its flits into an 8-entry FIFO and
// returns a credit for every entry it frees. The heads are checked and routed: requests to the
// pipe or the retry list, acks to the trackers, data into the data buffer and records to the
// mirror role. A bad flit is logged and dropped, and a bad request is answered.

module sch_ingress (
    clk,
    rst_n,
    strap_slice_id,
    strap_partner_id,
    sf_init_done,
    fo_draining,
    fo_handed_over,
    min_promoted,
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
    ing_trk_rsv_valid,
    ing_trk_rsv_agent,
    ing_trk_rsv_txn,
    ing_trk_rsv_addr,
    ing_trk_rsv_replay,
    ing_trk_rsv_release,
    ing_trk_rsv_release_trk,
    trk_ing_rsv_ready,
    trk_ing_rsv_trk,
    trk_ing_rsv_live,
    trk_ing_rsv_live_agent,
    trk_ing_rsv_live_txn,
    pipe_ing_credit_ok,
    pipe_ing_park_spare,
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
    ing_rsp_wb_open,
    ing_wb_valid,
    ing_wb_src,
    ing_wb_xid,
    ing_mout_rsp_valid,
    ing_mout_rsp_flit,
    ing_min_snp_valid,
    ing_min_snp_flit,
    min_ing_snp_ready,
    ing_trk_xid,
    ing_trk_src,
    ing_trk_opcode,
    ing_trk_beat,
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
    ing_dbuf_want,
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

  parameter MIRROR_EN = 1;
  parameter AMO_EN = 1;

  // Channel indices for credits and error holding registers
  localparam CH_REQ = 0;
  localparam CH_SNP = 1;
  localparam CH_RSP = 2;
  localparam CH_DAT = 3;
  localparam CHANNELS = 4;
  localparam ERR_HOLDS = 6;
  localparam HOLD_OVERRUN = 4;
  localparam HOLD_LIST = 5;
  localparam IN_DEPTH_W = 4;



  input clk;
  input rst_n;
  input [SLICE_W-1:0] strap_slice_id;
  input [SLICE_W-1:0] strap_partner_id;
  input sf_init_done;
  input fo_draining;
  input fo_handed_over;
  input min_promoted;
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
  output ing_trk_rsv_valid;
  output [AGENT_W-1:0] ing_trk_rsv_agent;
  output [TXN_W-1:0] ing_trk_rsv_txn;
  output [ADDR_W-1:0] ing_trk_rsv_addr;
  output ing_trk_rsv_replay;
  output ing_trk_rsv_release;
  output [TRK_W-1:0] ing_trk_rsv_release_trk;
  input trk_ing_rsv_ready;
  input [TRK_W-1:0] trk_ing_rsv_trk;
  input trk_ing_rsv_live;
  input [AGENT_W-1:0] trk_ing_rsv_live_agent;
  input [TXN_W-1:0] trk_ing_rsv_live_txn;
  input pipe_ing_credit_ok;
  input pipe_ing_park_spare;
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
  output ing_rsp_wb_open;
  output ing_wb_valid;
  output [AGENT_W-1:0] ing_wb_src;
  output [XID_W-1:0] ing_wb_xid;
  output reg ing_mout_rsp_valid;
  output reg [RSP_W-1:0] ing_mout_rsp_flit;
  output ing_min_snp_valid;
  output [SNP_W-1:0] ing_min_snp_flit;
  input min_ing_snp_ready;
  output [XID_W-1:0] ing_trk_xid;
  output [AGENT_W-1:0] ing_trk_src;
  output [DAT_OPC_W-1:0] ing_trk_opcode;
  output ing_trk_beat;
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
  output ing_trk_dat_valid;
  output [DAT_W-1:0] ing_trk_dat_flit;
  input dbuf_ing_avail;
  output ing_dbuf_want;
  output ing_dbuf_alloc;
  input [DBUF_W-1:0] dbuf_ing_line;
  output ing_pipe_vic_valid;
  output [DAT_W-1:0] ing_pipe_vic_flit;
  output [DBUF_W-1:0] ing_pipe_vic_buf;
  output ing_pipe_vic_has_data;
  input pipe_ing_vic_ready;
  output ing_min_dat_valid;
  output [DAT_W-1:0] ing_min_dat_flit;
  input min_ing_dat_ready;
  output reg ing_ras_err_valid;
  output reg [ERR_EVENT_W-1:0] ing_ras_err_event;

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
  wire refuse_overflow;

  // ---------------------------------------------------------------------
  // Refusals from S4

  // A refusal is registered before it reaches the list and its answer, which keeps the S4
  // decision off the list's pick and RAM address.
  reg refuse_valid;
  reg [AGENT_W-1:0] refuse_agent;
  reg [TXN_W-1:0] refuse_txn;
  reg [ADDR_W-1:0] refuse_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_valid <= 1'b0;
    end else begin
      refuse_valid <= pipe_ing_retry_valid;
    end
  end

  always @(posedge clk) begin
    refuse_agent <= pipe_ing_retry_agent;
    refuse_txn   <= pipe_ing_retry_txn;
    refuse_addr  <= pipe_ing_retry_addr;
  end

  // ---------------------------------------------------------------------
  // REQ in

  wire req_drop;
  wire req_hold;
  wire replay_valid;
  wire [REQ_W-1:0] replay_flit;
  wire replay_taken;
  wire check_valid;
  wire check_final;
  wire [RSP_ERR_W-1:0] check_err;
  wire [NODE_W-1:0] check_node;
  wire check_full;
  wire [ERR_CODE_W-1:0] req_code;
  wire refuse_room;
  wire list_busy;
  wire [AGENTS-1:0] list_full;

  wire [REQ_OPC_W-1:0] req_opc = req_head[REQ_OPC_LSB+:REQ_OPC_W];
  wire [NODE_W-1:0] req_src = req_head[REQ_SRC_LSB+:NODE_W];
  wire [TXN_W-1:0] req_txn = req_head[REQ_TXN_LSB+:TXN_W];
  wire [ADDR_W-1:0] req_addr = req_head[REQ_ADDR_LSB+:ADDR_W];

  wire hold_partner;
  wire release_busy;
  wire drain_valid;
  wire drain_front;
  wire drain_room;
  wire [AGENTS-1:0] list_held;
  wire head_release;
  wire [TRK_W-1:0] head_release_trk;
  wire replay_release;
  wire [TRK_W-1:0] replay_release_trk;

  sch_ingress_req #(
      .MIRROR_EN(MIRROR_EN),
      .AMO_EN(AMO_EN)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_id(strap_slice_id),
      .strap_partner_id(strap_partner_id),
      .own_node(own_node),
      .partner_node(partner_node),
      .fo_draining(fo_draining),
      .fo_handed_over(fo_handed_over),
      .min_promoted(min_promoted),
      .req_valid(!req_empty),
      .req_head(req_head),
      .req_pop(req_pop),
      .req_drop(req_drop),
      .hold_busy(hold_valid[CH_REQ]),
      .check_full(check_full),
      .refuse_room(refuse_room),
      .refuse_valid(refuse_valid),
      .list_busy(list_busy),
      .list_full(list_full),
      .hold_valid(req_hold),
      .hold_partner(hold_partner),
      .drain_valid(drain_valid),
      .drain_front(drain_front),
      .drain_room(drain_room),
      .list_held(list_held),
      .release_valid(head_release),
      .release_trk(head_release_trk),
      .release_busy(release_busy),
      .replay_valid(replay_valid),
      .replay_flit(replay_flit),
      .replay_taken(replay_taken),
      .pipe_ing_credit_ok(pipe_ing_credit_ok),
      .trk_ing_rsv_live(trk_ing_rsv_live),
      .trk_ing_rsv_live_agent(trk_ing_rsv_live_agent),
      .trk_ing_rsv_live_txn(trk_ing_rsv_live_txn),
      .ing_pipe_req_valid(ing_pipe_req_valid),
      .ing_pipe_req_flit(ing_pipe_req_flit),
      .pipe_ing_req_ready(pipe_ing_req_ready),
      .check_valid(check_valid),
      .check_final(check_final),
      .check_err(check_err),
      .check_node(check_node),
      .req_code(req_code),
      .egr_ing_close_rsp_valid(egr_ing_close_rsp_valid),
      .egr_ing_close_rsp_agent(egr_ing_close_rsp_agent),
      .egr_ing_close_dat_valid(egr_ing_close_dat_valid),
      .egr_ing_close_dat_agent(egr_ing_close_dat_agent),
      .egr_ing_close_snp_valid(egr_ing_close_snp_valid),
      .egr_ing_close_snp_agent(egr_ing_close_snp_agent)
  );

  // ---------------------------------------------------------------------
  // Retry list and answers

  wire grant_valid;
  wire grant_room;
  wire list_answer_valid;
  wire [RSP_ERR_W-1:0] list_answer_err;
  wire [NODE_W-1:0] list_answer_node;
  wire [AGENT_W-1:0] list_answer_agent;
  wire [TXN_W-1:0] list_answer_txn;
  wire [ADDR_W-1:0] list_answer_addr;
  wire list_answer_room;
  wire reject_valid;
  wire [REQ_OPC_W-1:0] reject_opc;
  wire grant_queued;
  wire [AGENT_W-1:0] grant_queued_agent;
  wire [TXN_W-1:0] grant_queued_txn;
  wire [ADDR_W-1:0] grant_queued_addr;
  wire [TRK_W-1:0] grant_queued_trk;
  wire grant_cut;
  // Read only by the bound checker, which proves the refusals never find it full
  /* verilator lint_off UNUSEDSIGNAL */
  wire refuse_full;
  /* verilator lint_on UNUSEDSIGNAL */

  sch_ingress_retry #(
      .AMO_EN(AMO_EN)
  ) u_retry (
      .clk(clk),
      .rst_n(rst_n),
      .partner_node(partner_node),
      .fo_draining(fo_draining && (MIRROR_EN != 0)),
      .fo_handed_over(fo_handed_over && (MIRROR_EN != 0)),
      .min_promoted(min_promoted && (MIRROR_EN != 0)),
      .hold_valid(req_hold),
      .hold_flit(req_head),
      .hold_partner(hold_partner),
      .drain_valid(drain_valid),
      .drain_front(drain_front),
      .drain_room(drain_room),
      .list_held(list_held),
      .refuse_valid(refuse_valid),
      .refuse_agent(refuse_agent),
      .refuse_txn(refuse_txn),
      .refuse_addr(refuse_addr),
      .refuse_overflow(refuse_overflow),
      .list_busy(list_busy),
      .list_full(list_full),
      .grant_room(grant_room),
      .park_spare(pipe_ing_park_spare),
      .grant_valid(grant_valid),
      .grant_queued(grant_queued),
      .grant_queued_agent(grant_queued_agent),
      .grant_queued_txn(grant_queued_txn),
      .grant_queued_addr(grant_queued_addr),
      .grant_queued_trk(grant_queued_trk),
      .grant_cut(grant_cut),
      .answer_room(list_answer_room),
      .answer_valid(list_answer_valid),
      .answer_err(list_answer_err),
      .answer_node(list_answer_node),
      .answer_agent(list_answer_agent),
      .answer_txn(list_answer_txn),
      .answer_addr(list_answer_addr),
      .reject_log_busy(hold_valid[HOLD_LIST]),
      .reject_valid(reject_valid),
      .reject_opc(reject_opc),
      .release_valid(replay_release),
      .release_trk(replay_release_trk),
      .release_busy(release_busy),
      .ing_trk_rsv_valid(ing_trk_rsv_valid),
      .ing_trk_rsv_agent(ing_trk_rsv_agent),
      .ing_trk_rsv_txn(ing_trk_rsv_txn),
      .ing_trk_rsv_addr(ing_trk_rsv_addr),
      .ing_trk_rsv_replay(ing_trk_rsv_replay),
      .trk_ing_rsv_ready(trk_ing_rsv_ready),
      .trk_ing_rsv_trk(trk_ing_rsv_trk),
      .replay_valid(replay_valid),
      .replay_flit(replay_flit),
      .replay_taken(replay_taken)
  );

  sch_ingress_answer u_answer (
      .clk(clk),
      .rst_n(rst_n),
      .own_node(own_node),
      .list_answer_valid(list_answer_valid),
      .list_answer_err(list_answer_err),
      .list_answer_node(list_answer_node),
      .list_answer_agent(list_answer_agent),
      .list_answer_txn(list_answer_txn),
      .list_answer_addr(list_answer_addr),
      .list_answer_room(list_answer_room),
      .refuse_room(refuse_room),
      .refuse_full(refuse_full),
      .grant_valid(grant_valid),
      .grant_agent(ing_trk_rsv_agent),
      .grant_txn(ing_trk_rsv_txn),
      .grant_addr(ing_trk_rsv_addr),
      .grant_trk(trk_ing_rsv_trk),
      .grant_room(grant_room),
      .grant_hold(fo_draining && (MIRROR_EN != 0)),
      .grant_queued(grant_queued),
      .grant_queued_agent(grant_queued_agent),
      .grant_queued_txn(grant_queued_txn),
      .grant_queued_addr(grant_queued_addr),
      .grant_queued_trk(grant_queued_trk),
      .grant_cut(grant_cut),
      .check_valid(check_valid),
      .check_final(check_final),
      .check_agent(req_src[AGENT_W-1:0]),
      .check_txn(req_txn),
      .check_addr(req_addr),
      .check_err(check_err),
      .check_node(check_node),
      .check_full(check_full),
      .ing_egr_rsp_valid(ing_egr_rsp_valid),
      .ing_egr_rsp_flit(ing_egr_rsp_flit),
      .ing_egr_rsp_final(ing_egr_rsp_final),
      .egr_ing_rsp_ready(egr_ing_rsp_ready)
  );

  // Reservations given back by ingress, never two in one cycle: a resend at the REQ head waits
  // while the list gives one back
  assign ing_trk_rsv_release = head_release || replay_release;
  assign ing_trk_rsv_release_trk = replay_release ? replay_release_trk : head_release_trk;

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
  wire rsp_mirror_ack = ((rsp_opc == RSP_MIRROR_ACK) || (rsp_opc == RSP_HANDOVER_REFUSED))
      && rsp_from_partner;
  wire rsp_fill_fail = (rsp_opc == RSP_FILL_FAIL) && rsp_from_partner
      && (rsp_xid < TRACKERS[XID_W-1:0]);
  wire rsp_to_trk = rsp_tgt_ok && (rsp_snoop_ack || rsp_comp_ack || rsp_fill_fail);
  wire rsp_to_mout = rsp_tgt_ok && rsp_mirror_ack;
  wire rsp_bad = !rsp_to_trk && !rsp_to_mout;
  assign rsp_pop = rsp_valid && !(rsp_bad && hold_valid[CH_RSP]);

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

  wire dat_drop;
  wire [DAT_OPC_W-1:0] dat_opc = dat_head[DAT_OPC_LSB+:DAT_OPC_W];
  wire [NODE_W-1:0] dat_src = dat_head[DAT_SRC_LSB+:NODE_W];
  wire [ADDR_W-1:0] dat_addr = dat_head[DAT_ADDR_LSB+:ADDR_W];

  sch_ingress_dat #(
      .MIRROR_EN(MIRROR_EN)
  ) u_dat (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_id(strap_slice_id),
      .strap_partner_id(strap_partner_id),
      .min_promoted(min_promoted),
      .own_node(own_node),
      .partner_node(partner_node),
      .dat_valid(!dat_empty),
      .dat_head(dat_head),
      .dat_pop(dat_pop),
      .dat_drop(dat_drop),
      .hold_busy(hold_valid[CH_DAT]),
      .ing_trk_xid(ing_trk_xid),
      .ing_trk_src(ing_trk_src),
      .ing_trk_opcode(ing_trk_opcode),
      .ing_trk_beat(ing_trk_beat),
      .trk_ing_buf(trk_ing_buf),
      .trk_ing_buf_ok(trk_ing_buf_ok),
      .trk_ing_mask(trk_ing_mask),
      .ing_dbuf_wr_valid(ing_dbuf_wr_valid),
      .ing_dbuf_wr_line(ing_dbuf_wr_line),
      .ing_dbuf_wr_beat(ing_dbuf_wr_beat),
      .ing_dbuf_wr_data(ing_dbuf_wr_data),
      .ing_dbuf_wr_be(ing_dbuf_wr_be),
      .ing_dbuf_wr_merge(ing_dbuf_wr_merge),
      .ing_dbuf_wr_poison(ing_dbuf_wr_poison),
      .dbuf_ing_wr_ready(dbuf_ing_wr_ready),
      .ing_trk_dat_valid(ing_trk_dat_valid),
      .ing_trk_dat_flit(ing_trk_dat_flit),
      .dbuf_ing_avail(dbuf_ing_avail),
      .ing_dbuf_want(ing_dbuf_want),
      .ing_dbuf_alloc(ing_dbuf_alloc),
      .dbuf_ing_line(dbuf_ing_line),
      .ing_pipe_vic_valid(ing_pipe_vic_valid),
      .ing_pipe_vic_flit(ing_pipe_vic_flit),
      .ing_pipe_vic_buf(ing_pipe_vic_buf),
      .ing_pipe_vic_has_data(ing_pipe_vic_has_data),
      .pipe_ing_vic_ready(pipe_ing_vic_ready),
      .ing_min_dat_valid(ing_min_dat_valid),
      .ing_min_dat_flit(ing_min_dat_flit),
      .min_ing_dat_ready(min_ing_dat_ready),
      .ack_src(ing_trk_rsp_flit[RSP_SRC_LSB+:NODE_W]),
      .ack_xid(ing_trk_rsp_flit[RSP_XID_LSB+:XID_W]),
      .ack_wb_open(ing_rsp_wb_open),
      .ing_wb_valid(ing_wb_valid),
      .ing_wb_src(ing_wb_src),
      .ing_wb_xid(ing_wb_xid)
  );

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
    hold_load[CH_RSP] = rsp_pop && rsp_bad;
    hold_new[CH_RSP] = err_event(ERR_RSP_UNEXPECTED, rsp_addr, rsp_src,
                                 {{(ERR_ID_W - RSP_OPC_W) {1'b0}}, rsp_opc});
    hold_load[CH_DAT] = dat_drop;
    hold_new[CH_DAT] = err_event(ERR_DAT_UNEXPECTED, dat_addr, dat_src,
                                 {{(ERR_ID_W - DAT_OPC_W) {1'b0}}, dat_opc});
    hold_load[HOLD_LIST] = reject_valid;
    hold_new[HOLD_LIST] = err_event(
      ERR_REQ_WRONG_SLICE,
      list_answer_addr,
      {
        1'b0, list_answer_agent
      },
      {
        {(ERR_ID_W - REQ_OPC_W) {1'b0}}, reject_opc
      }
    );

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
  wire hold_advance = !refuse_overflow && (|hold_valid);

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
      ing_ras_err_valid <= refuse_overflow || hold_advance;
    end
  end

  always @(posedge clk) begin
    for (ch = 0; ch < ERR_HOLDS; ch = ch + 1) begin
      if (hold_load[ch]) begin
        hold_event[ch] <= hold_new[ch];
      end
    end
    if (refuse_overflow) begin
      ing_ras_err_event <=
          err_event(ERR_REQ_TOO_MANY, refuse_addr, {1'b0, refuse_agent}, refuse_txn);
    end else begin
      ing_ras_err_event <= hold_selected;
    end
  end

endmodule

