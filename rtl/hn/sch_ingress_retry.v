// Retry list: the retried requests of every agent, oldest first, and the
// tracker reservations that grant them. Each agent owns eight slots of one
// RAM, used as a ring with its own head and count. A round-robin pick over
// the agents with a non-empty ring reads the head into a stage register,
// which is offered to the tracker pool until a tracker is reserved for it.

module sch_ingress_retry (
    clk,
    rst_n,
    pipe_ing_retry_valid,
    pipe_ing_retry_agent,
    pipe_ing_retry_txn,
    pipe_ing_retry_addr,
    pipe_ing_retry_front,
    retry_list_full,
    grant_room,
    ing_trk_rsv_valid,
    ing_trk_rsv_agent,
    ing_trk_rsv_txn,
    ing_trk_rsv_addr,
    trk_ing_rsv_ready
);
  `include "sch_params.vh"

  localparam SLOT_W = 3;
  localparam ENTRY_W = TXN_W + ADDR_W;

  input clk;
  input rst_n;
  input pipe_ing_retry_valid;
  input [AGENT_W-1:0] pipe_ing_retry_agent;
  input [TXN_W-1:0] pipe_ing_retry_txn;
  input [ADDR_W-1:0] pipe_ing_retry_addr;
  input pipe_ing_retry_front;
  output retry_list_full;
  input grant_room;
  output ing_trk_rsv_valid;
  output [AGENT_W-1:0] ing_trk_rsv_agent;
  output [TXN_W-1:0] ing_trk_rsv_txn;
  output [ADDR_W-1:0] ing_trk_rsv_addr;
  input trk_ing_rsv_ready;

  reg [SLOT_W-1:0] list_head[0:AGENTS-1];
  reg [OPEN_CNT_W-1:0] list_count[0:AGENTS-1];

  reg stage_valid;
  reg stage_fresh;
  reg [AGENT_W-1:0] stage_agent;
  reg [TXN_W-1:0] stage_txn;
  reg [ADDR_W-1:0] stage_addr;

  wire [ENTRY_W-1:0] ram_rdata;

  // Push side
  wire [OPEN_CNT_W-1:0] push_count = list_count[pipe_ing_retry_agent];
  wire [SLOT_W-1:0] push_head = list_head[pipe_ing_retry_agent];
  assign retry_list_full = pipe_ing_retry_valid && (push_count == MAX_OPEN_PER_AGENT[OPEN_CNT_W-1:0]);
  wire push = pipe_ing_retry_valid && !retry_list_full;
  wire push_front = push && pipe_ing_retry_front;
  wire [SLOT_W-1:0] push_slot = pipe_ing_retry_front ? push_head - 1'b1 :
      push_head + push_count[SLOT_W-1:0];

  // Offer and pop
  // A resend retried again goes ahead of the staged entry, so the offer is
  // withdrawn in that cycle and the stage picked again.
  wire stage_cancel = push_front && (pipe_ing_retry_agent == stage_agent) && stage_valid;
  assign ing_trk_rsv_valid = stage_valid && grant_room && !stage_cancel;
  assign ing_trk_rsv_agent = stage_agent;
  assign ing_trk_rsv_txn   = stage_fresh ? ram_rdata[ADDR_W+:TXN_W] : stage_txn;
  assign ing_trk_rsv_addr  = stage_fresh ? ram_rdata[ADDR_W-1:0] : stage_addr;
  wire pop = ing_trk_rsv_valid && trk_ing_rsv_ready;

  // Round-robin pick of the next agent
  reg [AGENTS-1:0] pick_req;
  wire [AGENTS-1:0] pick_grant;
  reg [AGENT_W-1:0] pick_agent;
  integer agent;
  always @(*) begin
    pick_agent = {AGENT_W{1'b0}};
    for (agent = 0; agent < AGENTS; agent = agent + 1) begin
      pick_req[agent] = (list_count[agent] != {OPEN_CNT_W{1'b0}})
          && !(pop && (stage_agent == agent[AGENT_W-1:0])
               && (list_count[agent] == {{(OPEN_CNT_W-1){1'b0}}, 1'b1}))
          && !(push_front && (pipe_ing_retry_agent == agent[AGENT_W-1:0]));
      if (pick_grant[agent]) begin
        pick_agent = agent[AGENT_W-1:0];
      end
    end
  end

  wire pick_open = !stage_valid || pop || stage_cancel;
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

  sch_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(RETRY_ENTRIES)
  ) u_list_ram (
      .clk(clk),
      .re(pick_fire),
      .raddr({pick_agent, pick_slot}),
      .rdata(ram_rdata),
      .we(push),
      .waddr({pipe_ing_retry_agent, push_slot}),
      .wdata({pipe_ing_retry_txn, pipe_ing_retry_addr})
  );

  // Ring pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (agent = 0; agent < AGENTS; agent = agent + 1) begin
        list_head[agent]  <= {SLOT_W{1'b0}};
        list_count[agent] <= {OPEN_CNT_W{1'b0}};
      end
    end else begin
      for (agent = 0; agent < AGENTS; agent = agent + 1) begin
        if (push && (pipe_ing_retry_agent == agent[AGENT_W-1:0])) begin
          if (pop && (stage_agent == agent[AGENT_W-1:0])) begin
            list_head[agent] <= list_head[agent] + 1'b1;
          end else begin
            list_count[agent] <= list_count[agent] + 1'b1;
            if (pipe_ing_retry_front) begin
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

  // Stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_fresh <= 1'b0;
      stage_agent <= {AGENT_W{1'b0}};
    end else begin
      stage_fresh <= pick_fire;
      if (pick_fire) begin
        stage_valid <= 1'b1;
        stage_agent <= pick_agent;
      end else if (pop || stage_cancel) begin
        stage_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (stage_fresh) begin
      stage_txn  <= ram_rdata[ADDR_W+:TXN_W];
      stage_addr <= ram_rdata[ADDR_W-1:0];
    end
  end

endmodule
