// Open tracker count and the trackers' error events. Time-outs, reservation expiries and
// forwarded poison wait in per-tracker pending bits, and we report one a cycle, lowest tracker
// first. An RSP that no tracker or eviction entry takes goes ahead of them.

module sch_trk_err (
    clk,
    rst_n,
    active,
    timeout_hit,
    rsv_expired,
    poison_sent,
    comp_unexpected,
    ack_unexpected,
    fail_owed,
    lines,
    requesters,
    rsv_agents,
    rsp_in_comp_ack,
    rsp_in_snoop_ack,
    rsp_in_fill_fail,
    evict_rsp_bad,
    rsp_in_xid,
    rsp_in_addr,
    rsp_in_src,
    trk_ras_open_trackers,
    trk_ras_err_valid,
    trk_ras_err_event
);
  `include "sch_params.vh"
  `include "sch_regs.vh"

  localparam OPEN_TRK_W = TRK_W + 1;

  input clk;
  input rst_n;
  input [TRACKERS-1:0] active;
  input [TRACKERS-1:0] timeout_hit;
  input [TRACKERS-1:0] rsv_expired;
  input [TRACKERS-1:0] poison_sent;
  input [TRACKERS-1:0] comp_unexpected;
  input [TRACKERS-1:0] ack_unexpected;
  input [TRACKERS-1:0] fail_owed;
  input [TRACKERS*LINE_ADDR_W-1:0] lines;
  input [TRACKERS*NODE_W-1:0] requesters;
  input [TRACKERS*AGENT_W-1:0] rsv_agents;
  input rsp_in_comp_ack;
  input rsp_in_snoop_ack;
  input rsp_in_fill_fail;
  input evict_rsp_bad;
  input [XID_W-1:0] rsp_in_xid;
  input [ADDR_W-1:0] rsp_in_addr;
  input [NODE_W-1:0] rsp_in_src;
  output reg [OPEN_TRK_W-1:0] trk_ras_open_trackers;
  output reg trk_ras_err_valid;
  output reg [ERR_EVENT_W-1:0] trk_ras_err_event;

  integer i;

  reg [OPEN_TRK_W-1:0] open_count;
  always @(*) begin
    open_count = {OPEN_TRK_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      open_count = open_count + {{(OPEN_TRK_W - 1) {1'b0}}, active[i]};
    end
  end

  // An RSP that its tracker did not take, or that an eviction entry did not take. The flit
  // goes to one or the other, so there is at most one a cycle.
  wire [TRK_W-1:0] rsp_in_trk = rsp_in_xid[TRK_W-1:0];
  wire comp_ack_bad = rsp_in_comp_ack && comp_unexpected[rsp_in_trk];
  wire snoop_ack_bad = rsp_in_snoop_ack && ack_unexpected[rsp_in_trk];
  wire fill_fail_bad = rsp_in_fill_fail && !fail_owed[rsp_in_trk];
  wire rsp_bad = comp_ack_bad || snoop_ack_bad || fill_fail_bad || evict_rsp_bad;

  // Events wait in per-tracker pending bits and leave one per cycle
  reg [TRACKERS-1:0] timeout_pend;
  reg [TRACKERS-1:0] rsv_pend;
  reg [TRACKERS-1:0] poison_pend;
  reg [AGENT_W-1:0] rsv_pend_agent[0:TRACKERS-1];
  reg rsp_bad_pend;
  reg [ERR_EVENT_W-1:0] rsp_bad_event;

  reg pick_valid;
  reg [ERR_CODE_W-1:0] pick_code;
  reg [TRK_W-1:0] pick_id;
  always @(*) begin
    pick_valid = 1'b0;
    pick_code = ERR_TRK_TIMEOUT;
    pick_id = {TRK_W{1'b0}};
    for (i = TRACKERS - 1; i >= 0; i = i - 1) begin
      if (timeout_pend[i]) begin
        pick_valid = 1'b1;
        pick_code = ERR_TRK_TIMEOUT;
        pick_id = i[TRK_W-1:0];
      end
    end
    for (i = TRACKERS - 1; i >= 0; i = i - 1) begin
      if (rsv_pend[i]) begin
        pick_valid = 1'b1;
        pick_code = ERR_RSV_TIMEOUT;
        pick_id = i[TRK_W-1:0];
      end
    end
    for (i = TRACKERS - 1; i >= 0; i = i - 1) begin
      if (poison_pend[i]) begin
        pick_valid = 1'b1;
        pick_code = ERR_POISON_FORWARDED;
        pick_id = i[TRK_W-1:0];
      end
    end
  end

  wire pick_rsv = (pick_code == ERR_RSV_TIMEOUT);
  wire [ADDR_W-1:0] pick_addr = pick_rsv ? {ADDR_W{1'b0}} :
      {lines[pick_id*LINE_ADDR_W+:LINE_ADDR_W], {LINE_OFS_W{1'b0}}};
  wire [NODE_W-1:0] pick_node = pick_rsv ? {1'b0, rsv_pend_agent[pick_id]} :
      requesters[pick_id*NODE_W+:NODE_W];
  wire [ERR_EVENT_W-1:0] pick_event = {
    pick_code, pick_addr, pick_node, {(ERR_ID_W - TRK_W) {1'b0}}, pick_id
  };
  wire pick_take = pick_valid && !rsp_bad_pend;

  reg [TRACKERS-1:0] pick_clear;
  always @(*) begin
    pick_clear = {TRACKERS{1'b0}};
    pick_clear[pick_id] = pick_take;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_ras_open_trackers <= {OPEN_TRK_W{1'b0}};
      trk_ras_err_valid <= 1'b0;
      timeout_pend <= {TRACKERS{1'b0}};
      rsv_pend <= {TRACKERS{1'b0}};
      poison_pend <= {TRACKERS{1'b0}};
      rsp_bad_pend <= 1'b0;
    end else begin
      trk_ras_open_trackers <= open_count;
      trk_ras_err_valid <= rsp_bad_pend || pick_valid;
      timeout_pend <= (timeout_pend & ~(pick_code == ERR_TRK_TIMEOUT ? pick_clear :
          {TRACKERS{1'b0}})) | timeout_hit;
      rsv_pend <= (rsv_pend & ~(pick_rsv ? pick_clear : {TRACKERS{1'b0}})) | rsv_expired;
      poison_pend <= (poison_pend & ~(pick_code == ERR_POISON_FORWARDED ? pick_clear :
          {TRACKERS{1'b0}})) | poison_sent;
      rsp_bad_pend <= rsp_bad;
    end
  end

  always @(posedge clk) begin
    if (rsp_bad) begin
      rsp_bad_event <= {
        ERR_RSP_UNEXPECTED, rsp_in_addr, rsp_in_src, {(ERR_ID_W - XID_W) {1'b0}}, rsp_in_xid
      };
    end
    trk_ras_err_event <= rsp_bad_pend ? rsp_bad_event : pick_event;
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (rsv_expired[i]) begin
        rsv_pend_agent[i] <= rsv_agents[i*AGENT_W+:AGENT_W];
      end
    end
  end

endmodule
