// The trackers' DAT grants and RSP messages to egress. A round-robin pick chooses a tracker for
// each channel and we build its header from that tracker's fields. A memory read that completes
// while no DAT grant waits goes to egress in the same cycle, and egress reports the DAT lines it
// has sent in the order it took them.

module sch_trk_egr (
    clk,
    rst_n,
    own_node,
    partner_node,
    lines,
    data_lines,
    requesters,
    txns,
    masks,
    mirrored,
    forwarded,
    dat_req,
    dat_fast_ok,
    dat_opcodes,
    dat_states,
    rsp_req,
    rsp_opcodes,
    rsp_poison,
    mem_rd_home,
    mem_rd_id,
    amo_rsp_word,
    trk_egr_dat_valid,
    trk_egr_dat_hdr,
    trk_egr_dat_buf,
    trk_egr_dat_hdr_only,
    trk_egr_dat_fwd,
    egr_trk_dat_ready,
    egr_trk_dat_sent,
    trk_egr_rsp_valid,
    trk_egr_rsp_flit,
    egr_trk_rsp_ready,
    dat_taken,
    dat_sent,
    rsp_taken,
    rsp_sel_id
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  localparam SENT_DEPTH = 4;

  input clk;
  input rst_n;
  input [NODE_W-1:0] own_node;
  input [NODE_W-1:0] partner_node;
  input [TRACKERS*LINE_ADDR_W-1:0] lines;
  input [TRACKERS*DBUF_W-1:0] data_lines;
  input [TRACKERS*NODE_W-1:0] requesters;
  input [TRACKERS*TXN_W-1:0] txns;
  input [TRACKERS*MASK_W-1:0] masks;
  input [TRACKERS-1:0] mirrored;
  input [TRACKERS-1:0] forwarded;
  input [TRACKERS-1:0] dat_req;
  input [TRACKERS-1:0] dat_fast_ok;
  input [TRACKERS*DAT_OPC_W-1:0] dat_opcodes;
  input [TRACKERS*DAT_STATE_W-1:0] dat_states;
  input [TRACKERS-1:0] rsp_req;
  input [TRACKERS*RSP_OPC_W-1:0] rsp_opcodes;
  input [TRACKERS-1:0] rsp_poison;
  input mem_rd_home;
  input [TRK_W-1:0] mem_rd_id;
  input [WORD_IDX_W-1:0] amo_rsp_word;
  output trk_egr_dat_valid;
  output [DAT_W-1:0] trk_egr_dat_hdr;
  output [DBUF_W-1:0] trk_egr_dat_buf;
  output trk_egr_dat_hdr_only;
  output trk_egr_dat_fwd;
  input egr_trk_dat_ready;
  input egr_trk_dat_sent;
  output trk_egr_rsp_valid;
  output [RSP_W-1:0] trk_egr_rsp_flit;
  input egr_trk_rsp_ready;
  output [TRACKERS-1:0] dat_taken;
  output [TRACKERS-1:0] dat_sent;
  output [TRACKERS-1:0] rsp_taken;
  output [TRK_W-1:0] rsp_sel_id;

  genvar g;

  // ---------------------------------------------------------------------
  // DAT grants to egress

  wire dat_any;
  wire [TRACKERS-1:0] dat_arb_grant;
  wire [TRK_W-1:0] dat_arb_id;

  // A read that completes while no grant is waiting goes to egress in the
  // same cycle, because a pending bit and a pick would cost a cycle
  wire dat_fast = !dat_any && mem_rd_home && dat_fast_ok[mem_rd_id];
  wire [TRK_W-1:0] dat_sel_id = dat_fast ? mem_rd_id : dat_arb_id;

  sch_trk_arb u_dat_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(dat_req),
      .advance(egr_trk_dat_ready && !dat_fast),
      .grant(dat_arb_grant),
      .grant_id(dat_arb_id),
      .any(dat_any)
  );

  wire [DAT_OPC_W-1:0] dat_sel_opc = dat_opcodes[dat_sel_id*DAT_OPC_W+:DAT_OPC_W];
  wire dat_sel_xid_used = (dat_sel_opc != DAT_IO_RD_DATA);

  // Target, txn and mirrored bit per tracker, so the header pick stays one mux deep
  wire [NODE_W-1:0] dat_target[0:TRACKERS-1];
  wire [TXN_W-1:0] dat_txn[0:TRACKERS-1];
  wire [TRACKERS-1:0] dat_mirrored;
  generate
    for (g = 0; g < TRACKERS; g = g + 1) begin : g_dat_fields
      wire [DAT_OPC_W-1:0] opcode = dat_opcodes[g*DAT_OPC_W+:DAT_OPC_W];
      wire home_data = (opcode == DAT_HOME_DATA);
      assign dat_target[g] = home_data ? partner_node : requesters[g*NODE_W+:NODE_W];
      assign dat_txn[g] = home_data ? {TXN_W{1'b0}} : txns[g*TXN_W+:TXN_W];
      assign dat_mirrored[g] = mirrored[g] && ((opcode == DAT_DATA_ACK) || (opcode == DAT_OWN_ACK));
    end
  endgenerate

  reg [DAT_W-1:0] dat_hdr;
  always @(*) begin
    dat_hdr = {DAT_W{1'b0}};
    dat_hdr[DAT_OPC_LSB+:DAT_OPC_W] = dat_sel_opc;
    dat_hdr[DAT_SRC_LSB+:NODE_W] = own_node;
    dat_hdr[DAT_TGT_LSB+:NODE_W] = dat_target[dat_sel_id];
    dat_hdr[DAT_TXN_LSB+:TXN_W] = dat_txn[dat_sel_id];
    dat_hdr[DAT_XID_LSB+:XID_W] = dat_sel_xid_used ? {1'b0, dat_sel_id} : {XID_W{1'b0}};
    dat_hdr[DAT_ADDR_LSB+:ADDR_W] = {
      lines[dat_sel_id*LINE_ADDR_W+:LINE_ADDR_W], {LINE_OFS_W{1'b0}}
    };
    dat_hdr[DAT_STATE_LSB+:DAT_STATE_W] = dat_states[dat_sel_id*DAT_STATE_W+:DAT_STATE_W];
    dat_hdr[DAT_MIRRORED_LSB] = dat_mirrored[dat_sel_id];
  end

  assign trk_egr_dat_valid = dat_any || dat_fast;
  assign trk_egr_dat_hdr = dat_hdr;
  assign trk_egr_dat_buf = data_lines[dat_sel_id*DBUF_W+:DBUF_W];
  assign trk_egr_dat_hdr_only = 1'b0;
  assign trk_egr_dat_fwd = forwarded[dat_sel_id];

  generate
    for (g = 0; g < TRACKERS; g = g + 1) begin : g_dat_taken
      localparam [TRK_W-1:0] ID = g;
      assign dat_taken[g] = egr_trk_dat_ready && (dat_fast ? (mem_rd_id == ID) : dat_arb_grant[g]);
    end
  endgenerate

  // Egress reports lines sent in the order it accepted them
  wire [TRK_W-1:0] sent_id;
  /* verilator lint_off PINCONNECTEMPTY */
  sch_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(SENT_DEPTH)
  ) u_sent (
      .clk(clk),
      .rst_n(rst_n),
      .push(egr_trk_dat_ready),
      .push_data(dat_sel_id),
      .pop(egr_trk_dat_sent),
      .pop_data(sent_id),
      .empty(),
      .full(),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  generate
    for (g = 0; g < TRACKERS; g = g + 1) begin : g_dat_sent
      localparam [TRK_W-1:0] ID = g;
      assign dat_sent[g] = egr_trk_dat_sent && (sent_id == ID);
    end
  endgenerate

  // ---------------------------------------------------------------------
  // RSP messages to egress

  wire rsp_any;
  wire [TRACKERS-1:0] rsp_arb_grant;

  sch_trk_arb u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_req),
      .advance(egr_trk_rsp_ready),
      .grant(rsp_arb_grant),
      .grant_id(rsp_sel_id),
      .any(rsp_any)
  );

  wire [RSP_OPC_W-1:0] rsp_sel_opc = rsp_opcodes[rsp_sel_id*RSP_OPC_W+:RSP_OPC_W];

  reg [RSP_W-1:0] rsp_flit;
  always @(*) begin
    rsp_flit = {RSP_W{1'b0}};
    rsp_flit[RSP_OPC_LSB+:RSP_OPC_W] = rsp_sel_opc;
    rsp_flit[RSP_SRC_LSB+:NODE_W] = own_node;
    rsp_flit[RSP_TGT_LSB+:NODE_W] = requesters[rsp_sel_id*NODE_W+:NODE_W];
    rsp_flit[RSP_TXN_LSB+:TXN_W] = txns[rsp_sel_id*TXN_W+:TXN_W];
    rsp_flit[RSP_XID_LSB+:XID_W] = ((rsp_sel_opc != RSP_WR_DONE) && (rsp_sel_opc != RSP_AMO_RESP)) ?
        {1'b0, rsp_sel_id} : {XID_W{1'b0}};
    rsp_flit[RSP_ADDR_LSB+:ADDR_W] = {
      lines[rsp_sel_id*LINE_ADDR_W+:LINE_ADDR_W], {LINE_OFS_W{1'b0}}
    };
    if (rsp_sel_opc == RSP_AMO_RESP) begin
      rsp_flit[RSP_ADDR_LSB+LINE_OFS_W-WORD_IDX_W+:WORD_IDX_W] = amo_rsp_word;
      rsp_flit[RSP_VALUE_LSB+:WORD_W] = masks[rsp_sel_id*MASK_W+:MASK_W];
      rsp_flit[RSP_POISON_LSB] = rsp_poison[rsp_sel_id];
    end
  end

  assign trk_egr_rsp_valid = rsp_any;
  assign trk_egr_rsp_flit = rsp_flit;
  assign rsp_taken = egr_trk_rsp_ready ? rsp_arb_grant : {TRACKERS{1'b0}};

endmodule
