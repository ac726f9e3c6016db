// Mirror receiver. Records from the partner home are checked for sequence, queued in the 32-entry
// stream queue and taken in order by the ordering engine, which also checks arriving victims
// against the shadow directory. Each job reads its shadow row, corrects and compares it, searches
// the descriptor pool and then acts: it writes the row, takes a copy for its memory write, or hands
// a Fill or Fetch to a read slot. Records retire in order and go back as MirrorAck credits. Once
// Handover retires the receiver is promoted: it starts no more jobs and drops records and copies.

module sch_min (
    clk,
    rst_n,
    strap_slice_id,
    strap_partner_id,
    ing_min_snp_valid,
    ing_min_snp_flit,
    min_ing_snp_ready,
    ing_min_dat_valid,
    ing_min_dat_flit,
    min_ing_dat_ready,
    min_egr_rsp_valid,
    min_egr_rsp_flit,
    egr_min_rsp_ready,
    min_egr_dat_valid,
    min_egr_dat_flit,
    egr_min_dat_ready,
    min_mem_rd_valid,
    mem_min_rd_ready,
    min_mem_rd_line_addr,
    min_mem_rd_mirror,
    min_mem_rd_buf,
    min_mem_rd_tag,
    min_mem_rd_class,
    mem_min_rd_done,
    mem_min_rd_tag,
    mem_min_rd_buf,
    mem_min_rd_poisoned,
    min_mem_wr_valid,
    mem_min_wr_ready,
    min_mem_wr_line_addr,
    min_mem_wr_mirror,
    min_mem_wr_buf,
    min_mem_wr_tag,
    min_mem_wr_class,
    min_mem_wr_strb,
    min_mem_wr_poison,
    min_mem_wr_free,
    mem_min_wr_done,
    mem_min_wr_tag,
    mem_min_wr_error,
    mem_min_free,
    mem_min_pool_wr_valid,
    mem_min_pool_wr_line,
    mem_min_pool_wr_beat,
    mem_min_pool_wr_data,
    mem_min_pool_wr_poison,
    mem_min_pool_rd_valid,
    mem_min_pool_rd_line,
    mem_min_pool_rd_beat,
    min_mem_pool_rd_ready,
    min_mem_pool_rd_data,
    min_mem_pool_rd_poison,
    min_init_done,
    min_ras_err_valid,
    min_ras_err_event,
    min_ras_promoted
);
  `include "sch_params.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"
  `include "sch_msg.vh"
  `include "sch_min.vh"
  parameter SF_SETS = 2048;

  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = LINE_ADDR_W - SET_W;
  localparam ENTRY_W = SHD_TAG_LSB + TAG_W;
  localparam STREAM_CNT_W = MIN_STREAM_W + 1;
  localparam ACK_W = 7;
  localparam OWNED_W = SET_W + WAY_W + 1;

  // Engine states
  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_DECODE = 2'd1;
  localparam [ST_W-1:0] ST_PICK = 2'd2;
  localparam [ST_W-1:0] ST_ACT = 2'd3;

  input clk;
  input rst_n;
  input [SLICE_W-1:0] strap_slice_id;
  input [SLICE_W-1:0] strap_partner_id;

  // Records. The snoop fields of the flit are zero in a record and the owner is an agent.
  input ing_min_snp_valid;
  // verilator lint_off UNUSEDSIGNAL
  input [SNP_W-1:0] ing_min_snp_flit;
  // verilator lint_on UNUSEDSIGNAL
  output min_ing_snp_ready;

  // Writeback copies and HomeData
  input ing_min_dat_valid;
  input [DAT_W-1:0] ing_min_dat_flit;
  output min_ing_dat_ready;

  // MirrorAck and FillFail
  output reg min_egr_rsp_valid;
  output reg [RSP_W-1:0] min_egr_rsp_flit;
  input egr_min_rsp_ready;

  // FillData and RecoveryData
  output min_egr_dat_valid;
  output [DAT_W-1:0] min_egr_dat_flit;
  input egr_min_dat_ready;

  // Memory reads
  output min_mem_rd_valid;
  input mem_min_rd_ready;
  output [LINE_ADDR_W-1:0] min_mem_rd_line_addr;
  output min_mem_rd_mirror;
  output [DBUF_W-1:0] min_mem_rd_buf;
  output [MEM_TAG_W-1:0] min_mem_rd_tag;
  output [MEM_CLASS_W-1:0] min_mem_rd_class;
  input mem_min_rd_done;
  // Completions are matched by pool line, and write completion is seen as the line's release
  // verilator lint_off UNUSEDSIGNAL
  input [MEM_TAG_W-1:0] mem_min_rd_tag;
  input mem_min_wr_done;
  input [MEM_TAG_W-1:0] mem_min_wr_tag;
  input mem_min_wr_error;
  // verilator lint_on UNUSEDSIGNAL
  input [DBUF_W-1:0] mem_min_rd_buf;
  input mem_min_rd_poisoned;

  // Memory writes
  output min_mem_wr_valid;
  input mem_min_wr_ready;
  output [LINE_ADDR_W-1:0] min_mem_wr_line_addr;
  output min_mem_wr_mirror;
  output [DBUF_W-1:0] min_mem_wr_buf;
  output [MEM_TAG_W-1:0] min_mem_wr_tag;
  output [MEM_CLASS_W-1:0] min_mem_wr_class;
  output [MASK_W-1:0] min_mem_wr_strb;
  output min_mem_wr_poison;
  output min_mem_wr_free;
  input [DBUF_LINES-1:0] mem_min_free;

  // Data pool ports of the memory master
  input mem_min_pool_wr_valid;
  input [DBUF_W-1:0] mem_min_pool_wr_line;
  input [BEAT_W-1:0] mem_min_pool_wr_beat;
  input [DATA_W-1:0] mem_min_pool_wr_data;
  input mem_min_pool_wr_poison;
  input mem_min_pool_rd_valid;
  input [DBUF_W-1:0] mem_min_pool_rd_line;
  input [BEAT_W-1:0] mem_min_pool_rd_beat;
  output min_mem_pool_rd_ready;
  output [DATA_W-1:0] min_mem_pool_rd_data;
  output min_mem_pool_rd_poison;

  // Status and events
  output min_init_done;
  output reg min_ras_err_valid;
  output reg [ERR_EVENT_W-1:0] min_ras_err_event;
  output min_ras_promoted;

  wire [NODE_W-1:0] own_node = SLICE_NODE_BASE[NODE_W-1:0] + {{(NODE_W - SLICE_W) {1'b0}}, strap_slice_id};
  wire [NODE_W-1:0] partner_node = SLICE_NODE_BASE[NODE_W-1:0] +
      {{(NODE_W - SLICE_W) {1'b0}}, strap_partner_id};

  reg [ST_W-1:0] state_q;
  wire retire;
  wire eng_err_go;
  wire shd_init_done;
  wire shd_walking;
  assign min_init_done = shd_init_done;

  // ---------------------------------------------------------------------
  // Sequence check and stream queue

  wire [SNP_OPC_W-1:0] snp_opc = ing_min_snp_flit[SNP_OPC_LSB+:SNP_OPC_W];
  wire [NODE_W-1:0] snp_src = ing_min_snp_flit[SNP_SRC_LSB+:NODE_W];
  wire [SEQ_W-1:0] snp_seq = ing_min_snp_flit[SNP_SEQ_LSB+:SEQ_W];
  wire [ADDR_W-1:0] snp_addr = ing_min_snp_flit[SNP_ADDR_LSB+:ADDR_W];
  wire [REC_W-1:0] snp_rec = {
    ing_min_snp_flit[SNP_REC_TXN_LSB+:TXN_W],
    ing_min_snp_flit[SNP_REC_NODE_LSB+:NODE_W],
    ing_min_snp_flit[SNP_REC_WAY_LSB+:WAY_W],
    ing_min_snp_flit[SNP_REC_SET_LSB+:SF_SET_W_MAX],
    ing_min_snp_flit[SNP_REC_OWNER_LSB+:AGENT_W],
    snp_addr[ADDR_W-1:LINE_OFS_W],
    ing_min_snp_flit[SNP_XID_LSB+:XID_W],
    snp_opc
  };

  reg [SEQ_W-1:0] expect_q;
  reg stop_pend_q;
  reg walk_pend_q;
  reg stopped_q;
  reg [ACK_W-1:0] credit_q;
  reg hand_in_q;
  reg hand_acted_q;
  reg promoted_q;
  reg [STREAM_CNT_W-1:0] stream_count;
  reg [STREAM_CNT_W-1:0] unproc_count;
  wire stream_full = (stream_count == MIN_STREAM_QUEUE[STREAM_CNT_W-1:0]);

  // While Stop waits to retire and the walk after it runs, no record is taken
  wire snp_open = shd_init_done && !shd_walking && !walk_pend_q && !stop_pend_q &&
      !credit_q[ACK_W-1];
  // Nothing is taken after Handover, so later records are logged and dropped
  wire seq_ok = (snp_seq == expect_q) && !hand_in_q;
  wire snp_err_req = ing_min_snp_valid && snp_open && !seq_ok;
  wire snp_err_go = snp_err_req && !eng_err_go;
  wire snp_push = ing_min_snp_valid && snp_open && seq_ok && !stream_full;
  assign min_ing_snp_ready = snp_open && (seq_ok ? !stream_full : !eng_err_go);

  // Stream queue: records from the oldest to proc_q are done with or in a read slot, the rest
  // wait for the engine. Each record retires when it and every one before it are done.
  reg [REC_W-1:0] stream_q[0:MIN_STREAM_QUEUE-1];
  reg [MIN_STREAM_QUEUE-1:0] done_q;
  reg [MIN_STREAM_W-1:0] oldest_q;
  reg [MIN_STREAM_W-1:0] proc_q;
  reg [MIN_STREAM_W-1:0] tail_q;
  wire proc_step;
  wire mark_done;
  wire rd_done_valid;
  wire [MIN_STREAM_W-1:0] rd_done_index;
  assign retire = (stream_count != unproc_count) && done_q[oldest_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q <= {MIN_STREAM_W{1'b0}};
      proc_q <= {MIN_STREAM_W{1'b0}};
      tail_q <= {MIN_STREAM_W{1'b0}};
      stream_count <= {STREAM_CNT_W{1'b0}};
      unproc_count <= {STREAM_CNT_W{1'b0}};
      done_q <= {MIN_STREAM_QUEUE{1'b0}};
    end else begin
      if (snp_push) begin
        tail_q <= tail_q + 1'b1;
        done_q[tail_q] <= 1'b0;
      end
      if (proc_step) begin
        proc_q <= proc_q + 1'b1;
      end
      if (mark_done) begin
        done_q[proc_q] <= 1'b1;
      end
      if (rd_done_valid) begin
        done_q[rd_done_index] <= 1'b1;
      end
      if (retire) begin
        oldest_q <= oldest_q + 1'b1;
      end
      stream_count <= stream_count + {{(STREAM_CNT_W - 1) {1'b0}}, snp_push} -
          {{(STREAM_CNT_W - 1) {1'b0}}, retire};
      unproc_count <= unproc_count + {{(STREAM_CNT_W - 1) {1'b0}}, snp_push} -
          {{(STREAM_CNT_W - 1) {1'b0}}, proc_step};
    end
  end

  always @(posedge clk) begin
    if (snp_push) begin
      stream_q[tail_q] <= snp_rec;
    end
  end

  // The set field is stored at full width and read at this build's width
  // verilator lint_off UNUSEDSIGNAL
  wire [REC_W-1:0] head = stream_q[proc_q];
  wire [REC_W-1:0] oldest = stream_q[oldest_q];
  // verilator lint_on UNUSEDSIGNAL
  wire [SNP_OPC_W-1:0] head_opc = head[REC_OPC_LSB+:SNP_OPC_W];
  wire [LINE_ADDR_W-1:0] head_line = head[REC_LINE_LSB+:LINE_ADDR_W];
  wire [SET_W-1:0] head_set = head[REC_SET_LSB+:SET_W];
  wire stop_retire = retire && (oldest[REC_OPC_LSB+:SNP_OPC_W] == REC_STOP);
  wire hand_retire = retire && (oldest[REC_OPC_LSB+:SNP_OPC_W] == REC_HANDOVER);

  // Stop can retire while the engine still checks a victim, so the walk starts once it is idle
  wire walk_go = walk_pend_q && (state_q == ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_pend_q <= 1'b0;
    end else if (stop_retire) begin
      walk_pend_q <= 1'b1;
    end else if (walk_go) begin
      walk_pend_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= {SEQ_W{1'b0}};
      stop_pend_q <= 1'b0;
      stopped_q <= 1'b1;
    end else if (stop_retire) begin
      expect_q <= {SEQ_W{1'b0}};
      stop_pend_q <= 1'b0;
      stopped_q <= 1'b1;
    end else if (snp_push) begin
      expect_q <= expect_q + 1'b1;
      stop_pend_q <= (snp_opc == REC_STOP);
      stopped_q <= 1'b0;
    end
  end

  // Promotion, held until reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_in_q  <= 1'b0;
      promoted_q <= 1'b0;
    end else begin
      if (snp_push && (snp_opc == REC_HANDOVER)) begin
        hand_in_q <= 1'b1;
      end
      if (hand_retire) begin
        promoted_q <= 1'b1;
      end
    end
  end

  assign min_ras_promoted = promoted_q;

  // ---------------------------------------------------------------------
  // Shadow directory and descriptor pool

  reg job_rec_q;
  reg [SNP_OPC_W-1:0] job_opc_q;
  reg [XID_W-1:0] job_xid_q;
  reg [LINE_ADDR_W-1:0] job_line_q;
  reg [AGENT_W-1:0] job_owner_q;
  reg [SET_W-1:0] job_set_q;
  reg [WAY_W-1:0] job_way_q;
  reg [NODE_W-1:0] job_node_q;
  reg [TXN_W-1:0] job_txn_q;
  reg [MIN_DESC_W-1:0] job_desc_q;
  reg [NODE_W-1:0] job_src_q;

  wire start_rec;
  wire start_chk;
  wire [SF_WAYS*ENTRY_W-1:0] shd_entries;
  wire shd_hit;
  wire [SF_WAYS-1:0] shd_hit_vec;
  wire [ENTRY_W-1:0] found;
  wire [ENTRY_W-1:0] named;
  wire shd_lost;
  wire shd_err_single;
  wire shd_err_double;
  wire [SF_WAYS-1:0] shd_lost_owned;
  wire shd_owned_err;
  wire [WAY_W-1:0] shd_err_way;
  wire shd_err_several;
  wire [TAG_W-1:0] shd_err_tag;
  reg shd_wr_valid;
  reg [SF_WAYS-1:0] shd_wr_clear;
  reg shd_wr_put;
  reg [ENTRY_W-1:0] shd_wr_entry;

  wire pool_chk_valid;
  wire [MIN_DESC_W-1:0] pool_chk_idx;
  wire [NODE_W-1:0] pool_chk_src;
  wire [LINE_ADDR_W-1:0] pool_chk_line;
  wire [LINE_ADDR_W-1:0] rd_line = start_rec ? head_line : pool_chk_line;

  sch_min_shadow #(
      .SF_SETS(SF_SETS)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .shd_init_done(shd_init_done),
      .shd_walking(shd_walking),
      .eng_shd_walk_start(walk_go),
      .eng_shd_rd_valid(start_rec || start_chk),
      .eng_shd_rd_set(start_rec ? head_set : pool_chk_line[SET_W-1:0]),
      .eng_shd_rd_tag(rd_line[LINE_ADDR_W-1:SET_W]),
      .eng_shd_rd_way(head[REC_WAY_LSB+:WAY_W]),
      .shd_eng_entries(shd_entries),
      .shd_eng_hit(shd_hit),
      .shd_eng_hit_vec(shd_hit_vec),
      .shd_eng_found(found),
      .shd_eng_named(named),
      .shd_eng_lost(shd_lost),
      .shd_eng_err_single(shd_err_single),
      .shd_eng_err_double(shd_err_double),
      .shd_eng_lost_owned(shd_lost_owned),
      .shd_eng_owned_err(shd_owned_err),
      .shd_eng_err_way(shd_err_way),
      .shd_eng_err_several(shd_err_several),
      .shd_eng_err_tag(shd_err_tag),
      .eng_shd_wr_valid(shd_wr_valid),
      .eng_shd_wr_set(job_set_q),
      .eng_shd_wr_clear(shd_wr_clear),
      .eng_shd_wr_put(shd_wr_put),
      .eng_shd_wr_way(job_way_q),
      .eng_shd_wr_entry(shd_wr_entry)
  );

  wire pool_err_valid;
  wire [ERR_EVENT_W-1:0] pool_err_event;
  reg ecc_pend_q;
  wire pool_err_ready = !eng_err_go && !snp_err_req && !ecc_pend_q;
  reg [NODE_W-1:0] key_src;
  reg [LINE_ADDR_W-1:0] key_line;
  wire own_found;
  wire [MIN_DESC_W-1:0] own_idx;
  wire [DAT_OPC_W-1:0] own_opc;
  wire home_found;
  wire [MIN_DESC_W-1:0] home_idx;
  wire line_queued;
  reg take;
  reg [MIN_DESC_W-1:0] take_idx;
  wire rd_avail;
  wire [MIN_DESC_W-1:0] rd_avail_idx;
  wire rd_alloc;
  wire rd_free;
  wire [MIN_DESC_W-1:0] rd_free_idx;
  wire data_rd;
  wire [MIN_DESC_W-1:0] data_idx;
  wire [BEAT_W-1:0] data_beat;
  wire [DATA_W-1:0] pool_data;
  wire wr_hold;
  wire slot_free;
  wire pool_event;
  wire writes_idle;

  sch_min_pool u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .ing_min_dat_valid(ing_min_dat_valid),
      .ing_min_dat_flit(ing_min_dat_flit),
      .min_ing_dat_ready(min_ing_dat_ready),
      .eng_pool_stopped(stopped_q || promoted_q),
      .eng_pool_promoted(promoted_q),
      .eng_pool_flush(stop_retire || promoted_q),
      .eng_pool_retire(retire),
      .eng_pool_idle(state_q == ST_IDLE),
      .pool_err_valid(pool_err_valid),
      .pool_err_event(pool_err_event),
      .pool_err_ready(pool_err_ready),
      .eng_pool_find(state_q == ST_PICK),
      .eng_pool_key_src(key_src),
      .eng_pool_key_line(key_line),
      .eng_pool_key_xid(job_xid_q),
      .pool_eng_own_found(own_found),
      .pool_eng_own_idx(own_idx),
      .pool_eng_own_opc(own_opc),
      .pool_eng_home_found(home_found),
      .pool_eng_home_idx(home_idx),
      .pool_eng_line_queued(line_queued),
      .eng_pool_take(take),
      .eng_pool_take_idx(take_idx),
      .pool_eng_chk_valid(pool_chk_valid),
      .pool_eng_chk_idx(pool_chk_idx),
      .pool_eng_chk_src(pool_chk_src),
      .pool_eng_chk_line(pool_chk_line),
      .eng_pool_chk_take(start_chk),
      .pool_eng_rd_avail(rd_avail),
      .pool_eng_rd_idx(rd_avail_idx),
      .eng_pool_rd_alloc(rd_alloc),
      .eng_pool_rd_free(rd_free),
      .eng_pool_rd_free_idx(rd_free_idx),
      .eng_pool_data_rd(data_rd),
      .eng_pool_data_idx(data_idx),
      .eng_pool_data_beat(data_beat),
      .pool_eng_data(pool_data),
      .pool_eng_event(pool_event),
      .pool_eng_writes_idle(writes_idle),
      .eng_pool_wr_hold(wr_hold),
      .min_mem_wr_valid(min_mem_wr_valid),
      .mem_min_wr_ready(mem_min_wr_ready),
      .min_mem_wr_line_addr(min_mem_wr_line_addr),
      .min_mem_wr_mirror(min_mem_wr_mirror),
      .min_mem_wr_buf(min_mem_wr_buf),
      .min_mem_wr_tag(min_mem_wr_tag),
      .min_mem_wr_class(min_mem_wr_class),
      .min_mem_wr_strb(min_mem_wr_strb),
      .min_mem_wr_poison(min_mem_wr_poison),
      .min_mem_wr_free(min_mem_wr_free),
      .mem_min_free(mem_min_free),
      .mem_min_pool_wr_valid(mem_min_pool_wr_valid),
      .mem_min_pool_wr_line(mem_min_pool_wr_line),
      .mem_min_pool_wr_beat(mem_min_pool_wr_beat),
      .mem_min_pool_wr_data(mem_min_pool_wr_data),
      .mem_min_pool_wr_poison(mem_min_pool_wr_poison),
      .mem_min_pool_rd_valid(mem_min_pool_rd_valid),
      .mem_min_pool_rd_line(mem_min_pool_rd_line),
      .mem_min_pool_rd_beat(mem_min_pool_rd_beat),
      .min_mem_pool_rd_ready(min_mem_pool_rd_ready),
      .min_mem_pool_rd_data(min_mem_pool_rd_data),
      .min_mem_pool_rd_poison(min_mem_pool_rd_poison)
  );

  // ---------------------------------------------------------------------
  // Job start: records and victim checks take turns

  reg rec_wait_q;
  reg last_rec_q;

  // Once Handover is done no job starts, so no copy is written after it
  wire can_start = (state_q == ST_IDLE) && shd_init_done && !shd_walking && !walk_pend_q &&
      !ecc_pend_q && !hand_acted_q;
  wire rec_ok = (unproc_count != {STREAM_CNT_W{1'b0}}) && !rec_wait_q;
  assign start_rec = can_start && rec_ok && (!pool_chk_valid || !last_rec_q);
  assign start_chk = can_start && pool_chk_valid && !start_rec;

  always @(posedge clk) begin
    if (start_rec || start_chk) begin
      job_rec_q   <= start_rec;
      job_opc_q   <= start_rec ? head_opc : {SNP_OPC_W{1'b0}};
      job_xid_q   <= head[REC_XID_LSB+:XID_W];
      job_line_q  <= rd_line;
      job_owner_q <= head[REC_OWNER_LSB+:AGENT_W];
      job_set_q   <= start_rec ? head_set : pool_chk_line[SET_W-1:0];
      job_way_q   <= head[REC_WAY_LSB+:WAY_W];
      job_node_q  <= head[REC_NODE_LSB+:NODE_W];
      job_txn_q   <= head[REC_TXN_LSB+:TXN_W];
      job_desc_q  <= pool_chk_idx;
      job_src_q   <= pool_chk_src;
    end
  end

  // ---------------------------------------------------------------------
  // Decision

  wire is_inv = job_rec_q && (job_opc_q == REC_INV);
  wire is_grant = job_rec_q && (job_opc_q == REC_GRANT);
  wire is_osnp = job_rec_q && (job_opc_q == REC_OWNER_SNOOP);
  wire is_fill = job_rec_q && (job_opc_q == REC_FILL);
  wire is_fetch = job_rec_q && (job_opc_q == REC_FETCH);
  wire is_hw = job_rec_q && (job_opc_q == REC_HOME_WRITE);
  wire is_hand = job_rec_q && (job_opc_q == REC_HANDOVER);
  wire is_place = is_inv || is_grant;
  wire is_read = is_fill || is_fetch;

  wire named_owned = named[SHD_VALID_BIT] && named[SHD_OWNED_BIT];
  wire [AGENT_W-1:0] named_owner = named[SHD_OWNER_LSB+:AGENT_W];
  wire [LINE_ADDR_W-1:0] named_line = {named[SHD_TAG_LSB+:TAG_W], job_set_q};
  wire hit_owned = shd_hit && found[SHD_OWNED_BIT];
  wire [AGENT_W-1:0] hit_owner = found[SHD_OWNER_LSB+:AGENT_W];
  wire [SF_WAYS-1:0] hit_vec = shd_hit_vec;
  wire [SF_WAYS-1:0] named_vec = {{(SF_WAYS - 1) {1'b0}}, 1'b1} << job_way_q;
  wire [SF_WAYS-1:0] other_vec = hit_vec & ~named_vec;

  // Rule 3: a record that changes or reads an entry naming an owner first takes its victim
  wire claim_named = is_place && named_owned;
  wire claim_hit = (is_place && !named_owned && hit_owned) || ((is_read || is_hw) && hit_owned);
  wire claim = claim_named || claim_hit;
  wire osnp_match = is_osnp && hit_owned && (hit_owner == job_owner_q);
  wire chk_match = !job_rec_q && hit_owned && ({{(NODE_W - AGENT_W) {1'b0}}, hit_owner} == job_src_q);

  always @(*) begin
    key_line = job_line_q;
    key_src  = {{(NODE_W - AGENT_W) {1'b0}}, job_owner_q};
    if (!job_rec_q) begin
      key_src = job_src_q;
    end else if (claim_named) begin
      key_line = named_line;
      key_src  = {{(NODE_W - AGENT_W) {1'b0}}, named_owner};
    end else if (claim_hit) begin
      key_src = {{(NODE_W - AGENT_W) {1'b0}}, hit_owner};
    end
  end

  wire own_victim = own_found && (own_opc == DAT_VICTIM_WB);
  reg [OWNED_W-1:0] owned_q;
  reg [OWNED_W-1:0] lost_q;
  wire act = (state_q == ST_ACT);
  reg act_retire;
  reg act_wait;
  reg act_read;

  always @(*) begin
    act_retire = 1'b0;
    act_wait = 1'b0;
    act_read = 1'b0;
    take = 1'b0;
    take_idx = own_idx;
    shd_wr_valid = 1'b0;
    shd_wr_clear = {SF_WAYS{1'b0}};
    shd_wr_put = 1'b0;
    shd_wr_entry = {job_line_q[LINE_ADDR_W-1:SET_W], 1'b0, job_owner_q, 1'b0, 1'b1};
    if (act) begin
      if (!job_rec_q) begin
        // Rule 1: the oldest copy of its source and line, and the entry names the sender
        if (chk_match && own_victim && (own_idx == job_desc_q)) begin
          take = 1'b1;
          shd_wr_valid = 1'b1;
          shd_wr_clear = hit_vec;
        end
      end else if (claim) begin
        // Rule 3 takes any writeback copy of the named owner. After a lost SF entry the owner
        // answers the home's broadcast Inv with an InvWB or DgdWB, which no OwnerSnoop names.
        if (own_found) begin
          take = 1'b1;
          shd_wr_valid = 1'b1;
          shd_wr_clear = claim_named ? named_vec : hit_vec;
        end else begin
          act_wait = 1'b1;
        end
      end else if (is_place) begin
        act_retire   = 1'b1;
        shd_wr_valid = 1'b1;
        shd_wr_clear = other_vec;
        if (is_grant && own_victim) begin
          // The victim of the new owner already waits, so it is written and no entry is made
          take = 1'b1;
          shd_wr_clear = other_vec | named_vec;
        end else begin
          shd_wr_put   = 1'b1;
          shd_wr_entry = {job_line_q[LINE_ADDR_W-1:SET_W], 1'b0, job_owner_q, is_grant, 1'b1};
        end
      end else if (is_osnp) begin
        // Rule 2
        if (!osnp_match) begin
          act_retire = 1'b1;
        end else if (own_found) begin
          act_retire = 1'b1;
          take = 1'b1;
          shd_wr_valid = 1'b1;
          shd_wr_clear = hit_vec;
        end else begin
          act_wait = 1'b1;
        end
      end else if (is_read) begin
        if (line_queued || !rd_avail || !slot_free) begin
          act_wait = 1'b1;
        end else begin
          act_read = 1'b1;
        end
      end else if (is_hw) begin
        if (home_found) begin
          act_retire = 1'b1;
          take = 1'b1;
          take_idx = home_idx;
        end else begin
          act_wait = 1'b1;
        end
      end else if (is_hand) begin
        if (writes_idle && (owned_q <= lost_q)) begin
          act_retire = 1'b1;
        end else begin
          act_wait = 1'b1;
        end
      end else begin
        act_retire = 1'b1;
      end

      // A row read with an error is written back, corrected and with its set marked lost. A bad
      // owned bit is rewritten from the entries without an event.
      if (shd_err_single || shd_err_double || shd_owned_err) begin
        shd_wr_valid = 1'b1;
      end
    end
  end

  assign rd_alloc = act_read;

  // Entries that name an owner, so Handover can wait until each has taken its victim
  reg [SF_WAYS-1:0] owned_before;
  reg [SF_WAYS-1:0] owned_after;
  reg [OWNED_W-1:0] owned_delta;
  integer way;
  always @(*) begin
    owned_delta = {OWNED_W{1'b0}};
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      owned_before[way] = shd_entries[way*ENTRY_W+SHD_VALID_BIT] &&
          shd_entries[way*ENTRY_W+SHD_OWNED_BIT];
      owned_after[way] = (shd_wr_put && (job_way_q == way[WAY_W-1:0])) ?
          shd_wr_entry[SHD_OWNED_BIT] : (owned_before[way] && !shd_wr_clear[way]);
      owned_delta = owned_delta + {{(OWNED_W - 1) {1'b0}}, owned_after[way]} -
          {{(OWNED_W - 1) {1'b0}}, owned_before[way]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= {OWNED_W{1'b0}};
    end else if (walk_go) begin
      owned_q <= {OWNED_W{1'b0}};
    end else if (shd_wr_valid) begin
      owned_q <= owned_q + owned_delta;
    end
  end

  // Owned ways lost to uncorrectable errors. The count of owned entries keeps one for each, since
  // a lost entry reads as empty, so Handover waits only until no more are counted than these.
  // The ways are counted first and added once, saturating, because a chain of sixteen
  // increments does not fit the cycle
  reg [WAY_W:0] lost_ways;
  always @(*) begin
    lost_ways = {(WAY_W + 1) {1'b0}};
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      lost_ways = lost_ways + {{WAY_W{1'b0}}, shd_lost_owned[way]};
    end
  end

  wire [  OWNED_W:0] lost_add = {1'b0, lost_q} + {{(OWNED_W - WAY_W) {1'b0}}, lost_ways};
  wire [OWNED_W-1:0] lost_sum = lost_add[OWNED_W] ? {OWNED_W{1'b1}} : lost_add[OWNED_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= {OWNED_W{1'b0}};
    end else if (walk_go) begin
      lost_q <= {OWNED_W{1'b0}};
    end else if (act && shd_err_double) begin
      lost_q <= lost_sum;
    end
  end

  // ---------------------------------------------------------------------
  // Engine state

  wire rsp_free = !min_egr_rsp_valid || egr_min_rsp_ready;
  wire rd_fail_valid;
  wire [XID_W-1:0] rd_fail_xid;
  wire [LINE_ADDR_W-1:0] rd_fail_line;
  wire [NODE_W-1:0] fail_node;
  assign eng_err_go = rd_fail_valid && rsp_free;
  assign proc_step  = act && (act_retire || act_read);
  assign mark_done  = act && act_retire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      rec_wait_q <= 1'b0;
      last_rec_q <= 1'b0;
      hand_acted_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_rec || start_chk) begin
            state_q <= ST_DECODE;
            last_rec_q <= start_rec;
          end
        end
        ST_DECODE: state_q <= ST_PICK;
        ST_PICK:   state_q <= ST_ACT;
        default:   state_q <= ST_IDLE;
      endcase

      // A waiting record is tried again once the pool has changed. The search of PICK saw every
      // change up to the cycle before, so only an event in ACT or later wakes it.
      if (act && act_wait) begin
        rec_wait_q <= !pool_event;
      end else if (pool_event) begin
        rec_wait_q <= 1'b0;
      end

      if (act && is_hand && act_retire) begin
        hand_acted_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Mirror reads

  sch_min_read u_read (
      .clk(clk),
      .rst_n(rst_n),
      .own_node(own_node),
      .partner_node(partner_node),
      .eng_rd_start(act_read),
      .eng_rd_buf(rd_avail_idx),
      .eng_rd_index(proc_q),
      .eng_rd_line(job_line_q),
      .eng_rd_fill(is_fill),
      .eng_rd_xid(job_xid_q),
      .eng_rd_node(job_node_q),
      .eng_rd_txn(job_txn_q),
      .eng_rd_lost(shd_lost),
      .rd_eng_slot_free(slot_free),
      .min_mem_rd_valid(min_mem_rd_valid),
      .mem_min_rd_ready(mem_min_rd_ready),
      .min_mem_rd_line_addr(min_mem_rd_line_addr),
      .min_mem_rd_mirror(min_mem_rd_mirror),
      .min_mem_rd_buf(min_mem_rd_buf),
      .min_mem_rd_tag(min_mem_rd_tag),
      .min_mem_rd_class(min_mem_rd_class),
      .mem_min_rd_done(mem_min_rd_done),
      .mem_min_rd_buf(mem_min_rd_buf),
      .mem_min_rd_poisoned(mem_min_rd_poisoned),
      .rd_pool_data_rd(data_rd),
      .rd_pool_data_idx(data_idx),
      .rd_pool_data_beat(data_beat),
      .pool_rd_data(pool_data),
      .rd_pool_free(rd_free),
      .rd_pool_free_idx(rd_free_idx),
      .min_egr_dat_valid(min_egr_dat_valid),
      .min_egr_dat_flit(min_egr_dat_flit),
      .egr_min_dat_ready(egr_min_dat_ready),
      .rd_fail_valid(rd_fail_valid),
      .rd_fail_xid(rd_fail_xid),
      .rd_fail_line(rd_fail_line),
      .rd_fail_node(fail_node),
      .rd_fail_go(eng_err_go),
      .rd_done_valid(rd_done_valid),
      .rd_done_index(rd_done_index),
      .wr_line(min_mem_wr_line_addr),
      .rd_wr_hold(wr_hold)
  );

  // ---------------------------------------------------------------------
  // MirrorAck and FillFail

  wire ack_send = !eng_err_go && rsp_free && (credit_q != {ACK_W{1'b0}});
  wire [ACK_W-1:0] ack_credits = (credit_q > MIRROR_WINDOW[ACK_W-1:0]) ?
      MIRROR_WINDOW[ACK_W-1:0] : credit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= {ACK_W{1'b0}};
      min_egr_rsp_valid <= 1'b0;
    end else begin
      credit_q <= credit_q + {{(ACK_W - 1) {1'b0}}, retire} -
          (ack_send ? ack_credits : {ACK_W{1'b0}});
      if (eng_err_go || ack_send) begin
        min_egr_rsp_valid <= 1'b1;
      end else if (egr_min_rsp_ready) begin
        min_egr_rsp_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (eng_err_go || ack_send) begin
      min_egr_rsp_flit <= {RSP_W{1'b0}};
      min_egr_rsp_flit[RSP_SRC_LSB+:NODE_W] <= own_node;
      min_egr_rsp_flit[RSP_TGT_LSB+:NODE_W] <= partner_node;
      if (eng_err_go) begin
        min_egr_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W] <= RSP_FILL_FAIL;
        min_egr_rsp_flit[RSP_XID_LSB+:XID_W] <= rd_fail_xid;
        min_egr_rsp_flit[RSP_ADDR_LSB+:ADDR_W] <= {rd_fail_line, {LINE_OFS_W{1'b0}}};
      end else begin
        min_egr_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W] <= RSP_MIRROR_ACK;
        min_egr_rsp_flit[RSP_CREDITS_LSB+:SEQ_W] <= ack_credits[SEQ_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Events: FillFail first, then the sequence check, the shadow ECC and the pool

  // A job whose row had an error holds the next job until its event is out
  reg [ERR_EVENT_W-1:0] ecc_event_q;
  wire ecc_go = ecc_pend_q && !eng_err_go && !snp_err_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_pend_q <= 1'b0;
    end else if (act && (shd_err_single || shd_err_double)) begin
      ecc_pend_q <= 1'b1;
    end else if (ecc_go) begin
      ecc_pend_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (act) begin
      ecc_event_q <= {
        shd_err_double ? ERR_SF_UNCORRECTABLE : ERR_SF_CORRECTED,
        shd_err_tag,
        job_set_q,
        {LINE_OFS_W{1'b0}},
        {NODE_W{1'b0}},
        {(ERR_ID_W - WAY_W - 1) {1'b0}},
        shd_err_several,
        shd_err_way
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_ras_err_valid <= 1'b0;
    end else begin
      min_ras_err_valid <= eng_err_go || snp_err_go || ecc_go || (pool_err_valid && pool_err_ready);
    end
  end

  always @(posedge clk) begin
    if (eng_err_go) begin
      min_ras_err_event <= {
        ERR_MIRROR_FILL_FAIL,
        rd_fail_line,
        {LINE_OFS_W{1'b0}},
        fail_node,
        {(ERR_ID_W - XID_W) {1'b0}},
        rd_fail_xid
      };
    end else if (snp_err_go) begin
      min_ras_err_event <= {
        ERR_SNP_UNEXPECTED, snp_addr, snp_src, {(ERR_ID_W - SNP_OPC_W) {1'b0}}, snp_opc
      };
    end else if (ecc_go) begin
      min_ras_err_event <= ecc_event_q;
    end else begin
      min_ras_err_event <= pool_err_event;
    end
  end

endmodule
