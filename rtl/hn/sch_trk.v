// The 64 home trackers and what they share: tracker credits and reservations,
// the id lookups for snoop answers, and the arbiters that put grants on egress
// and reads and writes on the memory master. Every tracker is a sch_trk_entry
// in flops; events are decoded by id and requests are picked by round-robin
// trees. The memory write port also serves the eviction entries and a queue of
// victim writebacks for idle lines. With mirroring the trackers also put their
// own records on a port to the record stream, take retirements back by id, and
// take data buffer lines for poison recovery. Credits, egress messages, the memory ports and
// error events sit in sch_trk_credit, sch_trk_egr, sch_trk_mem and sch_trk_err.

module sch_trk (
    clk,
    rst_n,
    strap_slice_id,
    strap_partner_id,
    ras_progress_timeout,
    ras_rsv_timeout,
    trk_ras_open_trackers,
    trk_ras_err_valid,
    trk_ras_err_event,
    trk_pipe_active,
    trk_pipe_line,
    trk_pipe_set,
    trk_pipe_way,
    trk_pipe_pinned,
    trk_pipe_done,
    trk_pipe_free_count,
    trk_pipe_next_free_valid,
    trk_pipe_next_free_id,
    pipe_trk_rsv_id,
    trk_pipe_rsv_valid,
    trk_pipe_rsv_agent,
    trk_pipe_rsv_txn,
    pipe_trk_rsv_release_s4,
    pipe_trk_rsv_release_id_s4,
    trk_pipe_rsv_count,
    trk_pipe_rsv_park,
    pipe_trk_park_spare,
    pipe_trk_alloc_s4,
    pipe_trk_id_s4,
    pipe_trk_opcode_s4,
    pipe_trk_requester_s4,
    pipe_trk_txn_s4,
    pipe_trk_addr_s4,
    pipe_trk_mask_s4,
    pipe_trk_set_s4,
    pipe_trk_way_s4,
    pipe_trk_pinned_s4,
    pipe_trk_snp_kind_s4,
    pipe_trk_snp_vec_s4,
    pipe_trk_owner_wait_s4,
    pipe_trk_owner_s4,
    pipe_trk_any_owner_s4,
    pipe_trk_buf_valid_s4,
    pipe_trk_buf_s4,
    pipe_trk_mem_read_s4,
    pipe_trk_read_after_s4,
    pipe_trk_grant_s4,
    pipe_trk_fwd_s4,
    pipe_trk_amo_op_s4,
    pipe_trk_amo_opa_s4,
    pipe_trk_amo_opb_s4,
    pipe_trk_mirrored_s4,
    pipe_trk_rec_count_s4,
    pipe_trk_rec_hold_s4,
    pipe_trk_fill_s4,
    pipe_trk_vic_s4,
    pipe_trk_vic_id_s4,
    pipe_trk_vic_capture_s4,
    pipe_trk_vic_flit_s4,
    pipe_trk_vic_buf_s4,
    pipe_trk_vic_has_data_s4,
    pipe_trk_vwr_s4,
    pipe_trk_vwr_line_addr_s4,
    pipe_trk_vwr_buf_s4,
    pipe_trk_line_s3,
    trk_pipe_vwr_hit_s4,
    trk_pipe_vic_wake_valid,
    trk_pipe_vic_wake_flit,
    trk_pipe_vic_wake_buf,
    trk_pipe_vic_wake_has_data,
    pipe_trk_vic_wake_ready,
    ing_trk_rsv_valid,
    ing_trk_rsv_agent,
    ing_trk_rsv_txn,
    ing_trk_rsv_replay,
    ing_trk_rsv_release,
    ing_trk_rsv_release_trk,
    pipe_trk_rsv_claim,
    pipe_trk_rsv_open,
    trk_ing_rsv_ready,
    trk_ing_rsv_trk,
    egr_trk_retry_grant_sent,
    egr_trk_retry_grant_trk,
    snp_trk_rsp_valid,
    snp_trk_rsp_flit,
    ing_rsp_wb_open,
    ing_wb_valid,
    ing_wb_src,
    ing_wb_xid,
    snp_trk_dat_valid,
    snp_trk_dat_flit,
    snp_trk_xid,
    snp_trk_src,
    snp_trk_opcode,
    snp_trk_beat,
    trk_snp_buf,
    trk_snp_buf_ok,
    trk_snp_mask,
    trk_egr_dat_valid,
    trk_egr_dat_hdr,
    trk_egr_dat_buf,
    trk_egr_dat_hdr_only,
    trk_egr_dat_fwd,
    egr_trk_dat_ready,
    egr_trk_dat_sent,
    egr_trk_dat_poison,
    trk_egr_rsp_valid,
    trk_egr_rsp_flit,
    egr_trk_rsp_ready,
    trk_mem_rd_valid,
    mem_trk_rd_ready,
    trk_mem_rd_line_addr,
    trk_mem_rd_mirror,
    trk_mem_rd_buf,
    trk_mem_rd_tag,
    trk_mem_rd_class,
    mem_trk_rd_done,
    mem_trk_rd_tag,
    mem_trk_rd_buf,
    mem_trk_rd_poisoned,
    trk_mem_wr_valid,
    mem_trk_wr_ready,
    trk_mem_wr_line_addr,
    trk_mem_wr_mirror,
    trk_mem_wr_buf,
    trk_mem_wr_tag,
    trk_mem_wr_class,
    trk_mem_wr_strb,
    trk_mem_wr_poison,
    trk_mem_wr_free,
    mem_trk_wr_done,
    mem_trk_wr_tag,
    mem_trk_wr_error,
    evict_trk_wr_valid,
    evict_trk_wr_id,
    evict_trk_wr_line_addr,
    evict_trk_wr_buf,
    trk_evict_wr_ready,
    evict_dbuf_free,
    evict_dbuf_dat_wait_done,
    evict_trk_rsp_bad,
    trk_dbuf_free,
    trk_dbuf_dat_wait_done,
    trk_amo_valid,
    amo_trk_ready,
    trk_amo_id,
    trk_amo_line,
    trk_amo_word,
    trk_amo_op,
    trk_amo_opa,
    trk_amo_opb,
    amo_trk_done,
    amo_trk_done_id,
    amo_trk_done_old,
    amo_trk_done_poison,
    amo_trk_done_strb,
    trk_mout_rec_valid,
    trk_mout_rec,
    mout_trk_rec_ready,
    trk_mout_rec_owed,
    mout_retire_valid,
    mout_retire_xid,
    mout_abort,
    mout_fill_sent_valid,
    mout_early_ok,
    mout_fill_sent_xid,
    mout_fill_wait_end,
    trk_dbuf_alloc_req,
    trk_dbuf_alloc_gnt,
    dbuf_trk_line
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"

  // Build options. Forwarding is decided in the pipe.
  parameter MIRROR_EN = 1;
  parameter AMO_EN = 1;
  /* verilator lint_off UNUSEDPARAM */
  parameter DCT_EN = 1;
  /* verilator lint_on UNUSEDPARAM */

  localparam GRANT_W = 3;
  localparam HDR_W = DAT_DATA_LSB;
  localparam OPEN_TRK_W = TRK_W + 1;
  localparam COUNT_W = TRK_W + 1;
  localparam SNP_KIND_W = 2;
  localparam VWR_PTR_W = $clog2(DBUF_LINES) + 1;

  input clk;
  input rst_n;
  input [SLICE_W-1:0] strap_slice_id;
  input [SLICE_W-1:0] strap_partner_id;
  input [TIMER_W-1:0] ras_progress_timeout;
  input [TIMER_W-1:0] ras_rsv_timeout;
  output [OPEN_TRK_W-1:0] trk_ras_open_trackers;
  output trk_ras_err_valid;
  output [ERR_EVENT_W-1:0] trk_ras_err_event;
  output [TRACKERS-1:0] trk_pipe_active;
  output [TRACKERS*LINE_ADDR_W-1:0] trk_pipe_line;
  output [TRACKERS*SF_SET_W_MAX-1:0] trk_pipe_set;
  output [TRACKERS*WAY_W-1:0] trk_pipe_way;
  output [TRACKERS-1:0] trk_pipe_pinned;
  output [TRACKERS-1:0] trk_pipe_done;
  output [COUNT_W-1:0] trk_pipe_free_count;
  output trk_pipe_next_free_valid;
  output [TRK_W-1:0] trk_pipe_next_free_id;
  input [TRK_W-1:0] pipe_trk_rsv_id;
  output trk_pipe_rsv_valid;
  output [AGENT_W-1:0] trk_pipe_rsv_agent;
  output [TXN_W-1:0] trk_pipe_rsv_txn;
  input pipe_trk_rsv_release_s4;
  input [TRK_W-1:0] pipe_trk_rsv_release_id_s4;
  output [COUNT_W-1:0] trk_pipe_rsv_count;
  output [TRACKERS-1:0] trk_pipe_rsv_park;
  input pipe_trk_park_spare;
  input pipe_trk_alloc_s4;
  input [TRK_W-1:0] pipe_trk_id_s4;
  // The grant field decides the sequence, and the low address bits only
  // matter to atomics
  /* verilator lint_off UNUSEDSIGNAL */
  input [REQ_OPC_W-1:0] pipe_trk_opcode_s4;
  input [NODE_W-1:0] pipe_trk_requester_s4;
  input [TXN_W-1:0] pipe_trk_txn_s4;
  input [ADDR_W-1:0] pipe_trk_addr_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  input [MASK_W-1:0] pipe_trk_mask_s4;
  input [SF_SET_W_MAX-1:0] pipe_trk_set_s4;
  input [WAY_W-1:0] pipe_trk_way_s4;
  input pipe_trk_pinned_s4;
  input [SNP_KIND_W-1:0] pipe_trk_snp_kind_s4;
  input [AGENTS-1:0] pipe_trk_snp_vec_s4;
  input pipe_trk_owner_wait_s4;
  input [AGENT_W-1:0] pipe_trk_owner_s4;
  input pipe_trk_any_owner_s4;
  input pipe_trk_buf_valid_s4;
  input [DBUF_W-1:0] pipe_trk_buf_s4;
  input pipe_trk_mem_read_s4;
  input pipe_trk_read_after_s4;
  input [GRANT_W-1:0] pipe_trk_grant_s4;
  input pipe_trk_fwd_s4;
  // Atomics inputs go unread in a build without them
  /* verilator lint_off UNUSEDSIGNAL */
  input [REQ_AMO_OP_W-1:0] pipe_trk_amo_op_s4;
  input [WORD_W-1:0] pipe_trk_amo_opa_s4;
  input [WORD_W-1:0] pipe_trk_amo_opb_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  input pipe_trk_mirrored_s4;
  input [1:0] pipe_trk_rec_count_s4;
  input pipe_trk_rec_hold_s4;
  input pipe_trk_fill_s4;
  input pipe_trk_vic_s4;
  input [TRK_W-1:0] pipe_trk_vic_id_s4;
  input pipe_trk_vic_capture_s4;
  // Only the header of a victim is kept, its data is in the data buffer
  /* verilator lint_off UNUSEDSIGNAL */
  input [DAT_W-1:0] pipe_trk_vic_flit_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  input [DBUF_W-1:0] pipe_trk_vic_buf_s4;
  input pipe_trk_vic_has_data_s4;
  input pipe_trk_vwr_s4;
  input [LINE_ADDR_W-1:0] pipe_trk_vwr_line_addr_s4;
  input [DBUF_W-1:0] pipe_trk_vwr_buf_s4;
  input [LINE_ADDR_W-1:0] pipe_trk_line_s3;
  output trk_pipe_vwr_hit_s4;
  output trk_pipe_vic_wake_valid;
  output [DAT_W-1:0] trk_pipe_vic_wake_flit;
  output [DBUF_W-1:0] trk_pipe_vic_wake_buf;
  output trk_pipe_vic_wake_has_data;
  input pipe_trk_vic_wake_ready;
  input ing_trk_rsv_valid;
  input [AGENT_W-1:0] ing_trk_rsv_agent;
  input [TXN_W-1:0] ing_trk_rsv_txn;
  input ing_trk_rsv_replay;
  input ing_trk_rsv_release;
  input [TRK_W-1:0] ing_trk_rsv_release_trk;
  input pipe_trk_rsv_claim;
  input pipe_trk_rsv_open;
  output trk_ing_rsv_ready;
  output [TRK_W-1:0] trk_ing_rsv_trk;
  input egr_trk_retry_grant_sent;
  input [TRK_W-1:0] egr_trk_retry_grant_trk;
  input snp_trk_rsp_valid;
  input [RSP_W-1:0] snp_trk_rsp_flit;
  input ing_rsp_wb_open;
  input ing_wb_valid;
  input [AGENT_W-1:0] ing_wb_src;
  input [XID_W-1:0] ing_wb_xid;
  input snp_trk_dat_valid;
  // Ingress passes DAT headers, the data went to the data buffer
  /* verilator lint_off UNUSEDSIGNAL */
  input [DAT_W-1:0] snp_trk_dat_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  input [TRK_W-1:0] snp_trk_xid;
  input [AGENT_W-1:0] snp_trk_src;
  input [DAT_OPC_W-1:0] snp_trk_opcode;
  input snp_trk_beat;
  output [DBUF_W-1:0] trk_snp_buf;
  output trk_snp_buf_ok;
  output [MASK_W-1:0] trk_snp_mask;
  output trk_egr_dat_valid;
  output [DAT_W-1:0] trk_egr_dat_hdr;
  output [DBUF_W-1:0] trk_egr_dat_buf;
  output trk_egr_dat_hdr_only;
  output trk_egr_dat_fwd;
  input egr_trk_dat_ready;
  input egr_trk_dat_sent;
  input egr_trk_dat_poison;
  output trk_egr_rsp_valid;
  output [RSP_W-1:0] trk_egr_rsp_flit;
  input egr_trk_rsp_ready;
  output trk_mem_rd_valid;
  input mem_trk_rd_ready;
  output [LINE_ADDR_W-1:0] trk_mem_rd_line_addr;
  output trk_mem_rd_mirror;
  output [DBUF_W-1:0] trk_mem_rd_buf;
  output [MEM_TAG_W-1:0] trk_mem_rd_tag;
  output [MEM_CLASS_W-1:0] trk_mem_rd_class;
  input mem_trk_rd_done;
  input [MEM_TAG_W-1:0] mem_trk_rd_tag;
  // The tracker knows its own line
  /* verilator lint_off UNUSEDSIGNAL */
  input [DBUF_W-1:0] mem_trk_rd_buf;
  /* verilator lint_on UNUSEDSIGNAL */
  input mem_trk_rd_poisoned;
  output trk_mem_wr_valid;
  input mem_trk_wr_ready;
  output [LINE_ADDR_W-1:0] trk_mem_wr_line_addr;
  output trk_mem_wr_mirror;
  output [DBUF_W-1:0] trk_mem_wr_buf;
  output [MEM_TAG_W-1:0] trk_mem_wr_tag;
  output [MEM_CLASS_W-1:0] trk_mem_wr_class;
  output [MASK_W-1:0] trk_mem_wr_strb;
  output trk_mem_wr_poison;
  output trk_mem_wr_free;
  input mem_trk_wr_done;
  input [MEM_TAG_W-1:0] mem_trk_wr_tag;
  // The memory master logs write errors itself
  /* verilator lint_off UNUSEDSIGNAL */
  input mem_trk_wr_error;
  /* verilator lint_on UNUSEDSIGNAL */
  input evict_trk_wr_valid;
  input [EVICT_W-1:0] evict_trk_wr_id;
  input [LINE_ADDR_W-1:0] evict_trk_wr_line_addr;
  input [DBUF_W-1:0] evict_trk_wr_buf;
  output trk_evict_wr_ready;
  input [DBUF_LINES-1:0] evict_dbuf_free;
  input [DBUF_LINES-1:0] evict_dbuf_dat_wait_done;
  input evict_trk_rsp_bad;
  output [DBUF_LINES-1:0] trk_dbuf_free;
  output [DBUF_LINES-1:0] trk_dbuf_dat_wait_done;
  output trk_amo_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input amo_trk_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  output [TRK_W-1:0] trk_amo_id;
  output [DBUF_W-1:0] trk_amo_line;
  output [WORD_IDX_W-1:0] trk_amo_word;
  output [REQ_AMO_OP_W-1:0] trk_amo_op;
  output [WORD_W-1:0] trk_amo_opa;
  output [WORD_W-1:0] trk_amo_opb;
  // Unread without atomics. The trackers keep the word index and build the strobes themselves.
  /* verilator lint_off UNUSEDSIGNAL */
  input amo_trk_done;
  input [TRK_W-1:0] amo_trk_done_id;
  input [WORD_W-1:0] amo_trk_done_old;
  input amo_trk_done_poison;
  input [MASK_W-1:0] amo_trk_done_strb;
  /* verilator lint_on UNUSEDSIGNAL */
  output trk_mout_rec_valid;
  output [SNP_W-1:0] trk_mout_rec;
  input mout_trk_rec_ready;
  output trk_mout_rec_owed;
  input mout_retire_valid;
  input [XID_W-1:0] mout_retire_xid;
  input mout_abort;
  input mout_fill_sent_valid;
  input mout_early_ok;
  input [XID_W-1:0] mout_fill_sent_xid;
  input mout_fill_wait_end;
  output trk_dbuf_alloc_req;
  input trk_dbuf_alloc_gnt;
  input [DBUF_W-1:0] dbuf_trk_line;

  integer i;
  genvar g;

  wire [NODE_W-1:0] own_node = SLICE_NODE_BASE[NODE_W-1:0] + {{(NODE_W - SLICE_W) {1'b0}},
      strap_slice_id};
  wire [NODE_W-1:0] partner_node = SLICE_NODE_BASE[NODE_W-1:0] + {{(NODE_W - SLICE_W) {1'b0}},
      strap_partner_id};

  // ---------------------------------------------------------------------
  // Tracker outputs

  wire [TRACKERS-1:0] active;
  wire [LINE_ADDR_W-1:0] line[0:TRACKERS-1];
  wire [SF_SET_W_MAX-1:0] set[0:TRACKERS-1];
  wire [WAY_W-1:0] way[0:TRACKERS-1];
  wire [TRACKERS-1:0] pinned;
  wire [NODE_W-1:0] requester[0:TRACKERS-1];
  wire [TXN_W-1:0] txn[0:TRACKERS-1];
  wire [MASK_W-1:0] mask[0:TRACKERS-1];
  wire [DBUF_W-1:0] data_line[0:TRACKERS-1];
  wire [TRACKERS-1:0] buf_ok;
  wire [TRACKERS-1:0] dat_req;
  wire [DAT_OPC_W-1:0] dat_opcode[0:TRACKERS-1];
  wire [DAT_STATE_W-1:0] dat_state[0:TRACKERS-1];
  wire [TRACKERS-1:0] dat_fast_ok;
  wire [TRACKERS-1:0] rsp_req;
  wire [RSP_OPC_W-1:0] rsp_opcode[0:TRACKERS-1];
  wire [TRACKERS-1:0] rsp_poison;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRACKERS-1:0] amo_req;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRACKERS-1:0] forwarded;
  wire [TRACKERS-1:0] wr_word_only;
  wire [TRACKERS-1:0] rd_req;
  wire [TRACKERS-1:0] wr_req;
  wire [DBUF_W-1:0] wr_buf[0:TRACKERS-1];
  wire [TRACKERS-1:0] done;
  wire [TRACKERS-1:0] free_valid;
  wire [DBUF_W-1:0] free_line[0:TRACKERS-1];
  wire [TRACKERS-1:0] dat_wait_done;
  wire [TRACKERS-1:0] wake_req;
  wire [HDR_W-1:0] wake_hdr[0:TRACKERS-1];
  wire [DBUF_W-1:0] wake_buf[0:TRACKERS-1];
  wire [TRACKERS-1:0] wake_has_data;
  wire [TRACKERS-1:0] rsv;
  wire [TRACKERS-1:0] rsv_park;
  wire [AGENT_W-1:0] rsv_agent[0:TRACKERS-1];
  wire [TXN_W-1:0] rsv_txn[0:TRACKERS-1];
  wire [TRACKERS-1:0] timeout_hit;
  wire [TRACKERS-1:0] rsv_expired;
  wire [TRACKERS-1:0] poison_sent;
  wire [TRACKERS-1:0] ack_unexpected;
  wire [TRACKERS-1:0] comp_unexpected;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AGENTS-1:0] pending[0:TRACKERS-1];
  wire [2:0] recs[0:TRACKERS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRACKERS-1:0] mirrored;
  wire [TRACKERS-1:0] rec_req;
  wire [SNP_OPC_W-1:0] rec_opcode[0:TRACKERS-1];
  wire [TRACKERS-1:0] rec_owed;
  wire [TRACKERS-1:0] buf_req;
  wire [TRACKERS-1:0] fail_owed;

  // The same fields side by side, for the units that pick a tracker by id
  wire [TRACKERS*NODE_W-1:0] requesters;
  wire [TRACKERS*TXN_W-1:0] txns;
  wire [TRACKERS*MASK_W-1:0] masks;
  wire [TRACKERS*DBUF_W-1:0] data_lines;
  wire [TRACKERS*DBUF_W-1:0] wr_bufs;
  wire [TRACKERS*AGENT_W-1:0] rsv_agents;
  wire [TRACKERS*DAT_OPC_W-1:0] dat_opcodes;
  wire [TRACKERS*DAT_STATE_W-1:0] dat_states;
  wire [TRACKERS*RSP_OPC_W-1:0] rsp_opcodes;

  // ---------------------------------------------------------------------
  // Events by id

  // Snoop vectors are loaded the cycle after allocation, off the S4 path
  reg ack_load_q;
  reg [TRK_W-1:0] ack_load_id_q;
  reg [AGENTS-1:0] ack_load_vec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_load_q <= 1'b0;
    end else begin
      ack_load_q <= pipe_trk_alloc_s4;
    end
  end

  always @(posedge clk) begin
    ack_load_id_q <= pipe_trk_id_s4;
    ack_load_vec_q <= (pipe_trk_snp_kind_s4 != {SNP_KIND_W{1'b0}}) ? pipe_trk_snp_vec_s4 :
        {AGENTS{1'b0}};
  end

  wire [RSP_OPC_W-1:0] rsp_in_opc = snp_trk_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W];
  wire [XID_W-1:0] rsp_in_xid_full = snp_trk_rsp_flit[RSP_XID_LSB+:XID_W];
  wire [TRK_W-1:0] rsp_in_xid = rsp_in_xid_full[TRK_W-1:0];
  wire [NODE_W-1:0] rsp_in_src = snp_trk_rsp_flit[RSP_SRC_LSB+:NODE_W];
  wire [ADDR_W-1:0] rsp_in_addr = snp_trk_rsp_flit[RSP_ADDR_LSB+:ADDR_W];
  wire rsp_in_victim_sent = snp_trk_rsp_flit[RSP_VICTIM_SENT_LSB];
  wire rsp_in_snoop_ack = snp_trk_rsp_valid && ((rsp_in_opc == RSP_INV_ACK) ||
      (rsp_in_opc == RSP_DGD_ACK));
  wire rsp_in_comp_ack = snp_trk_rsp_valid && (rsp_in_opc == RSP_COMP_ACK);
  wire rsp_in_fill_fail = (MIRROR_EN != 0) && snp_trk_rsp_valid && (rsp_in_opc == RSP_FILL_FAIL);

  // Mirror events by id
  wire mirror_abort = (MIRROR_EN != 0) && mout_abort;
  wire retire_valid = (MIRROR_EN != 0) && mout_retire_valid && !mout_retire_xid[XID_W-1];
  wire [TRK_W-1:0] retire_id = mout_retire_xid[TRK_W-1:0];
  wire fill_sent_valid = (MIRROR_EN != 0) && mout_fill_sent_valid && !mout_fill_sent_xid[XID_W-1];
  wire [TRK_W-1:0] fill_sent_id = mout_fill_sent_xid[TRK_W-1:0];
  wire fill_wait_end = (MIRROR_EN != 0) && mout_fill_wait_end;
  wire alloc_mirrored = (MIRROR_EN != 0) && pipe_trk_mirrored_s4;

  wire [DAT_OPC_W-1:0] dat_in_opc = snp_trk_dat_flit[DAT_OPC_LSB+:DAT_OPC_W];
  wire [TRK_W-1:0] dat_in_xid = snp_trk_dat_flit[DAT_XID_LSB+:TRK_W];
  wire [AGENT_W-1:0] dat_in_src = snp_trk_dat_flit[DAT_SRC_LSB+:AGENT_W];
  wire dat_in_hdr_only = snp_trk_dat_flit[DAT_HDR_ONLY_LSB];
  wire wb_in_valid = ing_wb_valid && !ing_wb_xid[XID_W-1];
  wire [TRK_W-1:0] wb_in_id = ing_wb_xid[TRK_W-1:0];

  wire mem_rd_home = mem_trk_rd_done && (mem_trk_rd_tag < TRACKERS[MEM_TAG_W-1:0]);
  wire [TRK_W-1:0] mem_rd_id = mem_trk_rd_tag[TRK_W-1:0];
  wire mem_wr_home = mem_trk_wr_done && (mem_trk_wr_tag < TRACKERS[MEM_TAG_W-1:0]);
  wire [TRK_W-1:0] mem_wr_id = mem_trk_wr_tag[TRK_W-1:0];

  // Arbiter results, declared ahead of the trackers
  wire [TRACKERS-1:0] dat_taken;
  wire [TRACKERS-1:0] dat_sent;
  wire [TRACKERS-1:0] rsp_taken;
  wire [TRACKERS-1:0] rd_taken;
  wire [TRACKERS-1:0] wr_taken;
  wire [TRACKERS-1:0] wake_taken;
  wire [TRACKERS-1:0] amo_taken;
  wire [TRACKERS-1:0] amo_done;
  wire [TRACKERS-1:0] rec_taken;
  wire [TRACKERS-1:0] buf_gnt;
  wire rsv_take;

  generate
    for (g = 0; g < TRACKERS; g = g + 1) begin : g_trk
      localparam [TRK_W-1:0] ID = g;
      sch_trk_entry u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .progress_timeout(ras_progress_timeout),
          .rsv_timeout(ras_rsv_timeout),
          .alloc(pipe_trk_alloc_s4 && (pipe_trk_id_s4 == ID)),
          .alloc_requester(pipe_trk_requester_s4),
          .alloc_txn(pipe_trk_txn_s4),
          .alloc_line(pipe_trk_addr_s4[ADDR_W-1:LINE_OFS_W]),
          .alloc_mask(pipe_trk_mask_s4),
          .alloc_set(pipe_trk_set_s4),
          .alloc_way(pipe_trk_way_s4),
          .alloc_pinned(pipe_trk_pinned_s4),
          .alloc_owner_wait(pipe_trk_owner_wait_s4),
          .alloc_owner(pipe_trk_owner_s4),
          .alloc_any_owner(pipe_trk_any_owner_s4),
          .alloc_buf_valid(pipe_trk_buf_valid_s4),
          .alloc_buf(pipe_trk_buf_s4),
          .alloc_mem_read(pipe_trk_mem_read_s4),
          .alloc_read_after(pipe_trk_read_after_s4),
          .alloc_grant(pipe_trk_grant_s4),
          .alloc_fwd(pipe_trk_fwd_s4),
          .alloc_mirrored(alloc_mirrored),
          .alloc_rec_count(alloc_mirrored ? pipe_trk_rec_count_s4 : 2'd0),
          .alloc_rec_hold(alloc_mirrored && pipe_trk_rec_hold_s4),
          .alloc_fill(alloc_mirrored && pipe_trk_fill_s4),
          .ack_load(ack_load_q && (ack_load_id_q == ID)),
          .ack_load_vec(ack_load_vec_q),
          .snoop_ack(rsp_in_snoop_ack && (rsp_in_xid == ID)),
          .rsp_src(rsp_in_src[AGENT_W-1:0]),
          .snoop_ack_victim_sent(rsp_in_victim_sent),
          .snoop_ack_after_wb(ing_rsp_wb_open),
          .comp_ack(rsp_in_comp_ack && (rsp_in_xid == ID)),
          .dat_notice(snp_trk_dat_valid && (dat_in_xid == ID)),
          .dat_notice_opcode(dat_in_opc),
          .dat_notice_src(dat_in_src),
          .dat_notice_hdr_only(dat_in_hdr_only),
          .wb_event(wb_in_valid && (wb_in_id == ID)),
          .wb_event_src(ing_wb_src),
          .lookup_src(snp_trk_src),
          .lookup_opcode(snp_trk_opcode),
          .lookup_beat(snp_trk_beat),
          .vic(pipe_trk_vic_s4 && (pipe_trk_vic_id_s4 == ID)),
          .vic_capture(pipe_trk_vic_capture_s4),
          .vic_hdr(pipe_trk_vic_flit_s4[HDR_W-1:0]),
          .vic_buf(pipe_trk_vic_buf_s4),
          .vic_has_data(pipe_trk_vic_has_data_s4),
          .rd_taken(rd_taken[g]),
          .rd_done(mem_rd_home && (mem_rd_id == ID)),
          .rd_poisoned(mem_trk_rd_poisoned),
          .wr_taken(wr_taken[g]),
          .wr_done(mem_wr_home && (mem_wr_id == ID)),
          .dat_taken(dat_taken[g]),
          .dat_sent(dat_sent[g]),
          .dat_sent_poison(egr_trk_dat_poison),
          .rsp_taken(rsp_taken[g]),
          .amo_taken(amo_taken[g]),
          .amo_done(amo_done[g]),
          .amo_done_old(amo_trk_done_old),
          .amo_done_poison(amo_trk_done_poison),
          .wake_taken(wake_taken[g]),
          .reserve(rsv_take && (trk_ing_rsv_trk == ID)),
          .reserve_agent(ing_trk_rsv_agent),
          .reserve_txn(ing_trk_rsv_txn),
          .reserve_claimed(ing_trk_rsv_replay),
          .rsv_claim(pipe_trk_rsv_claim && (pipe_trk_rsv_id == ID)),
          .rsv_release(pipe_trk_rsv_release_s4 && (pipe_trk_rsv_release_id_s4 == ID)),
          .rsv_drop(ing_trk_rsv_release && (ing_trk_rsv_release_trk == ID)),
          .rsv_sent(egr_trk_retry_grant_sent && (egr_trk_retry_grant_trk == ID)),
          .retire(retire_valid && (retire_id == ID)),
          .mirror_abort(mirror_abort),
          .early_ok(mout_early_ok),
          .fill_fail(rsp_in_fill_fail && (rsp_in_xid == ID)),
          .fill_sent(fill_sent_valid && (fill_sent_id == ID)),
          .fill_wait_end(fill_wait_end),
          .rec_taken(rec_taken[g]),
          .buf_gnt(buf_gnt[g]),
          .buf_gnt_line(dbuf_trk_line),
          .active(active[g]),
          .line(line[g]),
          .set(set[g]),
          .way(way[g]),
          .pinned(pinned[g]),
          .requester(requester[g]),
          .txn(txn[g]),
          .mask(mask[g]),
          .data_line(data_line[g]),
          .buf_ok(buf_ok[g]),
          .dat_req(dat_req[g]),
          .dat_opcode(dat_opcode[g]),
          .dat_state(dat_state[g]),
          .dat_fast_ok(dat_fast_ok[g]),
          .rsp_req(rsp_req[g]),
          .rsp_opcode(rsp_opcode[g]),
          .rsp_poison(rsp_poison[g]),
          .amo_req(amo_req[g]),
          .forwarded(forwarded[g]),
          .wr_word_only(wr_word_only[g]),
          .rd_req(rd_req[g]),
          .wr_req(wr_req[g]),
          .wr_buf(wr_buf[g]),
          .done(done[g]),
          .free_valid(free_valid[g]),
          .free_line(free_line[g]),
          .dat_wait_done(dat_wait_done[g]),
          .wake_req(wake_req[g]),
          .wake_hdr(wake_hdr[g]),
          .wake_buf(wake_buf[g]),
          .wake_has_data(wake_has_data[g]),
          .rsv(rsv[g]),
          .rsv_park(rsv_park[g]),
          .rsv_agent(rsv_agent[g]),
          .rsv_txn(rsv_txn[g]),
          .timeout_hit(timeout_hit[g]),
          .rsv_expired(rsv_expired[g]),
          .poison_sent(poison_sent[g]),
          .ack_unexpected(ack_unexpected[g]),
          .comp_unexpected(comp_unexpected[g]),
          .pending(pending[g]),
          .mirrored(mirrored[g]),
          .recs(recs[g]),
          .rec_req(rec_req[g]),
          .rec_opcode(rec_opcode[g]),
          .rec_owed(rec_owed[g]),
          .buf_req(buf_req[g]),
          .fail_owed(fail_owed[g])
      );

      assign trk_pipe_line[g*LINE_ADDR_W+:LINE_ADDR_W] = line[g];
      assign trk_pipe_set[g*SF_SET_W_MAX+:SF_SET_W_MAX] = set[g];
      assign trk_pipe_way[g*WAY_W+:WAY_W] = way[g];
      assign requesters[g*NODE_W+:NODE_W] = requester[g];
      assign txns[g*TXN_W+:TXN_W] = txn[g];
      assign masks[g*MASK_W+:MASK_W] = mask[g];
      assign data_lines[g*DBUF_W+:DBUF_W] = data_line[g];
      assign wr_bufs[g*DBUF_W+:DBUF_W] = wr_buf[g];
      assign rsv_agents[g*AGENT_W+:AGENT_W] = rsv_agent[g];
      assign dat_opcodes[g*DAT_OPC_W+:DAT_OPC_W] = dat_opcode[g];
      assign dat_states[g*DAT_STATE_W+:DAT_STATE_W] = dat_state[g];
      assign rsp_opcodes[g*RSP_OPC_W+:RSP_OPC_W] = rsp_opcode[g];
    end
  endgenerate

  assign trk_pipe_active = active;
  assign trk_pipe_pinned = pinned;
  assign trk_pipe_done = done;

  // ---------------------------------------------------------------------
  // Lookups: data buffer line for DAT in, reservation for a resend

  assign trk_snp_buf = data_line[snp_trk_xid];
  assign trk_snp_buf_ok = buf_ok[snp_trk_xid];
  assign trk_snp_mask = mask[snp_trk_xid];

  assign trk_pipe_rsv_valid = rsv[pipe_trk_rsv_id];
  assign trk_pipe_rsv_agent = rsv_agent[pipe_trk_rsv_id];
  assign trk_pipe_rsv_txn = rsv_txn[pipe_trk_rsv_id];

  // ---------------------------------------------------------------------
  // Credits and reservations

  sch_trk_credit u_credit (
      .clk(clk),
      .rst_n(rst_n),
      .active(active),
      .wake_req(wake_req),
      .rsv(rsv),
      .rsv_park(rsv_park),
      .pipe_trk_alloc_s4(pipe_trk_alloc_s4),
      .pipe_trk_id_s4(pipe_trk_id_s4),
      .pipe_trk_rsv_open(pipe_trk_rsv_open),
      .pipe_trk_park_spare(pipe_trk_park_spare),
      .ing_trk_rsv_valid(ing_trk_rsv_valid),
      .ing_trk_rsv_replay(ing_trk_rsv_replay),
      .trk_pipe_free_count(trk_pipe_free_count),
      .trk_pipe_next_free_valid(trk_pipe_next_free_valid),
      .trk_pipe_next_free_id(trk_pipe_next_free_id),
      .trk_pipe_rsv_count(trk_pipe_rsv_count),
      .trk_ing_rsv_ready(trk_ing_rsv_ready),
      .trk_ing_rsv_trk(trk_ing_rsv_trk),
      .rsv_take(rsv_take)
  );

  assign trk_pipe_rsv_park = rsv_park;

  // ---------------------------------------------------------------------
  // DAT grants and RSP messages to egress

  // Read only by the atomics unit, which a build without atomics leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRK_W-1:0] rsp_sel_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_IDX_W-1:0] amo_rsp_word;

  sch_trk_egr u_egr (
      .clk(clk),
      .rst_n(rst_n),
      .own_node(own_node),
      .partner_node(partner_node),
      .lines(trk_pipe_line),
      .data_lines(data_lines),
      .requesters(requesters),
      .txns(txns),
      .masks(masks),
      .mirrored(mirrored),
      .forwarded(forwarded),
      .dat_req(dat_req),
      .dat_fast_ok(dat_fast_ok),
      .dat_opcodes(dat_opcodes),
      .dat_states(dat_states),
      .rsp_req(rsp_req),
      .rsp_opcodes(rsp_opcodes),
      .rsp_poison(rsp_poison),
      .mem_rd_home(mem_rd_home),
      .mem_rd_id(mem_rd_id),
      .amo_rsp_word(amo_rsp_word),
      .trk_egr_dat_valid(trk_egr_dat_valid),
      .trk_egr_dat_hdr(trk_egr_dat_hdr),
      .trk_egr_dat_buf(trk_egr_dat_buf),
      .trk_egr_dat_hdr_only(trk_egr_dat_hdr_only),
      .trk_egr_dat_fwd(trk_egr_dat_fwd),
      .egr_trk_dat_ready(egr_trk_dat_ready),
      .egr_trk_dat_sent(egr_trk_dat_sent),
      .trk_egr_rsp_valid(trk_egr_rsp_valid),
      .trk_egr_rsp_flit(trk_egr_rsp_flit),
      .egr_trk_rsp_ready(egr_trk_rsp_ready),
      .dat_taken(dat_taken),
      .dat_sent(dat_sent),
      .rsp_taken(rsp_taken),
      .rsp_sel_id(rsp_sel_id)
  );

  // ---------------------------------------------------------------------
  // Memory reads and writes: trackers, eviction entries and idle-line victims

  wire [VWR_PTR_W-1:0] vwr_head_ptr;
  wire [VWR_PTR_W-1:0] vwr_tail_ptr;
  wire vwr_hit_s4;
  wire vwr_empty;
  wire [LINE_ADDR_W-1:0] vwr_head_line;
  wire [DBUF_W-1:0] vwr_head_buf;
  wire vwr_pop;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire vwr_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Victim writes are held here in order, one per data buffer line, so the queue never fills
  sch_trk_vwr #(
      .DEPTH(DBUF_LINES)
  ) u_vwr (
      .clk(clk),
      .rst_n(rst_n),
      .push(pipe_trk_vwr_s4),
      .push_line(pipe_trk_vwr_line_addr_s4),
      .push_buf(pipe_trk_vwr_buf_s4),
      .pop(vwr_pop),
      .head_line(vwr_head_line),
      .head_buf(vwr_head_buf),
      .empty(vwr_empty),
      .full(vwr_full),
      .head_ptr(vwr_head_ptr),
      .tail_ptr(vwr_tail_ptr),
      .probe_line_s3(pipe_trk_line_s3),
      .probe_hit_s4(vwr_hit_s4)
  );
  assign trk_pipe_vwr_hit_s4 = vwr_hit_s4;

  // Read only by the atomics unit, which a build without atomics leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ TRK_W-1:0] wr_trk_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MASK_W-1:0] amo_wr_strb;

  sch_trk_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .active(active),
      .lines(trk_pipe_line),
      .data_lines(data_lines),
      .wr_bufs(wr_bufs),
      .rd_req(rd_req),
      .wr_req(wr_req),
      .wr_word_only(wr_word_only),
      .pipe_trk_alloc_s4(pipe_trk_alloc_s4),
      .pipe_trk_id_s4(pipe_trk_id_s4),
      .pipe_trk_vwr_s4(pipe_trk_vwr_s4),
      .pipe_trk_vwr_line_addr_s4(pipe_trk_vwr_line_addr_s4),
      .vwr_empty(vwr_empty),
      .vwr_head_line(vwr_head_line),
      .vwr_head_buf(vwr_head_buf),
      .vwr_head_ptr(vwr_head_ptr),
      .vwr_tail_ptr(vwr_tail_ptr),
      .vwr_hit_s4(vwr_hit_s4),
      .vwr_pop(vwr_pop),
      .trk_mem_rd_valid(trk_mem_rd_valid),
      .mem_trk_rd_ready(mem_trk_rd_ready),
      .trk_mem_rd_line_addr(trk_mem_rd_line_addr),
      .trk_mem_rd_mirror(trk_mem_rd_mirror),
      .trk_mem_rd_buf(trk_mem_rd_buf),
      .trk_mem_rd_tag(trk_mem_rd_tag),
      .trk_mem_rd_class(trk_mem_rd_class),
      .trk_mem_wr_valid(trk_mem_wr_valid),
      .mem_trk_wr_ready(mem_trk_wr_ready),
      .trk_mem_wr_line_addr(trk_mem_wr_line_addr),
      .trk_mem_wr_mirror(trk_mem_wr_mirror),
      .trk_mem_wr_buf(trk_mem_wr_buf),
      .trk_mem_wr_tag(trk_mem_wr_tag),
      .trk_mem_wr_class(trk_mem_wr_class),
      .trk_mem_wr_strb(trk_mem_wr_strb),
      .trk_mem_wr_poison(trk_mem_wr_poison),
      .trk_mem_wr_free(trk_mem_wr_free),
      .evict_trk_wr_valid(evict_trk_wr_valid),
      .evict_trk_wr_id(evict_trk_wr_id),
      .evict_trk_wr_line_addr(evict_trk_wr_line_addr),
      .evict_trk_wr_buf(evict_trk_wr_buf),
      .trk_evict_wr_ready(trk_evict_wr_ready),
      .amo_wr_strb(amo_wr_strb),
      .wr_trk_id(wr_trk_id),
      .rd_taken(rd_taken),
      .wr_taken(wr_taken)
  );

  // ---------------------------------------------------------------------
  // Atomics

  generate
    if (AMO_EN) begin : g_amo
      wire [TRK_W-1:0] amo_pick_id;
      sch_trk_amo u_amo (
          .clk(clk),
          .rst_n(rst_n),
          .alloc(pipe_trk_alloc_s4),
          .alloc_id(pipe_trk_id_s4),
          .alloc_word(pipe_trk_addr_s4[LINE_OFS_W-1-:WORD_IDX_W]),
          .alloc_op(pipe_trk_amo_op_s4),
          .alloc_opa(pipe_trk_amo_opa_s4),
          .alloc_opb(pipe_trk_amo_opb_s4),
          .job_req(amo_req),
          .job_taken(amo_taken),
          .pick_id(amo_pick_id),
          .pick_line(data_line[amo_pick_id]),
          .trk_amo_valid(trk_amo_valid),
          .amo_trk_ready(amo_trk_ready),
          .trk_amo_id(trk_amo_id),
          .trk_amo_line(trk_amo_line),
          .trk_amo_word(trk_amo_word),
          .trk_amo_op(trk_amo_op),
          .trk_amo_opa(trk_amo_opa),
          .trk_amo_opb(trk_amo_opb),
          .amo_trk_done(amo_trk_done),
          .amo_trk_done_id(amo_trk_done_id),
          .done(amo_done),
          .wr_id(wr_trk_id),
          .wr_strb(amo_wr_strb),
          .rsp_id(rsp_sel_id),
          .rsp_word(amo_rsp_word)
      );
    end else begin : g_no_amo
      // The pipe never allocates an AMO here, so no tracker asks
      assign amo_taken = {TRACKERS{1'b0}};
      assign amo_done = {TRACKERS{1'b0}};
      assign amo_wr_strb = {MASK_W{1'b1}};
      assign amo_rsp_word = {WORD_IDX_W{1'b0}};
      assign trk_amo_valid = 1'b0;
      assign trk_amo_id = {TRK_W{1'b0}};
      assign trk_amo_line = {DBUF_W{1'b0}};
      assign trk_amo_word = {WORD_IDX_W{1'b0}};
      assign trk_amo_op = {REQ_AMO_OP_W{1'b0}};
      assign trk_amo_opa = {WORD_W{1'b0}};
      assign trk_amo_opb = {WORD_W{1'b0}};
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Parked victims handed back to the pipe

  wire wake_any;
  wire [TRACKERS-1:0] wake_arb_grant;
  wire [TRK_W-1:0] wake_sel_id;

  sch_trk_arb u_wake_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(wake_req),
      .advance(pipe_trk_vic_wake_ready),
      .grant(wake_arb_grant),
      .grant_id(wake_sel_id),
      .any(wake_any)
  );

  assign trk_pipe_vic_wake_valid = wake_any;
  assign trk_pipe_vic_wake_flit = {{(DAT_W - HDR_W) {1'b0}}, wake_hdr[wake_sel_id]};
  assign trk_pipe_vic_wake_buf = wake_buf[wake_sel_id];
  assign trk_pipe_vic_wake_has_data = wake_has_data[wake_sel_id];
  assign wake_taken = pipe_trk_vic_wake_ready ? wake_arb_grant : {TRACKERS{1'b0}};

  // ---------------------------------------------------------------------
  // Mirror records the trackers queue themselves: Grant, Fetch and HomeWrite.
  // A record for a line without an SF entry names way zero.

  wire rec_any;
  wire [TRACKERS-1:0] rec_arb_grant;
  wire [TRK_W-1:0] rec_sel_id;

  sch_trk_arb u_rec_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rec_req),
      .advance(mout_trk_rec_ready && !mirror_abort),
      .grant(rec_arb_grant),
      .grant_id(rec_sel_id),
      .any(rec_any)
  );

  reg [SNP_W-1:0] rec_flit;
  always @(*) begin
    rec_flit = {SNP_W{1'b0}};
    rec_flit[SNP_OPC_LSB+:SNP_OPC_W] = rec_opcode[rec_sel_id];
    rec_flit[SNP_XID_LSB+:XID_W] = {1'b0, rec_sel_id};
    rec_flit[SNP_ADDR_LSB+:ADDR_W] = {line[rec_sel_id], {LINE_OFS_W{1'b0}}};
    rec_flit[SNP_REC_SET_LSB+:SF_SET_W_MAX] = set[rec_sel_id];
    rec_flit[SNP_REC_WAY_LSB+:WAY_W] = pinned[rec_sel_id] ? way[rec_sel_id] : {WAY_W{1'b0}};
    if (rec_opcode[rec_sel_id] == REC_GRANT) begin
      rec_flit[SNP_REC_OWNER_LSB+:NODE_W] = requester[rec_sel_id];
    end
  end

  assign trk_mout_rec_valid = (MIRROR_EN != 0) && rec_any && !mirror_abort;
  assign trk_mout_rec = rec_flit;
  assign rec_taken = (trk_mout_rec_valid && mout_trk_rec_ready) ? rec_arb_grant : {TRACKERS{1'b0}};
  assign trk_mout_rec_owed = (MIRROR_EN != 0) && (|rec_owed);

  // Data buffer lines for recovery data, taken on the pipe's port when S4 leaves it free
  wire buf_any;
  wire [TRACKERS-1:0] buf_arb_grant;
  /* verilator lint_off PINCONNECTEMPTY */
  sch_trk_arb u_buf_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(buf_req),
      .advance(trk_dbuf_alloc_gnt),
      .grant(buf_arb_grant),
      .grant_id(),
      .any(buf_any)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign trk_dbuf_alloc_req = (MIRROR_EN != 0) && buf_any;
  assign buf_gnt = trk_dbuf_alloc_gnt ? buf_arb_grant : {TRACKERS{1'b0}};

  // ---------------------------------------------------------------------
  // Data buffer releases

  reg [DBUF_LINES-1:0] free_lines;
  reg [DBUF_LINES-1:0] wait_lines;
  always @(*) begin
    free_lines = evict_dbuf_free;
    wait_lines = evict_dbuf_dat_wait_done;
    for (i = 0; i < TRACKERS; i = i + 1) begin
      free_lines = free_lines | ({{(DBUF_LINES - 1) {1'b0}}, free_valid[i]} << free_line[i]);
      wait_lines = wait_lines | ({{(DBUF_LINES - 1) {1'b0}}, dat_wait_done[i]} << data_line[i]);
    end
  end

  assign trk_dbuf_free = free_lines;
  assign trk_dbuf_dat_wait_done = wait_lines;

  // ---------------------------------------------------------------------
  // Open count and error events

  sch_trk_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .active(active),
      .timeout_hit(timeout_hit),
      .rsv_expired(rsv_expired),
      .poison_sent(poison_sent),
      .comp_unexpected(comp_unexpected),
      .ack_unexpected(ack_unexpected),
      .fail_owed(fail_owed),
      .lines(trk_pipe_line),
      .requesters(requesters),
      .rsv_agents(rsv_agents),
      .rsp_in_comp_ack(rsp_in_comp_ack),
      .rsp_in_snoop_ack(rsp_in_snoop_ack),
      .rsp_in_fill_fail(rsp_in_fill_fail),
      .evict_rsp_bad(evict_trk_rsp_bad),
      .rsp_in_xid(rsp_in_xid_full),
      .rsp_in_addr(rsp_in_addr),
      .rsp_in_src(rsp_in_src),
      .trk_ras_open_trackers(trk_ras_open_trackers),
      .trk_ras_err_valid(trk_ras_err_valid),
      .trk_ras_err_event(trk_ras_err_event)
  );

endmodule
