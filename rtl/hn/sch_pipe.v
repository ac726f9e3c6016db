// Request pipeline. S0 picks one header a cycle (handed-back victims, woken parked requests,
// victims and requests from ingress) and takes its tracker credit. S1 looks up the snoop filter
// and searches trackers, eviction entries and the park list for the same line and set, S2 and S3
// wait for the SF row and its victim pick, and S4 decides and dispatches. Same-line holders and
// way pins found in S1 are kept current by forwarding completions and every S4 outcome. S0 is
// in sch_pipe_pick, S1 to S3 in sch_pipe_look and S4 in sch_pipe_dispatch.

module sch_pipe (
    clk,
    rst_n,
    sf_init_done,
    ing_pipe_req_valid,
    ing_pipe_req_flit,
    pipe_ing_req_ready,
    ing_pipe_vic_valid,
    ing_pipe_vic_flit,
    ing_pipe_vic_buf,
    ing_pipe_vic_has_data,
    pipe_ing_vic_ready,
    pipe_ing_retry_valid,
    pipe_ing_retry_agent,
    pipe_ing_retry_txn,
    pipe_ing_retry_addr,
    pipe_ing_credit_ok,
    pipe_sf_lookup_s1,
    pipe_sf_set_s1,
    pipe_sf_tag_s1,
    sf_pipe_stall_s1,
    pipe_sf_hold_s2,
    pipe_sf_pin_s3,
    pipe_sf_recall_s3,
    sf_pipe_occupied_s3,
    sf_pipe_hit_s3,
    sf_pipe_hit_way_s3,
    sf_pipe_hit_entry_s3,
    sf_pipe_victim_ok_s3,
    sf_pipe_victim_way_s3,
    sf_pipe_victim_entry_s3,
    sf_pipe_tainted_s3,
    sf_pipe_ecc_s3,
    pipe_sf_write_s4,
    pipe_sf_scrub_s4,
    pipe_sf_way_s4,
    pipe_sf_entry_s4,
    pipe_sf_touch_s4,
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
    pipe_trk_rsv_claim,
    pipe_trk_rsv_open,
    trk_pipe_rsv_valid,
    trk_pipe_rsv_agent,
    trk_pipe_rsv_txn,
    pipe_trk_rsv_release_s4,
    pipe_trk_rsv_release_id_s4,
    trk_pipe_rsv_count,
    trk_pipe_rsv_park,
    pipe_trk_park_spare,
    evict_pipe_active,
    evict_pipe_line,
    evict_pipe_set,
    evict_pipe_way,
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
    pipe_trk_line_s3,
    trk_pipe_vwr_hit_s4,
    trk_pipe_vic_wake_valid,
    trk_pipe_vic_wake_flit,
    trk_pipe_vic_wake_buf,
    trk_pipe_vic_wake_has_data,
    pipe_trk_vic_wake_ready,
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
    ras_pipe_nearby_mask,
    pipe_mout_rec_valid_s4,
    pipe_mout_rec_s4,
    pipe_trk_mirrored_s4,
    pipe_trk_rec_count_s4,
    pipe_trk_rec_hold_s4,
    pipe_trk_fill_s4,
    pipe_snp_mirrored_s4,
    pipe_evict_mirrored_s4,
    pipe_evict_rec_s4,
    mout_fo_draining,
    fo_recall_done,
    pipe_ras_err_valid,
    pipe_ras_err_event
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
  localparam PARK_BASE_W = REQ_OPC_W + NODE_W + TXN_W + LINE_OFS_W + 1 + MASK_W;
  localparam PARK_AMO_W = AMO_EN ? REQ_AMO_OP_W + 2 * WORD_W : 0;
  localparam PARK_PAYLOAD_W = PARK_BASE_W + PARK_AMO_W;

  input clk;
  input rst_n;
  input sf_init_done;
  input ing_pipe_req_valid;
  input [REQ_W-1:0] ing_pipe_req_flit;
  output pipe_ing_req_ready;
  input ing_pipe_vic_valid;
  input [DAT_W-1:0] ing_pipe_vic_flit;
  input [DBUF_W-1:0] ing_pipe_vic_buf;
  input ing_pipe_vic_has_data;
  output pipe_ing_vic_ready;
  output pipe_ing_retry_valid;
  output [AGENT_W-1:0] pipe_ing_retry_agent;
  output [TXN_W-1:0] pipe_ing_retry_txn;
  output [ADDR_W-1:0] pipe_ing_retry_addr;
  output pipe_ing_credit_ok;
  output pipe_sf_lookup_s1;
  output [SET_W-1:0] pipe_sf_set_s1;
  output [TAG_W-1:0] pipe_sf_tag_s1;
  input sf_pipe_stall_s1;
  output pipe_sf_hold_s2;
  output [SF_WAYS-1:0] pipe_sf_pin_s3;
  output pipe_sf_recall_s3;
  input sf_pipe_occupied_s3;
  input sf_pipe_hit_s3;
  input [WAY_W-1:0] sf_pipe_hit_way_s3;
  input [ENTRY_W-1:0] sf_pipe_hit_entry_s3;
  input sf_pipe_victim_ok_s3;
  input [WAY_W-1:0] sf_pipe_victim_way_s3;
  input [ENTRY_W-1:0] sf_pipe_victim_entry_s3;
  input sf_pipe_tainted_s3;
  input sf_pipe_ecc_s3;
  output pipe_sf_write_s4;
  output pipe_sf_scrub_s4;
  output [WAY_W-1:0] pipe_sf_way_s4;
  output [ENTRY_W-1:0] pipe_sf_entry_s4;
  output pipe_sf_touch_s4;
  input [TRACKERS-1:0] trk_pipe_active;
  input [TRACKERS*LINE_ADDR_W-1:0] trk_pipe_line;
  input [TRACKERS*SF_SET_W_MAX-1:0] trk_pipe_set;
  input [TRACKERS*WAY_W-1:0] trk_pipe_way;
  input [TRACKERS-1:0] trk_pipe_pinned;
  input [TRACKERS-1:0] trk_pipe_done;
  input [TRK_W:0] trk_pipe_free_count;
  input trk_pipe_next_free_valid;
  input [TRK_W-1:0] trk_pipe_next_free_id;
  output [TRK_W-1:0] pipe_trk_rsv_id;
  output pipe_trk_rsv_claim;
  output pipe_trk_rsv_open;
  input trk_pipe_rsv_valid;
  input [AGENT_W-1:0] trk_pipe_rsv_agent;
  input [TXN_W-1:0] trk_pipe_rsv_txn;
  output pipe_trk_rsv_release_s4;
  output [TRK_W-1:0] pipe_trk_rsv_release_id_s4;
  input [TRK_W:0] trk_pipe_rsv_count;
  input [TRACKERS-1:0] trk_pipe_rsv_park;
  output pipe_trk_park_spare;
  input [EVICT_ENTRIES-1:0] evict_pipe_active;
  input [EVICT_ENTRIES*LINE_ADDR_W-1:0] evict_pipe_line;
  input [EVICT_ENTRIES*SF_SET_W_MAX-1:0] evict_pipe_set;
  input [EVICT_ENTRIES*WAY_W-1:0] evict_pipe_way;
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
  output [LINE_ADDR_W-1:0] pipe_trk_line_s3;
  input trk_pipe_vwr_hit_s4;
  input trk_pipe_vic_wake_valid;
  input [DAT_W-1:0] trk_pipe_vic_wake_flit;
  input [DBUF_W-1:0] trk_pipe_vic_wake_buf;
  input trk_pipe_vic_wake_has_data;
  output pipe_trk_vic_wake_ready;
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
  input [AGENTS-1:0] ras_pipe_nearby_mask;
  output [1:0] pipe_mout_rec_valid_s4;
  output [2*SNP_W-1:0] pipe_mout_rec_s4;
  output pipe_trk_mirrored_s4;
  output [1:0] pipe_trk_rec_count_s4;
  output pipe_trk_rec_hold_s4;
  output pipe_trk_fill_s4;
  output pipe_snp_mirrored_s4;
  output pipe_evict_mirrored_s4;
  output pipe_evict_rec_s4;
  input mout_fo_draining;
  output fo_recall_done;
  output pipe_ras_err_valid;
  output [ERR_EVENT_W-1:0] pipe_ras_err_event;

  // S0 and S1
  wire take_woken;
  wire advance_s1;
  wire valid_s1;
  wire victim_s1;
  wire woken_s1;
  wire [PARK_W-1:0] park_index_s1;
  wire credit_s1;
  wire reserved_s1;
  wire [REQ_W-1:0] payload_s1;
  wire [DBUF_W-1:0] vic_buf_s1;
  wire vic_data_s1;
  wire [LINE_ADDR_W-1:0] line_s1;
  wire [AGENT_W-1:0] agent_s1;
  wire recall_s1;
  wire recall_valid;
  wire [SET_W-1:0] recall_set;

  // S2 to S4
  wire hold_s2;
  wire credit_s2;
  wire credit_s3;
  wire [LINE_ADDR_W-1:0] line_s3;
  wire request_s2_s3;
  wire busy_s2_s3;
  wire valid_s4;
  wire victim_s4;
  wire recall_s4;
  wire occupied_s4;
  wire woken_s4;
  wire [PARK_W-1:0] park_index_s4;
  wire credit_s4;
  wire reserved_s4;
  wire [REQ_W-1:0] payload_s4;
  wire [DBUF_W-1:0] vic_buf_s4;
  wire vic_data_s4;
  wire [LINE_ADDR_W-1:0] line_s4;
  wire [AGENT_W-1:0] agent_s4;
  wire [TRACKERS-1:0] trk_hold_s4;
  wire [EVICT_ENTRIES-1:0] evict_hold_s4;
  wire [PARK_ENTRIES-1:0] park_hold_s4;
  wire hit_s4;
  wire [WAY_W-1:0] hit_way_s4;
  wire [SF_STATE_W-1:0] hit_state_s4;
  wire [AGENTS-1:0] hit_sharers_s4;
  wire [AGENT_W-1:0] owner_s4;
  wire victim_ok_s4;
  wire [WAY_W-1:0] victim_way_s4;
  // verilator lint_off UNUSEDSIGNAL
  // The class of the victim is not needed by the eviction entry
  wire [ENTRY_W-1:0] victim_entry_s4;
  // verilator lint_on UNUSEDSIGNAL
  wire tainted_s4;
  wire ecc_s4;
  wire nearby_s4;

  // Park list
  wire park_pick_valid;
  wire [PARK_W-1:0] park_pick_index;
  wire [PARK_PAYLOAD_W-1:0] park_pick_payload;
  wire [LINE_ADDR_W-1:0] park_pick_line;
  wire [PARK_ENTRIES-1:0] park_entry_valid;
  wire [PARK_ENTRIES*LINE_ADDR_W-1:0] park_entry_lines;
  wire [PARK_W-1:0] park_free_index;

  // S4 results used by the forwarding in S1..S3
  wire [EVICT_W-1:0] evict_next_id;
  wire s4_alloc;
  wire [TRK_W-1:0] s4_tracker;
  wire s4_park_new;
  wire s4_evict;
  wire s4_pin;
  wire [WAY_W-1:0] s4_pin_way;
  wire [LINE_ADDR_W-1:0] s4_victim_line;
  wire s4_release;
  wire [PARK_W-1:0] s4_release_index;

  // ---------------------------------------------------------------------------------------------
  // S0 source pick

  sch_pipe_pick #(
      .AMO_EN(AMO_EN)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .sf_init_done(sf_init_done),
      .ing_pipe_req_valid(ing_pipe_req_valid),
      .ing_pipe_req_flit(ing_pipe_req_flit),
      .pipe_ing_req_ready(pipe_ing_req_ready),
      .ing_pipe_vic_valid(ing_pipe_vic_valid),
      .ing_pipe_vic_flit(ing_pipe_vic_flit),
      .ing_pipe_vic_buf(ing_pipe_vic_buf),
      .ing_pipe_vic_has_data(ing_pipe_vic_has_data),
      .pipe_ing_vic_ready(pipe_ing_vic_ready),
      .pipe_ing_credit_ok(pipe_ing_credit_ok),
      .trk_pipe_vic_wake_valid(trk_pipe_vic_wake_valid),
      .trk_pipe_vic_wake_flit(trk_pipe_vic_wake_flit),
      .trk_pipe_vic_wake_buf(trk_pipe_vic_wake_buf),
      .trk_pipe_vic_wake_has_data(trk_pipe_vic_wake_has_data),
      .pipe_trk_vic_wake_ready(pipe_trk_vic_wake_ready),
      .trk_pipe_free_count(trk_pipe_free_count),
      .pipe_trk_rsv_id(pipe_trk_rsv_id),
      .pipe_trk_rsv_claim(pipe_trk_rsv_claim),
      .pipe_trk_rsv_open(pipe_trk_rsv_open),
      .trk_pipe_rsv_valid(trk_pipe_rsv_valid),
      .trk_pipe_rsv_agent(trk_pipe_rsv_agent),
      .trk_pipe_rsv_txn(trk_pipe_rsv_txn),
      .park_pick_valid(park_pick_valid),
      .park_pick_index(park_pick_index),
      .park_pick_payload(park_pick_payload),
      .park_pick_line(park_pick_line),
      .sf_pipe_stall_s1(sf_pipe_stall_s1),
      .hold_s2(hold_s2),
      .credit_s2(credit_s2),
      .credit_s3(credit_s3),
      .credit_s4(credit_s4),
      .recall_valid(recall_valid),
      .recall_line({{(LINE_ADDR_W - SET_W) {1'b0}}, recall_set}),
      .take_woken(take_woken),
      .advance_s1(advance_s1),
      .valid_s1(valid_s1),
      .victim_s1(victim_s1),
      .woken_s1(woken_s1),
      .park_index_s1(park_index_s1),
      .credit_s1(credit_s1),
      .reserved_s1(reserved_s1),
      .payload_s1(payload_s1),
      .vic_buf_s1(vic_buf_s1),
      .vic_data_s1(vic_data_s1),
      .line_s1(line_s1),
      .agent_s1(agent_s1),
      .recall_s1(recall_s1)
  );

  // ---------------------------------------------------------------------------------------------
  // S1 to S3: lookup, CAMs and SF row

  sch_pipe_look #(
      .SF_SETS(SF_SETS)
  ) u_look (
      .clk(clk),
      .rst_n(rst_n),
      .advance_s1(advance_s1),
      .valid_s1(valid_s1),
      .victim_s1(victim_s1),
      .woken_s1(woken_s1),
      .park_index_s1(park_index_s1),
      .credit_s1(credit_s1),
      .reserved_s1(reserved_s1),
      .payload_s1(payload_s1),
      .vic_buf_s1(vic_buf_s1),
      .vic_data_s1(vic_data_s1),
      .line_s1(line_s1),
      .agent_s1(agent_s1),
      .recall_s1(recall_s1),
      .pipe_sf_lookup_s1(pipe_sf_lookup_s1),
      .pipe_sf_set_s1(pipe_sf_set_s1),
      .pipe_sf_tag_s1(pipe_sf_tag_s1),
      .pipe_sf_hold_s2(pipe_sf_hold_s2),
      .pipe_sf_pin_s3(pipe_sf_pin_s3),
      .pipe_sf_recall_s3(pipe_sf_recall_s3),
      .sf_pipe_occupied_s3(sf_pipe_occupied_s3),
      .sf_pipe_hit_s3(sf_pipe_hit_s3),
      .sf_pipe_hit_way_s3(sf_pipe_hit_way_s3),
      .sf_pipe_hit_entry_s3(sf_pipe_hit_entry_s3),
      .sf_pipe_victim_ok_s3(sf_pipe_victim_ok_s3),
      .sf_pipe_victim_way_s3(sf_pipe_victim_way_s3),
      .sf_pipe_victim_entry_s3(sf_pipe_victim_entry_s3),
      .sf_pipe_tainted_s3(sf_pipe_tainted_s3),
      .sf_pipe_ecc_s3(sf_pipe_ecc_s3),
      .trk_pipe_active(trk_pipe_active),
      .trk_pipe_line(trk_pipe_line),
      .trk_pipe_set(trk_pipe_set),
      .trk_pipe_way(trk_pipe_way),
      .trk_pipe_pinned(trk_pipe_pinned),
      .trk_pipe_done(trk_pipe_done),
      .evict_pipe_active(evict_pipe_active),
      .evict_pipe_line(evict_pipe_line),
      .evict_pipe_set(evict_pipe_set),
      .evict_pipe_way(evict_pipe_way),
      .evict_pipe_done(evict_pipe_done),
      .park_entry_valid(park_entry_valid),
      .park_entry_lines(park_entry_lines),
      .ras_pipe_nearby_mask(ras_pipe_nearby_mask),
      .s4_alloc(s4_alloc),
      .s4_tracker(s4_tracker),
      .s4_evict(s4_evict),
      .s4_evict_id(evict_next_id),
      .s4_park_new(s4_park_new),
      .s4_park_index(park_free_index),
      .s4_pin(s4_pin),
      .s4_pin_way(s4_pin_way),
      .s4_victim_line(s4_victim_line),
      .s4_release(s4_release),
      .s4_release_index(s4_release_index),
      .hold_s2(hold_s2),
      .credit_s2(credit_s2),
      .credit_s3(credit_s3),
      .line_s3(line_s3),
      .request_s2_s3(request_s2_s3),
      .busy_s2_s3(busy_s2_s3),
      .valid_s4(valid_s4),
      .victim_s4(victim_s4),
      .recall_s4(recall_s4),
      .occupied_s4(occupied_s4),
      .woken_s4(woken_s4),
      .park_index_s4(park_index_s4),
      .credit_s4(credit_s4),
      .reserved_s4(reserved_s4),
      .payload_s4(payload_s4),
      .vic_buf_s4(vic_buf_s4),
      .vic_data_s4(vic_data_s4),
      .line_s4(line_s4),
      .agent_s4(agent_s4),
      .trk_hold_s4(trk_hold_s4),
      .evict_hold_s4(evict_hold_s4),
      .park_hold_s4(park_hold_s4),
      .hit_s4(hit_s4),
      .hit_way_s4(hit_way_s4),
      .hit_state_s4(hit_state_s4),
      .hit_sharers_s4(hit_sharers_s4),
      .owner_s4(owner_s4),
      .victim_ok_s4(victim_ok_s4),
      .victim_way_s4(victim_way_s4),
      .victim_entry_s4(victim_entry_s4),
      .tainted_s4(tainted_s4),
      .ecc_s4(ecc_s4),
      .nearby_s4(nearby_s4)
  );

  // ---------------------------------------------------------------------------------------------
  // S4 decision and dispatch

  sch_pipe_dispatch #(
      .MIRROR_EN(MIRROR_EN),
      .DCT_EN(DCT_EN),
      .AMO_EN(AMO_EN),
      .SF_SETS(SF_SETS)
  ) u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .valid_s4(valid_s4),
      .victim_s4(victim_s4),
      .recall_s4(recall_s4),
      .woken_s4(woken_s4),
      .park_index_s4(park_index_s4),
      .reserved_s4(reserved_s4),
      .payload_s4(payload_s4),
      .vic_buf_s4(vic_buf_s4),
      .vic_data_s4(vic_data_s4),
      .line_s4(line_s4),
      .agent_s4(agent_s4),
      .trk_hold_s4(trk_hold_s4),
      .evict_hold_s4(evict_hold_s4),
      .park_hold_s4(park_hold_s4),
      .hit_s4(hit_s4),
      .hit_way_s4(hit_way_s4),
      .hit_state_s4(hit_state_s4),
      .hit_sharers_s4(hit_sharers_s4),
      .owner_s4(owner_s4),
      .victim_ok_s4(victim_ok_s4),
      .victim_way_s4(victim_way_s4),
      .victim_entry_s4(victim_entry_s4),
      .tainted_s4(tainted_s4),
      .ecc_s4(ecc_s4),
      .nearby_s4(nearby_s4),
      .pipe_ing_retry_valid(pipe_ing_retry_valid),
      .pipe_ing_retry_agent(pipe_ing_retry_agent),
      .pipe_ing_retry_txn(pipe_ing_retry_txn),
      .pipe_ing_retry_addr(pipe_ing_retry_addr),
      .pipe_sf_write_s4(pipe_sf_write_s4),
      .pipe_sf_scrub_s4(pipe_sf_scrub_s4),
      .pipe_sf_way_s4(pipe_sf_way_s4),
      .pipe_sf_entry_s4(pipe_sf_entry_s4),
      .pipe_sf_touch_s4(pipe_sf_touch_s4),
      .trk_pipe_active(trk_pipe_active),
      .trk_pipe_done(trk_pipe_done),
      .trk_pipe_next_free_valid(trk_pipe_next_free_valid),
      .trk_pipe_next_free_id(trk_pipe_next_free_id),
      .pipe_trk_rsv_release_s4(pipe_trk_rsv_release_s4),
      .pipe_trk_rsv_release_id_s4(pipe_trk_rsv_release_id_s4),
      .trk_pipe_rsv_count(trk_pipe_rsv_count),
      .trk_pipe_rsv_park(trk_pipe_rsv_park),
      .pipe_trk_park_spare(pipe_trk_park_spare),
      .evict_pipe_active(evict_pipe_active),
      .evict_pipe_done(evict_pipe_done),
      .evict_pipe_avail(evict_pipe_avail),
      .pipe_trk_alloc_s4(pipe_trk_alloc_s4),
      .pipe_trk_id_s4(pipe_trk_id_s4),
      .pipe_trk_opcode_s4(pipe_trk_opcode_s4),
      .pipe_trk_requester_s4(pipe_trk_requester_s4),
      .pipe_trk_txn_s4(pipe_trk_txn_s4),
      .pipe_trk_addr_s4(pipe_trk_addr_s4),
      .pipe_trk_mask_s4(pipe_trk_mask_s4),
      .pipe_trk_set_s4(pipe_trk_set_s4),
      .pipe_trk_way_s4(pipe_trk_way_s4),
      .pipe_trk_pinned_s4(pipe_trk_pinned_s4),
      .pipe_trk_snp_kind_s4(pipe_trk_snp_kind_s4),
      .pipe_trk_snp_vec_s4(pipe_trk_snp_vec_s4),
      .pipe_trk_owner_wait_s4(pipe_trk_owner_wait_s4),
      .pipe_trk_owner_s4(pipe_trk_owner_s4),
      .pipe_trk_any_owner_s4(pipe_trk_any_owner_s4),
      .pipe_trk_buf_valid_s4(pipe_trk_buf_valid_s4),
      .pipe_trk_buf_s4(pipe_trk_buf_s4),
      .pipe_trk_mem_read_s4(pipe_trk_mem_read_s4),
      .pipe_trk_read_after_s4(pipe_trk_read_after_s4),
      .pipe_trk_grant_s4(pipe_trk_grant_s4),
      .pipe_trk_fwd_s4(pipe_trk_fwd_s4),
      .pipe_trk_amo_op_s4(pipe_trk_amo_op_s4),
      .pipe_trk_amo_opa_s4(pipe_trk_amo_opa_s4),
      .pipe_trk_amo_opb_s4(pipe_trk_amo_opb_s4),
      .pipe_trk_vic_s4(pipe_trk_vic_s4),
      .pipe_trk_vic_id_s4(pipe_trk_vic_id_s4),
      .pipe_trk_vic_capture_s4(pipe_trk_vic_capture_s4),
      .pipe_trk_vic_flit_s4(pipe_trk_vic_flit_s4),
      .pipe_trk_vic_buf_s4(pipe_trk_vic_buf_s4),
      .pipe_trk_vic_has_data_s4(pipe_trk_vic_has_data_s4),
      .pipe_trk_vwr_s4(pipe_trk_vwr_s4),
      .pipe_trk_vwr_line_addr_s4(pipe_trk_vwr_line_addr_s4),
      .pipe_trk_vwr_buf_s4(pipe_trk_vwr_buf_s4),
      .trk_pipe_vwr_hit_s4(trk_pipe_vwr_hit_s4),
      .pipe_evict_alloc_s4(pipe_evict_alloc_s4),
      .pipe_evict_line_s4(pipe_evict_line_s4),
      .pipe_evict_set_s4(pipe_evict_set_s4),
      .pipe_evict_way_s4(pipe_evict_way_s4),
      .pipe_evict_state_s4(pipe_evict_state_s4),
      .pipe_evict_sharers_s4(pipe_evict_sharers_s4),
      .pipe_evict_clean_s4(pipe_evict_clean_s4),
      .pipe_evict_clean_id_s4(pipe_evict_clean_id_s4),
      .pipe_evict_clean_agent_s4(pipe_evict_clean_agent_s4),
      .pipe_evict_vic_s4(pipe_evict_vic_s4),
      .pipe_evict_vic_id_s4(pipe_evict_vic_id_s4),
      .pipe_evict_vic_flit_s4(pipe_evict_vic_flit_s4),
      .pipe_evict_vic_buf_s4(pipe_evict_vic_buf_s4),
      .pipe_evict_vic_has_data_s4(pipe_evict_vic_has_data_s4),
      .pipe_snp_valid_s4(pipe_snp_valid_s4),
      .pipe_snp_kind_s4(pipe_snp_kind_s4),
      .pipe_snp_vec_s4(pipe_snp_vec_s4),
      .pipe_snp_xid_s4(pipe_snp_xid_s4),
      .pipe_snp_addr_s4(pipe_snp_addr_s4),
      .pipe_snp_fwd_s4(pipe_snp_fwd_s4),
      .pipe_snp_fwd_node_s4(pipe_snp_fwd_node_s4),
      .pipe_snp_fwd_txn_s4(pipe_snp_fwd_txn_s4),
      .mem_pipe_rd_ok(mem_pipe_rd_ok),
      .pipe_mem_rd_s4(pipe_mem_rd_s4),
      .pipe_mem_rd_line_addr_s4(pipe_mem_rd_line_addr_s4),
      .pipe_mem_rd_mirror_s4(pipe_mem_rd_mirror_s4),
      .pipe_mem_rd_buf_s4(pipe_mem_rd_buf_s4),
      .pipe_mem_rd_tag_s4(pipe_mem_rd_tag_s4),
      .pipe_mem_rd_class_s4(pipe_mem_rd_class_s4),
      .dbuf_pipe_avail(dbuf_pipe_avail),
      .dbuf_pipe_avail_dat_wait(dbuf_pipe_avail_dat_wait),
      .dbuf_pipe_line(dbuf_pipe_line),
      .pipe_dbuf_alloc_s4(pipe_dbuf_alloc_s4),
      .pipe_dbuf_alloc_dat_wait_s4(pipe_dbuf_alloc_dat_wait_s4),
      .mout_pipe_room(mout_pipe_room),
      .mout_pipe_mirrored(mout_pipe_mirrored),
      .mout_pipe_fill_en(mout_pipe_fill_en),
      .mout_early_ok(mout_early_ok),
      .pipe_mout_rec_valid_s4(pipe_mout_rec_valid_s4),
      .pipe_mout_rec_s4(pipe_mout_rec_s4),
      .pipe_trk_mirrored_s4(pipe_trk_mirrored_s4),
      .pipe_trk_rec_count_s4(pipe_trk_rec_count_s4),
      .pipe_trk_rec_hold_s4(pipe_trk_rec_hold_s4),
      .pipe_trk_fill_s4(pipe_trk_fill_s4),
      .pipe_snp_mirrored_s4(pipe_snp_mirrored_s4),
      .pipe_evict_mirrored_s4(pipe_evict_mirrored_s4),
      .pipe_evict_rec_s4(pipe_evict_rec_s4),
      .pipe_ras_err_valid(pipe_ras_err_valid),
      .pipe_ras_err_event(pipe_ras_err_event),
      .take_woken(take_woken),
      .park_pick_valid(park_pick_valid),
      .park_pick_index(park_pick_index),
      .park_pick_payload(park_pick_payload),
      .park_pick_line(park_pick_line),
      .park_entry_valid(park_entry_valid),
      .park_entry_lines(park_entry_lines),
      .park_free_index(park_free_index),
      .s4_alloc(s4_alloc),
      .s4_tracker(s4_tracker),
      .s4_evict(s4_evict),
      .evict_next_id(evict_next_id),
      .s4_park_new(s4_park_new),
      .s4_pin(s4_pin),
      .s4_pin_way(s4_pin_way),
      .s4_victim_line(s4_victim_line),
      .s4_release(s4_release),
      .s4_release_index(s4_release_index)
  );

  assign pipe_trk_line_s3 = line_s3;

  // ---------------------------------------------------------------------------------------------
  // Recall walk of the failover drain

  wire trackers_idle = trk_pipe_active == {TRACKERS{1'b0}};
  wire park_empty = park_entry_valid == {PARK_ENTRIES{1'b0}};
  wire request_s1 = valid_s1 && !victim_s1 && !recall_s1;
  wire request_s4 = valid_s4 && !victim_s4 && !recall_s4;
  wire pipe_empty = !valid_s1 && !busy_s2_s3 && !valid_s4;

  sch_pipe_recall #(
      .SF_SETS(SF_SETS)
  ) u_recall (
      .clk(clk),
      .rst_n(rst_n),
      .mout_fo_draining((MIRROR_EN != 0) && mout_fo_draining),
      .recall_idle(trackers_idle && park_empty && !request_s1 && !request_s2_s3 && !request_s4 &&
                   !pipe_ing_req_ready),
      .recall_drained(trackers_idle && park_empty && pipe_empty &&
                      evict_pipe_active == {EVICT_ENTRIES{1'b0}}),
      .evict_pipe_avail(evict_pipe_avail),
      .recall_result_valid(valid_s4 && recall_s4),
      .recall_result_set(line_s4[SET_W-1:0]),
      .recall_result_empty(!occupied_s4),
      .recall_valid(recall_valid),
      .recall_set(recall_set),
      .fo_recall_done(fo_recall_done)
  );

endmodule
