// Mirror reads of the receiver. A Fill or Fetch takes a read slot and a pool line and leaves the
// ordering engine free for the records behind it. Once its line is in the pool, the slot sends
// FillData or RecoveryData, or FillFail for a poisoned copy or a lost shadow set, and marks its
// record done. A write of
// a line whose read has not returned waits, so that it can not overtake the read in the memory master.

module sch_min_read (
    clk,
    rst_n,
    own_node,
    partner_node,
    eng_rd_start,
    eng_rd_buf,
    eng_rd_index,
    eng_rd_line,
    eng_rd_fill,
    eng_rd_xid,
    eng_rd_node,
    eng_rd_txn,
    eng_rd_lost,
    rd_eng_slot_free,
    min_mem_rd_valid,
    mem_min_rd_ready,
    min_mem_rd_line_addr,
    min_mem_rd_mirror,
    min_mem_rd_buf,
    min_mem_rd_tag,
    min_mem_rd_class,
    mem_min_rd_done,
    mem_min_rd_buf,
    mem_min_rd_poisoned,
    rd_pool_data_rd,
    rd_pool_data_idx,
    rd_pool_data_beat,
    pool_rd_data,
    rd_pool_free,
    rd_pool_free_idx,
    min_egr_dat_valid,
    min_egr_dat_flit,
    egr_min_dat_ready,
    rd_fail_valid,
    rd_fail_xid,
    rd_fail_line,
    rd_fail_node,
    rd_fail_go,
    rd_done_valid,
    rd_done_index,
    wr_line,
    rd_wr_hold
);
  `include "sch_params.vh"
  `include "sch_dir.vh"
  `include "sch_msg.vh"
  `include "sch_min.vh"

  // Sender states
  localparam OUT_W = 3;
  localparam [OUT_W-1:0] OUT_IDLE = 3'd0;
  localparam [OUT_W-1:0] OUT_FAIL = 3'd1;
  localparam [OUT_W-1:0] OUT_DATA0 = 3'd2;
  localparam [OUT_W-1:0] OUT_DATA1 = 3'd3;
  localparam [OUT_W-1:0] OUT_DATA2 = 3'd4;
  localparam [OUT_W-1:0] OUT_SEND0 = 3'd5;
  localparam [OUT_W-1:0] OUT_SEND1 = 3'd6;

  input clk;
  input rst_n;
  input [NODE_W-1:0] own_node;
  input [NODE_W-1:0] partner_node;

  // New read from the engine
  input eng_rd_start;
  input [MIN_DESC_W-1:0] eng_rd_buf;
  input [MIN_STREAM_W-1:0] eng_rd_index;
  input [LINE_ADDR_W-1:0] eng_rd_line;
  input eng_rd_fill;
  input [XID_W-1:0] eng_rd_xid;
  input [NODE_W-1:0] eng_rd_node;
  input [TXN_W-1:0] eng_rd_txn;
  input eng_rd_lost;
  output rd_eng_slot_free;

  // Memory reads
  output min_mem_rd_valid;
  input mem_min_rd_ready;
  output [LINE_ADDR_W-1:0] min_mem_rd_line_addr;
  output min_mem_rd_mirror;
  output [DBUF_W-1:0] min_mem_rd_buf;
  output [MEM_TAG_W-1:0] min_mem_rd_tag;
  output [MEM_CLASS_W-1:0] min_mem_rd_class;
  input mem_min_rd_done;
  input [DBUF_W-1:0] mem_min_rd_buf;
  input mem_min_rd_poisoned;

  // Pool lines
  output rd_pool_data_rd;
  output [MIN_DESC_W-1:0] rd_pool_data_idx;
  output [BEAT_W-1:0] rd_pool_data_beat;
  input [DATA_W-1:0] pool_rd_data;
  output rd_pool_free;
  output [MIN_DESC_W-1:0] rd_pool_free_idx;

  // FillData and RecoveryData
  output min_egr_dat_valid;
  output reg [DAT_W-1:0] min_egr_dat_flit;
  input egr_min_dat_ready;

  // FillFail, sent by the receiver's RSP port
  output rd_fail_valid;
  output [XID_W-1:0] rd_fail_xid;
  output [LINE_ADDR_W-1:0] rd_fail_line;
  output [NODE_W-1:0] rd_fail_node;
  input rd_fail_go;

  // Record finished
  output rd_done_valid;
  output [MIN_STREAM_W-1:0] rd_done_index;

  // Write hold
  input [LINE_ADDR_W-1:0] wr_line;
  output rd_wr_hold;

  integer i;

  // Slots
  reg [MIN_READS-1:0] valid_q;
  reg [MIN_READS-1:0] issued_q;
  reg [MIN_READS-1:0] back_q;
  reg [MIN_READS-1:0] poison_q;
  reg [MIN_READS-1:0] fill_q;
  reg [MIN_READS-1:0] lost_q;
  reg [MIN_DESC_W-1:0] buf_q[0:MIN_READS-1];
  reg [MIN_STREAM_W-1:0] index_q[0:MIN_READS-1];
  reg [LINE_ADDR_W-1:0] line_q[0:MIN_READS-1];
  reg [XID_W-1:0] xid_q[0:MIN_READS-1];
  reg [NODE_W-1:0] node_q[0:MIN_READS-1];
  reg [TXN_W-1:0] txn_q[0:MIN_READS-1];

  // Lowest free slot, lowest slot still to issue, lowest slot with its data back
  reg [MIN_READ_W-1:0] new_slot;
  reg [MIN_READ_W-1:0] issue_pick;
  reg [MIN_READ_W-1:0] back_pick;
  reg [MIN_READS-1:0] wr_match;
  always @(*) begin
    new_slot   = {MIN_READ_W{1'b0}};
    issue_pick = {MIN_READ_W{1'b0}};
    back_pick  = {MIN_READ_W{1'b0}};
    for (i = MIN_READS - 1; i >= 0; i = i - 1) begin
      if (!valid_q[i]) begin
        new_slot = i[MIN_READ_W-1:0];
      end
      if (valid_q[i] && !issued_q[i]) begin
        issue_pick = i[MIN_READ_W-1:0];
      end
      if (valid_q[i] && back_q[i]) begin
        back_pick = i[MIN_READ_W-1:0];
      end
    end
    for (i = 0; i < MIN_READS; i = i + 1) begin
      wr_match[i] = valid_q[i] && !back_q[i] && (line_q[i] == wr_line);
    end
  end

  assign rd_eng_slot_free = !(&valid_q);
  assign rd_wr_hold = |wr_match;

  // Request register: a slot is latched and held until the memory master takes it
  reg issue_busy_q;
  reg [MIN_READ_W-1:0] issue_slot_q;
  wire issue_go = issue_busy_q && mem_min_rd_ready;
  wire issue_load = !issue_busy_q && |(valid_q & ~issued_q);

  assign min_mem_rd_valid = issue_busy_q;
  assign min_mem_rd_line_addr = line_q[issue_slot_q];
  assign min_mem_rd_mirror = 1'b1;
  assign min_mem_rd_buf = buf_q[issue_slot_q];
  assign min_mem_rd_tag = {1'b1, {(MEM_TAG_W - 1 - MIN_DESC_W) {1'b0}}, buf_q[issue_slot_q]};
  assign min_mem_rd_class = fill_q[issue_slot_q] ? MEM_CLASS_MIRROR : MEM_CLASS_RECOVERY;

  // Sender
  reg [OUT_W-1:0] out_q;
  reg [MIN_READ_W-1:0] out_slot_q;
  reg [DATA_W-1:0] beat0_q;
  reg [DATA_W-1:0] beat1_q;
  wire out_load = (out_q == OUT_IDLE) && |(valid_q & back_q);
  wire send_ok = min_egr_dat_valid && egr_min_dat_ready;
  wire out_done = (rd_fail_valid && rd_fail_go) || ((out_q == OUT_SEND1) && send_ok);

  assign rd_pool_data_rd = (out_q == OUT_DATA0) || (out_q == OUT_DATA1);
  assign rd_pool_data_idx = buf_q[out_slot_q];
  assign rd_pool_data_beat = (out_q == OUT_DATA1);
  assign rd_pool_free = out_done;
  assign rd_pool_free_idx = buf_q[out_slot_q];
  assign rd_done_valid = out_done;
  assign rd_done_index = index_q[out_slot_q];
  assign rd_fail_valid = (out_q == OUT_FAIL);
  assign rd_fail_xid = xid_q[out_slot_q];
  assign rd_fail_line = line_q[out_slot_q];
  assign rd_fail_node = fill_q[out_slot_q] ? node_q[out_slot_q] : partner_node;
  assign min_egr_dat_valid = (out_q == OUT_SEND0) || (out_q == OUT_SEND1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= OUT_IDLE;
    end else begin
      case (out_q)
        OUT_IDLE: begin
          if (out_load) begin
            out_q <= poison_q[back_pick] ? OUT_FAIL : OUT_DATA0;
          end
        end
        OUT_FAIL: begin
          if (rd_fail_go) begin
            out_q <= OUT_IDLE;
          end
        end
        OUT_DATA0: out_q <= OUT_DATA1;
        OUT_DATA1: out_q <= OUT_DATA2;
        OUT_DATA2: out_q <= OUT_SEND0;
        OUT_SEND0: begin
          if (send_ok) begin
            out_q <= OUT_SEND1;
          end
        end
        OUT_SEND1: begin
          if (send_ok) begin
            out_q <= OUT_IDLE;
          end
        end
        default:   out_q <= OUT_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_slot_q <= back_pick;
    end
    if (out_q == OUT_DATA1) begin
      beat0_q <= pool_rd_data;
    end
    if (out_q == OUT_DATA2) begin
      beat1_q <= pool_rd_data;
    end
  end

  always @(*) begin
    min_egr_dat_flit = {DAT_W{1'b0}};
    min_egr_dat_flit[DAT_SRC_LSB+:NODE_W] = own_node;
    min_egr_dat_flit[DAT_XID_LSB+:XID_W] = xid_q[out_slot_q];
    min_egr_dat_flit[DAT_ADDR_LSB+:ADDR_W] = {line_q[out_slot_q], {LINE_OFS_W{1'b0}}};
    min_egr_dat_flit[DAT_BEAT_LSB] = (out_q == OUT_SEND1);
    min_egr_dat_flit[DAT_DATA_LSB+:DATA_W] = (out_q == OUT_SEND1) ? beat1_q : beat0_q;
    if (fill_q[out_slot_q]) begin
      min_egr_dat_flit[DAT_OPC_LSB+:DAT_OPC_W] = DAT_FILL_DATA;
      min_egr_dat_flit[DAT_TGT_LSB+:NODE_W] = node_q[out_slot_q];
      min_egr_dat_flit[DAT_TXN_LSB+:TXN_W] = txn_q[out_slot_q];
      min_egr_dat_flit[DAT_STATE_LSB+:DAT_STATE_W] = GRANT_S;
      min_egr_dat_flit[DAT_MIRRORED_LSB] = 1'b1;
    end else begin
      min_egr_dat_flit[DAT_OPC_LSB+:DAT_OPC_W] = DAT_RECOVERY_DATA;
      min_egr_dat_flit[DAT_TGT_LSB+:NODE_W] = partner_node;
    end
  end

  // Slot states
  reg [MIN_READS-1:0] new_vec;
  reg [MIN_READS-1:0] issue_vec;
  reg [MIN_READS-1:0] back_vec;
  reg [MIN_READS-1:0] done_vec;
  always @(*) begin
    for (i = 0; i < MIN_READS; i = i + 1) begin
      new_vec[i] = eng_rd_start && (new_slot == i[MIN_READ_W-1:0]);
      issue_vec[i] = issue_go && (issue_slot_q == i[MIN_READ_W-1:0]);
      back_vec[i] = mem_min_rd_done && valid_q[i] && issued_q[i] && !back_q[i] &&
          (buf_q[i] == mem_min_rd_buf);
      done_vec[i] = out_done && (out_slot_q == i[MIN_READ_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {MIN_READS{1'b0}};
      issued_q <= {MIN_READS{1'b0}};
      back_q <= {MIN_READS{1'b0}};
      issue_busy_q <= 1'b0;
    end else begin
      valid_q  <= (valid_q | new_vec) & ~done_vec;
      issued_q <= (issued_q | issue_vec) & ~new_vec;
      back_q   <= (back_q | back_vec) & ~new_vec;
      if (issue_go) begin
        issue_busy_q <= 1'b0;
      end else if (issue_load) begin
        issue_busy_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_load) begin
      issue_slot_q <= issue_pick;
    end
    for (i = 0; i < MIN_READS; i = i + 1) begin
      if (new_vec[i]) begin
        buf_q[i]   <= eng_rd_buf;
        index_q[i] <= eng_rd_index;
        line_q[i]  <= eng_rd_line;
        fill_q[i]  <= eng_rd_fill;
        xid_q[i]   <= eng_rd_xid;
        node_q[i]  <= eng_rd_node;
        txn_q[i]   <= eng_rd_txn;
        lost_q[i]  <= eng_rd_lost;
      end
      // The copy of a line in a lost shadow set may be stale, so it is failed like a poisoned one
      if (back_vec[i]) begin
        poison_q[i] <= mem_min_rd_poisoned || lost_q[i];
      end
    end
  end

endmodule
