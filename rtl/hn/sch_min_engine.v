// Ordering engine of the mirror receiver. It starts one job a cycle, the next record in sequence
// order or a victim check, and runs it through four stages: S0 reads the shadow row, S1 corrects
// it, S2 compares it and searches the pool, S3 acts. A job on the set that a job ahead of it writes
// gets that row forwarded. A record that must wait, or whose search went stale under the job ahead,
// is sent back with every record behind it and starts again in order; victim checks go on.

module sch_min_engine (
    clk,
    rst_n,
    eng_start_ok,
    rec_avail,
    rec_index,
    rec_fields,
    chk_valid,
    chk_idx,
    chk_src,
    chk_line,
    eng_start_rec,
    eng_start_chk,
    eng_state,
    eng_search_idle,
    shd_rd_valid,
    shd_rd_set,
    shd_entries,
    shd_lost,
    shd_err_single,
    shd_err_double,
    shd_lost_owned,
    shd_owned_err,
    shd_err_way,
    shd_err_several,
    shd_err_tag,
    shd_wr_valid,
    shd_wr_set,
    shd_wr_entries,
    pool_find,
    pool_key_src,
    pool_key_line,
    pool_key_xid,
    own_found,
    own_idx,
    own_opc,
    home_found,
    home_idx,
    home_line,
    line_queued,
    pool_take,
    pool_take_idx,
    pool_chk_again,
    pool_chk_again_idx,
    rd_avail,
    slot_free,
    writes_idle,
    pool_event,
    rd_start,
    rd_index,
    rd_line,
    rd_fill,
    rd_xid,
    rd_node,
    rd_txn,
    rd_lost,
    rec_step,
    rec_done,
    rec_done_index,
    rec_sendback,
    rec_retire,
    earlier_retired,
    fo_busy,
    own_lower,
    hand_accept,
    hand_refuse,
    fo_yield,
    walk_go,
    ecc_pend,
    ecc_event,
    ecc_go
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
  localparam ROW_W = SF_WAYS * ENTRY_W;
  localparam OWNED_W = SET_W + WAY_W + 1;
  localparam STAGES = 3;

  input clk;
  input rst_n;

  // Start
  input eng_start_ok;
  input rec_avail;
  input [MIN_STREAM_W-1:0] rec_index;
  // The set field is stored at full width and read at this build's width
  // verilator lint_off UNUSEDSIGNAL
  input [REC_W-1:0] rec_fields;
  // verilator lint_on UNUSEDSIGNAL
  input chk_valid;
  input [MIN_DESC_W-1:0] chk_idx;
  input [NODE_W-1:0] chk_src;
  input [LINE_ADDR_W-1:0] chk_line;
  output eng_start_rec;
  output eng_start_chk;
  output [STAGES-1:0] eng_state;
  output eng_search_idle;

  // Shadow directory
  output shd_rd_valid;
  output [SET_W-1:0] shd_rd_set;
  input [ROW_W-1:0] shd_entries;
  input shd_lost;
  input shd_err_single;
  input shd_err_double;
  input [SF_WAYS-1:0] shd_lost_owned;
  input shd_owned_err;
  input [WAY_W-1:0] shd_err_way;
  input shd_err_several;
  input [TAG_W-1:0] shd_err_tag;
  output reg shd_wr_valid;
  output [SET_W-1:0] shd_wr_set;
  output [ROW_W-1:0] shd_wr_entries;

  // Pool search, answered in S3
  output pool_find;
  output [NODE_W-1:0] pool_key_src;
  output [LINE_ADDR_W-1:0] pool_key_line;
  output [XID_W-1:0] pool_key_xid;
  input own_found;
  input [MIN_DESC_W-1:0] own_idx;
  input [DAT_OPC_W-1:0] own_opc;
  input home_found;
  input [MIN_DESC_W-1:0] home_idx;
  input [LINE_ADDR_W-1:0] home_line;
  input line_queued;
  output reg pool_take;
  output reg [MIN_DESC_W-1:0] pool_take_idx;
  output pool_chk_again;
  output [MIN_DESC_W-1:0] pool_chk_again_idx;
  input rd_avail;
  input slot_free;
  input writes_idle;
  input pool_event;

  // Mirror reads
  output rd_start;
  output [MIN_STREAM_W-1:0] rd_index;
  output [LINE_ADDR_W-1:0] rd_line;
  output rd_fill;
  output [XID_W-1:0] rd_xid;
  output [NODE_W-1:0] rd_node;
  output [TXN_W-1:0] rd_txn;
  output rd_lost;

  // Record progress
  output rec_step;
  output rec_done;
  output [MIN_STREAM_W-1:0] rec_done_index;
  output rec_sendback;
  input rec_retire;

  // Handover
  input earlier_retired;
  input fo_busy;
  input own_lower;
  output hand_accept;
  output hand_refuse;
  output reg fo_yield;

  input walk_go;
  output reg ecc_pend;
  output reg [ERR_EVENT_W-1:0] ecc_event;
  input ecc_go;

  integer way;

  reg valid_s1;
  reg valid_s2;
  reg valid_s3;
  reg rec_s1;
  reg rec_s2;
  reg rec_s3;
  reg rec_wait_q;
  reg hand_wait_q;
  reg last_rec_q;
  wire squash;
  wire flush;

  assign eng_state = {valid_s3, valid_s2, valid_s1};
  assign eng_search_idle = !valid_s2 && !valid_s3;

  // ---------------------------------------------------------------------
  // S0: start and shadow read

  assign eng_start_rec = eng_start_ok && rec_avail && !rec_wait_q && (!chk_valid || !last_rec_q);
  assign eng_start_chk = eng_start_ok && chk_valid && !eng_start_rec;
  wire start = eng_start_rec || eng_start_chk;

  wire [SET_W-1:0] set_s0 = eng_start_rec ? rec_fields[REC_SET_LSB+:SET_W] : chk_line[SET_W-1:0];
  assign shd_rd_valid = start;
  assign shd_rd_set   = set_s0;

  // Stage valids. A send-back drops the records behind the one in S3, an accepted Handover
  // drops everything behind it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      rec_s1 <= 1'b0;
      rec_s2 <= 1'b0;
      rec_s3 <= 1'b0;
      last_rec_q <= 1'b0;
    end else begin
      valid_s1 <= start && !flush && !(squash && eng_start_rec);
      valid_s2 <= valid_s1 && !flush && !(squash && rec_s1);
      valid_s3 <= valid_s2 && !flush && !(squash && rec_s2);
      rec_s1   <= eng_start_rec;
      rec_s2   <= rec_s1;
      rec_s3   <= rec_s2;
      if (start) begin
        last_rec_q <= eng_start_rec;
      end
    end
  end

  // Job fields
  reg [MIN_STREAM_W-1:0] index_s1;
  reg [SNP_OPC_W-1:0] opc_s1;
  reg [XID_W-1:0] xid_s1;
  reg [LINE_ADDR_W-1:0] line_s1;
  reg [AGENT_W-1:0] owner_s1;
  reg [SET_W-1:0] set_s1;
  reg [WAY_W-1:0] way_s1;
  reg [NODE_W-1:0] node_s1;
  reg [TXN_W-1:0] txn_s1;
  reg [MIN_DESC_W-1:0] desc_s1;
  reg [NODE_W-1:0] src_s1;

  reg [MIN_STREAM_W-1:0] index_s2;
  reg [SNP_OPC_W-1:0] opc_s2;
  reg [XID_W-1:0] xid_s2;
  reg [LINE_ADDR_W-1:0] line_s2;
  reg [AGENT_W-1:0] owner_s2;
  reg [SET_W-1:0] set_s2;
  reg [WAY_W-1:0] way_s2;
  reg [NODE_W-1:0] node_s2;
  reg [TXN_W-1:0] txn_s2;
  reg [MIN_DESC_W-1:0] desc_s2;
  reg [NODE_W-1:0] src_s2;

  reg [MIN_STREAM_W-1:0] index_s3;
  reg [SNP_OPC_W-1:0] opc_s3;
  reg [XID_W-1:0] xid_s3;
  reg [LINE_ADDR_W-1:0] line_s3;
  reg [AGENT_W-1:0] owner_s3;
  reg [SET_W-1:0] set_s3;
  reg [WAY_W-1:0] way_s3;
  reg [NODE_W-1:0] node_s3;
  reg [TXN_W-1:0] txn_s3;
  reg [MIN_DESC_W-1:0] desc_s3;
  reg [NODE_W-1:0] src_s3;

  // A victim check carries no record fields, so nothing of a stale queue entry reaches its
  // search or decision. The line and set are taken apart below.
  // verilator lint_off UNUSEDSIGNAL
  wire [REC_W-1:0] job_fields = eng_start_rec ? rec_fields : {REC_W{1'b0}};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    index_s1 <= rec_index;
    opc_s1   <= job_fields[REC_OPC_LSB+:SNP_OPC_W];
    xid_s1   <= job_fields[REC_XID_LSB+:XID_W];
    line_s1  <= eng_start_rec ? rec_fields[REC_LINE_LSB+:LINE_ADDR_W] : chk_line;
    owner_s1 <= job_fields[REC_OWNER_LSB+:AGENT_W];
    set_s1   <= set_s0;
    way_s1   <= job_fields[REC_WAY_LSB+:WAY_W];
    node_s1  <= job_fields[REC_NODE_LSB+:NODE_W];
    txn_s1   <= job_fields[REC_TXN_LSB+:TXN_W];
    desc_s1  <= chk_idx;
    src_s1   <= chk_src;

    index_s2 <= index_s1;
    opc_s2   <= opc_s1;
    xid_s2   <= xid_s1;
    line_s2  <= line_s1;
    owner_s2 <= owner_s1;
    set_s2   <= set_s1;
    way_s2   <= way_s1;
    node_s2  <= node_s1;
    txn_s2   <= txn_s1;
    desc_s2  <= desc_s1;
    src_s2   <= src_s1;

    index_s3 <= index_s2;
    opc_s3   <= opc_s2;
    xid_s3   <= xid_s2;
    line_s3  <= line_s2;
    owner_s3 <= owner_s2;
    set_s3   <= set_s2;
    way_s3   <= way_s2;
    node_s3  <= node_s2;
    txn_s3   <= txn_s2;
    desc_s3  <= desc_s2;
    src_s3   <= src_s2;
  end

  // ---------------------------------------------------------------------
  // Row forwarding

  // The S3 write of this cycle, and the one of the cycle before, which a read in that cycle
  // missed because the RAM returns the old row
  wire [ROW_W-1:0] wr_row;
  reg lost_s3;
  reg last_wr_q;
  reg [SET_W-1:0] last_set_q;
  reg [ROW_W-1:0] last_row_q;
  reg last_lost_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_wr_q <= 1'b0;
    end else begin
      last_wr_q <= shd_wr_valid;
    end
  end

  always @(posedge clk) begin
    if (shd_wr_valid) begin
      last_set_q  <= set_s3;
      last_row_q  <= wr_row;
      last_lost_q <= lost_s3;
    end
  end

  // S1 to S2
  wire now_s1 = shd_wr_valid && (set_s3 == set_s1);
  wire last_s1 = last_wr_q && (last_set_q == set_s1);
  reg fwd_s2;
  reg [ROW_W-1:0] fwd_row_s2;
  reg fwd_lost_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_s2 <= 1'b0;
    end else begin
      fwd_s2 <= now_s1 || last_s1;
    end
  end

  always @(posedge clk) begin
    fwd_row_s2  <= now_s1 ? wr_row : last_row_q;
    fwd_lost_s2 <= now_s1 ? lost_s3 : last_lost_q;
  end

  // ---------------------------------------------------------------------
  // S2: compare and pool search

  wire [ROW_W-1:0] row_s2 = fwd_s2 ? fwd_row_s2 : shd_entries;
  wire lost_s2 = fwd_s2 ? fwd_lost_s2 : shd_lost;
  wire [NODE_W-1:0] key_src_s2;
  wire [LINE_ADDR_W-1:0] key_line_s2;
  // Only the key is used here, S3 compares the row again
  // verilator lint_off UNUSEDSIGNAL
  wire [SF_WAYS-1:0] hit_vec_s2;
  wire [ENTRY_W-1:0] found_s2;
  wire [ENTRY_W-1:0] named_s2;
  wire claim_named_s2;
  wire claim_hit_s2;
  // verilator lint_on UNUSEDSIGNAL

  sch_min_row #(
      .SF_SETS(SF_SETS)
  ) u_row_s2 (
      .row(row_s2),
      .job_rec(rec_s2),
      .job_opc(opc_s2),
      .job_line(line_s2),
      .job_set(set_s2),
      .job_way(way_s2),
      .job_owner(owner_s2),
      .job_src(src_s2),
      .hit_vec(hit_vec_s2),
      .found(found_s2),
      .named(named_s2),
      .claim_named(claim_named_s2),
      .claim_hit(claim_hit_s2),
      .key_src(key_src_s2),
      .key_line(key_line_s2)
  );

  assign pool_find = valid_s2;
  assign pool_key_src = key_src_s2;
  assign pool_key_line = key_line_s2;
  assign pool_key_xid = xid_s2;

  // S2 to S3: the row written by the job just ahead replaces the one searched with
  wire now_s2 = shd_wr_valid && (set_s3 == set_s2);
  reg [ROW_W-1:0] row_s3;
  reg [NODE_W-1:0] key_src_s3;
  reg [LINE_ADDR_W-1:0] key_line_s3;
  reg err_single_s3;
  reg err_double_s3;
  reg owned_err_s3;
  reg [SF_WAYS-1:0] lost_owned_s3;
  reg [WAY_W-1:0] err_way_s3;
  reg err_several_s3;
  reg [TAG_W-1:0] err_tag_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_single_s3 <= 1'b0;
      err_double_s3 <= 1'b0;
      owned_err_s3  <= 1'b0;
    end else begin
      err_single_s3 <= shd_err_single && !now_s2 && !fwd_s2;
      err_double_s3 <= shd_err_double && !now_s2 && !fwd_s2;
      owned_err_s3  <= shd_owned_err && !now_s2 && !fwd_s2;
    end
  end

  always @(posedge clk) begin
    row_s3 <= now_s2 ? wr_row : row_s2;
    lost_s3 <= now_s2 ? lost_s3 : lost_s2;
    key_src_s3 <= key_src_s2;
    key_line_s3 <= key_line_s2;
    lost_owned_s3 <= shd_lost_owned;
    err_way_s3 <= shd_err_way;
    err_several_s3 <= shd_err_several;
    err_tag_s3 <= shd_err_tag;
  end


  // ---------------------------------------------------------------------
  // S3: decision

  wire [SF_WAYS-1:0] hit_vec;
  wire [ENTRY_W-1:0] found;
  // verilator lint_off UNUSEDSIGNAL
  wire [ENTRY_W-1:0] named;
  // verilator lint_on UNUSEDSIGNAL
  wire claim_named;
  wire claim_hit;
  wire [NODE_W-1:0] key_src;
  wire [LINE_ADDR_W-1:0] key_line;

  sch_min_row #(
      .SF_SETS(SF_SETS)
  ) u_row_s3 (
      .row(row_s3),
      .job_rec(rec_s3),
      .job_opc(opc_s3),
      .job_line(line_s3),
      .job_set(set_s3),
      .job_way(way_s3),
      .job_owner(owner_s3),
      .job_src(src_s3),
      .hit_vec(hit_vec),
      .found(found),
      .named(named),
      .claim_named(claim_named),
      .claim_hit(claim_hit),
      .key_src(key_src),
      .key_line(key_line)
  );

  wire is_inv = rec_s3 && (opc_s3 == REC_INV);
  wire is_grant = rec_s3 && (opc_s3 == REC_GRANT);
  wire is_osnp = rec_s3 && (opc_s3 == REC_OWNER_SNOOP);
  wire is_fill = rec_s3 && (opc_s3 == REC_FILL);
  wire is_fetch = rec_s3 && (opc_s3 == REC_FETCH);
  wire is_hw = rec_s3 && (opc_s3 == REC_HOME_WRITE);
  wire is_hand = rec_s3 && (opc_s3 == REC_HANDOVER);
  wire is_place = is_inv || is_grant;
  wire is_read = is_fill || is_fetch;

  wire hit_owned = |hit_vec && found[SHD_OWNED_BIT];
  wire [AGENT_W-1:0] hit_owner = found[SHD_OWNER_LSB+:AGENT_W];
  wire [SF_WAYS-1:0] named_vec = {{(SF_WAYS - 1) {1'b0}}, 1'b1} << way_s3;
  wire [SF_WAYS-1:0] other_vec = hit_vec & ~named_vec;
  wire claim = claim_named || claim_hit;
  wire osnp_match = is_osnp && hit_owned && (hit_owner == owner_s3);
  wire chk_match = !rec_s3 && hit_owned && ({{(NODE_W - AGENT_W) {1'b0}}, hit_owner} == src_s3);
  wire own_victim = own_found && (own_opc == DAT_VICTIM_WB);

  // The job just ahead took a copy this job may have found, or wrote a row that changes the key
  // this job searched with. Either way the answer is stale and the job starts again.
  reg last_take_q;
  reg [MIN_DESC_W-1:0] last_take_idx_q;
  reg [LINE_ADDR_W-1:0] last_take_line_q;
  wire took_found = last_take_q && ((own_found && (own_idx == last_take_idx_q)) ||
      (is_hw && home_found && (home_idx == last_take_idx_q)));
  wire key_moved = (key_src != key_src_s3) || (key_line != key_line_s3);

  // A row error is written back and logged once; while the last event is still pending the job
  // starts again instead
  wire ecc_found = err_single_s3 || err_double_s3;
  wire ecc_block = ecc_found && ecc_pend;
  wire retry = ecc_block || took_found || key_moved;

  // The take of the cycle before is not in this job's search yet
  wire line_busy = line_queued || (last_take_q && (last_take_line_q == line_s3));

  reg [OWNED_W-1:0] owned_q;
  reg [OWNED_W-1:0] lost_q;
  wire hand_ok = writes_idle && earlier_retired && (owned_q <= lost_q);

  reg act_retire;
  reg act_wait;
  reg act_read;
  reg act_accept;
  reg act_refuse;
  reg act_yield;
  reg [SF_WAYS-1:0] wr_clear;
  reg wr_put;
  reg [ENTRY_W-1:0] wr_entry;

  always @(*) begin
    act_retire = 1'b0;
    act_wait = 1'b0;
    act_read = 1'b0;
    act_accept = 1'b0;
    act_refuse = 1'b0;
    act_yield = 1'b0;
    pool_take = 1'b0;
    pool_take_idx = own_idx;
    shd_wr_valid = 1'b0;
    wr_clear = {SF_WAYS{1'b0}};
    wr_put = 1'b0;
    wr_entry = {line_s3[LINE_ADDR_W-1:SET_W], 1'b0, owner_s3, is_grant, 1'b1};
    if (valid_s3 && !retry) begin
      if (!rec_s3) begin
        // Rule 1: the oldest copy of its source and line, and the entry names the sender
        if (chk_match && own_victim && (own_idx == desc_s3)) begin
          pool_take = 1'b1;
          shd_wr_valid = 1'b1;
          wr_clear = hit_vec;
        end
      end else if (claim) begin
        // Rule 3 takes any writeback copy of the named owner, then the record runs again. After a
        // lost SF entry the owner answers the home's broadcast Inv with an InvWB or DgdWB, which
        // no OwnerSnoop names.
        if (own_found) begin
          pool_take = 1'b1;
          shd_wr_valid = 1'b1;
          wr_clear = claim_named ? named_vec : hit_vec;
        end else begin
          act_wait = 1'b1;
        end
      end else if (is_place) begin
        act_retire   = 1'b1;
        shd_wr_valid = 1'b1;
        wr_clear     = other_vec;
        if (is_grant && own_victim) begin
          // The victim of the new owner already waits, so it is written and no entry is made
          pool_take = 1'b1;
          wr_clear  = other_vec | named_vec;
        end else begin
          wr_put = 1'b1;
        end
      end else if (is_osnp) begin
        // Rule 2
        if (!osnp_match) begin
          act_retire = 1'b1;
        end else if (own_found) begin
          act_retire = 1'b1;
          pool_take = 1'b1;
          shd_wr_valid = 1'b1;
          wr_clear = hit_vec;
        end else begin
          act_wait = 1'b1;
        end
      end else if (is_read) begin
        if (line_busy || !rd_avail || !slot_free) begin
          act_wait = 1'b1;
        end else begin
          act_read = 1'b1;
        end
      end else if (is_hw) begin
        if (home_found) begin
          act_retire = 1'b1;
          pool_take = 1'b1;
          pool_take_idx = home_idx;
        end else begin
          act_wait = 1'b1;
        end
      end else if (is_hand) begin
        // The partner's Handover during our own failover: the lower slice id refuses it, the
        // higher one asks its home to give up and takes the Handover once it has
        if (!hand_ok) begin
          act_wait = 1'b1;
        end else if (fo_busy) begin
          if (own_lower) begin
            act_retire = 1'b1;
            act_refuse = 1'b1;
          end else begin
            act_wait  = 1'b1;
            act_yield = 1'b1;
          end
        end else begin
          act_retire = 1'b1;
          act_accept = 1'b1;
        end
      end else begin
        act_retire = 1'b1;
      end
    end

    // A row read with an error is written back, corrected and with its set marked lost. A bad
    // owned bit is rewritten from the entries without an event.
    if (valid_s3 && !ecc_block && (ecc_found || owned_err_s3)) begin
      shd_wr_valid = 1'b1;
    end
  end

  // Row written: each way keeps its entry, is cleared or takes the new one, and in a lost set every
  // entry carries the lost bit
  genvar g;
  generate
    for (g = 0; g < SF_WAYS; g = g + 1) begin : g_write
      localparam [WAY_W-1:0] WAY = g;
      wire [ENTRY_W-1:0] next = (wr_put && (way_s3 == WAY)) ? wr_entry :
          (wr_clear[g] ? {ENTRY_W{1'b0}} : row_s3[g*ENTRY_W+:ENTRY_W]);
      assign wr_row[g*ENTRY_W+:ENTRY_W] = next |
          ({{(ENTRY_W - 1) {1'b0}}, lost_s3} << SHD_LOST_BIT);
    end
  endgenerate

  assign shd_wr_set = set_s3;
  assign shd_wr_entries = wr_row;

  // ---------------------------------------------------------------------
  // Outcome of the job in S3

  assign rec_step = valid_s3 && rec_s3 && (act_retire || act_read);
  assign rec_done = valid_s3 && rec_s3 && act_retire;
  assign rec_done_index = index_s3;
  assign rec_sendback = valid_s3 && rec_s3 && !act_retire && !act_read;
  assign squash = rec_sendback;
  assign hand_accept = act_accept;
  assign hand_refuse = act_refuse;
  assign flush = act_accept;
  assign pool_chk_again = valid_s3 && !rec_s3 && retry;
  assign pool_chk_again_idx = desc_s3;

  assign rd_start = act_read;
  assign rd_index = index_s3;
  assign rd_line = line_s3;
  assign rd_fill = is_fill;
  assign rd_xid = xid_s3;
  assign rd_node = node_s3;
  assign rd_txn = txn_s3;
  assign rd_lost = lost_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_take_q <= 1'b0;
    end else begin
      last_take_q <= pool_take;
    end
  end

  always @(posedge clk) begin
    if (pool_take) begin
      last_take_idx_q  <= pool_take_idx;
      last_take_line_q <= is_hw ? home_line : key_line_s3;
    end
  end

  // A waiting record is tried again once the pool has changed. Its search saw every change up to
  // the cycle before S3, and pool_event shows the changes of that cycle, so only an event in S3
  // or later wakes it. A Handover also wakes when a record retires or a victim check changes the
  // owned counts, and after a yield when our own failover ends.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_wait_q  <= 1'b0;
      hand_wait_q <= 1'b0;
    end else if (valid_s3 && rec_s3 && act_wait) begin
      rec_wait_q  <= !pool_event && !(is_hand && rec_retire);
      hand_wait_q <= is_hand;
    end else if (pool_event || (hand_wait_q && (rec_retire || shd_wr_valid))) begin
      rec_wait_q <= 1'b0;
    end else if (fo_yield && !fo_busy) begin
      rec_wait_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_yield <= 1'b0;
    end else if (act_yield) begin
      fo_yield <= 1'b1;
    end else if (!fo_busy) begin
      fo_yield <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Owned entries, so Handover can wait until each has taken its victim

  reg [SF_WAYS-1:0] owned_before;
  reg [SF_WAYS-1:0] owned_after;
  reg [WAY_W:0] before_count;
  reg [WAY_W:0] after_count;
  always @(*) begin
    before_count = {(WAY_W + 1) {1'b0}};
    after_count  = {(WAY_W + 1) {1'b0}};
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      owned_before[way] = row_s3[way*ENTRY_W+SHD_VALID_BIT] && row_s3[way*ENTRY_W+SHD_OWNED_BIT];
      owned_after[way] = wr_row[way*ENTRY_W+SHD_VALID_BIT] && wr_row[way*ENTRY_W+SHD_OWNED_BIT];
      before_count = before_count + {{WAY_W{1'b0}}, owned_before[way]};
      after_count = after_count + {{WAY_W{1'b0}}, owned_after[way]};
    end
  end

  wire [OWNED_W-1:0] owned_next = owned_q + {{(OWNED_W - WAY_W - 1) {1'b0}}, after_count} -
      {{(OWNED_W - WAY_W - 1) {1'b0}}, before_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= {OWNED_W{1'b0}};
    end else if (walk_go) begin
      owned_q <= {OWNED_W{1'b0}};
    end else if (shd_wr_valid) begin
      owned_q <= owned_next;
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
      lost_ways = lost_ways + {{WAY_W{1'b0}}, lost_owned_s3[way]};
    end
  end

  wire [  OWNED_W:0] lost_add = {1'b0, lost_q} + {{(OWNED_W - WAY_W) {1'b0}}, lost_ways};
  wire [OWNED_W-1:0] lost_sum = lost_add[OWNED_W] ? {OWNED_W{1'b1}} : lost_add[OWNED_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= {OWNED_W{1'b0}};
    end else if (walk_go) begin
      lost_q <= {OWNED_W{1'b0}};
    end else if (valid_s3 && err_double_s3 && !ecc_block) begin
      lost_q <= lost_sum;
    end
  end

  // ---------------------------------------------------------------------
  // Shadow ECC event, held until the receiver's event port takes it

  wire ecc_log = valid_s3 && ecc_found && !ecc_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_pend <= 1'b0;
    end else if (ecc_log) begin
      ecc_pend <= 1'b1;
    end else if (ecc_go) begin
      ecc_pend <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ecc_log) begin
      ecc_event <= {
        err_double_s3 ? ERR_SF_UNCORRECTABLE : ERR_SF_CORRECTED,
        err_tag_s3,
        set_s3,
        {LINE_OFS_W{1'b0}},
        {NODE_W{1'b0}},
        {(ERR_ID_W - WAY_W - 1) {1'b0}},
        err_several_s3,
        err_way_s3
      };
    end
  end

endmodule
