// DAT in: owner writebacks, IO write data and recovery data go into the data buffer line of
// their tracker, and copies for the partner's mirror go to the mirror role. Beat 0 of a victim
// waits in a per-agent staging RAM, and the victim takes a data buffer line only when its beat 1
// reaches the head. That beat is written at once, the staged beat follows the next cycle, and the
// line then goes to the pipe. Beats of one message arrive in order per source, and anything else
// is dropped for logging. A taken owner writeback is announced to its tracker or eviction entry a
// cycle later, and the entry then treats it as the agent's answer until its header arrives.

module sch_ingress_dat (
    clk,
    rst_n,
    strap_slice_id,
    strap_partner_id,
    min_promoted,
    own_node,
    partner_node,
    dat_valid,
    dat_head,
    dat_pop,
    dat_drop,
    hold_busy,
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
    ack_src,
    ack_xid,
    ack_wb_open,
    ing_wb_valid,
    ing_wb_src,
    ing_wb_xid
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_hash.vh"

  parameter MIRROR_EN = 1;

  input clk;
  input rst_n;
  input [SLICE_W-1:0] strap_slice_id;
  input [SLICE_W-1:0] strap_partner_id;
  input min_promoted;
  input [NODE_W-1:0] own_node;
  input [NODE_W-1:0] partner_node;
  input dat_valid;
  input [DAT_W-1:0] dat_head;
  output dat_pop;
  output dat_drop;
  input hold_busy;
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
  output reg ing_trk_dat_valid;
  output reg [DAT_W-1:0] ing_trk_dat_flit;
  input dbuf_ing_avail;
  output ing_dbuf_want;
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
  input [NODE_W-1:0] ack_src;
  input [XID_W-1:0] ack_xid;
  output ack_wb_open;
  output reg ing_wb_valid;
  output reg [AGENT_W-1:0] ing_wb_src;
  output reg [XID_W-1:0] ing_wb_xid;

  wire [DAT_OPC_W-1:0] dat_opc = dat_head[DAT_OPC_LSB+:DAT_OPC_W];
  wire [NODE_W-1:0] dat_src = dat_head[DAT_SRC_LSB+:NODE_W];
  wire [NODE_W-1:0] dat_tgt = dat_head[DAT_TGT_LSB+:NODE_W];
  wire [XID_W-1:0] dat_xid = dat_head[DAT_XID_LSB+:XID_W];
  wire [LINE_ADDR_W-1:0] dat_line = dat_head[DAT_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W];
  wire dat_beat = dat_head[DAT_BEAT_LSB];
  wire dat_hdr_only = dat_head[DAT_HDR_ONLY_LSB];
  wire [SLICE_W-1:0] dat_slice = slice_of_line(dat_line);
  // After promotion the partner's lines are home lines here
  wire dat_partner = (MIRROR_EN != 0) && (dat_slice == strap_partner_id);
  wire dat_home = (dat_slice == strap_slice_id) || (dat_partner && min_promoted);
  wire dat_mirror = !dat_home && dat_partner;
  wire dat_tgt_ok = (dat_tgt == own_node);
  wire dat_from_agent = (dat_src < AGENTS[NODE_W-1:0]);
  wire dat_from_partner = (MIRROR_EN != 0) && (dat_src == partner_node);
  wire [AGENT_W-1:0] dat_agent = dat_src[AGENT_W-1:0];

  // Per source: beat 1 awaited, its beat 0 dropped, and the id and opcode of its beat 0
  reg [AGENTS-1:0] dat_mid;
  reg dat_mid_partner;
  reg [AGENTS-1:0] dat_skip;
  reg dat_skip_partner;
  reg [XID_W-1:0] msg_xid[0:AGENTS-1];
  reg [XID_W-1:0] msg_xid_partner;
  reg [DAT_OPC_W-1:0] msg_opc[0:AGENTS-1];
  reg [DAT_OPC_W-1:0] msg_opc_partner;

  wire dat_in_msg = dat_from_agent ? dat_mid[dat_agent] : dat_mid_partner;
  wire dat_order_ok = dat_hdr_only ? (!dat_beat && !dat_in_msg) : (dat_beat == dat_in_msg);
  // A beat 1 is taken only behind a taken beat 0 of the same message
  wire dat_in_skip = dat_from_agent ? dat_skip[dat_agent] : dat_skip_partner;
  wire [XID_W-1:0] dat_in_xid = dat_from_agent ? msg_xid[dat_agent] : msg_xid_partner;
  wire [DAT_OPC_W-1:0] dat_in_opc = dat_from_agent ? msg_opc[dat_agent] : msg_opc_partner;
  wire dat_same_msg = (dat_xid == dat_in_xid) && (dat_opc == dat_in_opc);
  wire dat_take_ok = dat_order_ok && !(dat_beat && (dat_in_skip || !dat_same_msg));

  // Victim staging state: beat 0 held per agent, the line taken for the victim at the head, and
  // the staged beat still to be written
  reg [AGENTS-1:0] vic_staged;
  reg vic_line_held;
  reg [DBUF_W-1:0] vic_line_q;
  reg vic_fill_valid;
  reg [DBUF_W-1:0] vic_fill_line;
  reg [DAT_W-1:0] vic_fill_header;
  reg vic_fill_poison;
  reg [AGENTS-1:0] stage_poison;
  wire [DATA_W-1:0] stage_rdata;

  wire dat_owner_wb = ((dat_opc == DAT_INV_WB) || (dat_opc == DAT_DGD_WB)) && dat_from_agent
      && (dat_xid < XIDS[XID_W-1:0]);
  wire dat_io_wr = (dat_opc == DAT_IO_WR_DATA) && dat_from_agent && !dat_hdr_only
      && (dat_xid < TRACKERS[XID_W-1:0]);
  wire dat_recovery = (dat_opc == DAT_RECOVERY_DATA) && dat_from_partner && !dat_hdr_only
      && (dat_xid < TRACKERS[XID_W-1:0]);
  // The entry learns of a taken writeback a cycle late, and a header-only one reaches it a cycle
  // late too, so in that cycle we refuse a further beat 0 or header-only writeback here
  wire dat_wb_again = dat_owner_wb && !dat_beat && ing_wb_valid && (ing_wb_src == dat_agent) &&
      (ing_wb_xid == dat_xid);
  wire dat_to_trk = dat_home && dat_tgt_ok && dat_take_ok && trk_ing_buf_ok && !dat_wb_again
      && (dat_owner_wb || dat_io_wr || dat_recovery);
  wire dat_victim = dat_home && dat_tgt_ok && dat_take_ok && (dat_opc == DAT_VICTIM_WB)
      && dat_from_agent;
  wire dat_copy = dat_mirror && dat_tgt_ok && ((dat_from_agent && ((dat_opc == DAT_VICTIM_WB)
      || (dat_opc == DAT_INV_WB) || (dat_opc == DAT_DGD_WB))) || (dat_from_partner
      && (dat_opc == DAT_HOME_DATA)));
  wire vic_staged_ok = !dat_beat || vic_staged[dat_agent];
  wire dat_bad = !dat_to_trk && !(dat_victim && vic_staged_ok) && !dat_copy;

  wire vic_out_free = !ing_pipe_vic_valid;
  wire vic_data = dat_victim && !dat_hdr_only;
  wire vic_open = dat_valid && vic_data && !dat_beat;
  wire vic_close = dat_valid && vic_data && dat_beat && vic_staged[dat_agent] && !vic_fill_valid;

  // Victim close: beat 1 goes to a new line while the staged beat is read
  wire vic_close_ok = vic_close && vic_out_free && (vic_line_held || dbuf_ing_avail);
  wire dat_trk_write = dat_valid && dat_to_trk && !dat_hdr_only && !vic_fill_valid;
  wire dat_wr_valid = dat_trk_write || vic_close_ok;
  wire dat_written = dat_wr_valid && dbuf_ing_wr_ready;
  wire vic_closed = vic_close_ok && dbuf_ing_wr_ready;
  wire vic_filled = vic_fill_valid && dbuf_ing_wr_ready;

  assign ing_trk_xid = dat_xid;
  assign ing_trk_src = dat_agent;
  assign ing_trk_opcode = dat_opc;
  assign ing_trk_beat = dat_beat;
  assign ing_dbuf_want = vic_close && vic_out_free && !vic_line_held;
  assign ing_dbuf_alloc = ing_dbuf_want && dbuf_ing_avail;
  assign ing_dbuf_wr_valid = vic_fill_valid || dat_wr_valid;
  assign ing_dbuf_wr_line = vic_fill_valid ? vic_fill_line : vic_close ?
      (vic_line_held ? vic_line_q : dbuf_ing_line) : trk_ing_buf;
  assign ing_dbuf_wr_beat = !vic_fill_valid && dat_beat;
  assign ing_dbuf_wr_data = vic_fill_valid ? stage_rdata : dat_head[DAT_DATA_LSB+:DATA_W];
  assign ing_dbuf_wr_be = (!vic_fill_valid && dat_io_wr && dat_to_trk) ?
      trk_ing_mask[dat_beat*BEAT_BYTES+:BEAT_BYTES] : {BEAT_BYTES{1'b1}};
  assign ing_dbuf_wr_merge = !vic_fill_valid && dat_owner_wb;
  assign ing_dbuf_wr_poison = vic_fill_valid ? vic_fill_poison : dat_head[DAT_POISON_LSB];

  assign ing_min_dat_valid = dat_valid && dat_copy;
  assign ing_min_dat_flit = dat_head;

  wire dat_trk_header = dat_valid && dat_to_trk && dat_hdr_only;
  wire dat_vic_header = dat_valid && dat_victim && dat_hdr_only && vic_out_free && !vic_fill_valid;
  assign dat_drop = dat_valid && dat_bad && !hold_busy;
  assign dat_pop = dat_written || vic_open || dat_trk_header || dat_vic_header || dat_drop
      || (ing_min_dat_valid && min_ing_dat_ready);

  wire dat_last = dat_trk_header || (dat_written && dat_to_trk && dat_beat);
  wire dat_beat_taken = dat_written || vic_open;
  // A dropped beat that came in order still moves its sender on, and the beat 1 of a dropped
  // beat 0 then goes as well
  wire dat_beat_dropped = dat_drop && !dat_hdr_only && dat_order_ok &&
      (dat_from_agent || dat_from_partner);
  wire dat_beat_moved = dat_beat_taken || dat_beat_dropped;

  // Writeback taken as an answer, its beat 0 written or its header-only flit taken
  wire wb_begin = dat_trk_write && dbuf_ing_wr_ready && dat_owner_wb && !dat_beat;
  wire wb_now = wb_begin || (dat_trk_header && dat_owner_wb);

  // The entry's own record is visible two cycles after the take, so we flag an ack that meets
  // the writeback in the take cycle or in the cycle of the event
  wire ack_from_agent = (ack_src < AGENTS[NODE_W-1:0]);
  wire [AGENT_W-1:0] ack_agent = ack_src[AGENT_W-1:0];
  assign ack_wb_open = ack_from_agent && ((ing_wb_valid && (ing_wb_src == ack_agent) &&
      (ing_wb_xid == ack_xid)) || (wb_now && (dat_agent == ack_agent) && (dat_xid == ack_xid)));
  wire vic_present = dat_vic_header || vic_filled;

  wire [DAT_W-1:0] dat_header = {{DATA_W{1'b0}}, dat_head[DAT_DATA_LSB-1:0]};

  // Staging, one beat per agent, with its poison bit in flops
  sch_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(AGENTS)
  ) u_stage (
      .clk  (clk),
      .re   (vic_close),
      .raddr(dat_agent),
      .rdata(stage_rdata),
      .we   (vic_open),
      .waddr(dat_agent),
      .wdata(dat_head[DAT_DATA_LSB+:DATA_W])
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_mid <= {AGENTS{1'b0}};
      dat_mid_partner <= 1'b0;
      dat_skip <= {AGENTS{1'b0}};
      dat_skip_partner <= 1'b0;
      ing_wb_valid <= 1'b0;
      vic_staged <= {AGENTS{1'b0}};
      vic_line_held <= 1'b0;
      vic_fill_valid <= 1'b0;
      ing_trk_dat_valid <= 1'b0;
      ing_pipe_vic_valid <= 1'b0;
    end else begin
      if (dat_beat_moved) begin
        if (dat_from_agent) begin
          dat_mid[dat_agent] <= !dat_beat;
          dat_skip[dat_agent] <= dat_beat_dropped && !dat_beat;
          vic_staged[dat_agent] <= vic_open;
        end else begin
          dat_mid_partner  <= !dat_beat;
          dat_skip_partner <= dat_beat_dropped && !dat_beat;
        end
      end
      if (ing_dbuf_alloc && !dbuf_ing_wr_ready) begin
        vic_line_held <= 1'b1;
      end else if (vic_closed) begin
        vic_line_held <= 1'b0;
      end
      if (vic_closed) begin
        vic_fill_valid <= 1'b1;
      end else if (vic_filled) begin
        vic_fill_valid <= 1'b0;
      end
      ing_trk_dat_valid <= dat_last;
      ing_wb_valid <= wb_now;
      if (vic_present) begin
        ing_pipe_vic_valid <= 1'b1;
      end else if (pipe_ing_vic_ready) begin
        ing_pipe_vic_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_dbuf_alloc) begin
      vic_line_q <= dbuf_ing_line;
    end
    if (vic_open) begin
      stage_poison[dat_agent] <= dat_head[DAT_POISON_LSB];
    end
    if (dat_beat_taken && !dat_beat) begin
      if (dat_from_agent) begin
        msg_xid[dat_agent] <= dat_xid;
        msg_opc[dat_agent] <= dat_opc;
      end else begin
        msg_xid_partner <= dat_xid;
        msg_opc_partner <= dat_opc;
      end
    end
    if (vic_closed) begin
      vic_fill_line   <= ing_dbuf_wr_line;
      vic_fill_header <= dat_header;
      vic_fill_poison <= stage_poison[dat_agent];
    end
    if (dat_last) begin
      ing_trk_dat_flit <= dat_header;
    end
    if (wb_now) begin
      ing_wb_src <= dat_agent;
      ing_wb_xid <= dat_xid;
    end
    if (vic_present) begin
      ing_pipe_vic_flit <= vic_filled ? vic_fill_header : dat_header;
      ing_pipe_vic_buf <= vic_filled ? vic_fill_line : {DBUF_W{1'b0}};
      ing_pipe_vic_has_data <= vic_filled;
    end
  end

endmodule
