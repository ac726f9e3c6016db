// Request pipeline. S0 picks one header a cycle (handed-back victims, woken parked requests,
// victims and requests from ingress) and takes its tracker credit. S1 looks up the snoop filter
// and searches trackers, eviction entries and the park list for the same line and set, S2 and S3
// wait for the SF row and its victim pick, and S4 decides and dispatches. Same-line holders and
// way pins found in S1 are kept current by forwarding completions and every S4 outcome.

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
  localparam VIC_HDR_W = DAT_DATA_LSB;
  localparam HELD_W = 3;
  localparam PARK_BASE_W = REQ_OPC_W + NODE_W + TXN_W + LINE_OFS_W + 1 + MASK_W;
  localparam PARK_AMO_W = AMO_EN ? REQ_AMO_OP_W + 2 * WORD_W : 0;
  localparam PARK_PAYLOAD_W = PARK_BASE_W + PARK_AMO_W;
  localparam [REQ_W-1:0] REQ_KEEP = AMO_EN ? {REQ_W{1'b1}} : {{(REQ_W - REQ_OPA_LSB) {1'b0}}, {REQ_OPA_LSB{1'b1}}};

  input clk;
  input rst_n;
  input sf_init_done;
  input ing_pipe_req_valid;
  input [REQ_W-1:0] ing_pipe_req_flit;
  output pipe_ing_req_ready;
  input ing_pipe_vic_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Victim data is already in its buffer line, so only the header is kept
  input [DAT_W-1:0] ing_pipe_vic_flit;
  // verilator lint_on UNUSEDSIGNAL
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
  input sf_pipe_hit_s3;
  input [WAY_W-1:0] sf_pipe_hit_way_s3;
  // verilator lint_off UNUSEDSIGNAL
  // The tag matched and the class is rebuilt by the SF on every write
  input [ENTRY_W-1:0] sf_pipe_hit_entry_s3;
  // verilator lint_on UNUSEDSIGNAL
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
  // verilator lint_off UNUSEDSIGNAL
  // Only the header of a handed-back victim is kept
  input [DAT_W-1:0] trk_pipe_vic_wake_flit;
  // verilator lint_on UNUSEDSIGNAL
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
  output reg pipe_ras_err_valid;
  output reg [ERR_EVENT_W-1:0] pipe_ras_err_event;

  integer index;

  // Helpers
  function [TRK_W-1:0] encode_tracker;
    input [TRACKERS-1:0] vector;
    integer bit_index;
    begin
      encode_tracker = {TRK_W{1'b0}};
      for (bit_index = TRACKERS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (vector[bit_index]) begin
          encode_tracker = bit_index[TRK_W-1:0];
        end
      end
    end
  endfunction

  function [EVICT_W-1:0] encode_evict;
    input [EVICT_ENTRIES-1:0] vector;
    integer bit_index;
    begin
      encode_evict = {EVICT_W{1'b0}};
      for (bit_index = EVICT_ENTRIES - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (vector[bit_index]) begin
          encode_evict = bit_index[EVICT_W-1:0];
        end
      end
    end
  endfunction

  function [PARK_W-1:0] encode_park;
    input [PARK_ENTRIES-1:0] vector;
    integer bit_index;
    begin
      encode_park = {PARK_W{1'b0}};
      for (bit_index = PARK_ENTRIES - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (vector[bit_index]) begin
          encode_park = bit_index[PARK_W-1:0];
        end
      end
    end
  endfunction

  function [AGENT_W-1:0] encode_agent;
    input [AGENTS-1:0] vector;
    integer bit_index;
    begin
      encode_agent = {AGENT_W{1'b0}};
      for (bit_index = AGENTS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (vector[bit_index]) begin
          encode_agent = bit_index[AGENT_W-1:0];
        end
      end
    end
  endfunction

  // Stage registers
  reg valid_s1;
  reg victim_s1;
  reg woken_s1;
  reg [PARK_W-1:0] park_index_s1;
  reg credit_s1;
  reg reserved_s1;
  reg [REQ_W-1:0] payload_s1;
  reg [DBUF_W-1:0] vic_buf_s1;
  reg vic_data_s1;
  reg [LINE_ADDR_W-1:0] line_s1;
  reg [AGENT_W-1:0] agent_s1;

  reg valid_s2;
  reg victim_s2;
  reg woken_s2;
  reg [PARK_W-1:0] park_index_s2;
  reg credit_s2;
  reg reserved_s2;
  reg [REQ_W-1:0] payload_s2;
  reg [DBUF_W-1:0] vic_buf_s2;
  reg vic_data_s2;
  reg [LINE_ADDR_W-1:0] line_s2;
  reg [AGENT_W-1:0] agent_s2;
  reg [TRACKERS-1:0] trk_hold_s2;
  reg [EVICT_ENTRIES-1:0] evict_hold_s2;
  reg [PARK_ENTRIES-1:0] park_hold_s2;
  reg [TRACKERS-1:0] trk_same_set_s2;
  reg [EVICT_ENTRIES-1:0] evict_same_set_s2;
  reg [SF_WAYS-1:0] pin_carry_s2;

  reg valid_s3;
  reg victim_s3;
  reg woken_s3;
  reg [PARK_W-1:0] park_index_s3;
  reg credit_s3;
  reg reserved_s3;
  reg [REQ_W-1:0] payload_s3;
  reg [DBUF_W-1:0] vic_buf_s3;
  reg vic_data_s3;
  reg [LINE_ADDR_W-1:0] line_s3;
  reg [AGENT_W-1:0] agent_s3;
  reg [TRACKERS-1:0] trk_hold_s3;
  reg [EVICT_ENTRIES-1:0] evict_hold_s3;
  reg [PARK_ENTRIES-1:0] park_hold_s3;
  reg [SF_WAYS-1:0] pin_s3;

  reg valid_s4;
  reg victim_s4;
  reg woken_s4;
  reg [PARK_W-1:0] park_index_s4;
  reg credit_s4;
  reg reserved_s4;
  reg [REQ_W-1:0] payload_s4;
  reg [DBUF_W-1:0] vic_buf_s4;
  reg vic_data_s4;
  reg [LINE_ADDR_W-1:0] line_s4;
  reg [AGENT_W-1:0] agent_s4;
  reg [TRACKERS-1:0] trk_hold_s4;
  reg [EVICT_ENTRIES-1:0] evict_hold_s4;
  reg [PARK_ENTRIES-1:0] park_hold_s4;
  reg hit_s4;
  reg [WAY_W-1:0] hit_way_s4;
  reg [SF_STATE_W-1:0] hit_state_s4;
  reg [AGENTS-1:0] hit_sharers_s4;
  reg [AGENT_W-1:0] owner_s4;
  reg victim_ok_s4;
  reg [WAY_W-1:0] victim_way_s4;
  // verilator lint_off UNUSEDSIGNAL
  // The class of the victim is not needed by the eviction entry
  reg [ENTRY_W-1:0] victim_entry_s4;
  // verilator lint_on UNUSEDSIGNAL
  reg tainted_s4;
  reg ecc_s4;
  reg nearby_s4;

  // Tracker facts the pipe keeps for VictimWB routing, written at allocation
  reg [TRACKERS-1:0] table_owner_wait;
  reg [TRACKERS-1:0] table_any_owner;
  reg [TRACKERS-1:0] table_owns;
  reg [TRACKERS-1:0] table_keeps;
  reg [AGENT_W-1:0] table_owner[0:TRACKERS-1];
  reg [AGENT_W-1:0] table_requester[0:TRACKERS-1];

  // Park list
  wire park_pick_valid;
  wire [PARK_W-1:0] park_pick_index;
  wire [PARK_PAYLOAD_W-1:0] park_pick_payload;
  wire [LINE_ADDR_W-1:0] park_pick_line;
  wire [PARK_ENTRIES-1:0] park_entry_valid;
  wire [PARK_ENTRIES-1:0] park_entry_tail;
  wire [PARK_ENTRIES*LINE_ADDR_W-1:0] park_entry_lines;
  wire park_free_valid;
  wire [PARK_W-1:0] park_free_index;
  wire [PARK_W:0] park_count;

  // S4 results used by the forwarding below
  reg [EVICT_W-1:0] evict_next_id;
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

  wire [HELD_W-1:0] credits_held = {2'b0, credit_s1} + {2'b0, credit_s2} + {2'b0, credit_s3} +
      {2'b0, credit_s4};
  wire credit_free = trk_pipe_free_count > {{(TRK_W + 1 - HELD_W) {1'b0}}, credits_held};

  wire hold_s2;
  wire stall_s1 = valid_s1 && (hold_s2 || sf_pipe_stall_s1);
  wire advance_s1 = valid_s1 && !stall_s1;
  wire s1_free = !valid_s1 || advance_s1;

  wire [REQ_OPC_W-1:0] ing_opcode = ing_pipe_req_flit[REQ_OPC_LSB+:REQ_OPC_W];
  wire [NODE_W-1:0] ing_source = ing_pipe_req_flit[REQ_SRC_LSB+:NODE_W];
  wire [TXN_W-1:0] ing_txn = ing_pipe_req_flit[REQ_TXN_LSB+:TXN_W];
  wire ing_resend = ing_pipe_req_flit[REQ_RESEND_LSB];
  assign pipe_trk_rsv_id = ing_pipe_req_flit[REQ_RSV_TRK_LSB+:TRK_W];
  wire ing_reserved = ing_resend && trk_pipe_rsv_valid && !ing_source[NODE_W-1] &&
      trk_pipe_rsv_agent == ing_source[AGENT_W-1:0] && trk_pipe_rsv_txn == ing_txn;
  wire ing_needs_credit = ing_opcode != REQ_CLEAN_EVICT && !ing_reserved;

  wire pick_wake = sf_init_done && trk_pipe_vic_wake_valid;
  // A woken head without a credit waits for the next free tracker, but lets other headers pass,
  // because trackers reserved for them may be what it waits for.
  wire pick_woken = sf_init_done && !trk_pipe_vic_wake_valid && park_pick_valid && credit_free;
  // A resend or replay on a reservation goes ahead of new victims, and new victims ahead of new
  // requests
  wire ing_resend_first = ing_pipe_req_valid && ing_resend;
  wire pick_ing_vic = sf_init_done && !trk_pipe_vic_wake_valid && !pick_woken &&
      !ing_resend_first && ing_pipe_vic_valid;
  wire pick_ing_req = sf_init_done && !trk_pipe_vic_wake_valid && !pick_woken &&
      (ing_resend_first || !ing_pipe_vic_valid) && ing_pipe_req_valid;

  wire take_req = pick_ing_req && s1_free && (!ing_needs_credit || credit_free);
  wire take_wake = pick_wake && s1_free;
  wire take_woken = pick_woken && s1_free;
  reg [REQ_W-1:0] woken_payload;
  wire take_ing_vic = pick_ing_vic && s1_free;
  wire load_s1 = take_req || take_wake || take_woken || take_ing_vic;

  assign pipe_ing_req_ready = take_req;
  assign pipe_ing_vic_ready = take_ing_vic;
  assign pipe_trk_vic_wake_ready = take_wake;

  wire load_credit = take_woken || (take_req && ing_needs_credit);

  // Tracker credits for ingress and the retry list
  // A woken head comes first, so a new header is offered a credit, and the list may reserve a
  // tracker, only while one is left over for the woken head. Ingress offers a new header a
  // credit only while the list is empty, and the list reserves only while it is not, so the two
  // never take the same tracker. A reservation is claimed when its header enters S1 and can not
  // time out from then on.
  wire [HELD_W-1:0] credits_woken = credits_held + {2'b0, park_pick_valid};
  wire credit_spare = trk_pipe_free_count > {{(TRK_W + 1 - HELD_W) {1'b0}}, credits_woken};
  assign pipe_ing_credit_ok = credit_spare;
  assign pipe_trk_rsv_open  = credit_spare;
  assign pipe_trk_rsv_claim = take_req && ing_reserved;

  reg [REQ_W-1:0] s0_payload;
  reg [DBUF_W-1:0] s0_vic_buf;
  reg s0_vic_data;
  reg [LINE_ADDR_W-1:0] s0_line;
  reg [AGENT_W-1:0] s0_agent;

  always @(*) begin
    s0_payload  = {REQ_W{1'b0}};
    s0_vic_buf  = trk_pipe_vic_wake_buf;
    s0_vic_data = trk_pipe_vic_wake_has_data;
    if (take_wake) begin
      s0_payload[VIC_HDR_W-1:0] = trk_pipe_vic_wake_flit[VIC_HDR_W-1:0];
    end else if (take_ing_vic) begin
      s0_payload[VIC_HDR_W-1:0] = ing_pipe_vic_flit[VIC_HDR_W-1:0];
      s0_vic_buf = ing_pipe_vic_buf;
      s0_vic_data = ing_pipe_vic_has_data;
    end else if (take_woken) begin
      s0_payload = woken_payload;
    end else begin
      // A resend without its reservation counts as a new request from here on, also for Retry
      s0_payload = ing_pipe_req_flit & REQ_KEEP;
      s0_payload[REQ_RESEND_LSB] = ing_reserved;
    end
    if (take_wake || take_ing_vic) begin
      s0_line  = s0_payload[DAT_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W];
      s0_agent = s0_payload[DAT_SRC_LSB+:AGENT_W];
    end else begin
      s0_line  = s0_payload[REQ_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W];
      s0_agent = s0_payload[REQ_SRC_LSB+:AGENT_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      victim_s1 <= 1'b0;
      woken_s1 <= 1'b0;
      credit_s1 <= 1'b0;
      reserved_s1 <= 1'b0;
    end else if (load_s1) begin
      valid_s1 <= 1'b1;
      victim_s1 <= take_wake || take_ing_vic;
      woken_s1 <= take_woken;
      credit_s1 <= load_credit;
      reserved_s1 <= take_req && ing_reserved;
    end else if (advance_s1) begin
      valid_s1  <= 1'b0;
      credit_s1 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_s1) begin
      park_index_s1 <= park_pick_index;
      payload_s1 <= s0_payload;
      vic_buf_s1 <= s0_vic_buf;
      vic_data_s1 <= s0_vic_data;
      line_s1 <= s0_line;
      agent_s1 <= s0_agent;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S1 lookup and CAMs

  wire [SET_W-1:0] set_s1 = line_s1[SET_W-1:0];
  assign pipe_sf_lookup_s1 = valid_s1 && !hold_s2;
  assign pipe_sf_set_s1 = set_s1;
  assign pipe_sf_tag_s1 = line_s1[LINE_ADDR_W-1:SET_W];

  reg [TRACKERS-1:0] trk_line_match_s1;
  reg [TRACKERS-1:0] trk_set_match_s1;
  reg [EVICT_ENTRIES-1:0] evict_line_match_s1;
  reg [EVICT_ENTRIES-1:0] evict_set_match_s1;
  reg [PARK_ENTRIES-1:0] park_match_s1;

  always @(*) begin
    for (index = 0; index < TRACKERS; index = index + 1) begin
      trk_line_match_s1[index] = trk_pipe_active[index] &&
          trk_pipe_line[index*LINE_ADDR_W+:LINE_ADDR_W] == line_s1;
      trk_set_match_s1[index] = trk_pipe_active[index] &&
          trk_pipe_set[index*SF_SET_W_MAX+:SF_SET_W_MAX] == {{(SF_SET_W_MAX - SET_W) {1'b0}}, set_s1};
    end
    for (index = 0; index < EVICT_ENTRIES; index = index + 1) begin
      evict_line_match_s1[index] = evict_pipe_active[index] &&
          evict_pipe_line[index*LINE_ADDR_W+:LINE_ADDR_W] == line_s1;
      evict_set_match_s1[index] = evict_pipe_active[index] &&
          evict_pipe_set[index*SF_SET_W_MAX+:SF_SET_W_MAX] == {{(SF_SET_W_MAX - SET_W) {1'b0}}, set_s1};
    end
    // A woken head is the oldest of its line, so no parked header holds it
    for (index = 0; index < PARK_ENTRIES; index = index + 1) begin
      park_match_s1[index] = !woken_s1 && park_entry_valid[index] &&
          park_entry_lines[index*LINE_ADDR_W+:LINE_ADDR_W] == line_s1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Forwarding of completions and S4 outcomes to S1..S3

  wire [TRACKERS-1:0] s4_tracker_bit = {{(TRACKERS - 1) {1'b0}}, 1'b1} << s4_tracker;
  wire [EVICT_ENTRIES-1:0] s4_evict_bit = {{(EVICT_ENTRIES - 1) {1'b0}}, 1'b1} << evict_next_id;
  wire [PARK_ENTRIES-1:0] s4_park_bit = {{(PARK_ENTRIES - 1) {1'b0}}, 1'b1} << park_free_index;
  wire park_release = s4_release;
  wire [PARK_W-1:0] park_release_index = s4_release_index;
  wire [PARK_ENTRIES-1:0] park_release_bit = park_release ?
      ({{(PARK_ENTRIES - 1) {1'b0}}, 1'b1} << park_release_index) : {PARK_ENTRIES{1'b0}};
  wire [SF_WAYS-1:0] s4_pin_bit = s4_pin ? ({{(SF_WAYS - 1) {1'b0}}, 1'b1} << s4_pin_way) : {SF_WAYS{1'b0}};
  wire [SET_W-1:0] set_s4 = line_s4[SET_W-1:0];

  // Forward terms per stage: the S4 tracker, eviction entry, park entry and way pin
  wire [TRACKERS-1:0] trk_forward_s1 = (s4_alloc && line_s4 == line_s1) ? s4_tracker_bit : {TRACKERS{1'b0}};
  wire [TRACKERS-1:0] trk_forward_s2 = (s4_alloc && line_s4 == line_s2) ? s4_tracker_bit : {TRACKERS{1'b0}};
  wire [TRACKERS-1:0] trk_forward_s3 = (s4_alloc && line_s4 == line_s3) ? s4_tracker_bit : {TRACKERS{1'b0}};
  wire [EVICT_ENTRIES-1:0] evict_forward_s1 = (s4_evict && s4_victim_line == line_s1) ? s4_evict_bit :
      {EVICT_ENTRIES{1'b0}};
  wire [EVICT_ENTRIES-1:0] evict_forward_s2 = (s4_evict && s4_victim_line == line_s2) ? s4_evict_bit :
      {EVICT_ENTRIES{1'b0}};
  wire [EVICT_ENTRIES-1:0] evict_forward_s3 = (s4_evict && s4_victim_line == line_s3) ? s4_evict_bit :
      {EVICT_ENTRIES{1'b0}};
  wire [PARK_ENTRIES-1:0] park_forward_s1 = (s4_park_new && !woken_s1 && line_s4 == line_s1) ? s4_park_bit :
      {PARK_ENTRIES{1'b0}};
  wire [PARK_ENTRIES-1:0] park_forward_s2 = (s4_park_new && !woken_s2 && line_s4 == line_s2) ? s4_park_bit :
      {PARK_ENTRIES{1'b0}};
  wire [PARK_ENTRIES-1:0] park_forward_s3 = (s4_park_new && !woken_s3 && line_s4 == line_s3) ? s4_park_bit :
      {PARK_ENTRIES{1'b0}};
  wire [SF_WAYS-1:0] pin_forward_s1 = (set_s4 == line_s1[SET_W-1:0]) ? s4_pin_bit : {SF_WAYS{1'b0}};
  wire [SF_WAYS-1:0] pin_forward_s2 = (set_s4 == line_s2[SET_W-1:0]) ? s4_pin_bit : {SF_WAYS{1'b0}};
  wire [SF_WAYS-1:0] pin_forward_s3 = (set_s4 == line_s3[SET_W-1:0]) ? s4_pin_bit : {SF_WAYS{1'b0}};

  // ---------------------------------------------------------------------------------------------
  // S2: SF row read, same-set wait and way pins

  wire [SET_W-1:0] set_s2 = line_s2[SET_W-1:0];
  wire [SET_W-1:0] set_s3 = line_s3[SET_W-1:0];
  assign hold_s2 = valid_s2 && valid_s3 && set_s2 == set_s3;
  assign pipe_sf_hold_s2 = hold_s2;
  wire advance_s2 = valid_s2 && !hold_s2;

  reg [SF_WAYS-1:0] pin_s2;
  always @(*) begin
    pin_s2 = pin_carry_s2;
    for (index = 0; index < TRACKERS; index = index + 1) begin
      if (trk_same_set_s2[index] && trk_pipe_active[index] && trk_pipe_pinned[index]) begin
        pin_s2 = pin_s2 | ({{(SF_WAYS - 1) {1'b0}}, 1'b1} << trk_pipe_way[index*WAY_W+:WAY_W]);
      end
    end
    for (index = 0; index < EVICT_ENTRIES; index = index + 1) begin
      if (evict_same_set_s2[index] && evict_pipe_active[index]) begin
        pin_s2 = pin_s2 | ({{(SF_WAYS - 1) {1'b0}}, 1'b1} << evict_pipe_way[index*WAY_W+:WAY_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2  <= 1'b0;
      credit_s2 <= 1'b0;
    end else if (advance_s1) begin
      valid_s2  <= 1'b1;
      credit_s2 <= credit_s1;
    end else if (advance_s2) begin
      valid_s2  <= 1'b0;
      credit_s2 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (advance_s1) begin
      victim_s2 <= victim_s1;
      woken_s2 <= woken_s1;
      park_index_s2 <= park_index_s1;
      reserved_s2 <= reserved_s1;
      payload_s2 <= payload_s1;
      vic_buf_s2 <= vic_buf_s1;
      vic_data_s2 <= vic_data_s1;
      line_s2 <= line_s1;
      agent_s2 <= agent_s1;
      trk_hold_s2 <= (trk_line_match_s1 & ~trk_pipe_done) | trk_forward_s1;
      evict_hold_s2 <= (evict_line_match_s1 & ~evict_pipe_done) | evict_forward_s1;
      park_hold_s2 <= (park_match_s1 & ~park_release_bit) | park_forward_s1;
      trk_same_set_s2 <= trk_set_match_s1;
      evict_same_set_s2 <= evict_set_match_s1;
      pin_carry_s2 <= pin_forward_s1;
    end else begin
      trk_hold_s2   <= (trk_hold_s2 & ~trk_pipe_done) | trk_forward_s2;
      evict_hold_s2 <= (evict_hold_s2 & ~evict_pipe_done) | evict_forward_s2;
      park_hold_s2  <= (park_hold_s2 & ~park_release_bit) | park_forward_s2;
      pin_carry_s2  <= pin_carry_s2 | pin_forward_s2;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S3: hit, state and victim in the SF

  assign pipe_sf_pin_s3 = pin_s3 | pin_forward_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3  <= 1'b0;
      credit_s3 <= 1'b0;
    end else begin
      valid_s3  <= advance_s2;
      credit_s3 <= advance_s2 && credit_s2;
    end
  end

  always @(posedge clk) begin
    if (advance_s2) begin
      victim_s3 <= victim_s2;
      woken_s3 <= woken_s2;
      park_index_s3 <= park_index_s2;
      reserved_s3 <= reserved_s2;
      payload_s3 <= payload_s2;
      vic_buf_s3 <= vic_buf_s2;
      vic_data_s3 <= vic_data_s2;
      line_s3 <= line_s2;
      agent_s3 <= agent_s2;
      trk_hold_s3 <= (trk_hold_s2 & ~trk_pipe_done) | trk_forward_s2;
      evict_hold_s3 <= (evict_hold_s2 & ~evict_pipe_done) | evict_forward_s2;
      park_hold_s3 <= (park_hold_s2 & ~park_release_bit) | park_forward_s2;
      pin_s3 <= pin_s2 | pin_forward_s2;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S3 to S4

  wire [AGENTS-1:0] hit_sharers_s3 = sf_pipe_hit_entry_s3[SF_SHARERS_LSB+:AGENTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4  <= 1'b0;
      credit_s4 <= 1'b0;
    end else begin
      valid_s4  <= valid_s3;
      credit_s4 <= valid_s3 && credit_s3;
    end
  end

  always @(posedge clk) begin
    victim_s4 <= victim_s3;
    woken_s4 <= woken_s3;
    park_index_s4 <= park_index_s3;
    reserved_s4 <= reserved_s3;
    payload_s4 <= payload_s3;
    vic_buf_s4 <= vic_buf_s3;
    vic_data_s4 <= vic_data_s3;
    line_s4 <= line_s3;
    agent_s4 <= agent_s3;
    trk_hold_s4 <= (trk_hold_s3 & ~trk_pipe_done) | trk_forward_s3;
    evict_hold_s4 <= (evict_hold_s3 & ~evict_pipe_done) | evict_forward_s3;
    park_hold_s4 <= (park_hold_s3 & ~park_release_bit) | park_forward_s3;
    hit_s4 <= sf_pipe_hit_s3;
    hit_way_s4 <= sf_pipe_hit_way_s3;
    hit_state_s4 <= sf_pipe_hit_entry_s3[SF_STATE_LSB+:SF_STATE_W];
    hit_sharers_s4 <= hit_sharers_s3;
    owner_s4 <= encode_agent(hit_sharers_s3);
    victim_ok_s4 <= sf_pipe_victim_ok_s3;
    victim_way_s4 <= sf_pipe_victim_way_s3;
    victim_entry_s4 <= sf_pipe_victim_entry_s3;
    tainted_s4 <= sf_pipe_tainted_s3;
    ecc_s4 <= sf_pipe_ecc_s3;
    nearby_s4 <= ras_pipe_nearby_mask[agent_s3];
  end

  // ---------------------------------------------------------------------------------------------
  // S4 decision

  wire [REQ_OPC_W-1:0] opcode_s4 = payload_s4[REQ_OPC_LSB+:REQ_OPC_W];
  wire [ADDR_W-1:0] req_addr_s4 = payload_s4[REQ_ADDR_LSB+:ADDR_W];
  wire [TXN_W-1:0] req_txn_s4 = payload_s4[REQ_TXN_LSB+:TXN_W];
  wire [TRK_W-1:0] rsv_id_s4 = payload_s4[REQ_RSV_TRK_LSB+:TRK_W];
  wire request_s4 = valid_s4 && !victim_s4;
  wire vic_s4 = valid_s4 && victim_s4;

  wire [TRACKERS-1:0] trk_hold_now = trk_hold_s4 & ~trk_pipe_done & trk_pipe_active;
  wire [EVICT_ENTRIES-1:0] evict_hold_now = evict_hold_s4 & ~evict_pipe_done & evict_pipe_active;
  wire hold_any = |trk_hold_now || |evict_hold_now || |park_hold_s4;
  wire [TRK_W-1:0] hold_tracker = encode_tracker(trk_hold_now);
  wire [EVICT_W-1:0] hold_evict = encode_evict(evict_hold_now);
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

  // A victim write of this line still queued in the trackers orders nothing in the memory master,
  // so the read is left to the tracker, which waits for the write to be taken
  wire mem_rd_ok_s4 = mem_pipe_rd_ok && !trk_pipe_vwr_hit_s4;

  sch_pipe_decide #(
      .AMO_EN(AMO_EN),
      .DCT_EN(DCT_EN)
  ) u_decide (
      .is_request(request_s4),
      .is_victim(vic_s4),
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
      .outcome_alloc(outcome_alloc),
      .outcome_park(outcome_park),
      .outcome_retry(outcome_retry),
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
  assign s4_pin = outcome_alloc && (pinned || evict_alloc);
  assign s4_pin_way = sf_way;
  assign s4_victim_line = {victim_entry_s4[SF_TAG_LSB+:TAG_W], set_s4};
  assign s4_release = woken_s4 && (outcome_alloc || outcome_retry);
  assign s4_release_index = park_index_s4;

  // Park list. A parked header keeps only its request fields, the line is kept beside them.
  wire [PARK_PAYLOAD_W-1:0] park_payload;
  wire [REQ_AMO_OP_W+2*WORD_W-1:0] woken_amo;
  wire [PARK_BASE_W-1:0] park_base = {
    payload_s4[REQ_MASK_LSB+:MASK_W],
    payload_s4[REQ_RESEND_LSB],
    payload_s4[REQ_ADDR_LSB+:LINE_OFS_W],
    payload_s4[REQ_TXN_LSB+:TXN_W],
    payload_s4[REQ_SRC_LSB+:NODE_W],
    payload_s4[REQ_OPC_LSB+:REQ_OPC_W]
  };

  always @(*) begin
    woken_payload = {REQ_W{1'b0}};
    {woken_payload[REQ_MASK_LSB+:MASK_W], woken_payload[REQ_RESEND_LSB],
     woken_payload[REQ_ADDR_LSB+:LINE_OFS_W], woken_payload[REQ_TXN_LSB+:TXN_W],
     woken_payload[REQ_SRC_LSB+:NODE_W], woken_payload[REQ_OPC_LSB+:REQ_OPC_W]} = park_pick_payload[PARK_BASE_W-1:0];
    woken_payload[REQ_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W] = park_pick_line;
    {woken_payload[REQ_AMO_OP_LSB+:REQ_AMO_OP_W], woken_payload[REQ_OPA_LSB+:2*WORD_W]} = woken_amo;
  end

  generate
    if (AMO_EN) begin : g_park_amo
      assign park_payload = {
        payload_s4[REQ_AMO_OP_LSB+:REQ_AMO_OP_W], payload_s4[REQ_OPA_LSB+:2*WORD_W], park_base
      };
      assign woken_amo = park_pick_payload[PARK_PAYLOAD_W-1:PARK_BASE_W];
    end else begin : g_park_plain
      assign park_payload = park_base;
      assign woken_amo = {(REQ_AMO_OP_W + 2 * WORD_W) {1'b0}};
    end
  endgenerate

  wire [PARK_ENTRIES-1:0] park_prev_vector = park_hold_s4 & park_entry_tail;

  sch_pipe_park #(
      .PAYLOAD_W(PARK_PAYLOAD_W)
  ) u_park (
      .clk(clk),
      .rst_n(rst_n),
      .park_valid(s4_park_new),
      .park_payload(park_payload),
      .park_line(line_s4),
      .park_has_prev(|park_hold_s4),
      .park_prev(encode_park(park_prev_vector)),
      .park_hold(!(|park_hold_s4)),
      .park_holder(hold_xid),
      .park_index(park_free_index),
      .repark_valid(outcome_park && woken_s4),
      .repark_index(park_index_s4),
      .repark_holder(hold_xid),
      .release_valid(park_release),
      .release_index(park_release_index),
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
      .entry_count(park_count)
  );

  // The eviction buffer gives a new victim its lowest free entry, chosen a cycle ahead. We follow
  // the same pick here so that younger headers of the victim line know which entry to wait for.
  reg [EVICT_W-1:0] evict_free_low;
  wire [EVICT_ENTRIES-1:0] evict_free = ~evict_pipe_active & ~(evict_alloc ? s4_evict_bit : {EVICT_ENTRIES{1'b0}});
  always @(*) begin
    evict_free_low = {EVICT_W{1'b0}};
    for (index = EVICT_ENTRIES - 1; index >= 0; index = index - 1) begin
      if (evict_free[index]) begin
        evict_free_low = index[EVICT_W-1:0];
      end
    end
  end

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
  assign pipe_trk_line_s3 = line_s3;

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
