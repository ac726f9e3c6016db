// Retry list: the requests of every agent that wait for a tracker, oldest first. Each agent
// owns eight slots of one RAM, used as a ring with its own head and count. A slot holds either
// a whole header that never entered the pipe, or a request refused in S4 that was answered
// Retry. A round-robin pick over the agents reads the head of the next agent into a stage,
// which is offered to the tracker pool. On a reservation a held header goes to the replay
// queue and on to S0, and a refused request gets its RetryGrant.

module sch_ingress_retry (
    clk,
    rst_n,
    hold_valid,
    hold_flit,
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
  input hold_valid;
  // verilator lint_off UNUSEDSIGNAL
  // A build without atomics drops the operand fields
  input [REQ_W-1:0] hold_flit;
  // verilator lint_on UNUSEDSIGNAL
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
  reg [AGENTS-1:0] list_used;
  reg [RETRY_ENTRIES-1:0] slot_refused;
  reg [AGENTS-1:0] head_refused;
  reg [SLOT_W-1:0] head_slot;

  reg stage_valid;
  reg [AGENT_W-1:0] stage_agent;
  wire [ENTRY_W-1:0] ram_rdata;

  always @(*) begin
    for (agent = 0; agent < AGENTS; agent = agent + 1) begin
      list_used[agent] = (list_count[agent] != {OPEN_CNT_W{1'b0}});
    end
  end

  // Writes
  // A held header goes to the tail of its agent's ring. A refused request goes to the head, since
  // it is older than anything its agent has held since. The two never come in one cycle.
  wire [AGENT_W-1:0] hold_agent = hold_flit[REQ_SRC_LSB+:AGENT_W];
  wire [AGENT_W-1:0] push_agent = refuse_valid ? refuse_agent : hold_agent;
  wire [OPEN_CNT_W-1:0] push_count = list_count[push_agent];
  wire [SLOT_W-1:0] push_head = list_head[push_agent];
  wire push_room = (push_count != SLOTS);
  assign refuse_overflow = refuse_valid && !push_room;
  wire push_front = refuse_valid && push_room;
  wire push_back = hold_valid && !refuse_valid && push_room;
  wire push = push_front || push_back;
  wire [SLOT_W-1:0] push_slot = push_front ? push_head - 1'b1 : push_head + push_count[SLOT_W-1:0];

  reg [HEADER_W-1:0] refuse_flit;
  always @(*) begin
    refuse_flit = {HEADER_W{1'b0}};
    refuse_flit[REQ_SRC_LSB+:AGENT_W] = refuse_agent;
    refuse_flit[REQ_TXN_LSB+:TXN_W] = refuse_txn;
    refuse_flit[REQ_ADDR_LSB+:ADDR_W] = refuse_addr;
  end
  wire [ENTRY_W-1:0] push_entry = push_front ? {1'b1, refuse_flit} :
      {1'b0, hold_flit[HEADER_W-1:0]};

  // Offer to the tracker pool
  // The RAM output is read only when the stage is reloaded, so it holds the staged entry. A
  // refused request pushed ahead of the staged one withdraws the offer and the stage is reloaded.
  // A RetryGrant needs a spare park entry, while a replay does not. A refused entry that can not
  // be granted gives the stage up, so the held headers of other agents do not wait behind it.
  wire grant_open = grant_room && park_spare;
  wire stage_refused = ram_rdata[ENTRY_W-1];
  wire stage_cancel = push_front && (refuse_agent == stage_agent) && stage_valid;
  wire stage_yield = stage_valid && stage_refused && !grant_open && !stage_cancel;
  wire replay_full;
  wire stage_room = stage_refused ? grant_open : !replay_full;
  assign ing_trk_rsv_valid = stage_valid && stage_room && !stage_cancel;
  assign ing_trk_rsv_agent = stage_agent;
  assign ing_trk_rsv_txn = ram_rdata[REQ_TXN_LSB+:TXN_W];
  assign ing_trk_rsv_addr = ram_rdata[REQ_ADDR_LSB+:ADDR_W];
  assign ing_trk_rsv_replay = !stage_refused;
  wire pop = ing_trk_rsv_valid && trk_ing_rsv_ready;
  assign grant_valid = pop && stage_refused;
  wire replay_load = pop && !stage_refused;

  // Round-robin pick of the next agent
  reg [AGENTS-1:0] pick_req;
  wire [AGENTS-1:0] pick_grant;
  reg [AGENT_W-1:0] pick_agent;
  always @(*) begin
    pick_agent = {AGENT_W{1'b0}};
    for (agent = 0; agent < AGENTS; agent = agent + 1) begin
      head_slot = list_head[agent] + {{(SLOT_W - 1) {1'b0}},
                                      pop && (stage_agent == agent[AGENT_W-1:0])};
      head_refused[agent] = slot_refused[{agent[AGENT_W-1:0], head_slot}];
      pick_req[agent] = list_used[agent]
          && !(pop && (stage_agent == agent[AGENT_W-1:0]) && (list_count[agent] == ONE))
          && !(push_front && (refuse_agent == agent[AGENT_W-1:0]))
          && !(head_refused[agent] && !grant_open);
      if (pick_grant[agent]) begin
        pick_agent = agent[AGENT_W-1:0];
      end
    end
  end

  wire pick_open = !stage_valid || pop || stage_cancel || stage_yield;
  wire pick_fire = pick_open && (|pick_req);
  wire pick_popped = pop && (stage_agent == pick_agent);
  wire [SLOT_W-1:0] pick_slot = list_head[pick_agent] + {{(SLOT_W - 1) {1'b0}}, pick_popped};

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

  // Kind of every slot, so the pick can pass over a refused head
  always @(posedge clk) begin
    if (push) begin
      slot_refused[{push_agent, push_slot}] <= push_front;
    end
  end

  // Ring pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (agent = 0; agent < AGENTS; agent = agent + 1) begin
        list_head[agent]  <= {SLOT_W{1'b0}};
        list_count[agent] <= {OPEN_CNT_W{1'b0}};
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
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_agent <= {AGENT_W{1'b0}};
    end else begin
      if (pick_fire) begin
        stage_valid <= 1'b1;
        stage_agent <= pick_agent;
      end else if (pop || stage_cancel || stage_yield) begin
        stage_valid <= 1'b0;
      end
    end
  end

  // Replay queue
  // A replay carries its reservation like a resend, so S0 and S4 treat both alike. Two entries
  // let the list reserve every cycle without waiting on S0 in the same cycle.
  wire replay_empty;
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
      .pop(replay_taken),
      .pop_data(replay_flit),
      .empty(replay_empty),
      .full(replay_full),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign replay_valid = !replay_empty;

endmodule
