// Retry list: the requests of every agent that wait for a tracker, oldest first. Each agent
// owns eight slots of one RAM, used as a ring with its own head and count. A slot holds either
// a whole header that never entered the pipe, or a request that was answered Retry. The refused
// requests of an agent always come first in its ring, so a count per agent tells the kinds apart.
// A round-robin pick over the agents reads the head of the next agent into a stage, which is
// offered to the tracker pool. On a reservation a held header goes to the replay queue and on to
// S0, and a refused request gets its RetryGrant. During a failover drain the stage instead reads
// the oldest held header of an agent and answers it Retry, and nothing is offered to the pool.

module sch_ingress_retry (
    clk,
    rst_n,
    partner_node,
    fo_draining,
    fo_handed_over,
    min_promoted,
    hold_valid,
    hold_flit,
    hold_partner,
    drain_valid,
    drain_front,
    drain_room,
    list_held,
    refuse_valid,
    refuse_agent,
    refuse_txn,
    refuse_addr,
    refuse_overflow,
    list_busy,
    list_full,
    grant_room,
    park_spare,
    grant_valid,
    grant_queued,
    grant_queued_agent,
    grant_queued_txn,
    grant_queued_addr,
    grant_queued_trk,
    grant_cut,
    answer_room,
    answer_valid,
    answer_err,
    answer_node,
    answer_agent,
    answer_txn,
    answer_addr,
    reject_log_busy,
    reject_valid,
    reject_opc,
    release_valid,
    release_trk,
    release_busy,
    ing_trk_rsv_valid,
    ing_trk_rsv_agent,
    ing_trk_rsv_txn,
    ing_trk_rsv_addr,
    ing_trk_rsv_replay,
    trk_ing_rsv_ready,
    trk_ing_rsv_trk,
    replay_valid,
    replay_flit,
    replay_taken
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  parameter AMO_EN = 1;

  localparam SLOT_W = 3;
  localparam REPLAY_DEPTH = 2;
  // Without atomics the operand fields are never used, so they are not stored
  localparam HEADER_W = AMO_EN ? REQ_W : REQ_OPA_LSB;
  localparam ENTRY_W = 1 + HEADER_W;
  localparam [OPEN_CNT_W-1:0] SLOTS = MAX_OPEN_PER_AGENT[OPEN_CNT_W-1:0];
  localparam [OPEN_CNT_W-1:0] ONE = {{(OPEN_CNT_W - 1) {1'b0}}, 1'b1};

  input clk;
  input rst_n;
  input [NODE_W-1:0] partner_node;
  input fo_draining;
  input fo_handed_over;
  input min_promoted;
  input hold_valid;
  // verilator lint_off UNUSEDSIGNAL
  // A build without atomics drops the operand fields
  input [REQ_W-1:0] hold_flit;
  // verilator lint_on UNUSEDSIGNAL
  input hold_partner;
  input drain_valid;
  input drain_front;
  output drain_room;
  output [AGENTS-1:0] list_held;
  input refuse_valid;
  input [AGENT_W-1:0] refuse_agent;
  input [TXN_W-1:0] refuse_txn;
  input [ADDR_W-1:0] refuse_addr;
  output refuse_overflow;
  output list_busy;
  output [AGENTS-1:0] list_full;
  input grant_room;
  input park_spare;
  output grant_valid;
  input grant_queued;
  input [AGENT_W-1:0] grant_queued_agent;
  input [TXN_W-1:0] grant_queued_txn;
  input [ADDR_W-1:0] grant_queued_addr;
  input [TRK_W-1:0] grant_queued_trk;
  output grant_cut;
  input answer_room;
  output answer_valid;
  output reg [RSP_ERR_W-1:0] answer_err;
  output reg [NODE_W-1:0] answer_node;
  output reg [AGENT_W-1:0] answer_agent;
  output reg [TXN_W-1:0] answer_txn;
  output reg [ADDR_W-1:0] answer_addr;
  input reject_log_busy;
  output reject_valid;
  output [REQ_OPC_W-1:0] reject_opc;
  output release_valid;
  output [TRK_W-1:0] release_trk;
  output release_busy;
  output ing_trk_rsv_valid;
  output [AGENT_W-1:0] ing_trk_rsv_agent;
  output [TXN_W-1:0] ing_trk_rsv_txn;
  output [ADDR_W-1:0] ing_trk_rsv_addr;
  output ing_trk_rsv_replay;
  input trk_ing_rsv_ready;
  input [TRK_W-1:0] trk_ing_rsv_trk;
  output replay_valid;
  output [REQ_W-1:0] replay_flit;
  input replay_taken;

  integer agent;
  genvar g;

  reg [SLOT_W-1:0] list_head[0:AGENTS-1];
  reg [OPEN_CNT_W-1:0] list_count[0:AGENTS-1];
  reg [OPEN_CNT_W-1:0] list_refused[0:AGENTS-1];
  reg [AGENTS-1:0] list_used;
  reg [AGENTS-1:0] head_refused;
  reg [OPEN_CNT_W-1:0] refused_left;

  reg stage_valid;
  reg [AGENT_W-1:0] stage_agent;
  reg stage_refused;
  reg stage_drain;
  wire [ENTRY_W-1:0] ram_rdata;
  wire replay_empty;

  always @(*) begin
    for (agent = 0; agent < AGENTS; agent = agent + 1) begin
      list_used[agent] = (list_count[agent] != {OPEN_CNT_W{1'b0}});
    end
  end

  generate
    for (g = 0; g < AGENTS; g = g + 1) begin : g_held
      assign list_held[g] = (list_count[g] != list_refused[g]);
    end
  endgenerate

  // Answer port
  // One answer a cycle goes to the Retry queue. A refusal from S4 can not wait and always takes
  // it. The others wait for room that leaves the slack the pipe's refusals need, and come in this
  // order: a replay queued before the drain, the staged entry, the request at the REQ head.
  wire replay_drain = fo_draining && !replay_empty;
  wire side_open = !refuse_valid && answer_room;
  wire replay_cut = side_open && replay_drain;

  // A RetryGrant still queued when the drain starts is not sent. Its agent already has its Retry,
  // so the request just goes back to the head of its ring and the tracker is given back.
  assign grant_cut = fo_draining && grant_queued && !refuse_valid && !replay_drain;

  wire stage_in_range = ram_rdata[ENTRY_W-1] ? min_promoted : !fo_handed_over;
  wire stage_mode_ok = (stage_drain == fo_draining);
  wire stage_convert_want = stage_valid && stage_drain && fo_draining;
  wire stage_reject_want = stage_valid && !stage_drain && !fo_draining && !stage_refused
      && !stage_in_range;
  wire stage_side_open = side_open && !replay_drain;
  wire stage_convert = stage_convert_want && stage_side_open;
  wire stage_reject = stage_reject_want && stage_side_open && !reject_log_busy;
  assign drain_room = stage_side_open && !stage_convert_want && !stage_reject_want && !grant_cut;
  wire drain_take = drain_valid && drain_room;

  assign reject_valid = stage_reject;
  assign reject_opc = ram_rdata[REQ_OPC_LSB+:REQ_OPC_W];
  assign release_valid = replay_cut || grant_cut;
  assign release_trk = replay_cut ? replay_flit[REQ_RSV_TRK_LSB+:TRK_W] : grant_queued_trk;
  assign release_busy = replay_drain || grant_cut;

  // Writes
  // A held header goes to the tail of its agent's ring, and so does a new request refused by the
  // drain, which waits until its agent holds no header. Every other refused request goes to the
  // head, since it is older than anything its agent has held since.
  wire [ AGENT_W-1:0] hold_agent = hold_flit[REQ_SRC_LSB+:AGENT_W];
  wire [ AGENT_W-1:0] replay_agent = replay_flit[REQ_SRC_LSB+:AGENT_W];
  reg  [ AGENT_W-1:0] push_agent;
  reg  [HEADER_W-1:0] push_header;
  reg  [HEADER_W-1:0] refuse_flit;
  reg  [HEADER_W-1:0] grant_flit;
  always @(*) begin
    refuse_flit = {HEADER_W{1'b0}};
    refuse_flit[REQ_SRC_LSB+:AGENT_W] = refuse_agent;
    refuse_flit[REQ_TXN_LSB+:TXN_W] = refuse_txn;
    refuse_flit[REQ_ADDR_LSB+:ADDR_W] = refuse_addr;
    grant_flit = {HEADER_W{1'b0}};
    grant_flit[REQ_SRC_LSB+:AGENT_W] = grant_queued_agent;
    grant_flit[REQ_TXN_LSB+:TXN_W] = grant_queued_txn;
    grant_flit[REQ_ADDR_LSB+:ADDR_W] = grant_queued_addr;
    if (refuse_valid) begin
      push_agent  = refuse_agent;
      push_header = refuse_flit;
    end else if (replay_cut) begin
      push_agent  = replay_agent;
      push_header = replay_flit[HEADER_W-1:0];
    end else if (grant_cut) begin
      push_agent  = grant_queued_agent;
      push_header = grant_flit;
    end else begin
      push_agent  = hold_agent;
      push_header = hold_flit[HEADER_W-1:0];
    end
  end
  wire [OPEN_CNT_W-1:0] push_count = list_count[push_agent];
  wire [SLOT_W-1:0] push_head = list_head[push_agent];
  wire push_room = (push_count != SLOTS);
  assign refuse_overflow = refuse_valid && !push_room;
  wire push_front = (refuse_valid && push_room) || replay_cut || grant_cut
      || (drain_take && drain_front);
  wire push_back = (hold_valid && !refuse_valid && push_room) || (drain_take && !drain_front);
  wire push = push_front || push_back;
  wire push_refused = !hold_valid;

  // Outside the drain, a refusal is the only push to the front of a ring, so the stage and the
  // pick look at it alone. Taking it apart from the push mux keeps the REQ head off the RAM read
  // address. The drain's own front pushes only matter while the stage is flushed anyway.
  wire refuse_front = refuse_valid && (list_count[refuse_agent] != SLOTS);
  wire [SLOT_W-1:0] push_slot = push_front ? push_head - 1'b1 : push_head + push_count[SLOT_W-1:0];

  wire [ENTRY_W-1:0] push_entry = {hold_valid && hold_partner, push_header};

  // Answers
  always @(*) begin
    answer_err  = RSP_ERR_NONE;
    answer_node = {NODE_W{1'b0}};
    if (refuse_valid) begin
      answer_agent = refuse_agent;
      answer_txn   = refuse_txn;
      answer_addr  = refuse_addr;
      if (!push_room) begin
        answer_err = RSP_ERR_TOO_MANY;
      end
    end else if (replay_cut) begin
      answer_agent = replay_agent;
      answer_txn   = replay_flit[REQ_TXN_LSB+:TXN_W];
      answer_addr  = replay_flit[REQ_ADDR_LSB+:ADDR_W];
    end else if (stage_convert_want || stage_reject_want) begin
      answer_agent = stage_agent;
      answer_txn   = ram_rdata[REQ_TXN_LSB+:TXN_W];
      answer_addr  = ram_rdata[REQ_ADDR_LSB+:ADDR_W];
      if (stage_reject_want) begin
        answer_err  = RSP_ERR_WRONG_HOME;
        answer_node = partner_node;
      end
    end else begin
      answer_agent = hold_agent;
      answer_txn   = hold_flit[REQ_TXN_LSB+:TXN_W];
      answer_addr  = hold_flit[REQ_ADDR_LSB+:ADDR_W];
    end
  end
  assign answer_valid = refuse_valid || replay_cut || stage_convert || stage_reject || drain_take;

  // Offer to the tracker pool
  // The RAM output is read only when the stage is reloaded, so it holds the staged entry. A
  // refused request pushed ahead of the staged one withdraws the offer and the stage is reloaded.
  // A RetryGrant needs a spare park entry, while a replay does not. A refused entry that can not
  // be granted gives the stage up, so the held headers of other agents do not wait behind it.
  // After a handover a held header of the range given away leaves with WRONG_HOME instead.
  wire grant_open = grant_room && park_spare;
  wire stage_offer = stage_valid && !stage_drain && !fo_draining && !stage_reject_want;
  wire stage_cancel = refuse_front && (refuse_agent == stage_agent) && stage_valid && !stage_drain;
  wire stage_yield = stage_offer && stage_refused && !grant_open && !stage_cancel;
  wire stage_flush = stage_valid && !stage_mode_ok;
  wire replay_full;
  wire stage_room = stage_refused ? grant_open : !replay_full;
  assign ing_trk_rsv_valid = stage_offer && stage_room && !stage_cancel;
  assign ing_trk_rsv_agent = stage_agent;
  assign ing_trk_rsv_txn = ram_rdata[REQ_TXN_LSB+:TXN_W];
  assign ing_trk_rsv_addr = ram_rdata[REQ_ADDR_LSB+:ADDR_W];
  assign ing_trk_rsv_replay = !stage_refused;
  wire reserved = ing_trk_rsv_valid && trk_ing_rsv_ready;
  wire pop = reserved || stage_reject;
  assign grant_valid = reserved && stage_refused;
  wire replay_load = reserved && !stage_refused;

  // Round-robin pick of the next agent
  // Outside the drain the pick reads the head of a ring. During the drain it reads the oldest
  // held header, which sits right behind the refused ones.
  reg [AGENTS-1:0] pick_req;
  wire [AGENTS-1:0] pick_grant;
  reg [AGENT_W-1:0] pick_agent;
  always @(*) begin
    pick_agent = {AGENT_W{1'b0}};
    for (agent = 0; agent < AGENTS; agent = agent + 1) begin
      refused_left = list_refused[agent] - {{(OPEN_CNT_W - 1) {1'b0}},
                                            pop && stage_refused && (stage_agent == agent[AGENT_W-1:0])};
      head_refused[agent] = (refused_left != {OPEN_CNT_W{1'b0}});
      if (fo_draining) begin
        pick_req[agent] = list_held[agent]
            && !(stage_convert && (stage_agent == agent[AGENT_W-1:0]));
      end else begin
        pick_req[agent] = list_used[agent]
            && !(pop && (stage_agent == agent[AGENT_W-1:0]) && (list_count[agent] == ONE))
            && !(refuse_front && (refuse_agent == agent[AGENT_W-1:0]))
            && !(head_refused[agent] && !grant_open);
      end
      if (pick_grant[agent]) begin
        pick_agent = agent[AGENT_W-1:0];
      end
    end
  end

  wire pick_open = !stage_valid || pop || stage_cancel || stage_yield || stage_convert
      || stage_flush;
  wire pick_fire = pick_open && (|pick_req);
  wire pick_popped = pop && (stage_agent == pick_agent);
  wire [SLOT_W-1:0] pick_slot = list_head[pick_agent] + (fo_draining ?
      list_refused[pick_agent][SLOT_W-1:0] : {{(SLOT_W - 1) {1'b0}}, pick_popped});

  sch_rr_arb #(
      .N(AGENTS)
  ) u_pick_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(pick_req),
      .advance(pick_fire),
      .grant(pick_grant)
  );

  wire [ENTRY_W-1:0] ram_wdata = push_entry;

  sch_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(RETRY_ENTRIES)
  ) u_list_ram (
      .clk(clk),
      .re(pick_fire),
      .raddr({pick_agent, pick_slot}),
      .rdata(ram_rdata),
      .we(push),
      .waddr({push_agent, push_slot}),
      .wdata(ram_wdata)
  );

  // Ring pointers and refused counts
  wire [OPEN_CNT_W-1:0] push_refused_one = {{(OPEN_CNT_W - 1) {1'b0}}, push && push_refused};
  wire [OPEN_CNT_W-1:0] pop_refused_one = {{(OPEN_CNT_W - 1) {1'b0}}, pop && stage_refused};
  wire [OPEN_CNT_W-1:0] convert_one = {{(OPEN_CNT_W - 1) {1'b0}}, stage_convert};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (agent = 0; agent < AGENTS; agent = agent + 1) begin
        list_head[agent] <= {SLOT_W{1'b0}};
        list_count[agent] <= {OPEN_CNT_W{1'b0}};
        list_refused[agent] <= {OPEN_CNT_W{1'b0}};
      end
    end else begin
      for (agent = 0; agent < AGENTS; agent = agent + 1) begin
        if (push && (push_agent == agent[AGENT_W-1:0])) begin
          if (pop && (stage_agent == agent[AGENT_W-1:0])) begin
            list_head[agent] <= list_head[agent] + 1'b1;
          end else begin
            list_count[agent] <= list_count[agent] + 1'b1;
            if (push_front) begin
              list_head[agent] <= list_head[agent] - 1'b1;
            end
          end
        end else if (pop && (stage_agent == agent[AGENT_W-1:0])) begin
          list_head[agent]  <= list_head[agent] + 1'b1;
          list_count[agent] <= list_count[agent] - 1'b1;
        end
        list_refused[agent] <= list_refused[agent]
            + (push_agent == agent[AGENT_W-1:0] ? push_refused_one : {OPEN_CNT_W{1'b0}})
            + (stage_agent == agent[AGENT_W-1:0] ? convert_one : {OPEN_CNT_W{1'b0}})
            - (stage_agent == agent[AGENT_W-1:0] ? pop_refused_one : {OPEN_CNT_W{1'b0}});
      end
    end
  end

  assign list_busy = |list_used;
  generate
    for (g = 0; g < AGENTS; g = g + 1) begin : g_full
      assign list_full[g] = (list_count[g] == SLOTS);
    end
  endgenerate

  // Stage
  // An entry staged under one mode is dropped when the drain starts or ends, and read again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid   <= 1'b0;
      stage_agent   <= {AGENT_W{1'b0}};
      stage_refused <= 1'b0;
      stage_drain   <= 1'b0;
    end else begin
      if (pick_fire) begin
        stage_valid   <= 1'b1;
        stage_agent   <= pick_agent;
        stage_refused <= !fo_draining && head_refused[pick_agent];
        stage_drain   <= fo_draining;
      end else if (pick_open) begin
        stage_valid <= 1'b0;
      end
    end
  end

  // Replay queue
  // A replay carries its reservation like a resend, so S0 and S4 treat both alike. Two entries
  // let the list reserve every cycle without waiting on S0 in the same cycle. A replay still
  // queued when the drain starts never entered the pipe, so it is answered Retry, goes back to
  // the head of its ring and gives its tracker back.
  reg [REQ_W-1:0] replay_next;
  always @(*) begin
    replay_next = {REQ_W{1'b0}};
    replay_next[HEADER_W-1:0] = ram_rdata[HEADER_W-1:0];
    replay_next[REQ_RESEND_LSB] = 1'b1;
    replay_next[REQ_RSV_TRK_LSB+:TRK_W] = trk_ing_rsv_trk;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sch_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REPLAY_DEPTH)
  ) u_replays (
      .clk(clk),
      .rst_n(rst_n),
      .push(replay_load),
      .push_data(replay_next),
      .pop(replay_taken || replay_cut),
      .pop_data(replay_flit),
      .empty(replay_empty),
      .full(replay_full),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign replay_valid = !replay_empty;

endmodule
