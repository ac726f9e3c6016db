// S4 of the request pipeline. We find the holder of the header's line among the trackers,
// eviction entries and park list, decide the outcome, and dispatch it to the trackers, the
// snoop unit, the memory master, the eviction buffer and the mirror sender. The park list, the
// pick of the next eviction entry and the table that routes VictimWB to its tracker live here.
// A recall op of the failover walk only moves a valid way of its set into the eviction buffer.

module sch_pipe_dispatch (
    clk,
    rst_n,
    valid_s4,
    victim_s4,
    recall_s4,
    woken_s4,
    park_index_s4,
    reserved_s4,
    payload_s4,
    vic_buf_s4,
    vic_data_s4,
    line_s4,
    agent_s4,
    trk_hold_s4,
    evict_hold_s4,
    park_hold_s4,
    hit_s4,
    hit_way_s4,
    hit_state_s4,
    hit_sharers_s4,
    owner_s4,
    victim_ok_s4,
    victim_way_s4,
    victim_entry_s4,
    tainted_s4,
    ecc_s4,
    nearby_s4,
    pipe_ing_retry_valid,
    pipe_ing_retry_agent,
    pipe_ing_retry_txn,
    pipe_ing_retry_addr,
    pipe_sf_write_s4,
    pipe_sf_scrub_s4,
    pipe_sf_way_s4,
    pipe_sf_entry_s4,
    pipe_sf_touch_s4,
    trk_pipe_active,
    trk_pipe_done,
    trk_pipe_next_free_valid,
    trk_pipe_next_free_id,
    pipe_trk_rsv_release_s4,
    pipe_trk_rsv_release_id_s4,
    trk_pipe_rsv_count,
    trk_pipe_rsv_park,
    pipe_trk_park_spare,
    evict_pipe_active,
    evict_pipe_done,
    evict_pipe_avail,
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
    pipe_trk_vic_s4,
    pipe_trk_vic_id_s4,
    pipe_trk_vic_capture_s4,
    pipe_trk_vic_flit_s4,
    pipe_trk_vic_buf_s4,
    pipe_trk_vic_has_data_s4,
    pipe_trk_vwr_s4,
    pipe_trk_vwr_line_addr_s4,
    pipe_trk_vwr_buf_s4,
    trk_pipe_vwr_hit_s4,
    pipe_evict_alloc_s4,
    pipe_evict_line_s4,
    pipe_evict_set_s4,
    pipe_evict_way_s4,
    pipe_evict_state_s4,
    pipe_evict_sharers_s4,
    pipe_evict_clean_s4,
    pipe_evict_clean_id_s4,
    pipe_evict_clean_agent_s4,
    pipe_evict_vic_s4,
    pipe_evict_vic_id_s4,
    pipe_evict_vic_flit_s4,
    pipe_evict_vic_buf_s4,
    pipe_evict_vic_has_data_s4,
    pipe_snp_valid_s4,
    pipe_snp_kind_s4,
    pipe_snp_vec_s4,
    pipe_snp_xid_s4,
    pipe_snp_addr_s4,
    pipe_snp_fwd_s4,
    pipe_snp_fwd_node_s4,
    pipe_snp_fwd_txn_s4,
    mem_pipe_rd_ok,
    pipe_mem_rd_s4,
    pipe_mem_rd_line_addr_s4,
    pipe_mem_rd_mirror_s4,
    pipe_mem_rd_buf_s4,
    pipe_mem_rd_tag_s4,
    pipe_mem_rd_class_s4,
    dbuf_pipe_avail,
    dbuf_pipe_avail_dat_wait,
    dbuf_pipe_line,
    pipe_dbuf_alloc_s4,
    pipe_dbuf_alloc_dat_wait_s4,
    mout_pipe_room,
    mout_pipe_mirrored,
    mout_pipe_fill_en,
    mout_early_ok,
    pipe_mout_rec_valid_s4,
    pipe_mout_rec_s4,
    pipe_trk_mirrored_s4,
    pipe_trk_rec_count_s4,
    pipe_trk_rec_hold_s4,
    pipe_trk_fill_s4,
    pipe_snp_mirrored_s4,
    pipe_evict_mirrored_s4,
    pipe_evict_rec_s4,
    pipe_ras_err_valid,
    pipe_ras_err_event,
    take_woken,
    park_pick_valid,
    list_hold,
    park_pick_index,
    park_pick_payload,
    park_pick_line,
    park_entry_valid,
    park_entry_lines,
    park_free_index,
    s4_alloc,
    s4_tracker,
    s4_evict,
    evict_next_id,
    s4_park_new,
    s4_pin,
    s4_pin_way,
    s4_victim_line,
    s4_release,
    s4_release_index
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"
  parameter MIRROR_EN = 1;
  parameter DCT_EN = 1;
  parameter AMO_EN = 1;
  parameter SF_SETS = 2048;

  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = LINE_ADDR_W - SET_W;
  localparam ENTRY_W = SF_TAG_LSB + TAG_W;
  localparam VIC_HDR_W = DAT_DATA_LSB;
  localparam PARK_BASE_W = REQ_OPC_W + NODE_W + TXN_W + LINE_OFS_W + 1 + MASK_W;
  localparam PARK_AMO_W = AMO_EN ? REQ_AMO_OP_W + 2 * WORD_W : 0;
  localparam PARK_PAYLOAD_W = PARK_BASE_W + PARK_AMO_W;

  input clk;
  input rst_n;
  input valid_s4;
  input victim_s4;
  input recall_s4;
  input woken_s4;
  input [PARK_W-1:0] park_index_s4;
  input reserved_s4;
  input [REQ_W-1:0] payload_s4;
  input [DBUF_W-1:0] vic_buf_s4;
  input vic_data_s4;
  input [LINE_ADDR_W-1:0] line_s4;
  input [AGENT_W-1:0] agent_s4;
  input [TRACKERS-1:0] trk_hold_s4;
  input [EVICT_ENTRIES-1:0] evict_hold_s4;
  input [PARK_ENTRIES-1:0] park_hold_s4;
  input hit_s4;
  input [WAY_W-1:0] hit_way_s4;
  input [SF_STATE_W-1:0] hit_state_s4;
  input [AGENTS-1:0] hit_sharers_s4;
  input [AGENT_W-1:0] owner_s4;
  input victim_ok_s4;
  input [WAY_W-1:0] victim_way_s4;
  // verilator lint_off UNUSEDSIGNAL
  // The class of the victim is not needed by the eviction entry
  input [ENTRY_W-1:0] victim_entry_s4;
  // verilator lint_on UNUSEDSIGNAL
  input tainted_s4;
  input ecc_s4;
  input nearby_s4;
  output pipe_ing_retry_valid;
  output [AGENT_W-1:0] pipe_ing_retry_agent;
  output [TXN_W-1:0] pipe_ing_retry_txn;
  output [ADDR_W-1:0] pipe_ing_retry_addr;
  output pipe_sf_write_s4;
  output pipe_sf_scrub_s4;
  output [WAY_W-1:0] pipe_sf_way_s4;
  output [ENTRY_W-1:0] pipe_sf_entry_s4;
  output pipe_sf_touch_s4;
  input [TRACKERS-1:0] trk_pipe_active;
  input [TRACKERS-1:0] trk_pipe_done;
  input trk_pipe_next_free_valid;
  input [TRK_W-1:0] trk_pipe_next_free_id;
  output pipe_trk_rsv_release_s4;
  output [TRK_W-1:0] pipe_trk_rsv_release_id_s4;
  input [TRK_W:0] trk_pipe_rsv_count;
  input [TRACKERS-1:0] trk_pipe_rsv_park;
  output pipe_trk_park_spare;
  input [EVICT_ENTRIES-1:0] evict_pipe_active;
  input [EVICT_ENTRIES-1:0] evict_pipe_done;
  input evict_pipe_avail;
  output pipe_trk_alloc_s4;
  output [TRK_W-1:0] pipe_trk_id_s4;
  output [REQ_OPC_W-1:0] pipe_trk_opcode_s4;
  output [NODE_W-1:0] pipe_trk_requester_s4;
  output [TXN_W-1:0] pipe_trk_txn_s4;
  output [ADDR_W-1:0] pipe_trk_addr_s4;
  output [MASK_W-1:0] pipe_trk_mask_s4;
  output [SF_SET_W_MAX-1:0] pipe_trk_set_s4;
  output [WAY_W-1:0] pipe_trk_way_s4;
  output pipe_trk_pinned_s4;
  output [1:0] pipe_trk_snp_kind_s4;
  output [AGENTS-1:0] pipe_trk_snp_vec_s4;
  output pipe_trk_owner_wait_s4;
  output [AGENT_W-1:0] pipe_trk_owner_s4;
  output pipe_trk_any_owner_s4;
  output pipe_trk_buf_valid_s4;
  output [DBUF_W-1:0] pipe_trk_buf_s4;
  output pipe_trk_mem_read_s4;
  output pipe_trk_read_after_s4;
  output [2:0] pipe_trk_grant_s4;
  output pipe_trk_fwd_s4;
  output [REQ_AMO_OP_W-1:0] pipe_trk_amo_op_s4;
  output [WORD_W-1:0] pipe_trk_amo_opa_s4;
  output [WORD_W-1:0] pipe_trk_amo_opb_s4;
  output pipe_trk_vic_s4;
  output [TRK_W-1:0] pipe_trk_vic_id_s4;
  output pipe_trk_vic_capture_s4;
  output [DAT_W-1:0] pipe_trk_vic_flit_s4;
  output [DBUF_W-1:0] pipe_trk_vic_buf_s4;
  output pipe_trk_vic_has_data_s4;
  output pipe_trk_vwr_s4;
  output [LINE_ADDR_W-1:0] pipe_trk_vwr_line_addr_s4;
  output [DBUF_W-1:0] pipe_trk_vwr_buf_s4;
  input trk_pipe_vwr_hit_s4;
  output pipe_evict_alloc_s4;
  output [LINE_ADDR_W-1:0] pipe_evict_line_s4;
  output [SF_SET_W_MAX-1:0] pipe_evict_set_s4;
  output [WAY_W-1:0] pipe_evict_way_s4;
  output [SF_STATE_W-1:0] pipe_evict_state_s4;
  output [AGENTS-1:0] pipe_evict_sharers_s4;
  output pipe_evict_clean_s4;
  output [EVICT_W-1:0] pipe_evict_clean_id_s4;
  output [AGENT_W-1:0] pipe_evict_clean_agent_s4;
  output pipe_evict_vic_s4;
  output [EVICT_W-1:0] pipe_evict_vic_id_s4;
  output [DAT_W-1:0] pipe_evict_vic_flit_s4;
  output [DBUF_W-1:0] pipe_evict_vic_buf_s4;
  output pipe_evict_vic_has_data_s4;
  output pipe_snp_valid_s4;
  output [1:0] pipe_snp_kind_s4;
  output [AGENTS-1:0] pipe_snp_vec_s4;
  output [XID_W-1:0] pipe_snp_xid_s4;
  output [ADDR_W-1:0] pipe_snp_addr_s4;
  output pipe_snp_fwd_s4;
  output [NODE_W-1:0] pipe_snp_fwd_node_s4;
  output [TXN_W-1:0] pipe_snp_fwd_txn_s4;
  input mem_pipe_rd_ok;
  output pipe_mem_rd_s4;
  output [LINE_ADDR_W-1:0] pipe_mem_rd_line_addr_s4;
  output pipe_mem_rd_mirror_s4;
  output [DBUF_W-1:0] pipe_mem_rd_buf_s4;
  output [MEM_TAG_W-1:0] pipe_mem_rd_tag_s4;
  output [MEM_CLASS_W-1:0] pipe_mem_rd_class_s4;
  input dbuf_pipe_avail;
  input dbuf_pipe_avail_dat_wait;
  input [DBUF_W-1:0] dbuf_pipe_line;
  output pipe_dbuf_alloc_s4;
  output pipe_dbuf_alloc_dat_wait_s4;
  input mout_pipe_room;
  input mout_pipe_mirrored;
  input mout_pipe_fill_en;
  input mout_early_ok;
  output [1:0] pipe_mout_rec_valid_s4;
  output [2*SNP_W-1:0] pipe_mout_rec_s4;
  output pipe_trk_mirrored_s4;
  output [1:0] pipe_trk_rec_count_s4;
  output pipe_trk_rec_hold_s4;
  output pipe_trk_fill_s4;
  output pipe_snp_mirrored_s4;
  output pipe_evict_mirrored_s4;
  output pipe_evict_rec_s4;
  output reg pipe_ras_err_valid;
  output reg [ERR_EVENT_W-1:0] pipe_ras_err_event;
  input take_woken;
  output park_pick_valid;
  output list_hold;
  output [PARK_W-1:0] park_pick_index;
  output [PARK_PAYLOAD_W-1:0] park_pick_payload;
  output [LINE_ADDR_W-1:0] park_pick_line;
  output [PARK_ENTRIES-1:0] park_entry_valid;
  output [PARK_ENTRIES*LINE_ADDR_W-1:0] park_entry_lines;
  output [PARK_W-1:0] park_free_index;
  output s4_alloc;
  output [TRK_W-1:0] s4_tracker;
  output s4_evict;
  output reg [EVICT_W-1:0] evict_next_id;
  output s4_park_new;
  output s4_pin;
  output [WAY_W-1:0] s4_pin_way;
  output [LINE_ADDR_W-1:0] s4_victim_line;
  output s4_release;
  output [PARK_W-1:0] s4_release_index;

  integer index;

  // Tracker facts the pipe keeps for VictimWB routing, written at allocation
  reg [TRACKERS-1:0] table_owner_wait;
  reg [TRACKERS-1:0] table_any_owner;
  reg [TRACKERS-1:0] table_owns;
  reg [TRACKERS-1:0] table_keeps;
  reg [AGENT_W-1:0] table_owner[0:TRACKERS-1];
  reg [AGENT_W-1:0] table_requester[0:TRACKERS-1];

  // Park list
  wire [PARK_ENTRIES-1:0] park_entry_tail;
  wire park_free_valid;
  wire [PARK_W:0] park_count;

  // Header fields
  wire [SET_W-1:0] set_s4 = line_s4[SET_W-1:0];
  wire [REQ_OPC_W-1:0] opcode_s4 = payload_s4[REQ_OPC_LSB+:REQ_OPC_W];
  wire [ADDR_W-1:0] req_addr_s4 = payload_s4[REQ_ADDR_LSB+:ADDR_W];
  wire [TXN_W-1:0] req_txn_s4 = payload_s4[REQ_TXN_LSB+:TXN_W];
  wire [TRK_W-1:0] rsv_id_s4 = payload_s4[REQ_RSV_TRK_LSB+:TRK_W];
  wire request_s4 = valid_s4 && !victim_s4 && !recall_s4;
  wire vic_s4 = valid_s4 && victim_s4;
  wire recall_op_s4 = valid_s4 && recall_s4;

  // Holder of the line
  wire [TRACKERS-1:0] trk_hold_now = trk_hold_s4 & ~trk_pipe_done & trk_pipe_active;
  wire [EVICT_ENTRIES-1:0] evict_hold_now = evict_hold_s4 & ~evict_pipe_done & evict_pipe_active;
  wire hold_any = |trk_hold_now || |evict_hold_now || |park_hold_s4;
  wire [TRK_W-1:0] hold_tracker;
  wire [EVICT_W-1:0] hold_evict;

  // Only the index of the lowest holder is used
  /* verilator lint_off PINCONNECTEMPTY */
  sch_lowest_set #(
      .N(TRACKERS),
      .INDEX_W(TRK_W)
  ) u_hold_tracker (
      .vector(trk_hold_now),
      .found (),
      .index (hold_tracker),
      .data  ({TRACKERS{1'b0}}),
      .pick  ()
  );

  sch_lowest_set #(
      .N(EVICT_ENTRIES),
      .INDEX_W(EVICT_W)
  ) u_hold_evict (
      .vector(evict_hold_now),
      .found (),
      .index (hold_evict),
      .data  ({EVICT_ENTRIES{1'b0}}),
      .pick  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // An eviction entry of a line can only be younger than a tracker of that line
  wire [XID_W-1:0] hold_xid = (|evict_hold_now) ? (EVICT_XID_BASE[XID_W-1:0] + {{(XID_W - EVICT_W) {1'b0}},
                                                                                 hold_evict}) :
      {1'b0, hold_tracker};

  // VictimWB routing from the holder's table row
  reg vic_trk_capture;
  reg vic_trk_park;
  reg vic_trk_keep;
  always @(*) begin
    vic_trk_capture = 1'b0;
    vic_trk_park = 1'b0;
    vic_trk_keep = 1'b0;
    for (index = 0; index < TRACKERS; index = index + 1) begin
      if (trk_hold_now[index]) begin
        vic_trk_capture = vic_trk_capture || table_any_owner[index] ||
            (table_owner_wait[index] && table_owner[index] == agent_s4);
        vic_trk_park = vic_trk_park || (table_owns[index] && table_requester[index] == agent_s4);
        vic_trk_keep = vic_trk_keep || (table_keeps[index] && table_requester[index] == agent_s4);
      end
    end
  end

  wire tracker_ok = reserved_s4 || trk_pipe_next_free_valid;
  wire [TRK_W-1:0] tracker_s4 = reserved_s4 ? rsv_id_s4 : trk_pipe_next_free_id;

  wire outcome_alloc;
  wire outcome_park;
  wire outcome_retry;
  wire outcome_wait;
  wire [SHORT_W-1:0] short_s4;
  wire sf_change;
  wire [WAY_W-1:0] sf_way;
  wire [SF_STATE_W-1:0] sf_state;
  wire [AGENTS-1:0] sf_sharers;
  wire sf_touch;
  wire evict_alloc;
  wire [1:0] snp_kind;
  wire [AGENTS-1:0] snp_vec;
  wire owner_wait;
  wire any_owner;
  wire buf_need;
  wire buf_dat_wait;
  wire mem_read;
  wire read_after;
  wire [2:0] grant;
  wire pinned;
  wire [REQ_OPC_W-1:0] opcode_out;
  wire fwd;
  wire vic_to_trk;
  wire vic_capture;
  wire vic_to_evict;
  wire vic_write;
  wire vic_unexpected;
  wire [1:0] rec_first;
  wire rec_grant;
  wire rec_evict;
  wire rec_hold;
  wire fill;

  // Mirroring state for this decision, from registers in sch_mout
  wire mirrored_s4 = (MIRROR_EN != 0) && mout_pipe_mirrored;
  wire fill_ok_s4 = (MIRROR_EN != 0) && mout_pipe_fill_en && nearby_s4;

  // Park entries promised to reservations
  // Every RetryGrant holds a park entry until its resend leaves S4. A grant
  // needs one spare entry and an unreserved header two, because both can
  // take one in the same cycle and the grant is not yet in the count.
  wire [TRK_W+1:0] park_claimed = {{(TRK_W + 1 - PARK_W) {1'b0}}, park_count} +
      {1'b0, trk_pipe_rsv_count};
  assign pipe_trk_park_spare = park_claimed < PARK_ENTRIES[TRK_W+1:0];
  wire park_open = park_claimed + 1'b1 < PARK_ENTRIES[TRK_W+1:0];
  // A replay's reservation holds no park entry, so a replay parks like a new header
  wire park_held_s4 = reserved_s4 && trk_pipe_rsv_park[rsv_id_s4];
  wire park_room_s4 = park_held_s4 ? park_free_valid : park_open;

  // Resources claimed by a waiting request
  // A header that holds a park entry waits there when it is short of a resource. While one
  // waiting entry holds the claim, what it was short of is refused to every other header, and a
  // free way only in the claim's own set.
  wire park_claim_valid;
  wire [PARK_W-1:0] park_claim_index;
  wire [SHORT_W-1:0] park_claim_short;
  wire wait_ok_s4 = woken_s4 || (park_held_s4 && park_free_valid);
  wire claim_own_s4 = woken_s4 && park_index_s4 == park_claim_index;
  wire [SET_W-1:0] claim_set = park_entry_lines[park_claim_index*LINE_ADDR_W+:SET_W];
  reg [SHORT_W-1:0] claim_block_s4;
  reg [SHORT_W-1:0] resource_free;

  // The retry list gets no reservation while a claim is held or the data buffer or record queue
  // is full. A replay then would only be refused and turned into a Retry round trip, and it keeps
  // its place in its agent's list instead.
  assign list_hold = park_claim_valid || !dbuf_pipe_avail || (mirrored_s4 && !mout_pipe_room);

  always @(*) begin
    claim_block_s4 = (park_claim_valid && !claim_own_s4) ? park_claim_short : {SHORT_W{1'b0}};
    claim_block_s4[SHORT_WAY] = claim_block_s4[SHORT_WAY] && claim_set == line_s4[SET_W-1:0];
    resource_free = {SHORT_W{1'b1}};
    // Room stays low in a drain while a tracker record waits on a full window, but no decision
    // after turn-off makes a record, so a claim for room must not outlive mirroring
    resource_free[SHORT_REC] = mout_pipe_room || !mirrored_s4;
    resource_free[SHORT_BUF] = dbuf_pipe_avail;
    resource_free[SHORT_BUF_CAP] = dbuf_pipe_avail_dat_wait;
    resource_free[SHORT_EVICT] = evict_pipe_avail;
  end

  // A victim write of this line still queued in the trackers orders nothing in the memory master,
  // so the read is left to the tracker, which waits for the write to be taken
  wire mem_rd_ok_s4 = mem_pipe_rd_ok && !trk_pipe_vwr_hit_s4;

  sch_pipe_decide #(
      .AMO_EN(AMO_EN),
      .DCT_EN(DCT_EN)
  ) u_decide (
      .is_request(request_s4),
      .is_victim(vic_s4),
      .is_recall(recall_op_s4),
      .opcode(opcode_s4),
      .requester(agent_s4),
      .woken(woken_s4),
      .hold_any(hold_any),
      .hit(hit_s4),
      .hit_way(hit_way_s4),
      .hit_state(hit_state_s4),
      .hit_sharers(hit_sharers_s4),
      .victim_ok(victim_ok_s4),
      .victim_way(victim_way_s4),
      .victim_state(victim_entry_s4[SF_STATE_LSB+:SF_STATE_W]),
      .tainted(tainted_s4),
      .tracker_ok(tracker_ok),
      .evict_avail(evict_pipe_avail),
      .dbuf_avail(dbuf_pipe_avail),
      .dbuf_avail_dat_wait(dbuf_pipe_avail_dat_wait),
      .mem_rd_ok(mem_rd_ok_s4),
      .park_room(park_room_s4),
      .vic_trk_capture(vic_trk_capture),
      .vic_trk_park(vic_trk_park),
      .vic_trk_keep(vic_trk_keep),
      .vic_evict(|evict_hold_now),
      .vic_has_data(vic_data_s4),
      .mirrored(mirrored_s4),
      .fill_ok(fill_ok_s4),
      .early_ok(mout_early_ok),
      .rec_room(mout_pipe_room),
      .wait_ok(wait_ok_s4),
      .blocked(claim_block_s4),
      .outcome_alloc(outcome_alloc),
      .outcome_park(outcome_park),
      .outcome_retry(outcome_retry),
      .outcome_wait(outcome_wait),
      .short(short_s4),
      .sf_change(sf_change),
      .sf_way(sf_way),
      .sf_state(sf_state),
      .sf_sharers(sf_sharers),
      .sf_touch(sf_touch),
      .evict_alloc(evict_alloc),
      .snp_kind(snp_kind),
      .snp_vec(snp_vec),
      .owner_wait(owner_wait),
      .any_owner(any_owner),
      .buf_need(buf_need),
      .buf_dat_wait(buf_dat_wait),
      .mem_read(mem_read),
      .read_after(read_after),
      .grant(grant),
      .pinned(pinned),
      .opcode_out(opcode_out),
      .fwd(fwd),
      .vic_to_trk(vic_to_trk),
      .vic_capture(vic_capture),
      .vic_to_evict(vic_to_evict),
      .vic_write(vic_write),
      .vic_unexpected(vic_unexpected),
      .rec_first(rec_first),
      .rec_grant(rec_grant),
      .rec_evict(rec_evict),
      .rec_hold(rec_hold),
      .fill(fill)
  );

  assign s4_alloc = outcome_alloc;
  assign s4_tracker = tracker_s4;
  assign s4_park_new = outcome_park && !woken_s4;
  assign s4_evict = evict_alloc;
  assign s4_pin = (outcome_alloc && pinned) || evict_alloc;
  assign s4_pin_way = sf_way;
  assign s4_victim_line = {victim_entry_s4[SF_TAG_LSB+:TAG_W], set_s4};
  assign s4_release = woken_s4 && (outcome_alloc || outcome_retry);
  assign s4_release_index = park_index_s4;

  // Park list. A parked header keeps only its request fields, the line is kept beside them.
  wire [PARK_PAYLOAD_W-1:0] park_payload;
  wire [PARK_BASE_W-1:0] park_base = {
    payload_s4[REQ_MASK_LSB+:MASK_W],
    payload_s4[REQ_RESEND_LSB],
    payload_s4[REQ_ADDR_LSB+:LINE_OFS_W],
    payload_s4[REQ_TXN_LSB+:TXN_W],
    payload_s4[REQ_SRC_LSB+:NODE_W],
    payload_s4[REQ_OPC_LSB+:REQ_OPC_W]
  };

  generate
    if (AMO_EN) begin : g_park_amo
      assign park_payload = {
        payload_s4[REQ_AMO_OP_LSB+:REQ_AMO_OP_W], payload_s4[REQ_OPA_LSB+:2*WORD_W], park_base
      };
    end else begin : g_park_plain
      assign park_payload = park_base;
    end
  endgenerate

  wire [PARK_ENTRIES-1:0] park_prev_vector = park_hold_s4 & park_entry_tail;
  wire [PARK_W-1:0] park_prev;

  // Only the index of the tail is used
  /* verilator lint_off PINCONNECTEMPTY */
  sch_lowest_set #(
      .N(PARK_ENTRIES),
      .INDEX_W(PARK_W)
  ) u_park_prev (
      .vector(park_prev_vector),
      .found (),
      .index (park_prev),
      .data  ({PARK_ENTRIES{1'b0}}),
      .pick  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  sch_pipe_park #(
      .PAYLOAD_W(PARK_PAYLOAD_W)
  ) u_park (
      .clk(clk),
      .rst_n(rst_n),
      .park_valid(s4_park_new),
      .park_payload(park_payload),
      .park_line(line_s4),
      .park_has_prev(|park_hold_s4),
      .park_prev(park_prev),
      .park_hold(!outcome_wait && !(|park_hold_s4)),
      .park_holder(hold_xid),
      .park_index(park_free_index),
      .repark_valid(outcome_park && woken_s4),
      .repark_index(park_index_s4),
      .repark_holder(hold_xid),
      .park_wait(outcome_wait),
      .repark_wait(outcome_wait),
      .wait_short(short_s4),
      .resource_free(resource_free),
      .release_valid(s4_release),
      .release_index(s4_release_index),
      .release_next_hold(s4_release && outcome_alloc),
      .release_next_holder({1'b0, tracker_s4}),
      .done_xid({evict_pipe_done, trk_pipe_done}),
      .pick_take(take_woken),
      .pick_valid(park_pick_valid),
      .pick_index(park_pick_index),
      .pick_payload(park_pick_payload),
      .pick_line(park_pick_line),
      .entry_valid(park_entry_valid),
      .entry_tail(park_entry_tail),
      .entry_lines(park_entry_lines),
      .free_valid(park_free_valid),
      .free_index(park_free_index),
      .entry_count(park_count),
      .claim_valid(park_claim_valid),
      .claim_index(park_claim_index),
      .claim_short(park_claim_short)
  );

  // The eviction buffer gives a new victim its lowest free entry, chosen a cycle ahead. We follow
  // the same pick here so that younger headers of the victim line know which entry to wait for.
  wire [EVICT_W-1:0] evict_free_low;
  wire [EVICT_ENTRIES-1:0] s4_evict_bit = {{(EVICT_ENTRIES - 1) {1'b0}}, 1'b1} << evict_next_id;
  wire [EVICT_ENTRIES-1:0] evict_free = ~evict_pipe_active & ~(evict_alloc ? s4_evict_bit : {EVICT_ENTRIES{1'b0}});

  // Only the index of the free entry is used
  /* verilator lint_off PINCONNECTEMPTY */
  sch_lowest_set #(
      .N(EVICT_ENTRIES),
      .INDEX_W(EVICT_W)
  ) u_evict_free (
      .vector(evict_free),
      .found (),
      .index (evict_free_low),
      .data  ({EVICT_ENTRIES{1'b0}}),
      .pick  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_next_id <= {EVICT_W{1'b0}};
    end else begin
      evict_next_id <= evict_free_low;
    end
  end

  // Tracker table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_owner_wait <= {TRACKERS{1'b0}};
      table_any_owner <= {TRACKERS{1'b0}};
      table_owns <= {TRACKERS{1'b0}};
      table_keeps <= {TRACKERS{1'b0}};
    end else if (outcome_alloc) begin
      table_owner_wait[tracker_s4] <= owner_wait;
      table_any_owner[tracker_s4] <= any_owner;
      table_owns[tracker_s4] <= opcode_out == REQ_RD_OWN || opcode_out == REQ_UPGRADE;
      table_keeps[tracker_s4] <= opcode_out == REQ_RD_SHARED || opcode_out == REQ_RD_OWN ||
          opcode_out == REQ_UPGRADE;
    end
  end

  always @(posedge clk) begin
    if (outcome_alloc) begin
      table_owner[tracker_s4] <= owner_s4;
      table_requester[tracker_s4] <= agent_s4;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S4 dispatch

  assign pipe_sf_write_s4 = valid_s4 && (sf_change || ecc_s4);
  assign pipe_sf_scrub_s4 = !sf_change;
  assign pipe_sf_way_s4 = sf_way;
  assign pipe_sf_entry_s4 = {
    line_s4[LINE_ADDR_W-1:SET_W], sf_state, {SF_CLASS_W{1'b0}}, sf_sharers
  };
  assign pipe_sf_touch_s4 = sf_touch;

  assign pipe_ing_retry_valid = outcome_retry;
  assign pipe_ing_retry_agent = payload_s4[REQ_SRC_LSB+:AGENT_W];
  assign pipe_ing_retry_txn = req_txn_s4;
  assign pipe_ing_retry_addr = req_addr_s4;

  // A reservation is released by the header that it was claimed for, whenever that leaves S4
  // without allocating
  assign pipe_trk_rsv_release_s4 = request_s4 && reserved_s4 && !outcome_alloc;
  assign pipe_trk_rsv_release_id_s4 = rsv_id_s4;

  assign pipe_trk_alloc_s4 = outcome_alloc;
  assign pipe_trk_id_s4 = tracker_s4;
  assign pipe_trk_opcode_s4 = opcode_out;
  assign pipe_trk_requester_s4 = payload_s4[REQ_SRC_LSB+:NODE_W];
  assign pipe_trk_txn_s4 = req_txn_s4;
  assign pipe_trk_addr_s4 = req_addr_s4;
  assign pipe_trk_mask_s4 = payload_s4[REQ_MASK_LSB+:MASK_W];
  assign pipe_trk_set_s4 = {{(SF_SET_W_MAX - SET_W) {1'b0}}, set_s4};
  assign pipe_trk_way_s4 = sf_way;
  assign pipe_trk_pinned_s4 = pinned;
  assign pipe_trk_snp_kind_s4 = snp_kind;
  assign pipe_trk_snp_vec_s4 = snp_vec;
  assign pipe_trk_owner_wait_s4 = owner_wait;
  assign pipe_trk_owner_s4 = owner_s4;
  assign pipe_trk_any_owner_s4 = any_owner;
  assign pipe_trk_buf_valid_s4 = buf_need;
  assign pipe_trk_buf_s4 = dbuf_pipe_line;
  assign pipe_trk_mem_read_s4 = mem_read;
  assign pipe_trk_read_after_s4 = read_after;
  assign pipe_trk_grant_s4 = grant;
  assign pipe_trk_fwd_s4 = fwd;
  assign pipe_trk_amo_op_s4 = payload_s4[REQ_AMO_OP_LSB+:REQ_AMO_OP_W];
  assign pipe_trk_amo_opa_s4 = payload_s4[REQ_OPA_LSB+:WORD_W];
  assign pipe_trk_amo_opb_s4 = payload_s4[REQ_OPB_LSB+:WORD_W];

  assign pipe_snp_valid_s4 = outcome_alloc && snp_kind != 2'd0;
  assign pipe_snp_kind_s4 = snp_kind;
  assign pipe_snp_vec_s4 = snp_vec;
  assign pipe_snp_xid_s4 = {1'b0, tracker_s4};
  assign pipe_snp_addr_s4 = req_addr_s4;
  assign pipe_snp_fwd_s4 = fwd;
  assign pipe_snp_fwd_node_s4 = payload_s4[REQ_SRC_LSB+:NODE_W];
  assign pipe_snp_fwd_txn_s4 = req_txn_s4;

  assign pipe_mem_rd_s4 = outcome_alloc && mem_read;
  assign pipe_mem_rd_line_addr_s4 = line_s4;
  assign pipe_mem_rd_mirror_s4 = 1'b0;
  assign pipe_mem_rd_buf_s4 = dbuf_pipe_line;
  assign pipe_mem_rd_tag_s4 = {{(MEM_TAG_W - TRK_W) {1'b0}}, tracker_s4};
  assign pipe_mem_rd_class_s4 = MEM_CLASS_HOME;

  assign pipe_dbuf_alloc_s4 = outcome_alloc && buf_need;
  assign pipe_dbuf_alloc_dat_wait_s4 = buf_dat_wait;

  assign pipe_evict_alloc_s4 = evict_alloc;
  assign pipe_evict_line_s4 = s4_victim_line;
  assign pipe_evict_set_s4 = {{(SF_SET_W_MAX - SET_W) {1'b0}}, set_s4};
  assign pipe_evict_way_s4 = victim_way_s4;
  assign pipe_evict_state_s4 = victim_entry_s4[SF_STATE_LSB+:SF_STATE_W];
  assign pipe_evict_sharers_s4 = victim_entry_s4[SF_SHARERS_LSB+:AGENTS];

  wire [DAT_W-1:0] vic_flit_s4 = {{(DAT_W - VIC_HDR_W) {1'b0}}, payload_s4[VIC_HDR_W-1:0]};

  assign pipe_trk_vic_s4 = vic_to_trk;
  assign pipe_trk_vic_id_s4 = hold_tracker;
  assign pipe_trk_vic_capture_s4 = vic_capture;
  assign pipe_trk_vic_flit_s4 = vic_flit_s4;
  assign pipe_trk_vic_buf_s4 = vic_buf_s4;
  assign pipe_trk_vic_has_data_s4 = vic_data_s4;

  // A CleanEvict also leaves the eviction entry that holds its line
  assign pipe_evict_clean_s4 = request_s4 && opcode_s4 == REQ_CLEAN_EVICT && |evict_hold_now;
  assign pipe_evict_clean_id_s4 = hold_evict;
  assign pipe_evict_clean_agent_s4 = agent_s4;

  assign pipe_evict_vic_s4 = vic_to_evict;
  assign pipe_evict_vic_id_s4 = hold_evict;
  assign pipe_evict_vic_flit_s4 = vic_flit_s4;
  assign pipe_evict_vic_buf_s4 = vic_buf_s4;
  assign pipe_evict_vic_has_data_s4 = vic_data_s4;

  assign pipe_trk_vwr_s4 = vic_write;
  assign pipe_trk_vwr_line_addr_s4 = line_s4;
  assign pipe_trk_vwr_buf_s4 = vic_buf_s4;

  // Mirror records
  wire [1:0] trk_rec_count;

  sch_pipe_rec #(
      .SF_SETS(SF_SETS)
  ) u_rec (
      .alloc(outcome_alloc),
      .evict_alloc(evict_alloc),
      .rec_first(rec_first),
      .rec_grant(rec_grant),
      .rec_evict(rec_evict),
      .line(line_s4),
      .way(sf_way),
      .hit_way(hit_way_s4),
      .owner(owner_s4),
      .requester(agent_s4),
      .txn(req_txn_s4),
      .tracker(tracker_s4),
      .victim_line(s4_victim_line),
      .victim_way(victim_way_s4),
      .victim_sharers(victim_entry_s4[SF_SHARERS_LSB+:AGENTS]),
      .evict_id(evict_next_id),
      .rec_valid(pipe_mout_rec_valid_s4),
      .rec_flits(pipe_mout_rec_s4),
      .trk_rec_count(trk_rec_count)
  );

  assign pipe_trk_mirrored_s4 = mirrored_s4;
  assign pipe_trk_rec_count_s4 = trk_rec_count;
  assign pipe_trk_rec_hold_s4 = rec_hold;
  assign pipe_trk_fill_s4 = fill;
  assign pipe_snp_mirrored_s4 = mirrored_s4;
  assign pipe_evict_mirrored_s4 = mirrored_s4;
  assign pipe_evict_rec_s4 = rec_evict;

  // Error event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_ras_err_valid <= 1'b0;
      pipe_ras_err_event <= {ERR_EVENT_W{1'b0}};
    end else begin
      pipe_ras_err_valid <= vic_unexpected;
      if (vic_unexpected) begin
        pipe_ras_err_event <= {
          ERR_DAT_UNEXPECTED,
          payload_s4[DAT_ADDR_LSB+:ADDR_W],
          payload_s4[DAT_SRC_LSB+:NODE_W],
          {ERR_ID_W{1'b0}}
        };
      end
    end
  end

endmodule
