// Bound assertions for the mirror receiver and its descriptor pool

module sch_min_chk (
    clk,
    rst_n,
    ing_min_snp_valid,
    min_ing_snp_ready,
    min_egr_rsp_valid,
    min_egr_rsp_flit,
    egr_min_rsp_ready,
    min_egr_dat_valid,
    min_egr_dat_flit,
    egr_min_dat_ready,
    min_mem_rd_valid,
    mem_min_rd_ready,
    min_mem_rd_line_addr,
    min_mem_rd_buf,
    min_mem_rd_tag,
    min_mem_rd_class,
    min_mem_wr_valid,
    mem_min_wr_ready,
    min_mem_wr_line_addr,
    min_mem_wr_buf,
    min_mem_wr_tag,
    min_ras_err_valid,
    min_ras_err_event,
    min_ras_promoted,
    snp_push,
    stream_count,
    retire,
    stop_pend_q,
    shd_walking,
    shd_init_done,
    credit_q,
    state_q,
    wr_hold,
    unproc_count,
    hand_accept,
    hand_refuse,
    hand_acted_q,
    writes_idle,
    tail_q,
    oldest_q,
    proc_q,
    issue_q,
    proc_step,
    sendback,
    done_index,
    unissued_count,
    mout_min_failover_busy,
    min_mout_failover_yield,
    stream_q
);
  `include "sch_params.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"
  `include "sch_msg.vh"
  `include "sch_min.vh"
  parameter SF_SETS = 2048;

  input clk;
  input rst_n;
  input ing_min_snp_valid;
  input min_ing_snp_ready;
  input min_egr_rsp_valid;
  input [RSP_W-1:0] min_egr_rsp_flit;
  input egr_min_rsp_ready;
  input min_egr_dat_valid;
  input [DAT_W-1:0] min_egr_dat_flit;
  input egr_min_dat_ready;
  input min_mem_rd_valid;
  input mem_min_rd_ready;
  input [LINE_ADDR_W-1:0] min_mem_rd_line_addr;
  input [DBUF_W-1:0] min_mem_rd_buf;
  input [MEM_TAG_W-1:0] min_mem_rd_tag;
  input [MEM_CLASS_W-1:0] min_mem_rd_class;
  input min_mem_wr_valid;
  input mem_min_wr_ready;
  input [LINE_ADDR_W-1:0] min_mem_wr_line_addr;
  input [DBUF_W-1:0] min_mem_wr_buf;
  input [MEM_TAG_W-1:0] min_mem_wr_tag;
  input min_ras_err_valid;
  input [ERR_EVENT_W-1:0] min_ras_err_event;
  input min_ras_promoted;
  input snp_push;
  input [5:0] stream_count;
  input retire;
  input stop_pend_q;
  input shd_walking;
  input shd_init_done;
  input [6:0] credit_q;
  input [2:0] state_q;
  input wr_hold;
  input [5:0] unproc_count;
  input hand_accept;
  input hand_refuse;
  input hand_acted_q;
  input writes_idle;
  input [MIN_STREAM_W-1:0] tail_q;
  input [MIN_STREAM_W-1:0] oldest_q;
  input [MIN_STREAM_W-1:0] proc_q;
  input [MIN_STREAM_W-1:0] issue_q;
  input proc_step;
  input sendback;
  input [MIN_STREAM_W-1:0] done_index;
  input [5:0] unissued_count;
  input mout_min_failover_busy;
  input min_mout_failover_yield;
  input [REC_W-1:0] stream_q[0:MIN_STREAM_QUEUE-1];

  // Handshakes hold their payload
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_egr_rsp_valid && !egr_min_rsp_ready |=> min_egr_rsp_valid && $stable(min_egr_rsp_flit));
  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_egr_dat_valid && !egr_min_dat_ready |=> min_egr_dat_valid && $stable(min_egr_dat_flit));
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_mem_rd_valid && !mem_min_rd_ready |=> min_mem_rd_valid && $stable(
      {min_mem_rd_line_addr, min_mem_rd_buf, min_mem_rd_tag, min_mem_rd_class}));
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_mem_wr_valid && !mem_min_wr_ready |=> min_mem_wr_valid && $stable(
      {min_mem_wr_line_addr, min_mem_wr_buf, min_mem_wr_tag}));

  // Mirror role tags name their pool line
  a_rd_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_mem_rd_valid |-> min_mem_rd_tag[MEM_TAG_MIRROR_BIT] &&
      min_mem_rd_tag[DBUF_W-1:0] == min_mem_rd_buf && min_mem_rd_class != MEM_CLASS_HOME);
  a_wr_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_mem_wr_valid |-> min_mem_wr_tag[MEM_TAG_MIRROR_BIT] &&
      min_mem_wr_tag[DBUF_W-1:0] == min_mem_wr_buf);

  // DAT out: two beats back to back, never header-only
  reg beat1_due;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_due <= 1'b0;
    end else if (min_egr_dat_valid && egr_min_dat_ready) begin
      beat1_due <= !min_egr_dat_flit[DAT_BEAT_LSB];
    end
  end
  a_dat_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_egr_dat_valid |-> min_egr_dat_flit[DAT_BEAT_LSB] == beat1_due &&
      !min_egr_dat_flit[DAT_HDR_ONLY_LSB] && !min_egr_dat_flit[DAT_POISON_LSB]);

  // MirrorAck and HandoverRefused credits: 1 to 32, and never more than the records taken
  wire is_credit = min_egr_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W] == RSP_MIRROR_ACK ||
      min_egr_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W] == RSP_HANDOVER_REFUSED;
  wire ack_sent = min_egr_rsp_valid && egr_min_rsp_ready && is_credit;
  wire [5:0] ack_credits = min_egr_rsp_flit[RSP_CREDITS_LSB+:6];
  a_ack_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_egr_rsp_valid && is_credit |-> ack_credits != 6'd0 && ack_credits <= MIRROR_WINDOW);

  // Records taken and not yet acknowledged: the window
  int unacked;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unacked <= 0;
    end else begin
      unacked <= unacked + (snp_push ? 1 : 0) - (ack_sent ? int'(ack_credits) : 0);
    end
  end
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      unacked >= 0 && unacked <= MIRROR_WINDOW && stream_count <= MIN_STREAM_QUEUE);
  wire ack_held = min_egr_rsp_valid && is_credit;
  a_credit_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(credit_q) + int'(stream_count) + (ack_held ? int'(ack_credits) : 0) == unacked);

  // Records retire from a non-empty queue and are not taken during the walk or behind Stop
  a_retire_queued :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> stream_count != 0);
  a_no_take_walking :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_ing_snp_ready |-> shd_init_done && !shd_walking && !stop_pend_q);
  a_engine_idle_walking :
  assert property (@(posedge clk) disable iff (!rst_n) shd_walking |-> state_q == '0);

  // Records act in sequence order, each once, and retire only once they have acted. A record
  // sent back starts again at its own index.
  reg [MIN_STREAM_QUEUE-1:0] acted;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acted <= '0;
    end else begin
      if (snp_push) acted[tail_q] <= 1'b0;
      if (proc_step) acted[done_index] <= 1'b1;
    end
  end
  a_act_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      proc_step || sendback |-> done_index == proc_q);
  a_act_once :
  assert property (@(posedge clk) disable iff (!rst_n) proc_step |-> !acted[done_index]);
  a_retire_acted :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire |-> acted[oldest_q] || (proc_step && done_index == oldest_q));
  a_sendback_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      sendback |=> issue_q == $past(proc_q));

  // A write never passes an open read of its line, and the engine works only on queued records
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) min_mem_wr_valid |-> !wr_hold);
  a_unprocessed :
  assert property (@(posedge clk) disable iff (!rst_n)
      unproc_count <= stream_count && unissued_count <= unproc_count);

  // Events carry a code
  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_ras_err_valid |-> min_ras_err_event[ERR_EVENT_W-1-:ERR_CODE_W] != '0);

  // Promotion: only when Handover is accepted with every write done, then held until reset.
  // An answered Handover retires in the cycle of its answer, behind every earlier record.
  a_promote_on_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
      !min_ras_promoted && !hand_accept |=> !min_ras_promoted);
  a_promote_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_ras_promoted || hand_accept |=> min_ras_promoted);
  a_handover_writes_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand_accept || hand_refuse |-> retire && stream_count == 6'd1 && writes_idle &&
      !min_mem_wr_valid && !min_mem_rd_valid && !(hand_accept && hand_refuse));

  // A refused Handover is answered with HandoverRefused and promotes nothing. Yield is asked
  // only during our own failover.
  wire refused_sent = min_egr_rsp_valid && egr_min_rsp_ready &&
      min_egr_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W] == RSP_HANDOVER_REFUSED;
  reg [RSP_W-1:0] rsp_last;
  always @(posedge clk) rsp_last <= min_egr_rsp_flit;
  wire mirror_ack_loaded = min_egr_rsp_valid && rsp_last != min_egr_rsp_flit &&
      min_egr_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W] == RSP_MIRROR_ACK;
  reg refuse_owed;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_owed <= 1'b0;
    end else if (hand_refuse) begin
      refuse_owed <= 1'b1;
    end else if (refused_sent) begin
      refuse_owed <= 1'b0;
    end
  end
  a_refused_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_egr_rsp_valid && min_egr_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W] == RSP_HANDOVER_REFUSED |->
      refuse_owed);
  a_refused_first :
  assert property (@(posedge clk) disable iff (!rst_n) refuse_owed |-> !mirror_ack_loaded);
  a_yield_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(min_mout_failover_yield) |-> $past(mout_min_failover_busy));
  a_yield_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_mout_failover_yield && mout_min_failover_busy |=> min_mout_failover_yield);

  // After promotion the mirror role takes no record and touches no mirror line
  a_promoted_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_ras_promoted |-> !snp_push && !min_mem_wr_valid && !min_mem_rd_valid &&
      !min_egr_dat_valid && state_q == '0);

  // A copy that the sweep drops is not named by any record still ahead of Stop: no record of its
  // line, and no Inv or Grant of its set. HomeData and victims still to be checked are kept.
  localparam SET_W = $clog2(SF_SETS);
  function automatic bit named_ahead(input [LINE_ADDR_W-1:0] line);
    logic [MIN_STREAM_W-1:0] index;
    logic [SNP_OPC_W-1:0] opc;
    logic [LINE_ADDR_W-1:0] rec_line;
    for (int k = 0; k < MIN_STREAM_QUEUE; k++) begin
      index = oldest_q + MIN_STREAM_W'(k);
      opc = stream_q[index][REC_OPC_LSB+:SNP_OPC_W];
      rec_line = stream_q[index][REC_LINE_LSB+:LINE_ADDR_W];
      if (k < int'(stream_count) && opc != REC_STOP && opc != REC_HANDOVER &&
          rec_line[SET_W-1:0] == line[SET_W-1:0] &&
          (rec_line == line || opc == REC_INV || opc == REC_GRANT))
        return 1'b1;
    end
    return 1'b0;
  endfunction
  wire orphan_drop = u_pool.drop_go && u_pool.orphan_q[u_pool.drop_idx] &&
      !u_pool.flush_q[u_pool.drop_idx] && !u_pool.stale_vec[u_pool.drop_idx];
  a_orphan_unnamed :
  assert property (@(posedge clk) disable iff (!rst_n)
      orphan_drop |-> stop_pend_q && !named_ahead(u_pool.line_q[u_pool.drop_idx]) &&
      u_pool.opc_q[u_pool.drop_idx] != DAT_HOME_DATA && !u_pool.check_q[u_pool.drop_idx]);

endmodule

module sch_min_pool_chk (
    clk,
    rst_n,
    fill_q,
    held_q,
    waitq_q,
    writing_q,
    reading_q,
    older_q,
    pend_valid_q,
    pend_idx_q,
    src_q,
    age_q,
    dat_alloc,
    dat_idx,
    two_free,
    free_vec,
    free_count_q,
    eng_pool_rd_alloc,
    high_free,
    eng_pool_take,
    eng_pool_take_idx,
    eng_pool_rd_free,
    eng_pool_rd_free_idx,
    mem_min_free,
    min_mem_wr_valid,
    min_mem_wr_buf,
    mem_min_pool_wr_valid,
    mem_min_pool_wr_line,
    mem_min_pool_rd_valid,
    mem_min_pool_rd_line,
    ing_min_dat_valid,
    ing_min_dat_flit,
    dat_sink,
    eng_pool_promoted,
    eng_pool_chk_take,
    pool_eng_chk_idx
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_min.vh"

  input clk;
  input rst_n;
  input [MIN_DESC-1:0] fill_q;
  input [MIN_DESC-1:0] held_q;
  input [MIN_DESC-1:0] waitq_q;
  input [MIN_DESC-1:0] writing_q;
  input [MIN_DESC-1:0] reading_q;
  input [MIN_DESC-1:0] older_q[0:MIN_DESC-1];
  input [MIN_SOURCES-1:0] pend_valid_q;
  input [MIN_DESC_W-1:0] pend_idx_q[0:MIN_SOURCES-1];
  input [NODE_W-1:0] src_q[0:MIN_DESC-1];
  input [MIN_AGE_W-1:0] age_q[0:MIN_DESC-1];
  input dat_alloc;
  input [MIN_DESC_W-1:0] dat_idx;
  input two_free;
  input [MIN_DESC-1:0] free_vec;
  input [MIN_DESC_W:0] free_count_q;
  input eng_pool_rd_alloc;
  input [MIN_DESC_W-1:0] high_free;
  input eng_pool_take;
  input [MIN_DESC_W-1:0] eng_pool_take_idx;
  input eng_pool_rd_free;
  input [MIN_DESC_W-1:0] eng_pool_rd_free_idx;
  input [DBUF_LINES-1:0] mem_min_free;
  input min_mem_wr_valid;
  input [DBUF_W-1:0] min_mem_wr_buf;
  input mem_min_pool_wr_valid;
  input [DBUF_W-1:0] mem_min_pool_wr_line;
  input mem_min_pool_rd_valid;
  input [DBUF_W-1:0] mem_min_pool_rd_line;
  input ing_min_dat_valid;
  input [DAT_W-1:0] ing_min_dat_flit;
  input dat_sink;
  input eng_pool_promoted;
  input eng_pool_chk_take;
  input [MIN_DESC_W-1:0] pool_eng_chk_idx;

  wire [MIN_DESC-1:0] list_vec = fill_q | held_q | waitq_q | writing_q;

  // Each descriptor is in one state at most
  function automatic bit states_ok();
    for (int i = 0; i < MIN_DESC; i++) begin
      if (int'(fill_q[i]) + int'(held_q[i]) + int'(waitq_q[i]) + int'(writing_q[i]) +
          int'(reading_q[i]) > 1)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Lists are well formed: of two descriptors in the lists exactly one is the older
  function automatic bit lists_ok();
    for (int i = 0; i < MIN_DESC; i++) begin
      if (older_q[i][i] && list_vec[i]) return 1'b0;
      for (int j = i + 1; j < MIN_DESC; j++) begin
        if (list_vec[i] && list_vec[j] && (older_q[i][j] == older_q[j][i])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Every half-received copy is its source's pending entry and the reverse
  function automatic bit pend_ok();
    int count;
    count = 0;
    for (int s = 0; s < MIN_SOURCES; s++) begin
      if (pend_valid_q[s]) begin
        count++;
        if (!fill_q[pend_idx_q[s]]) return 1'b0;
        if ((s < AGENTS) ? (src_q[pend_idx_q[s]] != NODE_W'(s)) :
            (src_q[pend_idx_q[s]] < NODE_W'(AGENTS)))
          return 1'b0;
      end
    end
    return count == $countones(fill_q);
  endfunction

  function automatic bit ages_ok();
    for (int i = 0; i < MIN_DESC; i++) begin
      if ((fill_q[i] || held_q[i]) && age_q[i] > MIN_AGE_W'(MIN_STALE_AGE)) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count_q) == $countones(free_vec));
  a_states : assert property (@(posedge clk) disable iff (!rst_n) states_ok());
  a_lists : assert property (@(posedge clk) disable iff (!rst_n) lists_ok());
  a_pending : assert property (@(posedge clk) disable iff (!rst_n) pend_ok());
  a_ages : assert property (@(posedge clk) disable iff (!rst_n) ages_ok());

  // Never over-allocated: copies take a free line and leave one, the engine takes another
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_alloc |-> free_vec[dat_idx] && two_free);
  a_read_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_pool_rd_alloc |-> free_vec[high_free] && !(dat_alloc && dat_idx == high_free));

  // Transitions start from the right state
  a_take_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_pool_take |-> held_q[eng_pool_take_idx]);
  a_check_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_pool_chk_take |-> held_q[pool_eng_chk_idx]);
  a_read_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_pool_rd_free |-> reading_q[eng_pool_rd_free_idx]);
  a_write_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_mem_wr_valid |-> waitq_q[min_mem_wr_buf]);
  a_write_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mem_min_free[MIN_DESC-1:0] & ~writing_q) == '0);
  a_beat_to_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_min_pool_wr_valid |-> reading_q[mem_min_pool_wr_line]);
  // HomeData is never dropped unlogged, even before the first record. After promotion its first
  // beat is logged and the second dropped.
  a_home_data_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_min_dat_valid && ing_min_dat_flit[DAT_OPC_LSB+:DAT_OPC_W] == DAT_HOME_DATA |->
      !dat_sink || (eng_pool_promoted && ing_min_dat_flit[DAT_BEAT_LSB]));
  a_data_of_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_min_pool_rd_valid |-> writing_q[mem_min_pool_rd_line]);

endmodule

// Owned bits agree with their entries where both are good
module sch_min_shadow_chk (
    clk,
    rst_n,
    read_s2,
    double_s2,
    owned_bad_s2,
    owned_s2,
    entry_owned_s2
);
  `include "sch_params.vh"

  input clk;
  input rst_n;
  input read_s2;
  input [SF_WAYS-1:0] double_s2;
  input owned_bad_s2;
  input [SF_WAYS-1:0] owned_s2;
  input [SF_WAYS-1:0] entry_owned_s2;

  a_owned_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_s2 && !owned_bad_s2 |-> ((owned_s2 ^ entry_owned_s2) & ~double_s2) == '0);

endmodule

// Ordering engine: forwarded rows, send-back and the pool hazards between consecutive jobs
module sch_min_engine_chk (
    clk,
    rst_n,
    valid_s1,
    valid_s2,
    valid_s3,
    rec_s1,
    rec_s2,
    rec_s3,
    row_s3,
    hit_vec,
    set_s3,
    lost_s3,
    err_single_s3,
    err_double_s3,
    owned_err_s3,
    shd_wr_valid,
    wr_row,
    walk_go,
    rec_sendback,
    rec_wait_q,
    rec_avail,
    eng_start_ok,
    chk_valid,
    eng_start_rec,
    pool_take,
    pool_take_idx,
    last_take_q,
    last_take_idx_q,
    ecc_block,
    owned_q,
    lost_q,
    retry,
    rec_step,
    pool_chk_again
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_min.vh"
  parameter SF_SETS = 2048;
  localparam SET_W = $clog2(SF_SETS);
  localparam ENTRY_W = SHD_TAG_LSB + LINE_ADDR_W - SET_W;
  localparam ROW_W = SF_WAYS * ENTRY_W;
  localparam OWNED_W = SET_W + WAY_W + 1;

  input clk;
  input rst_n;
  input valid_s1;
  input valid_s2;
  input valid_s3;
  input rec_s1;
  input rec_s2;
  input rec_s3;
  input [ROW_W-1:0] row_s3;
  input [SF_WAYS-1:0] hit_vec;
  input [SET_W-1:0] set_s3;
  input lost_s3;
  input err_single_s3;
  input err_double_s3;
  input owned_err_s3;
  input shd_wr_valid;
  input [ROW_W-1:0] wr_row;
  input walk_go;
  input rec_sendback;
  input rec_wait_q;
  input rec_avail;
  input eng_start_ok;
  input chk_valid;
  input eng_start_rec;
  input pool_take;
  input [MIN_DESC_W-1:0] pool_take_idx;
  input last_take_q;
  input [MIN_DESC_W-1:0] last_take_idx_q;
  input ecc_block;
  input [OWNED_W-1:0] owned_q;
  input [OWNED_W-1:0] lost_q;
  input retry;
  input rec_step;
  input pool_chk_again;

  // Every row a job acts on is the last one written to its set, whether it came from the RAM or
  // was forwarded from the jobs ahead. The walk leaves every row empty. Rows read with an error
  // are left out, since the testbench may have changed the RAM under the model.
  logic [ROW_W-1:0] model_row[SF_SETS];
  logic model_lost[SF_SETS];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || walk_go) begin
      for (int set = 0; set < SF_SETS; set++) begin
        model_row[set]  <= '0;
        model_lost[set] <= 1'b0;
      end
    end else if (shd_wr_valid) begin
      model_row[set_s3]  <= wr_row;
      model_lost[set_s3] <= lost_s3;
    end
  end
  wire row_clean = !err_single_s3 && !err_double_s3 && !owned_err_s3;
  a_row_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s3 && row_clean |-> row_s3 == model_row[set_s3] && lost_s3 == model_lost[set_s3]);

  // Fields a job does not use may be unknown, but nothing it decides may be
  a_stages_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid_s1, valid_s2, valid_s3}));
  a_decision_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s3 |-> !$isunknown(
      {retry, pool_take, shd_wr_valid, rec_step, rec_sendback, pool_chk_again}
  ));

  // A shadow row holds a line in one way at most
  a_hit_onehot : assert property (@(posedge clk) disable iff (!rst_n) valid_s3 |-> $onehot0(hit_vec));

  // A send-back leaves no record behind it in the engine, and the record starts again at once
  // unless it waits
  a_sendback_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_sendback |=> !(valid_s1 && rec_s1) && !(valid_s2 && rec_s2) && !(valid_s3 && rec_s3));
  a_sendback_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rec_sendback) && !rec_wait_q && eng_start_ok && !chk_valid |-> rec_avail &&
      eng_start_rec);

  // No copy is taken twice: a search that raced the take ahead of it is never acted on
  a_take_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_take |-> !(last_take_q && pool_take_idx == last_take_idx_q));

  // Every lost way counted for Handover was owned, so it is still in the count of owned entries.
  // This cannot hold once a row has shown a lost way and a bad owned bit in one read, because
  // such a way is counted whether it was owned or not.
  reg owned_unsure;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_unsure <= 1'b0;
    end else if (walk_go) begin
      owned_unsure <= 1'b0;
    end else if (valid_s3 && err_double_s3 && owned_err_s3 && !ecc_block) begin
      owned_unsure <= 1'b1;
    end
  end
  a_lost_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !owned_unsure |-> lost_q <= owned_q);

endmodule

bind sch_min sch_min_chk #(.SF_SETS(SF_SETS)) u_min_chk (.*);
bind sch_min_shadow sch_min_shadow_chk u_min_shadow_chk (.*);
bind sch_min_pool sch_min_pool_chk u_min_pool_chk (.*);
bind sch_min_engine sch_min_engine_chk #(.SF_SETS(SF_SETS)) u_min_engine_chk (.*);
