// Descriptor pool and mirror data pool of the mirror receiver. Every writeback copy and every
// HomeData takes one of 64 descriptors, whose number is also its line in the data pool. An age
// matrix keeps each source's list in arrival order, so the engine can take the oldest entry of a
// source and line from anywhere in it. Taken entries queue for a memory write and are freed by its B.
// Once Stop is in and the pool is short, a sweep over the records ahead of it marks the copies that
// none of them can take, and those are dropped as if Stop had retired.

module sch_min_pool (
    clk,
    rst_n,
    ing_min_dat_valid,
    ing_min_dat_flit,
    min_ing_dat_ready,
    eng_pool_stopped,
    eng_pool_promoted,
    eng_pool_flush,
    eng_pool_retire,
    eng_pool_idle,
    eng_pool_sweep_start,
    eng_pool_sweep_valid,
    eng_pool_sweep_line,
    eng_pool_sweep_by_set,
    eng_pool_sweep_end,
    pool_eng_short,
    pool_eng_orphans,
    pool_err_valid,
    pool_err_event,
    pool_err_ready,
    eng_pool_find,
    eng_pool_key_src,
    eng_pool_key_line,
    eng_pool_key_xid,
    pool_eng_own_found,
    pool_eng_own_idx,
    pool_eng_own_opc,
    pool_eng_home_found,
    pool_eng_home_idx,
    pool_eng_home_line,
    pool_eng_line_queued,
    eng_pool_take,
    eng_pool_take_idx,
    pool_eng_chk_valid,
    pool_eng_chk_idx,
    pool_eng_chk_src,
    pool_eng_chk_line,
    eng_pool_chk_take,
    eng_pool_chk_again,
    eng_pool_chk_again_idx,
    pool_eng_rd_avail,
    pool_eng_rd_idx,
    eng_pool_rd_alloc,
    eng_pool_rd_free,
    eng_pool_rd_free_idx,
    eng_pool_data_rd,
    eng_pool_data_idx,
    eng_pool_data_beat,
    pool_eng_data,
    pool_eng_event,
    pool_eng_writes_idle,
    eng_pool_wr_hold,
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
    min_mem_pool_rd_poison
);
  `include "sch_params.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"
  `include "sch_msg.vh"
  `include "sch_min.vh"
  parameter SF_SETS = 2048;

  localparam SET_W = $clog2(SF_SETS);
  localparam RAM_W = MIN_DESC_W + BEAT_W;

  input clk;
  input rst_n;

  // Copies and HomeData
  input ing_min_dat_valid;
  input [DAT_W-1:0] ing_min_dat_flit;
  output min_ing_dat_ready;

  // Engine state
  input eng_pool_stopped;
  input eng_pool_promoted;
  input eng_pool_flush;
  input eng_pool_retire;
  input eng_pool_idle;

  // Sweep of the records ahead of Stop
  input eng_pool_sweep_start;
  input eng_pool_sweep_valid;
  input [LINE_ADDR_W-1:0] eng_pool_sweep_line;
  input eng_pool_sweep_by_set;
  input eng_pool_sweep_end;
  output pool_eng_short;
  output pool_eng_orphans;

  // Logged events
  output pool_err_valid;
  output [ERR_EVENT_W-1:0] pool_err_event;
  input pool_err_ready;

  // Search, answered one cycle later
  input eng_pool_find;
  input [NODE_W-1:0] eng_pool_key_src;
  input [LINE_ADDR_W-1:0] eng_pool_key_line;
  input [XID_W-1:0] eng_pool_key_xid;
  output reg pool_eng_own_found;
  output reg [MIN_DESC_W-1:0] pool_eng_own_idx;
  output reg [DAT_OPC_W-1:0] pool_eng_own_opc;
  output reg pool_eng_home_found;
  output reg [MIN_DESC_W-1:0] pool_eng_home_idx;
  output reg [LINE_ADDR_W-1:0] pool_eng_home_line;
  output reg pool_eng_line_queued;

  // Take one held entry for its memory write
  input eng_pool_take;
  input [MIN_DESC_W-1:0] eng_pool_take_idx;

  // Victims still to be checked against the shadow directory
  output reg pool_eng_chk_valid;
  output reg [MIN_DESC_W-1:0] pool_eng_chk_idx;
  output reg [NODE_W-1:0] pool_eng_chk_src;
  output reg [LINE_ADDR_W-1:0] pool_eng_chk_line;
  input eng_pool_chk_take;
  // A check dropped in the engine is checked again
  input eng_pool_chk_again;
  input [MIN_DESC_W-1:0] eng_pool_chk_again_idx;

  // Lines for the engine's mirror reads
  output pool_eng_rd_avail;
  output [MIN_DESC_W-1:0] pool_eng_rd_idx;
  input eng_pool_rd_alloc;
  input eng_pool_rd_free;
  input [MIN_DESC_W-1:0] eng_pool_rd_free_idx;
  input eng_pool_data_rd;
  input [MIN_DESC_W-1:0] eng_pool_data_idx;
  input [BEAT_W-1:0] eng_pool_data_beat;
  output [DATA_W-1:0] pool_eng_data;

  output reg pool_eng_event;
  output pool_eng_writes_idle;
  input eng_pool_wr_hold;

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

  integer i;
  integer j;

  // Descriptor states, at most one set per descriptor
  reg [MIN_DESC-1:0] fill_q;
  reg [MIN_DESC-1:0] held_q;
  reg [MIN_DESC-1:0] waitq_q;
  reg [MIN_DESC-1:0] writing_q;
  reg [MIN_DESC-1:0] reading_q;
  reg [MIN_DESC-1:0] check_q;
  reg [MIN_DESC-1:0] flush_q;
  reg [MIN_DESC-1:0] poison_q;

  // Descriptor fields
  reg [NODE_W-1:0] src_q[0:MIN_DESC-1];
  reg [DAT_OPC_W-1:0] opc_q[0:MIN_DESC-1];
  reg [LINE_ADDR_W-1:0] line_q[0:MIN_DESC-1];
  reg [XID_W-1:0] xid_q[0:MIN_DESC-1];
  reg [MIN_DESC-1:0] hdr_q;
  reg [MIN_AGE_W-1:0] age_q[0:MIN_DESC-1];
  // Bit j of row i is set when descriptor j arrived before descriptor i
  reg [MIN_DESC-1:0] older_q[0:MIN_DESC-1];

  // Beat 0 taken and beat 1 awaited, per source
  reg [MIN_SOURCES-1:0] pend_valid_q;
  reg [MIN_DESC_W-1:0] pend_idx_q[0:MIN_SOURCES-1];

  wire [MIN_DESC-1:0] free_vec = ~(fill_q | held_q | waitq_q | writing_q | reading_q);

  // Lowest free line for copies, highest for engine reads
  reg [MIN_DESC_W-1:0] low_free;
  reg [MIN_DESC_W-1:0] high_free;
  always @(*) begin
    low_free  = {MIN_DESC_W{1'b0}};
    high_free = {MIN_DESC_W{1'b0}};
    for (i = MIN_DESC - 1; i >= 0; i = i - 1) begin
      if (free_vec[i]) begin
        low_free = i[MIN_DESC_W-1:0];
      end
    end
    for (i = 0; i < MIN_DESC; i = i + 1) begin
      if (free_vec[i]) begin
        high_free = i[MIN_DESC_W-1:0];
      end
    end
  end

  // Free lines are counted so that DAT in sees room straight from a register. Copies leave one
  // free line for the engine.
  reg [MIN_DESC_W:0] free_count_q;
  wire two_free = (free_count_q >= 2);
  assign pool_eng_rd_avail = (free_count_q != {(MIN_DESC_W + 1) {1'b0}});
  assign pool_eng_rd_idx   = high_free;
  assign pool_eng_short    = !two_free;

  // ---------------------------------------------------------------------
  // DAT in

  wire [DAT_OPC_W-1:0] dat_opc = ing_min_dat_flit[DAT_OPC_LSB+:DAT_OPC_W];
  wire [NODE_W-1:0] dat_src = ing_min_dat_flit[DAT_SRC_LSB+:NODE_W];
  wire [XID_W-1:0] dat_xid = ing_min_dat_flit[DAT_XID_LSB+:XID_W];
  wire [LINE_ADDR_W-1:0] dat_line = ing_min_dat_flit[DAT_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W];
  wire dat_beat = ing_min_dat_flit[DAT_BEAT_LSB];
  wire dat_hdr = ing_min_dat_flit[DAT_HDR_ONLY_LSB];
  wire dat_poison = ing_min_dat_flit[DAT_POISON_LSB];
  wire [DATA_W-1:0] dat_data = ing_min_dat_flit[DAT_DATA_LSB+:DATA_W];
  wire [NODE_W-1:0] drop_src;

  // Source list of the flit and of a dropped copy: one per agent, the last for the partner
  reg [MIN_SOURCES-1:0] dat_list;
  reg [MIN_SOURCES-1:0] drop_list;
  reg dat_pend;
  reg [MIN_DESC_W-1:0] dat_pend_idx;
  always @(*) begin
    dat_pend_idx = {MIN_DESC_W{1'b0}};
    for (i = 0; i < MIN_SOURCES; i = i + 1) begin
      if (i < AGENTS) begin
        dat_list[i]  = (dat_src == i[NODE_W-1:0]);
        drop_list[i] = (drop_src == i[NODE_W-1:0]);
      end else begin
        dat_list[i]  = (dat_src >= AGENTS[NODE_W-1:0]);
        drop_list[i] = (drop_src >= AGENTS[NODE_W-1:0]);
      end
      if (dat_list[i]) begin
        dat_pend_idx = dat_pend_idx | pend_idx_q[i];
      end
    end
    dat_pend = |(pend_valid_q & dat_list);
  end
  wire dat_order_ok = dat_hdr ? (!dat_beat && !dat_pend) : (dat_beat == dat_pend);
  wire dat_room = (dat_beat || two_free) && (dat_hdr || !mem_min_pool_wr_valid);

  // Copies are dropped unlogged while mirroring is stopped, and so is the second beat of a copy
  // whose first beat was. HomeData is kept, because its HomeWrite can still be on the way. Once
  // promoted no HomeWrite can come, so HomeData is logged and dropped, one event a line.
  reg [MIN_SOURCES-1:0] sink_q;
  wire dat_sink = (eng_pool_stopped && (dat_opc != DAT_HOME_DATA)) ||
      (dat_beat && |(sink_q & dat_list));
  wire dat_late = eng_pool_promoted && !dat_sink;
  wire dat_err_req = ing_min_dat_valid && !dat_sink && (!dat_order_ok || dat_late);
  wire dat_take = ing_min_dat_valid && !dat_sink && !dat_late && dat_order_ok && dat_room;
  wire dat_alloc = dat_take && !dat_beat;
  wire dat_complete = dat_take && (dat_hdr || dat_beat);
  wire [MIN_DESC_W-1:0] dat_idx = dat_beat ? dat_pend_idx : low_free;
  wire dat_victim = (dat_opc == DAT_VICTIM_WB);

  assign min_ing_dat_ready = dat_sink || ((dat_order_ok && !dat_late) ? dat_room : pool_err_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sink_q <= {MIN_SOURCES{1'b0}};
    end else if (ing_min_dat_valid && min_ing_dat_ready) begin
      sink_q <= (sink_q & ~dat_list) |
          (((dat_sink || dat_late) && !dat_hdr && !dat_beat) ? dat_list : {MIN_SOURCES{1'b0}});
    end
  end

  // ---------------------------------------------------------------------
  // Drops and their events

  reg [MIN_DESC-1:0] stale_vec;
  always @(*) begin
    for (i = 0; i < MIN_DESC; i = i + 1) begin
      stale_vec[i] = (age_q[i] >= MIN_STALE_AGE[MIN_AGE_W-1:0]);
    end
  end

  // A copy ages from its last beat. A half-received one is never stale, because its second beat
  // can be held behind a flit that waits for room in this pool.
  reg [MIN_DESC-1:0] orphan_q;
  wire [  MIN_DESC-1:0] drop_vec = (held_q & stale_vec) | ((fill_q | held_q) & flush_q) |
      (held_q & orphan_q & ~check_q);
  reg [MIN_DESC_W-1:0] drop_idx;
  always @(*) begin
    drop_idx = {MIN_DESC_W{1'b0}};
    for (i = MIN_DESC - 1; i >= 0; i = i - 1) begin
      if (drop_vec[i]) begin
        drop_idx = i[MIN_DESC_W-1:0];
      end
    end
  end

  // A copy that can match no record is dropped. Drops wait until no engine job searches or acts,
  // so that nothing a job has found in the pool goes away under it.
  wire drop_req = |drop_vec && eng_pool_idle && !dat_err_req;
  wire drop_go = drop_req && pool_err_ready;
  assign drop_src = src_q[drop_idx];

  assign pool_err_valid = dat_err_req || drop_req;
  assign pool_err_event = dat_err_req ?
      {ERR_DAT_UNEXPECTED, dat_line, {LINE_OFS_W{1'b0}}, dat_src,
       {(ERR_ID_W - DAT_OPC_W) {1'b0}}, dat_opc} :
      {ERR_DAT_UNEXPECTED, line_q[drop_idx], {LINE_OFS_W{1'b0}}, drop_src,
       {(ERR_ID_W - DAT_OPC_W) {1'b0}}, opc_q[drop_idx]};

  // ---------------------------------------------------------------------
  // Search: same source and line, oldest first; HomeData by tracker; queued writes of the line

  reg [  MIN_DESC-1:0] line_eq;
  reg [  MIN_DESC-1:0] own_cand;
  reg [  MIN_DESC-1:0] home_cand;
  reg [  MIN_DESC-1:0] own_oldest;
  reg [  MIN_DESC-1:0] home_oldest;
  reg [MIN_DESC_W-1:0] own_pick;
  reg [MIN_DESC_W-1:0] home_pick;
  always @(*) begin
    for (i = 0; i < MIN_DESC; i = i + 1) begin
      line_eq[i]   = (line_q[i] == eng_pool_key_line);
      own_cand[i]  = held_q[i] && line_eq[i] && (src_q[i] == eng_pool_key_src);
      home_cand[i] = held_q[i] && (opc_q[i] == DAT_HOME_DATA) && (xid_q[i] == eng_pool_key_xid);
    end
    own_pick  = {MIN_DESC_W{1'b0}};
    home_pick = {MIN_DESC_W{1'b0}};
    for (i = 0; i < MIN_DESC; i = i + 1) begin
      own_oldest[i]  = own_cand[i] && !(|(own_cand & older_q[i]));
      home_oldest[i] = home_cand[i] && !(|(home_cand & older_q[i]));
      if (own_oldest[i]) begin
        own_pick = own_pick | i[MIN_DESC_W-1:0];
      end
      if (home_oldest[i]) begin
        home_pick = home_pick | i[MIN_DESC_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_eng_own_found   <= 1'b0;
      pool_eng_home_found  <= 1'b0;
      pool_eng_line_queued <= 1'b0;
    end else if (eng_pool_find) begin
      pool_eng_own_found   <= |own_cand;
      pool_eng_home_found  <= |home_cand;
      pool_eng_line_queued <= |(waitq_q & line_eq);
    end
  end

  always @(posedge clk) begin
    if (eng_pool_find) begin
      pool_eng_own_idx   <= own_pick;
      pool_eng_own_opc   <= opc_q[own_pick];
      pool_eng_home_idx  <= home_pick;
      pool_eng_home_line <= line_q[home_pick];
    end
  end

  // ---------------------------------------------------------------------
  // Victims to check, lowest first, registered for the engine's next job

  wire [  MIN_DESC-1:0] chk_vec = check_q & held_q;
  reg  [MIN_DESC_W-1:0] chk_pick;
  always @(*) begin
    chk_pick = {MIN_DESC_W{1'b0}};
    for (i = MIN_DESC - 1; i >= 0; i = i - 1) begin
      if (chk_vec[i]) begin
        chk_pick = i[MIN_DESC_W-1:0];
      end
    end
  end

  // A pick that is taken or dropped in this cycle is not offered. A new copy can get its line in
  // the next cycle, and the start of the stale check would then clear that copy's check bit.
  wire pick_leaves = (eng_pool_take && (eng_pool_take_idx == chk_pick)) ||
      (drop_go && (drop_idx == chk_pick));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_eng_chk_valid <= 1'b0;
    end else begin
      pool_eng_chk_valid <= |chk_vec && !eng_pool_chk_take && !pick_leaves;
    end
  end

  always @(posedge clk) begin
    pool_eng_chk_idx  <= chk_pick;
    pool_eng_chk_src  <= src_q[chk_pick];
    pool_eng_chk_line <= line_q[chk_pick];
  end

  // ---------------------------------------------------------------------
  // Memory writes in the order the engine took them

  wire wq_empty;
  wire [MIN_DESC_W-1:0] wq_head;
  wire wq_push = eng_pool_take && !hdr_q[eng_pool_take_idx];
  wire wq_pop = min_mem_wr_valid && mem_min_wr_ready;
  // Each descriptor is queued at most once, so the queue can not overflow
  // verilator lint_off UNUSEDSIGNAL
  wire wq_full;
  wire [$clog2(MIN_DESC+1)-1:0] wq_count;
  // verilator lint_on UNUSEDSIGNAL

  sch_fifo #(
      .WIDTH(MIN_DESC_W),
      .DEPTH(MIN_DESC)
  ) u_write_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(wq_push),
      .push_data(eng_pool_take_idx),
      .pop(wq_pop),
      .pop_data(wq_head),
      .empty(wq_empty),
      .full(wq_full),
      .count(wq_count)
  );

  // A write of a line whose mirror read has not returned waits for it
  assign min_mem_wr_valid = !wq_empty && !eng_pool_wr_hold;
  assign min_mem_wr_line_addr = line_q[wq_head];
  assign min_mem_wr_mirror = 1'b1;
  assign min_mem_wr_buf = wq_head;
  assign min_mem_wr_tag = {1'b1, {(MEM_TAG_W - 1 - MIN_DESC_W) {1'b0}}, wq_head};
  assign min_mem_wr_class = MEM_CLASS_MIRROR;
  assign min_mem_wr_strb = {MASK_W{1'b1}};
  assign min_mem_wr_poison = poison_q[wq_head];
  assign min_mem_wr_free = 1'b1;

  assign pool_eng_writes_idle = !(|waitq_q) && !(|writing_q);

  // ---------------------------------------------------------------------
  // Data pool RAM: memory beats always write, copies wait for them

  wire ram_mem_wr = mem_min_pool_wr_valid;
  wire ram_dat_wr = dat_take && !dat_hdr;
  wire [RAM_W-1:0] ram_waddr = ram_mem_wr ? {mem_min_pool_wr_line, mem_min_pool_wr_beat} :
      {dat_idx, dat_beat};
  wire [DATA_W-1:0] ram_wdata = ram_mem_wr ? mem_min_pool_wr_data : dat_data;

  // The engine reads only two beats a line, so it goes first
  assign min_mem_pool_rd_ready = !eng_pool_data_rd;
  wire mem_read = mem_min_pool_rd_valid && min_mem_pool_rd_ready;
  wire [RAM_W-1:0] ram_raddr = eng_pool_data_rd ? {eng_pool_data_idx, eng_pool_data_beat} :
      {mem_min_pool_rd_line, mem_min_pool_rd_beat};
  wire [DATA_W-1:0] ram_rdata;

  sch_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(MIN_POOL_LINES * BEATS)
  ) u_data (
      .clk(clk),
      .re(eng_pool_data_rd || mem_read),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we(ram_mem_wr || ram_dat_wr),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  reg [MIN_DESC_W-1:0] mem_read_line;
  always @(posedge clk) begin
    if (mem_read) begin
      mem_read_line <= mem_min_pool_rd_line;
    end
  end

  assign pool_eng_data = ram_rdata;
  assign min_mem_pool_rd_data = ram_rdata;
  assign min_mem_pool_rd_poison = poison_q[mem_read_line];

  // ---------------------------------------------------------------------
  // State updates

  // One-hot selects, built as gated compares
  reg [MIN_DESC-1:0] dat_vec;
  reg [MIN_DESC-1:0] take_vec;
  reg [MIN_DESC-1:0] drop_one;
  reg [MIN_DESC-1:0] rd_alloc_vec;
  reg [MIN_DESC-1:0] rd_free_vec;
  reg [MIN_DESC-1:0] wq_pop_vec;
  reg [MIN_DESC-1:0] chk_take_vec;
  reg [MIN_DESC-1:0] chk_again_vec;
  reg [MIN_DESC-1:0] mem_beat_vec;
  reg [MIN_DESC-1:0] same_src_vec;
  always @(*) begin
    for (i = 0; i < MIN_DESC; i = i + 1) begin
      dat_vec[i] = dat_take && (dat_idx == i[MIN_DESC_W-1:0]);
      take_vec[i] = eng_pool_take && (eng_pool_take_idx == i[MIN_DESC_W-1:0]);
      drop_one[i] = drop_go && (drop_idx == i[MIN_DESC_W-1:0]);
      rd_alloc_vec[i] = eng_pool_rd_alloc && (high_free == i[MIN_DESC_W-1:0]);
      rd_free_vec[i] = eng_pool_rd_free && (eng_pool_rd_free_idx == i[MIN_DESC_W-1:0]);
      wq_pop_vec[i] = wq_pop && (wq_head == i[MIN_DESC_W-1:0]);
      chk_take_vec[i] = eng_pool_chk_take && (pool_eng_chk_idx == i[MIN_DESC_W-1:0]);
      chk_again_vec[i] = eng_pool_chk_again && (eng_pool_chk_again_idx == i[MIN_DESC_W-1:0]);
      mem_beat_vec[i] = mem_min_pool_wr_valid && (mem_min_pool_wr_line == i[MIN_DESC_W-1:0]);
      same_src_vec[i] = eng_pool_take && (src_q[i] == src_q[eng_pool_take_idx]) &&
          (opc_q[i] == DAT_VICTIM_WB);
    end
  end

  wire [MIN_DESC-1:0] dat_alloc_vec = dat_alloc ? dat_vec : {MIN_DESC{1'b0}};
  wire [MIN_DESC-1:0] dat_done_vec = dat_complete ? dat_vec : {MIN_DESC{1'b0}};
  wire [MIN_DESC-1:0] take_data_vec = take_vec & ~hdr_q;
  wire [MIN_DESC-1:0] mem_free_vec = mem_min_free[MIN_DESC-1:0];
  wire [MIN_DESC-1:0] done_victim_vec = dat_victim ? dat_done_vec : {MIN_DESC{1'b0}};

  // Sweep for orphans. An Inv or Grant can take the copy of another line in its set and way
  // (rule 3), so it keeps every copy of its set. Other records keep the copies of their own
  // line. HomeData and victims still to be checked are never candidates.
  reg  [MIN_DESC-1:0] sweep_keep;
  reg  [MIN_DESC-1:0] sweep_cand_q;
  reg  [MIN_DESC-1:0] copy_vec;
  always @(*) begin
    for (i = 0; i < MIN_DESC; i = i + 1) begin
      sweep_keep[i] = eng_pool_sweep_valid &&
          (line_q[i][SET_W-1:0] == eng_pool_sweep_line[SET_W-1:0]) &&
          (eng_pool_sweep_by_set || (line_q[i] == eng_pool_sweep_line));
      copy_vec[i] = (opc_q[i] != DAT_HOME_DATA);
    end
  end

  wire [MIN_DESC-1:0] sweep_left = sweep_cand_q & ~sweep_keep & ~dat_alloc_vec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cand_q <= {MIN_DESC{1'b0}};
      orphan_q <= {MIN_DESC{1'b0}};
    end else begin
      sweep_cand_q <= eng_pool_sweep_start ? (held_q & copy_vec & ~check_q) : sweep_left;
      orphan_q <= (eng_pool_sweep_end ? sweep_left : orphan_q) & ~dat_alloc_vec & ~take_vec &
          ~drop_one;
    end
  end

  assign pool_eng_orphans = |(orphan_q & held_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= {MIN_DESC{1'b0}};
      held_q <= {MIN_DESC{1'b0}};
      waitq_q <= {MIN_DESC{1'b0}};
      writing_q <= {MIN_DESC{1'b0}};
      reading_q <= {MIN_DESC{1'b0}};
      check_q <= {MIN_DESC{1'b0}};
      flush_q <= {MIN_DESC{1'b0}};
      pool_eng_event <= 1'b0;
    end else begin
      fill_q <= (fill_q | (dat_alloc_vec & ~dat_done_vec)) & ~dat_done_vec & ~drop_one;
      held_q <= (held_q | dat_done_vec) & ~take_vec & ~drop_one;
      waitq_q <= (waitq_q | take_data_vec) & ~wq_pop_vec;
      writing_q <= (writing_q | wq_pop_vec) & ~mem_free_vec;
      reading_q <= (reading_q | rd_alloc_vec) & ~rd_free_vec;
      check_q <= (check_q | done_victim_vec | ((same_src_vec | chk_again_vec) & held_q)) &
          ~chk_take_vec & ~take_vec & ~drop_one;
      // A copy that takes a descriptor in the cycle of the flush is flushed with the rest, or its
      // half-filled descriptor would catch the next copy of that sender
      flush_q <= eng_pool_flush ? (fill_q | held_q | dat_alloc_vec) :
          (flush_q & (fill_q | held_q) & ~drop_one & ~take_vec);
      pool_eng_event <= dat_complete || eng_pool_take || wq_pop || (|mem_free_vec) || drop_go
          || eng_pool_rd_free;
    end
  end

  // A write releases at most one line a cycle
  wire [MIN_DESC_W:0] lines_taken = {{MIN_DESC_W{1'b0}}, dat_alloc} +
      {{MIN_DESC_W{1'b0}}, eng_pool_rd_alloc};
  wire [MIN_DESC_W:0] lines_freed = {{MIN_DESC_W{1'b0}}, |mem_free_vec} +
      {{MIN_DESC_W{1'b0}}, eng_pool_take && hdr_q[eng_pool_take_idx]} +
      {{MIN_DESC_W{1'b0}}, drop_go} + {{MIN_DESC_W{1'b0}}, eng_pool_rd_free};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= MIN_DESC[MIN_DESC_W:0];
    end else begin
      free_count_q <= free_count_q - lines_taken + lines_freed;
    end
  end

  // Fields, poison and ages
  always @(posedge clk) begin
    if (dat_alloc) begin
      src_q[dat_idx]  <= dat_src;
      opc_q[dat_idx]  <= dat_opc;
      line_q[dat_idx] <= dat_line;
      xid_q[dat_idx]  <= dat_xid;
      hdr_q[dat_idx]  <= dat_hdr;
    end
    for (i = 0; i < MIN_DESC; i = i + 1) begin
      if (dat_alloc_vec[i]) begin
        poison_q[i] <= !dat_hdr && dat_poison;
      end else if (dat_vec[i]) begin
        poison_q[i] <= poison_q[i] || dat_poison;
      end else if (mem_beat_vec[i]) begin
        poison_q[i] <= (mem_min_pool_wr_beat == 1'b0) ? mem_min_pool_wr_poison :
            (poison_q[i] || mem_min_pool_wr_poison);
      end
      if (dat_alloc_vec[i] || dat_done_vec[i]) begin
        age_q[i] <= {MIN_AGE_W{1'b0}};
      end else if (eng_pool_retire && !stale_vec[i]) begin
        age_q[i] <= age_q[i] + 1'b1;
      end
    end
  end

  // List order: a new descriptor is younger than every one in the pool
  always @(posedge clk) begin
    if (dat_alloc) begin
      for (j = 0; j < MIN_DESC; j = j + 1) begin
        older_q[j][dat_idx] <= 1'b0;
      end
      older_q[dat_idx] <= ~free_vec;
    end
  end

  // Half-received copies per source
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= {MIN_SOURCES{1'b0}};
    end else begin
      for (i = 0; i < MIN_SOURCES; i = i + 1) begin
        if (dat_take && !dat_hdr && dat_list[i]) begin
          pend_valid_q[i] <= !dat_beat;
        end else if (drop_go && fill_q[drop_idx] && drop_list[i]) begin
          pend_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < MIN_SOURCES; i = i + 1) begin
      if (dat_alloc && !dat_hdr && dat_list[i]) begin
        pend_idx_q[i] <= dat_idx;
      end
    end
  end

endmodule
