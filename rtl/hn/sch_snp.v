// Snoop sender and answer router. Every snoop request, from the pipe's S4 or
// from an eviction entry, becomes one multicast SNP flit. Requests wait in two
// queues with room for one per tracker and one per eviction entry, so none is
// refused.
// Acks, owner data notices and the data buffer lookup of DAT in go to the
// trackers for ids below 64 and to the eviction entries above. The lookup
// carries the sender, opcode and beat, because a line is found only for the
// agent that owes that data.

module sch_snp (
    clk,
    rst_n,
    strap_slice_id,
    pipe_snp_valid_s4,
    pipe_snp_kind_s4,
    pipe_snp_vec_s4,
    pipe_snp_xid_s4,
    pipe_snp_addr_s4,
    pipe_snp_fwd_s4,
    pipe_snp_fwd_node_s4,
    pipe_snp_fwd_txn_s4,
    pipe_snp_mirrored_s4,
    evict_snp_valid,
    evict_snp_id,
    evict_snp_vec,
    evict_snp_line,
    evict_snp_mirrored,
    snp_egr_valid,
    snp_egr_flit,
    egr_snp_ready,
    ing_trk_rsp_valid,
    ing_trk_rsp_flit,
    ing_trk_dat_valid,
    ing_trk_dat_flit,
    ing_trk_xid,
    ing_trk_src,
    ing_trk_opcode,
    ing_trk_beat,
    trk_ing_buf,
    trk_ing_buf_ok,
    trk_ing_mask,
    snp_trk_rsp_valid,
    snp_trk_rsp_flit,
    snp_trk_dat_valid,
    snp_trk_dat_flit,
    snp_trk_xid,
    snp_trk_src,
    snp_trk_opcode,
    snp_trk_beat,
    trk_snp_buf,
    trk_snp_buf_ok,
    trk_snp_mask,
    snp_evict_rsp_valid,
    snp_evict_rsp_flit,
    snp_evict_dat_valid,
    snp_evict_dat_flit,
    snp_evict_xid,
    snp_evict_src,
    snp_evict_beat,
    evict_snp_buf,
    evict_snp_buf_ok
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  localparam SNP_KIND_W = 2;
  localparam [SNP_KIND_W-1:0] SNP_KIND_INV = 2'd1;
  localparam [SNP_KIND_W-1:0] SNP_KIND_DGD = 2'd2;
  localparam QUEUE_W = 1 + SNP_KIND_W + AGENTS + XID_W + LINE_ADDR_W;
  localparam XID_EVICT_BIT = XID_W - 1;
  localparam QUEUES = 2;
  localparam QUEUE_TRK = 0;
  localparam QUEUE_EVICT = 1;
  localparam FWD_W = 1 + NODE_W + TXN_W;

  input clk;
  input rst_n;
  input [SLICE_W-1:0] strap_slice_id;
  input pipe_snp_valid_s4;
  input [SNP_KIND_W-1:0] pipe_snp_kind_s4;
  input [AGENTS-1:0] pipe_snp_vec_s4;
  input [XID_W-1:0] pipe_snp_xid_s4;
  // Snoops name the line, the offset is sent as zero
  /* verilator lint_off UNUSEDSIGNAL */
  input [ADDR_W-1:0] pipe_snp_addr_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  input pipe_snp_fwd_s4;
  input [NODE_W-1:0] pipe_snp_fwd_node_s4;
  input [TXN_W-1:0] pipe_snp_fwd_txn_s4;
  input pipe_snp_mirrored_s4;
  input evict_snp_valid;
  input [EVICT_W-1:0] evict_snp_id;
  input [AGENTS-1:0] evict_snp_vec;
  input [LINE_ADDR_W-1:0] evict_snp_line;
  input evict_snp_mirrored;
  output snp_egr_valid;
  output [SNP_W-1:0] snp_egr_flit;
  input egr_snp_ready;
  input ing_trk_rsp_valid;
  input [RSP_W-1:0] ing_trk_rsp_flit;
  input ing_trk_dat_valid;
  input [DAT_W-1:0] ing_trk_dat_flit;
  input [XID_W-1:0] ing_trk_xid;
  input [AGENT_W-1:0] ing_trk_src;
  input [DAT_OPC_W-1:0] ing_trk_opcode;
  input ing_trk_beat;
  output [DBUF_W-1:0] trk_ing_buf;
  output trk_ing_buf_ok;
  output [MASK_W-1:0] trk_ing_mask;
  output snp_trk_rsp_valid;
  output [RSP_W-1:0] snp_trk_rsp_flit;
  output snp_trk_dat_valid;
  output [DAT_W-1:0] snp_trk_dat_flit;
  output [TRK_W-1:0] snp_trk_xid;
  output [AGENT_W-1:0] snp_trk_src;
  output [DAT_OPC_W-1:0] snp_trk_opcode;
  output snp_trk_beat;
  input [DBUF_W-1:0] trk_snp_buf;
  input trk_snp_buf_ok;
  input [MASK_W-1:0] trk_snp_mask;
  output snp_evict_rsp_valid;
  output [RSP_W-1:0] snp_evict_rsp_flit;
  output snp_evict_dat_valid;
  output [DAT_W-1:0] snp_evict_dat_flit;
  output [EVICT_W-1:0] snp_evict_xid;
  output [AGENT_W-1:0] snp_evict_src;
  output snp_evict_beat;
  input [DBUF_W-1:0] evict_snp_buf;
  input evict_snp_buf_ok;

  wire [NODE_W-1:0] own_node = SLICE_NODE_BASE[NODE_W-1:0] + {{(NODE_W - SLICE_W) {1'b0}},
      strap_slice_id};

  // ---------------------------------------------------------------------
  // Snoop queues, one for the trackers and one for the eviction entries

  wire [XID_W-1:0] evict_xid = EVICT_XID_BASE[XID_W-1:0] + {{(XID_W - EVICT_W) {1'b0}},
      evict_snp_id};

  // Tracker snoops queue their ids, and each id keeps its snoop in flops of
  // its own, because a 64-deep queue of whole snoops is too large a memory
  wire [QUEUE_W-1:0] trk_in = {
    pipe_snp_mirrored_s4,
    pipe_snp_kind_s4,
    pipe_snp_vec_s4,
    pipe_snp_xid_s4,
    pipe_snp_addr_s4[ADDR_W-1:LINE_OFS_W]
  };
  wire [QUEUE_W-1:0] trk_slot[0:TRACKERS-1];
  wire [TRK_W-1:0] trk_head_id;
  wire [QUEUE_W-1:0] evict_in = {
    evict_snp_mirrored, SNP_KIND_INV, evict_snp_vec, evict_xid, evict_snp_line
  };

  genvar g;
  generate
    for (g = 0; g < TRACKERS; g = g + 1) begin : g_slot
      localparam [TRK_W-1:0] ID = g;
      reg [QUEUE_W-1:0] slot;
      always @(posedge clk) begin
        if (pipe_snp_valid_s4 && (pipe_snp_xid_s4[TRK_W-1:0] == ID)) begin
          slot <= trk_in;
        end
      end
      assign trk_slot[g] = slot;
    end
  endgenerate

  // Forward target of a tracker snoop, beside its slot
  wire [FWD_W-1:0] fwd_slot[0:TRACKERS-1];
  generate
    for (g = 0; g < TRACKERS; g = g + 1) begin : g_fwd_slot
      localparam [TRK_W-1:0] ID = g;
      reg [FWD_W-1:0] slot;
      always @(posedge clk) begin
        if (pipe_snp_valid_s4 && (pipe_snp_xid_s4[TRK_W-1:0] == ID)) begin
          slot <= {pipe_snp_fwd_s4, pipe_snp_fwd_node_s4, pipe_snp_fwd_txn_s4};
        end
      end
      assign fwd_slot[g] = slot;
    end
  endgenerate

  wire [QUEUE_W-1:0] evict_head;
  wire trk_empty;
  wire evict_empty;
  wire [QUEUES-1:0] queue_req = {!evict_empty, !trk_empty};
  wire [QUEUES-1:0] queue_arb;

  // A refused flit keeps its queue until egress takes it
  reg queue_hold;
  reg [QUEUES-1:0] queue_hold_grant;
  wire [QUEUES-1:0] queue_grant = queue_hold ? queue_hold_grant : queue_arb;
  wire queue_any = |queue_req;
  wire send = queue_any && egr_snp_ready;

  sch_rr_arb #(
      .N(QUEUES)
  ) u_queue_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(queue_req),
      .advance(send && !queue_hold),
      .grant(queue_arb)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_hold <= 1'b0;
      queue_hold_grant <= {QUEUES{1'b0}};
    end else begin
      queue_hold <= queue_any && !egr_snp_ready;
      queue_hold_grant <= queue_grant;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sch_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(TRACKERS)
  ) u_trk_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(pipe_snp_valid_s4),
      .push_data(pipe_snp_xid_s4[TRK_W-1:0]),
      .pop(send && queue_grant[QUEUE_TRK]),
      .pop_data(trk_head_id),
      .empty(trk_empty),
      .full(),
      .count()
  );

  sch_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(EVICT_ENTRIES)
  ) u_evict_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(evict_snp_valid),
      .push_data(evict_in),
      .pop(send && queue_grant[QUEUE_EVICT]),
      .pop_data(evict_head),
      .empty(evict_empty),
      .full(),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [QUEUE_W-1:0] queue_head = queue_grant[QUEUE_EVICT] ? evict_head : trk_slot[trk_head_id];
  wire head_mirrored = queue_head[QUEUE_W-1];
  wire [SNP_KIND_W-1:0] head_kind = queue_head[QUEUE_W-2-:SNP_KIND_W];
  wire [AGENTS-1:0] head_vec = queue_head[XID_W+LINE_ADDR_W+:AGENTS];
  wire [XID_W-1:0] head_xid = queue_head[LINE_ADDR_W+:XID_W];
  wire [LINE_ADDR_W-1:0] head_line = queue_head[LINE_ADDR_W-1:0];
  wire [FWD_W-1:0] head_fwd_slot = fwd_slot[trk_head_id];
  wire head_fwd = queue_grant[QUEUE_TRK] && head_fwd_slot[FWD_W-1];
  wire head_dgd = (head_kind == SNP_KIND_DGD);
  reg [SNP_OPC_W-1:0] head_opc;
  always @(*) begin
    if (head_fwd) begin
      head_opc = head_dgd ? SNP_DGD_FWD : SNP_INV_FWD;
    end else begin
      head_opc = head_dgd ? SNP_DGD : SNP_INV;
    end
  end

  reg [SNP_W-1:0] flit;
  always @(*) begin
    flit = {SNP_W{1'b0}};
    flit[SNP_OPC_LSB+:SNP_OPC_W] = head_opc;
    flit[SNP_SRC_LSB+:NODE_W] = own_node;
    flit[SNP_VEC_LSB+:AGENTS] = head_vec;
    flit[SNP_XID_LSB+:XID_W] = head_xid;
    flit[SNP_ADDR_LSB+:ADDR_W] = {head_line, {LINE_OFS_W{1'b0}}};
    if (head_fwd) begin
      flit[SNP_FWD_NODE_LSB+:NODE_W] = head_fwd_slot[TXN_W+:NODE_W];
      flit[SNP_FWD_TXN_LSB+:TXN_W] = head_fwd_slot[TXN_W-1:0];
      flit[SNP_FWD_STATE_LSB+:DAT_STATE_W] = head_dgd ? GRANT_S : GRANT_E;
    end
    flit[SNP_MIRRORED_LSB] = head_mirrored;
  end

  assign snp_egr_valid = queue_any;
  assign snp_egr_flit  = flit;

  // ---------------------------------------------------------------------
  // Answers by id

  wire rsp_to_evict = ing_trk_rsp_flit[RSP_XID_LSB+XID_EVICT_BIT];
  wire dat_to_evict = ing_trk_dat_flit[DAT_XID_LSB+XID_EVICT_BIT];
  wire xid_evict = ing_trk_xid[XID_EVICT_BIT];

  assign snp_trk_rsp_valid = ing_trk_rsp_valid && !rsp_to_evict;
  assign snp_evict_rsp_valid = ing_trk_rsp_valid && rsp_to_evict;
  assign snp_trk_rsp_flit = ing_trk_rsp_flit;
  assign snp_evict_rsp_flit = ing_trk_rsp_flit;

  assign snp_trk_dat_valid = ing_trk_dat_valid && !dat_to_evict;
  assign snp_evict_dat_valid = ing_trk_dat_valid && dat_to_evict;
  assign snp_trk_dat_flit = ing_trk_dat_flit;
  assign snp_evict_dat_flit = ing_trk_dat_flit;

  assign snp_trk_xid = ing_trk_xid[TRK_W-1:0];
  assign snp_evict_xid = ing_trk_xid[EVICT_W-1:0];
  assign snp_trk_src = ing_trk_src;
  assign snp_trk_opcode = ing_trk_opcode;
  assign snp_evict_src = ing_trk_src;
  assign snp_trk_beat = ing_trk_beat;
  assign snp_evict_beat = ing_trk_beat;
  assign trk_ing_buf = xid_evict ? evict_snp_buf : trk_snp_buf;
  assign trk_ing_buf_ok = xid_evict ? evict_snp_buf_ok : trk_snp_buf_ok;
  assign trk_ing_mask = xid_evict ? {MASK_W{1'b1}} : trk_snp_mask;

endmodule
