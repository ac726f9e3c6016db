// Tracker, snoop and eviction testbench: sch_trk, sch_snp and sch_sf_evict with models of
// the pipe, ingress, egress and memory master around them

module tb_sch_trk;
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"

  localparam int WATCHDOG_CYCLES = 100000;
  localparam int WAIT_LIMIT = 2000;
  localparam logic [2:0] G_DATA = 3'd1;
  localparam logic [2:0] G_OWN = 3'd2;
  localparam logic [2:0] G_UPGRADE = 3'd3;
  localparam logic [2:0] G_IO_READ = 3'd4;
  localparam logic [2:0] G_IO_WRITE = 3'd5;
  localparam logic [2:0] G_AMO = 3'd6;
  localparam logic [1:0] K_NONE = 2'd0;
  localparam logic [1:0] K_INV = 2'd1;
  localparam logic [1:0] K_DGD = 2'd2;
  localparam logic [SLICE_W-1:0] SLICE = 4'd3;
  localparam logic [NODE_W-1:0] OWN_NODE = SLICE_NODE_BASE + SLICE;
  localparam logic [SLICE_W-1:0] PARTNER = 4'd9;
  localparam logic [NODE_W-1:0] PARTNER_NODE = SLICE_NODE_BASE + PARTNER;
  localparam int MEM_LATENCY = 6;
  localparam int SENT_LATENCY = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  string test_name;
  int cycle = 0;

  // ---------------------------------------------------------------------------------------------
  // Stimulus registers

  logic [TIMER_W-1:0] progress_timeout = 20'hfffff;
  logic [TIMER_W-1:0] rsv_timeout = 20'd1000;

  logic alloc = 1'b0;
  logic [TRK_W-1:0] alloc_id;
  logic [REQ_OPC_W-1:0] alloc_opcode;
  logic [NODE_W-1:0] alloc_requester;
  logic [TXN_W-1:0] alloc_txn;
  logic [ADDR_W-1:0] alloc_addr;
  logic [MASK_W-1:0] alloc_mask;
  logic [SF_SET_W_MAX-1:0] alloc_set;
  logic [WAY_W-1:0] alloc_way;
  logic alloc_pinned;
  logic [1:0] alloc_kind;
  logic [AGENTS-1:0] alloc_vec;
  logic alloc_owner_wait;
  logic [AGENT_W-1:0] alloc_owner;
  logic alloc_any_owner;
  logic alloc_buf_valid;
  logic [DBUF_W-1:0] alloc_buf;
  logic alloc_mem_read;
  logic alloc_read_after;
  logic [2:0] alloc_grant;

  logic next_any_owner = 1'b0;
  logic alloc_fwd = 1'b0;
  logic next_fwd = 1'b0;
  logic [REQ_AMO_OP_W-1:0] alloc_amo_op = '0;
  logic [WORD_W-1:0] alloc_opa = '0;
  logic [WORD_W-1:0] alloc_opb = '0;
  logic next_mirrored = 1'b0;
  logic [1:0] next_rec_count = 2'd0;
  logic next_rec_hold = 1'b0;
  logic next_fill = 1'b0;
  logic alloc_mirrored = 1'b0;
  logic [1:0] alloc_rec_count = 2'd0;
  logic alloc_rec_hold = 1'b0;
  logic alloc_fill = 1'b0;
  logic rsv_release = 1'b0;
  logic [TRK_W-1:0] rsv_release_id = '0;
  logic [TRK_W-1:0] rsv_query_id = '0;

  logic vic = 1'b0;
  logic [TRK_W-1:0] vic_id = '0;
  logic vic_capture = 1'b0;
  logic [DAT_W-1:0] vic_flit = '0;
  logic [DBUF_W-1:0] vic_buf = '0;
  logic vic_has_data = 1'b0;
  logic vwr = 1'b0;
  logic [LINE_ADDR_W-1:0] vwr_line = '0;
  logic [DBUF_W-1:0] vwr_buf = '0;
  logic [LINE_ADDR_W-1:0] probe_line = '1;
  wire vwr_hit;
  logic wake_ready = 1'b0;

  logic evict_alloc = 1'b0;
  logic [LINE_ADDR_W-1:0] evict_line = '0;
  logic [SF_SET_W_MAX-1:0] evict_set = '0;
  logic [WAY_W-1:0] evict_way = '0;
  logic [SF_STATE_W-1:0] evict_state = '0;
  logic [AGENTS-1:0] evict_sharers = '0;
  logic evict_vic = 1'b0;
  logic [EVICT_W-1:0] evict_vic_id = '0;
  logic [DBUF_W-1:0] evict_vic_buf = '0;
  logic evict_vic_has_data = 1'b0;
  logic evict_gnt_ok = 1'b1;
  logic evict_mirrored = 1'b0;
  logic evict_rec = 1'b0;

  // Mirror sender and data buffer port models
  logic rec_ok = 1'b1;
  logic retire_valid = 1'b0;
  logic [XID_W-1:0] retire_xid = '0;
  logic mirror_abort = 1'b0;
  logic early_ok = 1'b1;
  logic fill_sent_valid = 1'b0;
  logic [XID_W-1:0] fill_sent_xid = '0;
  logic fill_wait_end = 1'b0;
  logic buf_gnt_ok = 1'b1;
  logic [DBUF_W-1:0] buf_gnt_line = 6'd50;

  logic rsv_valid = 1'b0;
  logic rsv_replay = 1'b0;
  logic retry_grant_sent = 1'b0;
  logic [TRK_W-1:0] retry_grant_trk = '0;
  logic rsv_claim = 1'b0;
  logic rsv_open = 1'b1;
  logic [AGENT_W-1:0] rsv_agent = '0;
  logic [TXN_W-1:0] rsv_txn = '0;

  logic rsp_in_valid = 1'b0;
  wire rsp_wb_open;
  logic [RSP_W-1:0] rsp_in_flit = '0;
  logic dat_in_valid = 1'b0;
  logic [DAT_W-1:0] dat_in_flit = '0;
  logic [XID_W-1:0] lookup_xid = '0;
  logic [AGENT_W-1:0] lookup_src = '0;
  logic [DAT_OPC_W-1:0] lookup_opcode = '0;
  logic lookup_beat = 1'b0;

  logic egr_dat_ok = 1'b1;
  logic egr_rsp_ok = 1'b1;
  logic egr_snp_ok = 1'b1;
  logic mem_rd_ok = 1'b1;
  logic mem_wr_ok = 1'b1;

  // ---------------------------------------------------------------------------------------------
  // DUT wires

  wire [TRK_W:0] open_trackers;
  wire trk_err_valid;
  wire [ERR_EVENT_W-1:0] trk_err_event;
  wire [TRACKERS-1:0] trk_active;
  wire [TRACKERS*LINE_ADDR_W-1:0] trk_line;
  wire [TRACKERS*SF_SET_W_MAX-1:0] trk_set;
  wire [TRACKERS*WAY_W-1:0] trk_way;
  wire [TRACKERS-1:0] trk_pinned;
  wire [TRACKERS-1:0] trk_done;
  wire [TRK_W:0] free_count;
  wire next_free_valid;
  wire [TRK_W-1:0] next_free_id;
  wire rsv_q_valid;
  wire [AGENT_W-1:0] rsv_q_agent;
  wire [TXN_W-1:0] rsv_q_txn;
  wire wake_valid;
  wire [DAT_W-1:0] wake_flit;
  wire [DBUF_W-1:0] wake_buf;
  wire wake_has_data;
  wire rsv_ready;
  wire [TRK_W-1:0] rsv_trk;
  wire snp_trk_rsp_valid;
  wire [RSP_W-1:0] snp_trk_rsp_flit;
  wire snp_trk_dat_valid;
  wire [DAT_W-1:0] snp_trk_dat_flit;
  wire [TRK_W-1:0] snp_trk_xid;
  wire [AGENT_W-1:0] snp_trk_src;
  wire [DAT_OPC_W-1:0] snp_trk_opcode;
  wire snp_trk_beat;
  wire [DBUF_W-1:0] trk_snp_buf;
  wire trk_snp_buf_ok;
  wire [MASK_W-1:0] trk_snp_mask;
  wire snp_evict_rsp_valid;
  wire [RSP_W-1:0] snp_evict_rsp_flit;
  wire snp_evict_dat_valid;
  wire [DAT_W-1:0] snp_evict_dat_flit;
  wire [EVICT_W-1:0] snp_evict_xid;
  wire [AGENT_W-1:0] snp_evict_src;
  wire snp_evict_beat;
  wire evict_rsp_bad;
  wire [DBUF_W-1:0] evict_snp_buf;
  wire evict_snp_buf_ok;
  wire [DBUF_W-1:0] ing_buf;
  wire ing_buf_ok;
  wire [MASK_W-1:0] ing_mask;
  wire dat_valid;
  wire [DAT_W-1:0] dat_hdr;
  wire [DBUF_W-1:0] dat_buf;
  wire dat_hdr_only;
  wire dat_fwd;
  wire dat_ready = dat_valid && egr_dat_ok;
  logic dat_sent = 1'b0;
  logic dat_sent_poison = 1'b0;
  wire rsp_valid;
  wire [RSP_W-1:0] rsp_flit;
  wire rsp_ready = rsp_valid && egr_rsp_ok;
  wire snp_valid;
  wire [SNP_W-1:0] snp_flit;
  wire snp_ready = snp_valid && egr_snp_ok;
  wire rd_valid;
  wire rd_ready = mem_rd_ok;
  wire [LINE_ADDR_W-1:0] rd_line;
  wire rd_mirror;
  wire [DBUF_W-1:0] rd_buf;
  wire [MEM_TAG_W-1:0] rd_tag;
  wire [MEM_CLASS_W-1:0] rd_class;
  logic rd_done = 1'b0;
  logic [MEM_TAG_W-1:0] rd_done_tag = '0;
  logic [DBUF_W-1:0] rd_done_buf = '0;
  logic rd_done_poisoned = 1'b0;
  wire wr_valid;
  wire wr_ready = mem_wr_ok;
  wire [LINE_ADDR_W-1:0] wr_line;
  wire wr_mirror;
  wire [DBUF_W-1:0] wr_buf;
  wire [MEM_TAG_W-1:0] wr_tag;
  wire [MEM_CLASS_W-1:0] wr_class;
  wire [MASK_W-1:0] wr_strb;
  wire wr_poison;
  wire wr_free;
  logic wr_done = 1'b0;
  logic [MEM_TAG_W-1:0] wr_done_tag = '0;
  wire evict_wr_valid;
  wire [EVICT_W-1:0] evict_wr_id;
  wire [LINE_ADDR_W-1:0] evict_wr_line;
  wire [DBUF_W-1:0] evict_wr_buf;
  wire evict_wr_ready;
  wire [DBUF_LINES-1:0] evict_free;
  wire [DBUF_LINES-1:0] evict_wait_done;
  wire [DBUF_LINES-1:0] trk_free;
  wire [DBUF_LINES-1:0] trk_wait_done;
  wire evict_avail;
  wire [EVICT_ENTRIES-1:0] evict_active;
  wire [EVICT_ENTRIES*LINE_ADDR_W-1:0] evict_line_out;
  wire [EVICT_ENTRIES*SF_SET_W_MAX-1:0] evict_set_out;
  wire [EVICT_ENTRIES*WAY_W-1:0] evict_way_out;
  wire [EVICT_ENTRIES-1:0] evict_done;
  wire evict_buf_req;
  wire evict_buf_gnt = evict_buf_req && evict_gnt_ok;
  logic [DBUF_W-1:0] dbuf_line = 6'd60;
  wire evict_snp_valid;
  wire [EVICT_W-1:0] evict_snp_id;
  wire [AGENTS-1:0] evict_snp_vec;
  wire [LINE_ADDR_W-1:0] evict_snp_line;
  wire evict_snp_mirrored;
  wire rec_valid;
  wire [SNP_W-1:0] rec_flit;
  wire rec_ready = rec_valid && rec_ok;
  wire rec_owed;
  wire buf_req;
  wire buf_gnt = buf_req && buf_gnt_ok;

  // Ingress model: an owner writeback taken in this cycle (its beat 0 written, or its header-only
  // flit) is announced in the next, and an ack that meets it in either cycle is flagged
  logic wb_take = 1'b0;
  wire wb_taken = wb_take && ing_buf_ok;
  logic wb_event_valid = 1'b0;
  logic [AGENT_W-1:0] wb_event_src = '0;
  logic [XID_W-1:0] wb_event_xid = '0;
  always @(posedge clk) begin
    wb_event_valid <= wb_taken;
    if (wb_taken) begin
      wb_event_src <= lookup_src;
      wb_event_xid <= lookup_xid;
    end
  end
  wire [NODE_W-1:0] ack_node = rsp_in_flit[RSP_SRC_LSB+:NODE_W];
  wire [XID_W-1:0] ack_xid = rsp_in_flit[RSP_XID_LSB+:XID_W];
  wire ack_from_agent = ack_node < NODE_W'(AGENTS);
  wire [AGENT_W-1:0] ack_agent = ack_node[AGENT_W-1:0];
  assign rsp_wb_open = ack_from_agent && ((wb_event_valid && wb_event_src == ack_agent &&
      wb_event_xid == ack_xid) || (wb_taken && lookup_src == ack_agent && lookup_xid == ack_xid));

  // Atomics unit and a data buffer model behind it
  wire trk_amo_valid;
  wire amo_trk_ready;
  wire [TRK_W-1:0] trk_amo_id;
  wire [DBUF_W-1:0] trk_amo_line;
  wire [WORD_IDX_W-1:0] trk_amo_word;
  wire [REQ_AMO_OP_W-1:0] trk_amo_op;
  wire [WORD_W-1:0] trk_amo_opa;
  wire [WORD_W-1:0] trk_amo_opb;
  wire amo_trk_done;
  wire [TRK_W-1:0] amo_trk_done_id;
  wire [WORD_W-1:0] amo_trk_done_old;
  wire amo_trk_done_poison;
  wire [MASK_W-1:0] amo_trk_done_strb;
  wire amo_rd_valid;
  wire [DBUF_W-1:0] amo_rd_line;
  wire [BEAT_W-1:0] amo_rd_beat;
  logic [DATA_W-1:0] amo_rd_data;
  logic amo_rd_poison;
  wire amo_wr_valid;
  wire [DBUF_W-1:0] amo_wr_line;
  wire [BEAT_W-1:0] amo_wr_beat;
  wire [DATA_W-1:0] amo_wr_data;
  wire [BEAT_BYTES-1:0] amo_wr_be;
  logic dbuf_rd_ok = 1'b1;
  logic dbuf_wr_ok = 1'b1;
  logic [DATA_W-1:0] dbuf_data[DBUF_LINES][BEATS];
  logic [DBUF_LINES-1:0] dbuf_poison = '0;
  int amo_jobs = 0;
  int amo_job_cycle[$];

  // A line taken for a tracker starts clean
  always @(posedge clk) begin
    if (rst_n && alloc && alloc_buf_valid) dbuf_poison[alloc_buf] <= 1'b0;
    if (rst_n && buf_gnt) dbuf_poison[buf_gnt_line] <= 1'b0;
  end

  always @(posedge clk) begin
    if (amo_rd_valid && dbuf_rd_ok) begin
      amo_rd_data <= dbuf_data[amo_rd_line][amo_rd_beat];
      amo_rd_poison <= dbuf_poison[amo_rd_line];
    end
    if (amo_wr_valid && dbuf_wr_ok) begin
      for (int b = 0; b < BEAT_BYTES; b++)
        if (amo_wr_be[b]) dbuf_data[amo_wr_line][amo_wr_beat][b*8+:8] <= amo_wr_data[b*8+:8];
    end
    if (rst_n && trk_amo_valid && amo_trk_ready) begin
      amo_jobs++;
      amo_job_cycle.push_back(cycle);
    end
  end

  sch_amo u_amo (
      .clk(clk),
      .rst_n(rst_n),
      .trk_amo_valid(trk_amo_valid),
      .amo_trk_ready(amo_trk_ready),
      .trk_amo_id(trk_amo_id),
      .trk_amo_line(trk_amo_line),
      .trk_amo_word(trk_amo_word),
      .trk_amo_op(trk_amo_op),
      .trk_amo_opa(trk_amo_opa),
      .trk_amo_opb(trk_amo_opb),
      .amo_dbuf_rd_valid(amo_rd_valid),
      .dbuf_amo_rd_ready(dbuf_rd_ok),
      .amo_dbuf_rd_line(amo_rd_line),
      .amo_dbuf_rd_beat(amo_rd_beat),
      .dbuf_amo_rd_data(amo_rd_data),
      .dbuf_amo_rd_poison(amo_rd_poison),
      .amo_dbuf_wr_valid(amo_wr_valid),
      .dbuf_amo_wr_ready(dbuf_wr_ok),
      .amo_dbuf_wr_line(amo_wr_line),
      .amo_dbuf_wr_beat(amo_wr_beat),
      .amo_dbuf_wr_data(amo_wr_data),
      .amo_dbuf_wr_be(amo_wr_be),
      .amo_trk_done(amo_trk_done),
      .amo_trk_done_id(amo_trk_done_id),
      .amo_trk_done_old(amo_trk_done_old),
      .amo_trk_done_poison(amo_trk_done_poison),
      .amo_trk_done_strb(amo_trk_done_strb)
  );

  sch_trk #(
      .MIRROR_EN(1),
      .AMO_EN(1),
      .DCT_EN(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_id(SLICE),
      .strap_partner_id(PARTNER),
      .ras_progress_timeout(progress_timeout),
      .ras_rsv_timeout(rsv_timeout),
      .trk_ras_open_trackers(open_trackers),
      .trk_ras_err_valid(trk_err_valid),
      .trk_ras_err_event(trk_err_event),
      .trk_pipe_active(trk_active),
      .trk_pipe_line(trk_line),
      .trk_pipe_set(trk_set),
      .trk_pipe_way(trk_way),
      .trk_pipe_pinned(trk_pinned),
      .trk_pipe_done(trk_done),
      .trk_pipe_free_count(free_count),
      .trk_pipe_next_free_valid(next_free_valid),
      .trk_pipe_next_free_id(next_free_id),
      .pipe_trk_rsv_id(rsv_query_id),
      .trk_pipe_rsv_valid(rsv_q_valid),
      .trk_pipe_rsv_agent(rsv_q_agent),
      .trk_pipe_rsv_txn(rsv_q_txn),
      .pipe_trk_rsv_release_s4(rsv_release),
      .pipe_trk_rsv_release_id_s4(rsv_release_id),
      .trk_pipe_rsv_count(),
      .trk_pipe_rsv_park(),
      .pipe_trk_park_spare(1'b1),
      .pipe_trk_alloc_s4(alloc),
      .pipe_trk_id_s4(alloc_id),
      .pipe_trk_opcode_s4(alloc_opcode),
      .pipe_trk_requester_s4(alloc_requester),
      .pipe_trk_txn_s4(alloc_txn),
      .pipe_trk_addr_s4(alloc_addr),
      .pipe_trk_mask_s4(alloc_mask),
      .pipe_trk_set_s4(alloc_set),
      .pipe_trk_way_s4(alloc_way),
      .pipe_trk_pinned_s4(alloc_pinned),
      .pipe_trk_snp_kind_s4(alloc_kind),
      .pipe_trk_snp_vec_s4(alloc_vec),
      .pipe_trk_owner_wait_s4(alloc_owner_wait),
      .pipe_trk_owner_s4(alloc_owner),
      .pipe_trk_any_owner_s4(alloc_any_owner),
      .pipe_trk_buf_valid_s4(alloc_buf_valid),
      .pipe_trk_buf_s4(alloc_buf),
      .pipe_trk_mem_read_s4(alloc_mem_read),
      .pipe_trk_read_after_s4(alloc_read_after),
      .pipe_trk_grant_s4(alloc_grant),
      .pipe_trk_fwd_s4(alloc_fwd),
      .pipe_trk_amo_op_s4(alloc_amo_op),
      .pipe_trk_amo_opa_s4(alloc_opa),
      .pipe_trk_amo_opb_s4(alloc_opb),
      .pipe_trk_mirrored_s4(alloc_mirrored),
      .pipe_trk_rec_count_s4(alloc_rec_count),
      .pipe_trk_rec_hold_s4(alloc_rec_hold),
      .pipe_trk_fill_s4(alloc_fill),
      .pipe_trk_vic_s4(vic),
      .pipe_trk_vic_id_s4(vic_id),
      .pipe_trk_vic_capture_s4(vic_capture),
      .pipe_trk_vic_flit_s4(vic_flit),
      .pipe_trk_vic_buf_s4(vic_buf),
      .pipe_trk_vic_has_data_s4(vic_has_data),
      .pipe_trk_vwr_s4(vwr),
      .pipe_trk_vwr_line_addr_s4(vwr_line),
      .pipe_trk_vwr_buf_s4(vwr_buf),
      .pipe_trk_line_s3(probe_line),
      .trk_pipe_vwr_hit_s4(vwr_hit),
      .trk_pipe_vic_wake_valid(wake_valid),
      .trk_pipe_vic_wake_flit(wake_flit),
      .trk_pipe_vic_wake_buf(wake_buf),
      .trk_pipe_vic_wake_has_data(wake_has_data),
      .pipe_trk_vic_wake_ready(wake_ready),
      .ing_trk_rsv_valid(rsv_valid),
      .ing_trk_rsv_agent(rsv_agent),
      .ing_trk_rsv_txn(rsv_txn),
      .ing_trk_rsv_replay(rsv_replay),
      .ing_trk_rsv_release(1'b0),
      .ing_trk_rsv_release_trk({TRK_W{1'b0}}),
      .pipe_trk_rsv_claim(rsv_claim),
      .pipe_trk_rsv_open(rsv_open),
      .trk_ing_rsv_ready(rsv_ready),
      .trk_ing_rsv_trk(rsv_trk),
      .egr_trk_retry_grant_sent(retry_grant_sent),
      .egr_trk_retry_grant_trk(retry_grant_trk),
      .snp_trk_rsp_valid(snp_trk_rsp_valid),
      .snp_trk_rsp_flit(snp_trk_rsp_flit),
      .ing_rsp_wb_open(rsp_wb_open),
      .ing_wb_valid(wb_event_valid),
      .ing_wb_src(wb_event_src),
      .ing_wb_xid(wb_event_xid),
      .snp_trk_dat_valid(snp_trk_dat_valid),
      .snp_trk_dat_flit(snp_trk_dat_flit),
      .snp_trk_xid(snp_trk_xid),
      .snp_trk_src(snp_trk_src),
      .snp_trk_opcode(snp_trk_opcode),
      .snp_trk_beat(snp_trk_beat),
      .trk_snp_buf(trk_snp_buf),
      .trk_snp_buf_ok(trk_snp_buf_ok),
      .trk_snp_mask(trk_snp_mask),
      .trk_egr_dat_valid(dat_valid),
      .trk_egr_dat_hdr(dat_hdr),
      .trk_egr_dat_buf(dat_buf),
      .trk_egr_dat_hdr_only(dat_hdr_only),
      .trk_egr_dat_fwd(dat_fwd),
      .egr_trk_dat_ready(dat_ready),
      .egr_trk_dat_sent(dat_sent),
      .egr_trk_dat_poison(dat_sent_poison),
      .trk_egr_rsp_valid(rsp_valid),
      .trk_egr_rsp_flit(rsp_flit),
      .egr_trk_rsp_ready(rsp_ready),
      .trk_mem_rd_valid(rd_valid),
      .mem_trk_rd_ready(rd_ready),
      .trk_mem_rd_line_addr(rd_line),
      .trk_mem_rd_mirror(rd_mirror),
      .trk_mem_rd_buf(rd_buf),
      .trk_mem_rd_tag(rd_tag),
      .trk_mem_rd_class(rd_class),
      .mem_trk_rd_done(rd_done),
      .mem_trk_rd_tag(rd_done_tag),
      .mem_trk_rd_buf(rd_done_buf),
      .mem_trk_rd_poisoned(rd_done_poisoned),
      .trk_mem_wr_valid(wr_valid),
      .mem_trk_wr_ready(wr_ready),
      .trk_mem_wr_line_addr(wr_line),
      .trk_mem_wr_mirror(wr_mirror),
      .trk_mem_wr_buf(wr_buf),
      .trk_mem_wr_tag(wr_tag),
      .trk_mem_wr_class(wr_class),
      .trk_mem_wr_strb(wr_strb),
      .trk_mem_wr_poison(wr_poison),
      .trk_mem_wr_free(wr_free),
      .mem_trk_wr_done(wr_done),
      .mem_trk_wr_tag(wr_done_tag),
      .mem_trk_wr_error(1'b0),
      .evict_trk_wr_valid(evict_wr_valid),
      .evict_trk_wr_id(evict_wr_id),
      .evict_trk_wr_line_addr(evict_wr_line),
      .evict_trk_wr_buf(evict_wr_buf),
      .trk_evict_wr_ready(evict_wr_ready),
      .evict_dbuf_free(evict_free),
      .evict_dbuf_dat_wait_done(evict_wait_done),
      .evict_trk_rsp_bad(evict_rsp_bad),
      .trk_dbuf_free(trk_free),
      .trk_dbuf_dat_wait_done(trk_wait_done),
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
      .amo_trk_done_old(amo_trk_done_old),
      .amo_trk_done_poison(amo_trk_done_poison),
      .amo_trk_done_strb(amo_trk_done_strb),
      .trk_mout_rec_valid(rec_valid),
      .trk_mout_rec(rec_flit),
      .mout_trk_rec_ready(rec_ready),
      .trk_mout_rec_owed(rec_owed),
      .mout_retire_valid(retire_valid),
      .mout_retire_xid(retire_xid),
      .mout_abort(mirror_abort),
      .mout_fill_sent_valid(fill_sent_valid),
      .mout_fill_sent_xid(fill_sent_xid),
      .mout_fill_wait_end(fill_wait_end),
      .mout_early_ok(early_ok),
      .trk_dbuf_alloc_req(buf_req),
      .trk_dbuf_alloc_gnt(buf_gnt),
      .dbuf_trk_line(buf_gnt_line)
  );

  sch_snp u_snp (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_id(SLICE),
      .pipe_snp_valid_s4(alloc && (alloc_kind != K_NONE)),
      .pipe_snp_kind_s4(alloc_kind),
      .pipe_snp_vec_s4(alloc_vec),
      .pipe_snp_xid_s4({1'b0, alloc_id}),
      .pipe_snp_addr_s4(alloc_addr),
      .pipe_snp_fwd_s4(alloc_fwd),
      .pipe_snp_fwd_node_s4(alloc_requester),
      .pipe_snp_fwd_txn_s4(alloc_txn),
      .pipe_snp_mirrored_s4(alloc_mirrored),
      .evict_snp_valid(evict_snp_valid),
      .evict_snp_id(evict_snp_id),
      .evict_snp_vec(evict_snp_vec),
      .evict_snp_line(evict_snp_line),
      .evict_snp_mirrored(evict_snp_mirrored),
      .snp_egr_valid(snp_valid),
      .snp_egr_flit(snp_flit),
      .egr_snp_ready(snp_ready),
      .ing_trk_rsp_valid(rsp_in_valid),
      .ing_trk_rsp_flit(rsp_in_flit),
      .ing_trk_dat_valid(dat_in_valid),
      .ing_trk_dat_flit(dat_in_flit),
      .ing_trk_xid(lookup_xid),
      .ing_trk_src(lookup_src),
      .ing_trk_opcode(lookup_opcode),
      .ing_trk_beat(lookup_beat),
      .trk_ing_buf(ing_buf),
      .trk_ing_buf_ok(ing_buf_ok),
      .trk_ing_mask(ing_mask),
      .snp_trk_rsp_valid(snp_trk_rsp_valid),
      .snp_trk_rsp_flit(snp_trk_rsp_flit),
      .snp_trk_dat_valid(snp_trk_dat_valid),
      .snp_trk_dat_flit(snp_trk_dat_flit),
      .snp_trk_xid(snp_trk_xid),
      .snp_trk_src(snp_trk_src),
      .snp_trk_opcode(snp_trk_opcode),
      .snp_trk_beat(snp_trk_beat),
      .trk_snp_buf(trk_snp_buf),
      .trk_snp_buf_ok(trk_snp_buf_ok),
      .trk_snp_mask(trk_snp_mask),
      .snp_evict_rsp_valid(snp_evict_rsp_valid),
      .snp_evict_rsp_flit(snp_evict_rsp_flit),
      .snp_evict_dat_valid(snp_evict_dat_valid),
      .snp_evict_dat_flit(snp_evict_dat_flit),
      .snp_evict_xid(snp_evict_xid),
      .snp_evict_src(snp_evict_src),
      .snp_evict_beat(snp_evict_beat),
      .evict_snp_buf(evict_snp_buf),
      .evict_snp_buf_ok(evict_snp_buf_ok)
  );

  sch_sf_evict u_evict (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_evict_alloc_s4(evict_alloc),
      .pipe_evict_line_s4(evict_line),
      .pipe_evict_set_s4(evict_set),
      .pipe_evict_way_s4(evict_way),
      .pipe_evict_state_s4(evict_state),
      .pipe_evict_sharers_s4(evict_sharers),
      .pipe_evict_mirrored_s4(evict_mirrored),
      .pipe_evict_rec_s4(evict_rec),
      .mout_retire_valid(retire_valid),
      .mout_retire_xid(retire_xid),
      .mout_abort(mirror_abort),
      .evict_pipe_avail(evict_avail),
      .evict_pipe_active(evict_active),
      .evict_pipe_line(evict_line_out),
      .evict_pipe_set(evict_set_out),
      .evict_pipe_way(evict_way_out),
      .evict_pipe_done(evict_done),
      .pipe_evict_vic_s4(evict_vic),
      .pipe_evict_vic_id_s4(evict_vic_id),
      .pipe_evict_vic_flit_s4({DAT_W{1'b0}}),
      .pipe_evict_vic_buf_s4(evict_vic_buf),
      .pipe_evict_vic_has_data_s4(evict_vic_has_data),
      .evict_dbuf_alloc_req(evict_buf_req),
      .evict_dbuf_alloc_gnt(evict_buf_gnt),
      .dbuf_pipe_line(dbuf_line),
      .evict_snp_valid(evict_snp_valid),
      .evict_snp_id(evict_snp_id),
      .evict_snp_vec(evict_snp_vec),
      .evict_snp_line(evict_snp_line),
      .evict_snp_mirrored(evict_snp_mirrored),
      .snp_evict_rsp_valid(snp_evict_rsp_valid),
      .snp_evict_rsp_flit(snp_evict_rsp_flit),
      .ing_rsp_wb_open(rsp_wb_open),
      .ing_wb_valid(wb_event_valid),
      .ing_wb_src(wb_event_src),
      .ing_wb_xid(wb_event_xid),
      .snp_evict_dat_valid(snp_evict_dat_valid),
      .snp_evict_dat_flit(snp_evict_dat_flit),
      .snp_evict_xid(snp_evict_xid),
      .snp_evict_src(snp_evict_src),
      .snp_evict_beat(snp_evict_beat),
      .evict_snp_buf(evict_snp_buf),
      .evict_snp_buf_ok(evict_snp_buf_ok),
      .evict_trk_wr_valid(evict_wr_valid),
      .evict_trk_wr_id(evict_wr_id),
      .evict_trk_wr_line_addr(evict_wr_line),
      .evict_trk_wr_buf(evict_wr_buf),
      .trk_evict_wr_ready(evict_wr_ready),
      .evict_dbuf_free(evict_free),
      .evict_dbuf_dat_wait_done(evict_wait_done),
      .evict_trk_rsp_bad(evict_rsp_bad)
  );

  // ---------------------------------------------------------------------------------------------
  // Failure and watchdog

  task automatic fail(input string reason);
    begin
      $display("TEST FAILED %s: %s", test_name, reason);
      $fatal(1, "test failed");
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("cycle watchdog expired");
  end

  // ---------------------------------------------------------------------------------------------
  // Egress model: records every message, reports lines sent in order with the poison bit that
  // the data buffer line had when its beats were read

  typedef struct {
    int cycle;
    logic [DAT_W-1:0] hdr;
    logic [DBUF_W-1:0] buf_line;
    logic fwd;
  } dat_msg_t;
  dat_msg_t dat_log[$];
  logic [RSP_W-1:0] rsp_log[$];
  logic [SNP_W-1:0] snp_log[$];
  logic [SNP_W-1:0] last_snp;
  int sent_due[$];
  logic sent_poison[$];
  int fast_hits = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dat_ready) begin
        dat_log.push_back('{cycle, dat_hdr, dat_buf, dat_fwd});
        sent_due.push_back(cycle + SENT_LATENCY);
        sent_poison.push_back(dbuf_poison[dat_buf]);
        if (dat_hdr_only) fail("tracker grant without data");
      end
      if (rd_done && dat_valid) fast_hits++;
      if (rsp_ready) rsp_log.push_back(rsp_flit);
      if (snp_ready) snp_log.push_back(snp_flit);
    end
  end

  // Mirror sender model: records the trackers queue
  typedef struct {
    int cycle;
    logic [SNP_W-1:0] flit;
  } rec_msg_t;
  rec_msg_t rec_log[$];
  logic dat_mirrored_expect = 1'b0;
  logic snp_mirrored_expect = 1'b0;

  always @(posedge clk) begin
    if (rst_n && rec_ready) rec_log.push_back('{cycle, rec_flit});
  end

  always @(negedge clk) begin
    dat_sent <= 1'b0;
    dat_sent_poison <= 1'b0;
    if (sent_due.size() > 0 && sent_due[0] <= cycle) begin
      void'(sent_due.pop_front());
      dat_sent <= 1'b1;
      dat_sent_poison <= sent_poison.pop_front();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Memory model: reads from port P (the pipe) and port Q, writes with B after a delay

  typedef struct {
    int due;
    logic [MEM_TAG_W-1:0] tag;
    logic [DBUF_W-1:0] buf_line;
  } mem_op_t;
  typedef struct {
    logic [LINE_ADDR_W-1:0] line;
    logic [DBUF_W-1:0] buf_line;
    logic [MEM_TAG_W-1:0] tag;
    logic [MASK_W-1:0] strb;
    logic free;
  } wr_msg_t;
  mem_op_t rd_pending[$];
  mem_op_t wr_pending[$];
  wr_msg_t wr_log[$];
  logic [MEM_TAG_W-1:0] rd_q_log[$];
  logic [DBUF_W-1:0] rd_q_buf_log[$];
  logic [TRACKERS-1:0] poison_tag = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_valid && rd_ready) begin
        rd_pending.push_back('{cycle + MEM_LATENCY, rd_tag, rd_buf});
        rd_q_log.push_back(rd_tag);
        rd_q_buf_log.push_back(rd_buf);
        if (rd_mirror || rd_class != MEM_CLASS_HOME) fail("tracker read not of home class");
      end
      if (wr_valid && wr_ready) begin
        wr_log.push_back('{wr_line, wr_buf, wr_tag, wr_strb, wr_free});
        wr_pending.push_back('{cycle + MEM_LATENCY, wr_tag, wr_buf});
        if (wr_mirror || wr_poison) fail("tracker write with mirror or poison flag");
      end
      if (alloc && alloc_mem_read)
        rd_pending.push_back('{cycle + MEM_LATENCY, {2'b0, alloc_id}, alloc_buf});
    end
  end

  always @(negedge clk) begin
    rd_done <= 1'b0;
    wr_done <= 1'b0;
    if (rd_pending.size() > 0 && rd_pending[0].due <= cycle) begin
      mem_op_t op;
      op = rd_pending.pop_front();
      rd_done <= 1'b1;
      rd_done_tag <= op.tag;
      rd_done_buf <= op.buf_line;
      rd_done_poisoned <= poison_tag[op.tag[TRK_W-1:0]];
      if (poison_tag[op.tag[TRK_W-1:0]]) dbuf_poison[op.buf_line] <= 1'b1;
    end
    if (wr_pending.size() > 0 && wr_pending[0].due <= cycle) begin
      mem_op_t op;
      op = wr_pending.pop_front();
      wr_done <= 1'b1;
      wr_done_tag <= op.tag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error events, completions and data buffer releases

  logic [ERR_EVENT_W-1:0] err_log[$];
  int done_count[TRACKERS];
  int free_count_line[DBUF_LINES];
  int wait_done_line[DBUF_LINES];
  int evict_done_count[EVICT_ENTRIES];
  int evict_free_line[DBUF_LINES];
  int wr_done_count[TRACKERS];
  int rd_done_count[TRACKERS];
  int rd_done_cycle[TRACKERS];
  int notice_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (trk_err_valid) err_log.push_back(trk_err_event);
      for (int t = 0; t < TRACKERS; t++) if (trk_done[t]) done_count[t]++;
      for (int e = 0; e < EVICT_ENTRIES; e++) if (evict_done[e]) evict_done_count[e]++;
      if (wr_done && wr_done_tag < TRACKERS) wr_done_count[wr_done_tag[TRK_W-1:0]]++;
      if (rd_done && rd_done_tag < TRACKERS) begin
        rd_done_count[rd_done_tag[TRK_W-1:0]]++;
        rd_done_cycle[rd_done_tag[TRK_W-1:0]] = cycle;
      end
      if (dat_in_valid) notice_cycle = cycle;
      for (int l = 0; l < DBUF_LINES; l++) begin
        if (trk_free[l]) free_count_line[l]++;
        if (trk_wait_done[l]) wait_done_line[l]++;
        if (evict_free[l]) evict_free_line[l]++;
      end
    end
  end

  function automatic logic [ERR_CODE_W-1:0] err_code(input logic [ERR_EVENT_W-1:0] ev);
    return ev[ERR_EVENT_W-1-:ERR_CODE_W];
  endfunction
  function automatic logic [ERR_ID_W-1:0] err_id(input logic [ERR_EVENT_W-1:0] ev);
    return ev[ERR_ID_W-1:0];
  endfunction
  function automatic logic [ADDR_W-1:0] err_addr(input logic [ERR_EVENT_W-1:0] ev);
    return ev[ERR_ID_W+NODE_W+:ADDR_W];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus tasks, all driven on the falling edge

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic logic [ADDR_W-1:0] line_addr(input int index);
    return ADDR_W'(64'h0004_0000 + index * 64'h40);
  endfunction

  task automatic start(
      input logic [TRK_W-1:0] id, input logic [2:0] grant, input logic [NODE_W-1:0] requester,
      input logic [TXN_W-1:0] txn, input logic [ADDR_W-1:0] addr, input logic [1:0] kind,
      input logic [AGENTS-1:0] vec, input logic owner_wait, input logic [AGENT_W-1:0] owner,
      input logic buf_valid, input logic [DBUF_W-1:0] buf_line, input logic mem_read,
      input logic read_after, input logic [MASK_W-1:0] mask);
    begin
      @(negedge clk);
      alloc = 1'b1;
      alloc_id = id;
      alloc_opcode = REQ_RD_SHARED;
      alloc_requester = requester;
      alloc_txn = txn;
      alloc_addr = addr;
      alloc_mask = mask;
      alloc_set = SF_SET_W_MAX'(addr[LINE_OFS_W+:SF_SET_W_MAX]);
      alloc_way = 4'd2;
      alloc_pinned = (grant <= G_UPGRADE);
      alloc_kind = kind;
      alloc_vec = vec;
      alloc_owner_wait = owner_wait;
      alloc_owner = owner;
      alloc_any_owner = next_any_owner;
      alloc_fwd = next_fwd;
      alloc_buf_valid = buf_valid;
      alloc_buf = buf_line;
      alloc_mem_read = mem_read;
      alloc_read_after = read_after;
      alloc_grant = grant;
      alloc_mirrored = next_mirrored;
      alloc_rec_count = next_rec_count;
      alloc_rec_hold = next_rec_hold;
      alloc_fill = next_fill;
      @(negedge clk);
      alloc = 1'b0;
      alloc_mirrored = 1'b0;
      alloc_fill = 1'b0;
    end
  endtask

  task automatic send_rsp(input logic [RSP_OPC_W-1:0] opc, input logic [NODE_W-1:0] src,
                          input logic [XID_W-1:0] xid, input logic victim_sent);
    begin
      @(negedge clk);
      rsp_in_valid = 1'b1;
      rsp_in_flit = '0;
      rsp_in_flit[RSP_OPC_LSB+:RSP_OPC_W] = opc;
      rsp_in_flit[RSP_SRC_LSB+:NODE_W] = src;
      rsp_in_flit[RSP_TGT_LSB+:NODE_W] = OWN_NODE;
      rsp_in_flit[RSP_XID_LSB+:XID_W] = xid;
      rsp_in_flit[RSP_VICTIM_SENT_LSB] = victim_sent;
      @(negedge clk);
      rsp_in_valid = 1'b0;
    end
  endtask

  // DAT notice as ingress gives it after the last beat: the header alone. The xid lookup
  // is checked first, as ingress does before it writes the data.
  task automatic send_dat(input logic [DAT_OPC_W-1:0] opc, input logic [NODE_W-1:0] src,
                          input logic [XID_W-1:0] xid, input logic hdr_only,
                          input logic [DBUF_W-1:0] expect_buf);
    begin
      @(negedge clk);
      lookup_xid = xid;
      lookup_src = src[AGENT_W-1:0];
      lookup_opcode = opc;
      wb_take = hdr_only && ((opc == DAT_INV_WB) || (opc == DAT_DGD_WB));
      @(posedge clk);
      if (!ing_buf_ok) fail($sformatf("data buffer lookup refused for id %0d", xid));
      if (!hdr_only && ing_buf != expect_buf)
        fail($sformatf("lookup for id %0d gave line %0d, expected %0d", xid, ing_buf, expect_buf));
      @(negedge clk);
      wb_take = 1'b0;
      dat_in_valid = 1'b1;
      dat_in_flit = '0;
      dat_in_flit[DAT_OPC_LSB+:DAT_OPC_W] = opc;
      dat_in_flit[DAT_SRC_LSB+:NODE_W] = src;
      dat_in_flit[DAT_TGT_LSB+:NODE_W] = OWN_NODE;
      dat_in_flit[DAT_XID_LSB+:XID_W] = xid;
      dat_in_flit[DAT_HDR_ONLY_LSB] = hdr_only;
      dat_in_flit[DAT_STATE_LSB+:DAT_STATE_W] = hdr_only ? GRANT_E : GRANT_M;
      @(negedge clk);
      dat_in_valid = 1'b0;
    end
  endtask

  task automatic send_victim(input logic [TRK_W-1:0] id, input logic capture,
                             input logic [NODE_W-1:0] src, input logic has_data,
                             input logic [DBUF_W-1:0] buf_line);
    begin
      @(negedge clk);
      vic = 1'b1;
      vic_id = id;
      vic_capture = capture;
      vic_flit = '0;
      vic_flit[DAT_OPC_LSB+:DAT_OPC_W] = DAT_VICTIM_WB;
      vic_flit[DAT_SRC_LSB+:NODE_W] = src;
      vic_flit[DAT_HDR_ONLY_LSB] = !has_data;
      vic_flit[DAT_DATA_LSB-1] = 1'b0;
      vic_buf = buf_line;
      vic_has_data = has_data;
      @(negedge clk);
      vic = 1'b0;
    end
  endtask

  // Waits for the next DAT grant and checks its header
  task automatic expect_dat(input logic [DAT_OPC_W-1:0] opc, input logic [DAT_STATE_W-1:0] state,
                            input logic [NODE_W-1:0] tgt, input logic [TXN_W-1:0] txn,
                            input logic [XID_W-1:0] xid, input logic [ADDR_W-1:0] addr,
                            input logic [DBUF_W-1:0] buf_line);
    int waited;
    dat_msg_t msg;
    begin
      waited = 0;
      while (dat_log.size() == 0) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("no DAT grant");
      end
      msg = dat_log.pop_front();
      if (msg.hdr[DAT_OPC_LSB+:DAT_OPC_W] != opc)
        fail($sformatf("DAT opcode %0d, expected %0d", msg.hdr[DAT_OPC_LSB+:DAT_OPC_W], opc));
      if (msg.hdr[DAT_STATE_LSB+:DAT_STATE_W] != state)
        fail($sformatf("DAT state %0d, expected %0d", msg.hdr[DAT_STATE_LSB+:DAT_STATE_W], state));
      if (msg.hdr[DAT_SRC_LSB+:NODE_W] != OWN_NODE) fail("DAT source is not this slice");
      if (msg.hdr[DAT_TGT_LSB+:NODE_W] != tgt) fail("DAT target is not the requester");
      if (msg.hdr[DAT_TXN_LSB+:TXN_W] != txn) fail("DAT txn mismatch");
      if (msg.hdr[DAT_XID_LSB+:XID_W] != xid) fail("DAT xid mismatch");
      if (msg.hdr[DAT_ADDR_LSB+:ADDR_W] != addr) fail("DAT address mismatch");
      if (msg.buf_line != buf_line)
        fail($sformatf("DAT from line %0d, expected %0d", msg.buf_line, buf_line));
      if (msg.hdr[DAT_DATA_LSB+:DATA_W] != '0 || msg.hdr[DAT_BEAT_LSB] || msg.hdr[DAT_POISON_LSB])
        fail("DAT header has reserved fields set");
      if (msg.hdr[DAT_MIRRORED_LSB] !== (dat_mirrored_expect && opc != DAT_IO_RD_DATA))
        fail($sformatf("DAT mirrored bit %0d, expected %0d", msg.hdr[DAT_MIRRORED_LSB],
                       dat_mirrored_expect));
    end
  endtask

  task automatic expect_rsp(input logic [RSP_OPC_W-1:0] opc, input logic [NODE_W-1:0] tgt,
                            input logic [TXN_W-1:0] txn, input logic [XID_W-1:0] xid);
    int waited;
    logic [RSP_W-1:0] flit;
    begin
      waited = 0;
      while (rsp_log.size() == 0) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail($sformatf("no RSP, expected opcode %0d", opc));
      end
      flit = rsp_log.pop_front();
      if (flit[RSP_OPC_LSB+:RSP_OPC_W] != opc)
        fail($sformatf("RSP opcode %0d, expected %0d", flit[RSP_OPC_LSB+:RSP_OPC_W], opc));
      if (flit[RSP_TGT_LSB+:NODE_W] != tgt || flit[RSP_TXN_LSB+:TXN_W] != txn)
        fail("RSP target or txn mismatch");
      if (flit[RSP_XID_LSB+:XID_W] != xid) fail("RSP xid mismatch");
      if (flit[RSP_SRC_LSB+:NODE_W] != OWN_NODE) fail("RSP source is not this slice");
    end
  endtask

  task automatic expect_snp(input logic [SNP_OPC_W-1:0] opc, input logic [AGENTS-1:0] vec,
                            input logic [XID_W-1:0] xid, input logic [ADDR_W-1:0] addr);
    int waited;
    logic [SNP_W-1:0] flit;
    begin
      waited = 0;
      while (snp_log.size() == 0) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("no snoop sent");
      end
      flit = snp_log.pop_front();
      last_snp = flit;
      if (flit[SNP_OPC_LSB+:SNP_OPC_W] != opc) fail("snoop opcode mismatch");
      if (flit[SNP_VEC_LSB+:AGENTS] != vec) fail("snoop vector mismatch");
      if (flit[SNP_XID_LSB+:XID_W] != xid) fail("snoop xid mismatch");
      if (flit[SNP_ADDR_LSB+:ADDR_W] != addr) fail("snoop address mismatch");
      if (flit[SNP_SRC_LSB+:NODE_W] != OWN_NODE) fail("snoop source is not this slice");
      if (flit[SNP_MIRRORED_LSB] !== snp_mirrored_expect) fail("snoop mirrored bit mismatch");
    end
  endtask

  task automatic expect_write(input logic [ADDR_W-1:0] addr, input logic [DBUF_W-1:0] buf_line,
                              input logic [MEM_TAG_W-1:0] tag, input logic free);
    int waited;
    wr_msg_t msg;
    begin
      waited = 0;
      while (wr_log.size() == 0) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("no memory write");
      end
      msg = wr_log.pop_front();
      if (msg.line != addr[ADDR_W-1:LINE_OFS_W]) fail("memory write of the wrong line");
      if (msg.buf_line != buf_line) fail("memory write from the wrong data buffer line");
      if (msg.tag != tag) fail($sformatf("memory write tag %0d, expected %0d", msg.tag, tag));
      if (msg.strb != {MASK_W{1'b1}}) fail("memory write without full strobes");
      if (msg.free != free) fail("memory write free flag mismatch");
    end
  endtask

  task automatic expect_done(input logic [TRK_W-1:0] id, input int count);
    int waited;
    begin
      waited = 0;
      while (done_count[id] < count) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail($sformatf("tracker %0d did not complete", id));
      end
      if (done_count[id] != count) fail($sformatf("tracker %0d completed twice", id));
      if (trk_active[id]) fail("tracker still active after completion");
    end
  endtask

  task automatic expect_not_done(input logic [TRK_W-1:0] id, input int count, input int cycles);
    begin
      repeat (cycles) begin
        @(negedge clk);
        if (done_count[id] != count) fail($sformatf("tracker %0d completed too early", id));
      end
    end
  endtask

  task automatic expect_quiet(input int cycles);
    begin
      repeat (cycles) begin
        @(negedge clk);
        if (dat_log.size() != 0) fail("unexpected DAT grant");
        if (rsp_log.size() != 0) fail("unexpected RSP");
      end
    end
  endtask

  task automatic expect_freed(input logic [DBUF_W-1:0] buf_line, input int count);
    begin
      idle(3);
      if (free_count_line[buf_line] != count)
        fail($sformatf(
             "data buffer line %0d released %0d times, expected %0d",
             buf_line,
             free_count_line[buf_line],
             count
             ));
    end
  endtask

  task automatic expect_err(input logic [ERR_CODE_W-1:0] code, input logic [ERR_ID_W-1:0] id);
    int waited;
    logic [ERR_EVENT_W-1:0] ev;
    begin
      waited = 0;
      while (err_log.size() == 0) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail($sformatf("no error event, expected code %0d", code));
      end
      ev = err_log.pop_front();
      if (err_code(ev) != code || err_id(ev) != id)
        fail($sformatf(
             "error code %0d id %0d, expected %0d id %0d", err_code(ev), err_id(ev), code, id));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed cases

  task automatic case_rdshared_unowned;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(1);
      start(6'd5, G_DATA, 6'd4, 8'h11, a, K_NONE, '0, 0, 0, 1, 6'd7, 1, 0, '1);
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd4, 8'h11, 7'd5, a, 6'd7);
      if (fast_hits == 0) fail("grant did not leave in the cycle the memory read completed");
      expect_not_done(6'd5, 0, 20);
      send_rsp(RSP_COMP_ACK, 6'd4, 7'd5, 0);
      expect_done(6'd5, 1);
      expect_freed(6'd7, 1);
      if (wait_done_line[7] != 1) fail("data buffer wait not released");
      if (wr_log.size() != 0) fail("memory written for a clean read");
    end
  endtask

  task automatic case_rdown_shared;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(2);
      start(6'd9, G_OWN, 6'd1, 8'h22, a, K_INV, 32'h0000_0c04, 0, 0, 1, 6'd12, 1, 0, '1);
      expect_snp(SNP_INV, 32'h0000_0c04, 7'd9, a);
      send_rsp(RSP_INV_ACK, 6'd2, 7'd9, 0);
      send_rsp(RSP_INV_ACK, 6'd10, 7'd9, 0);
      idle(MEM_LATENCY + 4);
      expect_quiet(2);
      send_rsp(RSP_INV_ACK, 6'd11, 7'd9, 0);
      expect_dat(DAT_OWN_ACK, GRANT_E, 6'd1, 8'h22, 7'd9, a, 6'd12);
      send_rsp(RSP_COMP_ACK, 6'd1, 7'd9, 0);
      expect_done(6'd9, 1);
      expect_freed(6'd12, 1);
    end
  endtask

  task automatic case_rdshared_dirty_owner;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(3);
      start(6'd0, G_DATA, 6'd6, 8'h33, a, K_DGD, 32'h0000_0100, 1, 5'd8, 1, 6'd20, 0, 1, '1);
      expect_snp(SNP_DGD, 32'h0000_0100, 7'd0, a);
      send_dat(DAT_DGD_WB, 6'd8, 7'd0, 0, 6'd20);
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd6, 8'h33, 7'd0, a, 6'd20);
      expect_write(a, 6'd20, 8'd0, 0);
      if (rd_q_log.size() != 0) fail("memory read although the owner sent dirty data");
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd0, 0);
      expect_done(6'd0, 1);
      expect_freed(6'd20, 1);
    end
  endtask

  task automatic case_rdown_dirty_owner;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(4);
      start(6'd1, G_OWN, 6'd6, 8'h44, a, K_INV, 32'h0000_0200, 1, 5'd9, 1, 6'd21, 0, 1, '1);
      expect_snp(SNP_INV, 32'h0000_0200, 7'd1, a);
      send_dat(DAT_INV_WB, 6'd9, 7'd1, 0, 6'd21);
      expect_dat(DAT_OWN_ACK, GRANT_M, 6'd6, 8'h44, 7'd1, a, 6'd21);
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd1, 0);
      expect_done(6'd1, 1);
      if (wr_log.size() != 0) fail("dirty data handed on as M was also written to memory");
      expect_freed(6'd21, 1);
    end
  endtask

  task automatic case_owner_clean_reads_memory;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(5);
      start(6'd2, G_OWN, 6'd6, 8'h55, a, K_INV, 32'h0000_0400, 1, 5'd10, 1, 6'd22, 0, 1, '1);
      expect_snp(SNP_INV, 32'h0000_0400, 7'd2, a);
      send_dat(DAT_INV_WB, 6'd10, 7'd2, 1, 6'd22);
      expect_dat(DAT_OWN_ACK, GRANT_E, 6'd6, 8'h55, 7'd2, a, 6'd22);
      if (rd_q_log.size() != 1 || rd_q_log[0] != 8'd2)
        fail("no read on port Q after a clean owner");
      void'(rd_q_log.pop_front());
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd2, 0);
      expect_done(6'd2, 1);
      expect_freed(6'd22, 1);
    end
  endtask

  task automatic case_victim_crossing;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(6);
      start(6'd3, G_OWN, 6'd6, 8'h66, a, K_INV, 32'h0000_0800, 1, 5'd11, 1, 6'd23, 0, 1, '1);
      expect_snp(SNP_INV, 32'h0000_0800, 7'd3, a);
      send_rsp(RSP_INV_ACK, 6'd11, 7'd3, 1);
      expect_quiet(10);
      send_victim(6'd3, 1, 6'd11, 1, 6'd40);
      expect_dat(DAT_OWN_ACK, GRANT_M, 6'd6, 8'h66, 7'd3, a, 6'd40);
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd3, 0);
      expect_done(6'd3, 1);
      expect_freed(6'd23, 1);
      expect_freed(6'd40, 1);
      if (rd_q_log.size() != 0) fail("memory read although the victim carried data");
    end
  endtask

  task automatic case_requester_owner_victim;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(7);
      start(6'd4, G_DATA, 6'd12, 8'h77, a, K_NONE, '0, 1, 5'd12, 1, 6'd24, 0, 1, '1);
      expect_quiet(10);
      send_victim(6'd4, 1, 6'd12, 1, 6'd41);
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd12, 8'h77, 7'd4, a, 6'd41);
      expect_write(a, 6'd41, 8'd4, 0);
      send_rsp(RSP_COMP_ACK, 6'd12, 7'd4, 0);
      expect_done(6'd4, 1);
      expect_freed(6'd41, 1);
    end
  endtask

  task automatic case_upgrade;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(8);
      start(6'd6, G_UPGRADE, 6'd3, 8'h88, a, K_INV, 32'h0000_0003, 0, 0, 0, 6'd0, 0, 0, '1);
      expect_snp(SNP_INV, 32'h0000_0003, 7'd6, a);
      send_rsp(RSP_INV_ACK, 6'd0, 7'd6, 0);
      expect_quiet(5);
      send_rsp(RSP_INV_ACK, 6'd1, 7'd6, 0);
      expect_rsp(RSP_UPGRADE_ACK, 6'd3, 8'h88, 7'd6);
      expect_not_done(6'd6, 0, 5);
      send_rsp(RSP_COMP_ACK, 6'd3, 7'd6, 0);
      expect_done(6'd6, 1);
      // Sole sharer: UpgradeAck at once
      start(6'd6, G_UPGRADE, 6'd3, 8'h89, a, K_NONE, '0, 0, 0, 0, 6'd0, 0, 0, '1);
      expect_rsp(RSP_UPGRADE_ACK, 6'd3, 8'h89, 7'd6);
      send_rsp(RSP_COMP_ACK, 6'd3, 7'd6, 0);
      expect_done(6'd6, 2);
    end
  endtask

  task automatic case_rdio;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(9);
      start(6'd7, G_IO_READ, 6'd5, 8'h99, a, K_NONE, '0, 0, 0, 1, 6'd25, 1, 0, '1);
      expect_dat(DAT_IO_RD_DATA, GRANT_I, 6'd5, 8'h99, 7'd0, a, 6'd25);
      expect_done(6'd7, 1);
      expect_freed(6'd25, 1);
      // Exclusive line with a dirty owner: written to memory and forwarded
      start(6'd7, G_IO_READ, 6'd5, 8'h9a, a, K_DGD, 32'h0001_0000, 1, 5'd16, 1, 6'd26, 0, 1, '1);
      expect_snp(SNP_DGD, 32'h0001_0000, 7'd7, a);
      send_dat(DAT_DGD_WB, 6'd16, 7'd7, 0, 6'd26);
      expect_dat(DAT_IO_RD_DATA, GRANT_I, 6'd5, 8'h9a, 7'd0, a, 6'd26);
      expect_write(a, 6'd26, 8'd7, 0);
      expect_done(6'd7, 2);
      expect_freed(6'd26, 1);
    end
  endtask

  task automatic case_wrio;
    logic [ADDR_W-1:0] a;
    logic [MASK_W-1:0] m;
    begin
      a = line_addr(10);
      m = 64'h0000_ffff_0000_00ff;
      start(6'd8, G_IO_WRITE, 6'd7, 8'haa, a, K_INV, 32'h0000_0081, 0, 0, 1, 6'd27, 1, 0, m);
      expect_rsp(RSP_WR_PULL, 6'd7, 8'haa, 7'd8);
      expect_snp(SNP_INV, 32'h0000_0081, 7'd8, a);
      @(negedge clk);
      lookup_xid = 7'd8;
      lookup_src = 5'd7;
      lookup_opcode = DAT_IO_WR_DATA;
      @(posedge clk);
      if (ing_mask != m) fail("ingress mask lookup mismatch");
      send_dat(DAT_IO_WR_DATA, 6'd7, 7'd8, 0, 6'd27);
      send_rsp(RSP_INV_ACK, 6'd0, 7'd8, 0);
      expect_quiet(3);
      send_rsp(RSP_INV_ACK, 6'd7, 7'd8, 0);
      expect_write(a, 6'd27, 8'd8, 0);
      expect_rsp(RSP_WR_DONE, 6'd7, 8'haa, 7'd0);
      expect_done(6'd8, 1);
      expect_freed(6'd27, 1);
      if (dat_log.size() != 0) fail("DAT sent for an IO write");
    end
  endtask

  task automatic case_wrio_dirty_owner;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(17);
      mem_wr_ok = 1'b0;
      start(6'd12, G_IO_WRITE, 6'd7, 8'had, a, K_INV, 32'h0040_0000, 1, 5'd22, 1, 6'd30, 0, 1,
            64'hff);
      expect_rsp(RSP_WR_PULL, 6'd7, 8'had, 7'd12);
      expect_snp(SNP_INV, 32'h0040_0000, 7'd12, a);
      send_dat(DAT_INV_WB, 6'd22, 7'd12, 0, 6'd30);
      expect_quiet(5);
      send_dat(DAT_IO_WR_DATA, 6'd7, 7'd12, 0, 6'd30);
      idle(10);
      if (!wr_valid) fail("merged line not offered to memory");
      mem_wr_ok = 1'b1;
      expect_write(a, 6'd30, 8'd12, 0);
      if (rd_q_log.size() != 0) fail("memory read although the owner sent dirty data");
      expect_rsp(RSP_WR_DONE, 6'd7, 8'had, 7'd0);
      expect_done(6'd12, 1);
      expect_freed(6'd30, 1);
    end
  endtask

  // WrIO whose owner's victim crossed the Inv. Whenever the victim is captured, the
  // tracker keeps its own line for the IO bytes, writes the victim's line, reads the
  // line back into its own (the read fills only bytes the IO data left free), writes
  // the merged line and only then sends WrDone.
  task automatic wrio_victim_case(input logic [TRK_W-1:0] id, input logic [ADDR_W-1:0] a,
                                  input logic [AGENT_W-1:0] owner, input logic [DBUF_W-1:0] own,
                                  input logic [DBUF_W-1:0] victim, input logic io_first);
    logic [AGENTS-1:0] vec;
    logic [MASK_W-1:0] m;
    logic [TXN_W-1:0] t;
    int waited;
    begin
      vec = AGENTS'(1) << owner;
      m = 64'h00ff_0000_f0f0_000f;
      t = TXN_W'(8'hc0 + id);
      start(id, G_IO_WRITE, 6'd7, t, a, K_INV, vec, 1, owner, 1, own, 0, 1, m);
      expect_rsp(RSP_WR_PULL, 6'd7, t, XID_W'(id));
      expect_snp(SNP_INV, vec, XID_W'(id), a);
      if (io_first) send_dat(DAT_IO_WR_DATA, 6'd7, XID_W'(id), 0, own);
      send_rsp(RSP_INV_ACK, NODE_W'(owner), XID_W'(id), 1);
      expect_quiet(5);
      if (wr_log.size() != 0 || rd_q_log.size() != 0) fail("memory used before the victim");

      // Victim write first, held by the memory master for a while
      mem_wr_ok = 1'b0;
      send_victim(id, 1, NODE_W'(owner), 1, victim);
      idle(4);
      if (!wr_valid || wr_buf != victim || wr_tag != MEM_TAG_W'(id))
        fail("victim line not offered to memory first");
      @(negedge clk);
      lookup_xid = XID_W'(id);
      lookup_src = 5'd7;
      lookup_opcode = DAT_IO_WR_DATA;
      @(posedge clk);
      if (ing_buf != own || (!io_first && !ing_buf_ok))
        fail("tracker gave up its own line on the capture");
      mem_wr_ok = 1'b1;
      expect_write(a, victim, MEM_TAG_W'(id), 0);
      if (!io_first) begin
        idle(MEM_LATENCY + 4);
        if (rd_q_log.size() != 0) fail("memory read before the IO data was in");
        send_dat(DAT_IO_WR_DATA, 6'd7, XID_W'(id), 0, own);
      end

      // Read back into our own line once the victim write has its response
      waited = 0;
      while (rd_q_log.size() == 0) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("no read after the victim write");
      end
      if (wr_done_count[id] != 1) fail("line read back before the victim write completed");
      if (rd_q_log[0] != MEM_TAG_W'(id) || rd_q_buf_log[rd_q_buf_log.size()-1] != own)
        fail("read back into the wrong line");
      void'(rd_q_log.pop_front());
      if (free_count_line[victim] != 1) fail("victim line not released on its write response");
      if (free_count_line[own] != 0) fail("own line released early");

      // Merged line, then WrDone after its response
      expect_write(a, own, MEM_TAG_W'(id), 0);
      if (rd_done_count[id] != 1) fail("merged line written before the read completed");
      waited = 0;
      while (rsp_log.size() == 0) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("no WrDone");
      end
      if (wr_done_count[id] != 2) fail("WrDone before the merged line was written");
      expect_rsp(RSP_WR_DONE, 6'd7, t, 7'd0);
      expect_done(id, 1);
      expect_freed(own, 1);
      expect_freed(victim, 1);
      if (dat_log.size() != 0) fail("DAT sent for an IO write");
    end
  endtask

  // A clean victim only ends the wait for the owner: one read, one write
  task automatic case_wrio_clean_victim;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(23);
      start(6'd18, G_IO_WRITE, 6'd7, 8'hd2, a, K_INV, 32'h0200_0000, 1, 5'd25, 1, 6'd36, 0, 1,
            64'hff00);
      expect_rsp(RSP_WR_PULL, 6'd7, 8'hd2, 7'd18);
      expect_snp(SNP_INV, 32'h0200_0000, 7'd18, a);
      send_dat(DAT_IO_WR_DATA, 6'd7, 7'd18, 0, 6'd36);
      send_rsp(RSP_INV_ACK, 6'd25, 7'd18, 1);
      send_victim(6'd18, 1, 6'd25, 0, 6'd0);
      expect_write(a, 6'd36, 8'd18, 0);
      if (rd_q_log.size() != 1 || rd_q_log[0] != 8'd18) fail("no single read for a clean victim");
      void'(rd_q_log.pop_front());
      expect_rsp(RSP_WR_DONE, 6'd7, 8'hd2, 7'd0);
      expect_done(6'd18, 1);
      expect_freed(6'd36, 1);
    end
  endtask

  // Miss in a tainted set: Inv to every agent, data may come from any of them
  task automatic case_tainted;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(18);
      next_any_owner = 1'b1;
      start(6'd13, G_DATA, 6'd9, 8'hae, a, K_INV, '1, 0, 0, 1, 6'd31, 0, 1, '1);
      next_any_owner = 1'b0;
      expect_snp(SNP_INV, '1, 7'd13, a);
      for (int b = 0; b < AGENTS; b++) begin
        if (b == 19) send_dat(DAT_INV_WB, 6'd19, 7'd13, 0, 6'd31);
        else send_rsp(RSP_INV_ACK, NODE_W'(b), 7'd13, 0);
        if (b == 30 && dat_log.size() != 0) fail("grant before every answer was in");
      end
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd9, 8'hae, 7'd13, a, 6'd31);
      expect_write(a, 6'd31, 8'd13, 0);
      send_rsp(RSP_COMP_ACK, 6'd9, 7'd13, 0);
      expect_done(6'd13, 1);
      expect_freed(6'd31, 1);
    end
  endtask

  task automatic case_reservation;
    logic [TRK_W-1:0] t;
    begin
      // Take a reservation and query it
      @(negedge clk);
      rsv_valid = 1'b1;
      rsv_agent = 5'd9;
      rsv_txn   = 8'h5a;
      if (!rsv_ready) fail("no reservation offered");
      t = rsv_trk;
      if (next_free_valid && next_free_id == t) fail("reserved the tracker new requests get");
      @(negedge clk);
      rsv_valid = 1'b0;
      rsv_query_id = t;
      @(posedge clk);
      if (!rsv_q_valid || rsv_q_agent != 5'd9 || rsv_q_txn != 8'h5a)
        fail("reservation query mismatch");
      idle(2);
      if (next_free_id == t) fail("reserved tracker offered to new requests");

      // Release by the pipe
      rsv_release = 1'b1;
      rsv_release_id = t;
      @(negedge clk);
      rsv_release = 1'b0;
      @(posedge clk);
      if (rsv_q_valid) fail("reservation not released");

      // Timeout
      @(negedge clk);
      rsv_timeout = 20'd40;
      rsv_valid = 1'b1;
      rsv_agent = 5'd3;
      rsv_txn = 8'h01;
      t = rsv_trk;
      @(negedge clk);
      rsv_valid = 1'b0;
      rsv_query_id = t;
      @(posedge clk);
      if (!rsv_q_valid) fail("second reservation not taken");
      send_retry_grant(t);
      idle(60);
      if (rsv_q_valid) fail("reservation did not time out");
      expect_err(ERR_RSV_TIMEOUT, ERR_ID_W'(t));

      // A reservation claimed by its header in S0 waits for S4, however long
      @(negedge clk);
      rsv_valid = 1'b1;
      rsv_agent = 5'd4;
      rsv_txn = 8'h02;
      t = rsv_trk;
      @(negedge clk);
      rsv_valid = 1'b0;
      rsv_query_id = t;
      idle(10);
      @(negedge clk);
      rsv_claim = 1'b1;
      @(negedge clk);
      rsv_claim = 1'b0;
      idle(80);
      @(posedge clk);
      if (!rsv_q_valid) fail("claimed reservation timed out");
      rsv_release = 1'b1;
      rsv_release_id = t;
      @(negedge clk);
      rsv_release = 1'b0;
      @(posedge clk);
      if (rsv_q_valid) fail("claimed reservation not released");

      // A reservation for a replay is claimed from the start
      @(negedge clk);
      rsv_valid = 1'b1;
      rsv_replay = 1'b1;
      rsv_agent = 5'd5;
      rsv_txn = 8'h03;
      t = rsv_trk;
      @(negedge clk);
      rsv_valid = 1'b0;
      rsv_replay = 1'b0;
      rsv_query_id = t;
      idle(80);
      @(posedge clk);
      if (!rsv_q_valid || rsv_q_agent != 5'd5 || rsv_q_txn != 8'h03) fail("replay reservation timed out");
      rsv_release = 1'b1;
      rsv_release_id = t;
      @(negedge clk);
      rsv_release = 1'b0;

      // No reservation while the pipe keeps the free trackers
      rsv_open = 1'b0;
      @(negedge clk);
      if (rsv_ready) fail("reservation offered while the pipe holds it closed");
      rsv_open = 1'b1;
      idle(2);
      if (err_log.size() != 0) fail("claimed reservation logged a timeout");
      rsv_timeout = 20'd1000;
    end
  endtask

  // Egress reports a RetryGrant in the cycle it leaves on RSP
  task automatic send_retry_grant(input logic [TRK_W-1:0] id);
    begin
      @(negedge clk);
      retry_grant_sent = 1'b1;
      retry_grant_trk  = id;
      @(negedge clk);
      retry_grant_sent = 1'b0;
    end
  endtask

  task automatic take_reservation(input logic [AGENT_W-1:0] agent, input logic [TXN_W-1:0] txn,
                                  output logic [TRK_W-1:0] id);
    begin
      @(negedge clk);
      rsv_valid = 1'b1;
      rsv_agent = agent;
      rsv_txn = txn;
      if (!rsv_ready) fail("no reservation offered");
      id = rsv_trk;
      @(negedge clk);
      rsv_valid = 1'b0;
      rsv_query_id = id;
    end
  endtask

  // A RetryGrant that waits for RSP credit far longer than RSV_TIMEOUT keeps its reservation.
  // The timer starts when the RetryGrant leaves, so a resend soon after it is in time, and
  // with no resend the reservation expires RSV_TIMEOUT cycles after the RetryGrant left.
  task automatic case_rsv_grant_wait;
    logic [TRK_W-1:0] t;
    int lived;
    begin
      rsv_timeout = 20'd40;
      take_reservation(5'd11, 8'h21, t);
      repeat (150) begin
        @(posedge clk);
        if (!rsv_q_valid) fail("reservation released while its RetryGrant waited");
      end
      send_retry_grant(t);
      idle(16);
      @(posedge clk);
      if (!rsv_q_valid) fail("reservation gone before the resend");
      @(negedge clk);
      rsv_claim = 1'b1;
      @(negedge clk);
      rsv_claim = 1'b0;
      idle(80);
      @(posedge clk);
      if (!rsv_q_valid) fail("claimed reservation timed out");
      @(negedge clk);
      rsv_release = 1'b1;
      rsv_release_id = t;
      @(negedge clk);
      rsv_release = 1'b0;
      if (err_log.size() != 0) fail("RSV_TIMEOUT logged for a resend in time");

      take_reservation(5'd12, 8'h22, t);
      idle(100);
      send_retry_grant(t);
      lived = 0;
      while (rsv_q_valid) begin
        @(negedge clk);
        if (++lived > 100) fail("reservation did not time out after its RetryGrant left");
      end
      if (lived < 40 || lived > 42)
        fail($sformatf("reservation expired %0d cycles after its RetryGrant left", lived));
      expect_err(ERR_RSV_TIMEOUT, ERR_ID_W'(t));
      rsv_timeout = 20'd1000;
    end
  endtask

  task automatic case_timeout_and_poison;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(11);
      progress_timeout = 20'd30;
      poison_tag[10] = 1'b1;
      start(6'd10, G_DATA, 6'd2, 8'hbb, a, K_INV, 32'h0000_0010, 0, 0, 1, 6'd28, 1, 0, '1);
      expect_snp(SNP_INV, 32'h0000_0010, 7'd10, a);
      idle(40);
      expect_err(ERR_TRK_TIMEOUT, 8'd10);
      idle(40);
      if (err_log.size() != 0) fail("timeout logged more than once");
      send_rsp(RSP_INV_ACK, 6'd4, 7'd10, 0);
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd2, 8'hbb, 7'd10, a, 6'd28);
      expect_err(ERR_POISON_FORWARDED, 8'd10);
      send_rsp(RSP_COMP_ACK, 6'd2, 7'd10, 0);
      expect_done(6'd10, 1);
      progress_timeout = 20'hfffff;
      poison_tag[10]   = 1'b0;
    end
  endtask

  // Poison that an owner's writeback left in the line is logged with the grant that carries it,
  // once for each DataAck, OwnAck and IoRdData, and an AMO on such a line is answered poisoned.
  // Ingress marks the line poisoned as it writes the beats, before the notice.
  task automatic case_poison_owner;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(60);
      start(6'd40, G_DATA, 6'd6, 8'h61, a, K_DGD, 32'h0000_0100, 1, 5'd8, 1, 6'd20, 0, 1, '1);
      expect_snp(SNP_DGD, 32'h0000_0100, 7'd40, a);
      dbuf_poison[20] = 1'b1;
      send_dat(DAT_DGD_WB, 6'd8, 7'd40, 0, 6'd20);
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd6, 8'h61, 7'd40, a, 6'd20);
      expect_write(a, 6'd20, 8'd40, 0);
      expect_err(ERR_POISON_FORWARDED, 8'd40);
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd40, 0);
      expect_done(6'd40, 1);

      a = line_addr(61);
      start(6'd41, G_OWN, 6'd7, 8'h62, a, K_INV, 32'h0000_0100, 1, 5'd8, 1, 6'd21, 0, 1, '1);
      expect_snp(SNP_INV, 32'h0000_0100, 7'd41, a);
      dbuf_poison[21] = 1'b1;
      send_dat(DAT_INV_WB, 6'd8, 7'd41, 0, 6'd21);
      expect_dat(DAT_OWN_ACK, GRANT_M, 6'd7, 8'h62, 7'd41, a, 6'd21);
      expect_err(ERR_POISON_FORWARDED, 8'd41);
      send_rsp(RSP_COMP_ACK, 6'd7, 7'd41, 0);
      expect_done(6'd41, 1);

      a = line_addr(62);
      start(6'd42, G_IO_READ, 6'd5, 8'h63, a, K_DGD, 32'h0001_0000, 1, 5'd16, 1, 6'd26, 0, 1, '1);
      expect_snp(SNP_DGD, 32'h0001_0000, 7'd42, a);
      dbuf_poison[26] = 1'b1;
      send_dat(DAT_DGD_WB, 6'd16, 7'd42, 0, 6'd26);
      expect_dat(DAT_IO_RD_DATA, GRANT_I, 6'd5, 8'h63, 7'd0, a, 6'd26);
      expect_write(a, 6'd26, 8'd42, 0);
      expect_err(ERR_POISON_FORWARDED, 8'd42);
      expect_done(6'd42, 1);

      a = line_addr(63);
      amo_operands(AMO_ADD, 64'h1, 64'h0);
      start(6'd43, G_AMO, 6'd4, 8'h64, a, K_INV, 32'h0000_0200, 1, 5'd9, 1, 6'd33, 0, 1, '0);
      expect_snp(SNP_INV, 32'h0000_0200, 7'd43, a);
      fill_line(6'd33, 64'h7);
      dbuf_poison[33] = 1'b1;
      send_dat(DAT_INV_WB, 6'd9, 7'd43, 0, 6'd33);
      expect_amo_resp(6'd4, 8'h64, a, word_of(6'd33, 0), 1);
      expect_done(6'd43, 1);
      expect_err(ERR_POISON_FORWARDED, 8'd43);
      if (wr_log.size() != 0) fail("poisoned AMO wrote memory");

      idle(20);
      if (err_log.size() != 0) fail("a poisoned grant was logged twice");
      for (int l = 0; l < DBUF_LINES; l++) dbuf_poison[l] = 1'b0;
    end
  endtask

  task automatic case_unexpected_rsp;
    begin
      send_rsp(RSP_COMP_ACK, 6'd2, 7'd33, 0);
      expect_err(ERR_RSP_UNEXPECTED, 8'd33);
      send_rsp(RSP_INV_ACK, 6'd2, 7'd34, 0);
      expect_err(ERR_RSP_UNEXPECTED, 8'd34);
    end
  endtask

  // Answers from the wrong agent: each is logged with its sender and leaves the transaction as
  // it was
  task automatic expect_err_from(input logic [ERR_ID_W-1:0] id, input logic [NODE_W-1:0] node);
    logic [ERR_EVENT_W-1:0] ev;
    begin
      idle(4);
      if (err_log.size() != 1) fail($sformatf("%0d error events, expected one", err_log.size()));
      ev = err_log[0];
      if (ev[ERR_ID_W+:NODE_W] != node)
        fail($sformatf("error event names node %0d, expected %0d", ev[ERR_ID_W+:NODE_W], node));
      expect_err(ERR_RSP_UNEXPECTED, id);
    end
  endtask

  task automatic expect_lookup(input logic [DAT_OPC_W-1:0] opc, input logic [NODE_W-1:0] src,
                               input logic [XID_W-1:0] xid, input logic ok);
    begin
      @(negedge clk);
      lookup_xid = xid;
      lookup_src = src[AGENT_W-1:0];
      lookup_opcode = opc;
      @(posedge clk);
      if (ing_buf_ok !== ok)
        fail($sformatf("lookup of opcode %0d from %0d for id %0d gave %0d", opc, src, xid, ing_buf_ok
             ));
    end
  endtask

  // RdOwn snooping agents 6 and 7: an ack from an agent never snooped and a second ack from
  // one that was. With comp_ack set, a CompAck from an agent that was not granted as well.
  task automatic case_answer_acks(input logic comp_ack);
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(40);
      start(6'd20, G_OWN, 6'd8, 8'h40, a, K_INV, 32'h0000_00c0, 0, 0, 1, 6'd30, 1, 0, '1);
      expect_snp(SNP_INV, 32'h0000_00c0, 7'd20, a);
      if (!comp_ack) begin
        send_rsp(RSP_INV_ACK, 6'd9, 7'd20, 0);
        expect_err_from(8'd20, 6'd9);
        send_rsp(RSP_INV_ACK, 6'd7, 7'd20, 0);
        send_rsp(RSP_INV_ACK, 6'd7, 7'd20, 0);
        expect_err_from(8'd20, 6'd7);
        idle(MEM_LATENCY + 4);
        expect_quiet(2);
      end else begin
        send_rsp(RSP_INV_ACK, 6'd7, 7'd20, 0);
      end
      send_rsp(RSP_INV_ACK, 6'd6, 7'd20, 0);
      expect_dat(DAT_OWN_ACK, GRANT_E, 6'd8, 8'h40, 7'd20, a, 6'd30);
      if (!comp_ack) begin
        send_rsp(RSP_COMP_ACK, 6'd8, 7'd20, 0);
        expect_done(6'd20, 1);
        return;
      end
      send_rsp(RSP_COMP_ACK, 6'd7, 7'd20, 0);
      expect_err_from(8'd20, 6'd7);
      expect_not_done(6'd20, 0, 10);
      send_rsp(RSP_COMP_ACK, 6'd8, 7'd20, 0);
      expect_done(6'd20, 1);
      send_rsp(RSP_COMP_ACK, 6'd8, 7'd20, 0);
      expect_err_from(8'd20, 6'd8);
    end
  endtask

  // RdShared with a dirty owner: its DgdWB is found, a DgdWB from another agent is not
  task automatic case_answer_owner_data;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(41);
      start(6'd21, G_DATA, 6'd4, 8'h41, a, K_DGD, 32'h0000_0008, 1, 5'd3, 1, 6'd31, 0, 1, '1);
      expect_snp(SNP_DGD, 32'h0000_0008, 7'd21, a);
      expect_lookup(DAT_DGD_WB, 6'd11, 7'd21, 0);
      expect_lookup(DAT_IO_WR_DATA, 6'd4, 7'd21, 0);
      expect_lookup(DAT_RECOVERY_DATA, PARTNER_NODE, 7'd21, 0);
      send_rsp(RSP_DGD_ACK, 6'd11, 7'd21, 0);
      expect_err_from(8'd21, 6'd11);
      send_dat(DAT_DGD_WB, 6'd3, 7'd21, 0, 6'd31);
      expect_lookup(DAT_DGD_WB, 6'd3, 7'd21, 0);
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd4, 8'h41, 7'd21, a, 6'd31);
      expect_write(a, 6'd31, 8'd21, 0);
      send_rsp(RSP_COMP_ACK, 6'd4, 7'd21, 0);
      expect_done(6'd21, 1);
      if (err_log.size() != 0) fail("error event for an expected answer");
    end
  endtask

  // WrIO: its data is found only for the requester
  task automatic case_answer_io_data;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(42);
      start(6'd22, G_IO_WRITE, 6'd5, 8'h42, a, K_NONE, '0, 0, 0, 1, 6'd32, 1, 0, '1);
      expect_rsp(RSP_WR_PULL, 6'd5, 8'h42, 7'd22);
      expect_lookup(DAT_IO_WR_DATA, 6'd12, 7'd22, 0);
      expect_lookup(DAT_INV_WB, 6'd5, 7'd22, 0);
      idle(MEM_LATENCY + 4);
      expect_quiet(2);
      if (wr_log.size() != 0) fail("WrIO written before its data");
      send_dat(DAT_IO_WR_DATA, 6'd5, 7'd22, 0, 6'd32);
      expect_write(a, 6'd32, 8'd22, 0);
      expect_rsp(RSP_WR_DONE, 6'd5, 8'h42, 7'd0);
      expect_done(6'd22, 1);
      if (err_log.size() != 0) fail("error event for an expected answer");
    end
  endtask

  // An idle eviction entry takes no ack
  task automatic case_evict_idle_ack;
    begin
      send_rsp(RSP_INV_ACK, 6'd2, 7'd64, 0);
      expect_err_from(8'd64, 6'd2);
      send_rsp(RSP_DGD_ACK, 6'd4, 7'd71, 0);
      expect_err_from(8'd71, 6'd4);
    end
  endtask

  task automatic case_evict_answers;
    int waited;
    begin
      // Shared victim held by agent 3: acks from others and a second ack are logged
      @(negedge clk);
      evict_alloc = 1'b1;
      evict_line = line_addr(43) >> LINE_OFS_W;
      evict_state = SF_SHARED;
      evict_sharers = 32'h0000_0008;
      @(negedge clk);
      evict_alloc = 1'b0;
      expect_snp(SNP_INV, 32'h0000_0008, 7'd64, line_addr(43));
      send_rsp(RSP_INV_ACK, 6'd25, 7'd64, 0);
      expect_err_from(8'd64, 6'd25);
      idle(5);
      if (evict_done_count[0] != 0) fail("eviction completed on an ack from an agent not snooped");
      send_rsp(RSP_INV_ACK, 6'd3, 7'd64, 0);
      idle(4);
      if (evict_done_count[0] != 1) fail("eviction did not complete on its holder's ack");
      send_rsp(RSP_INV_ACK, 6'd3, 7'd64, 0);
      expect_err_from(8'd64, 6'd3);

      // Exclusive victim owned by agent 17: only its writeback finds the entry's line
      @(negedge clk);
      evict_alloc = 1'b1;
      evict_line = line_addr(44) >> LINE_OFS_W;
      evict_state = SF_EXCL;
      evict_sharers = 32'h0002_0000;
      @(negedge clk);
      evict_alloc = 1'b0;
      expect_snp(SNP_INV, 32'h0002_0000, 7'd64, line_addr(44));
      expect_lookup(DAT_INV_WB, 6'd18, 7'd64, 0);
      send_rsp(RSP_INV_ACK, 6'd18, 7'd64, 0);
      expect_err_from(8'd64, 6'd18);
      send_dat(DAT_INV_WB, 6'd17, 7'd64, 0, dbuf_line);
      expect_write(line_addr(44), dbuf_line, 8'd64, 1);
      waited = 0;
      while (evict_done_count[0] != 2) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("exclusive eviction did not complete");
      end
      if (err_log.size() != 0) fail("error event for an expected answer");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Second answers of an owner that writes back

  // One beat of an owner writeback as ingress takes it: the lookup in the beat's cycle, the flag
  // from beat 0 on, and the header in the cycle after beat 1. With with_ack set, the agent's ack
  // to the same id comes on RSP in the beat's cycle.
  task automatic send_wb_beat(input logic [DAT_OPC_W-1:0] opc, input logic [NODE_W-1:0] src,
                              input logic [XID_W-1:0] xid, input logic beat,
                              input logic [DBUF_W-1:0] expect_buf, input logic with_ack);
    begin
      @(negedge clk);
      lookup_xid = xid;
      lookup_src = src[AGENT_W-1:0];
      lookup_opcode = opc;
      lookup_beat = beat;
      wb_take = !beat;
      if (with_ack) begin
        rsp_in_valid = 1'b1;
        rsp_in_flit = '0;
        rsp_in_flit[RSP_OPC_LSB+:RSP_OPC_W] = (opc == DAT_DGD_WB) ? RSP_DGD_ACK : RSP_INV_ACK;
        rsp_in_flit[RSP_SRC_LSB+:NODE_W] = src;
        rsp_in_flit[RSP_TGT_LSB+:NODE_W] = OWN_NODE;
        rsp_in_flit[RSP_XID_LSB+:XID_W] = xid;
      end
      @(posedge clk);
      if (!ing_buf_ok) fail($sformatf("lookup of beat %0d refused for id %0d", beat, xid));
      if (ing_buf != expect_buf)
        fail($sformatf("lookup for id %0d gave line %0d, expected %0d", xid, ing_buf, expect_buf));
      @(negedge clk);
      wb_take = 1'b0;
      lookup_beat = 1'b0;
      rsp_in_valid = 1'b0;
      if (beat) begin
        dat_in_valid = 1'b1;
        dat_in_flit = '0;
        dat_in_flit[DAT_OPC_LSB+:DAT_OPC_W] = opc;
        dat_in_flit[DAT_SRC_LSB+:NODE_W] = src;
        dat_in_flit[DAT_TGT_LSB+:NODE_W] = OWN_NODE;
        dat_in_flit[DAT_XID_LSB+:XID_W] = xid;
        dat_in_flit[DAT_STATE_LSB+:DAT_STATE_W] = GRANT_M;
        @(negedge clk);
        dat_in_valid = 1'b0;
      end
    end
  endtask

  function automatic bit read_for(input logic [TRK_W-1:0] id);
    foreach (rd_q_log[k]) if (rd_q_log[k] == MEM_TAG_W'(id)) return 1'b1;
    return 1'b0;
  endfunction

  // Agent 5 answers a Dgd with a DgdWB and sends a DgdAck once beat 0 is in the line. The ack is
  // logged, and the requester's DataAck and the memory write come from agent 5's data.
  task automatic case_second_answer_dgd;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(45);
      start(6'd25, G_DATA, 6'd14, 8'h45, a, K_DGD, 32'h0000_0020, 1, 5'd5, 1, 6'd35, 0, 1, '1);
      expect_snp(SNP_DGD, 32'h0000_0020, 7'd25, a);
      send_wb_beat(DAT_DGD_WB, 6'd5, 7'd25, 0, 6'd35, 0);
      send_rsp(RSP_DGD_ACK, 6'd5, 7'd25, 0);
      expect_err_from(8'd25, 6'd5);
      idle(MEM_LATENCY + 4);
      expect_quiet(2);
      send_wb_beat(DAT_DGD_WB, 6'd5, 7'd25, 1, 6'd35, 0);
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd14, 8'h45, 7'd25, a, 6'd35);
      expect_write(a, 6'd35, 8'd25, 0);
      send_rsp(RSP_COMP_ACK, 6'd14, 7'd25, 0);
      expect_done(6'd25, 1);
      expect_freed(6'd35, 1);
      if (read_for(6'd25)) fail("memory read although the owner's writeback was its answer");
    end
  endtask

  // RdOwn with owner 9 and sharer 10. The owner's InvAck comes in the cycle in which beat 0 of
  // its InvWB is written, and the sharer's ack between the beats is taken as before.
  task automatic case_second_answer_same_cycle;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(46);
      start(6'd26, G_OWN, 6'd1, 8'h46, a, K_INV, 32'h0000_0600, 1, 5'd9, 1, 6'd36, 0, 1, '1);
      expect_snp(SNP_INV, 32'h0000_0600, 7'd26, a);
      send_wb_beat(DAT_INV_WB, 6'd9, 7'd26, 0, 6'd36, 1);
      expect_err_from(8'd26, 6'd9);
      send_rsp(RSP_INV_ACK, 6'd10, 7'd26, 0);
      idle(MEM_LATENCY + 4);
      expect_quiet(2);
      if (err_log.size() != 0) fail("sharer's ack refused");
      send_wb_beat(DAT_INV_WB, 6'd9, 7'd26, 1, 6'd36, 0);
      expect_dat(DAT_OWN_ACK, GRANT_M, 6'd1, 8'h46, 7'd26, a, 6'd36);
      send_rsp(RSP_COMP_ACK, 6'd1, 7'd26, 0);
      expect_done(6'd26, 1);
      expect_freed(6'd36, 1);
      if (wr_log.size() != 0) fail("dirty data handed on as M was also written to memory");
      if (read_for(6'd26)) fail("memory read although the owner's writeback was its answer");
    end
  endtask

  // With a forward, the owner's second answer must not make us grant from memory as well
  task automatic case_second_answer_fwd;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(47);
      next_fwd = 1'b1;
      start(6'd27, G_DATA, 6'd14, 8'h47, a, K_DGD, 32'h0000_0020, 1, 5'd5, 1, 6'd37, 0, 1, '1);
      next_fwd = 1'b0;
      expect_fwd_snp(SNP_DGD_FWD, 32'h0000_0020, 7'd27, a, 6'd14, 8'h47, GRANT_S);
      send_wb_beat(DAT_DGD_WB, 6'd5, 7'd27, 0, 6'd37, 0);
      send_rsp(RSP_DGD_ACK, 6'd5, 7'd27, 0);
      expect_err_from(8'd27, 6'd5);
      send_wb_beat(DAT_DGD_WB, 6'd5, 7'd27, 1, 6'd37, 0);
      expect_write(a, 6'd37, 8'd27, 0);
      send_rsp(RSP_COMP_ACK, 6'd14, 7'd27, 0);
      expect_done(6'd27, 1);
      expect_freed(6'd37, 1);
      if (dat_log.size() != 0) fail("home grant after a forward");
      if (read_for(6'd27)) fail("memory read after a forward");
    end
  endtask

  // Agent 5 writes back to tracker 28 and is a sharer of tracker 29's line. Its ack to 29 while
  // its writeback to 28 is between the beats is not flagged and is taken.
  task automatic case_ack_to_other_id;
    logic [ADDR_W-1:0] a, b;
    begin
      a = line_addr(48);
      b = line_addr(49);
      start(6'd28, G_DATA, 6'd14, 8'h48, a, K_DGD, 32'h0000_0020, 1, 5'd5, 1, 6'd38, 0, 1, '1);
      expect_snp(SNP_DGD, 32'h0000_0020, 7'd28, a);
      start(6'd29, G_OWN, 6'd2, 8'h49, b, K_INV, 32'h0000_0020, 0, 0, 1, 6'd39, 1, 0, '1);
      expect_snp(SNP_INV, 32'h0000_0020, 7'd29, b);
      send_wb_beat(DAT_DGD_WB, 6'd5, 7'd28, 0, 6'd38, 0);
      send_rsp(RSP_INV_ACK, 6'd5, 7'd29, 0);
      expect_dat(DAT_OWN_ACK, GRANT_E, 6'd2, 8'h49, 7'd29, b, 6'd39);
      send_rsp(RSP_COMP_ACK, 6'd2, 7'd29, 0);
      expect_done(6'd29, 1);
      send_wb_beat(DAT_DGD_WB, 6'd5, 7'd28, 1, 6'd38, 0);
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd14, 8'h48, 7'd28, a, 6'd38);
      expect_write(a, 6'd38, 8'd28, 0);
      send_rsp(RSP_COMP_ACK, 6'd14, 7'd28, 0);
      expect_done(6'd28, 1);
    end
  endtask

  task automatic evict_start(input logic [ADDR_W-1:0] a, input logic [SF_STATE_W-1:0] state,
                             input logic [AGENTS-1:0] sharers);
    begin
      @(negedge clk);
      evict_alloc = 1'b1;
      evict_line = a >> LINE_OFS_W;
      evict_state = state;
      evict_sharers = sharers;
      @(negedge clk);
      evict_alloc = 1'b0;
    end
  endtask

  task automatic wait_evict_done(input int entry, input int count);
    int waited;
    begin
      waited = 0;
      while (evict_done_count[entry] != count) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail($sformatf("eviction entry %0d did not complete", entry));
      end
    end
  endtask

  // Exclusive victims whose owner sends its InvAck after beat 0 of its InvWB and in the cycle of
  // beat 0. Each ack is logged and the eviction writes the owner's data. A shared victim of
  // the same agent takes its ack while the writeback is open.
  task automatic case_evict_second_answer;
    begin
      evict_start(line_addr(50), SF_EXCL, 32'h0000_0008);
      expect_snp(SNP_INV, 32'h0000_0008, 7'd64, line_addr(50));
      send_wb_beat(DAT_INV_WB, 6'd3, 7'd64, 0, dbuf_line, 0);
      send_rsp(RSP_INV_ACK, 6'd3, 7'd64, 0);
      expect_err_from(8'd64, 6'd3);
      evict_start(line_addr(51), SF_SHARED, 32'h0000_0008);
      expect_snp(SNP_INV, 32'h0000_0008, 7'd65, line_addr(51));
      send_rsp(RSP_INV_ACK, 6'd3, 7'd65, 0);
      wait_evict_done(1, 1);
      idle(5);
      if (evict_done_count[0] != 0) fail("eviction completed on the owner's second answer");
      send_wb_beat(DAT_INV_WB, 6'd3, 7'd64, 1, dbuf_line, 0);
      expect_write(line_addr(50), dbuf_line, 8'd64, 1);
      wait_evict_done(0, 1);

      evict_start(line_addr(52), SF_EXCL, 32'h0002_0000);
      expect_snp(SNP_INV, 32'h0002_0000, 7'd64, line_addr(52));
      send_wb_beat(DAT_INV_WB, 6'd17, 7'd64, 0, dbuf_line, 1);
      expect_err_from(8'd64, 6'd17);
      idle(5);
      if (evict_done_count[0] != 1) fail("eviction completed on the owner's second answer");
      send_wb_beat(DAT_INV_WB, 6'd17, 7'd64, 1, dbuf_line, 0);
      expect_write(line_addr(52), dbuf_line, 8'd64, 1);
      wait_evict_done(0, 2);
      if (wr_log.size() != 0) fail("memory written for a shared eviction");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Writebacks ended early by a dropped beat 1 of another message. Ingress drops that beat and
  // the owner's own beat 1, so no header ever comes, and the writeback stays the agent's answer.

  task automatic expect_wb_lookup(input logic [DAT_OPC_W-1:0] opc, input logic [NODE_W-1:0] src,
                                  input logic [XID_W-1:0] xid, input logic beat, input logic ok,
                                  input string what);
    begin
      @(negedge clk);
      lookup_xid = xid;
      lookup_src = src[AGENT_W-1:0];
      lookup_opcode = opc;
      lookup_beat = beat;
      @(posedge clk);
      if (ing_buf_ok !== ok)
        fail($sformatf("%s: lookup of beat %0d from %0d for id %0d gave %0d", what, beat, src, xid,
                       ing_buf_ok));
      @(negedge clk);
      lookup_beat = 1'b0;
    end
  endtask

  // The tracker waits for the owner's writeback until its progress timer runs out, with no grant
  // from memory and no memory write. A second writeback finds no line, while beat 1 of the one
  // owed still would.
  task automatic expect_stuck(input logic [TRK_W-1:0] id, input logic [DAT_OPC_W-1:0] opc,
                              input logic [NODE_W-1:0] owner);
    begin
      expect_wb_lookup(opc, owner, {1'b0, id}, 0, 0, "second writeback");
      expect_wb_lookup(opc, owner, {1'b0, id}, 1, 1, "beat 1 of the owed writeback");
      expect_quiet(MEM_LATENCY + 20);
      if (done_count[id] != 0) fail("tracker completed without the owner's answer");
      expect_err(ERR_TRK_TIMEOUT, ERR_ID_W'(id));
      expect_quiet(20);
      if (read_for(id)) fail("memory read while the owner's writeback was the answer");
      if (wr_log.size() != 0) fail("memory written with half a writeback");
      if (done_count[id] != 0) fail("tracker completed after its timeout");
    end
  endtask

  // Agent 5 answers a Dgd with DgdWB beat 0 and sends DgdAck four cycles later, after a beat 1
  // of another message has ended the writeback at ingress
  task automatic case_ended_wb_dgd;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(60);
      progress_timeout = 20'd200;
      start(6'd40, G_DATA, 6'd14, 8'h60, a, K_DGD, 32'h0000_0020, 1, 5'd5, 1, 6'd20, 0, 1, '1);
      expect_snp(SNP_DGD, 32'h0000_0020, 7'd40, a);
      send_wb_beat(DAT_DGD_WB, 6'd5, 7'd40, 0, 6'd20, 0);
      expect_wb_lookup(DAT_DGD_WB, 6'd5, 7'd41, 1, 0, "beat 1 of another id");
      idle(1);
      send_rsp(RSP_DGD_ACK, 6'd5, 7'd40, 0);
      expect_err_from(8'd40, 6'd5);
      expect_stuck(6'd40, DAT_DGD_WB, 6'd5);
      progress_timeout = 20'hfffff;
    end
  endtask

  // The same with direct transfer: the requester's CompAck is taken, and no DataAck follows
  task automatic case_ended_wb_fwd;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(61);
      progress_timeout = 20'd200;
      next_fwd = 1'b1;
      start(6'd41, G_DATA, 6'd14, 8'h61, a, K_DGD, 32'h0000_0020, 1, 5'd5, 1, 6'd21, 0, 1, '1);
      next_fwd = 1'b0;
      expect_fwd_snp(SNP_DGD_FWD, 32'h0000_0020, 7'd41, a, 6'd14, 8'h61, GRANT_S);
      send_wb_beat(DAT_DGD_WB, 6'd5, 7'd41, 0, 6'd21, 0);
      idle(2);
      send_rsp(RSP_DGD_ACK, 6'd5, 7'd41, 0);
      expect_err_from(8'd41, 6'd5);
      send_rsp(RSP_COMP_ACK, 6'd14, 7'd41, 0);
      idle(4);
      if (err_log.size() != 0) fail("requester's CompAck refused");
      expect_stuck(6'd41, DAT_DGD_WB, 6'd5);
      progress_timeout = 20'hfffff;
    end
  endtask

  // Agent 5 owes DgdWB to tracker 42 (beat 0 in the line) and InvWB to tracker 43. After the
  // first writeback was ended, its whole writeback to 43 is taken and 43 completes. Its DgdAck
  // to 42 after that is still refused, and 42 keeps waiting.
  task automatic case_ended_wb_other;
    logic [ADDR_W-1:0] a, b;
    begin
      a = line_addr(62);
      b = line_addr(63);
      progress_timeout = 20'd400;
      start(6'd42, G_DATA, 6'd14, 8'h62, a, K_DGD, 32'h0000_0020, 1, 5'd5, 1, 6'd22, 0, 1, '1);
      expect_snp(SNP_DGD, 32'h0000_0020, 7'd42, a);
      start(6'd43, G_OWN, 6'd2, 8'h63, b, K_INV, 32'h0000_0020, 1, 5'd5, 1, 6'd23, 0, 1, '1);
      expect_snp(SNP_INV, 32'h0000_0020, 7'd43, b);
      send_wb_beat(DAT_DGD_WB, 6'd5, 7'd42, 0, 6'd22, 0);
      send_wb_beat(DAT_INV_WB, 6'd5, 7'd43, 0, 6'd23, 0);
      send_wb_beat(DAT_INV_WB, 6'd5, 7'd43, 1, 6'd23, 0);
      expect_dat(DAT_OWN_ACK, GRANT_M, 6'd2, 8'h63, 7'd43, b, 6'd23);
      send_rsp(RSP_COMP_ACK, 6'd2, 7'd43, 0);
      expect_done(6'd43, 1);
      expect_freed(6'd23, 1);
      send_rsp(RSP_DGD_ACK, 6'd5, 7'd42, 0);
      expect_err_from(8'd42, 6'd5);
      expect_stuck(6'd42, DAT_DGD_WB, 6'd5);
      progress_timeout = 20'hfffff;
    end
  endtask

  // Exclusive victim of agent 3: InvWB beat 0 in the entry's line, then InvAck after the
  // writeback was ended. The ack is logged, the entry keeps the line Busy and writes nothing.
  task automatic case_ended_wb_evict;
    begin
      evict_start(line_addr(64), SF_EXCL, 32'h0000_0008);
      expect_snp(SNP_INV, 32'h0000_0008, 7'd64, line_addr(64));
      send_wb_beat(DAT_INV_WB, 6'd3, 7'd64, 0, dbuf_line, 0);
      expect_wb_lookup(DAT_INV_WB, 6'd3, 7'd65, 1, 0, "beat 1 of another id");
      idle(1);
      send_rsp(RSP_INV_ACK, 6'd3, 7'd64, 0);
      expect_err_from(8'd64, 6'd3);
      expect_wb_lookup(DAT_INV_WB, 6'd3, 7'd64, 0, 0, "second writeback");
      expect_wb_lookup(DAT_INV_WB, 6'd3, 7'd64, 1, 1, "beat 1 of the owed writeback");
      send_rsp(RSP_INV_ACK, 6'd3, 7'd64, 0);
      expect_err_from(8'd64, 6'd3);
      idle(MEM_LATENCY + 200);
      if (evict_done_count[0] != 0) fail("eviction completed without the owner's writeback");
      if (!evict_active[0]) fail("eviction entry let its line go");
      if (wr_log.size() != 0) fail("eviction wrote half a writeback");
    end
  endtask

  task automatic case_parked_victim;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(12);
      start(6'd11, G_OWN, 6'd13, 8'hcc, a, K_NONE, '0, 0, 0, 1, 6'd29, 1, 0, '1);
      expect_dat(DAT_OWN_ACK, GRANT_E, 6'd13, 8'hcc, 7'd11, a, 6'd29);
      send_victim(6'd11, 0, 6'd13, 1, 6'd42);
      idle(5);
      if (wake_valid) fail("victim handed back before completion");
      send_rsp(RSP_COMP_ACK, 6'd13, 7'd11, 0);
      expect_done(6'd11, 1);
      idle(1);
      if (!wake_valid || wake_buf != 6'd42 || !wake_has_data) fail("parked victim not handed back");
      if (wake_flit[DAT_SRC_LSB+:NODE_W] != 6'd13) fail("parked victim header mismatch");
      if (next_free_valid && next_free_id == 6'd11) fail("tracker offered before its victim left");
      @(negedge clk);
      wake_ready = 1'b1;
      @(negedge clk);
      wake_ready = 1'b0;
      idle(2);
      if (wake_valid) fail("wake not taken");
      if (free_count_line[42] != 0) fail("parked victim line released by the tracker");
    end
  endtask

  task automatic case_victim_write_queue;
    begin
      @(negedge clk);
      vwr = 1'b1;
      vwr_line = line_addr(13) >> LINE_OFS_W;
      vwr_buf = 6'd43;
      @(negedge clk);
      vwr = 1'b0;
      expect_write(line_addr(13), 6'd43, XIDS, 1);
    end
  endtask

  // A victim write refused at the write port holds every read of its line: the S4 read is turned
  // into a read-later by the hit, and the tracker reads only once the write is taken
  int vwr_taken_cycle;
  int vwr_read_cycle;
  logic [LINE_ADDR_W-1:0] vwr_watch_line = '1;
  always @(posedge clk) begin
    if (rst_n && wr_valid && wr_ready && wr_line == vwr_watch_line && wr_tag == XIDS)
      vwr_taken_cycle = cycle;
    if (rst_n && rd_valid && rd_line == vwr_watch_line) begin
      if (vwr_read_cycle < 0) vwr_read_cycle = cycle;
    end
  end

  task automatic vwr_push(input logic [ADDR_W-1:0] a, input logic [DBUF_W-1:0] buf_line);
    begin
      @(negedge clk);
      vwr = 1'b1;
      vwr_line = a[ADDR_W-1:LINE_OFS_W];
      vwr_buf = buf_line;
      @(negedge clk);
      vwr = 1'b0;
    end
  endtask

  task automatic expect_vwr_hit(input logic [ADDR_W-1:0] a, input logic expected);
    begin
      probe_line = a[ADDR_W-1:LINE_OFS_W];
      @(negedge clk);
      if (vwr_hit !== expected)
        fail($sformatf("victim-write hit %0b for line %h, expected %0b", vwr_hit, probe_line,
                       expected));
    end
  endtask

  task automatic case_vwr_read_order;
    logic [ADDR_W-1:0] a;
    logic [ADDR_W-1:0] b;
    begin
      a = line_addr(30);
      b = line_addr(31);
      vwr_watch_line = a[ADDR_W-1:LINE_OFS_W];
      vwr_taken_cycle = -1;
      vwr_read_cycle = -1;
      mem_wr_ok = 1'b0;

      // Hit from a queued entry, from the push in the probe cycle, and none for another line
      expect_vwr_hit(a, 1'b0);
      vwr_push(b, 6'd45);
      expect_vwr_hit(b, 1'b1);
      expect_vwr_hit(a, 1'b0);
      @(negedge clk);
      vwr = 1'b1;
      vwr_line = a[ADDR_W-1:LINE_OFS_W];
      vwr_buf = 6'd44;
      probe_line = a[ADDR_W-1:LINE_OFS_W];
      @(negedge clk);
      vwr = 1'b0;
      if (vwr_hit !== 1'b1) fail("no victim-write hit for a line pushed in the probe cycle");

      // The pipe allocates a read-later on the hit and the tracker must not read yet
      start(6'd9, G_DATA, 6'd4, 8'h19, a, K_NONE, '0, 0, 0, 1, 6'd8, 0, 1, '1);
      probe_line = '1;
      idle(40);
      if (vwr_read_cycle >= 0) fail("read of a line offered while its victim write was refused");
      if (wr_log.size() != 0) fail("memory write taken while the port refused");

      // Both writes go, in order, and only then the read of the line
      mem_wr_ok = 1'b1;
      expect_write(b, 6'd45, XIDS, 1);
      expect_write(a, 6'd44, XIDS, 1);
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd4, 8'h19, 7'd9, a, 6'd8);
      if (vwr_taken_cycle < 0 || vwr_read_cycle <= vwr_taken_cycle)
        fail($sformatf("read of the line at cycle %0d, victim write taken at %0d", vwr_read_cycle,
                       vwr_taken_cycle));
      void'(rd_q_log.pop_front());
      send_rsp(RSP_COMP_ACK, 6'd4, 7'd9, 0);
      expect_done(6'd9, 1);
      expect_freed(6'd8, 1);

      // A victim of the line reaches the queue while its tracker waits on an owner, and the
      // tracker's memory read after a clean owner must wait for that write
      vwr_taken_cycle = -1;
      vwr_read_cycle = -1;
      mem_wr_ok = 1'b0;
      start(6'd10, G_OWN, 6'd6, 8'h5a, a, K_INV, 32'h0000_0400, 1, 5'd10, 1, 6'd23, 0, 1, '1);
      expect_snp(SNP_INV, 32'h0000_0400, 7'd10, a);
      vwr_push(a, 6'd46);
      send_dat(DAT_INV_WB, 6'd10, 7'd10, 1, 6'd23);
      idle(40);
      if (vwr_read_cycle >= 0) fail("tracker read offered while a victim write of its line waits");
      mem_wr_ok = 1'b1;
      expect_write(a, 6'd46, XIDS, 1);
      expect_dat(DAT_OWN_ACK, GRANT_E, 6'd6, 8'h5a, 7'd10, a, 6'd23);
      if (vwr_taken_cycle < 0 || vwr_read_cycle <= vwr_taken_cycle)
        fail($sformatf("tracker read at cycle %0d, victim write taken at %0d", vwr_read_cycle,
                       vwr_taken_cycle));
      void'(rd_q_log.pop_front());
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd10, 0);
      expect_done(6'd10, 1);
      expect_freed(6'd23, 1);
      vwr_watch_line = '1;
    end
  endtask

  task automatic case_eviction;
    int waited;
    begin
      // Exclusive victim with a dirty owner
      @(negedge clk);
      if (!evict_avail) fail("no eviction entry free");
      evict_alloc = 1'b1;
      evict_line = line_addr(14) >> LINE_OFS_W;
      evict_state = SF_EXCL;
      evict_sharers = 32'h0002_0000;
      @(negedge clk);
      evict_alloc = 1'b0;
      expect_snp(SNP_INV, 32'h0002_0000, 7'd64, line_addr(14));
      if (!evict_active[0]) fail("eviction entry not active");
      send_dat(DAT_INV_WB, 6'd17, 7'd64, 0, dbuf_line);
      expect_write(line_addr(14), dbuf_line, 8'd64, 1);
      waited = 0;
      while (evict_done_count[0] == 0) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("eviction did not complete");
      end
      idle(2);
      if (evict_active[0]) fail("eviction entry still active");

      // Shared victim with two sharers, no data
      @(negedge clk);
      evict_alloc = 1'b1;
      evict_line = line_addr(15) >> LINE_OFS_W;
      evict_state = SF_SHARED;
      evict_sharers = 32'h0000_0006;
      @(negedge clk);
      evict_alloc = 1'b0;
      expect_snp(SNP_INV, 32'h0000_0006, 7'd64, line_addr(15));
      send_rsp(RSP_INV_ACK, 6'd1, 7'd64, 0);
      idle(5);
      if (evict_done_count[0] != 1) fail("eviction completed with an ack outstanding");
      send_rsp(RSP_INV_ACK, 6'd2, 7'd64, 0);
      idle(4);
      if (evict_done_count[0] != 2) fail("shared eviction did not complete");
      if (wr_log.size() != 0) fail("memory written for a shared eviction");

      // Exclusive victim whose owner answers victim-sent, the pipe hands the victim over
      @(negedge clk);
      evict_alloc = 1'b1;
      evict_line = line_addr(16) >> LINE_OFS_W;
      evict_state = SF_EXCL;
      evict_sharers = 32'h0000_0020;
      @(negedge clk);
      evict_alloc = 1'b0;
      expect_snp(SNP_INV, 32'h0000_0020, 7'd64, line_addr(16));
      send_rsp(RSP_INV_ACK, 6'd5, 7'd64, 1);
      idle(5);
      if (evict_done_count[0] != 2) fail("eviction completed before the victim");
      @(negedge clk);
      evict_vic = 1'b1;
      evict_vic_id = 3'd0;
      evict_vic_buf = 6'd44;
      evict_vic_has_data = 1'b1;
      @(negedge clk);
      evict_vic = 1'b0;
      expect_write(line_addr(16), 6'd44, 8'd64, 1);
      idle(3);
      if (evict_done_count[0] != 3) fail("eviction with a handed-over victim did not complete");
      if (evict_free_line[dbuf_line] != 1)
        fail("eviction entry kept its own line after the handover");
      if (evict_free_line[44] != 0) fail("eviction entry released a line the memory master frees");
    end
  endtask

  // A tracker without a data buffer line must release no DAT wait, even when its line field
  // names a line that another tracker still waits on
  task automatic case_wait_release;
    logic [ADDR_W-1:0] a;
    logic [ADDR_W-1:0] b;
    int released;
    begin
      a = line_addr(19);
      b = line_addr(20);
      start(6'd14, G_DATA, 6'd2, 8'hb1, a, K_INV, 32'h0000_0020, 0, 0, 1, 6'd33, 1, 0, '1);
      expect_snp(SNP_INV, 32'h0000_0020, 7'd14, a);

      // Upgrade from the sole sharer, no line, line field 33
      start(6'd15, G_UPGRADE, 6'd3, 8'hb2, b, K_NONE, '0, 0, 0, 0, 6'd33, 0, 0, '1);
      expect_rsp(RSP_UPGRADE_ACK, 6'd3, 8'hb2, 7'd15);
      send_rsp(RSP_COMP_ACK, 6'd3, 7'd15, 0);
      expect_done(6'd15, 1);
      idle(3);
      if (wait_done_line[33] != 0) fail("data buffer wait released by a tracker without a line");

      // The holder resolves and releases its own wait
      send_rsp(RSP_INV_ACK, 6'd5, 7'd14, 0);
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd2, 8'hb1, 7'd14, a, 6'd33);
      send_rsp(RSP_COMP_ACK, 6'd2, 7'd14, 0);
      expect_done(6'd14, 1);
      expect_freed(6'd33, 1);
      released = 0;
      for (int l = 0; l < DBUF_LINES; l++) released += wait_done_line[l];
      if (wait_done_line[33] != 1 || released != 1)
        fail($sformatf("%0d data buffer waits released, expected one on line 33", released));
    end
  endtask

  // Many trackers at once with random answer order and backpressure
  int expected_done[TRACKERS];

  // ---------------------------------------------------------------------------------------------
  // Atomics

  function automatic logic [WORD_W-1:0] amo_ref(input logic [REQ_AMO_OP_W-1:0] op,
                                                input logic [WORD_W-1:0] old,
                                                input logic [WORD_W-1:0] a,
                                                input logic [WORD_W-1:0] b);
    case (op)
      AMO_ADD: return old + a;
      AMO_AND: return old & a;
      AMO_OR: return old | a;
      AMO_XOR: return old ^ a;
      AMO_SWAP: return a;
      AMO_CAS: return (old == a) ? b : old;
      AMO_SMIN: return ($signed(old) < $signed(a)) ? old : a;
      AMO_SMAX: return ($signed(old) > $signed(a)) ? old : a;
      AMO_UMIN: return (old < a) ? old : a;
      AMO_UMAX: return (old > a) ? old : a;
      default: return old;
    endcase
  endfunction

  function automatic logic [WORD_W-1:0] word_of(input logic [DBUF_W-1:0] buf_line, input int word);
    return dbuf_data[buf_line][word / 4][(word % 4)*WORD_W+:WORD_W];
  endfunction

  task automatic fill_line(input logic [DBUF_W-1:0] buf_line, input logic [WORD_W-1:0] seed);
    for (int w = 0; w < WORDS_PER_LINE; w++)
      dbuf_data[buf_line][w/4][(w%4)*WORD_W+:WORD_W] = seed ^ (64'h0101_0101_0101_0101 * w);
  endtask

  function automatic logic [MASK_W-1:0] word_strb(input int word);
    return MASK_W'(64'hff) << (8 * word);
  endfunction

  task automatic amo_operands(input logic [REQ_AMO_OP_W-1:0] op, input logic [WORD_W-1:0] a,
                              input logic [WORD_W-1:0] b);
    alloc_amo_op = op;
    alloc_opa = a;
    alloc_opb = b;
  endtask

  task automatic expect_write_strb(input logic [ADDR_W-1:0] addr, input logic [DBUF_W-1:0] buf_line,
                                   input logic [MEM_TAG_W-1:0] tag, input logic [MASK_W-1:0] strb);
    int waited;
    wr_msg_t msg;
    begin
      waited = 0;
      while (wr_log.size() == 0) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("no memory write");
      end
      msg = wr_log.pop_front();
      if (msg.line != addr[ADDR_W-1:LINE_OFS_W]) fail("memory write of the wrong line");
      if (msg.buf_line != buf_line)
        fail($sformatf("memory write from line %0d, expected %0d", msg.buf_line, buf_line));
      if (msg.tag != tag) fail($sformatf("memory write tag %0d, expected %0d", msg.tag, tag));
      if (msg.strb != strb) fail($sformatf("memory write strobes %h, expected %h", msg.strb, strb));
      if (msg.free) fail("tracker write that frees its line");
    end
  endtask

  // AMO_RESP: the old word, the request address, and no tracker id
  task automatic expect_amo_resp(input logic [NODE_W-1:0] tgt, input logic [TXN_W-1:0] txn,
                                 input logic [ADDR_W-1:0] addr, input logic [WORD_W-1:0] value,
                                 input logic poison);
    int waited;
    logic [RSP_W-1:0] flit;
    begin
      waited = 0;
      while (rsp_log.size() == 0) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("no AMO_RESP");
      end
      flit = rsp_log.pop_front();
      if (flit[RSP_OPC_LSB+:RSP_OPC_W] != RSP_AMO_RESP)
        fail($sformatf("RSP opcode %0d, expected AMO_RESP", flit[RSP_OPC_LSB+:RSP_OPC_W]));
      if (flit[RSP_TGT_LSB+:NODE_W] != tgt || flit[RSP_TXN_LSB+:TXN_W] != txn)
        fail("AMO_RESP target or txn mismatch");
      if (flit[RSP_ADDR_LSB+:ADDR_W] != addr) fail("AMO_RESP address is not the request's");
      if (flit[RSP_VALUE_LSB+:WORD_W] != value)
        fail($sformatf("AMO_RESP value %h, expected %h", flit[RSP_VALUE_LSB+:WORD_W], value));
      if (flit[RSP_POISON_LSB] != poison) fail("AMO_RESP poison flag mismatch");
      if (flit[RSP_XID_LSB+:XID_W] != '0) fail("AMO_RESP carries a tracker id");
      if (flit[RSP_SRC_LSB+:NODE_W] != OWN_NODE) fail("AMO_RESP source is not this slice");
    end
  endtask

  task automatic case_amo_unowned;
    logic [ADDR_W-1:0] a;
    logic [WORD_W-1:0] old;
    begin
      a = line_addr(40) + 3 * 8;
      fill_line(6'd30, 64'h1111_2222_3333_4444);
      old = word_of(6'd30, 3);
      amo_operands(AMO_ADD, 64'h10, 64'h0);
      start(6'd30, G_AMO, 6'd4, 8'h81, a, K_NONE, '0, 0, 0, 1, 6'd30, 1, 0, '0);
      expect_write_strb(a, 6'd30, 8'd30, word_strb(3));
      if (word_of(6'd30, 3) != old + 64'h10) fail("ADD result not in the data buffer");
      if (word_of(6'd30, 2) != (64'h1111_2222_3333_4444 ^ 64'h0202_0202_0202_0202))
        fail("AMO write touched a neighbouring word");
      expect_not_done(6'd30, 0, MEM_LATENCY - 1);
      if (rsp_log.size() != 0) fail("AMO_RESP before the write response");
      expect_amo_resp(6'd4, 8'h81, a, old, 0);
      expect_done(6'd30, 1);
      expect_freed(6'd30, 1);
      if (dat_log.size() != 0 || snp_log.size() != 0) fail("AMO on an unowned line sent a grant or snoop");
    end
  endtask

  task automatic case_amo_shared;
    logic [ADDR_W-1:0] a;
    logic [WORD_W-1:0] old;
    begin
      // The requester is one of the sharers and is invalidated too
      a = line_addr(41) + 7 * 8;
      fill_line(6'd31, 64'h8000_0000_0000_0005);
      old = word_of(6'd31, 7);
      amo_operands(AMO_SMIN, 64'h0000_0000_0000_0003, 64'h0);
      start(6'd31, G_AMO, 6'd4, 8'h82, a, K_INV, 32'h0000_001c, 0, 0, 1, 6'd31, 1, 0, '0);
      expect_snp(SNP_INV, 32'h0000_001c, 7'd31, {a[ADDR_W-1:LINE_OFS_W], 6'b0});
      idle(MEM_LATENCY + 4);
      if (wr_log.size() != 0) fail("AMO executed before every InvAck was in");
      send_rsp(RSP_INV_ACK, 6'd2, 7'd31, 0);
      send_rsp(RSP_INV_ACK, 6'd4, 7'd31, 0);
      send_rsp(RSP_INV_ACK, 6'd3, 7'd31, 0);
      expect_write_strb(a, 6'd31, 8'd31, word_strb(7));
      if (word_of(6'd31, 7) != amo_ref(AMO_SMIN, old, 64'h3, 64'h0)) fail("SMIN result wrong");
      expect_amo_resp(6'd4, 8'h82, a, old, 0);
      expect_done(6'd31, 1);
      expect_freed(6'd31, 1);
    end
  endtask

  task automatic case_amo_owner_dirty;
    logic [ADDR_W-1:0] a;
    begin
      // A dirty owner's line goes to memory whole, with the new word in it
      a = line_addr(42);
      fill_line(6'd32, 64'h5);
      amo_operands(AMO_CAS, 64'h5, 64'h77);
      start(6'd32, G_AMO, 6'd4, 8'h83, a, K_INV, 32'h0000_0200, 1, 5'd9, 1, 6'd32, 0, 1, '0);
      expect_snp(SNP_INV, 32'h0000_0200, 7'd32, a);
      send_dat(DAT_INV_WB, 6'd9, 7'd32, 0, 6'd32);
      expect_write_strb(a, 6'd32, 8'd32, '1);
      if (word_of(6'd32, 0) != 64'h77) fail("CAS did not store operand B");
      expect_amo_resp(6'd4, 8'h83, a, 64'h5, 0);
      expect_done(6'd32, 1);
      expect_freed(6'd32, 1);
      if (rd_q_log.size() != 0) fail("memory read although the owner sent dirty data");
    end
  endtask

  task automatic case_amo_owner_clean;
    logic [ADDR_W-1:0] a;
    begin
      // A clean owner leaves the line to memory, and a failed CAS still writes its word
      a = line_addr(43) + 5 * 8;
      fill_line(6'd33, 64'h99);
      amo_operands(AMO_CAS, 64'h1, 64'h2);
      start(6'd33, G_AMO, 6'd4, 8'h84, a, K_INV, 32'h0000_0400, 1, 5'd10, 1, 6'd33, 0, 1, '0);
      expect_snp(SNP_INV, 32'h0000_0400, 7'd33, {a[ADDR_W-1:LINE_OFS_W], 6'b0});
      send_dat(DAT_INV_WB, 6'd10, 7'd33, 1, 6'd33);
      expect_write_strb(a, 6'd33, 8'd33, word_strb(5));
      if (rd_q_log.size() != 1 || rd_q_log[0] != 8'd33) fail("no read on port Q after a clean owner");
      void'(rd_q_log.pop_front());
      expect_amo_resp(6'd4, 8'h84, a, word_of(6'd33, 5), 0);
      expect_done(6'd33, 1);
      expect_freed(6'd33, 1);
    end
  endtask

  task automatic case_amo_from_owner_victim;
    logic [ADDR_W-1:0] a;
    logic [WORD_W-1:0] old;
    begin
      // The requester owns the line and its VictimWB crossed the Inv
      a = line_addr(44) + 1 * 8;
      fill_line(6'd35, 64'h0bad_cafe_0000_0000);
      old = word_of(6'd35, 1);
      amo_operands(AMO_SWAP, 64'h1234, 64'h0);
      start(6'd34, G_AMO, 6'd4, 8'h85, a, K_INV, 32'h0000_0010, 1, 5'd4, 1, 6'd34, 0, 1, '0);
      expect_snp(SNP_INV, 32'h0000_0010, 7'd34, {a[ADDR_W-1:LINE_OFS_W], 6'b0});
      send_rsp(RSP_INV_ACK, 6'd4, 7'd34, 1);
      send_victim(6'd34, 1, 6'd4, 1, 6'd35);
      expect_write_strb(a, 6'd35, 8'd34, '1);
      if (word_of(6'd35, 1) != 64'h1234) fail("SWAP did not land in the victim's line");
      expect_amo_resp(6'd4, 8'h85, a, old, 0);
      expect_done(6'd34, 1);
      expect_freed(6'd34, 1);
      expect_freed(6'd35, 1);
    end
  endtask

  task automatic case_amo_poison;
    logic [ADDR_W-1:0] a;
    logic [WORD_W-1:0] old;
    begin
      a = line_addr(45) + 2 * 8;
      fill_line(6'd36, 64'h4242);
      old = word_of(6'd36, 2);
      amo_operands(AMO_XOR, '1, 64'h0);
      start(6'd36, G_AMO, 6'd4, 8'h86, a, K_NONE, '0, 0, 0, 1, 6'd36, 1, 0, '0);
      dbuf_poison[36] = 1'b1;
      expect_amo_resp(6'd4, 8'h86, a, old, 1);
      expect_done(6'd36, 1);
      expect_err(ERR_POISON_FORWARDED, 6'd36);
      if (wr_log.size() != 0) fail("poisoned AMO wrote memory");
      if (word_of(6'd36, 2) != old) fail("poisoned AMO changed the data buffer");
      expect_freed(6'd36, 1);
      dbuf_poison[36] = 1'b0;
    end
  endtask

  // Ten AMOs to different lines, every operation once, with sch_amo held off so that all of
  // them wait at once. The checker of sch_trk_amo asserts that no cycle is lost between jobs.
  task automatic case_amo_all_ops;
    logic [WORD_W-1:0] old[10];
    logic [WORD_W-1:0] opa[10];
    logic [WORD_W-1:0] opb[10];
    int seen;
    begin
      dbuf_rd_ok = 1'b0;
      amo_jobs = 0;
      amo_job_cycle.delete();
      for (int k = 0; k < 10; k++) begin
        fill_line(DBUF_W'(40 + k), {$urandom, $urandom});
        old[k] = word_of(DBUF_W'(40 + k), k % 8);
        opa[k] = (k == 5) ? old[k] : {$urandom, $urandom};
        opb[k] = (k == 5) ? {$urandom, $urandom} : 64'h0;
        amo_operands(REQ_AMO_OP_W'(k), opa[k], opb[k]);
        start(TRK_W'(40 + k), G_AMO, NODE_W'(k % 8), TXN_W'(8'h90 + k), line_addr(50 + k) + (k % 8) * 8,
              K_NONE, '0, 0, 0, 1, DBUF_W'(40 + k), 1, 0, '0);
      end
      idle(MEM_LATENCY + 4);
      dbuf_rd_ok = 1'b1;
      seen = 0;
      while (seen < 10) begin
        int waited;
        waited = 0;
        while (wr_log.size() == 0 && rsp_log.size() == 0) begin
          @(negedge clk);
          if (++waited > WAIT_LIMIT) fail("AMO round stuck");
        end
        while (wr_log.size() > 0) begin
          wr_msg_t msg;
          int k;
          msg = wr_log.pop_front();
          k = int'(msg.tag) - 40;
          if (k < 0 || k > 9) fail("AMO write from an unexpected tracker");
          if (msg.strb != word_strb(k % 8)) fail("AMO write strobes wrong");
          if (word_of(DBUF_W'(40 + k), k % 8) != amo_ref(REQ_AMO_OP_W'(k), old[k], opa[k], opb[k]))
            fail($sformatf("operation %0d result %h, expected %h", k, word_of(DBUF_W'(40 + k), k % 8),
                           amo_ref(REQ_AMO_OP_W'(k), old[k], opa[k], opb[k])));
        end
        while (rsp_log.size() > 0) begin
          logic [RSP_W-1:0] flit;
          int k;
          flit = rsp_log.pop_front();
          k = int'(flit[RSP_TXN_LSB+:TXN_W]) - 8'h90;
          if (k < 0 || k > 9) fail("AMO_RESP for an unexpected txn");
          if (flit[RSP_OPC_LSB+:RSP_OPC_W] != RSP_AMO_RESP) fail("not an AMO_RESP");
          if (flit[RSP_VALUE_LSB+:WORD_W] != old[k]) fail($sformatf("operation %0d old value wrong", k));
          if (flit[RSP_TGT_LSB+:NODE_W] != NODE_W'(k % 8)) fail("AMO_RESP to the wrong agent");
          seen++;
        end
      end
      for (int k = 0; k < 10; k++) expect_done(TRK_W'(40 + k), 1);
      if (amo_jobs != 10) fail($sformatf("%0d AMO jobs taken, expected 10", amo_jobs));
      $display("AMO jobs taken in cycles %p", amo_job_cycle);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Forwarded snoops

  task automatic expect_fwd_snp(input logic [SNP_OPC_W-1:0] opc, input logic [AGENTS-1:0] vec,
                                input logic [XID_W-1:0] xid, input logic [ADDR_W-1:0] addr,
                                input logic [NODE_W-1:0] node, input logic [TXN_W-1:0] txn,
                                input logic [DAT_STATE_W-1:0] state);
    logic [SNP_W-1:0] flit;
    begin
      expect_snp(opc, vec, xid, addr);
      flit = last_snp;
      if (flit[SNP_FWD_NODE_LSB+:NODE_W] != node) fail("forward names the wrong requester");
      if (flit[SNP_FWD_TXN_LSB+:TXN_W] != txn) fail("forward carries the wrong txn");
      if (flit[SNP_FWD_STATE_LSB+:DAT_STATE_W] != state) fail("forward carries the wrong grant state");
    end
  endtask

  task automatic case_fwd_dgd_dirty;
    logic [ADDR_W-1:0] a;
    begin
      // The owner forwards S and sends its dirty data home, which we write to memory
      a = line_addr(60);
      next_fwd = 1'b1;
      start(6'd20, G_DATA, 6'd4, 8'ha1, a, K_DGD, 32'h0000_0100, 1, 5'd8, 1, 6'd50, 0, 1, '1);
      next_fwd = 1'b0;
      expect_fwd_snp(SNP_DGD_FWD, 32'h0000_0100, 7'd20, a, 6'd4, 8'ha1, GRANT_S);
      send_dat(DAT_DGD_WB, 6'd8, 7'd20, 0, 6'd50);
      expect_write(a, 6'd50, 8'd20, 0);
      expect_not_done(6'd20, 0, 2 * MEM_LATENCY);
      send_rsp(RSP_COMP_ACK, 6'd4, 7'd20, 0);
      expect_done(6'd20, 1);
      expect_freed(6'd50, 1);
      if (dat_log.size() != 0) fail("home grant after a forward");
      if (rd_q_log.size() != 0) fail("memory read after a forward");
    end
  endtask

  task automatic case_fwd_inv_comp_ack_first;
    logic [ADDR_W-1:0] a;
    begin
      // The requester's CompAck may pass the owner's header-only InvWB
      a = line_addr(61);
      next_fwd = 1'b1;
      start(6'd21, G_OWN, 6'd5, 8'ha2, a, K_INV, 32'h0000_0200, 1, 5'd9, 1, 6'd51, 0, 1, '1);
      next_fwd = 1'b0;
      expect_fwd_snp(SNP_INV_FWD, 32'h0000_0200, 7'd21, a, 6'd5, 8'ha2, GRANT_E);
      send_rsp(RSP_COMP_ACK, 6'd5, 7'd21, 0);
      expect_not_done(6'd21, 0, 20);
      send_dat(DAT_INV_WB, 6'd9, 7'd21, 1, 6'd51);
      expect_done(6'd21, 1);
      expect_freed(6'd51, 1);
      if (dat_log.size() != 0 || wr_log.size() != 0 || rd_q_log.size() != 0)
        fail("clean forward sent a grant or used memory");
    end
  endtask

  task automatic case_fwd_inv_mirrored_dirty;
    logic [ADDR_W-1:0] a;
    begin
      // On a mirrored line the owner's InvWB carries the dirty data home as well
      a = line_addr(62);
      next_fwd = 1'b1;
      start(6'd22, G_OWN, 6'd5, 8'ha3, a, K_INV, 32'h0000_0400, 1, 5'd10, 1, 6'd52, 0, 1, '1);
      next_fwd = 1'b0;
      expect_fwd_snp(SNP_INV_FWD, 32'h0000_0400, 7'd22, a, 6'd5, 8'ha3, GRANT_E);
      send_dat(DAT_INV_WB, 6'd10, 7'd22, 0, 6'd52);
      expect_write(a, 6'd52, 8'd22, 0);
      send_rsp(RSP_COMP_ACK, 6'd5, 7'd22, 0);
      expect_done(6'd22, 1);
      expect_freed(6'd52, 1);
      if (dat_log.size() != 0) fail("home grant after a forward");
    end
  endtask

  task automatic case_fwd_victim_sent;
    logic [ADDR_W-1:0] a;
    begin
      // The owner's VictimWB crossed the InvFwd, so we grant from the victim ourselves
      a = line_addr(63);
      next_fwd = 1'b1;
      start(6'd23, G_OWN, 6'd5, 8'ha4, a, K_INV, 32'h0000_0800, 1, 5'd11, 1, 6'd53, 0, 1, '1);
      next_fwd = 1'b0;
      expect_fwd_snp(SNP_INV_FWD, 32'h0000_0800, 7'd23, a, 6'd5, 8'ha4, GRANT_E);
      send_victim(6'd23, 1, 6'd11, 1, 6'd54);
      send_rsp(RSP_INV_ACK, 6'd11, 7'd23, 1);
      wait (dat_log.size() > 0);
      if (!dat_log[0].fwd) fail("home grant after a forward not marked for egress");
      expect_dat(DAT_OWN_ACK, GRANT_M, 6'd5, 8'ha4, 7'd23, a, 6'd54);
      send_rsp(RSP_COMP_ACK, 6'd5, 7'd23, 0);
      expect_done(6'd23, 1);
      expect_freed(6'd53, 1);
      expect_freed(6'd54, 1);
      if (wr_log.size() != 0) fail("dirty victim handed on as M was also written");
    end
  endtask

  task automatic case_fwd_owner_lost;
    logic [ADDR_W-1:0] a;
    begin
      // An owner without the line and without a victim on its way: we read memory and grant
      a = line_addr(64);
      next_fwd = 1'b1;
      start(6'd24, G_DATA, 6'd6, 8'ha5, a, K_DGD, 32'h0000_1000, 1, 5'd12, 1, 6'd55, 0, 1, '1);
      next_fwd = 1'b0;
      expect_fwd_snp(SNP_DGD_FWD, 32'h0000_1000, 7'd24, a, 6'd6, 8'ha5, GRANT_S);
      send_rsp(RSP_DGD_ACK, 6'd12, 7'd24, 0);
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd6, 8'ha5, 7'd24, a, 6'd55);
      if (rd_q_log.size() != 1 || rd_q_log[0] != 8'd24) fail("no read after the owner had lost the line");
      void'(rd_q_log.pop_front());
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd24, 0);
      expect_done(6'd24, 1);
      expect_freed(6'd55, 1);
    end
  endtask

  task automatic case_random(input int rounds);
    for (int t = 0; t < TRACKERS; t++) expected_done[t] = 0;
    for (int r = 0; r < rounds; r++) begin
      int n;
      int snoops;
      int granted;
      int waited;
      n = 1 + ($urandom % 40);
      snoops = 0;
      for (int k = 0; k < n; k++) begin
        logic [AGENTS-1:0] vec;
        vec = $urandom & 32'h0000_ff00;
        if (vec != 0) snoops++;
        expected_done[k]++;
        start(TRK_W'(k), ($urandom % 2) ? G_DATA : G_OWN, NODE_W'(k % 8), TXN_W'(r), line_addr(
              100 + k), (vec != 0) ? K_INV : K_NONE, vec, 0, 0, 1, DBUF_W'(k), 1, 0, '1);
      end
      fork
        begin
          repeat (300) begin
            @(negedge clk);
            egr_dat_ok = ($urandom % 3) != 0;
            egr_snp_ok = ($urandom % 4) != 0;
          end
          egr_dat_ok = 1'b1;
          egr_snp_ok = 1'b1;
        end
      join_none

      // Every sharer answers its snoop, grants are answered with CompAck as they come
      granted = 0;
      waited  = 0;
      while (granted < n) begin
        @(negedge clk);
        if (++waited > 20 * WAIT_LIMIT) fail("random round stuck");
        if (snp_log.size() > 0 && snoops > 0) begin
          logic [SNP_W-1:0] flit;
          flit = snp_log.pop_front();
          snoops--;
          for (int b = 0; b < AGENTS; b++) begin
            if (flit[SNP_VEC_LSB+b]) send_rsp(RSP_INV_ACK, NODE_W'(b), flit[SNP_XID_LSB+:XID_W], 0);
          end
        end
        if (dat_log.size() > 0) begin
          dat_msg_t msg;
          logic [XID_W-1:0] x;
          msg = dat_log.pop_front();
          x   = msg.hdr[DAT_XID_LSB+:XID_W];
          if (msg.buf_line != DBUF_W'(x)) fail("random grant from the wrong line");
          if (msg.hdr[DAT_TGT_LSB+:NODE_W] != NODE_W'(x % 8))
            fail("random grant to the wrong agent");
          send_rsp(RSP_COMP_ACK, msg.hdr[DAT_TGT_LSB+:NODE_W], x, 0);
          granted++;
        end
      end
      idle(20);
      for (int k = 0; k < n; k++) begin
        if (trk_active[k]) fail($sformatf("tracker %0d still open after the random round", k));
        if (done_count[k] != expected_done[k])
          fail($sformatf(
               "tracker %0d completed %0d times, expected %0d", k, done_count[k], expected_done[k]
               ));
      end
      if (open_trackers != 0) fail("open tracker count not zero after the random round");
      if (free_count != TRACKERS) fail("free count not back to all trackers");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Mirrored lines

  task automatic retire(input logic [XID_W-1:0] xid);
    begin
      @(negedge clk);
      retire_valid = 1'b1;
      retire_xid = xid;
      @(negedge clk);
      retire_valid = 1'b0;
    end
  endtask

  task automatic abort_mirror;
    begin
      @(negedge clk);
      mirror_abort = 1'b1;
      @(negedge clk);
      mirror_abort = 1'b0;
    end
  endtask

  task automatic mirror_next(input logic [1:0] count, input logic hold, input logic is_fill);
    begin
      next_mirrored = 1'b1;
      next_rec_count = count;
      next_rec_hold = hold;
      next_fill = is_fill;
    end
  endtask

  task automatic mirror_clear;
    begin
      next_mirrored = 1'b0;
      next_rec_count = 2'd0;
      next_rec_hold = 1'b0;
      next_fill = 1'b0;
    end
  endtask

  // Waits for the next record a tracker queued and checks it; returns its cycle
  task automatic expect_rec(input logic [SNP_OPC_W-1:0] opc, input logic [XID_W-1:0] xid,
                            input logic [ADDR_W-1:0] addr, input logic [WAY_W-1:0] way,
                            input logic [NODE_W-1:0] owner, output int at);
    int waited;
    rec_msg_t msg;
    begin
      waited = 0;
      while (rec_log.size() == 0) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail($sformatf("no record, expected opcode %0d", opc));
      end
      msg = rec_log.pop_front();
      at  = msg.cycle;
      if (msg.flit[SNP_OPC_LSB+:SNP_OPC_W] != opc)
        fail($sformatf("record opcode %0d, expected %0d", msg.flit[SNP_OPC_LSB+:SNP_OPC_W], opc));
      if (msg.flit[SNP_XID_LSB+:XID_W] != xid) fail("record xid mismatch");
      if (msg.flit[SNP_ADDR_LSB+:ADDR_W] != addr) fail("record address mismatch");
      if (msg.flit[SNP_REC_SET_LSB+:SF_SET_W_MAX] != SF_SET_W_MAX'(addr[LINE_OFS_W+:SF_SET_W_MAX]))
        fail("record set mismatch");
      if (msg.flit[SNP_REC_WAY_LSB+:WAY_W] != way) fail("record way mismatch");
      if (msg.flit[SNP_REC_OWNER_LSB+:NODE_W] != owner) fail("record owner mismatch");
      if (msg.flit[SNP_SRC_LSB+:NODE_W] != '0 || msg.flit[SNP_TGT_LSB+:NODE_W] != '0 ||
          msg.flit[SNP_SEQ_LSB+:SEQ_W] != '0 || msg.flit[SNP_VEC_LSB+:AGENTS] != '0)
        fail("record fields left to the mirror sender are not zero");
    end
  endtask

  task automatic expect_no_rec(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      if (rec_log.size() != 0) fail("unexpected record");
    end
  endtask

  // Cycle of the last DAT grant taken, read before expect_dat pops it
  function automatic int first_dat_cycle();
    return dat_log.size() > 0 ? dat_log[0].cycle : -1;
  endfunction

  task automatic wait_dat;
    int waited;
    begin
      waited = 0;
      while (dat_log.size() == 0) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("no DAT grant");
      end
    end
  endtask

  // RdOwn of an Unowned mirrored line: the Inv went in S4, the tracker queues the Grant
  // once the memory data is in, and the OwnAck follows it without waiting for a MirrorAck
  task automatic case_mirror_rdown_early;
    logic [ADDR_W-1:0] a;
    int rec_at;
    begin
      a = line_addr(40);
      mirror_next(2'd1, 0, 0);
      start(6'd20, G_OWN, 6'd4, 8'h41, a, K_NONE, '0, 0, 0, 1, 6'd8, 1, 0, '1);
      mirror_clear();
      expect_rec(REC_GRANT, 7'd20, a, 4'd2, 6'd4, rec_at);
      wait_dat();
      if (first_dat_cycle() <= rec_at) fail("OwnAck not after its Grant record");
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_OWN_ACK, GRANT_E, 6'd4, 8'h41, 7'd20, a, 6'd8);
      dat_mirrored_expect = 1'b0;
      send_rsp(RSP_COMP_ACK, 6'd4, 7'd20, 0);
      expect_not_done(6'd20, 0, 10);
      if (!rec_owed) begin
        // The grant has left and the Grant record is queued, nothing more is owed
      end
      retire(7'd20);
      expect_not_done(6'd20, 0, 10);
      retire(7'd20);
      expect_done(6'd20, 1);
      expect_freed(6'd8, 1);
    end
  endtask

  // RdOwn of a line Shared by others: the OwnAck waits for the Inv record's retirement
  task automatic case_mirror_rdown_held;
    logic [ADDR_W-1:0] a;
    int rec_at;
    begin
      a = line_addr(41);
      snp_mirrored_expect = 1'b1;
      mirror_next(2'd1, 1, 0);
      start(6'd21, G_OWN, 6'd1, 8'h42, a, K_INV, 32'h0000_0300, 0, 0, 1, 6'd9, 1, 0, '1);
      mirror_clear();
      expect_snp(SNP_INV, 32'h0000_0300, 7'd21, a);
      snp_mirrored_expect = 1'b0;
      send_rsp(RSP_INV_ACK, 6'd8, 7'd21, 0);
      send_rsp(RSP_INV_ACK, 6'd9, 7'd21, 0);
      expect_rec(REC_GRANT, 7'd21, a, 4'd2, 6'd1, rec_at);
      expect_quiet(20);
      retire(7'd21);
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_OWN_ACK, GRANT_E, 6'd1, 8'h42, 7'd21, a, 6'd9);
      dat_mirrored_expect = 1'b0;
      send_rsp(RSP_COMP_ACK, 6'd1, 7'd21, 0);
      expect_not_done(6'd21, 0, 10);
      retire(7'd21);
      expect_done(6'd21, 1);
      expect_freed(6'd9, 1);
    end
  endtask

  // Upgrade from the sole sharer: Inv and Grant went in S4, and the UpgradeAck leaves as
  // soon as it does with mirroring off
  task automatic case_mirror_upgrade_sole;
    logic [ADDR_W-1:0] a;
    int plain;
    int mirrored;
    int t0;
    begin
      a = line_addr(42);
      t0 = cycle;
      start(6'd22, G_UPGRADE, 6'd3, 8'h43, a, K_NONE, '0, 0, 0, 0, 6'd0, 0, 0, '1);
      while (rsp_log.size() == 0) @(negedge clk);
      plain = cycle - t0;
      expect_rsp(RSP_UPGRADE_ACK, 6'd3, 8'h43, 7'd22);
      send_rsp(RSP_COMP_ACK, 6'd3, 7'd22, 0);
      expect_done(6'd22, 1);

      mirror_next(2'd2, 0, 0);
      t0 = cycle;
      start(6'd22, G_UPGRADE, 6'd3, 8'h44, a, K_NONE, '0, 0, 0, 0, 6'd0, 0, 0, '1);
      mirror_clear();
      while (rsp_log.size() == 0) @(negedge clk);
      mirrored = cycle - t0;
      if (mirrored != plain)
        fail($sformatf("mirrored UpgradeAck after %0d cycles, %0d without mirroring", mirrored, plain));
      expect_rsp(RSP_UPGRADE_ACK, 6'd3, 8'h44, 7'd22);
      send_rsp(RSP_COMP_ACK, 6'd3, 7'd22, 0);
      expect_no_rec(5);
      expect_not_done(6'd22, 1, 10);
      retire(7'd22);
      expect_not_done(6'd22, 1, 10);
      retire(7'd22);
      expect_done(6'd22, 2);
    end
  endtask

  // RdOwn from a dirty owner of a mirrored line: OwnerSnoop in S4, the data is written to
  // memory and granted E, after the Grant record and the OwnerSnoop's retirement
  task automatic case_mirror_owner_dirty;
    logic [ADDR_W-1:0] a;
    int rec_at;
    begin
      a = line_addr(43);
      snp_mirrored_expect = 1'b1;
      mirror_next(2'd1, 1, 0);
      start(6'd23, G_OWN, 6'd6, 8'h45, a, K_INV, 32'h0000_1000, 1, 5'd12, 1, 6'd10, 0, 1, '1);
      mirror_clear();
      expect_snp(SNP_INV, 32'h0000_1000, 7'd23, a);
      snp_mirrored_expect = 1'b0;
      send_dat(DAT_INV_WB, 6'd12, 7'd23, 0, 6'd10);
      expect_rec(REC_GRANT, 7'd23, a, 4'd2, 6'd6, rec_at);
      expect_quiet(10);
      retire(7'd23);
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_OWN_ACK, GRANT_E, 6'd6, 8'h45, 7'd23, a, 6'd10);
      dat_mirrored_expect = 1'b0;
      expect_write(a, 6'd10, 8'd23, 0);
      if (rd_q_log.size() != 0) fail("memory read although the owner sent dirty data");
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd23, 0);
      retire(7'd23);
      expect_done(6'd23, 1);
      expect_freed(6'd10, 1);
    end
  endtask

  // RdShared from memory: no record, the DataAck carries the mirrored bit and still leaves in
  // the cycle of the last memory beat
  task automatic case_mirror_rdshared_memory;
    logic [ADDR_W-1:0] a;
    int hits;
    begin
      a = line_addr(44);
      hits = fast_hits;
      mirror_next(2'd0, 0, 0);
      start(6'd24, G_DATA, 6'd4, 8'h46, a, K_NONE, '0, 0, 0, 1, 6'd11, 1, 0, '1);
      mirror_clear();
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd4, 8'h46, 7'd24, a, 6'd11);
      dat_mirrored_expect = 1'b0;
      if (fast_hits == hits) fail("mirrored grant did not take the fast path");
      send_rsp(RSP_COMP_ACK, 6'd4, 7'd24, 0);
      expect_done(6'd24, 1);
      expect_no_rec(2);
    end
  endtask

  // Mirror fill: the mirror grants, the tracker waits for CompAck and the Fill's retirement
  task automatic case_mirror_fill;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(45);
      mirror_next(2'd1, 0, 1);
      start(6'd25, G_DATA, 6'd5, 8'h47, a, K_NONE, '0, 0, 0, 1, 6'd12, 0, 0, '1);
      mirror_clear();
      expect_quiet(20);
      if (rd_q_log.size() != 0) fail("memory read for a mirror fill");
      expect_no_rec(1);
      send_rsp(RSP_COMP_ACK, 6'd5, 7'd25, 0);
      expect_not_done(6'd25, 0, 10);
      retire(7'd25);
      expect_done(6'd25, 1);
      expect_freed(6'd12, 1);
    end
  endtask

  // FillFail: the tracker reads home memory into its line and grants DataAck
  task automatic case_mirror_fill_fail;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(46);
      mirror_next(2'd1, 0, 1);
      start(6'd26, G_DATA, 6'd5, 8'h48, a, K_NONE, '0, 0, 0, 1, 6'd13, 0, 0, '1);
      mirror_clear();
      expect_quiet(10);
      send_rsp(RSP_FILL_FAIL, PARTNER_NODE, 7'd26, 0);
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd5, 8'h48, 7'd26, a, 6'd13);
      dat_mirrored_expect = 1'b0;
      if (rd_q_log.size() != 1 || rd_q_log[0] != 8'd26 || rd_q_buf_log[rd_q_buf_log.size()-1] != 6'd13)
        fail("FillFail did not read home memory into the tracker's line");
      void'(rd_q_log.pop_front());
      send_rsp(RSP_COMP_ACK, 6'd5, 7'd26, 0);
      retire(7'd26);
      expect_done(6'd26, 1);
      expect_freed(6'd13, 1);
    end
  endtask

  // The Fill record closed the request, so the DataAck after a FillFail is marked for egress as
  // closing nothing. A FillFail before the record left, as after an abort, leaves it unmarked.
  task automatic case_mirror_fill_closed;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(48);
      mirror_next(2'd1, 0, 1);
      start(6'd28, G_DATA, 6'd5, 8'h4a, a, K_NONE, '0, 0, 0, 1, 6'd15, 0, 0, '1);
      mirror_clear();
      @(negedge clk);
      fill_sent_valid = 1'b1;
      fill_sent_xid = 7'd28;
      @(negedge clk);
      fill_sent_valid = 1'b0;
      expect_quiet(5);
      send_rsp(RSP_FILL_FAIL, PARTNER_NODE, 7'd28, 0);
      wait_dat();
      if (!dat_log[0].fwd) fail("DataAck after the Fill record left would close the request again");
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd5, 8'h4a, 7'd28, a, 6'd15);
      dat_mirrored_expect = 1'b0;
      void'(rd_q_log.pop_front());
      send_rsp(RSP_COMP_ACK, 6'd5, 7'd28, 0);
      retire(7'd28);
      expect_done(6'd28, 1);
      expect_freed(6'd15, 1);
      // The Fill record of another tracker leaving does not mark this one
      mirror_next(2'd1, 0, 1);
      start(6'd29, G_DATA, 6'd6, 8'h4b, a, K_NONE, '0, 0, 0, 1, 6'd16, 0, 0, '1);
      mirror_clear();
      @(negedge clk);
      fill_sent_valid = 1'b1;
      fill_sent_xid = 7'd30;
      @(negedge clk);
      fill_sent_valid = 1'b0;
      send_rsp(RSP_FILL_FAIL, PARTNER_NODE, 7'd29, 0);
      wait_dat();
      if (dat_log[0].fwd) fail("DataAck marked although its Fill record never left");
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd6, 8'h4b, 7'd29, a, 6'd16);
      dat_mirrored_expect = 1'b0;
      void'(rd_q_log.pop_front());
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd29, 0);
      retire(7'd29);
      expect_done(6'd29, 1);
      expect_freed(6'd16, 1);
    end
  endtask

  // An ownership grant allocated before the first MirrorAck since turn-on waits for it, even
  // where it would otherwise be an early grant. One allocated after it does not wait when the
  // flag drops again at the next turn-on.
  task automatic case_mirror_early_wait;
    logic [ADDR_W-1:0] a;
    logic [ADDR_W-1:0] b;
    int rec_at;
    begin
      a = line_addr(42);
      b = line_addr(43);
      early_ok = 1'b0;
      mirror_next(2'd1, 0, 0);
      start(6'd40, G_OWN, 6'd4, 8'h43, a, K_NONE, '0, 0, 0, 1, 6'd62, 1, 0, '1);
      mirror_clear();
      expect_rec(REC_GRANT, 7'd40, a, 4'd2, 6'd4, rec_at);
      expect_quiet(30);
      early_ok = 1'b1;
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_OWN_ACK, GRANT_E, 6'd4, 8'h43, 7'd40, a, 6'd62);
      dat_mirrored_expect = 1'b0;
      send_rsp(RSP_COMP_ACK, 6'd4, 7'd40, 0);
      retire(7'd40);
      retire(7'd40);
      expect_done(6'd40, 1);
      expect_freed(6'd62, 1);
      // Allocated with the flag set: the grant leaves even though the flag drops meanwhile
      mirror_next(2'd1, 0, 0);
      start(6'd41, G_OWN, 6'd5, 8'h44, b, K_NONE, '0, 0, 0, 1, 6'd63, 1, 0, '1);
      mirror_clear();
      early_ok = 1'b0;
      expect_rec(REC_GRANT, 7'd41, b, 4'd2, 6'd5, rec_at);
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_OWN_ACK, GRANT_E, 6'd5, 8'h44, 7'd41, b, 6'd63);
      dat_mirrored_expect = 1'b0;
      early_ok = 1'b1;
      send_rsp(RSP_COMP_ACK, 6'd5, 7'd41, 0);
      retire(7'd41);
      retire(7'd41);
      expect_done(6'd41, 1);
      expect_freed(6'd63, 1);
      // An abort with idle trackers that last served mirrored lines
      abort_mirror();
      expect_quiet(5);
    end
  endtask

  // Poisoned home read: the poisoned line is given back at once, and the Fetch goes out only
  // once a new line that counts toward the DAT-in cap is taken. RecoveryData is granted and
  // written home.
  task automatic case_mirror_fetch;
    logic [ADDR_W-1:0] a;
    int rec_at;
    int waited;
    begin
      a = line_addr(47);
      buf_gnt_ok = 1'b0;
      poison_tag[27] = 1'b1;
      mirror_next(2'd0, 0, 0);
      start(6'd27, G_DATA, 6'd4, 8'h49, a, K_NONE, '0, 0, 0, 1, 6'd14, 1, 0, '1);
      mirror_clear();
      waited = 0;
      while (!buf_req) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("no data buffer line asked for the recovery");
      end
      poison_tag[27] = 1'b0;
      expect_no_rec(10);
      expect_quiet(1);
      if (free_count_line[14] != 1) fail("poisoned line kept while the new line is awaited");
      buf_gnt_ok = 1'b1;
      expect_rec(REC_FETCH, 7'd27, a, 4'd2, 6'd0, rec_at);
      if (free_count_line[14] != 1) fail("poisoned line released twice");
      expect_quiet(10);
      send_dat(DAT_RECOVERY_DATA, PARTNER_NODE, 7'd27, 0, 6'd50);
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd4, 8'h49, 7'd27, a, 6'd50);
      dat_mirrored_expect = 1'b0;
      expect_write(a, 6'd50, 8'd27, 0);
      if (wait_done_line[50] != 1) fail("recovery line's DAT-in wait not released");
      send_rsp(RSP_COMP_ACK, 6'd4, 7'd27, 0);
      expect_not_done(6'd27, 0, 10);
      retire(7'd27);
      expect_done(6'd27, 1);
      expect_freed(6'd50, 1);
    end
  endtask

  // Poisoned read for a RdOwn: Fetch first, the Grant record only after the recovery data
  task automatic case_mirror_fetch_rdown;
    logic [ADDR_W-1:0] a;
    int fetch_at;
    int grant_at;
    begin
      a = line_addr(48);
      poison_tag[28] = 1'b1;
      buf_gnt_line = 6'd51;
      mirror_next(2'd1, 0, 0);
      start(6'd28, G_OWN, 6'd7, 8'h4a, a, K_NONE, '0, 0, 0, 1, 6'd15, 1, 0, '1);
      mirror_clear();
      expect_rec(REC_FETCH, 7'd28, a, 4'd2, 6'd0, fetch_at);
      poison_tag[28] = 1'b0;
      expect_no_rec(10);
      expect_quiet(1);
      // Home side of the recovery budget: record out within 3 cycles of the poisoned read,
      // and data out within 5 of the recovery data's notice
      if (fetch_at - rd_done_cycle[28] > 3)
        fail($sformatf("Fetch queued %0d cycles after the poisoned read", fetch_at - rd_done_cycle[28]));
      send_dat(DAT_RECOVERY_DATA, PARTNER_NODE, 7'd28, 0, 6'd51);
      expect_rec(REC_GRANT, 7'd28, a, 4'd2, 6'd7, grant_at);
      wait_dat();
      if (first_dat_cycle() <= grant_at) fail("OwnAck not after its Grant record");
      if (first_dat_cycle() - notice_cycle > 5)
        fail($sformatf("recovered OwnAck taken %0d cycles after the recovery data", first_dat_cycle() - notice_cycle));
      $display("recovery at home: Fetch %0d cycles after the poisoned read, OwnAck %0d after the data",
               fetch_at - rd_done_cycle[28], first_dat_cycle() - notice_cycle);
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_OWN_ACK, GRANT_E, 6'd7, 8'h4a, 7'd28, a, 6'd51);
      dat_mirrored_expect = 1'b0;
      expect_write(a, 6'd51, 8'd28, 0);
      send_rsp(RSP_COMP_ACK, 6'd7, 7'd28, 0);
      retire(7'd28);
      retire(7'd28);
      expect_not_done(6'd28, 0, 10);
      retire(7'd28);
      expect_done(6'd28, 1);
      expect_freed(6'd15, 1);
      expect_freed(6'd51, 1);
      buf_gnt_line = 6'd50;
    end
  endtask

  // FillFail to a Fetch: the home reads again into the new line and forwards the poison
  task automatic case_mirror_fetch_fail;
    logic [ADDR_W-1:0] a;
    int rec_at;
    begin
      a = line_addr(49);
      poison_tag[29] = 1'b1;
      mirror_next(2'd0, 0, 0);
      start(6'd29, G_DATA, 6'd4, 8'h4b, a, K_NONE, '0, 0, 0, 1, 6'd16, 1, 0, '1);
      mirror_clear();
      expect_rec(REC_FETCH, 7'd29, a, 4'd2, 6'd0, rec_at);
      send_rsp(RSP_FILL_FAIL, PARTNER_NODE, 7'd29, 0);
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd4, 8'h4b, 7'd29, a, 6'd50);
      dat_mirrored_expect = 1'b0;
      if (rd_q_log.size() != 1 || rd_q_buf_log[rd_q_buf_log.size()-1] != 6'd50)
        fail("Fetch failure did not read home memory into the new line");
      void'(rd_q_log.pop_front());
      expect_err(ERR_POISON_FORWARDED, 8'd29);
      if (wait_done_line[50] != 2) fail("new line's DAT-in wait not released on the FillFail");
      send_rsp(RSP_COMP_ACK, 6'd4, 7'd29, 0);
      expect_not_done(6'd29, 0, 5);
      retire(7'd29);
      expect_done(6'd29, 1);
      poison_tag[29] = 1'b0;
      if (wr_log.size() != 0) fail("poisoned data written back home");
    end
  endtask

  // WrIO of an owned mirrored line: OwnerSnoop in S4, then HomeWrite and HomeData from the
  // tracker's line, next to the merged memory write
  task automatic case_mirror_wrio;
    logic [ADDR_W-1:0] a;
    int rec_at;
    dat_msg_t msg;
    begin
      a = line_addr(50);
      snp_mirrored_expect = 1'b1;
      mirror_next(2'd1, 0, 0);
      start(6'd30, G_IO_WRITE, 6'd7, 8'h4c, a, K_INV, 32'h0010_0000, 1, 5'd20, 1, 6'd17, 0, 1,
            64'hff);
      mirror_clear();
      expect_rsp(RSP_WR_PULL, 6'd7, 8'h4c, 7'd30);
      expect_snp(SNP_INV, 32'h0010_0000, 7'd30, a);
      snp_mirrored_expect = 1'b0;
      send_dat(DAT_INV_WB, 6'd20, 7'd30, 0, 6'd17);
      expect_no_rec(3);
      send_dat(DAT_IO_WR_DATA, 6'd7, 7'd30, 0, 6'd17);
      expect_rec(REC_HOME_WRITE, 7'd30, a, 4'd0, 6'd0, rec_at);
      wait_dat();
      msg = dat_log.pop_front();
      if (msg.cycle <= rec_at) fail("HomeData ahead of its HomeWrite record");
      if (msg.hdr[DAT_OPC_LSB+:DAT_OPC_W] != DAT_HOME_DATA || msg.hdr[DAT_TGT_LSB+:NODE_W] != PARTNER_NODE ||
          msg.hdr[DAT_XID_LSB+:XID_W] != 7'd30 || msg.hdr[DAT_ADDR_LSB+:ADDR_W] != a ||
          msg.hdr[DAT_TXN_LSB+:TXN_W] != '0 || msg.hdr[DAT_MIRRORED_LSB] || msg.buf_line != 6'd17)
        fail("HomeData header or line mismatch");
      expect_write(a, 6'd17, 8'd30, 0);
      expect_rsp(RSP_WR_DONE, 6'd7, 8'h4c, 7'd0);
      retire(7'd30);
      expect_not_done(6'd30, 0, 10);
      if (free_count_line[17] != 0) fail("line freed before the transaction completed");
      retire(7'd30);
      expect_done(6'd30, 1);
      expect_freed(6'd17, 1);
    end
  endtask

  // AMO on a mirrored line: the owner's dirty line and the new word go to memory and, by a
  // HomeWrite with its HomeData, to the mirror
  task automatic case_mirror_amo;
    logic [ADDR_W-1:0] a;
    int rec_at;
    dat_msg_t msg;
    begin
      a = line_addr(54) + 6 * 8;
      fill_line(6'd21, 64'h70);
      amo_operands(AMO_OR, 64'h0f00, 64'h0);
      snp_mirrored_expect = 1'b1;
      mirror_next(2'd1, 0, 0);
      start(6'd35, G_AMO, 6'd7, 8'h50, a, K_INV, 32'h0020_0000, 1, 5'd21, 1, 6'd21, 0, 1, '0);
      mirror_clear();
      expect_snp(SNP_INV, 32'h0020_0000, 7'd35, {a[ADDR_W-1:LINE_OFS_W], 6'b0});
      snp_mirrored_expect = 1'b0;
      send_dat(DAT_INV_WB, 6'd21, 7'd35, 0, 6'd21);
      expect_rec(REC_HOME_WRITE, 7'd35, {a[ADDR_W-1:LINE_OFS_W], 6'b0}, 4'd0, 6'd0, rec_at);
      wait_dat();
      msg = dat_log.pop_front();
      if (msg.cycle <= rec_at) fail("HomeData ahead of its HomeWrite record");
      if (msg.hdr[DAT_OPC_LSB+:DAT_OPC_W] != DAT_HOME_DATA || msg.hdr[DAT_TGT_LSB+:NODE_W] != PARTNER_NODE ||
          msg.hdr[DAT_XID_LSB+:XID_W] != 7'd35 || msg.buf_line != 6'd21)
        fail("HomeData header or line mismatch");
      if (word_of(6'd21, 6) != ((64'h70 ^ (64'h0101_0101_0101_0101 * 6)) | 64'h0f00))
        fail("the mirror would get a line without the new word");
      expect_write_strb(a, 6'd21, 8'd35, '1);
      expect_amo_resp(6'd7, 8'h50, a, 64'h70 ^ (64'h0101_0101_0101_0101 * 6), 0);
      retire(7'd35);
      expect_not_done(6'd35, 0, 10);
      retire(7'd35);
      expect_done(6'd35, 1);
      expect_freed(6'd21, 1);
    end
  endtask

  // RdIO miss in a tainted set of a mirrored line: Inv to every agent, the dirty line to memory
  // and the requester, then HomeWrite and HomeData once the IoRdData has left
  task automatic case_mirror_tainted_rdio;
    logic [ADDR_W-1:0] a;
    int rec_at;
    dat_msg_t msg;
    begin
      a = line_addr(56);
      snp_mirrored_expect = 1'b1;
      next_any_owner = 1'b1;
      mirror_next(2'd0, 0, 0);
      start(6'd37, G_IO_READ, 6'd5, 8'h9c, a, K_INV, '1, 0, 0, 1, 6'd22, 0, 1, '1);
      next_any_owner = 1'b0;
      mirror_clear();
      expect_snp(SNP_INV, '1, 7'd37, a);
      snp_mirrored_expect = 1'b0;
      for (int b = 0; b < AGENTS; b++) begin
        if (b == 12) send_dat(DAT_INV_WB, 6'd12, 7'd37, 0, 6'd22);
        else send_rsp(RSP_INV_ACK, NODE_W'(b), 7'd37, 0);
        if (rec_log.size() != 0) fail("HomeWrite before every answer was in");
      end
      expect_dat(DAT_IO_RD_DATA, GRANT_I, 6'd5, 8'h9c, 7'd0, a, 6'd22);
      expect_rec(REC_HOME_WRITE, 7'd37, a, 4'd0, 6'd0, rec_at);
      wait_dat();
      msg = dat_log.pop_front();
      if (msg.cycle <= rec_at) fail("HomeData ahead of its HomeWrite record");
      if (msg.hdr[DAT_OPC_LSB+:DAT_OPC_W] != DAT_HOME_DATA || msg.hdr[DAT_TGT_LSB+:NODE_W] != PARTNER_NODE ||
          msg.hdr[DAT_XID_LSB+:XID_W] != 7'd37 || msg.hdr[DAT_ADDR_LSB+:ADDR_W] != a || msg.buf_line != 6'd22)
        fail("HomeData header or line mismatch");
      expect_write(a, 6'd22, 8'd37, 0);
      expect_not_done(6'd37, 0, 10);
      if (free_count_line[22] != 0) fail("line freed before the HomeData left");
      retire(7'd37);
      expect_done(6'd37, 1);
      expect_freed(6'd22, 1);

      // the same read without mirroring sends no record
      next_any_owner = 1'b1;
      start(6'd37, G_IO_READ, 6'd5, 8'h9d, a, K_INV, '1, 0, 0, 1, 6'd23, 0, 1, '1);
      next_any_owner = 1'b0;
      expect_snp(SNP_INV, '1, 7'd37, a);
      for (int b = 0; b < AGENTS; b++) send_rsp(RSP_INV_ACK, NODE_W'(b), 7'd37, 0);
      expect_dat(DAT_IO_RD_DATA, GRANT_I, 6'd5, 8'h9d, 7'd0, a, 6'd23);
      if (rd_q_log.size() != 1 || rd_q_log[0] != 8'd37) fail("no single memory read without dirty data");
      void'(rd_q_log.pop_front());
      expect_no_rec(20);
      expect_done(6'd37, 2);
      expect_freed(6'd23, 1);
    end
  endtask

  // RdShared miss in a tainted set of a mirrored line: the same recall, DataAck from the old
  // owner's line, then HomeWrite and HomeData. The record is owed from allocation.
  task automatic case_mirror_tainted_rdshared;
    logic [ADDR_W-1:0] a;
    int rec_at;
    begin
      a = line_addr(57);
      snp_mirrored_expect = 1'b1;
      next_any_owner = 1'b1;
      mirror_next(2'd0, 0, 0);
      start(6'd38, G_DATA, 6'd6, 8'h9e, a, K_INV, '1, 0, 0, 1, 6'd24, 0, 1, '1);
      next_any_owner = 1'b0;
      mirror_clear();
      expect_snp(SNP_INV, '1, 7'd38, a);
      snp_mirrored_expect = 1'b0;
      for (int b = 0; b < AGENTS; b++) begin
        if (!rec_owed) fail("HomeWrite of a tainted RdShared not reported owed");
        if (b == 3) send_dat(DAT_INV_WB, 6'd3, 7'd38, 0, 6'd24);
        else send_rsp(RSP_INV_ACK, NODE_W'(b), 7'd38, 0);
        if (rec_log.size() != 0) fail("HomeWrite before every answer was in");
      end
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd6, 8'h9e, 7'd38, a, 6'd24);
      dat_mirrored_expect = 1'b0;
      expect_rec(REC_HOME_WRITE, 7'd38, a, 4'd2, 6'd0, rec_at);
      wait_dat();
      if (dat_log[0].cycle <= rec_at) fail("HomeData ahead of its HomeWrite record");
      expect_dat(DAT_HOME_DATA, GRANT_I, PARTNER_NODE, 8'h00, 7'd38, a, 6'd24);
      expect_write(a, 6'd24, 8'd38, 0);
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd38, 0);
      expect_not_done(6'd38, 0, 10);
      if (free_count_line[24] != 0) fail("line freed before the HomeWrite retired");
      retire(7'd38);
      expect_done(6'd38, 1);
      expect_freed(6'd24, 1);
      if (rec_owed) fail("records reported owed after the HomeWrite retired");

      // without dirty data the HomeData is the memory read
      next_any_owner = 1'b1;
      mirror_next(2'd0, 0, 0);
      start(6'd38, G_DATA, 6'd6, 8'h9f, a, K_INV, '1, 0, 0, 1, 6'd25, 0, 1, '1);
      next_any_owner = 1'b0;
      mirror_clear();
      snp_mirrored_expect = 1'b1;
      expect_snp(SNP_INV, '1, 7'd38, a);
      snp_mirrored_expect = 1'b0;
      for (int b = 0; b < AGENTS; b++) send_rsp(RSP_INV_ACK, NODE_W'(b), 7'd38, 0);
      dat_mirrored_expect = 1'b1;
      expect_dat(DAT_DATA_ACK, GRANT_S, 6'd6, 8'h9f, 7'd38, a, 6'd25);
      dat_mirrored_expect = 1'b0;
      if (rd_q_log.size() != 1 || rd_q_log[0] != 8'd38) fail("no single memory read without dirty data");
      void'(rd_q_log.pop_front());
      expect_rec(REC_HOME_WRITE, 7'd38, a, 4'd2, 6'd0, rec_at);
      expect_dat(DAT_HOME_DATA, GRANT_I, PARTNER_NODE, 8'h00, 7'd38, a, 6'd25);
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd38, 0);
      retire(7'd38);
      expect_done(6'd38, 2);
      expect_freed(6'd25, 1);
    end
  endtask

  // A poisoned AMO on a mirrored line writes nothing, so it owes no HomeWrite
  task automatic case_mirror_amo_poison;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(55);
      fill_line(6'd22, 64'h1);
      amo_operands(AMO_ADD, 64'h1, 64'h0);
      mirror_next(2'd0, 0, 0);
      start(6'd36, G_AMO, 6'd7, 8'h51, a, K_NONE, '0, 0, 0, 1, 6'd22, 0, 0, '0);
      mirror_clear();
      dbuf_poison[22] = 1'b1;
      // The line is already in the buffer, as after a fetch that failed
      expect_amo_resp(6'd7, 8'h51, a, 64'h1, 1);
      expect_done(6'd36, 1);
      expect_err(ERR_POISON_FORWARDED, 6'd36);
      expect_no_rec(5);
      if (wr_log.size() != 0 || dat_log.size() != 0) fail("poisoned AMO wrote memory or the mirror");
      dbuf_poison[22] = 1'b0;
      expect_freed(6'd22, 1);
    end
  endtask

  // AMO whose home read is poisoned on a mirrored line: repaired by a Fetch, then executed, the
  // whole line rewritten at home and sent to the mirror
  task automatic case_mirror_amo_fetch;
    logic [ADDR_W-1:0] a;
    int rec_at;
    dat_msg_t msg;
    begin
      a = line_addr(57) + 4 * 8;
      poison_tag[38] = 1'b1;
      buf_gnt_line = 6'd52;
      fill_line(6'd52, 64'h600d);
      amo_operands(AMO_UMAX, 64'hffff_0000_0000_0000, 64'h0);
      mirror_next(2'd0, 0, 0);
      start(6'd38, G_AMO, 6'd9, 8'h53, a, K_NONE, '0, 0, 0, 1, 6'd24, 1, 0, '0);
      mirror_clear();
      expect_rec(REC_FETCH, 7'd38, {a[ADDR_W-1:LINE_OFS_W], 6'b0}, 4'd0, 6'd0, rec_at);
      poison_tag[38] = 1'b0;
      send_dat(DAT_RECOVERY_DATA, PARTNER_NODE, 7'd38, 0, 6'd52);
      expect_write_strb(a, 6'd52, 8'd38, '1);
      if (word_of(6'd52, 4) != 64'hffff_0000_0000_0000) fail("UMAX result not in the recovered line");
      expect_rec(REC_HOME_WRITE, 7'd38, {a[ADDR_W-1:LINE_OFS_W], 6'b0}, 4'd0, 6'd0, rec_at);
      wait_dat();
      msg = dat_log.pop_front();
      if (msg.hdr[DAT_OPC_LSB+:DAT_OPC_W] != DAT_HOME_DATA || msg.buf_line != 6'd52)
        fail("HomeData not sent from the recovered line");
      expect_amo_resp(6'd9, 8'h53, a, 64'h600d ^ (64'h0101_0101_0101_0101 * 4), 0);
      retire(7'd38);
      retire(7'd38);
      expect_done(6'd38, 1);
      expect_freed(6'd24, 1);
      expect_freed(6'd52, 1);
    end
  endtask

  // Forward on a mirrored line: the Grant went with the OwnerSnoop in S4, so the tracker owes no
  // record of its own, and the owner's dirty InvWB is written to memory
  task automatic case_mirror_fwd;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(56);
      snp_mirrored_expect = 1'b1;
      mirror_next(2'd2, 1, 0);
      next_fwd = 1'b1;
      start(6'd37, G_OWN, 6'd8, 8'h52, a, K_INV, 32'h0040_0000, 1, 5'd22, 1, 6'd23, 0, 1, '1);
      next_fwd = 1'b0;
      mirror_clear();
      expect_fwd_snp(SNP_INV_FWD, 32'h0040_0000, 7'd37, a, 6'd8, 8'h52, GRANT_E);
      snp_mirrored_expect = 1'b0;
      send_dat(DAT_INV_WB, 6'd22, 7'd37, 0, 6'd23);
      retire(7'd37);
      expect_write(a, 6'd23, 8'd37, 0);
      send_rsp(RSP_COMP_ACK, 6'd8, 7'd37, 0);
      expect_no_rec(5);
      expect_not_done(6'd37, 0, 10);
      retire(7'd37);
      expect_done(6'd37, 1);
      expect_freed(6'd23, 1);
      if (dat_log.size() != 0) fail("home grant after a forward");
    end
  endtask

  // Abort: every awaited retirement counts as done, the open Fill and Fetch read home memory
  task automatic case_mirror_abort;
    logic [ADDR_W-1:0] a_fill;
    logic [ADDR_W-1:0] a_fetch;
    logic [ADDR_W-1:0] a_held;
    int rec_at;
    int got_fill;
    int got_fetch;
    int got_held;
    int got_waiting;
    int waited;
    logic [ADDR_W-1:0] a_waiting;
    begin
      a_waiting = line_addr(56);
      a_fill = line_addr(51);
      a_fetch = line_addr(52);
      a_held = line_addr(53);
      mirror_next(2'd1, 0, 1);
      start(6'd31, G_DATA, 6'd5, 8'h4d, a_fill, K_NONE, '0, 0, 0, 1, 6'd18, 0, 0, '1);
      poison_tag[32] = 1'b1;
      mirror_next(2'd0, 0, 0);
      start(6'd32, G_DATA, 6'd6, 8'h4e, a_fetch, K_NONE, '0, 0, 0, 1, 6'd19, 1, 0, '1);
      mirror_next(2'd1, 1, 0);
      start(6'd33, G_OWN, 6'd7, 8'h4f, a_held, K_NONE, '0, 0, 0, 1, 6'd20, 1, 0, '1);
      mirror_clear();
      expect_rec(REC_FETCH, 7'd32, a_fetch, 4'd2, 6'd0, rec_at);
      expect_rec(REC_GRANT, 7'd33, a_held, 4'd2, 6'd7, rec_at);
      // A fourth read is poisoned while no recovery line can be had
      buf_gnt_ok = 1'b0;
      poison_tag[34] = 1'b1;
      mirror_next(2'd0, 0, 0);
      start(6'd34, G_DATA, 6'd8, 8'h50, a_waiting, K_NONE, '0, 0, 0, 1, 6'd21, 1, 0, '1);
      mirror_clear();
      waited = 0;
      while (!buf_req) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("no recovery line asked for");
      end
      expect_quiet(5);
      if (!rec_owed) fail("records still owed but not reported");
      abort_mirror();
      buf_gnt_line = 6'd51;
      buf_gnt_ok = 1'b1;
      got_fill = 0;
      got_fetch = 0;
      got_held = 0;
      got_waiting = 0;
      waited = 0;
      while (got_fill + got_fetch + got_held + got_waiting < 4) begin
        dat_msg_t msg;
        @(negedge clk);
        if (++waited > WAIT_LIMIT) fail("grants missing after the abort");
        if (dat_log.size() > 0) begin
          msg = dat_log.pop_front();
          if (msg.hdr[DAT_MIRRORED_LSB]) fail("grant after the abort marked mirrored");
          case (msg.hdr[DAT_XID_LSB+:XID_W])
            7'd31: begin
              got_fill++;
              if (msg.buf_line != 6'd18) fail("aborted fill granted from the wrong line");
            end
            7'd32: begin
              got_fetch++;
              if (msg.buf_line != 6'd50) fail("aborted fetch granted from the wrong line");
            end
            7'd33: got_held++;
            7'd34: begin
              got_waiting++;
              if (msg.buf_line != 6'd51) fail("recovery that had no line granted from the wrong line");
            end
            default: fail("grant from an unexpected tracker");
          endcase
        end
      end
      if (rd_q_log.size() != 3) fail("abort did not turn the fill and the fetches into home reads");
      rd_q_log.delete();
      rd_q_buf_log.delete();
      // Both failed recoveries forward their poison, in either order, logged once the lines
      // have left
      idle(5 + SENT_LATENCY);
      if (err_log.size() != 2 || err_code(err_log[0]) != ERR_POISON_FORWARDED ||
          err_code(err_log[1]) != ERR_POISON_FORWARDED ||
          (err_id(err_log[0]) + err_id(err_log[1])) != 8'd66 || err_id(err_log[0]) == err_id(err_log[1]))
        fail("poison not forwarded once by each failed recovery");
      err_log.delete();
      if (wait_done_line[51] != 1) fail("DAT-in wait of a line taken after the abort not released");
      poison_tag[32] = 1'b0;
      poison_tag[34] = 1'b0;
      buf_gnt_line = 6'd50;
      if (rec_owed) fail("records reported owed after the abort");
      send_rsp(RSP_COMP_ACK, 6'd5, 7'd31, 0);
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd32, 0);
      send_rsp(RSP_COMP_ACK, 6'd7, 7'd33, 0);
      send_rsp(RSP_COMP_ACK, 6'd8, 7'd34, 0);
      expect_done(6'd31, 1);
      expect_done(6'd32, 1);
      expect_done(6'd33, 1);
      expect_done(6'd34, 1);
      expect_no_rec(5);
      // A FillFail that arrives after the abort names no waiting tracker
      send_rsp(RSP_FILL_FAIL, PARTNER_NODE, 7'd31, 0);
      expect_err(ERR_RSP_UNEXPECTED, 8'd31);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Fills at an abort

  task automatic fill_start(input logic [TRK_W-1:0] id, input logic [NODE_W-1:0] requester,
                            input logic [TXN_W-1:0] txn, input logic [ADDR_W-1:0] a,
                            input logic [DBUF_W-1:0] buf_line);
    begin
      mirror_next(2'd1, 0, 1);
      start(id, G_DATA, requester, txn, a, K_NONE, '0, 0, 0, 1, buf_line, 0, 0, '1);
      mirror_clear();
    end
  endtask

  // The mirror sender reports a Fill leaving, optionally in the cycle of the abort pulse
  task automatic fill_leaves(input logic [XID_W-1:0] xid, input logic with_abort);
    begin
      @(negedge clk);
      fill_sent_valid = 1'b1;
      fill_sent_xid = xid;
      mirror_abort = with_abort;
      @(negedge clk);
      fill_sent_valid = 1'b0;
      mirror_abort = 1'b0;
    end
  endtask

  task automatic end_fill_wait;
    begin
      @(negedge clk);
      fill_wait_end = 1'b1;
      @(negedge clk);
      fill_wait_end = 1'b0;
    end
  endtask

  // Home read and DataAck of an aborted Fill, unmarked as it would be after the abort. A
  // DataAck marked forwarded closes nothing at egress.
  task automatic expect_fill_read(input logic [TRK_W-1:0] id, input logic [NODE_W-1:0] requester,
                                  input logic [TXN_W-1:0] txn, input logic [ADDR_W-1:0] a,
                                  input logic [DBUF_W-1:0] buf_line, input logic closes);
    begin
      wait_dat();
      if (dat_log[0].fwd == closes)
        fail(closes ? "DataAck of a Fill that never left closes nothing" :
                      "DataAck after a Fill that had left closes the request again");
      expect_dat(DAT_DATA_ACK, GRANT_S, requester, txn, XID_W'(id), a, buf_line);
      if (rd_q_log.size() != 1 || rd_q_log[0] != MEM_TAG_W'(id) || rd_q_buf_log[0] != buf_line)
        fail("aborted Fill did not read home memory once into its line");
      void'(rd_q_log.pop_front());
      void'(rd_q_buf_log.pop_front());
    end
  endtask

  // A Fill that had left is served by the partner after the abort: CompAck ends it and we send
  // nothing, even when the wait ends later
  task automatic case_abort_fill_served;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(65);
      fill_start(6'd35, 6'd5, 8'h60, a, 6'd22);
      fill_leaves(7'd35, 0);
      abort_mirror();
      expect_quiet(40);
      if (rd_q_log.size() != 0) fail("memory read for a Fill that had left");
      send_rsp(RSP_COMP_ACK, 6'd5, 7'd35, 0);
      expect_done(6'd35, 1);
      expect_freed(6'd22, 1);
      end_fill_wait();
      expect_quiet(20);
      if (rd_q_log.size() != 0) fail("memory read after the fill wait of a finished Fill");
    end
  endtask

  // A FillFail after the abort is taken without logging: home read, DataAck closing nothing,
  // and the CompAck ends the transaction
  task automatic case_abort_fill_fail;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(66);
      fill_start(6'd36, 6'd6, 8'h61, a, 6'd23);
      fill_leaves(7'd36, 0);
      abort_mirror();
      expect_quiet(20);
      send_rsp(RSP_FILL_FAIL, PARTNER_NODE, 7'd36, 0);
      expect_fill_read(6'd36, 6'd6, 8'h61, a, 6'd23, 0);
      expect_not_done(6'd36, 0, 10);
      end_fill_wait();
      expect_quiet(10);
      send_rsp(RSP_COMP_ACK, 6'd6, 7'd36, 0);
      expect_done(6'd36, 1);
      expect_freed(6'd23, 1);
      if (err_log.size() != 0) fail("FillFail of a waiting Fill logged");
    end
  endtask

  // The end of the fill wait turns the Fill into a home read. The report of the Fill leaving
  // may come in the cycle of the abort pulse, and a Fill allocated after the abort does not
  // take the wait's end.
  task automatic case_abort_fill_wait;
    logic [ADDR_W-1:0] a;
    logic [ADDR_W-1:0] a_later;
    begin
      a = line_addr(67);
      a_later = line_addr(68);
      fill_start(6'd37, 6'd7, 8'h62, a, 6'd24);
      fill_leaves(7'd37, 1);
      expect_quiet(50);
      if (rd_q_log.size() != 0) fail("memory read before the fill wait ended");
      fill_start(6'd38, 6'd8, 8'h63, a_later, 6'd25);
      fill_leaves(7'd38, 0);
      end_fill_wait();
      expect_fill_read(6'd37, 6'd7, 8'h62, a, 6'd24, 0);
      send_rsp(RSP_COMP_ACK, 6'd7, 7'd37, 0);
      expect_done(6'd37, 1);
      expect_freed(6'd24, 1);
      expect_quiet(10);
      if (rd_q_log.size() != 0) fail("fill wait ended a Fill allocated after the abort");
      send_rsp(RSP_COMP_ACK, 6'd8, 7'd38, 0);
      expect_not_done(6'd38, 0, 10);
      retire(7'd38);
      expect_done(6'd38, 1);
      expect_freed(6'd25, 1);
    end
  endtask

  // A Fill still queued at the abort is a home read at once, and its DataAck closes the request.
  // A later FillFail naming it is unexpected.
  task automatic case_abort_fill_unsent;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(69);
      fill_start(6'd39, 6'd9, 8'h64, a, 6'd26);
      expect_quiet(5);
      abort_mirror();
      expect_fill_read(6'd39, 6'd9, 8'h64, a, 6'd26, 1);
      send_rsp(RSP_COMP_ACK, 6'd9, 7'd39, 0);
      expect_done(6'd39, 1);
      expect_freed(6'd26, 1);
      send_rsp(RSP_FILL_FAIL, PARTNER_NODE, 7'd39, 0);
      expect_err(ERR_RSP_UNEXPECTED, 8'd39);
      end_fill_wait();
      expect_quiet(10);
    end
  endtask

  // A second abort while the Fill waits keeps it waiting, and only the wait's end reads
  task automatic case_abort_fill_twice;
    logic [ADDR_W-1:0] a;
    begin
      a = line_addr(70);
      fill_start(6'd40, 6'd10, 8'h65, a, 6'd27);
      fill_leaves(7'd40, 0);
      abort_mirror();
      expect_quiet(20);
      abort_mirror();
      expect_quiet(20);
      if (rd_q_log.size() != 0) fail("second abort turned a Fill that had left into a home read");
      end_fill_wait();
      expect_fill_read(6'd40, 6'd10, 8'h65, a, 6'd27, 0);
      send_rsp(RSP_COMP_ACK, 6'd10, 7'd40, 0);
      expect_done(6'd40, 1);
      expect_freed(6'd27, 1);
    end
  endtask

  // Eviction of an owned mirrored line: mirrored snoop, open until its OwnerSnoop retires
  task automatic case_mirror_evict;
    int waited;
    begin
      @(negedge clk);
      evict_alloc = 1'b1;
      evict_line = line_addr(54) >> LINE_OFS_W;
      evict_state = SF_EXCL;
      evict_sharers = 32'h0000_0040;
      evict_mirrored = 1'b1;
      evict_rec = 1'b1;
      @(negedge clk);
      evict_alloc = 1'b0;
      evict_mirrored = 1'b0;
      evict_rec = 1'b0;
      snp_mirrored_expect = 1'b1;
      expect_snp(SNP_INV, 32'h0000_0040, 7'd64, line_addr(54));
      snp_mirrored_expect = 1'b0;
      send_dat(DAT_INV_WB, 6'd6, 7'd64, 1, 6'd0);
      idle(10);
      if (evict_done_count[0] != 0) fail("eviction completed before its OwnerSnoop retired");
      retire(7'd64);
      idle(3);
      if (evict_done_count[0] != 1 || evict_active[0]) fail("eviction did not complete on retirement");

      // Dirty owner: the write goes out at once, the entry still waits for the record
      @(negedge clk);
      evict_alloc = 1'b1;
      evict_line = line_addr(55) >> LINE_OFS_W;
      evict_state = SF_EXCL;
      evict_sharers = 32'h0000_0080;
      evict_mirrored = 1'b1;
      evict_rec = 1'b1;
      @(negedge clk);
      evict_alloc = 1'b0;
      evict_mirrored = 1'b0;
      evict_rec = 1'b0;
      snp_mirrored_expect = 1'b1;
      expect_snp(SNP_INV, 32'h0000_0080, 7'd64, line_addr(55));
      snp_mirrored_expect = 1'b0;
      send_dat(DAT_INV_WB, 6'd7, 7'd64, 0, dbuf_line);
      expect_write(line_addr(55), dbuf_line, 8'd64, 1);
      idle(10);
      if (evict_done_count[0] != 1) fail("dirty eviction completed before its OwnerSnoop retired");
      abort_mirror();
      idle(3);
      if (evict_done_count[0] != 2 || evict_active[0]) fail("abort did not end the eviction's wait");
      if (wr_log.size() != 0) fail("eviction wrote its line twice");
    end
  endtask

  // Random mirrored traffic: the mirror sender model retires records in stream order after a
  // random delay, answers Fills and Fetches at random, and every tracker must complete only
  // after its last record is retired
  localparam int K_MEM_READ = 0;
  localparam int K_FILL = 1;
  localparam int K_OWN_EARLY = 2;
  localparam int K_OWN_HELD = 3;
  localparam int K_UPGRADE = 4;

  bit pool_mode = 1'b0;
  bit pool_used[DBUF_LINES];

  always @(posedge clk) begin
    if (rst_n && pool_mode) begin
      if (buf_gnt) pool_used[buf_gnt_line] = 1'b1;
      for (int l = 40; l < DBUF_LINES; l++) if (trk_free[l]) pool_used[l] = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (pool_mode) begin
      for (int l = DBUF_LINES - 1; l >= 40; l--) if (!pool_used[l]) buf_gnt_line = DBUF_W'(l);
    end
  end

  task automatic case_mirror_random(input int rounds);
    int kind[TRACKERS];
    int owed[TRACKERS];
    int seen_done[TRACKERS];
    bit fill_fails[TRACKERS];
    bit fetch_fails[TRACKERS];
    int retire_due[$];
    logic [XID_W-1:0] retire_q[$];
    int fill_due[$];
    int fill_id[$];
    int recoveries;
    int forwards;
    pool_mode = 1'b1;
    for (int l = 0; l < DBUF_LINES; l++) pool_used[l] = 1'b0;
    for (int t = 0; t < TRACKERS; t++) seen_done[t] = done_count[t];
    for (int r = 0; r < rounds; r++) begin
      int n;
      int finished;
      int waited;
      n = 1 + ($urandom % 24);
      recoveries = 0;
      forwards = 0;
      for (int k = 0; k < n; k++) begin
        logic [AGENTS-1:0] vec;
        logic [1:0] count;
        kind[k] = $urandom % 5;
        owed[k] = 0;
        fill_fails[k] = ($urandom % 3) == 0;
        fetch_fails[k] = ($urandom % 3) == 0;
        poison_tag[k] = ($urandom % 3) == 0;
        vec = (32'h1 << (8 + ($urandom % 8))) | (32'h1 << (16 + ($urandom % 8)));
        case (kind[k])
          K_MEM_READ: begin
            mirror_next(2'd0, 0, 0);
            start(TRK_W'(k), G_DATA, NODE_W'(k % 8), TXN_W'(r), line_addr(200 + k), K_NONE, '0,
                  0, 0, 1, DBUF_W'(k), 1, 0, '1);
          end
          K_FILL: begin
            mirror_next(2'd1, 0, 1);
            start(TRK_W'(k), G_DATA, NODE_W'(k % 8), TXN_W'(r), line_addr(200 + k), K_NONE, '0,
                  0, 0, 1, DBUF_W'(k), 0, 0, '1);
            fill_due.push_back(cycle + 5 + ($urandom % 30));
            fill_id.push_back(k);
          end
          K_OWN_EARLY: begin
            mirror_next(2'd1, 0, 0);
            start(TRK_W'(k), G_OWN, NODE_W'(k % 8), TXN_W'(r), line_addr(200 + k), K_NONE, '0,
                  0, 0, 1, DBUF_W'(k), 1, 0, '1);
          end
          K_OWN_HELD: begin
            mirror_next(2'd1, 1, 0);
            start(TRK_W'(k), G_OWN, NODE_W'(k % 8), TXN_W'(r), line_addr(200 + k), K_INV, vec,
                  0, 0, 1, DBUF_W'(k), 1, 0, '1);
          end
          default: begin
            mirror_next(2'd2, 0, 0);
            start(TRK_W'(k), G_UPGRADE, NODE_W'(k % 8), TXN_W'(r), line_addr(200 + k), K_NONE,
                  '0, 0, 0, 0, DBUF_W'(k), 0, 0, '1);
          end
        endcase
        count = next_rec_count;
        for (int c = 0; c < count; c++) begin
          retire_q.push_back(XID_W'(k));
          retire_due.push_back(cycle + 10 + ($urandom % 40));
          owed[k]++;
        end
      end
      mirror_clear();
      fork
        begin
          repeat (300) begin
            @(negedge clk);
            egr_dat_ok = ($urandom % 3) != 0;
            rec_ok = ($urandom % 3) != 0;
            buf_gnt_ok = ($urandom % 2) != 0;
          end
          egr_dat_ok = 1'b1;
          rec_ok = 1'b1;
          buf_gnt_ok = 1'b1;
        end
      join_none

      finished = 0;
      waited = 0;
      while (finished < n) begin
        @(negedge clk);
        if (++waited > 20 * WAIT_LIMIT) fail("mirrored random round stuck");
        for (int k = 0; k < n; k++) begin
          if (done_count[k] != seen_done[k]) begin
            if (owed[k] != 0) fail($sformatf("tracker %0d completed with %0d records unretired", k, owed[k]));
            seen_done[k] = done_count[k];
            finished++;
          end
        end
        if (snp_log.size() > 0) begin
          logic [SNP_W-1:0] flit;
          flit = snp_log.pop_front();
          if (!flit[SNP_MIRRORED_LSB]) fail("snoop of a mirrored tracker not marked");
          for (int b = 0; b < AGENTS; b++) begin
            if (flit[SNP_VEC_LSB+b]) send_rsp(RSP_INV_ACK, NODE_W'(b), flit[SNP_XID_LSB+:XID_W], 0);
          end
        end
        if (rec_log.size() > 0) begin
          rec_msg_t msg;
          logic [XID_W-1:0] x;
          msg = rec_log.pop_front();
          x = msg.flit[SNP_XID_LSB+:XID_W];
          retire_q.push_back(x);
          retire_due.push_back(cycle + 5 + ($urandom % 40));
          owed[x]++;
          if (msg.flit[SNP_OPC_LSB+:SNP_OPC_W] == REC_FETCH) begin
            if (fetch_fails[x]) begin
              send_rsp(RSP_FILL_FAIL, PARTNER_NODE, x, 0);
              forwards++;
            end else begin
              @(negedge clk);
              lookup_xid = x;
              lookup_opcode = DAT_RECOVERY_DATA;
              @(posedge clk);
              if (!ing_buf_ok) fail("recovery data refused");
              send_dat(DAT_RECOVERY_DATA, PARTNER_NODE, x, 0, ing_buf);
              recoveries++;
            end
          end else if (msg.flit[SNP_OPC_LSB+:SNP_OPC_W] == REC_GRANT) begin
            if (kind[x] != K_OWN_EARLY && kind[x] != K_OWN_HELD) fail("Grant record from a tracker that grants no ownership");
          end else begin
            fail("unexpected record kind");
          end
        end
        if (fill_due.size() > 0 && fill_due[0] <= cycle) begin
          int k;
          void'(fill_due.pop_front());
          k = fill_id.pop_front();
          if (fill_fails[k]) begin
            send_rsp(RSP_FILL_FAIL, PARTNER_NODE, XID_W'(k), 0);
            if (poison_tag[k]) forwards++;
          end else begin
            send_rsp(RSP_COMP_ACK, NODE_W'(k % 8), XID_W'(k), 0);
          end
        end
        if (retire_q.size() > 0 && retire_due[0] <= cycle) begin
          logic [XID_W-1:0] x;
          void'(retire_due.pop_front());
          x = retire_q.pop_front();
          retire(x);
          owed[x]--;
        end
        if (dat_log.size() > 0) begin
          dat_msg_t msg;
          logic [XID_W-1:0] x;
          msg = dat_log.pop_front();
          x = msg.hdr[DAT_XID_LSB+:XID_W];
          if (!msg.hdr[DAT_MIRRORED_LSB]) fail("grant of a mirrored tracker not marked");
          if (kind[x] == K_FILL && !fill_fails[x]) fail("home grant for a fill that did not fail");
          send_rsp(RSP_COMP_ACK, msg.hdr[DAT_TGT_LSB+:NODE_W], x, 0);
        end
        if (rsp_log.size() > 0) begin
          logic [RSP_W-1:0] flit;
          flit = rsp_log.pop_front();
          if (flit[RSP_OPC_LSB+:RSP_OPC_W] != RSP_UPGRADE_ACK) fail("unexpected RSP");
          send_rsp(RSP_COMP_ACK, flit[RSP_TGT_LSB+:NODE_W], flit[RSP_XID_LSB+:XID_W], 0);
        end
      end
      idle(20);
      $display("mirrored round %0d: %0d trackers, %0d recoveries, %0d forwarded", r, n, recoveries,
               forwards);
      if (rec_owed) fail("records reported owed after the round");
      if (open_trackers != 0) fail("open tracker count not zero after the round");
      for (int k = 0; k < n; k++) poison_tag[k] = 1'b0;
      // Every recovered line is written home, and every failed repair forwards its poison
      if (wr_log.size() != recoveries)
        fail($sformatf("%0d memory writes for %0d recoveries", wr_log.size(), recoveries));
      wr_log.delete();
      rd_q_log.delete();
      rd_q_buf_log.delete();
      for (int e = 0; e < forwards; e++) expect_err(ERR_POISON_FORWARDED, err_id(err_log[0]));
      if (err_log.size() != 0) fail("error events beyond the forwarded poison");
    end
    pool_mode = 1'b0;
    buf_gnt_line = 6'd50;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main

  initial begin
    string test_kind;
    int seed;
    if (!$value$plusargs("test=%s", test_kind)) test_kind = "directed";
    if (!$value$plusargs("name=%s", test_name)) test_name = test_kind;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int t = 0; t < TRACKERS; t++) done_count[t] = 0;
    for (int l = 0; l < DBUF_LINES; l++) begin
      free_count_line[l] = 0;
      wait_done_line[l]  = 0;
      evict_free_line[l] = 0;
    end
    for (int e = 0; e < EVICT_ENTRIES; e++) evict_done_count[e] = 0;
    for (int t = 0; t < TRACKERS; t++) begin
      wr_done_count[t] = 0;
      rd_done_count[t] = 0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (free_count != TRACKERS || !next_free_valid) fail("trackers not all free after reset");

    case (test_kind)
      "directed": begin
        case_rdshared_unowned();
        case_rdown_shared();
        case_rdshared_dirty_owner();
        case_rdown_dirty_owner();
        case_owner_clean_reads_memory();
        case_victim_crossing();
        case_requester_owner_victim();
        case_upgrade();
        case_rdio();
        case_wrio();
        case_wrio_dirty_owner();
        case_tainted();
        case_parked_victim();
        case_victim_write_queue();
      end
      "errors": begin
        case_reservation();
        case_timeout_and_poison();
        case_unexpected_rsp();
      end
      "rsv_grant_wait": case_rsv_grant_wait();
      "poison_owner": case_poison_owner();
      "eviction": case_eviction();
      "answer_acks": case_answer_acks(0);
      "answer_comp_ack": case_answer_acks(1);
      "answer_owner_data": case_answer_owner_data();
      "answer_io_data": case_answer_io_data();
      "evict_answers": case_evict_answers();
      "evict_idle_ack": case_evict_idle_ack();
      "second_answer": begin
        case_second_answer_dgd();
        case_second_answer_same_cycle();
        case_second_answer_fwd();
        case_ack_to_other_id();
      end
      "evict_second_answer": case_evict_second_answer();
      "ended_wb": begin
        case_ended_wb_dgd();
        case_ended_wb_other();
      end
      "ended_wb_fwd": case_ended_wb_fwd();
      "ended_wb_evict": case_ended_wb_evict();
      "wait_release": case_wait_release();
      "wrio_victim": begin
        wrio_victim_case(6'd16, line_addr(21), 5'd23, 6'd34, 6'd45, 1);
        wrio_victim_case(6'd17, line_addr(22), 5'd24, 6'd35, 6'd46, 0);
        case_wrio_clean_victim();
      end
      "amo": begin
        case_amo_unowned();
        case_amo_shared();
        case_amo_owner_dirty();
        case_amo_owner_clean();
        case_amo_from_owner_victim();
        case_amo_poison();
        case_amo_all_ops();
      end
      "fwd": begin
        case_fwd_dgd_dirty();
        case_fwd_inv_comp_ack_first();
        case_fwd_inv_mirrored_dirty();
        case_fwd_victim_sent();
        case_fwd_owner_lost();
      end
      "random": case_random(6);
      "vwr_read_order": case_vwr_read_order();
      "mirror_grant": begin
        case_mirror_rdown_early();
        case_mirror_early_wait();
        case_mirror_rdown_held();
        case_mirror_upgrade_sole();
        case_mirror_owner_dirty();
        case_mirror_rdshared_memory();
      end
      "mirror_fill": begin
        case_mirror_fill();
        case_mirror_fill_fail();
        case_mirror_fill_closed();
      end
      "mirror_fetch": begin
        case_mirror_fetch();
        case_mirror_fetch_rdown();
        case_mirror_fetch_fail();
      end
      "mirror_wrio": case_mirror_wrio();
      "mirror_tainted_rdio": case_mirror_tainted_rdio();
      "mirror_tainted_rdshared": case_mirror_tainted_rdshared();
      "mirror_amo": begin
        case_mirror_amo();
        case_mirror_amo_poison();
        case_mirror_amo_fetch();
        case_mirror_fwd();
      end
      "mirror_abort": case_mirror_abort();
      "mirror_abort_fill": begin
        case_abort_fill_served();
        case_abort_fill_fail();
        case_abort_fill_wait();
        case_abort_fill_unsent();
        case_abort_fill_twice();
      end
      "mirror_evict": case_mirror_evict();
      "mirror_random": case_mirror_random(8);
      default: fail({"unknown test ", test_kind});
    endcase

    idle(10);
    if (err_log.size() != 0)
      fail($sformatf("unexpected error event code %0d", err_code(err_log[0])));
    if (dat_log.size() != 0 || rsp_log.size() != 0) fail("messages left unchecked");
    if (wr_log.size() != 0) fail("memory writes left unchecked");
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
