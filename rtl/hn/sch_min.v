// Mirror receiver. Records from the partner home are checked for sequence, queued in the 32-entry
// stream queue and started in order by the pipelined ordering engine, which also checks arriving
// victims against the shadow directory. Records retire in order and go back as MirrorAck credits.
// An accepted Handover promotes the receiver, which then starts no more jobs and drops records and
// copies. During our own failover the partner's Handover is refused or waited for, by slice id.

module sch_min (
    clk,
    rst_n,
    strap_slice_id,
    strap_partner_id,
    mout_min_failover_busy,
    min_mout_failover_yield,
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
  localparam ENG_STAGES = 3;

  input clk;
  input rst_n;
  input [SLICE_W-1:0] strap_slice_id;
  input [SLICE_W-1:0] strap_partner_id;

  // Our own failover as home, and the request that it give way to the partner's
  input mout_min_failover_busy;
  output min_mout_failover_yield;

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

  // MirrorAck, FillFail and HandoverRefused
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

  wire retire;
  wire eng_err_go;
  wire shd_init_done;
  wire shd_walking;
  assign min_init_done = shd_init_done;

  // Occupancy of the engine stages S1 to S3, zero when the engine is idle
  wire [ENG_STAGES-1:0] state_q;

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
  reg refuse_pend_q;
  reg promoted_q;
  reg [STREAM_CNT_W-1:0] stream_count;
  reg [STREAM_CNT_W-1:0] unproc_count;
  reg [STREAM_CNT_W-1:0] unissued_count;
  wire stream_full = (stream_count == MIN_STREAM_QUEUE[STREAM_CNT_W-1:0]);

  // While Stop waits to retire and the walk after it runs, no record is taken
  wire snp_open = shd_init_done && !shd_walking && !walk_pend_q && !stop_pend_q &&
      !credit_q[ACK_W-1];
  // Nothing is taken behind a Handover until it is refused, so later records are logged and dropped
  wire seq_ok = (snp_seq == expect_q) && !hand_in_q;
  wire snp_err_req = ing_min_snp_valid && snp_open && !seq_ok;
  wire snp_err_go = snp_err_req && !eng_err_go;
  wire snp_push = ing_min_snp_valid && snp_open && seq_ok && !stream_full;
  assign min_ing_snp_ready = snp_open && (seq_ok ? !stream_full : !eng_err_go);

  // Stream queue. Records from oldest_q to proc_q have acted and wait to retire, those from
  // proc_q to issue_q are in the engine, and the rest wait to start. Each record retires when it
  // and every one before it are done.
  reg [REC_W-1:0] stream_q[0:MIN_STREAM_QUEUE-1];
  reg [MIN_STREAM_QUEUE-1:0] done_q;
  reg [MIN_STREAM_W-1:0] oldest_q;
  reg [MIN_STREAM_W-1:0] proc_q;
  reg [MIN_STREAM_W-1:0] issue_q;
  reg [MIN_STREAM_W-1:0] tail_q;
  wire start_rec;
  wire proc_step;
  wire mark_done;
  wire [MIN_STREAM_W-1:0] done_index;
  wire sendback;
  wire rd_done_valid;
  wire [MIN_STREAM_W-1:0] rd_done_index;
  // Handover acts only once every record before it has retired, and retires in the same cycle,
  // so that its answer and our own failover's busy level are taken together
  wire hand_accept;
  wire hand_refuse;
  assign retire = ((stream_count != unproc_count) && done_q[oldest_q]) || hand_accept ||
      hand_refuse;

  wire [STREAM_CNT_W-1:0] one_push = {{(STREAM_CNT_W - 1) {1'b0}}, snp_push};
  wire [STREAM_CNT_W-1:0] unproc_next = unproc_count + one_push -
      {{(STREAM_CNT_W - 1) {1'b0}}, proc_step};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q <= {MIN_STREAM_W{1'b0}};
      proc_q <= {MIN_STREAM_W{1'b0}};
      issue_q <= {MIN_STREAM_W{1'b0}};
      tail_q <= {MIN_STREAM_W{1'b0}};
      stream_count <= {STREAM_CNT_W{1'b0}};
      unproc_count <= {STREAM_CNT_W{1'b0}};
      unissued_count <= {STREAM_CNT_W{1'b0}};
      done_q <= {MIN_STREAM_QUEUE{1'b0}};
    end else begin
      if (snp_push) begin
        tail_q <= tail_q + 1'b1;
        done_q[tail_q] <= 1'b0;
      end
      if (proc_step) begin
        proc_q <= proc_q + 1'b1;
      end

      // A record sent back starts again, and so does every record behind it
      if (sendback) begin
        issue_q <= proc_q;
        unissued_count <= unproc_next;
      end else begin
        if (start_rec) begin
          issue_q <= issue_q + 1'b1;
        end
        unissued_count <= unissued_count + one_push - {{(STREAM_CNT_W - 1) {1'b0}}, start_rec};
      end

      if (mark_done) begin
        done_q[done_index] <= 1'b1;
      end
      if (rd_done_valid) begin
        done_q[rd_done_index] <= 1'b1;
      end
      if (retire) begin
        oldest_q <= oldest_q + 1'b1;
      end
      stream_count <= stream_count + one_push - {{(STREAM_CNT_W - 1) {1'b0}}, retire};
      unproc_count <= unproc_next;
    end
  end

  always @(posedge clk) begin
    if (snp_push) begin
      stream_q[tail_q] <= snp_rec;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire [REC_W-1:0] oldest = stream_q[oldest_q];
  // verilator lint_on UNUSEDSIGNAL
  wire stop_retire = retire && (oldest[REC_OPC_LSB+:SNP_OPC_W] == REC_STOP);

  // Stop can retire while the engine still checks a victim, so the walk starts once it is idle
  wire walk_go = walk_pend_q && (state_q == {ENG_STAGES{1'b0}});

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

  // ---------------------------------------------------------------------
  // Orphan sweep

  // With Stop in, every record that can still take a copy sits between oldest_q and Stop, and no
  // record is pushed until Stop retires. A copy sent for a snoop of the drain has no record and
  // would wait for Stop, so while the pool is short we read those records back, one a cycle, and
  // let the pool drop the copies that none of them names.
  wire pool_short;
  wire pool_orphans;
  wire sweep_start;
  wire sweep_valid;
  wire [LINE_ADDR_W-1:0] sweep_line;
  wire sweep_by_set;
  wire sweep_end;
  reg sweep_q;
  reg [MIN_STREAM_W-1:0] sweep_pos_q;
  reg [STREAM_CNT_W-1:0] sweep_left_q;
  assign sweep_start = stop_pend_q && !stop_retire && pool_short && !pool_orphans && !sweep_q;

  wire [SNP_OPC_W-1:0] sweep_opc = stream_q[sweep_pos_q][REC_OPC_LSB+:SNP_OPC_W];
  assign sweep_valid = sweep_q && (sweep_opc != REC_STOP) && (sweep_opc != REC_HANDOVER);
  assign sweep_line = stream_q[sweep_pos_q][REC_LINE_LSB+:LINE_ADDR_W];
  assign sweep_by_set = (sweep_opc == REC_INV) || (sweep_opc == REC_GRANT);
  assign sweep_end = sweep_q && (sweep_left_q == {{(STREAM_CNT_W - 1) {1'b0}}, 1'b1}) && !stop_retire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b0;
      sweep_pos_q <= {MIN_STREAM_W{1'b0}};
      sweep_left_q <= {STREAM_CNT_W{1'b0}};
    end else if (stop_retire) begin
      sweep_q <= 1'b0;
    end else if (sweep_start) begin
      sweep_q <= 1'b1;
      sweep_pos_q <= oldest_q;
      sweep_left_q <= stream_count;
    end else if (sweep_q) begin
      sweep_q <= !sweep_end;
      sweep_pos_q <= sweep_pos_q + 1'b1;
      sweep_left_q <= sweep_left_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Handover and promotion

  // Promotion is held until reset. A refused Handover lets records in again behind it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_in_q <= 1'b0;
      hand_acted_q <= 1'b0;
      promoted_q <= 1'b0;
    end else begin
      if (snp_push && (snp_opc == REC_HANDOVER)) begin
        hand_in_q <= 1'b1;
      end else if (hand_refuse) begin
        hand_in_q <= 1'b0;
      end
      if (hand_accept) begin
        hand_acted_q <= 1'b1;
        promoted_q   <= 1'b1;
      end
    end
  end

  assign min_ras_promoted = promoted_q;

  // ---------------------------------------------------------------------
  // Shadow directory

  wire [SF_WAYS*ENTRY_W-1:0] shd_entries;
  wire shd_lost;
  wire shd_err_single;
  wire shd_err_double;
  wire [SF_WAYS-1:0] shd_lost_owned;
  wire shd_owned_err;
  wire [WAY_W-1:0] shd_err_way;
  wire shd_err_several;
  wire [TAG_W-1:0] shd_err_tag;
  wire shd_rd_valid;
  wire [SET_W-1:0] shd_rd_set;
  wire shd_wr_valid;
  wire [SET_W-1:0] shd_wr_set;
  wire [SF_WAYS*ENTRY_W-1:0] shd_wr_entries;

  sch_min_shadow #(
      .SF_SETS(SF_SETS)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .shd_init_done(shd_init_done),
      .shd_walking(shd_walking),
      .eng_shd_walk_start(walk_go),
      .eng_shd_rd_valid(shd_rd_valid),
      .eng_shd_rd_set(shd_rd_set),
      .shd_eng_entries(shd_entries),
      .shd_eng_lost(shd_lost),
      .shd_eng_err_single(shd_err_single),
      .shd_eng_err_double(shd_err_double),
      .shd_eng_lost_owned(shd_lost_owned),
      .shd_eng_owned_err(shd_owned_err),
      .shd_eng_err_way(shd_err_way),
      .shd_eng_err_several(shd_err_several),
      .shd_eng_err_tag(shd_err_tag),
      .eng_shd_wr_valid(shd_wr_valid),
      .eng_shd_wr_set(shd_wr_set),
      .eng_shd_wr_entries(shd_wr_entries)
  );

  // ---------------------------------------------------------------------
  // Descriptor pool

  wire pool_err_valid;
  wire [ERR_EVENT_W-1:0] pool_err_event;
  wire ecc_pend;
  wire pool_err_ready = !eng_err_go && !snp_err_req && !ecc_pend;
  wire pool_find;
  wire [NODE_W-1:0] key_src;
  wire [LINE_ADDR_W-1:0] key_line;
  wire [XID_W-1:0] key_xid;
  wire own_found;
  wire [MIN_DESC_W-1:0] own_idx;
  wire [DAT_OPC_W-1:0] own_opc;
  wire home_found;
  wire [MIN_DESC_W-1:0] home_idx;
  wire [LINE_ADDR_W-1:0] home_line;
  wire line_queued;
  wire take;
  wire [MIN_DESC_W-1:0] take_idx;
  wire pool_chk_valid;
  wire [MIN_DESC_W-1:0] pool_chk_idx;
  wire [NODE_W-1:0] pool_chk_src;
  wire [LINE_ADDR_W-1:0] pool_chk_line;
  wire start_chk;
  wire chk_again;
  wire [MIN_DESC_W-1:0] chk_again_idx;
  wire search_idle;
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

  sch_min_pool #(
      .SF_SETS(SF_SETS)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .ing_min_dat_valid(ing_min_dat_valid),
      .ing_min_dat_flit(ing_min_dat_flit),
      .min_ing_dat_ready(min_ing_dat_ready),
      .eng_pool_stopped(stopped_q || promoted_q),
      .eng_pool_promoted(promoted_q),
      .eng_pool_flush(stop_retire || promoted_q),
      .eng_pool_retire(retire),
      .eng_pool_idle(search_idle),
      .eng_pool_sweep_start(sweep_start),
      .eng_pool_sweep_valid(sweep_valid),
      .eng_pool_sweep_line(sweep_line),
      .eng_pool_sweep_by_set(sweep_by_set),
      .eng_pool_sweep_end(sweep_end),
      .pool_eng_short(pool_short),
      .pool_eng_orphans(pool_orphans),
      .pool_err_valid(pool_err_valid),
      .pool_err_event(pool_err_event),
      .pool_err_ready(pool_err_ready),
      .eng_pool_find(pool_find),
      .eng_pool_key_src(key_src),
      .eng_pool_key_line(key_line),
      .eng_pool_key_xid(key_xid),
      .pool_eng_own_found(own_found),
      .pool_eng_own_idx(own_idx),
      .pool_eng_own_opc(own_opc),
      .pool_eng_home_found(home_found),
      .pool_eng_home_idx(home_idx),
      .pool_eng_home_line(home_line),
      .pool_eng_line_queued(line_queued),
      .eng_pool_take(take),
      .eng_pool_take_idx(take_idx),
      .pool_eng_chk_valid(pool_chk_valid),
      .pool_eng_chk_idx(pool_chk_idx),
      .pool_eng_chk_src(pool_chk_src),
      .pool_eng_chk_line(pool_chk_line),
      .eng_pool_chk_take(start_chk),
      .eng_pool_chk_again(chk_again),
      .eng_pool_chk_again_idx(chk_again_idx),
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
  // Ordering engine

  // Once Handover is accepted no job starts, so no copy is written after it
  wire start_ok = shd_init_done && !shd_walking && !walk_pend_q && !hand_acted_q;
  wire rd_start;
  wire [MIN_STREAM_W-1:0] rd_index;
  wire [LINE_ADDR_W-1:0] rd_line;
  wire rd_fill;
  wire [XID_W-1:0] rd_xid;
  wire [NODE_W-1:0] rd_node;
  wire [TXN_W-1:0] rd_txn;
  wire rd_lost;
  wire [ERR_EVENT_W-1:0] ecc_event;
  wire ecc_go;
  wire rd_fail_valid;
  wire [XID_W-1:0] rd_fail_xid;
  wire [LINE_ADDR_W-1:0] rd_fail_line;
  wire [NODE_W-1:0] fail_node;

  sch_min_engine #(
      .SF_SETS(SF_SETS)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .eng_start_ok(start_ok),
      .rec_avail(unissued_count != {STREAM_CNT_W{1'b0}}),
      .rec_index(issue_q),
      .rec_fields(stream_q[issue_q]),
      .chk_valid(pool_chk_valid),
      .chk_idx(pool_chk_idx),
      .chk_src(pool_chk_src),
      .chk_line(pool_chk_line),
      .eng_start_rec(start_rec),
      .eng_start_chk(start_chk),
      .eng_state(state_q),
      .eng_search_idle(search_idle),
      .shd_rd_valid(shd_rd_valid),
      .shd_rd_set(shd_rd_set),
      .shd_entries(shd_entries),
      .shd_lost(shd_lost),
      .shd_err_single(shd_err_single),
      .shd_err_double(shd_err_double),
      .shd_lost_owned(shd_lost_owned),
      .shd_owned_err(shd_owned_err),
      .shd_err_way(shd_err_way),
      .shd_err_several(shd_err_several),
      .shd_err_tag(shd_err_tag),
      .shd_wr_valid(shd_wr_valid),
      .shd_wr_set(shd_wr_set),
      .shd_wr_entries(shd_wr_entries),
      .pool_find(pool_find),
      .pool_key_src(key_src),
      .pool_key_line(key_line),
      .pool_key_xid(key_xid),
      .own_found(own_found),
      .own_idx(own_idx),
      .own_opc(own_opc),
      .home_found(home_found),
      .home_idx(home_idx),
      .home_line(home_line),
      .line_queued(line_queued),
      .pool_take(take),
      .pool_take_idx(take_idx),
      .pool_chk_again(chk_again),
      .pool_chk_again_idx(chk_again_idx),
      .rd_avail(rd_avail),
      .slot_free(slot_free),
      .writes_idle(writes_idle),
      .pool_event(pool_event),
      .rd_start(rd_start),
      .rd_index(rd_index),
      .rd_line(rd_line),
      .rd_fill(rd_fill),
      .rd_xid(rd_xid),
      .rd_node(rd_node),
      .rd_txn(rd_txn),
      .rd_lost(rd_lost),
      .rec_step(proc_step),
      .rec_done(mark_done),
      .rec_done_index(done_index),
      .rec_sendback(sendback),
      .rec_retire(retire),
      .earlier_retired(stream_count == unproc_count),
      .fo_busy(mout_min_failover_busy),
      .own_lower(strap_slice_id < strap_partner_id),
      .hand_accept(hand_accept),
      .hand_refuse(hand_refuse),
      .fo_yield(min_mout_failover_yield),
      .walk_go(walk_go),
      .ecc_pend(ecc_pend),
      .ecc_event(ecc_event),
      .ecc_go(ecc_go)
  );

  assign rd_alloc = rd_start;

  // ---------------------------------------------------------------------
  // Mirror reads

  sch_min_read u_read (
      .clk(clk),
      .rst_n(rst_n),
      .own_node(own_node),
      .partner_node(partner_node),
      .eng_rd_start(rd_start),
      .eng_rd_buf(rd_avail_idx),
      .eng_rd_index(rd_index),
      .eng_rd_line(rd_line),
      .eng_rd_fill(rd_fill),
      .eng_rd_xid(rd_xid),
      .eng_rd_node(rd_node),
      .eng_rd_txn(rd_txn),
      .eng_rd_lost(rd_lost),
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
  // MirrorAck, FillFail and HandoverRefused

  wire rsp_free = !min_egr_rsp_valid || egr_min_rsp_ready;
  assign eng_err_go = rd_fail_valid && rsp_free;
  // No MirrorAck leaves as a refused Handover retires, so that its answer carries those credits
  wire ack_send = !eng_err_go && rsp_free && (credit_q != {ACK_W{1'b0}}) && !hand_refuse;
  wire [ACK_W-1:0] ack_credits = (credit_q > MIRROR_WINDOW[ACK_W-1:0]) ?
      MIRROR_WINDOW[ACK_W-1:0] : credit_q;

  // A refused Handover is answered with HandoverRefused in place of the MirrorAck, carrying the
  // credits of every retirement not yet acknowledged, the Handover's own included
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_pend_q <= 1'b0;
    end else if (hand_refuse) begin
      refuse_pend_q <= 1'b1;
    end else if (ack_send) begin
      refuse_pend_q <= 1'b0;
    end
  end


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
        min_egr_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W] <= refuse_pend_q ? RSP_HANDOVER_REFUSED :
            RSP_MIRROR_ACK;
        min_egr_rsp_flit[RSP_CREDITS_LSB+:SEQ_W] <= ack_credits[SEQ_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Events: FillFail first, then the sequence check, the shadow ECC and the pool

  assign ecc_go = ecc_pend && !eng_err_go && !snp_err_req;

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
      min_ras_err_event <= ecc_event;
    end else begin
      min_ras_err_event <= pool_err_event;
    end
  end

endmodule
