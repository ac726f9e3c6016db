// DAT in: owner writebacks, IO write data and recovery data go into the data buffer line of
// their tracker, victims take a line of their own and are handed to the pipe once both beats are
// in, and copies for the partner's mirror go to the mirror role. Beats of one message arrive in
// order per source, and anything else is dropped for logging.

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
    min_ing_dat_ready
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
  assign dat_drop = dat_valid && dat_bad && !hold_busy;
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

endmodule
