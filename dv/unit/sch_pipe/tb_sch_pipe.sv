// Request pipeline unit testbench: sch_pipe on the real sch_sf, with behavioural trackers, eviction
// entries, agents and a ghost directory kept from the transaction tables


module tb_sch_pipe;
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"

  localparam SF_SETS = 16;
  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = LINE_ADDR_W - SET_W;
  localparam ENTRY_W = SF_TAG_LSB + TAG_W;
  localparam MAX_LINES = 64;
  localparam MAX_AGENTS = 32;
  localparam TXNS = MAX_OPEN_PER_AGENT;

  localparam [1:0] A_I = 2'd0;
  localparam [1:0] A_S = 2'd1;
  localparam [1:0] A_E = 2'd2;

  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_INV = 2'd1;
  localparam [1:0] KIND_DGD = 2'd2;

  // Clock, reset, watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  string test_name;
  string report_name;
  int seed;
  longint cycle;
  int max_cycles;
  int errors;

  function automatic void fail(input string why);
    errors++;
    if (errors == 1) begin
      $display("TEST FAILED %s: %s", report_name, why);
    end
    $error("%s", why);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // DUT and SF

  logic sf_init_done;
  logic ing_pipe_req_valid;
  logic [REQ_W-1:0] ing_pipe_req_flit;
  logic pipe_ing_req_ready;
  logic ing_pipe_vic_valid;
  logic [DAT_W-1:0] ing_pipe_vic_flit;
  logic [DBUF_W-1:0] ing_pipe_vic_buf;
  logic ing_pipe_vic_has_data;
  logic pipe_ing_vic_ready;
  logic pipe_ing_retry_valid;
  logic [AGENT_W-1:0] pipe_ing_retry_agent;
  logic [TXN_W-1:0] pipe_ing_retry_txn;
  logic [ADDR_W-1:0] pipe_ing_retry_addr;
  logic pipe_ing_credit_ok;
  logic pipe_trk_rsv_claim;
  // Every reservation of this bench is a RetryGrant's and holds a park entry
  logic [TRACKERS-1:0] trk_pipe_rsv_park;
  logic pipe_trk_rsv_open;
  logic pipe_sf_lookup_s1;
  logic [SET_W-1:0] pipe_sf_set_s1;
  logic [TAG_W-1:0] pipe_sf_tag_s1;
  logic sf_pipe_stall_s1;
  logic pipe_sf_hold_s2;
  logic [SF_WAYS-1:0] pipe_sf_pin_s3;
  logic pipe_sf_recall_s3;
  logic sf_pipe_occupied_s3;
  logic mout_fo_draining = 1'b0;
  logic fo_recall_done;
  logic sf_pipe_hit_s3;
  logic [WAY_W-1:0] sf_pipe_hit_way_s3;
  logic [ENTRY_W-1:0] sf_pipe_hit_entry_s3;
  logic sf_pipe_victim_ok_s3;
  logic [WAY_W-1:0] sf_pipe_victim_way_s3;
  logic [ENTRY_W-1:0] sf_pipe_victim_entry_s3;
  logic sf_pipe_tainted_s3;
  logic sf_pipe_ecc_s3;
  logic pipe_sf_write_s4;
  logic pipe_sf_scrub_s4;
  logic [WAY_W-1:0] pipe_sf_way_s4;
  logic [ENTRY_W-1:0] pipe_sf_entry_s4;
  logic pipe_sf_touch_s4;
  logic [TRACKERS-1:0] trk_pipe_active;
  logic [TRACKERS*LINE_ADDR_W-1:0] trk_pipe_line;
  logic [TRACKERS*SF_SET_W_MAX-1:0] trk_pipe_set;
  logic [TRACKERS*WAY_W-1:0] trk_pipe_way;
  logic [TRACKERS-1:0] trk_pipe_pinned;
  logic [TRACKERS-1:0] trk_pipe_done;
  logic [TRK_W:0] trk_pipe_free_count;
  logic trk_pipe_next_free_valid;
  logic [TRK_W-1:0] trk_pipe_next_free_id;
  logic [TRK_W-1:0] pipe_trk_rsv_id;
  logic trk_pipe_rsv_valid;
  logic [AGENT_W-1:0] trk_pipe_rsv_agent;
  logic [TXN_W-1:0] trk_pipe_rsv_txn;
  logic pipe_trk_rsv_release_s4;
  logic [TRK_W-1:0] pipe_trk_rsv_release_id_s4;
  logic [TRK_W:0] trk_pipe_rsv_count;
  logic pipe_trk_park_spare;
  logic [EVICT_ENTRIES-1:0] evict_pipe_active;

  // Mirror sender model
  logic mout_room = 1'b1;
  logic mout_mirrored = 1'b0;
  logic mout_fill_en = 1'b0;
  logic mout_early_ok = 1'b1;
  logic [AGENTS-1:0] nearby_mask = '0;
  wire [1:0] rec_valid_s4;
  wire [2*SNP_W-1:0] rec_s4;
  wire trk_mirrored_s4;
  wire [1:0] trk_rec_count_s4;
  wire trk_rec_hold_s4;
  wire trk_fill_s4;
  wire snp_mirrored_s4;
  wire evict_mirrored_s4;
  wire evict_rec_s4;
  logic [EVICT_ENTRIES*LINE_ADDR_W-1:0] evict_pipe_line;
  logic [EVICT_ENTRIES*SF_SET_W_MAX-1:0] evict_pipe_set;
  logic [EVICT_ENTRIES*WAY_W-1:0] evict_pipe_way;
  logic [EVICT_ENTRIES-1:0] evict_pipe_done;
  logic evict_pipe_avail;
  logic pipe_trk_alloc_s4;
  logic [TRK_W-1:0] pipe_trk_id_s4;
  logic [REQ_OPC_W-1:0] pipe_trk_opcode_s4;
  logic [NODE_W-1:0] pipe_trk_requester_s4;
  logic [TXN_W-1:0] pipe_trk_txn_s4;
  logic [ADDR_W-1:0] pipe_trk_addr_s4;
  logic [MASK_W-1:0] pipe_trk_mask_s4;
  logic [SF_SET_W_MAX-1:0] pipe_trk_set_s4;
  logic [WAY_W-1:0] pipe_trk_way_s4;
  logic pipe_trk_pinned_s4;
  logic [1:0] pipe_trk_snp_kind_s4;
  logic [AGENTS-1:0] pipe_trk_snp_vec_s4;
  logic pipe_trk_owner_wait_s4;
  logic [AGENT_W-1:0] pipe_trk_owner_s4;
  logic pipe_trk_any_owner_s4;
  logic pipe_trk_buf_valid_s4;
  logic [DBUF_W-1:0] pipe_trk_buf_s4;
  logic pipe_trk_mem_read_s4;
  logic pipe_trk_read_after_s4;
  logic [2:0] pipe_trk_grant_s4;
  logic pipe_trk_fwd_s4;
  logic [REQ_AMO_OP_W-1:0] pipe_trk_amo_op_s4;
  logic [WORD_W-1:0] pipe_trk_amo_opa_s4;
  logic [WORD_W-1:0] pipe_trk_amo_opb_s4;
  logic pipe_trk_vic_s4;
  logic [TRK_W-1:0] pipe_trk_vic_id_s4;
  logic pipe_trk_vic_capture_s4;
  logic [DAT_W-1:0] pipe_trk_vic_flit_s4;
  logic [DBUF_W-1:0] pipe_trk_vic_buf_s4;
  logic pipe_trk_vic_has_data_s4;
  logic pipe_trk_vwr_s4;
  logic [LINE_ADDR_W-1:0] pipe_trk_vwr_line_addr_s4;
  logic [DBUF_W-1:0] pipe_trk_vwr_buf_s4;
  logic [LINE_ADDR_W-1:0] pipe_trk_line_s3;
  logic trk_pipe_vwr_hit_s4 = 1'b0;
  logic trk_pipe_vic_wake_valid;
  logic [DAT_W-1:0] trk_pipe_vic_wake_flit;
  logic [DBUF_W-1:0] trk_pipe_vic_wake_buf;
  logic trk_pipe_vic_wake_has_data;
  logic pipe_trk_vic_wake_ready;
  logic pipe_evict_alloc_s4;
  logic [LINE_ADDR_W-1:0] pipe_evict_line_s4;
  logic [SF_SET_W_MAX-1:0] pipe_evict_set_s4;
  logic [WAY_W-1:0] pipe_evict_way_s4;
  logic [SF_STATE_W-1:0] pipe_evict_state_s4;
  logic [AGENTS-1:0] pipe_evict_sharers_s4;
  logic pipe_evict_clean_s4;
  logic [EVICT_W-1:0] pipe_evict_clean_id_s4;
  logic [AGENT_W-1:0] pipe_evict_clean_agent_s4;
  logic pipe_evict_vic_s4;
  logic [EVICT_W-1:0] pipe_evict_vic_id_s4;
  logic [DAT_W-1:0] pipe_evict_vic_flit_s4;
  logic [DBUF_W-1:0] pipe_evict_vic_buf_s4;
  logic pipe_evict_vic_has_data_s4;
  logic pipe_snp_valid_s4;
  logic [1:0] pipe_snp_kind_s4;
  logic [AGENTS-1:0] pipe_snp_vec_s4;
  logic [XID_W-1:0] pipe_snp_xid_s4;
  logic [ADDR_W-1:0] pipe_snp_addr_s4;
  logic pipe_snp_fwd_s4;
  logic [NODE_W-1:0] pipe_snp_fwd_node_s4;
  logic [TXN_W-1:0] pipe_snp_fwd_txn_s4;
  logic mem_pipe_rd_ok;
  logic pipe_mem_rd_s4;
  logic [LINE_ADDR_W-1:0] pipe_mem_rd_line_addr_s4;
  logic pipe_mem_rd_mirror_s4;
  logic [DBUF_W-1:0] pipe_mem_rd_buf_s4;
  logic [MEM_TAG_W-1:0] pipe_mem_rd_tag_s4;
  logic [MEM_CLASS_W-1:0] pipe_mem_rd_class_s4;
  logic dbuf_pipe_avail;
  logic dbuf_pipe_avail_dat_wait;
  logic [DBUF_W-1:0] dbuf_pipe_line;
  logic pipe_dbuf_alloc_s4;
  logic pipe_dbuf_alloc_dat_wait_s4;
  logic pipe_ras_err_valid;
  logic [ERR_EVENT_W-1:0] pipe_ras_err_event;
  logic sf_ras_inject_done;
  logic inject_arm = 1'b0;
  bit tainted_set[SF_SETS];
  logic sf_ras_err_valid;
  logic [ERR_EVENT_W-1:0] sf_ras_err_event;

  sch_sf #(
      .SF_SETS(SF_SETS)
  ) u_sf (
      .clk(clk),
      .rst_n(rst_n),
      .sf_init_done(sf_init_done),
      .pipe_sf_lookup_s1(pipe_sf_lookup_s1),
      .pipe_sf_set_s1(pipe_sf_set_s1),
      .pipe_sf_tag_s1(pipe_sf_tag_s1),
      .sf_pipe_stall_s1(sf_pipe_stall_s1),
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
      .pipe_sf_write_s4(pipe_sf_write_s4),
      .pipe_sf_scrub_s4(pipe_sf_scrub_s4),
      .pipe_sf_way_s4(pipe_sf_way_s4),
      .pipe_sf_entry_s4(pipe_sf_entry_s4),
      .pipe_sf_touch_s4(pipe_sf_touch_s4),
      .ras_sf_inject_arm(inject_arm),
      .ras_sf_inject_double(1'b1),
      .ras_sf_inject_bit_a(ECC_BIT_INDEX_W'(3)),
      .ras_sf_inject_bit_b(ECC_BIT_INDEX_W'(9)),
      .sf_ras_inject_done(sf_ras_inject_done),
      .sf_ras_err_valid(sf_ras_err_valid),
      .sf_ras_err_event(sf_ras_err_event)
  );

  sch_pipe #(
      .MIRROR_EN(1),
      .AMO_EN(1),
      .DCT_EN(1),
      .SF_SETS(SF_SETS)
  ) u_pipe (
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
      .pipe_ing_retry_valid(pipe_ing_retry_valid),
      .pipe_ing_retry_agent(pipe_ing_retry_agent),
      .pipe_ing_retry_txn(pipe_ing_retry_txn),
      .pipe_ing_retry_addr(pipe_ing_retry_addr),
      .pipe_ing_credit_ok(pipe_ing_credit_ok),
      .pipe_sf_lookup_s1(pipe_sf_lookup_s1),
      .pipe_sf_set_s1(pipe_sf_set_s1),
      .pipe_sf_tag_s1(pipe_sf_tag_s1),
      .sf_pipe_stall_s1(sf_pipe_stall_s1),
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
      .pipe_sf_write_s4(pipe_sf_write_s4),
      .pipe_sf_scrub_s4(pipe_sf_scrub_s4),
      .pipe_sf_way_s4(pipe_sf_way_s4),
      .pipe_sf_entry_s4(pipe_sf_entry_s4),
      .pipe_sf_touch_s4(pipe_sf_touch_s4),
      .trk_pipe_active(trk_pipe_active),
      .trk_pipe_line(trk_pipe_line),
      .trk_pipe_set(trk_pipe_set),
      .trk_pipe_way(trk_pipe_way),
      .trk_pipe_pinned(trk_pipe_pinned),
      .trk_pipe_done(trk_pipe_done),
      .trk_pipe_free_count(trk_pipe_free_count),
      .trk_pipe_next_free_valid(trk_pipe_next_free_valid),
      .trk_pipe_next_free_id(trk_pipe_next_free_id),
      .pipe_trk_rsv_id(pipe_trk_rsv_id),
      .pipe_trk_rsv_claim(pipe_trk_rsv_claim),
      .pipe_trk_rsv_open(pipe_trk_rsv_open),
      .trk_pipe_rsv_valid(trk_pipe_rsv_valid),
      .trk_pipe_rsv_agent(trk_pipe_rsv_agent),
      .trk_pipe_rsv_txn(trk_pipe_rsv_txn),
      .pipe_trk_rsv_release_s4(pipe_trk_rsv_release_s4),
      .pipe_trk_rsv_release_id_s4(pipe_trk_rsv_release_id_s4),
      .trk_pipe_rsv_count(trk_pipe_rsv_count),
      .trk_pipe_rsv_park(trk_pipe_rsv_park),
      .pipe_trk_park_spare(pipe_trk_park_spare),
      .evict_pipe_active(evict_pipe_active),
      .evict_pipe_line(evict_pipe_line),
      .evict_pipe_set(evict_pipe_set),
      .evict_pipe_way(evict_pipe_way),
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
      .pipe_trk_line_s3(pipe_trk_line_s3),
      .trk_pipe_vwr_hit_s4(trk_pipe_vwr_hit_s4),
      .trk_pipe_vic_wake_valid(trk_pipe_vic_wake_valid),
      .trk_pipe_vic_wake_flit(trk_pipe_vic_wake_flit),
      .trk_pipe_vic_wake_buf(trk_pipe_vic_wake_buf),
      .trk_pipe_vic_wake_has_data(trk_pipe_vic_wake_has_data),
      .pipe_trk_vic_wake_ready(pipe_trk_vic_wake_ready),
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
      .mout_pipe_room(mout_room),
      .mout_pipe_mirrored(mout_mirrored),
      .mout_pipe_fill_en(mout_fill_en),
      .mout_early_ok(mout_early_ok),
      .ras_pipe_nearby_mask(nearby_mask),
      .pipe_mout_rec_valid_s4(rec_valid_s4),
      .pipe_mout_rec_s4(rec_s4),
      .pipe_trk_mirrored_s4(trk_mirrored_s4),
      .pipe_trk_rec_count_s4(trk_rec_count_s4),
      .pipe_trk_rec_hold_s4(trk_rec_hold_s4),
      .pipe_trk_fill_s4(trk_fill_s4),
      .pipe_snp_mirrored_s4(snp_mirrored_s4),
      .pipe_evict_mirrored_s4(evict_mirrored_s4),
      .pipe_evict_rec_s4(evict_rec_s4),
      .mout_fo_draining(mout_fo_draining),
      .fo_recall_done(fo_recall_done),
      .pipe_ras_err_valid(pipe_ras_err_valid),
      .pipe_ras_err_event(pipe_ras_err_event)
  );

  // ---------------------------------------------------------------------------------------------
  // Knobs

  int agents_used;
  int lines_used;
  int sets_used;
  int issue_percent;
  int victim_percent;
  int trk_delay_max;
  int done_delay_max;
  int evict_delay_max;
  int trackers_usable;
  int dbuf_percent;
  int mem_percent;
  int evict_avail_percent;
  int reserve_percent;
  int stimulus_cycles;
  bit random_stimulus;

  // Line pool: line index -> line address
  logic [LINE_ADDR_W-1:0] pool_line[MAX_LINES];

  function automatic int line_index(input logic [LINE_ADDR_W-1:0] line);
    for (int i = 0; i < lines_used; i++) begin
      if (pool_line[i] == line) return i;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Agents, ghost directory and request bookkeeping

  logic [1:0] agent_state[MAX_AGENTS][MAX_LINES];
  bit agent_open[MAX_AGENTS][MAX_LINES];
  bit victim_flight[MAX_AGENTS][MAX_LINES];
  bit txn_busy[MAX_AGENTS][TXNS];
  bit txn_resent[MAX_AGENTS][TXNS];
  int txn_line[MAX_AGENTS][TXNS];
  logic [REQ_OPC_W-1:0] txn_opcode[MAX_AGENTS][TXNS];
  logic [SF_STATE_W-1:0] ghost_state[MAX_LINES];
  logic [WAY_W-1:0] ghost_way[MAX_LINES];
  logic [AGENTS-1:0] ghost_sharers[MAX_LINES];
  int arrival[MAX_LINES][$];

  // Counters for the report
  int count_issued;
  int count_alloc;
  int count_park;
  int count_held;
  int count_read_later;
  int count_vwr_later;

  // Victim-write queue model of the trackers: pushes from S4, pops at random, and the S3 line
  // compared with the queue and the push, registered into S4
  logic [LINE_ADDR_W-1:0] vwr_model[$];
  int vwr_drain_percent = 50;
  always @(posedge clk) begin
    bit hit;
    if (rst_n) begin
      hit = pipe_trk_vwr_s4 && pipe_trk_vwr_line_addr_s4 == pipe_trk_line_s3;
      foreach (vwr_model[i]) if (vwr_model[i] == pipe_trk_line_s3) hit = 1'b1;
      trk_pipe_vwr_hit_s4 <= hit;
      if (pipe_mem_rd_s4) begin
        foreach (vwr_model[i]) begin
          if (vwr_model[i] == pipe_mem_rd_line_addr_s4)
            fail($sformatf("S4 read of line %h while a victim write of it is queued", vwr_model[i]));
        end
      end
      if (vwr_model.size() > 0 && $urandom_range(0, 99) < vwr_drain_percent)
        void'(vwr_model.pop_front());
      if (pipe_trk_vwr_s4) vwr_model.push_back(pipe_trk_vwr_line_addr_s4);
    end
  end
  int count_retry_s4;
  int count_rsv_park;
  int count_wait;
  int count_claim_alloc;
  int count_park_kept;
  int count_clean;
  int count_victims;
  int count_captured;
  int count_slot;
  int count_evicted;
  int count_evict_vic;
  int count_resend;
  int count_no_tracker;
  int count_clean_evict;
  int count_injected;
  int count_sf_lines;
  bit inject_expected;
  int count_broadcast;
  int count_fwd;
  int count_amo;
  int count_amo_woken;

  // Stimulus channels
  logic [REQ_W-1:0] req_queue[$];
  typedef struct packed {
    logic [DAT_W-1:0] flit;
    logic [DBUF_W-1:0] buf_line;
    logic has_data;
  } victim_t;
  victim_t vic_queue[$];

  // Resends waiting for their time
  typedef struct packed {
    logic [REQ_W-1:0] flit;
    int due;
  } resend_t;
  resend_t resend_queue[$];
  // The retry list of ingress: held headers and requests refused in S4, oldest first
  int list_queue[$];

  function automatic logic [REQ_W-1:0] make_req(input int agent, input int txn, input int line,
                                                input logic [REQ_OPC_W-1:0] opcode,
                                                input bit resend, input int rsv);
    logic [REQ_W-1:0] flit;
    flit = '0;
    flit[REQ_OPC_LSB+:REQ_OPC_W] = opcode;
    flit[REQ_SRC_LSB+:NODE_W] = agent[NODE_W-1:0];
    flit[REQ_TXN_LSB+:TXN_W] = txn[TXN_W-1:0];
    flit[REQ_ADDR_LSB+:ADDR_W] = {pool_line[line], {LINE_OFS_W{1'b0}}};
    flit[REQ_RESEND_LSB] = resend;
    flit[REQ_RSV_TRK_LSB+:TRK_W] = rsv[TRK_W-1:0];
    flit[REQ_MASK_LSB+:MASK_W] = {MASK_W{1'b1}};
    if (opcode == REQ_AMO) begin
      flit[REQ_MASK_LSB+:MASK_W] = '0;
      flit[REQ_ADDR_LSB+:ADDR_W] = {pool_line[line], amo_word(txn), 3'b000};
      flit[REQ_AMO_OP_LSB+:REQ_AMO_OP_W] = amo_op(agent, txn);
      flit[REQ_OPA_LSB+:WORD_W] = amo_opa(agent, txn, line);
      flit[REQ_OPB_LSB+:WORD_W] = ~amo_opa(agent, txn, line);
    end
    return flit;
  endfunction

  // AMO fields are made from the agent, txn and line, so that a woken AMO can be checked
  function automatic logic [WORD_IDX_W-1:0] amo_word(input int txn);
    return WORD_IDX_W'(txn * 3);
  endfunction
  function automatic logic [REQ_AMO_OP_W-1:0] amo_op(input int agent, input int txn);
    return REQ_AMO_OP_W'((agent + txn) % 10);
  endfunction
  function automatic logic [WORD_W-1:0] amo_opa(input int agent, input int txn, input int line);
    return {16'(line), 16'(agent), 16'(txn), 16'h5a5a};
  endfunction

  function automatic int free_txn(input int agent);
    for (int t = 0; t < TXNS; t++) begin
      if (!txn_busy[agent][t]) return t;
    end
    return -1;
  endfunction

  task automatic issue_request(input int agent, input int line, input logic [REQ_OPC_W-1:0] opcode);
    int txn;
    txn = free_txn(agent);
    if (txn < 0) return;
    txn_busy[agent][txn] = 1'b1;
    txn_resent[agent][txn] = 1'b0;
    txn_line[agent][txn] = line;
    txn_opcode[agent][txn] = opcode;
    agent_open[agent][line] = 1'b1;
    if (opcode == REQ_CLEAN_EVICT) begin
      agent_state[agent][line] = A_I;
    end
    req_queue.push_back(make_req(agent, txn, line, opcode, 1'b0, 0));
    count_issued++;
  endtask

  task automatic issue_victim(input int agent, input int line, input bit has_data);
    victim_t vic;
    vic.flit = '0;
    vic.flit[DAT_OPC_LSB+:DAT_OPC_W] = DAT_VICTIM_WB;
    vic.flit[DAT_SRC_LSB+:NODE_W] = agent[NODE_W-1:0];
    vic.flit[DAT_ADDR_LSB+:ADDR_W] = {pool_line[line], {LINE_OFS_W{1'b0}}};
    vic.flit[DAT_HDR_ONLY_LSB] = !has_data;
    vic.buf_line = has_data ? DBUF_W'($urandom_range(0, DBUF_LINES - 1)) : '0;
    vic.has_data = has_data;
    agent_state[agent][line] = A_I;
    victim_flight[agent][line] = 1'b1;
    vic_queue.push_back(vic);
    count_victims++;
  endtask

  function automatic void finish_txn(input int agent, input int txn);
    if (!txn_busy[agent][txn]) begin
      fail($sformatf("agent %0d txn %0d finished twice", agent, txn));
      return;
    end
    txn_busy[agent][txn] = 1'b0;
    agent_open[agent][txn_line[agent][txn]] = 1'b0;
  endfunction

  function automatic void drop_arrival(input int line, input int agent, input int txn);
    int key;
    key = agent * TXNS + txn;
    foreach (arrival[line][i]) begin
      if (arrival[line][i] == key) begin
        arrival[line].delete(i);
        return;
      end
    end
    fail($sformatf("agent %0d txn %0d not in the arrival list of line %0d", agent, txn, line));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Trackers and eviction entries

  typedef enum int {
    T_FREE,
    T_GRANT,
    T_DONE
  } phase_t;

  phase_t trk_phase[TRACKERS];
  int trk_timer[TRACKERS];
  int trk_lineidx[TRACKERS];
  int trk_agent[TRACKERS];
  int trk_txn[TRACKERS];
  logic [REQ_OPC_W-1:0] trk_opcode[TRACKERS];
  logic [1:0] trk_kind[TRACKERS];
  logic [AGENTS-1:0] trk_vec[TRACKERS];
  bit trk_owner_wait[TRACKERS];
  bit trk_any_owner[TRACKERS];
  int trk_owner[TRACKERS];
  bit trk_slot[TRACKERS];
  victim_t trk_slot_vic[TRACKERS];
  bit trk_reserved[TRACKERS];
  int trk_rsv_agent[TRACKERS];
  int trk_rsv_txn[TRACKERS];
  bit trk_done_now[TRACKERS];
  bit trk_hold_done[TRACKERS];
  bit trk_active_m[TRACKERS];
  bit trk_pinned_m[TRACKERS];
  logic [WAY_W-1:0] trk_way_m[TRACKERS];
  int last_alloc_id;
  logic [TRACKERS-1:0] rsv_valid_q;
  assign trk_pipe_rsv_park = rsv_valid_q;
  logic [AGENT_W-1:0] rsv_agent_q[TRACKERS];
  logic [TXN_W-1:0] rsv_txn_q[TRACKERS];

  bit ev_active[EVICT_ENTRIES];
  int ev_timer[EVICT_ENTRIES];
  int ev_lineidx[EVICT_ENTRIES];
  logic [LINE_ADDR_W-1:0] ev_line[EVICT_ENTRIES];
  logic [WAY_W-1:0] ev_way[EVICT_ENTRIES];
  logic [AGENTS-1:0] ev_sharers[EVICT_ENTRIES];
  bit ev_done_now[EVICT_ENTRIES];
  int ev_next;
  victim_t wake_queue[$];

  // Directed hooks
  int hold_line;
  bit hold_until_s2;
  bit hold_seen_alloc;
  int watch_line;
  int watch_parks;
  int watch_allocs;

  function automatic bit trk_live(input int t);
    return trk_phase[t] != T_FREE && !trk_done_now[t];
  endfunction

  function automatic bit line_busy_model(input int line);
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_live(t) && trk_lineidx[t] == line) return 1'b1;
    end
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      if (ev_active[e] && !ev_done_now[e] && ev_lineidx[e] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Mirror records expected for a decision, from "Records per transaction"
  localparam [1:0] R_NONE = 2'd0;
  localparam [1:0] R_INV = 2'd1;
  localparam [1:0] R_OWNER = 2'd2;
  localparam [1:0] R_FILL = 2'd3;

  typedef struct packed {
    logic [1:0] first;
    logic grant;
    logic hold;
    logic fill;
  } mplan_t;

  bit mirror_random;
  int room_percent;
  int count_rec_decisions;
  int count_fills;
  int count_evict_snoops;
  int count_upgrade_records;
  int count_room_retry;
  int count_mirror_held;

  function automatic mplan_t mirror_plan(input logic [REQ_OPC_W-1:0] opcode, input int agent,
                                         input logic [SF_STATE_W-1:0] state,
                                         input logic [AGENTS-1:0] sharers, input bit tainted,
                                         input bit mirrored, input bit fill_on,
                                         input bit early_ok);
    mplan_t m;
    logic [AGENTS-1:0] rbit;
    bit own;
    bit kept;
    rbit = AGENTS'(1) << agent;
    m = '0;
    if (!mirrored) return m;
    kept = opcode == REQ_UPGRADE && state == SF_SHARED && (sharers & rbit) != 0;
    own = opcode == REQ_RD_OWN || opcode == REQ_UPGRADE;
    case (opcode)
      REQ_RD_SHARED, REQ_RD_OWN, REQ_UPGRADE: begin
        if (tainted && state == SF_INVALID) begin
          m.first = own ? R_INV : R_NONE;
          m.hold = own;
        end else if (state == SF_EXCL) begin
          m.first = R_OWNER;
          m.hold = own;
          // a forward to another owner queues the Grant ahead of the InvFwd
          m.grant = own && (sharers & rbit) == 0;
        end else if (own) begin
          // the mirror is the only other copy when no agent but R holds the line, and the grant
          // leaves early only once the first MirrorAck since turn-on is in
          m.first = R_INV;
          m.grant = kept;
          m.hold = (sharers & ~rbit) != 0 || !early_ok;
        end else if (state == SF_SHARED && fill_on) begin
          m.first = R_FILL;
          m.fill = 1'b1;
        end
      end
      REQ_RD_IO, REQ_WR_IO, REQ_AMO: m.first = state == SF_EXCL ? R_OWNER : R_NONE;
      default: ;
    endcase
    return m;
  endfunction

  function automatic logic [SNP_W-1:0] expect_record(input logic [SNP_OPC_W-1:0] opc,
                                                     input logic [LINE_ADDR_W-1:0] line_addr,
                                                     input logic [WAY_W-1:0] way,
                                                     input int owner, input int xid);
    logic [SNP_W-1:0] r;
    r = '0;
    r[SNP_OPC_LSB+:SNP_OPC_W] = opc;
    r[SNP_XID_LSB+:XID_W] = XID_W'(xid);
    r[SNP_ADDR_LSB+:ADDR_W] = {line_addr, {LINE_OFS_W{1'b0}}};
    r[SNP_REC_OWNER_LSB+:NODE_W] = NODE_W'(owner);
    r[SNP_REC_SET_LSB+:SF_SET_W_MAX] = SF_SET_W_MAX'(line_addr[SET_W-1:0]);
    r[SNP_REC_WAY_LSB+:WAY_W] = way;
    return r;
  endfunction

  // Checks the S4 record slots and the mirror fields of an allocation
  function automatic void check_records(input int line, input int agent, input int txn,
                                        input logic [REQ_OPC_W-1:0] opcode, input mplan_t m,
                                        input logic [SF_STATE_W-1:0] state,
                                        input logic [AGENTS-1:0] sharers);
    logic [SNP_W-1:0] trans;
    logic [SNP_W-1:0] slot[2];
    logic [1:0] expect_valid;
    bit evict_owned;
    int victim_line;
    int owner;
    evict_owned = 1'b0;
    if (mout_mirrored && pipe_evict_alloc_s4) begin
      victim_line = line_index(pipe_evict_line_s4);
      evict_owned = victim_line >= 0 && ghost_state[victim_line] == SF_EXCL &&
          (opcode == REQ_RD_SHARED || opcode == REQ_RD_OWN || opcode == REQ_UPGRADE);
    end
    owner = low_agent(sharers);
    case (m.first)
      R_INV: trans = expect_record(REC_INV, pool_line[line], pipe_trk_way_s4, 0, pipe_trk_id_s4);
      R_OWNER: trans = expect_record(REC_OWNER_SNOOP, pool_line[line], pipe_trk_way_s4, owner, pipe_trk_id_s4);
      R_FILL: begin
        trans = expect_record(REC_FILL, pool_line[line], pipe_trk_way_s4, 0, pipe_trk_id_s4);
        trans[SNP_REC_NODE_LSB+:NODE_W] = NODE_W'(agent);
        trans[SNP_REC_TXN_LSB+:TXN_W] = TXN_W'(txn);
      end
      default: trans = '0;
    endcase
    expect_valid = '0;
    slot[0] = '0;
    slot[1] = '0;
    if (evict_owned) begin
      slot[0] = expect_record(REC_OWNER_SNOOP, pipe_evict_line_s4, pipe_evict_way_s4,
                              low_agent(pipe_evict_sharers_s4), EVICT_XID_BASE + ev_next);
      expect_valid[0] = 1'b1;
      if (m.first != R_NONE) begin
        slot[1] = trans;
        expect_valid[1] = 1'b1;
      end
      count_evict_snoops++;
    end else if (m.first != R_NONE) begin
      slot[0] = trans;
      expect_valid[0] = 1'b1;
      if (m.grant) begin
        slot[1] = expect_record(REC_GRANT, pool_line[line], pipe_trk_way_s4, agent, pipe_trk_id_s4);
        expect_valid[1] = 1'b1;
        count_upgrade_records++;
      end
    end
    if (rec_valid_s4 != expect_valid)
      fail($sformatf("agent %0d op %0d line %0d state %0d: record slots %b, expected %b", agent,
                     opcode, line, state, rec_valid_s4, expect_valid));
    for (int k = 0; k < 2; k++) begin
      if (expect_valid[k] && rec_s4[k*SNP_W+:SNP_W] != slot[k])
        fail($sformatf("agent %0d op %0d line %0d: record slot %0d is %h, expected %h", agent,
                       opcode, line, k, rec_s4[k*SNP_W+:SNP_W], slot[k]));
    end
    if (expect_valid != 0) begin
      count_rec_decisions++;
      if (!mout_room) fail("records written while the mirror sender had no room");
    end
    if (trk_mirrored_s4 != mout_mirrored || trk_rec_count_s4 != 2'(m.first != R_NONE) + 2'(m.grant) ||
        trk_rec_hold_s4 != m.hold || trk_fill_s4 != m.fill)
      fail($sformatf("agent %0d op %0d line %0d: tracker mirror fields %0d %0d %0d %0d, expected %0d %0d %0d %0d",
                     agent, opcode, line, trk_mirrored_s4, trk_rec_count_s4, trk_rec_hold_s4,
                     trk_fill_s4, mout_mirrored, 2'(m.first != R_NONE) + 2'(m.grant), m.hold, m.fill));
    if (pipe_snp_valid_s4 && snp_mirrored_s4 != mout_mirrored) fail("snoop mirrored bit wrong");
    if (pipe_evict_alloc_s4 && (evict_mirrored_s4 != mout_mirrored || evict_rec_s4 != evict_owned))
      fail("eviction mirror fields wrong");
    if (m.fill) count_fills++;
    if (m.hold) count_mirror_held++;
  endfunction

  // Expected dispatch from the ghost directory, per the transaction tables
  typedef struct packed {
    logic [1:0] kind;
    logic [AGENTS-1:0] vec;
    logic owner_wait;
    logic [AGENT_W-1:0] owner;
    logic mem_read;
    logic read_after;
    logic buf_valid;
    logic [2:0] grant;
    logic [REQ_OPC_W-1:0] opcode;
    logic pinned;
    logic any_owner;
    logic write;
    logic [SF_STATE_W-1:0] state;
    logic [AGENTS-1:0] sharers;
    logic fwd;
  } plan_t;

  function automatic logic [AGENT_W-1:0] low_agent(input logic [AGENTS-1:0] vec);
    for (int a = 0; a < AGENTS; a++) begin
      if (vec[a]) return a[AGENT_W-1:0];
    end
    return '0;
  endfunction

  function automatic plan_t plan(input logic [REQ_OPC_W-1:0] opcode, input int agent,
                                 input logic [SF_STATE_W-1:0] state,
                                 input logic [AGENTS-1:0] sharers, input bit tainted);
    plan_t p;
    logic [AGENTS-1:0] rbit;
    logic [AGENTS-1:0] others;
    bit excl;
    bit shared;
    rbit = AGENTS'(1) << agent;
    others = sharers & ~rbit;
    excl = state == SF_EXCL;
    shared = state == SF_SHARED;
    p = '0;
    p.opcode = opcode;
    p.owner = low_agent(sharers);
    p.state = state;
    p.sharers = sharers;
    if (opcode == REQ_UPGRADE && !(shared && (sharers & rbit) != 0)) begin
      p.opcode = REQ_RD_OWN;
    end
    case (p.opcode)
      REQ_RD_SHARED, REQ_RD_OWN: begin
        p.pinned = 1'b1;
        p.write = 1'b1;
        p.buf_valid = 1'b1;
        p.grant = (p.opcode == REQ_RD_SHARED) ? 3'd1 : 3'd2;
        p.state = (p.opcode == REQ_RD_SHARED) ? SF_SHARED : SF_EXCL;
        p.sharers = rbit;
        if (tainted && state == SF_INVALID) begin
          // a miss in a tainted set invalidates every agent and takes data from any owner
          p.kind = KIND_INV;
          p.vec = '1;
          p.any_owner = 1'b1;
          p.read_after = 1'b1;
        end else if (excl) begin
          p.owner_wait = 1'b1;
          p.read_after = 1'b1;
          if ((sharers & rbit) == 0) begin
            p.kind = (p.opcode == REQ_RD_SHARED) ? KIND_DGD : KIND_INV;
            p.vec  = sharers;
            p.fwd  = 1'b1;
            if (p.opcode == REQ_RD_SHARED) p.sharers = sharers | rbit;
          end
        end else begin
          p.mem_read = 1'b1;
          if (p.opcode == REQ_RD_SHARED) begin
            p.sharers = sharers | rbit;
          end else if (others != 0) begin
            p.kind = KIND_INV;
            p.vec  = others;
          end
        end
      end
      REQ_UPGRADE: begin
        p.pinned  = 1'b1;
        p.write   = 1'b1;
        p.grant   = 3'd3;
        p.state   = SF_EXCL;
        p.sharers = rbit;
        if (others != 0) begin
          p.kind = KIND_INV;
          p.vec  = others;
        end
      end
      REQ_RD_IO: begin
        p.grant = 3'd4;
        p.pinned = state != SF_INVALID;
        p.buf_valid = 1'b1;
        if (tainted && state == SF_INVALID) begin
          // a miss in a tainted set recalls the line from every agent, as for WrIO
          p.kind = KIND_INV;
          p.vec = '1;
          p.any_owner = 1'b1;
          p.read_after = 1'b1;
        end else if (excl) begin
          p.owner_wait = 1'b1;
          p.read_after = 1'b1;
          p.kind = KIND_DGD;
          p.vec = sharers;
          p.write = 1'b1;
          p.state = SF_SHARED;
        end else begin
          p.mem_read = 1'b1;
        end
      end
      REQ_WR_IO, REQ_AMO: begin
        p.grant = (p.opcode == REQ_AMO) ? 3'd6 : 3'd5;
        p.buf_valid = 1'b1;
        p.write = state != SF_INVALID;
        p.state = SF_INVALID;
        p.sharers = '0;
        if (sharers != 0) begin
          p.kind = KIND_INV;
          p.vec  = sharers;
        end
        if (tainted && state == SF_INVALID) begin
          // a miss in a tainted set recalls the line from every agent
          p.kind = KIND_INV;
          p.vec = '1;
          p.any_owner = 1'b1;
          p.read_after = 1'b1;
        end else if (excl) begin
          p.owner_wait = 1'b1;
          p.read_after = 1'b1;
        end else begin
          p.mem_read = 1'b1;
        end
      end
      default: begin
      end
    endcase
    return p;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // SF write check against the ghost directory

  task automatic check_sf_write(input string what, input int line, input bit expect_write);
    logic [SF_STATE_W-1:0] state;
    logic [AGENTS-1:0] sharers;
    bit written;
    written = pipe_sf_write_s4 && !pipe_sf_scrub_s4;
    if (written != expect_write) begin
      fail($sformatf("%s line %0d: SF write %0d, expected %0d", what, line, written, expect_write));
      return;
    end
    if (!written) return;
    state   = pipe_sf_entry_s4[SF_STATE_LSB+:SF_STATE_W];
    sharers = pipe_sf_entry_s4[SF_SHARERS_LSB+:AGENTS];
    if (state != SF_INVALID) ghost_way[line] = pipe_sf_way_s4;
    if (state != ghost_state[line] || (state != SF_INVALID && sharers != ghost_sharers[line]) ||
        (state != SF_INVALID && pipe_sf_entry_s4[SF_TAG_LSB+:TAG_W] != pool_line[line][LINE_ADDR_W-1:SET_W])) begin
      fail($sformatf(
           "%s line %0d: SF entry state %0d sharers %h, ghost state %0d sharers %h",
           what,
           line,
           state,
           sharers,
           ghost_state[line],
           ghost_sharers[line]
           ));
    end
  endtask

  function automatic void ghost_drop(input int line, input int agent);
    logic [AGENTS-1:0] rbit;
    rbit = AGENTS'(1) << agent;
    if ((ghost_sharers[line] & rbit) == 0) return;
    ghost_sharers[line] = ghost_sharers[line] & ~rbit;
    if (ghost_state[line] == SF_EXCL || ghost_sharers[line] == 0) begin
      ghost_state[line]   = SF_INVALID;
      ghost_sharers[line] = '0;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Recall ops of the failover walk

  int count_recall_ops;
  int count_recalled;
  int count_recall_owned;
  int count_recall_snoops;
  int count_recall_empty;
  int count_recall_full;
  int count_recall_room;
  int count_recall_pinned;
  longint evict_done_cycle[SF_SETS];

  // An op is judged where it is taken, since one taken in the last cycle of the drain still
  // reaches S4 after it
  always @(posedge clk) begin
    if (u_pipe.u_pick.take_recall && !mout_fo_draining) fail("recall op taken outside the failover drain");
  end

  task automatic observe_recall();
    int set;
    int valid_count;
    int unpinned;
    int victim_line;
    bit [SF_WAYS-1:0] pinned;
    bit [SF_WAYS-1:0] held;
    int unheld;
    bit owned;
    logic [SNP_W-1:0] snoop;
    set = int'(u_pipe.line_s4[SET_W-1:0]);
    count_recall_ops++;
    if (u_pipe.line_s4[LINE_ADDR_W-1:SET_W] != '0) fail("recall op carries a tag");
    if (pipe_trk_alloc_s4 || u_pipe.u_dispatch.outcome_park || u_pipe.u_dispatch.outcome_retry || pipe_ing_retry_valid ||
        pipe_trk_vic_s4 || pipe_evict_vic_s4 || pipe_trk_vwr_s4 || pipe_snp_valid_s4 || pipe_mem_rd_s4 ||
        pipe_dbuf_alloc_s4 || pipe_trk_rsv_release_s4 || pipe_evict_clean_s4 || pipe_sf_touch_s4)
      fail($sformatf("recall op of set %0d dispatched more than an eviction", set));
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_live(t)) fail($sformatf("recall op of set %0d with tracker %0d open", set, t));
    end

    // Ways held now by eviction entries of the set, and its valid lines
    // (held also counts an entry that ends in this cycle, whose pin the op took in S2)
    pinned = '0;
    held = '0;
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      if (ev_active[e] && int'(ev_line[e][SET_W-1:0]) == set) begin
        held[ev_way[e]] = 1'b1;
        if (!ev_done_now[e]) pinned[ev_way[e]] = 1'b1;
      end
    end
    valid_count = 0;
    unpinned = 0;
    unheld = 0;
    for (int l = 0; l < lines_used; l++) begin
      if (int'(pool_line[l][SET_W-1:0]) == set && ghost_state[l] != SF_INVALID) begin
        valid_count++;
        if (!pinned[ghost_way[l]]) unpinned++;
        if (!held[ghost_way[l]]) unheld++;
      end
    end
    if (u_pipe.occupied_s4 != (valid_count != 0))
      fail($sformatf("recall of set %0d: occupied %0d with %0d valid lines", set, u_pipe.occupied_s4, valid_count));

    if (pipe_evict_alloc_s4) begin
      victim_line = line_index(pipe_evict_line_s4);
      if (victim_line < 0 || int'(pipe_evict_line_s4[SET_W-1:0]) != set) begin
        fail($sformatf("recall of set %0d evicted line %h", set, pipe_evict_line_s4));
        return;
      end
      owned = ghost_state[victim_line] == SF_EXCL;
      if (ghost_state[victim_line] == SF_INVALID || pipe_evict_state_s4 != ghost_state[victim_line] ||
          pipe_evict_sharers_s4 != ghost_sharers[victim_line] || pipe_evict_way_s4 != ghost_way[victim_line])
        fail($sformatf("recall of line %0d: state %0d sharers %h way %0d, ghost %0d %h way %0d",
                       victim_line, pipe_evict_state_s4, pipe_evict_sharers_s4, pipe_evict_way_s4,
                       ghost_state[victim_line], ghost_sharers[victim_line], ghost_way[victim_line]));
      if (pinned[pipe_evict_way_s4]) fail($sformatf("recall of set %0d took pinned way %0d", set, pipe_evict_way_s4));
      if (line_busy_model(victim_line)) fail($sformatf("recalled line %0d is busy", victim_line));
      if (!pipe_sf_write_s4 || pipe_sf_scrub_s4 || pipe_sf_way_s4 != pipe_evict_way_s4 ||
          pipe_sf_entry_s4[SF_STATE_LSB+:SF_STATE_W] != SF_INVALID)
        fail($sformatf("recall of line %0d did not write its way invalid", victim_line));
      // An owned line sends its OwnerSnoop, as any victim does
      snoop = expect_record(REC_OWNER_SNOOP, pipe_evict_line_s4, pipe_evict_way_s4,
                            low_agent(pipe_evict_sharers_s4), EVICT_XID_BASE + ev_next);
      if (rec_valid_s4 != {1'b0, mout_mirrored && owned} ||
          (mout_mirrored && owned && rec_s4[SNP_W-1:0] != snoop))
        fail($sformatf("recall of line %0d: record slots %b", victim_line, rec_valid_s4));
      if (mout_mirrored && owned && !mout_room) fail("recall record written without room");
      if (evict_mirrored_s4 != mout_mirrored || evict_rec_s4 != (mout_mirrored && owned))
        fail("recall eviction mirror fields wrong");
      if (ev_active[ev_next]) fail("eviction entry taken while busy");
      ev_active[ev_next] = 1'b1;
      ev_timer[ev_next] = $urandom_range(evict_delay_max / 2 + 1, evict_delay_max);
      ev_lineidx[ev_next] = victim_line;
      ev_line[ev_next] = pipe_evict_line_s4;
      ev_way[ev_next] = pipe_evict_way_s4;
      ev_sharers[ev_next] = pipe_evict_sharers_s4;
      ghost_state[victim_line] = SF_INVALID;
      ghost_sharers[victim_line] = '0;
      count_recalled++;
      if (owned) count_recall_owned++;
      if (rec_valid_s4[0]) count_recall_snoops++;
      return;
    end

    if (pipe_sf_write_s4 && !pipe_sf_scrub_s4) fail($sformatf("recall of set %0d wrote the SF without evicting", set));
    if (rec_valid_s4 != 2'b00) fail($sformatf("recall of set %0d wrote records without evicting", set));
    if (valid_count == 0) begin
      count_recall_empty++;
    end else if (!evict_pipe_avail) begin
      count_recall_full++;
    end else if (mout_mirrored && !mout_room) begin
      count_recall_room++;
    end else if (unheld == 0) begin
      count_recall_pinned++;
    end else if (cycle - evict_done_cycle[set] > 4) begin
      // a way freed after the pins were taken in S2 may still count as pinned
      fail($sformatf("recall of set %0d evicted nothing with %0d valid ways free", set, unpinned));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // S4 observation

  task automatic observe_s4();
    int line;
    int agent;
    int txn;
    logic [REQ_OPC_W-1:0] opcode;
    plan_t p;
    mplan_t m;
    bit had_bit;
    int holder_trk;
    int holder_ev;
    bit exp_capture;
    bit exp_slot;
    bit exp_keep;
    victim_t vic;

    if (!u_pipe.valid_s4) begin
      if (pipe_trk_alloc_s4 || pipe_trk_vic_s4 || pipe_evict_vic_s4 || pipe_trk_vwr_s4 || pipe_evict_alloc_s4) begin
        fail("S4 dispatch without a header");
      end
      return;
    end
    if (u_pipe.recall_s4) begin
      observe_recall();
      return;
    end
    line  = line_index(u_pipe.line_s4);
    agent = u_pipe.agent_s4;
    if (line < 0) begin
      fail($sformatf("S4 line %h is not in the pool", u_pipe.line_s4));
      return;
    end

    if (u_pipe.victim_s4) begin
      // VictimWB routing
      holder_trk = -1;
      holder_ev  = -1;
      for (int t = 0; t < TRACKERS; t++) begin
        if (trk_live(t) && trk_lineidx[t] == line) holder_trk = t;
      end
      for (int e = 0; e < EVICT_ENTRIES; e++) begin
        if (ev_active[e] && !ev_done_now[e] && ev_lineidx[e] == line) holder_ev = e;
      end
      exp_capture = 1'b0;
      exp_slot = 1'b0;
      exp_keep = 1'b0;
      if (holder_trk >= 0) begin
        exp_capture = trk_any_owner[holder_trk] ||
            (trk_owner_wait[holder_trk] && trk_owner[holder_trk] == agent);
        exp_slot = trk_agent[holder_trk] == agent &&
            (trk_opcode[holder_trk] == REQ_RD_OWN || trk_opcode[holder_trk] == REQ_UPGRADE);
        exp_keep = trk_agent[holder_trk] == agent && (trk_opcode[holder_trk] == REQ_RD_SHARED ||
                                                       trk_opcode[holder_trk] == REQ_RD_OWN ||
                                                       trk_opcode[holder_trk] == REQ_UPGRADE);
      end
      vic.flit = pipe_trk_vic_flit_s4;
      vic.buf_line = pipe_trk_vic_buf_s4;
      vic.has_data = pipe_trk_vic_has_data_s4;
      if (exp_capture) begin
        if (!(pipe_trk_vic_s4 && pipe_trk_vic_capture_s4 && pipe_trk_vic_id_s4 == holder_trk)) begin
          fail($sformatf(
               "victim of agent %0d line %0d not captured by tracker %0d", agent, line, holder_trk
               ));
        end
        if (!exp_keep) ghost_drop(line, agent);
        victim_flight[agent][line] = 1'b0;
        count_captured++;
        check_sf_write("captured victim", line, pipe_sf_write_s4 && !pipe_sf_scrub_s4);
      end else if (holder_ev >= 0) begin
        if (!(pipe_evict_vic_s4 && pipe_evict_vic_id_s4 == holder_ev)) begin
          fail($sformatf(
               "victim of agent %0d line %0d not handed to eviction entry %0d",
               agent,
               line,
               holder_ev
               ));
        end
        victim_flight[agent][line] = 1'b0;
        count_evict_vic++;
      end else if (exp_slot) begin
        if (!(pipe_trk_vic_s4 && !pipe_trk_vic_capture_s4 && pipe_trk_vic_id_s4 == holder_trk)) begin
          fail($sformatf(
               "victim of agent %0d line %0d not parked in tracker %0d", agent, line, holder_trk));
        end
        if (trk_slot[holder_trk])
          fail($sformatf("tracker %0d got a second parked victim", holder_trk));
        trk_slot[holder_trk] = 1'b1;
        trk_slot_vic[holder_trk] = vic;
        count_slot++;
      end else begin
        had_bit = (ghost_sharers[line] >> agent) & 1'b1;
        if (pipe_trk_vic_s4 || pipe_evict_vic_s4) begin
          fail($sformatf("victim of agent %0d line %0d routed to a holder", agent, line));
        end
        if (pipe_trk_vwr_s4 != u_pipe.vic_data_s4) begin
          fail($sformatf(
               "victim of agent %0d line %0d: memory write %0d with data %0d",
               agent,
               line,
               pipe_trk_vwr_s4,
               u_pipe.vic_data_s4
               ));
        end
        if (!had_bit && !tainted_set[pool_line[line][SET_W-1:0]])
          fail($sformatf("victim of agent %0d line %0d not named by the ghost", agent, line));
        ghost_drop(line, agent);
        check_sf_write("victim", line, had_bit);
        victim_flight[agent][line] = 1'b0;
      end
      return;
    end

    opcode = u_pipe.payload_s4[REQ_OPC_LSB+:REQ_OPC_W];
    txn = u_pipe.payload_s4[REQ_TXN_LSB+:TXN_W];

    if (opcode == REQ_CLEAN_EVICT) begin
      holder_ev = -1;
      for (int e = 0; e < EVICT_ENTRIES; e++) begin
        if (ev_active[e] && !ev_done_now[e] && ev_lineidx[e] == line) holder_ev = e;
      end
      if (pipe_evict_clean_s4 != (holder_ev >= 0) ||
          (holder_ev >= 0 && (pipe_evict_clean_id_s4 != holder_ev || pipe_evict_clean_agent_s4 != agent))) begin
        fail($sformatf(
             "CleanEvict of agent %0d line %0d: eviction entry clear %0d id %0d, expected entry %0d",
             agent,
             line,
             pipe_evict_clean_s4,
             pipe_evict_clean_id_s4,
             holder_ev
             ));
      end
      if (holder_ev >= 0) begin
        ev_sharers[holder_ev][agent] = 1'b0;
        count_clean_evict++;
      end
      had_bit = (ghost_sharers[line] >> agent) & 1'b1;
      if (pipe_trk_alloc_s4 || u_pipe.u_dispatch.outcome_park || u_pipe.u_dispatch.outcome_retry) begin
        fail($sformatf(
             "CleanEvict of agent %0d line %0d allocated, parked or was retried", agent, line));
      end
      ghost_drop(line, agent);
      check_sf_write("CleanEvict", line, had_bit);
      finish_txn(agent, txn);
      count_clean++;
      return;
    end

    if (line == watch_line && u_pipe.u_dispatch.outcome_park) watch_parks++;

    // While a claim is held, what it lacks goes to no other header
    if (pipe_trk_alloc_s4 && u_pipe.u_dispatch.park_claim_valid) begin
      if (u_pipe.u_dispatch.claim_own_s4) count_claim_alloc++;
      else if (pipe_dbuf_alloc_s4 && u_pipe.u_dispatch.park_claim_short[SHORT_BUF])
        fail($sformatf("agent %0d took a data buffer line that the claim waits for", agent));
      else if (pipe_evict_alloc_s4 && u_pipe.u_dispatch.park_claim_short[SHORT_EVICT])
        fail($sformatf("agent %0d took an eviction entry that the claim waits for", agent));
      else if (rec_valid_s4 != 2'b00 && u_pipe.u_dispatch.park_claim_short[SHORT_REC])
        fail($sformatf("agent %0d took record room that the claim waits for", agent));
    end

    if (pipe_trk_alloc_s4) begin
      p = plan(
          opcode,
          agent,
          ghost_state[line],
          ghost_sharers[line],
          tainted_set[pool_line[line][SET_W-1:0]]
      );
      m = mirror_plan(opcode, agent, ghost_state[line], ghost_sharers[line],
                      tainted_set[pool_line[line][SET_W-1:0]], mout_mirrored,
                      mout_fill_en && nearby_mask[agent], mout_early_ok);
      // a mirror fill adds the sharer and reads no memory
      if (m.fill) p.mem_read = 1'b0;
      check_records(line, agent, txn, opcode, m, ghost_state[line], ghost_sharers[line]);
      // With every memory read slot taken, or a victim write of the line still queued, the tracker
      // issues the read itself
      if (p.mem_read && (!mem_pipe_rd_ok || trk_pipe_vwr_hit_s4)) begin
        p.mem_read = 1'b0;
        p.read_after = 1'b1;
        count_read_later++;
        if (mem_pipe_rd_ok) count_vwr_later++;
      end
      if (arrival[line].size() == 0 || arrival[line][0] != agent * TXNS + txn) begin
        fail($sformatf("agent %0d txn %0d allocated line %0d out of arrival order", agent, txn, line
             ));
      end else begin
        void'(arrival[line].pop_front());
      end
      if (line_busy_model(line))
        fail($sformatf("line %0d allocated while a tracker or eviction is open", line));
      if (trk_phase[pipe_trk_id_s4] != T_FREE)
        fail($sformatf("tracker %0d allocated twice", pipe_trk_id_s4));
      if (pipe_trk_id_s4 >= trackers_usable && !trk_reserved[pipe_trk_id_s4]) begin
        fail($sformatf("tracker %0d is not offered", pipe_trk_id_s4));
      end
      if (pipe_trk_snp_kind_s4 != p.kind || (p.kind != KIND_NONE && pipe_trk_snp_vec_s4 != p.vec) ||
          pipe_trk_owner_wait_s4 != p.owner_wait || (p.owner_wait && pipe_trk_owner_s4 != p.owner) ||
          pipe_trk_mem_read_s4 != p.mem_read || pipe_trk_read_after_s4 != p.read_after ||
          pipe_trk_buf_valid_s4 != p.buf_valid || pipe_trk_grant_s4 != p.grant ||
          pipe_trk_opcode_s4 != p.opcode || pipe_trk_pinned_s4 != p.pinned || pipe_trk_any_owner_s4 != p.any_owner ||
          pipe_trk_fwd_s4 != p.fwd) begin
        fail($sformatf(
             "agent %0d op %0d line %0d ghost %0d/%h: dispatch kind %0d vec %h ow %0d/%0d mem %0d ra %0d buf %0d grant %0d op %0d, expected kind %0d vec %h ow %0d/%0d mem %0d ra %0d buf %0d grant %0d op %0d",
             agent,
             opcode,
             line,
             ghost_state[line],
             ghost_sharers[line],
             pipe_trk_snp_kind_s4,
             pipe_trk_snp_vec_s4,
             pipe_trk_owner_wait_s4,
             pipe_trk_owner_s4,
             pipe_trk_mem_read_s4,
             pipe_trk_read_after_s4,
             pipe_trk_buf_valid_s4,
             pipe_trk_grant_s4,
             pipe_trk_opcode_s4,
             p.kind,
             p.vec,
             p.owner_wait,
             p.owner,
             p.mem_read,
             p.read_after,
             p.buf_valid,
             p.grant,
             p.opcode
             ));
      end
      if (pipe_snp_valid_s4 != (p.kind != KIND_NONE) || pipe_mem_rd_s4 != p.mem_read ||
          pipe_dbuf_alloc_s4 != p.buf_valid) begin
        fail($sformatf(
             "agent %0d line %0d: snoop, memory or buffer dispatch does not match the record",
             agent,
             line
             ));
      end
      if (pipe_mem_rd_s4 && pipe_mem_rd_tag_s4 != MEM_TAG_W'(pipe_trk_id_s4))
        fail("memory read tag is not the tracker");
      if (pipe_snp_fwd_s4 != p.fwd || (p.fwd && (pipe_snp_fwd_node_s4 != NODE_W'(agent) ||
                                                  pipe_snp_fwd_txn_s4 != TXN_W'(txn))))
        fail($sformatf("agent %0d line %0d: forward fields do not name the requester", agent, line));
      if (p.fwd) count_fwd++;
      if (p.kind == KIND_INV && p.vec == '1) count_broadcast++;
      if (opcode == REQ_AMO) begin
        if (pipe_trk_amo_op_s4 != amo_op(agent, txn) || pipe_trk_amo_opa_s4 != amo_opa(agent, txn, line) ||
            pipe_trk_amo_opb_s4 != ~amo_opa(agent, txn, line) ||
            pipe_trk_addr_s4[LINE_OFS_W-1:0] != {amo_word(txn), 3'b000})
          fail($sformatf("agent %0d txn %0d: AMO operands or word lost on the way to the tracker", agent, txn));
        count_amo++;
        if (u_pipe.woken_s4) count_amo_woken++;
      end
      // a miss must not take a way pinned by another open transaction of the set
      if (p.pinned && ghost_state[line] == SF_INVALID) begin
        for (int t = 0; t < TRACKERS; t++) begin
          if (trk_live(
                  t
              ) && trk_pinned_m[t] && pool_line[trk_lineidx[t]][SET_W-1:0] ==
                  pool_line[line][SET_W-1:0] && trk_way_m[t] == pipe_trk_way_s4) begin
            fail($sformatf("line %0d took way %0d pinned by tracker %0d", line, pipe_trk_way_s4, t
                 ));
          end
        end
        for (int e = 0; e < EVICT_ENTRIES; e++) begin
          if (ev_active[e] && !ev_done_now[e] && ev_line[e][SET_W-1:0] == pool_line[line][SET_W-1:0] &&
              ev_way[e] == pipe_trk_way_s4) begin
            fail($sformatf(
                 "line %0d took way %0d held by eviction entry %0d", line, pipe_trk_way_s4, e));
          end
        end
      end
      // eviction of the way's old line
      if (pipe_evict_alloc_s4) begin
        int victim_line;
        victim_line = line_index(pipe_evict_line_s4);
        if (victim_line < 0 || victim_line == line) begin
          fail($sformatf("eviction of line %h is not a pool line", pipe_evict_line_s4));
        end else begin
          if (ghost_state[victim_line] != pipe_evict_state_s4 || ghost_sharers[victim_line] != pipe_evict_sharers_s4) begin
            fail($sformatf(
                 "evicted line %0d state %0d sharers %h, ghost %0d %h",
                 victim_line,
                 pipe_evict_state_s4,
                 pipe_evict_sharers_s4,
                 ghost_state[victim_line],
                 ghost_sharers[victim_line]
                 ));
          end
          if (line_busy_model(victim_line))
            fail($sformatf("evicted line %0d is busy", victim_line));
          if (ev_active[ev_next]) fail("eviction entry taken while busy");
          ev_active[ev_next] = 1'b1;
          ev_timer[ev_next] = $urandom_range(evict_delay_max / 2 + 1, evict_delay_max);
          ev_lineidx[ev_next] = victim_line;
          ev_line[ev_next] = pipe_evict_line_s4;
          ev_way[ev_next] = pipe_evict_way_s4;
          ev_sharers[ev_next] = pipe_evict_sharers_s4;
          ghost_state[victim_line] = SF_INVALID;
          ghost_sharers[victim_line] = '0;
          count_evicted++;
        end
      end else if (p.pinned && ghost_state[line] == SF_INVALID) begin
        // a miss that takes a way needs no eviction only if the way was empty
        if (u_pipe.victim_entry_s4[SF_STATE_LSB+:SF_STATE_W] != SF_INVALID) begin
          fail($sformatf("line %0d replaced a valid way without an eviction", line));
        end
      end
      ghost_state[line]   = p.state;
      ghost_sharers[line] = p.state == SF_INVALID ? '0 : p.sharers;
      check_sf_write("allocation", line, p.write);
      // tracker
      if (u_pipe.reserved_s4) begin
        if (!trk_reserved[pipe_trk_id_s4] || trk_rsv_agent[pipe_trk_id_s4] != agent ||
            trk_rsv_txn[pipe_trk_id_s4] != txn) begin
          fail($sformatf("resend of agent %0d txn %0d did not use its reserved tracker", agent, txn
               ));
        end
        trk_reserved[pipe_trk_id_s4] = 1'b0;
      end
      trk_phase[pipe_trk_id_s4] = T_GRANT;
      trk_timer[pipe_trk_id_s4] = $urandom_range(1, trk_delay_max);
      trk_lineidx[pipe_trk_id_s4] = line;
      trk_agent[pipe_trk_id_s4] = agent;
      trk_txn[pipe_trk_id_s4] = txn;
      trk_opcode[pipe_trk_id_s4] = p.opcode;
      trk_kind[pipe_trk_id_s4] = p.kind;
      trk_vec[pipe_trk_id_s4] = p.vec;
      trk_owner_wait[pipe_trk_id_s4] = p.owner_wait;
      trk_any_owner[pipe_trk_id_s4] = p.any_owner;
      trk_owner[pipe_trk_id_s4] = p.owner;
      trk_slot[pipe_trk_id_s4] = 1'b0;
      trk_pinned_m[pipe_trk_id_s4] = pipe_trk_pinned_s4;
      trk_way_m[pipe_trk_id_s4] = pipe_trk_way_s4;
      trk_hold_done[pipe_trk_id_s4] = hold_until_s2 && line == hold_line;
      if (hold_until_s2 && line == hold_line) hold_until_s2 = 1'b0;
      if (line == watch_line) watch_allocs++;
      count_alloc++;
    end else if (u_pipe.u_dispatch.outcome_park) begin
      count_park++;
      if (u_pipe.reserved_s4) count_rsv_park++;
      if (u_pipe.u_dispatch.outcome_wait) count_wait++;
      check_sf_write("park", line, 1'b0);
    end else if (u_pipe.u_dispatch.outcome_retry) begin
      m = mirror_plan(opcode, agent, ghost_state[line], ghost_sharers[line],
                      tainted_set[pool_line[line][SET_W-1:0]], mout_mirrored,
                      mout_fill_en && nearby_mask[agent], mout_early_ok);
      if (!mout_room && !u_pipe.u_dispatch.hold_any && (m.first != R_NONE || u_pipe.u_dispatch.rec_evict)) count_room_retry++;
      if (rec_valid_s4 != 2'b00) fail("records written for a retried header");
      if (u_pipe.woken_s4 || u_pipe.u_dispatch.park_held_s4)
        fail($sformatf("agent %0d txn %0d held a park entry and was answered Retry", agent, txn));
      if (!(pipe_ing_retry_valid && pipe_ing_retry_agent == agent && pipe_ing_retry_txn == txn)) begin
        fail($sformatf("S4 retry of agent %0d txn %0d not reported", agent, txn));
      end
      if (!trk_pipe_next_free_valid && !u_pipe.reserved_s4) count_no_tracker++;
      if (u_pipe.u_dispatch.hold_any && !u_pipe.woken_s4) begin
        if (u_pipe.reserved_s4) fail($sformatf("reserved resend of agent %0d txn %0d retried on a busy line",
                                               agent, txn));
        else if (u_pipe.u_dispatch.park_free_valid) count_park_kept++;
      end
      check_sf_write("retry", line, 1'b0);
      drop_arrival(line, agent, txn);
      retried(agent, txn);
      count_retry_s4++;
    end else begin
      fail($sformatf("request of agent %0d line %0d left S4 without an outcome", agent, line));
    end

    if (pipe_trk_rsv_release_s4) begin
      if (!u_pipe.reserved_s4 || !trk_reserved[pipe_trk_rsv_release_id_s4] ||
          trk_rsv_agent[pipe_trk_rsv_release_id_s4] != agent) begin
        fail("reservation released by the wrong header");
      end else begin
        trk_reserved[pipe_trk_rsv_release_id_s4] = 1'b0;
      end
    end else if (u_pipe.reserved_s4 && !pipe_trk_alloc_s4) begin
      fail("resend left S4 without allocating and kept its reservation");
    end
  endtask

  // A retried request is either resent on a reservation or dropped by its agent
  function automatic int free_unreserved(input int skip);
    int count;
    count = 0;
    for (int t = 0; t < trackers_usable; t++) begin
      if (trk_phase[t] == T_FREE && !trk_reserved[t] && t != skip) count++;
    end
    return count;
  endfunction

  // A held or refused request joins the list and is replayed or granted on a reservation. With
  // reservations off, its agent gives it up.
  task automatic retried(input int agent, input int txn);
    if (reserve_percent == 0) finish_txn(agent, txn);
    else list_queue.push_back(agent * TXNS + txn);
  endtask

  // The list reserves a tracker for its oldest entry only while the pipe leaves one open
  task automatic reserve_for_list();
    resend_t r;
    int id;
    int agent;
    int txn;
    id = -1;
    if (list_queue.size() == 0 || $urandom_range(0, 99) >= reserve_percent || !pipe_trk_park_spare ||
        !pipe_trk_rsv_open)
      return;
    for (int t = trackers_usable - 1; t >= 0 && id < 0; t--) begin
      if (trk_phase[t] == T_FREE && !trk_reserved[t] && t != last_alloc_id) id = t;
    end
    if (id < 0) return;
    agent = list_queue[0] / TXNS;
    txn = list_queue[0] % TXNS;
    void'(list_queue.pop_front());
    trk_reserved[id] = 1'b1;
    trk_rsv_agent[id] = agent;
    trk_rsv_txn[id] = txn;
    txn_resent[agent][txn] = 1'b1;
    r.flit = make_req(agent, txn, txn_line[agent][txn], txn_opcode[agent][txn], 1'b1, id);
    r.due = int'(cycle) + $urandom_range(2, 20);
    resend_queue.push_back(r);
    count_resend++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tracker and eviction behaviour

  task automatic apply_grant(input int t);
    int line;
    line = trk_lineidx[t];
    for (int a = 0; a < AGENTS; a++) begin
      if (trk_vec[t][a]) begin
        if (trk_kind[t] == KIND_INV) agent_state[a][line] = A_I;
        else if (trk_kind[t] == KIND_DGD && agent_state[a][line] == A_E) agent_state[a][line] = A_S;
      end
    end
    case (trk_opcode[t])
      REQ_RD_SHARED: agent_state[trk_agent[t]][line] = A_S;
      REQ_RD_OWN, REQ_UPGRADE: agent_state[trk_agent[t]][line] = A_E;
      default: begin
      end
    endcase
    finish_txn(trk_agent[t], trk_txn[t]);
  endtask

  function automatic bit any_victim_flight(input int line);
    for (int a = 0; a < MAX_AGENTS; a++) begin
      if (victim_flight[a][line]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic step_trackers();
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_done_now[t]) begin
        trk_done_now[t] = 1'b0;
        trk_phase[t] = T_FREE;
        if (trk_slot[t]) begin
          wake_queue.push_back(trk_slot_vic[t]);
          trk_slot[t] = 1'b0;
        end
      end else if (trk_phase[t] == T_GRANT) begin
        if (trk_timer[t] > 0) trk_timer[t]--;
        if (trk_timer[t] == 0 && !(trk_owner_wait[t] && victim_flight[trk_owner[t]][trk_lineidx[t]]) &&
            !(trk_any_owner[t] && any_victim_flight(
                trk_lineidx[t]
            ))) begin
          apply_grant(t);
          trk_phase[t] = T_DONE;
          trk_timer[t] = $urandom_range(0, done_delay_max);
        end
      end else if (trk_phase[t] == T_DONE) begin
        if (trk_timer[t] > 0) trk_timer[t]--;
        if (trk_hold_done[t]) begin
          // directed: complete in the cycle a younger header of the line is in S2
          if (u_pipe.u_look.valid_s2 && u_pipe.u_look.line_s2 == pool_line[trk_lineidx[t]] && !u_pipe.u_look.victim_s2) begin
            trk_done_now[t]  = 1'b1;
            trk_hold_done[t] = 1'b0;
            hold_seen_alloc  = 1'b1;
          end
        end else if (trk_timer[t] == 0) begin
          trk_done_now[t] = 1'b1;
        end
      end
    end
  endtask

  task automatic step_evictions();
    bit waiting;
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      if (ev_done_now[e]) begin
        ev_done_now[e] = 1'b0;
        ev_active[e]   = 1'b0;
        evict_done_cycle[ev_line[e][SET_W-1:0]] = cycle;
      end else if (ev_active[e]) begin
        if (ev_timer[e] > 0) ev_timer[e]--;
        waiting = 1'b0;
        for (int a = 0; a < AGENTS; a++) begin
          if (ev_sharers[e][a] && victim_flight[a][ev_lineidx[e]]) waiting = 1'b1;
        end
        if (ev_timer[e] == 0 && !waiting) begin
          for (int a = 0; a < AGENTS; a++) begin
            if (ev_sharers[e][a]) agent_state[a][ev_lineidx[e]] = A_I;
          end
          ev_done_now[e] = 1'b1;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random stimulus

  bit drain_only;

  task automatic random_issue();
    int agent;
    int line;
    int pick;
    logic [1:0] state;
    if ($urandom_range(0, 99) >= issue_percent) return;
    agent = $urandom_range(0, agents_used - 1);
    line  = $urandom_range(0, lines_used - 1);
    if (agent_open[agent][line] || free_txn(agent) < 0) return;
    state = agent_state[agent][line];
    // an owner whose VictimWB is still in flight may ask for the line again
    if (victim_flight[agent][line] && state != A_I) return;
    pick = $urandom_range(0, 99);
    // During the failover drain agents only give lines up
    if (drain_only) begin
      if (state == A_S && pick < 30) issue_request(agent, line, REQ_CLEAN_EVICT);
      else if (state == A_E && pick < 30) issue_victim(agent, line, $urandom_range(0, 1));
      return;
    end
    case (state)
      A_I: begin
        if (pick < 40) issue_request(agent, line, REQ_RD_SHARED);
        else if (pick < 80) issue_request(agent, line, REQ_RD_OWN);
        else if (pick < 86) issue_request(agent, line, REQ_RD_IO);
        else if (pick < 93) issue_request(agent, line, REQ_WR_IO);
        else issue_request(agent, line, REQ_AMO);
      end
      A_S: begin
        if (pick < 30) issue_request(agent, line, REQ_UPGRADE);
        else if (pick < 40) issue_request(agent, line, REQ_RD_IO);
        else if (pick < 45) issue_request(agent, line, REQ_WR_IO);
        else if (pick < 48) issue_request(agent, line, REQ_AMO);
        else if (pick < 48 + victim_percent) issue_request(agent, line, REQ_CLEAN_EVICT);
      end
      default: begin
        if (pick < victim_percent) issue_victim(agent, line, $urandom_range(0, 1));
        else if (pick < victim_percent + 10) issue_request(agent, line, REQ_RD_IO);
        else if (pick < victim_percent + 15) issue_request(agent, line, REQ_WR_IO);
        else if (pick < victim_percent + 18) issue_request(agent, line, REQ_AMO);
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main loop

  logic [REQ_W-1:0] req_head;
  bit req_present;
  victim_t vic_head;
  bit vic_present;
  victim_t wake_head;
  bit wake_present;
  bit stimulus_on;

  task automatic drive_outputs();
    int free_cnt;
    int rsv_cnt;
    int next_id;
    for (int t = 0; t < TRACKERS; t++) begin
      trk_active_m[t] = trk_phase[t] != T_FREE;
    end
    free_cnt = 0;
    rsv_cnt  = 0;
    next_id  = -1;
    for (int t = 0; t < trackers_usable; t++) begin
      if (trk_phase[t] == T_FREE && !trk_reserved[t]) begin
        free_cnt++;
        if (next_id < 0 && t != last_alloc_id) next_id = t;
      end
    end
    for (int t = 0; t < TRACKERS; t++) begin
      trk_pipe_active[t] <= trk_active_m[t];
      trk_pipe_line[t*LINE_ADDR_W+:LINE_ADDR_W] <= trk_active_m[t] ? pool_line[trk_lineidx[t]] : '0;
      trk_pipe_set[t*SF_SET_W_MAX+:SF_SET_W_MAX] <=
          trk_active_m[t] ? SF_SET_W_MAX'(pool_line[trk_lineidx[t]][SET_W-1:0]) : '0;
      trk_pipe_way[t*WAY_W+:WAY_W] <= trk_way_m[t];
      trk_pipe_pinned[t] <= trk_active_m[t] && trk_pinned_m[t];
      trk_pipe_done[t] <= trk_done_now[t];
      rsv_valid_q[t] <= trk_reserved[t];
      if (trk_reserved[t]) rsv_cnt++;
      rsv_agent_q[t] <= AGENT_W'(trk_rsv_agent[t]);
      rsv_txn_q[t] <= TXN_W'(trk_rsv_txn[t]);
    end
    trk_pipe_free_count <= (TRK_W + 1)'(free_cnt);
    trk_pipe_rsv_count <= (TRK_W + 1)'(rsv_cnt);
    if (rst_n && int'(u_pipe.u_dispatch.park_count) + rsv_cnt > PARK_ENTRIES) begin
      fail($sformatf("%0d parked and %0d reserved exceed the park list", u_pipe.u_dispatch.park_count, rsv_cnt));
    end
    trk_pipe_next_free_valid <= next_id >= 0;
    trk_pipe_next_free_id <= next_id >= 0 ? TRK_W'(next_id) : '0;
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      evict_pipe_active[e] <= ev_active[e];
      evict_pipe_line[e*LINE_ADDR_W+:LINE_ADDR_W] <= ev_line[e];
      evict_pipe_set[e*SF_SET_W_MAX+:SF_SET_W_MAX] <= SF_SET_W_MAX'(ev_line[e][SET_W-1:0]);
      evict_pipe_way[e*WAY_W+:WAY_W] <= ev_way[e];
      evict_pipe_done[e] <= ev_done_now[e];
    end
    ing_pipe_req_valid <= req_present;
    ing_pipe_req_flit <= req_head;
    ing_pipe_vic_valid <= vic_present;
    ing_pipe_vic_flit <= vic_head.flit;
    ing_pipe_vic_buf <= vic_head.buf_line;
    ing_pipe_vic_has_data <= vic_head.has_data;
    trk_pipe_vic_wake_valid <= wake_present;
    trk_pipe_vic_wake_flit <= wake_head.flit;
    trk_pipe_vic_wake_buf <= wake_head.buf_line;
    trk_pipe_vic_wake_has_data <= wake_head.has_data;
    dbuf_pipe_avail <= $urandom_range(0, 99) < dbuf_percent;
    dbuf_pipe_avail_dat_wait <= $urandom_range(0, 99) < dbuf_percent;
    dbuf_pipe_line <= DBUF_W'($urandom_range(0, DBUF_LINES - 1));
    mem_pipe_rd_ok <= $urandom_range(0, 99) < mem_percent;
  endtask

  // Reservation lookup is combinational in the tracker pool
  always_comb begin
    trk_pipe_rsv_valid = rsv_valid_q[pipe_trk_rsv_id];
    trk_pipe_rsv_agent = rsv_agent_q[pipe_trk_rsv_id];
    trk_pipe_rsv_txn   = rsv_txn_q[pipe_trk_rsv_id];
  end

  // Eviction buffer availability, registered, one entry chosen a cycle ahead
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
    end
  end

  task automatic clock_step();
    int agent;
    int txn;
    int line;
    int free_low;

    // handshakes seen at this edge
    if (ing_pipe_req_valid && pipe_ing_req_ready) begin
      agent = ing_pipe_req_flit[REQ_SRC_LSB+:NODE_W];
      txn = ing_pipe_req_flit[REQ_TXN_LSB+:TXN_W];
      line = line_index(ing_pipe_req_flit[REQ_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W]);
      if (pipe_ing_retry_valid && !u_pipe.u_dispatch.outcome_retry) fail("Retry reported outside S4");
      if (ing_pipe_req_flit[REQ_OPC_LSB+:REQ_OPC_W] != REQ_CLEAN_EVICT) begin
        arrival[line].push_back(agent * TXNS + txn);
      end
      req_present = 1'b0;
    end else if (ing_pipe_req_valid && ing_pipe_req_flit[REQ_OPC_LSB+:REQ_OPC_W] != REQ_CLEAN_EVICT &&
                 !u_pipe.u_pick.ing_reserved && !pipe_ing_credit_ok) begin
      // Ingress holds a header that finds no credit, and replays it on a reservation
      agent = ing_pipe_req_flit[REQ_SRC_LSB+:NODE_W];
      txn = ing_pipe_req_flit[REQ_TXN_LSB+:TXN_W];
      count_held++;
      retried(agent, txn);
      req_present = 1'b0;
    end
    if (u_pipe.take_woken && !u_pipe.u_pick.credit_free) fail("woken head entered S1 without a credit");
    if (ing_pipe_vic_valid && pipe_ing_vic_ready) vic_present = 1'b0;
    if (trk_pipe_vic_wake_valid && pipe_trk_vic_wake_ready) wake_present = 1'b0;

    observe_s4();
    if (pipe_trk_alloc_s4) last_alloc_id = pipe_trk_id_s4;
    else last_alloc_id = -1;

    // eviction entry picked for the next allocation
    free_low = -1;
    for (int e = EVICT_ENTRIES - 1; e >= 0; e--) begin
      if (!ev_active[e]) free_low = e;
    end

    ev_next = free_low < 0 ? 0 : free_low;
    evict_pipe_avail <= free_low >= 0 && ($urandom_range(0, 99) < evict_avail_percent);
    if (mirror_random) mout_room <= $urandom_range(0, 99) < room_percent;
    // early grants held for stretches, as after a turn-on
    if (mirror_random && $urandom_range(0, 199) == 0) mout_early_ok <= !mout_early_ok;

    step_trackers();
    step_evictions();

    reserve_for_list();

    // stimulus
    if (stimulus_on && random_stimulus) random_issue();
    for (int i = 0; i < resend_queue.size(); i++) begin
      if (resend_queue[i].due <= int'(cycle)) begin
        req_queue.push_front(resend_queue[i].flit);
        resend_queue.delete(i);
        break;
      end
    end
    if (!req_present && req_queue.size() > 0) begin
      req_head = req_queue.pop_front();
      req_present = 1'b1;
    end
    if (!vic_present && vic_queue.size() > 0) begin
      vic_head = vic_queue.pop_front();
      vic_present = 1'b1;
    end
    if (!wake_present && wake_queue.size() > 0) begin
      wake_head = wake_queue.pop_front();
      wake_present = 1'b1;
    end

    if (pipe_ras_err_valid) fail("unexpected error event from the pipe");
    if (sf_ras_err_valid && !inject_expected) fail("unexpected error event from the SF");
    // the entry written with an injected double error is lost and its set tainted
    if (sf_ras_inject_done) begin
      line = line_index(u_pipe.line_s4);
      tainted_set[u_pipe.line_s4[SET_W-1:0]] = 1'b1;
      ghost_state[line] = SF_INVALID;
      ghost_sharers[line] = '0;
      inject_arm <= 1'b0;
      count_injected++;
    end
    drive_outputs();
  endtask

  // ---------------------------------------------------------------------------------------------
  // End checks

  bit quiet;
  function automatic bit drained();
    if (req_present || vic_present || wake_present || req_queue.size() || vic_queue.size() ||
        wake_queue.size() || resend_queue.size() || list_queue.size())
      return 1'b0;
    if (u_pipe.valid_s1 || u_pipe.u_look.valid_s2 || u_pipe.u_look.valid_s3 || u_pipe.valid_s4) return 1'b0;
    for (int t = 0; t < TRACKERS; t++) if (trk_phase[t] != T_FREE || trk_reserved[t]) return 1'b0;
    for (int e = 0; e < EVICT_ENTRIES; e++) if (ev_active[e]) return 1'b0;
    for (int a = 0; a < MAX_AGENTS; a++)
    for (int t = 0; t < TXNS; t++) if (txn_busy[a][t]) return 1'b0;
    return 1'b1;
  endfunction

  // The SF image: decode every row of every bank, taking the posted buffer where it holds the row
  localparam CODE_W = ENTRY_W + 7 + 1;
  localparam ROW_BITS = SF_WAYS * CODE_W + PLRU_W;
  localparam ROWS = SF_SETS / SF_BANKS;
  logic [ROW_BITS-1:0] probe_row;
  logic [SF_WAYS*ENTRY_W-1:0] probe_entries;
  logic [SF_WAYS-1:0] probe_single;
  logic [SF_WAYS-1:0] probe_double;

  generate
    for (genvar w = 0; w < SF_WAYS; w++) begin : g_probe
      sch_sf_dec #(
          .ENTRY_W(ENTRY_W)
      ) u_dec (
          .code(probe_row[w*CODE_W+:CODE_W]),
          .entry(probe_entries[w*ENTRY_W+:ENTRY_W]),
          .single_error(probe_single[w]),
          .double_error(probe_double[w])
      );
    end
  endgenerate

  logic [ROW_BITS-1:0] bank_rows[SF_BANKS][ROWS];
  logic [SF_BANKS-1:0] bank_posted;
  bit snapshot = 1'b0;
  logic [ROW_BITS-1:0] bank_posted_row[SF_BANKS];
  int bank_posted_addr[SF_BANKS];

  generate
    for (genvar b = 0; b < SF_BANKS; b++) begin : g_bank_probe
      // Copied only on request, a copy on every RAM write slows the simulation down
      always @(snapshot) begin
        for (int r = 0; r < ROWS; r++) bank_rows[b][r] = u_sf.g_bank[b].u_ram.mem[r];
        bank_posted[b] = u_sf.g_bank[b].valid_q;
        bank_posted_row[b] = u_sf.g_bank[b].row_q;
        bank_posted_addr[b] = int'(u_sf.g_bank[b].addr_q);
      end
    end
  endgenerate

  task automatic check_sf_image();
    int found[MAX_LINES];
    logic [ENTRY_W-1:0] entry;
    logic [LINE_ADDR_W-1:0] line_addr;
    int line;
    for (int i = 0; i < lines_used; i++) found[i] = 0;
    snapshot = !snapshot;
    #1;
    for (int set = 0; set < SF_SETS; set++) begin
      int bank;
      int row;
      bank = set % SF_BANKS;
      row = set / SF_BANKS;
      probe_row = (bank_posted[bank] && bank_posted_addr[bank] == row) ? bank_posted_row[bank] : bank_rows[bank][row];
      #1;
      for (int w = 0; w < SF_WAYS; w++) begin
        entry = probe_entries[w*ENTRY_W+:ENTRY_W];
        if (probe_single[w] || (probe_double[w] && !tainted_set[set]))
          fail($sformatf("SF set %0d way %0d has an ECC error", set, w));
        if (entry[SF_STATE_LSB+:SF_STATE_W] == SF_INVALID) continue;
        if (entry[SF_STATE_LSB+:SF_STATE_W] == SF_BROKEN) begin
          if (!tainted_set[set])
            fail($sformatf("SF set %0d way %0d is BROKEN without an injection", set, w));
          continue;
        end
        line_addr = {entry[SF_TAG_LSB+:TAG_W], SET_W'(set)};
        line = line_index(line_addr);
        if (line < 0) begin
          fail($sformatf("SF set %0d way %0d holds line %h outside the pool", set, w, line_addr));
          continue;
        end
        found[line]++;
        if (entry[SF_STATE_LSB+:SF_STATE_W] != ghost_state[line] ||
            entry[SF_SHARERS_LSB+:AGENTS] != ghost_sharers[line]) begin
          fail($sformatf(
               "SF line %0d state %0d sharers %h, ghost state %0d sharers %h",
               line,
               entry[SF_STATE_LSB+:SF_STATE_W],
               entry[SF_SHARERS_LSB+:AGENTS],
               ghost_state[line],
               ghost_sharers[line]
               ));
        end
      end
    end
    count_sf_lines = 0;
    for (int i = 0; i < lines_used; i++) count_sf_lines += found[i];
    for (int i = 0; i < lines_used; i++) begin
      if (found[i] > 1) fail($sformatf("line %0d is in the SF %0d times", i, found[i]));
      if (found[i] == 0 && ghost_state[i] != SF_INVALID)
        fail($sformatf("line %0d is missing from the SF", i));
    end
  endtask

  // Trace of S4 outcomes and completions with +trace
  bit trace;
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (u_pipe.valid_s4) begin
        $display(
            "%0d S4 vic=%0d woken=%0d pidx=%0d agent=%0d line=%h alloc=%0d/%0d park=%0d retry=%0d hold trk=%h ev=%h park=%h",
            cycle, u_pipe.victim_s4, u_pipe.woken_s4, u_pipe.park_index_s4, u_pipe.agent_s4,
            u_pipe.line_s4, pipe_trk_alloc_s4, pipe_trk_id_s4, u_pipe.u_dispatch.outcome_park,
            u_pipe.u_dispatch.outcome_retry, u_pipe.trk_hold_s4, u_pipe.evict_hold_s4, u_pipe.park_hold_s4);
      end
      if (trk_pipe_done != 0) $display("%0d done trk %h", cycle, trk_pipe_done);
      $display("%0d park valid %h hold %h prev %h inpipe %h h0 %0d h1 %0d act %h", cycle,
               u_pipe.u_dispatch.u_park.valid_q, u_pipe.u_dispatch.u_park.hold_q, u_pipe.u_dispatch.u_park.has_prev_q,
               u_pipe.u_dispatch.u_park.in_pipe_q, u_pipe.u_dispatch.u_park.holder_q[0], u_pipe.u_dispatch.u_park.holder_q[1],
               trk_pipe_active);
      if (evict_pipe_done != 0) $display("%0d done evict %h", cycle, evict_pipe_done);
      if (u_pipe.take_woken) $display("%0d S0 woken entry %0d", cycle, u_pipe.park_pick_index);
      if (u_pipe.u_dispatch.outcome_park)
        $display(
            "%0d park into %0d new=%0d holder %0d hasprev %0d prev %0d",
            cycle,
            u_pipe.park_free_index,
            u_pipe.s4_park_new,
            u_pipe.u_dispatch.hold_xid,
            |u_pipe.park_hold_s4,
            u_pipe.u_dispatch.park_prev_vector
        );
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tests

  task automatic set_pool(input int sets, input int tags_per_set);
    int n;
    n = 0;
    for (int s = 0; s < sets; s++) begin
      for (int t = 0; t < tags_per_set; t++) begin
        pool_line[n] = {TAG_W'(32'h100 + t * 3 + s), SET_W'(s * 5 % SF_SETS)};
        n++;
      end
    end
    lines_used = n;
  endtask

  task automatic run_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while (!drained() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!drained()) fail($sformatf("did not drain within %0d cycles", limit));
  endtask

  // Wait until an agent's request on a line has finished
  task automatic wait_line_free(input int agent, input int line);
    int waited;
    waited = 0;
    while ((agent_open[agent][line] || victim_flight[agent][line]) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (agent_open[agent][line]) fail($sformatf("agent %0d line %0d did not finish", agent, line));
  endtask

  task automatic test_basic();
    set_pool(8, 4);
    agents_used = 4;
    random_stimulus = 1'b1;
    stimulus_on = 1'b1;
    run_cycles(stimulus_cycles);
    stimulus_on = 1'b0;
  endtask

  task automatic no_resource_retry();
    dbuf_percent = 100;
    mem_percent = 100;
    evict_avail_percent = 100;
  endtask

  task automatic test_same_line();
    // CleanEvict then RdOwn back to back
    no_resource_retry();
    set_pool(2, 2);
    agents_used = 8;
    random_stimulus = 1'b0;
    stimulus_on = 1'b1;
    issue_request(1, 0, REQ_RD_SHARED);
    issue_request(2, 0, REQ_RD_SHARED);
    wait_line_free(1, 0);
    wait_line_free(2, 0);
    wait_idle(500);
    issue_request(1, 0, REQ_CLEAN_EVICT);
    issue_request(3, 0, REQ_RD_OWN);
    wait_idle(500);
    if (ghost_state[0] != SF_EXCL || ghost_sharers[0] != 32'h8)
      fail("CleanEvict then RdOwn: line not Exclusive to agent 3");

    // a tracker that completes while the next header of its line is in S2
    hold_line = 1;
    hold_until_s2 = 1'b1;
    hold_seen_alloc = 1'b0;
    watch_line = 1;
    watch_parks = 0;
    watch_allocs = 0;
    issue_request(4, 1, REQ_RD_OWN);
    run_cycles(12);
    issue_request(5, 1, REQ_RD_OWN);
    wait_idle(500);
    if (!hold_seen_alloc) fail("tracker never completed with a header of its line in S2");
    if (watch_parks != 0) fail("header parked behind a tracker that completed before S4");
    if (watch_allocs != 2) fail($sformatf("line 1 allocated %0d times, expected 2", watch_allocs));

    // many requests on one line
    watch_line  = 2;
    watch_parks = 0;
    for (int a = 0; a < 8; a++) issue_request(a, 2, a % 2 ? REQ_RD_OWN : REQ_RD_SHARED);
    wait_idle(4000);
    if (watch_parks == 0) fail("no request parked on a busy line");

    // random traffic on few lines
    dbuf_percent = 90;
    mem_percent = 90;
    random_stimulus = 1'b1;
    run_cycles(stimulus_cycles);
    stimulus_on = 1'b0;
  endtask

  task automatic test_same_set();
    int first_way;
    // one set, more lines than ways
    no_resource_retry();
    set_pool(1, 24);
    agents_used = 6;
    random_stimulus = 1'b0;
    stimulus_on = 1'b1;
    for (int l = 0; l < 16; l++) issue_request(l % agents_used, l, REQ_RD_OWN);
    wait_idle(3000);
    for (int l = 0; l < 16; l++) begin
      if (ghost_state[l] != SF_EXCL) fail($sformatf("fill: line %0d not Exclusive", l));
    end

    // two misses back to back in the full set must evict two different ways
    trk_delay_max = 60;
    issue_request(0, 16, REQ_RD_OWN);
    issue_request(1, 17, REQ_RD_OWN);
    first_way = -1;
    for (int c = 0; c < 200 && count_evicted < 2; c++) begin
      @(posedge clk);
      if (pipe_evict_alloc_s4) begin
        if (first_way < 0) first_way = pipe_evict_way_s4;
        else if (pipe_evict_way_s4 == first_way) fail("two misses evicted the same way");
      end
    end
    if (count_evicted < 2) fail("the two misses did not both evict");

    // a request for a line in the eviction buffer parks until the back-invalidation ends
    evict_delay_max = 80;
    watch_line = 2;
    watch_parks = 0;
    watch_allocs = 0;
    issue_request(2, 18, REQ_RD_OWN);
    @(posedge clk);
    for (int c = 0; c < 200 && !(pipe_evict_alloc_s4 && u_pipe.line_s4 == pool_line[18]); c++)
      @(posedge clk);
    if (pipe_evict_alloc_s4 && u_pipe.line_s4 == pool_line[18]) begin
      int requester;
      watch_line = line_index(pipe_evict_line_s4);
      requester  = (int'(low_agent(pipe_evict_sharers_s4)) + 1) % agents_used;
      @(posedge clk);
      issue_request(requester, watch_line, REQ_RD_SHARED);
    end else begin
      fail("no eviction for the third miss");
    end
    wait_idle(3000);
    if (watch_parks == 0) fail("request for a line in the eviction buffer did not park");
    if (watch_allocs == 0) fail("request for a line in the eviction buffer was never served");
    trk_delay_max = 6;
    evict_delay_max = 12;

    dbuf_percent = 90;
    mem_percent = 90;
    evict_avail_percent = 80;
    random_stimulus = 1'b1;
    run_cycles(stimulus_cycles);
    stimulus_on = 1'b0;
  endtask

  // Directed mirror cases: the owned victim's OwnerSnoop ahead of the new line's Inv, a refusal
  // for lack of room, a fill and the two S4 records of a sole-sharer Upgrade
  int pair_seen;
  always @(posedge clk) begin
    if (rst_n && rec_valid_s4 == 2'b11 && rec_s4[SNP_OPC_LSB+:SNP_OPC_W] == REC_OWNER_SNOOP &&
        rec_s4[SNP_XID_LSB+:XID_W] >= EVICT_XID_BASE && rec_s4[SNP_W+SNP_OPC_LSB+:SNP_OPC_W] == REC_INV &&
        rec_s4[SNP_W+SNP_XID_LSB+:XID_W] < TRACKERS)
      pair_seen++;
  end

  task automatic test_mirror_directed();
    int mark;
    no_resource_retry();
    set_pool(1, 24);
    agents_used = 6;
    mout_mirrored = 1'b1;
    mout_fill_en = 1'b1;
    nearby_mask = 32'h0000_0002;
    random_stimulus = 1'b0;
    stimulus_on = 1'b1;

    // Sixteen owned lines fill the set, each with an Inv and no wait for it
    for (int l = 0; l < 16; l++) issue_request(l % agents_used, l, REQ_RD_OWN);
    wait_idle(3000);
    if (count_rec_decisions != 16) fail($sformatf("%0d decisions with records, expected 16", count_rec_decisions));
    if (count_mirror_held != 0) fail("a grant of an Unowned line was held for the mirror");

    // A miss in the full set evicts an owned line: its OwnerSnoop in slot 0, the Inv behind it
    issue_request(0, 16, REQ_RD_OWN);
    wait_idle(3000);
    if (pair_seen != 1 || count_evict_snoops != 1)
      fail("owned victim's OwnerSnoop not queued ahead of the new line's Inv");

    // No room: a RdShared of an owned line needs an OwnerSnoop and is answered Retry
    mout_room = 1'b0;
    mark = count_retry_s4;
    issue_request(5, 1, REQ_RD_SHARED);
    repeat (20) @(posedge clk);
    if (count_retry_s4 != mark + 1 || count_room_retry != 1) fail("no Retry for lack of record room");
    mout_room = 1'b1;
    wait_idle(3000);

    // A line Shared by agent 0: a nearby RdShared becomes a fill, then agent 0's Upgrade is
    // not the sole sharer any more and waits for the mirror
    issue_request(0, 20, REQ_RD_SHARED);
    wait_idle(3000);
    issue_request(1, 20, REQ_RD_SHARED);
    wait_idle(3000);
    if (count_fills != 1) fail("nearby RdShared of a Shared line did not become a fill");
    mark = count_mirror_held;
    issue_request(0, 20, REQ_UPGRADE);
    wait_idle(3000);
    if (count_mirror_held != mark + 1) fail("Upgrade with another sharer not held for the mirror");

    // Sole sharer: Inv and Grant in one dispatch, grant not held
    issue_request(3, 21, REQ_RD_SHARED);
    wait_idle(3000);
    mark = count_mirror_held;
    issue_request(3, 21, REQ_UPGRADE);
    wait_idle(3000);
    if (count_upgrade_records != 2 || count_mirror_held != mark)
      fail("sole-sharer Upgrade did not send Inv and Grant at once");

    // Before the first MirrorAck since turn-on the same two grants are held
    mout_early_ok = 1'b0;
    issue_request(4, 22, REQ_RD_SHARED);
    wait_idle(3000);
    mark = count_mirror_held;
    issue_request(4, 22, REQ_UPGRADE);
    wait_idle(3000);
    if (count_upgrade_records != 3 || count_mirror_held != mark + 1)
      fail("sole-sharer Upgrade before the first MirrorAck not held");
    mark = count_mirror_held;
    issue_request(5, 23, REQ_RD_OWN);
    wait_idle(3000);
    if (count_mirror_held != mark + 1) fail("RdOwn of an Unowned line before the first MirrorAck not held");
    mout_early_ok = 1'b1;
    stimulus_on = 1'b0;
  endtask

  // A read of a line whose VictimWB waits in the trackers' queue is left to its tracker
  task automatic test_vwr_read();
    no_resource_retry();
    set_pool(2, 8);
    agents_used = 4;
    random_stimulus = 1'b0;
    stimulus_on = 1'b1;
    vwr_drain_percent = 0;
    for (int l = 0; l < 4; l++) begin
      issue_request(1, l, REQ_RD_OWN);
      wait_line_free(1, l);
    end
    wait_idle(500);
    for (int l = 0; l < 4; l++) issue_victim(1, l, 1'b1);
    wait_idle(500);
    if (vwr_model.size() != 4) fail($sformatf("%0d victim writes queued, expected 4", vwr_model.size()));
    for (int l = 0; l < 4; l++) issue_request(2, l, REQ_RD_SHARED);
    wait_idle(500);
    if (count_vwr_later != 4)
      fail($sformatf("%0d reads left to trackers behind queued victims, expected 4", count_vwr_later));

    // A line with no queued victim still reads in S4
    issue_request(3, 5, REQ_RD_SHARED);
    wait_idle(500);
    if (count_vwr_later != 4) fail("read of a line without a queued victim left to its tracker");

    // Victims and reads of the same lines, with the queue draining at random
    vwr_drain_percent = 10;
    agents_used = 8;
    victim_percent = 50;
    random_stimulus = 1'b1;
    run_cycles(stimulus_cycles);
    stimulus_on = 1'b0;
    vwr_drain_percent = 50;
    $display("%s: reads left to trackers behind victim writes %0d", report_name, count_vwr_later);
  endtask

  task automatic test_retry();
    set_pool(4, 3);
    agents_used = 32;
    trackers_usable = 4;
    trk_delay_max = 40;
    done_delay_max = 20;
    issue_percent = 90;
    reserve_percent = 50;
    random_stimulus = 1'b1;
    stimulus_on = 1'b1;
    run_cycles(stimulus_cycles);
    stimulus_on = 1'b0;
    if (count_held == 0) fail("no header held with the trackers exhausted");
    if (count_resend == 0) fail("no resend on a reservation");
  endtask

  // Wait until a request has left the ingress port
  task automatic wait_taken(input int agent, input int line);
    int waited;
    waited = 0;
    while (waited < 200 && !(ing_pipe_req_valid && pipe_ing_req_ready &&
                             ing_pipe_req_flit[REQ_SRC_LSB+:NODE_W] == agent &&
                             ing_pipe_req_flit[REQ_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W] == pool_line[line])) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // The line A must be the only way of lowest class in its full set: A is Shared by one agent,
  // every other way by two
  task automatic victim_forward_case(input int line_a, input int line_b, input bit read_variant);
    int evictions;
    issue_request(1, line_a, REQ_RD_SHARED);
    wait_idle(2000);
    evictions = count_evicted;
    count_clean_evict = 0;
    watch_line = line_a;
    watch_parks = 0;
    watch_allocs = 0;
    issue_request(0, line_b, REQ_RD_SHARED);
    wait_taken(0, line_b);
    @(posedge clk);
    if (read_variant) issue_request(1, line_a, REQ_RD_OWN);
    else issue_request(1, line_a, REQ_CLEAN_EVICT);
    wait_idle(2000);
    // in the read variant the RdOwn of A is a miss in the full set and evicts again
    if (count_evicted != evictions + 1 + read_variant) fail("unexpected number of evictions");
    if (!read_variant && ghost_state[line_b] != SF_SHARED) fail("line B is not Shared");
    if (!read_variant && count_clean_evict != 1)
      fail("CleanEvict did not clear its sender in the eviction entry");
    if (read_variant && watch_parks == 0)
      fail("RdOwn of the evicted line did not park behind the eviction entry");
    if (read_variant && watch_allocs != 1) fail("RdOwn of the evicted line was not served once");
  endtask

  task automatic test_victim_forward();
    no_resource_retry();
    set_pool(1, 18);
    agents_used = 4;
    evict_delay_max = 40;
    random_stimulus = 1'b0;
    stimulus_on = 1'b1;
    for (int l = 2; l < 17; l++) begin
      issue_request(2 + 2 * (l % 4), l, REQ_RD_SHARED);
      issue_request(3 + 2 * (l % 4), l, REQ_RD_SHARED);
    end
    wait_idle(4000);
    // A is line 0 and B line 1; B then holds the only way of lowest class, so A and C repeat it
    victim_forward_case(0, 1, 1'b0);
    victim_forward_case(0, 17, 1'b1);
    stimulus_on = 1'b0;
  endtask

  task automatic test_tainted();
    no_resource_retry();
    set_pool(1, 7);
    agents_used = 8;
    random_stimulus = 1'b0;
    stimulus_on = 1'b1;
    inject_expected = 1'b1;
    issue_request(1, 0, REQ_RD_OWN);
    issue_request(2, 1, REQ_RD_SHARED);
    wait_idle(500);
    // the next S4 write stores line 2 with a double error
    inject_arm <= 1'b1;
    issue_request(4, 2, REQ_RD_SHARED);
    wait_idle(500);
    if (count_injected != 1) fail("the injection was not applied");
    // misses in the tainted set
    issue_request(5, 2, REQ_RD_OWN);
    wait_idle(500);
    issue_request(6, 3, REQ_RD_SHARED);
    wait_idle(500);
    // WrIO and AMO misses broadcast too
    issue_request(7, 4, REQ_WR_IO);
    wait_idle(500);
    issue_request(7, 5, REQ_AMO);
    wait_idle(500);
    if (count_broadcast != 4) fail($sformatf("%0d broadcast snoops, expected 4", count_broadcast));
    // and so does a RdIO miss
    issue_request(0, 6, REQ_RD_IO);
    wait_idle(500);
    if (count_broadcast != 5) fail($sformatf("%0d broadcast snoops after a RdIO miss, expected 5", count_broadcast));
    // a hit in the tainted set is served as usual
    issue_request(3, 1, REQ_RD_SHARED);
    wait_idle(500);
    if (ghost_state[2] != SF_EXCL || ghost_sharers[2] != 32'h20)
      fail("line 2 is not Exclusive to agent 5");
    if (ghost_state[3] != SF_SHARED || ghost_sharers[3] != 32'h40)
      fail("line 3 is not Shared by agent 6 alone");
    if (ghost_sharers[1] != 32'hc) fail("line 1 is not Shared by agents 2 and 3");
    if (agent_state[4][2] != A_I) fail("agent 4 kept line 2 after the broadcast");
    // random traffic in the tainted set
    random_stimulus = 1'b1;
    run_cycles(stimulus_cycles);
    stimulus_on = 1'b0;
  endtask

  task automatic test_ecc_scrub();
    int scrubs;
    int retries;
    set_pool(1, 4);
    agents_used = 4;
    random_stimulus = 1'b0;
    stimulus_on = 1'b1;
    inject_expected = 1'b1;
    issue_request(1, 0, REQ_RD_SHARED);
    wait_idle(500);
    run_cycles(20);

    // Flip one bit of way 0 in the row of set 0, straight in the RAM, so the next lookup of the set
    // reads a correctable error. A posted row would overwrite the flip, so none may be pending.
    if (u_sf.g_bank[0].valid_q) fail("bank 0 still holds a posted row");
    u_sf.g_bank[0].u_ram.mem[0][0] = !u_sf.g_bank[0].u_ram.mem[0][0];

    // Misses with no data buffer or memory slot are retried at S4 and change no SF entry, so the
    // corrected row can only go back through the scrub write.
    dbuf_percent = 0;
    mem_percent = 0;
    retries = count_retry_s4;
    scrubs = 0;
    issue_request(2, 1, REQ_RD_SHARED);
    repeat (60) begin
      @(posedge clk);
      if (pipe_sf_write_s4 && pipe_sf_scrub_s4) scrubs++;
    end
    if (count_retry_s4 == retries) fail("no Retry at S4 without a data buffer");
    if (scrubs == 0) fail("a lookup that read an ECC error and changed no entry wrote no scrub");
    snapshot = !snapshot;
    #1;
    probe_row = u_sf.g_bank[0].valid_q && u_sf.g_bank[0].addr_q == 0 ? u_sf.g_bank[0].row_q : bank_rows[0][0];
    #1;
    if (probe_single[0]) fail("set 0 way 0 still holds the single-bit error after the scrub");

    dbuf_percent = 90;
    mem_percent = 90;
    wait_idle(2000);
    stimulus_on = 1'b0;
  endtask

  task automatic test_park_full();
    // more parked headers than the park list holds
    set_pool(1, 2);
    agents_used = 32;
    trk_delay_max = 400;
    done_delay_max = 4;
    random_stimulus = 1'b0;
    stimulus_on = 1'b1;
    issue_request(0, 0, REQ_RD_OWN);
    run_cycles(8);
    for (int a = 1; a < 32; a++) issue_request(a, 0, REQ_RD_SHARED);
    for (int a = 1; a < 6; a++) begin
      int txn;
      txn = free_txn(a);
      txn_busy[a][txn] = 1'b1;
      txn_resent[a][txn] = 1'b0;
      txn_line[a][txn] = 0;
      txn_opcode[a][txn] = REQ_RD_IO;
      req_queue.push_back(make_req(a, txn, 0, REQ_RD_IO, 1'b0, 0));
      count_issued++;
    end
    run_cycles(200);
    if (count_retry_s4 == 0) fail("no Retry with the park list full");
    trk_delay_max = 6;
    wait_idle(20000);
  endtask

  // A hot line fills the park list. A header that finds the last entry free is retried, because
  // the entry is kept for the RetryGrant that follows, and the resend must then park.
  task automatic test_park_reserved();
    set_pool(1, 2);
    agents_used = 32;
    trk_delay_max = 3000;
    done_delay_max = 4;
    reserve_percent = 100;
    random_stimulus = 1'b0;
    stimulus_on = 1'b1;
    issue_request(0, 0, REQ_RD_OWN);
    run_cycles(8);
    for (int a = 1; a < 32; a++) issue_request(a, 0, REQ_RD_SHARED);
    for (int a = 1; a < 6; a++) begin
      int txn;
      txn = free_txn(a);
      txn_busy[a][txn] = 1'b1;
      txn_resent[a][txn] = 1'b0;
      txn_line[a][txn] = 0;
      txn_opcode[a][txn] = REQ_RD_IO;
      req_queue.push_back(make_req(a, txn, 0, REQ_RD_IO, 1'b0, 0));
      count_issued++;
    end
    run_cycles(300);
    if (count_park_kept == 0) fail("no header was retried to keep a park entry for a reservation");
    if (count_rsv_park == 0) fail("no reserved resend parked on the busy line");
    if (u_pipe.u_dispatch.park_count != PARK_ENTRIES) fail($sformatf("park list holds %0d, not full", u_pipe.u_dispatch.park_count));
    trk_delay_max = 6;
    wait_idle(20000);
  endtask

  // The failover walk recalls every line of the SF: a set with owned and shared lines and one way
  // held by a slow eviction entry, with the eviction buffer filling up on the way
  task automatic wait_recall_done(input int limit);
    int waited;
    waited = 0;
    while (!fo_recall_done && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!fo_recall_done) fail($sformatf("recall walk not done within %0d cycles", limit));
  endtask

  task automatic check_all_recalled(input string what);
    for (int l = 0; l < lines_used; l++) begin
      if (ghost_state[l] != SF_INVALID) fail($sformatf("%s: line %0d still tracked", what, l));
      for (int a = 0; a < MAX_AGENTS; a++) begin
        if (agent_state[a][l] != A_I) fail($sformatf("%s: agent %0d still holds line %0d", what, a, l));
      end
    end
    for (int e = 0; e < EVICT_ENTRIES; e++) if (ev_active[e]) fail($sformatf("%s: eviction entry %0d open", what, e));
  endtask

  task automatic test_recall();
    int owned;
    int pinned_line;
    no_resource_retry();
    set_pool(1, 24);
    agents_used = 6;
    mout_mirrored = 1'b1;
    random_stimulus = 1'b0;
    stimulus_on = 1'b1;
    for (int l = 0; l < 16; l++) begin
      if (l < 6) begin
        issue_request(l, l, REQ_RD_OWN);
      end else begin
        issue_request(l % 6, l, REQ_RD_SHARED);
        if (l % 2 == 0) issue_request((l + 1) % 6, l, REQ_RD_SHARED);
      end
    end
    wait_idle(4000);

    // One more miss in the full set: its victim's entry stays open, and the new line's way with it
    evict_delay_max = 1500;
    trk_delay_max = 200;
    pinned_line = 16;
    issue_request(0, pinned_line, REQ_RD_SHARED);
    while (count_evicted == 0) @(posedge clk);
    evict_delay_max = 60;

    // The walk waits for the open tracker
    mout_fo_draining <= 1'b1;
    while (agent_open[0][pinned_line]) begin
      @(posedge clk);
      if (count_recall_ops != 0) fail("recall op while a tracker is open");
    end
    owned = 0;
    for (int l = 0; l < lines_used; l++) if (ghost_state[l] == SF_EXCL) owned++;
    evict_avail_percent = 70;
    wait_recall_done(30000);
    trk_delay_max = 6;
    check_all_recalled("recall");
    if (count_recalled != 16) fail($sformatf("%0d lines recalled, expected 16", count_recalled));
    if (count_recall_owned != owned || count_recall_snoops != owned)
      fail($sformatf("%0d owned lines recalled with %0d OwnerSnoops, expected %0d", count_recall_owned,
                     count_recall_snoops, owned));
    if (count_recall_pinned == 0) fail("no recall op found its only valid way pinned");
    if (count_recall_full == 0) fail("no recall op found the eviction buffer full");
    if (count_recall_empty < SF_SETS) fail("not every set ended empty");

    // The end of the drain clears the walk, and a new drain walks again
    mout_fo_draining <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (fo_recall_done) fail("walk still done after the drain ended");
    issue_request(2, 20, REQ_RD_OWN);
    issue_request(3, 21, REQ_RD_SHARED);
    wait_idle(2000);
    mout_fo_draining <= 1'b1;
    wait_recall_done(5000);
    check_all_recalled("second walk");
    if (count_recalled != 18) fail("second walk did not recall its two lines");
    mout_fo_draining <= 1'b0;
    stimulus_on = 1'b0;
    $display("%s: recall ops %0d recalled %0d owned %0d empty %0d full %0d room %0d pinned %0d",
             report_name, count_recall_ops, count_recalled, count_recall_owned, count_recall_empty,
             count_recall_full, count_recall_room, count_recall_pinned);
  endtask

  // The drain ends in the middle of the walk, as at a yield or an abort, in a cycle in which a
  // recall op is offered. No op may be taken from the next cycle on, and a later drain walks again.
  task automatic test_recall_cut();
    int cuts;
    int ops_at_cut;
    set_pool(1, 24);
    agents_used = 6;
    mout_mirrored = 1'b1;
    random_stimulus = 1'b0;
    stimulus_on = 1'b1;
    for (int l = 0; l < 24; l++) issue_request(l % 6, l, (l % 3 == 0) ? REQ_RD_OWN : REQ_RD_SHARED);
    wait_idle(4000);
    evict_avail_percent = 100;
    cuts = 0;
    for (int round = 0; round < 6; round++) begin
      mout_fo_draining <= 1'b1;
      repeat (2 + 5 * round) @(posedge clk);
      while (!u_pipe.recall_valid) @(posedge clk);
      ops_at_cut = count_recall_ops;
      mout_fo_draining <= 1'b0;
      @(negedge clk);
      if (u_pipe.u_pick.take_recall) fail("recall op taken in the first cycle after the drain");
      repeat (8) @(posedge clk);
      if (u_pipe.u_recall.walking || fo_recall_done) fail("walk still running after the drain ended");
      if (count_recall_ops > ops_at_cut + 4) fail("recall ops went on after the drain ended");
      wait_idle(2000);
      cuts++;
    end
    mout_fo_draining <= 1'b1;
    wait_recall_done(30000);
    check_all_recalled("walk after the cuts");
    mout_fo_draining <= 1'b0;
    stimulus_on = 1'b0;
    $display("%s: %0d cuts, recall ops %0d recalled %0d empty %0d", report_name, cuts, count_recall_ops,
             count_recalled, count_recall_empty);
  endtask

  // Random traffic, then the failover drain: agents give lines up while the walk runs
  task automatic test_recall_random();
    set_pool(2, 24);
    agents_used = 8;
    trackers_usable = 24;
    reserve_percent = 30;
    mout_mirrored = 1'b1;
    mout_fill_en = 1'b1;
    nearby_mask = 32'h0000_00a5;
    mirror_random = 1'b1;
    room_percent = 85;
    evict_avail_percent = 70;
    random_stimulus = 1'b1;
    stimulus_on = 1'b1;
    run_cycles(stimulus_cycles);
    // Ingress answers new requests Retry from here on, so only those already taken finish
    stimulus_on = 1'b0;
    reserve_percent = 0;
    while (req_present || req_queue.size() || resend_queue.size() || list_queue.size()) begin
      @(posedge clk);
      if (list_queue.size()) begin
        finish_txn(list_queue[0] / TXNS, list_queue[0] % TXNS);
        void'(list_queue.pop_front());
      end
    end
    mout_fo_draining <= 1'b1;
    drain_only = 1'b1;
    stimulus_on = 1'b1;
    wait_recall_done(50000);
    stimulus_on = 1'b0;
    drain_only = 1'b0;
    wait_idle(20000);
    check_all_recalled("random recall");
    if (count_recalled == 0) fail("nothing recalled");
    $display("%s: recall ops %0d recalled %0d owned %0d empty %0d full %0d room %0d pinned %0d",
             report_name, count_recall_ops, count_recalled, count_recall_owned, count_recall_empty,
             count_recall_full, count_recall_room, count_recall_pinned);
    mout_fo_draining <= 1'b0;
  endtask

  // A resend that finds no data buffer line waits in its park entry, takes the claim and is
  // served ahead of every later header, and no header that holds an entry is answered Retry
  task automatic test_claim();
    set_pool(2, 6);
    agents_used = 16;
    reserve_percent = 100;
    dbuf_percent = 40;
    evict_avail_percent = 60;
    random_stimulus = 1'b1;
    stimulus_on = 1'b1;
    run_cycles(stimulus_cycles);
    stimulus_on = 1'b0;
    dbuf_percent = 100;
    evict_avail_percent = 100;
    wait_idle(20000);
    if (count_wait == 0) fail("no resend waited in its park entry");
    if (count_claim_alloc == 0) fail("no claim holder allocated");
    $display("%s: %0d waits, %0d claim allocations, %0d Retry answers", report_name, count_wait,
             count_claim_alloc, count_retry_s4);
  endtask

  // A woken head waits for record room and holds the claim when mirroring starts to drain. The
  // mirror sender keeps its room low through the drain, as it does while a tracker record waits
  // on a full window. Decisions in the drain make no record, so the claim must end, the head
  // must allocate and the retry list must get reservations again.
  task automatic test_drain_claim();
    int waited;
    int alloc_mark;
    no_resource_retry();
    set_pool(2, 6);
    agents_used = 4;
    mout_mirrored = 1'b1;
    random_stimulus = 1'b0;
    stimulus_on = 1'b1;

    // Agent 0 owns line 0 through a slow tracker, agent 1's RdOwn parks behind it
    trk_delay_max = 600;
    watch_line = 0;
    watch_parks = 0;
    issue_request(0, 0, REQ_RD_OWN);
    run_cycles(10);
    issue_request(1, 0, REQ_RD_OWN);
    run_cycles(10);
    if (watch_parks != 1) fail("RdOwn did not park behind the open tracker of its line");
    trk_delay_max = 6;

    // No record room: the woken head needs an OwnerSnoop record and waits with the claim
    mout_room = 1'b0;
    waited = 0;
    while (!(u_pipe.u_dispatch.park_claim_valid && u_pipe.u_dispatch.park_claim_short[SHORT_REC]) &&
           waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!u_pipe.u_dispatch.park_claim_valid || !u_pipe.u_dispatch.park_claim_short[SHORT_REC])
      fail("woken head did not take the claim for record room");
    run_cycles(40);
    if (!agent_open[1][0]) fail("head allocated with no record room while mirroring was on");
    if (pipe_trk_rsv_open) fail("reservations opened while a claim was held");

    // Drain with the room still low
    alloc_mark = count_alloc;
    mout_mirrored = 1'b0;
    issue_request(2, 1, REQ_RD_OWN);
    waited = 0;
    while ((agent_open[1][0] || u_pipe.u_dispatch.park_claim_valid || !pipe_trk_rsv_open) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (u_pipe.u_dispatch.park_claim_valid)
      fail($sformatf("claim for record room still held %0d cycles into the drain", waited));
    if (agent_open[1][0]) fail("waiting head not served in the drain");
    if (!pipe_trk_rsv_open) fail("no reservation opened for the retry list in the drain");
    wait_line_free(2, 1);
    if (count_alloc < alloc_mark + 2) fail("drain allocations missing");

    mout_room = 1'b1;
    $display("%s: claim ended %0d cycles into the drain, %0d waits", report_name, waited, count_wait);
  endtask

  // ---------------------------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "pipe_basic";
    if (!$value$plusargs("name=%s", report_name)) report_name = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("cycles=%d", stimulus_cycles)) stimulus_cycles = 3000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    void'($urandom(seed));

    errors = 0;
    cycle = 0;
    agents_used = 4;
    issue_percent = 60;
    victim_percent = 30;
    trk_delay_max = 6;
    done_delay_max = 6;
    evict_delay_max = 12;
    trackers_usable = TRACKERS;
    dbuf_percent = 90;
    mem_percent = 90;
    evict_avail_percent = 95;
    reserve_percent = 30;
    random_stimulus = 1'b0;
    stimulus_on = 1'b0;
    mirror_random = 1'b0;
    room_percent = 100;
    hold_line = -1;
    hold_until_s2 = 1'b0;
    watch_line = -1;
    last_alloc_id = -1;
    ev_next = 0;
    drain_only = 1'b0;
    for (int set = 0; set < SF_SETS; set++) evict_done_cycle[set] = 0;
    req_present = 1'b0;
    vic_present = 1'b0;
    wake_present = 1'b0;
    req_head = '0;
    vic_head = '0;
    wake_head = '0;
    for (int a = 0; a < MAX_AGENTS; a++) begin
      for (int l = 0; l < MAX_LINES; l++) begin
        agent_state[a][l] = A_I;
        agent_open[a][l] = 1'b0;
        victim_flight[a][l] = 1'b0;
      end
      for (int t = 0; t < TXNS; t++) txn_busy[a][t] = 1'b0;
    end
    for (int l = 0; l < MAX_LINES; l++) begin
      ghost_state[l] = SF_INVALID;
      ghost_sharers[l] = '0;
      pool_line[l] = '1;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      trk_phase[t] = T_FREE;
      trk_reserved[t] = 1'b0;
      trk_rsv_agent[t] = 0;
      trk_rsv_txn[t] = 0;
      trk_done_now[t] = 1'b0;
      trk_hold_done[t] = 1'b0;
      trk_slot[t] = 1'b0;
      trk_pinned_m[t] = 1'b0;
      trk_way_m[t] = '0;
      trk_lineidx[t] = 0;
    end
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      ev_active[e] = 1'b0;
      ev_done_now[e] = 1'b0;
      ev_line[e] = '0;
      ev_way[e] = '0;
      ev_lineidx[e] = 0;
    end
    drive_outputs();
    evict_pipe_avail <= 1'b1;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (!sf_init_done) @(posedge clk);

    fork
      begin
        forever begin
          @(posedge clk);
          clock_step();
        end
      end
      begin
        case (test_name)
          "pipe_basic": test_basic();
          "pipe_same_line": test_same_line();
          "pipe_same_set": test_same_set();
          "pipe_retry": test_retry();
          "pipe_park_full": test_park_full();
          "pipe_park_reserved": test_park_reserved();
          "pipe_claim": test_claim();
          "pipe_drain_claim": test_drain_claim();
          "pipe_tainted": test_tainted();
          "pipe_ecc_scrub": test_ecc_scrub();
          "model_pipe_victim_forward": test_victim_forward();
          "pipe_mirror_directed": test_mirror_directed();
          "pipe_vwr_read": test_vwr_read();
          "pipe_recall": test_recall();
          "pipe_recall_random": test_recall_random();
          "pipe_recall_cut": test_recall_cut();
          "pipe_mirror": begin
            // A small pool with many agents, so lines are owned, shared and evicted
            set_pool(2, 24);
            agents_used = 8;
            trackers_usable = 24;
            reserve_percent = 30;
            mout_mirrored = 1'b1;
            mout_fill_en = 1'b1;
            nearby_mask = 32'h0000_00a5;
            mirror_random = 1'b1;
            room_percent = 85;
            random_stimulus = 1'b1;
            stimulus_on = 1'b1;
            run_cycles(stimulus_cycles);
            stimulus_on = 1'b0;
            if (count_fills == 0 || count_evict_snoops == 0 || count_upgrade_records == 0 ||
                count_room_retry == 0 || count_mirror_held == 0)
              fail($sformatf("mirror paths not all reached: fills %0d evictions %0d upgrades %0d room %0d held %0d",
                             count_fills, count_evict_snoops, count_upgrade_records,
                             count_room_retry, count_mirror_held));
          end
          "pipe_random": begin
            set_pool(2, 20);
            agents_used = 8;
            reserve_percent = 40;
            trackers_usable = 24;
            dbuf_percent = 80;
            mem_percent = 80;
            evict_avail_percent = 70;
            random_stimulus = 1'b1;
            stimulus_on = 1'b1;
            run_cycles(stimulus_cycles);
            stimulus_on = 1'b0;
          end
          default: fail($sformatf("unknown test %s", test_name));
        endcase
        stimulus_on = 1'b0;
        wait_idle(20000);
        if (u_pipe.u_dispatch.u_park.valid_q != '0) fail("parked headers left after the drain");
        for (int l = 0; l < lines_used; l++) begin
          if (arrival[l].size() != 0) fail($sformatf("line %0d has requests that never ended", l));
        end
        check_sf_image();
        $display(
            "%s: issued %0d alloc %0d park %0d held %0d retry s4 %0d clean %0d victims %0d captured %0d slot %0d evict %0d/%0d resend %0d s4-no-tracker %0d read-later %0d clean-evict-entry %0d sf-lines %0d",
            report_name, count_issued, count_alloc, count_park, count_held, count_retry_s4,
            count_clean, count_victims, count_captured, count_slot, count_evicted, count_evict_vic,
            count_resend, count_no_tracker, count_read_later, count_clean_evict, count_sf_lines);
        $display("%s: forwarded %0d amo %0d amo woken %0d", report_name, count_fwd, count_amo, count_amo_woken);
        if (mout_mirrored)
          $display("%s: record decisions %0d fills %0d eviction snoops %0d upgrades %0d held %0d room retries %0d",
                   report_name, count_rec_decisions, count_fills, count_evict_snoops,
                   count_upgrade_records, count_mirror_held, count_room_retry);
        if (count_alloc == 0) fail("nothing was allocated");
        if (random_stimulus && (count_fwd == 0 || count_amo_woken == 0))
          fail("random run without a forward or a woken AMO");
        if (errors == 0) $display("TEST PASSED %s", report_name);
        else $fatal(1, "%0d errors", errors);
        $finish;
      end
      begin
        while (cycle < max_cycles) @(posedge clk);
        fail($sformatf("watchdog: %0d cycles", max_cycles));
        $fatal(1, "watchdog");
      end
    join_any
  end

endmodule
