// S0 of the request pipeline. Each cycle we pick one header for S1: a victim handed back by
// the trackers, then a woken parked request, then a resend on a reservation, a new victim and a
// new request from ingress, and last a recall op of the failover walk. A request takes its
// tracker credit here, and the S1 register sits at the end of this module.

module sch_pipe_pick (
    clk,
    rst_n,
    sf_init_done,
    ing_pipe_req_valid,
    ing_pipe_req_flit,
    pipe_ing_req_ready,
    ing_pipe_vic_valid,
    ing_pipe_vic_flit,
    ing_pipe_vic_buf,
    ing_pipe_vic_has_data,
    pipe_ing_vic_ready,
    pipe_ing_credit_ok,
    trk_pipe_vic_wake_valid,
    trk_pipe_vic_wake_flit,
    trk_pipe_vic_wake_buf,
    trk_pipe_vic_wake_has_data,
    pipe_trk_vic_wake_ready,
    trk_pipe_free_count,
    pipe_trk_rsv_id,
    pipe_trk_rsv_claim,
    pipe_trk_rsv_open,
    trk_pipe_rsv_valid,
    trk_pipe_rsv_agent,
    trk_pipe_rsv_txn,
    park_pick_valid,
    park_pick_index,
    park_pick_payload,
    park_pick_line,
    sf_pipe_stall_s1,
    hold_s2,
    credit_s2,
    credit_s3,
    credit_s4,
    recall_valid,
    recall_line,
    take_woken,
    advance_s1,
    valid_s1,
    victim_s1,
    woken_s1,
    park_index_s1,
    credit_s1,
    reserved_s1,
    payload_s1,
    vic_buf_s1,
    vic_data_s1,
    line_s1,
    agent_s1,
    recall_s1
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  parameter AMO_EN = 1;

  localparam VIC_HDR_W = DAT_DATA_LSB;
  localparam HELD_W = 3;
  localparam PARK_BASE_W = REQ_OPC_W + NODE_W + TXN_W + LINE_OFS_W + 1 + MASK_W;
  localparam PARK_AMO_W = AMO_EN ? REQ_AMO_OP_W + 2 * WORD_W : 0;
  localparam PARK_PAYLOAD_W = PARK_BASE_W + PARK_AMO_W;
  localparam [REQ_W-1:0] REQ_KEEP = AMO_EN ? {REQ_W{1'b1}} : {{(REQ_W - REQ_OPA_LSB) {1'b0}}, {REQ_OPA_LSB{1'b1}}};

  input clk;
  input rst_n;
  input sf_init_done;
  input ing_pipe_req_valid;
  input [REQ_W-1:0] ing_pipe_req_flit;
  output pipe_ing_req_ready;
  input ing_pipe_vic_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Victim data is already in its buffer line, so only the header is kept
  input [DAT_W-1:0] ing_pipe_vic_flit;
  // verilator lint_on UNUSEDSIGNAL
  input [DBUF_W-1:0] ing_pipe_vic_buf;
  input ing_pipe_vic_has_data;
  output pipe_ing_vic_ready;
  output pipe_ing_credit_ok;
  input trk_pipe_vic_wake_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Only the header of a handed-back victim is kept
  input [DAT_W-1:0] trk_pipe_vic_wake_flit;
  // verilator lint_on UNUSEDSIGNAL
  input [DBUF_W-1:0] trk_pipe_vic_wake_buf;
  input trk_pipe_vic_wake_has_data;
  output pipe_trk_vic_wake_ready;
  input [TRK_W:0] trk_pipe_free_count;
  output [TRK_W-1:0] pipe_trk_rsv_id;
  output pipe_trk_rsv_claim;
  output pipe_trk_rsv_open;
  input trk_pipe_rsv_valid;
  input [AGENT_W-1:0] trk_pipe_rsv_agent;
  input [TXN_W-1:0] trk_pipe_rsv_txn;
  input park_pick_valid;
  input [PARK_W-1:0] park_pick_index;
  input [PARK_PAYLOAD_W-1:0] park_pick_payload;
  input [LINE_ADDR_W-1:0] park_pick_line;
  input sf_pipe_stall_s1;
  input hold_s2;
  input credit_s2;
  input credit_s3;
  input credit_s4;
  input recall_valid;
  input [LINE_ADDR_W-1:0] recall_line;
  output take_woken;
  output advance_s1;
  output reg valid_s1;
  output reg victim_s1;
  output reg woken_s1;
  output reg [PARK_W-1:0] park_index_s1;
  output reg credit_s1;
  output reg reserved_s1;
  output reg [REQ_W-1:0] payload_s1;
  output reg [DBUF_W-1:0] vic_buf_s1;
  output reg vic_data_s1;
  output reg [LINE_ADDR_W-1:0] line_s1;
  output reg [AGENT_W-1:0] agent_s1;
  output reg recall_s1;

  // Credits in flight
  wire [HELD_W-1:0] credits_held = {2'b0, credit_s1} + {2'b0, credit_s2} + {2'b0, credit_s3} + {2'b0, credit_s4};
  wire credit_free = trk_pipe_free_count > {{(TRK_W + 1 - HELD_W) {1'b0}}, credits_held};

  wire stall_s1 = valid_s1 && (hold_s2 || sf_pipe_stall_s1);
  assign advance_s1 = valid_s1 && !stall_s1;
  wire s1_free = !valid_s1 || advance_s1;

  // Source pick
  wire [REQ_OPC_W-1:0] ing_opcode = ing_pipe_req_flit[REQ_OPC_LSB+:REQ_OPC_W];
  wire [NODE_W-1:0] ing_source = ing_pipe_req_flit[REQ_SRC_LSB+:NODE_W];
  wire [TXN_W-1:0] ing_txn = ing_pipe_req_flit[REQ_TXN_LSB+:TXN_W];
  wire ing_resend = ing_pipe_req_flit[REQ_RESEND_LSB];
  assign pipe_trk_rsv_id = ing_pipe_req_flit[REQ_RSV_TRK_LSB+:TRK_W];
  wire ing_reserved = ing_resend && trk_pipe_rsv_valid && !ing_source[NODE_W-1] &&
      trk_pipe_rsv_agent == ing_source[AGENT_W-1:0] && trk_pipe_rsv_txn == ing_txn;
  wire ing_needs_credit = ing_opcode != REQ_CLEAN_EVICT && !ing_reserved;

  wire pick_wake = sf_init_done && trk_pipe_vic_wake_valid;
  // A woken head without a credit waits for the next free tracker, but lets other headers pass,
  // because trackers reserved for them may be what it waits for.
  wire pick_woken = sf_init_done && !trk_pipe_vic_wake_valid && park_pick_valid && credit_free;
  // A resend or replay on a reservation goes ahead of new victims, and new victims ahead of new
  // requests
  wire ing_resend_first = ing_pipe_req_valid && ing_resend;
  wire pick_ing_vic = sf_init_done && !trk_pipe_vic_wake_valid && !pick_woken &&
      !ing_resend_first && ing_pipe_vic_valid;
  wire pick_ing_req = sf_init_done && !trk_pipe_vic_wake_valid && !pick_woken &&
      (ing_resend_first || !ing_pipe_vic_valid) && ing_pipe_req_valid;

  wire take_req = pick_ing_req && s1_free && (!ing_needs_credit || credit_free);
  wire take_wake = pick_wake && s1_free;
  assign take_woken = pick_woken && s1_free;
  reg [REQ_W-1:0] woken_payload;
  wire take_ing_vic = pick_ing_vic && s1_free;

  // A recall op takes S0 only when no other header does
  wire take_recall = sf_init_done && recall_valid && s1_free && !take_req && !take_wake &&
      !take_woken && !take_ing_vic;
  wire load_s1 = take_req || take_wake || take_woken || take_ing_vic || take_recall;

  assign pipe_ing_req_ready = take_req;
  assign pipe_ing_vic_ready = take_ing_vic;
  assign pipe_trk_vic_wake_ready = take_wake;

  wire load_credit = take_woken || (take_req && ing_needs_credit);

  // Tracker credits for ingress and the retry list
  // A woken head comes first, so a new header is offered a credit, and the list may reserve a
  // tracker, only while one is left over for the woken head. Ingress offers a new header a
  // credit only while the list is empty, and the list reserves only while it is not, so the two
  // never take the same tracker. A reservation is claimed when its header enters S1 and can not
  // time out from then on.
  wire [HELD_W-1:0] credits_woken = credits_held + {2'b0, park_pick_valid};
  wire credit_spare = trk_pipe_free_count > {{(TRK_W + 1 - HELD_W) {1'b0}}, credits_woken};
  assign pipe_ing_credit_ok = credit_spare;
  assign pipe_trk_rsv_open  = credit_spare;
  assign pipe_trk_rsv_claim = take_req && ing_reserved;

  // Woken header rebuilt from its park entry
  wire [REQ_AMO_OP_W+2*WORD_W-1:0] woken_amo;

  always @(*) begin
    woken_payload = {REQ_W{1'b0}};
    {woken_payload[REQ_MASK_LSB+:MASK_W], woken_payload[REQ_RESEND_LSB],
     woken_payload[REQ_ADDR_LSB+:LINE_OFS_W], woken_payload[REQ_TXN_LSB+:TXN_W],
     woken_payload[REQ_SRC_LSB+:NODE_W], woken_payload[REQ_OPC_LSB+:REQ_OPC_W]} = park_pick_payload[PARK_BASE_W-1:0];
    woken_payload[REQ_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W] = park_pick_line;
    {woken_payload[REQ_AMO_OP_LSB+:REQ_AMO_OP_W], woken_payload[REQ_OPA_LSB+:2*WORD_W]} = woken_amo;
  end

  generate
    if (AMO_EN) begin : g_woken_amo
      assign woken_amo = park_pick_payload[PARK_PAYLOAD_W-1:PARK_BASE_W];
    end else begin : g_woken_plain
      assign woken_amo = {(REQ_AMO_OP_W + 2 * WORD_W) {1'b0}};
    end
  endgenerate

  // Header into S1
  reg [REQ_W-1:0] s0_payload;
  reg [DBUF_W-1:0] s0_vic_buf;
  reg s0_vic_data;
  reg [LINE_ADDR_W-1:0] s0_line;
  reg [AGENT_W-1:0] s0_agent;

  always @(*) begin
    s0_payload  = {REQ_W{1'b0}};
    s0_vic_buf  = trk_pipe_vic_wake_buf;
    s0_vic_data = trk_pipe_vic_wake_has_data;
    if (take_wake) begin
      s0_payload[VIC_HDR_W-1:0] = trk_pipe_vic_wake_flit[VIC_HDR_W-1:0];
    end else if (take_ing_vic) begin
      s0_payload[VIC_HDR_W-1:0] = ing_pipe_vic_flit[VIC_HDR_W-1:0];
      s0_vic_buf = ing_pipe_vic_buf;
      s0_vic_data = ing_pipe_vic_has_data;
    end else if (take_woken) begin
      s0_payload = woken_payload;
    end else if (take_recall) begin
      s0_payload = {REQ_W{1'b0}};
    end else begin
      // A resend without its reservation counts as a new request from here on, also for Retry
      s0_payload = ing_pipe_req_flit & REQ_KEEP;
      s0_payload[REQ_RESEND_LSB] = ing_reserved;
    end
    if (take_wake || take_ing_vic) begin
      s0_line  = s0_payload[DAT_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W];
      s0_agent = s0_payload[DAT_SRC_LSB+:AGENT_W];
    end else if (take_recall) begin
      s0_line  = recall_line;
      s0_agent = {AGENT_W{1'b0}};
    end else begin
      s0_line  = s0_payload[REQ_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W];
      s0_agent = s0_payload[REQ_SRC_LSB+:AGENT_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      victim_s1 <= 1'b0;
      recall_s1 <= 1'b0;
      woken_s1 <= 1'b0;
      credit_s1 <= 1'b0;
      reserved_s1 <= 1'b0;
    end else if (load_s1) begin
      valid_s1 <= 1'b1;
      victim_s1 <= take_wake || take_ing_vic;
      recall_s1 <= take_recall;
      woken_s1 <= take_woken;
      credit_s1 <= load_credit;
      reserved_s1 <= take_req && ing_reserved;
    end else if (advance_s1) begin
      valid_s1  <= 1'b0;
      credit_s1 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_s1) begin
      park_index_s1 <= park_pick_index;
      payload_s1 <= s0_payload;
      vic_buf_s1 <= s0_vic_buf;
      vic_data_s1 <= s0_vic_data;
      line_s1 <= s0_line;
      agent_s1 <= s0_agent;
    end
  end

endmodule
