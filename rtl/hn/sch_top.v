// Scilla-HN home-node slice. The request pipeline serializes requests per line
// against the snoop filter and hands them to the trackers, which snoop, read
// memory and grant. Ingress and egress hold the four credited fabric channels,
// the memory master the AXI4 port and the register block the APB port.
// With MIRROR_EN the mirror sender and receiver are built as well, with AMO_EN
// the atomics unit, and with DCT_EN the trackers forward lines from an owner.

module sch_top (
    clk,
    rst_n,
    strap_slice_id,
    strap_partner_id,
    req_in_valid,
    req_in_flit,
    req_in_credit,
    snp_in_valid,
    snp_in_flit,
    snp_in_credit,
    rsp_in_valid,
    rsp_in_flit,
    rsp_in_credit,
    dat_in_valid,
    dat_in_flit,
    dat_in_credit,
    snp_out_valid,
    snp_out_flit,
    snp_out_credit,
    rsp_out_valid,
    rsp_out_flit,
    rsp_out_credit,
    dat_out_valid,
    dat_out_flit,
    dat_out_credit,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wuser,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_ruser,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"

  parameter MIRROR_EN = 1;
  parameter AMO_EN = 1;
  parameter DCT_EN = 1;
  parameter SF_SETS = 2048;

  // Options as built
  localparam MIRROR_BUILT = (MIRROR_EN != 0) ? 1 : 0;
  localparam AMO_BUILT = (AMO_EN != 0) ? 1 : 0;
  localparam DCT_BUILT = (DCT_EN != 0) ? 1 : 0;

  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = LINE_ADDR_W - SET_W;
  localparam ENTRY_W = SF_TAG_LSB + TAG_W;
  localparam OPEN_TRK_W = TRK_W + 1;

  input clk;
  input rst_n;
  input [SLICE_W-1:0] strap_slice_id;
  input [SLICE_W-1:0] strap_partner_id;
  input req_in_valid;
  input [REQ_W-1:0] req_in_flit;
  output req_in_credit;
  input snp_in_valid;
  input [SNP_W-1:0] snp_in_flit;
  output snp_in_credit;
  input rsp_in_valid;
  input [RSP_W-1:0] rsp_in_flit;
  output rsp_in_credit;
  input dat_in_valid;
  input [DAT_W-1:0] dat_in_flit;
  output dat_in_credit;
  output snp_out_valid;
  output [SNP_W-1:0] snp_out_flit;
  input snp_out_credit;
  output rsp_out_valid;
  output [RSP_W-1:0] rsp_out_flit;
  input rsp_out_credit;
  output dat_out_valid;
  output [DAT_W-1:0] dat_out_flit;
  input dat_out_credit;
  output m_axi_awvalid;
  input m_axi_awready;
  output [AXI_ID_W-1:0] m_axi_awid;
  output [AXI_ADDR_W-1:0] m_axi_awaddr;
  output [AXI_LEN_W-1:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output m_axi_wvalid;
  input m_axi_wready;
  output [AXI_DATA_W-1:0] m_axi_wdata;
  output [AXI_STRB_W-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wuser;
  input m_axi_bvalid;
  output m_axi_bready;
  input [AXI_ID_W-1:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  output m_axi_arvalid;
  input m_axi_arready;
  output [AXI_ID_W-1:0] m_axi_arid;
  output [AXI_ADDR_W-1:0] m_axi_araddr;
  output [AXI_LEN_W-1:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  input m_axi_rvalid;
  output m_axi_rready;
  input [AXI_ID_W-1:0] m_axi_rid;
  input [AXI_DATA_W-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_ruser;
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [APB_ADDR_W-1:0] apb_paddr;
  input [APB_DATA_W-1:0] apb_pwdata;
  output [APB_DATA_W-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;
  output irq;

  // Reset
  wire core_rst_n;

  sch_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(core_rst_n)
  );

  // Strap flops
  // The straps are static out of reset, so every unit takes them from these
  // flops and not from the ports' input budget. They reload every cycle and
  // need no reset, because they are known from the first clock edge in reset.
  reg [SLICE_W-1:0] strap_slice_id_q;
  reg [SLICE_W-1:0] strap_partner_id_q;

  always @(posedge clk) begin
    strap_slice_id_q   <= strap_slice_id;
    strap_partner_id_q <= strap_partner_id;
  end

  // Ingress to pipe, trackers and data buffer. REQ and SNP credits wait for
  // the shadow directory walk as well as the SF walk.
  wire sf_init_done;
  wire min_init_done;
  wire init_done = sf_init_done && min_init_done;
  wire ing_pipe_req_valid;
  wire [REQ_W-1:0] ing_pipe_req_flit;
  wire pipe_ing_req_ready;
  wire pipe_ing_retry_valid;
  wire [AGENT_W-1:0] pipe_ing_retry_agent;
  wire [TXN_W-1:0] pipe_ing_retry_txn;
  wire [ADDR_W-1:0] pipe_ing_retry_addr;
  wire pipe_ing_credit_ok;
  wire pipe_trk_park_spare;
  wire trk_pipe_rsv_valid;
  wire [AGENT_W-1:0] trk_pipe_rsv_agent;
  wire [TXN_W-1:0] trk_pipe_rsv_txn;
  wire ing_trk_rsv_replay;
  wire pipe_trk_rsv_claim;
  wire pipe_trk_rsv_open;
  wire ing_trk_rsv_valid;
  wire [AGENT_W-1:0] ing_trk_rsv_agent;
  wire [TXN_W-1:0] ing_trk_rsv_txn;
  wire trk_ing_rsv_ready;
  wire [TRK_W-1:0] trk_ing_rsv_trk;
  wire ing_egr_rsp_valid;
  wire [RSP_W-1:0] ing_egr_rsp_flit;
  wire ing_egr_rsp_final;
  wire egr_ing_rsp_ready;
  wire egr_ing_close_rsp_valid;
  wire [AGENT_W-1:0] egr_ing_close_rsp_agent;
  wire egr_ing_close_dat_valid;
  wire [AGENT_W-1:0] egr_ing_close_dat_agent;
  wire egr_ing_close_snp_valid;
  wire [AGENT_W-1:0] egr_ing_close_snp_agent;
  wire ing_trk_rsp_valid;
  wire [RSP_W-1:0] ing_trk_rsp_flit;
  wire ing_rsp_wb_open;
  wire ing_wb_valid;
  wire [AGENT_W-1:0] ing_wb_src;
  wire [XID_W-1:0] ing_wb_xid;
  wire ing_trk_beat;
  wire [XID_W-1:0] ing_trk_xid;
  wire [AGENT_W-1:0] ing_trk_src;
  wire [DAT_OPC_W-1:0] ing_trk_opcode;
  wire [DBUF_W-1:0] trk_ing_buf;
  wire trk_ing_buf_ok;
  wire [MASK_W-1:0] trk_ing_mask;
  wire ing_dbuf_wr_valid;
  wire [DBUF_W-1:0] ing_dbuf_wr_line;
  wire ing_dbuf_wr_beat;
  wire [DATA_W-1:0] ing_dbuf_wr_data;
  wire [BEAT_BYTES-1:0] ing_dbuf_wr_be;
  wire ing_dbuf_wr_merge;
  wire ing_dbuf_wr_poison;
  wire dbuf_ing_wr_ready;
  wire ing_trk_dat_valid;
  wire [DAT_W-1:0] ing_trk_dat_flit;
  wire dbuf_ing_avail;
  wire ing_dbuf_want;
  wire ing_dbuf_alloc;
  wire [DBUF_W-1:0] dbuf_ing_line;
  wire ing_pipe_vic_valid;
  wire [DAT_W-1:0] ing_pipe_vic_flit;
  wire [DBUF_W-1:0] ing_pipe_vic_buf;
  wire ing_pipe_vic_has_data;
  wire pipe_ing_vic_ready;
  wire ing_ras_err_valid;
  wire [ERR_EVENT_W-1:0] ing_ras_err_event;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W-1:0] ing_trk_rsv_addr;
  wire ing_trk_rsv_release;
  wire [TRK_W-1:0] ing_trk_rsv_release_trk;
  /* verilator lint_on UNUSEDSIGNAL */

  // Failover state: the drain and handover of the home role, and the promotion of the mirror role
  wire mout_fo_draining;
  wire mout_fo_handed_over;
  wire min_ras_promoted;
  /* verilator lint_off UNUSEDSIGNAL */
  wire fo_recall_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // Mirror-role streams of ingress, unused in a build without mirroring
  /* verilator lint_off UNUSEDSIGNAL */
  wire ing_mout_rsp_valid;
  wire [RSP_W-1:0] ing_mout_rsp_flit;
  wire ing_min_snp_valid;
  wire [SNP_W-1:0] ing_min_snp_flit;
  wire ing_min_dat_valid;
  wire [DAT_W-1:0] ing_min_dat_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire min_ing_snp_ready;
  wire min_ing_dat_ready;

  sch_ingress #(
      .MIRROR_EN(MIRROR_BUILT),
      .AMO_EN(AMO_BUILT)
  ) u_ingress (
      .clk(clk),
      .rst_n(core_rst_n),
      .strap_slice_id(strap_slice_id_q),
      .strap_partner_id(strap_partner_id_q),
      .sf_init_done(init_done),
      .fo_draining(mout_fo_draining),
      .fo_handed_over(mout_fo_handed_over),
      .min_promoted(min_ras_promoted),
      .req_in_valid(req_in_valid),
      .req_in_flit(req_in_flit),
      .req_in_credit(req_in_credit),
      .snp_in_valid(snp_in_valid),
      .snp_in_flit(snp_in_flit),
      .snp_in_credit(snp_in_credit),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_flit(rsp_in_flit),
      .rsp_in_credit(rsp_in_credit),
      .dat_in_valid(dat_in_valid),
      .dat_in_flit(dat_in_flit),
      .dat_in_credit(dat_in_credit),
      .ing_pipe_req_valid(ing_pipe_req_valid),
      .ing_pipe_req_flit(ing_pipe_req_flit),
      .pipe_ing_req_ready(pipe_ing_req_ready),
      .pipe_ing_retry_valid(pipe_ing_retry_valid),
      .pipe_ing_retry_agent(pipe_ing_retry_agent),
      .pipe_ing_retry_txn(pipe_ing_retry_txn),
      .pipe_ing_retry_addr(pipe_ing_retry_addr),
      .ing_trk_rsv_valid(ing_trk_rsv_valid),
      .ing_trk_rsv_agent(ing_trk_rsv_agent),
      .ing_trk_rsv_txn(ing_trk_rsv_txn),
      .ing_trk_rsv_addr(ing_trk_rsv_addr),
      .ing_trk_rsv_replay(ing_trk_rsv_replay),
      .ing_trk_rsv_release(ing_trk_rsv_release),
      .ing_trk_rsv_release_trk(ing_trk_rsv_release_trk),
      .trk_ing_rsv_ready(trk_ing_rsv_ready),
      .trk_ing_rsv_trk(trk_ing_rsv_trk),
      .trk_ing_rsv_live(trk_pipe_rsv_valid),
      .trk_ing_rsv_live_agent(trk_pipe_rsv_agent),
      .trk_ing_rsv_live_txn(trk_pipe_rsv_txn),
      .pipe_ing_credit_ok(pipe_ing_credit_ok),
      .pipe_ing_park_spare(pipe_trk_park_spare),
      .ing_egr_rsp_valid(ing_egr_rsp_valid),
      .ing_egr_rsp_flit(ing_egr_rsp_flit),
      .ing_egr_rsp_final(ing_egr_rsp_final),
      .egr_ing_rsp_ready(egr_ing_rsp_ready),
      .egr_ing_close_rsp_valid(egr_ing_close_rsp_valid),
      .egr_ing_close_rsp_agent(egr_ing_close_rsp_agent),
      .egr_ing_close_dat_valid(egr_ing_close_dat_valid),
      .egr_ing_close_dat_agent(egr_ing_close_dat_agent),
      .egr_ing_close_snp_valid(egr_ing_close_snp_valid),
      .egr_ing_close_snp_agent(egr_ing_close_snp_agent),
      .ing_trk_rsp_valid(ing_trk_rsp_valid),
      .ing_trk_rsp_flit(ing_trk_rsp_flit),
      .ing_rsp_wb_open(ing_rsp_wb_open),
      .ing_wb_valid(ing_wb_valid),
      .ing_wb_src(ing_wb_src),
      .ing_wb_xid(ing_wb_xid),
      .ing_mout_rsp_valid(ing_mout_rsp_valid),
      .ing_mout_rsp_flit(ing_mout_rsp_flit),
      .ing_min_snp_valid(ing_min_snp_valid),
      .ing_min_snp_flit(ing_min_snp_flit),
      .min_ing_snp_ready(min_ing_snp_ready),
      .ing_trk_xid(ing_trk_xid),
      .ing_trk_src(ing_trk_src),
      .ing_trk_opcode(ing_trk_opcode),
      .ing_trk_beat(ing_trk_beat),
      .trk_ing_buf(trk_ing_buf),
      .trk_ing_buf_ok(trk_ing_buf_ok),
      .trk_ing_mask(trk_ing_mask),
      .ing_dbuf_wr_valid(ing_dbuf_wr_valid),
      .ing_dbuf_wr_line(ing_dbuf_wr_line),
      .ing_dbuf_wr_beat(ing_dbuf_wr_beat),
      .ing_dbuf_wr_data(ing_dbuf_wr_data),
      .ing_dbuf_wr_be(ing_dbuf_wr_be),
      .ing_dbuf_wr_merge(ing_dbuf_wr_merge),
      .ing_dbuf_wr_poison(ing_dbuf_wr_poison),
      .dbuf_ing_wr_ready(dbuf_ing_wr_ready),
      .ing_trk_dat_valid(ing_trk_dat_valid),
      .ing_trk_dat_flit(ing_trk_dat_flit),
      .dbuf_ing_avail(dbuf_ing_avail),
      .ing_dbuf_want(ing_dbuf_want),
      .ing_dbuf_alloc(ing_dbuf_alloc),
      .dbuf_ing_line(dbuf_ing_line),
      .ing_pipe_vic_valid(ing_pipe_vic_valid),
      .ing_pipe_vic_flit(ing_pipe_vic_flit),
      .ing_pipe_vic_buf(ing_pipe_vic_buf),
      .ing_pipe_vic_has_data(ing_pipe_vic_has_data),
      .pipe_ing_vic_ready(pipe_ing_vic_ready),
      .ing_min_dat_valid(ing_min_dat_valid),
      .ing_min_dat_flit(ing_min_dat_flit),
      .min_ing_dat_ready(min_ing_dat_ready),
      .ing_ras_err_valid(ing_ras_err_valid),
      .ing_ras_err_event(ing_ras_err_event)
  );

  // Snoop filter
  wire pipe_sf_lookup_s1;
  wire [SET_W-1:0] pipe_sf_set_s1;
  wire [TAG_W-1:0] pipe_sf_tag_s1;
  wire sf_pipe_stall_s1;
  wire pipe_sf_hold_s2;
  wire [SF_WAYS-1:0] pipe_sf_pin_s3;
  wire pipe_sf_recall_s3;
  wire sf_pipe_occupied_s3;
  wire sf_pipe_hit_s3;
  wire [WAY_W-1:0] sf_pipe_hit_way_s3;
  wire [ENTRY_W-1:0] sf_pipe_hit_entry_s3;
  wire sf_pipe_victim_ok_s3;
  wire [WAY_W-1:0] sf_pipe_victim_way_s3;
  wire [ENTRY_W-1:0] sf_pipe_victim_entry_s3;
  wire sf_pipe_tainted_s3;
  wire sf_pipe_ecc_s3;
  wire pipe_sf_write_s4;
  wire pipe_sf_scrub_s4;
  wire [WAY_W-1:0] pipe_sf_way_s4;
  wire [ENTRY_W-1:0] pipe_sf_entry_s4;
  wire pipe_sf_touch_s4;
  wire ras_ecc_inject_arm;
  wire ras_ecc_inject_double;
  wire [ECC_BIT_INDEX_W-1:0] ras_ecc_inject_bit_a;
  wire [ECC_BIT_INDEX_W-1:0] ras_ecc_inject_bit_b;
  wire sf_ras_inject_done;
  wire sf_ras_err_valid;
  wire [ERR_EVENT_W-1:0] sf_ras_err_event;

  sch_sf #(
      .SF_SETS(SF_SETS)
  ) u_sf (
      .clk(clk),
      .rst_n(core_rst_n),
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
      .ras_sf_inject_arm(ras_ecc_inject_arm),
      .ras_sf_inject_double(ras_ecc_inject_double),
      .ras_sf_inject_bit_a(ras_ecc_inject_bit_a),
      .ras_sf_inject_bit_b(ras_ecc_inject_bit_b),
      .sf_ras_inject_done(sf_ras_inject_done),
      .sf_ras_err_valid(sf_ras_err_valid),
      .sf_ras_err_event(sf_ras_err_event)
  );

  // Pipe and tracker boundary
  wire [TRACKERS-1:0] trk_pipe_active;
  wire [TRACKERS*LINE_ADDR_W-1:0] trk_pipe_line;
  wire [TRACKERS*SF_SET_W_MAX-1:0] trk_pipe_set;
  wire [TRACKERS*WAY_W-1:0] trk_pipe_way;
  wire [TRACKERS-1:0] trk_pipe_pinned;
  wire [TRACKERS-1:0] trk_pipe_done;
  wire [TRK_W:0] trk_pipe_free_count;
  wire [TRK_W:0] trk_pipe_rsv_count;
  wire [TRACKERS-1:0] trk_pipe_rsv_park;
  wire trk_pipe_next_free_valid;
  wire [TRK_W-1:0] trk_pipe_next_free_id;
  wire [TRK_W-1:0] pipe_trk_rsv_id;
  wire pipe_trk_rsv_release_s4;
  wire [TRK_W-1:0] pipe_trk_rsv_release_id_s4;
  wire [EVICT_ENTRIES-1:0] evict_pipe_active;
  wire [EVICT_ENTRIES*LINE_ADDR_W-1:0] evict_pipe_line;
  wire [EVICT_ENTRIES*SF_SET_W_MAX-1:0] evict_pipe_set;
  wire [EVICT_ENTRIES*WAY_W-1:0] evict_pipe_way;
  wire [EVICT_ENTRIES-1:0] evict_pipe_done;
  wire evict_pipe_avail;
  wire pipe_trk_alloc_s4;
  wire [TRK_W-1:0] pipe_trk_id_s4;
  wire [REQ_OPC_W-1:0] pipe_trk_opcode_s4;
  wire [NODE_W-1:0] pipe_trk_requester_s4;
  wire [TXN_W-1:0] pipe_trk_txn_s4;
  wire [ADDR_W-1:0] pipe_trk_addr_s4;
  wire [MASK_W-1:0] pipe_trk_mask_s4;
  wire [SF_SET_W_MAX-1:0] pipe_trk_set_s4;
  wire [WAY_W-1:0] pipe_trk_way_s4;
  wire pipe_trk_pinned_s4;
  wire [1:0] pipe_trk_snp_kind_s4;
  wire [AGENTS-1:0] pipe_trk_snp_vec_s4;
  wire pipe_trk_owner_wait_s4;
  wire [AGENT_W-1:0] pipe_trk_owner_s4;
  wire pipe_trk_any_owner_s4;
  wire pipe_trk_buf_valid_s4;
  wire [DBUF_W-1:0] pipe_trk_buf_s4;
  wire pipe_trk_mem_read_s4;
  wire pipe_trk_read_after_s4;
  wire [2:0] pipe_trk_grant_s4;
  wire pipe_trk_fwd_s4;
  wire [REQ_AMO_OP_W-1:0] pipe_trk_amo_op_s4;
  wire [WORD_W-1:0] pipe_trk_amo_opa_s4;
  wire [WORD_W-1:0] pipe_trk_amo_opb_s4;
  wire pipe_trk_vic_s4;
  wire [TRK_W-1:0] pipe_trk_vic_id_s4;
  wire pipe_trk_vic_capture_s4;
  wire [DAT_W-1:0] pipe_trk_vic_flit_s4;
  wire [DBUF_W-1:0] pipe_trk_vic_buf_s4;
  wire pipe_trk_vic_has_data_s4;
  wire pipe_trk_vwr_s4;
  wire [LINE_ADDR_W-1:0] pipe_trk_vwr_line_addr_s4;
  wire [DBUF_W-1:0] pipe_trk_vwr_buf_s4;
  wire [LINE_ADDR_W-1:0] pipe_trk_line_s3;
  wire trk_pipe_vwr_hit_s4;
  wire trk_pipe_vic_wake_valid;
  wire [DAT_W-1:0] trk_pipe_vic_wake_flit;
  wire [DBUF_W-1:0] trk_pipe_vic_wake_buf;
  wire trk_pipe_vic_wake_has_data;
  wire pipe_trk_vic_wake_ready;
  wire pipe_evict_alloc_s4;
  wire [LINE_ADDR_W-1:0] pipe_evict_line_s4;
  wire [SF_SET_W_MAX-1:0] pipe_evict_set_s4;
  wire [WAY_W-1:0] pipe_evict_way_s4;
  wire [SF_STATE_W-1:0] pipe_evict_state_s4;
  wire [AGENTS-1:0] pipe_evict_sharers_s4;
  // An eviction entry keeps its sharer vector when a sharer's CleanEvict
  // passes, because that agent answers the back-invalidation all the same
  /* verilator lint_off UNUSEDSIGNAL */
  wire pipe_evict_clean_s4;
  wire [EVICT_W-1:0] pipe_evict_clean_id_s4;
  wire [AGENT_W-1:0] pipe_evict_clean_agent_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pipe_evict_vic_s4;
  wire [EVICT_W-1:0] pipe_evict_vic_id_s4;
  wire [DAT_W-1:0] pipe_evict_vic_flit_s4;
  wire [DBUF_W-1:0] pipe_evict_vic_buf_s4;
  wire pipe_evict_vic_has_data_s4;
  wire pipe_snp_valid_s4;
  wire [1:0] pipe_snp_kind_s4;
  wire [AGENTS-1:0] pipe_snp_vec_s4;
  wire [XID_W-1:0] pipe_snp_xid_s4;
  wire [ADDR_W-1:0] pipe_snp_addr_s4;
  wire pipe_snp_fwd_s4;
  wire [NODE_W-1:0] pipe_snp_fwd_node_s4;
  wire [TXN_W-1:0] pipe_snp_fwd_txn_s4;
  wire mem_pipe_rd_ok;
  wire pipe_mem_rd_s4;
  wire [LINE_ADDR_W-1:0] pipe_mem_rd_line_addr_s4;
  wire pipe_mem_rd_mirror_s4;
  wire [DBUF_W-1:0] pipe_mem_rd_buf_s4;
  wire [MEM_TAG_W-1:0] pipe_mem_rd_tag_s4;
  wire [MEM_CLASS_W-1:0] pipe_mem_rd_class_s4;
  wire dbuf_pipe_avail;
  wire dbuf_pipe_avail_dat_wait;
  wire [DBUF_W-1:0] dbuf_pipe_line;
  wire pipe_dbuf_alloc_s4;
  wire pipe_dbuf_alloc_dat_wait_s4;
  wire pipe_ras_err_valid;
  wire [ERR_EVENT_W-1:0] pipe_ras_err_event;

  // Records from S4 and the trackers to the mirror sender, and its answers.
  // Records are unused in a build without mirroring.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] pipe_mout_rec_valid_s4;
  wire [2*SNP_W-1:0] pipe_mout_rec_s4;
  wire trk_mout_rec_valid;
  wire [SNP_W-1:0] trk_mout_rec;
  wire trk_mout_rec_owed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire trk_dbuf_alloc_req;
  wire trk_dbuf_alloc_gnt;
  wire mout_pipe_room;
  wire mout_pipe_mirrored;
  wire mout_pipe_fill_en;
  wire [AGENTS-1:0] ras_nearby_mask;
  wire pipe_trk_mirrored_s4;
  wire [1:0] pipe_trk_rec_count_s4;
  wire pipe_trk_rec_hold_s4;
  wire pipe_trk_fill_s4;
  wire pipe_snp_mirrored_s4;
  wire pipe_evict_mirrored_s4;
  wire pipe_evict_rec_s4;
  wire mout_trk_rec_ready;
  wire mout_retire_valid;
  wire [XID_W-1:0] mout_retire_xid;
  wire mout_abort;
  wire mout_fill_sent_valid;
  wire [XID_W-1:0] mout_fill_sent_xid;
  wire mout_fill_wait_end;
  wire mout_early_ok;
  wire evict_snp_mirrored;

  sch_pipe #(
      .MIRROR_EN(MIRROR_BUILT),
      .DCT_EN(DCT_BUILT),
      .AMO_EN(AMO_BUILT),
      .SF_SETS(SF_SETS)
  ) u_pipe (
      .clk(clk),
      .rst_n(core_rst_n),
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
      .mout_pipe_room(mout_pipe_room),
      .mout_pipe_mirrored(mout_pipe_mirrored),
      .mout_pipe_fill_en(mout_pipe_fill_en),
      .mout_early_ok(mout_early_ok),
      .ras_pipe_nearby_mask(ras_nearby_mask),
      .pipe_mout_rec_valid_s4(pipe_mout_rec_valid_s4),
      .pipe_mout_rec_s4(pipe_mout_rec_s4),
      .pipe_trk_mirrored_s4(pipe_trk_mirrored_s4),
      .pipe_trk_rec_count_s4(pipe_trk_rec_count_s4),
      .pipe_trk_rec_hold_s4(pipe_trk_rec_hold_s4),
      .pipe_trk_fill_s4(pipe_trk_fill_s4),
      .pipe_snp_mirrored_s4(pipe_snp_mirrored_s4),
      .pipe_evict_mirrored_s4(pipe_evict_mirrored_s4),
      .pipe_evict_rec_s4(pipe_evict_rec_s4),
      .mout_fo_draining(mout_fo_draining),
      .fo_recall_done(fo_recall_done),
      .pipe_ras_err_valid(pipe_ras_err_valid),
      .pipe_ras_err_event(pipe_ras_err_event)
  );

  // Trackers
  wire [TIMER_W-1:0] ras_progress_timeout;
  wire [TIMER_W-1:0] ras_rsv_timeout;
  wire [OPEN_TRK_W-1:0] trk_ras_open_trackers;
  wire trk_ras_err_valid;
  wire [ERR_EVENT_W-1:0] trk_ras_err_event;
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
  wire trk_egr_dat_valid;
  wire [DAT_W-1:0] trk_egr_dat_hdr;
  wire [DBUF_W-1:0] trk_egr_dat_buf;
  wire trk_egr_dat_hdr_only;
  wire trk_egr_dat_fwd;
  wire egr_trk_dat_ready;
  wire egr_trk_dat_sent;
  wire egr_trk_dat_poison;
  wire egr_trk_retry_grant_sent;
  wire [TRK_W-1:0] egr_trk_retry_grant_trk;
  wire trk_egr_rsp_valid;
  wire [RSP_W-1:0] trk_egr_rsp_flit;
  wire egr_trk_rsp_ready;
  wire trk_mem_rd_valid;
  wire mem_trk_rd_ready;
  wire [LINE_ADDR_W-1:0] trk_mem_rd_line_addr;
  wire trk_mem_rd_mirror;
  wire [DBUF_W-1:0] trk_mem_rd_buf;
  wire [MEM_TAG_W-1:0] trk_mem_rd_tag;
  wire [MEM_CLASS_W-1:0] trk_mem_rd_class;
  wire mem_trk_rd_done;
  wire [MEM_TAG_W-1:0] mem_trk_rd_tag;
  wire [DBUF_W-1:0] mem_trk_rd_buf;
  wire mem_trk_rd_poisoned;
  wire trk_mem_wr_valid;
  wire mem_trk_wr_ready;
  wire [LINE_ADDR_W-1:0] trk_mem_wr_line_addr;
  wire trk_mem_wr_mirror;
  wire [DBUF_W-1:0] trk_mem_wr_buf;
  wire [MEM_TAG_W-1:0] trk_mem_wr_tag;
  wire [MEM_CLASS_W-1:0] trk_mem_wr_class;
  wire [MASK_W-1:0] trk_mem_wr_strb;
  wire trk_mem_wr_poison;
  wire trk_mem_wr_free;
  wire mem_trk_wr_done;
  wire [MEM_TAG_W-1:0] mem_trk_wr_tag;
  wire mem_trk_wr_error;
  wire evict_trk_wr_valid;
  wire [EVICT_W-1:0] evict_trk_wr_id;
  wire [LINE_ADDR_W-1:0] evict_trk_wr_line_addr;
  wire [DBUF_W-1:0] evict_trk_wr_buf;
  wire trk_evict_wr_ready;
  wire [DBUF_LINES-1:0] evict_dbuf_free;
  wire [DBUF_LINES-1:0] evict_dbuf_dat_wait_done;
  wire evict_trk_rsp_bad;
  wire [DBUF_LINES-1:0] trk_dbuf_free;
  wire [DBUF_LINES-1:0] trk_dbuf_dat_wait_done;
  // A build without atomics has no reader of the tracker jobs
  /* verilator lint_off UNUSEDSIGNAL */
  wire trk_amo_valid;
  wire [TRK_W-1:0] trk_amo_id;
  wire [DBUF_W-1:0] trk_amo_line;
  wire [WORD_IDX_W-1:0] trk_amo_word;
  wire [REQ_AMO_OP_W-1:0] trk_amo_op;
  wire [WORD_W-1:0] trk_amo_opa;
  wire [WORD_W-1:0] trk_amo_opb;
  /* verilator lint_on UNUSEDSIGNAL */
  wire amo_trk_ready;
  wire amo_trk_done;
  wire [TRK_W-1:0] amo_trk_done_id;
  wire [WORD_W-1:0] amo_trk_done_old;
  wire amo_trk_done_poison;
  wire [MASK_W-1:0] amo_trk_done_strb;

  sch_trk #(
      .MIRROR_EN(MIRROR_BUILT),
      .AMO_EN(AMO_BUILT),
      .DCT_EN(DCT_BUILT)
  ) u_trk (
      .clk(clk),
      .rst_n(core_rst_n),
      .strap_slice_id(strap_slice_id_q),
      .strap_partner_id(strap_partner_id_q),
      .ras_progress_timeout(ras_progress_timeout),
      .ras_rsv_timeout(ras_rsv_timeout),
      .trk_ras_open_trackers(trk_ras_open_trackers),
      .trk_ras_err_valid(trk_ras_err_valid),
      .trk_ras_err_event(trk_ras_err_event),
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
      .ing_trk_rsv_valid(ing_trk_rsv_valid),
      .ing_trk_rsv_agent(ing_trk_rsv_agent),
      .ing_trk_rsv_txn(ing_trk_rsv_txn),
      .ing_trk_rsv_replay(ing_trk_rsv_replay),
      .ing_trk_rsv_release(ing_trk_rsv_release),
      .ing_trk_rsv_release_trk(ing_trk_rsv_release_trk),
      .trk_ing_rsv_ready(trk_ing_rsv_ready),
      .trk_ing_rsv_trk(trk_ing_rsv_trk),
      .egr_trk_retry_grant_sent(egr_trk_retry_grant_sent),
      .egr_trk_retry_grant_trk(egr_trk_retry_grant_trk),
      .snp_trk_rsp_valid(snp_trk_rsp_valid),
      .snp_trk_rsp_flit(snp_trk_rsp_flit),
      .ing_rsp_wb_open(ing_rsp_wb_open),
      .ing_wb_valid(ing_wb_valid),
      .ing_wb_src(ing_wb_src),
      .ing_wb_xid(ing_wb_xid),
      .snp_trk_dat_valid(snp_trk_dat_valid),
      .snp_trk_dat_flit(snp_trk_dat_flit),
      .snp_trk_xid(snp_trk_xid),
      .snp_trk_src(snp_trk_src),
      .snp_trk_opcode(snp_trk_opcode),
      .snp_trk_beat(snp_trk_beat),
      .trk_snp_buf(trk_snp_buf),
      .trk_snp_buf_ok(trk_snp_buf_ok),
      .trk_snp_mask(trk_snp_mask),
      .trk_egr_dat_valid(trk_egr_dat_valid),
      .trk_egr_dat_hdr(trk_egr_dat_hdr),
      .trk_egr_dat_buf(trk_egr_dat_buf),
      .trk_egr_dat_hdr_only(trk_egr_dat_hdr_only),
      .trk_egr_dat_fwd(trk_egr_dat_fwd),
      .egr_trk_dat_ready(egr_trk_dat_ready),
      .egr_trk_dat_sent(egr_trk_dat_sent),
      .egr_trk_dat_poison(egr_trk_dat_poison),
      .trk_egr_rsp_valid(trk_egr_rsp_valid),
      .trk_egr_rsp_flit(trk_egr_rsp_flit),
      .egr_trk_rsp_ready(egr_trk_rsp_ready),
      .trk_mem_rd_valid(trk_mem_rd_valid),
      .mem_trk_rd_ready(mem_trk_rd_ready),
      .trk_mem_rd_line_addr(trk_mem_rd_line_addr),
      .trk_mem_rd_mirror(trk_mem_rd_mirror),
      .trk_mem_rd_buf(trk_mem_rd_buf),
      .trk_mem_rd_tag(trk_mem_rd_tag),
      .trk_mem_rd_class(trk_mem_rd_class),
      .mem_trk_rd_done(mem_trk_rd_done),
      .mem_trk_rd_tag(mem_trk_rd_tag),
      .mem_trk_rd_buf(mem_trk_rd_buf),
      .mem_trk_rd_poisoned(mem_trk_rd_poisoned),
      .trk_mem_wr_valid(trk_mem_wr_valid),
      .mem_trk_wr_ready(mem_trk_wr_ready),
      .trk_mem_wr_line_addr(trk_mem_wr_line_addr),
      .trk_mem_wr_mirror(trk_mem_wr_mirror),
      .trk_mem_wr_buf(trk_mem_wr_buf),
      .trk_mem_wr_tag(trk_mem_wr_tag),
      .trk_mem_wr_class(trk_mem_wr_class),
      .trk_mem_wr_strb(trk_mem_wr_strb),
      .trk_mem_wr_poison(trk_mem_wr_poison),
      .trk_mem_wr_free(trk_mem_wr_free),
      .mem_trk_wr_done(mem_trk_wr_done),
      .mem_trk_wr_tag(mem_trk_wr_tag),
      .mem_trk_wr_error(mem_trk_wr_error),
      .evict_trk_wr_valid(evict_trk_wr_valid),
      .evict_trk_wr_id(evict_trk_wr_id),
      .evict_trk_wr_line_addr(evict_trk_wr_line_addr),
      .evict_trk_wr_buf(evict_trk_wr_buf),
      .trk_evict_wr_ready(trk_evict_wr_ready),
      .evict_dbuf_free(evict_dbuf_free),
      .evict_dbuf_dat_wait_done(evict_dbuf_dat_wait_done),
      .evict_trk_rsp_bad(evict_trk_rsp_bad),
      .trk_dbuf_free(trk_dbuf_free),
      .trk_dbuf_dat_wait_done(trk_dbuf_dat_wait_done),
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
      .pipe_trk_mirrored_s4(pipe_trk_mirrored_s4),
      .pipe_trk_rec_count_s4(pipe_trk_rec_count_s4),
      .pipe_trk_rec_hold_s4(pipe_trk_rec_hold_s4),
      .pipe_trk_fill_s4(pipe_trk_fill_s4),
      .trk_mout_rec_valid(trk_mout_rec_valid),
      .trk_mout_rec(trk_mout_rec),
      .mout_trk_rec_ready(mout_trk_rec_ready),
      .trk_mout_rec_owed(trk_mout_rec_owed),
      .mout_retire_valid(mout_retire_valid),
      .mout_retire_xid(mout_retire_xid),
      .mout_abort(mout_abort),
      .mout_fill_sent_valid(mout_fill_sent_valid),
      .mout_fill_sent_xid(mout_fill_sent_xid),
      .mout_fill_wait_end(mout_fill_wait_end),
      .mout_early_ok(mout_early_ok),
      .trk_dbuf_alloc_req(trk_dbuf_alloc_req),
      .trk_dbuf_alloc_gnt(trk_dbuf_alloc_gnt),
      .dbuf_trk_line(dbuf_pipe_line)
  );

  // Snoop sender and answer routing
  wire evict_snp_valid;
  wire [EVICT_W-1:0] evict_snp_id;
  wire [AGENTS-1:0] evict_snp_vec;
  wire [LINE_ADDR_W-1:0] evict_snp_line;
  wire snp_egr_valid;
  wire [SNP_W-1:0] snp_egr_flit;
  wire egr_snp_ready;
  wire snp_evict_rsp_valid;
  wire [RSP_W-1:0] snp_evict_rsp_flit;
  wire snp_evict_dat_valid;
  wire [DAT_W-1:0] snp_evict_dat_flit;
  wire [EVICT_W-1:0] snp_evict_xid;
  wire [AGENT_W-1:0] snp_evict_src;
  wire snp_evict_beat;
  wire [DBUF_W-1:0] evict_snp_buf;
  wire evict_snp_buf_ok;

  sch_snp u_snp (
      .clk(clk),
      .rst_n(core_rst_n),
      .strap_slice_id(strap_slice_id_q),
      .pipe_snp_valid_s4(pipe_snp_valid_s4),
      .pipe_snp_kind_s4(pipe_snp_kind_s4),
      .pipe_snp_vec_s4(pipe_snp_vec_s4),
      .pipe_snp_xid_s4(pipe_snp_xid_s4),
      .pipe_snp_addr_s4(pipe_snp_addr_s4),
      .pipe_snp_fwd_s4(pipe_snp_fwd_s4),
      .pipe_snp_fwd_node_s4(pipe_snp_fwd_node_s4),
      .pipe_snp_fwd_txn_s4(pipe_snp_fwd_txn_s4),
      .pipe_snp_mirrored_s4(pipe_snp_mirrored_s4),
      .evict_snp_valid(evict_snp_valid),
      .evict_snp_id(evict_snp_id),
      .evict_snp_vec(evict_snp_vec),
      .evict_snp_line(evict_snp_line),
      .evict_snp_mirrored(evict_snp_mirrored),
      .snp_egr_valid(snp_egr_valid),
      .snp_egr_flit(snp_egr_flit),
      .egr_snp_ready(egr_snp_ready),
      .ing_trk_rsp_valid(ing_trk_rsp_valid),
      .ing_trk_rsp_flit(ing_trk_rsp_flit),
      .ing_trk_dat_valid(ing_trk_dat_valid),
      .ing_trk_dat_flit(ing_trk_dat_flit),
      .ing_trk_xid(ing_trk_xid),
      .ing_trk_src(ing_trk_src),
      .ing_trk_opcode(ing_trk_opcode),
      .ing_trk_beat(ing_trk_beat),
      .trk_ing_buf(trk_ing_buf),
      .trk_ing_buf_ok(trk_ing_buf_ok),
      .trk_ing_mask(trk_ing_mask),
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

  // Eviction buffer and trackers, sharing data buffer port A behind the pipe.
  // Both take their line as one that waits on DAT in.
  wire evict_dbuf_alloc_req;
  wire evict_dbuf_alloc_gnt;

  assign evict_dbuf_alloc_gnt = evict_dbuf_alloc_req && !pipe_dbuf_alloc_s4 && dbuf_pipe_avail_dat_wait;
  assign trk_dbuf_alloc_gnt = trk_dbuf_alloc_req && !evict_dbuf_alloc_req && !pipe_dbuf_alloc_s4
      && dbuf_pipe_avail_dat_wait;

  sch_sf_evict #(
      .MIRROR_EN(MIRROR_BUILT)
  ) u_evict (
      .clk(clk),
      .rst_n(core_rst_n),
      .pipe_evict_alloc_s4(pipe_evict_alloc_s4),
      .pipe_evict_line_s4(pipe_evict_line_s4),
      .pipe_evict_set_s4(pipe_evict_set_s4),
      .pipe_evict_way_s4(pipe_evict_way_s4),
      .pipe_evict_state_s4(pipe_evict_state_s4),
      .pipe_evict_sharers_s4(pipe_evict_sharers_s4),
      .evict_pipe_avail(evict_pipe_avail),
      .evict_pipe_active(evict_pipe_active),
      .evict_pipe_line(evict_pipe_line),
      .evict_pipe_set(evict_pipe_set),
      .evict_pipe_way(evict_pipe_way),
      .evict_pipe_done(evict_pipe_done),
      .pipe_evict_vic_s4(pipe_evict_vic_s4),
      .pipe_evict_vic_id_s4(pipe_evict_vic_id_s4),
      .pipe_evict_vic_flit_s4(pipe_evict_vic_flit_s4),
      .pipe_evict_vic_buf_s4(pipe_evict_vic_buf_s4),
      .pipe_evict_vic_has_data_s4(pipe_evict_vic_has_data_s4),
      .evict_dbuf_alloc_req(evict_dbuf_alloc_req),
      .evict_dbuf_alloc_gnt(evict_dbuf_alloc_gnt),
      .dbuf_pipe_line(dbuf_pipe_line),
      .evict_snp_valid(evict_snp_valid),
      .evict_snp_id(evict_snp_id),
      .evict_snp_vec(evict_snp_vec),
      .evict_snp_line(evict_snp_line),
      .snp_evict_rsp_valid(snp_evict_rsp_valid),
      .snp_evict_rsp_flit(snp_evict_rsp_flit),
      .ing_rsp_wb_open(ing_rsp_wb_open),
      .ing_wb_valid(ing_wb_valid),
      .ing_wb_src(ing_wb_src),
      .ing_wb_xid(ing_wb_xid),
      .snp_evict_dat_valid(snp_evict_dat_valid),
      .snp_evict_dat_flit(snp_evict_dat_flit),
      .snp_evict_xid(snp_evict_xid),
      .snp_evict_src(snp_evict_src),
      .snp_evict_beat(snp_evict_beat),
      .evict_snp_buf(evict_snp_buf),
      .evict_snp_buf_ok(evict_snp_buf_ok),
      .evict_trk_wr_valid(evict_trk_wr_valid),
      .evict_trk_wr_id(evict_trk_wr_id),
      .evict_trk_wr_line_addr(evict_trk_wr_line_addr),
      .evict_trk_wr_buf(evict_trk_wr_buf),
      .trk_evict_wr_ready(trk_evict_wr_ready),
      .evict_dbuf_free(evict_dbuf_free),
      .evict_dbuf_dat_wait_done(evict_dbuf_dat_wait_done),
      .evict_trk_rsp_bad(evict_trk_rsp_bad),
      .pipe_evict_mirrored_s4(pipe_evict_mirrored_s4),
      .pipe_evict_rec_s4(pipe_evict_rec_s4),
      .mout_retire_valid(mout_retire_valid),
      .mout_retire_xid(mout_retire_xid),
      .mout_abort(mout_abort),
      .evict_snp_mirrored(evict_snp_mirrored)
  );

  // Data buffer
  wire dbuf_alloc_a;
  wire dbuf_alloc_a_dat_wait;
  wire dbuf_mem_ar_hold;
  wire mem_dbuf_wr_valid;
  wire mem_dbuf_wr_pool;
  wire [DBUF_W-1:0] mem_dbuf_wr_line;
  wire [BEAT_W-1:0] mem_dbuf_wr_beat;
  wire [DATA_W-1:0] mem_dbuf_wr_data;
  wire mem_dbuf_wr_poison;
  wire mem_dbuf_rd_valid;
  wire mem_dbuf_rd_pool;
  wire [DBUF_W-1:0] mem_dbuf_rd_line;
  wire [BEAT_W-1:0] mem_dbuf_rd_beat;
  wire dbuf_mem_rd_ready;
  wire [DATA_W-1:0] dbuf_mem_rd_data;
  wire dbuf_mem_rd_poison;
  wire dbuf_home_rd_ready;
  wire [DATA_W-1:0] dbuf_home_rd_data;
  wire dbuf_home_rd_poison;
  wire [DBUF_LINES-1:0] mem_dbuf_free;
  wire egr_dbuf_rd_valid;
  wire [DBUF_W-1:0] egr_dbuf_rd_line;
  wire egr_dbuf_rd_beat;
  wire dbuf_egr_rd_ready;
  wire [DATA_W-1:0] dbuf_egr_rd_data;
  wire dbuf_egr_rd_poison;

  // Atomics unit on the data buffer, whose answers go unread in a build without it
  /* verilator lint_off UNUSEDSIGNAL */
  wire dbuf_amo_wr_ready;
  wire dbuf_amo_rd_ready;
  wire [DATA_W-1:0] dbuf_amo_rd_data;
  wire dbuf_amo_rd_poison;
  /* verilator lint_on UNUSEDSIGNAL */
  wire amo_dbuf_wr_valid;
  wire [DBUF_W-1:0] amo_dbuf_wr_line;
  wire [BEAT_W-1:0] amo_dbuf_wr_beat;
  wire [DATA_W-1:0] amo_dbuf_wr_data;
  wire [BEAT_BYTES-1:0] amo_dbuf_wr_be;
  wire amo_dbuf_rd_valid;
  wire [DBUF_W-1:0] amo_dbuf_rd_line;
  wire [BEAT_W-1:0] amo_dbuf_rd_beat;

  generate
    if (AMO_BUILT) begin : g_amo
      sch_amo u_amo (
          .clk(clk),
          .rst_n(core_rst_n),
          .trk_amo_valid(trk_amo_valid),
          .amo_trk_ready(amo_trk_ready),
          .trk_amo_id(trk_amo_id),
          .trk_amo_line(trk_amo_line),
          .trk_amo_word(trk_amo_word),
          .trk_amo_op(trk_amo_op),
          .trk_amo_opa(trk_amo_opa),
          .trk_amo_opb(trk_amo_opb),
          .amo_dbuf_rd_valid(amo_dbuf_rd_valid),
          .dbuf_amo_rd_ready(dbuf_amo_rd_ready),
          .amo_dbuf_rd_line(amo_dbuf_rd_line),
          .amo_dbuf_rd_beat(amo_dbuf_rd_beat),
          .dbuf_amo_rd_data(dbuf_amo_rd_data),
          .dbuf_amo_rd_poison(dbuf_amo_rd_poison),
          .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
          .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
          .amo_dbuf_wr_line(amo_dbuf_wr_line),
          .amo_dbuf_wr_beat(amo_dbuf_wr_beat),
          .amo_dbuf_wr_data(amo_dbuf_wr_data),
          .amo_dbuf_wr_be(amo_dbuf_wr_be),
          .amo_trk_done(amo_trk_done),
          .amo_trk_done_id(amo_trk_done_id),
          .amo_trk_done_old(amo_trk_done_old),
          .amo_trk_done_poison(amo_trk_done_poison),
          .amo_trk_done_strb(amo_trk_done_strb)
      );
    end else begin : g_no_amo
      assign amo_trk_ready = 1'b0;
      assign amo_dbuf_rd_valid = 1'b0;
      assign amo_dbuf_rd_line = {DBUF_W{1'b0}};
      assign amo_dbuf_rd_beat = {BEAT_W{1'b0}};
      assign amo_dbuf_wr_valid = 1'b0;
      assign amo_dbuf_wr_line = {DBUF_W{1'b0}};
      assign amo_dbuf_wr_beat = {BEAT_W{1'b0}};
      assign amo_dbuf_wr_data = {DATA_W{1'b0}};
      assign amo_dbuf_wr_be = {BEAT_BYTES{1'b0}};
      assign amo_trk_done = 1'b0;
      assign amo_trk_done_id = {TRK_W{1'b0}};
      assign amo_trk_done_old = {WORD_W{1'b0}};
      assign amo_trk_done_poison = 1'b0;
      assign amo_trk_done_strb = {MASK_W{1'b0}};
    end
  endgenerate

  assign dbuf_alloc_a = pipe_dbuf_alloc_s4 || evict_dbuf_alloc_gnt || trk_dbuf_alloc_gnt;
  assign dbuf_alloc_a_dat_wait = pipe_dbuf_alloc_s4 ? pipe_dbuf_alloc_dat_wait_s4 :
      (evict_dbuf_alloc_gnt || trk_dbuf_alloc_gnt);

  sch_dbuf u_dbuf (
      .clk(clk),
      .rst_n(core_rst_n),
      .dbuf_pipe_avail(dbuf_pipe_avail),
      .dbuf_pipe_avail_dat_wait(dbuf_pipe_avail_dat_wait),
      .dbuf_pipe_line(dbuf_pipe_line),
      .pipe_dbuf_alloc_s4(dbuf_alloc_a),
      .pipe_dbuf_alloc_dat_wait_s4(dbuf_alloc_a_dat_wait),
      .dbuf_ing_avail(dbuf_ing_avail),
      .dbuf_ing_line(dbuf_ing_line),
      .ing_dbuf_want(ing_dbuf_want),
      .ing_dbuf_alloc(ing_dbuf_alloc),
      .trk_dbuf_free(trk_dbuf_free),
      .mem_dbuf_free(mem_dbuf_free),
      .ing_dbuf_free({DBUF_LINES{1'b0}}),
      .egr_dbuf_free({DBUF_LINES{1'b0}}),
      .trk_dbuf_dat_wait_done(trk_dbuf_dat_wait_done),
      .dbuf_mem_ar_hold(dbuf_mem_ar_hold),
      .mem_dbuf_wr_valid(mem_dbuf_wr_valid && !mem_dbuf_wr_pool),
      .mem_dbuf_wr_line(mem_dbuf_wr_line),
      .mem_dbuf_wr_beat(mem_dbuf_wr_beat),
      .mem_dbuf_wr_data(mem_dbuf_wr_data),
      .mem_dbuf_wr_poison(mem_dbuf_wr_poison),
      .ing_dbuf_wr_valid(ing_dbuf_wr_valid),
      .dbuf_ing_wr_ready(dbuf_ing_wr_ready),
      .ing_dbuf_wr_line(ing_dbuf_wr_line),
      .ing_dbuf_wr_beat(ing_dbuf_wr_beat),
      .ing_dbuf_wr_data(ing_dbuf_wr_data),
      .ing_dbuf_wr_be(ing_dbuf_wr_be),
      .ing_dbuf_wr_merge(ing_dbuf_wr_merge),
      .ing_dbuf_wr_poison(ing_dbuf_wr_poison),
      .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
      .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
      .amo_dbuf_wr_line(amo_dbuf_wr_line),
      .amo_dbuf_wr_beat(amo_dbuf_wr_beat),
      .amo_dbuf_wr_data(amo_dbuf_wr_data),
      .amo_dbuf_wr_be(amo_dbuf_wr_be),
      .egr_dbuf_rd_valid(egr_dbuf_rd_valid),
      .dbuf_egr_rd_ready(dbuf_egr_rd_ready),
      .egr_dbuf_rd_line(egr_dbuf_rd_line),
      .egr_dbuf_rd_beat(egr_dbuf_rd_beat),
      .dbuf_egr_rd_data(dbuf_egr_rd_data),
      .dbuf_egr_rd_poison(dbuf_egr_rd_poison),
      .mem_dbuf_rd_valid(mem_dbuf_rd_valid && !mem_dbuf_rd_pool),
      .dbuf_mem_rd_ready(dbuf_home_rd_ready),
      .mem_dbuf_rd_line(mem_dbuf_rd_line),
      .mem_dbuf_rd_beat(mem_dbuf_rd_beat),
      .dbuf_mem_rd_data(dbuf_home_rd_data),
      .dbuf_mem_rd_poison(dbuf_home_rd_poison),
      .amo_dbuf_rd_valid(amo_dbuf_rd_valid),
      .dbuf_amo_rd_ready(dbuf_amo_rd_ready),
      .amo_dbuf_rd_line(amo_dbuf_rd_line),
      .amo_dbuf_rd_beat(amo_dbuf_rd_beat),
      .dbuf_amo_rd_data(dbuf_amo_rd_data),
      .dbuf_amo_rd_poison(dbuf_amo_rd_poison)
  );

  // Memory master
  wire [TIMER_W-1:0] ras_starve_bound;
  wire mem_ras_err_valid;
  wire [ERR_EVENT_W-1:0] mem_ras_err_event;

  // Mirror-role ports of the memory master
  wire min_mem_rd_valid;
  wire [LINE_ADDR_W-1:0] min_mem_rd_line_addr;
  wire min_mem_rd_mirror;
  wire [DBUF_W-1:0] min_mem_rd_buf;
  wire [MEM_TAG_W-1:0] min_mem_rd_tag;
  wire [MEM_CLASS_W-1:0] min_mem_rd_class;
  wire min_mem_wr_valid;
  wire [LINE_ADDR_W-1:0] min_mem_wr_line_addr;
  wire min_mem_wr_mirror;
  wire [DBUF_W-1:0] min_mem_wr_buf;
  wire [MEM_TAG_W-1:0] min_mem_wr_tag;
  wire [MEM_CLASS_W-1:0] min_mem_wr_class;
  wire [MASK_W-1:0] min_mem_wr_strb;
  wire min_mem_wr_poison;
  wire min_mem_wr_free;

  // Unused in a build without mirroring
  /* verilator lint_off UNUSEDSIGNAL */
  wire mem_min_rd_ready;
  wire mem_min_wr_ready;
  wire mem_min_rd_done;
  wire [MEM_TAG_W-1:0] mem_min_rd_tag;
  wire [DBUF_W-1:0] mem_min_rd_buf;
  wire mem_min_rd_poisoned;
  wire mem_min_wr_done;
  wire [MEM_TAG_W-1:0] mem_min_wr_tag;
  wire mem_min_wr_error;
  wire [DBUF_LINES-1:0] mem_min_free;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLICE_W-1:0] mem_partner_id;

  sch_mem u_mem (
      .clk(clk),
      .rst_n(core_rst_n),
      .ras_mem_starve_bound(ras_starve_bound),
      .dbuf_mem_ar_hold(dbuf_mem_ar_hold),
      .min_promoted(min_ras_promoted),
      .strap_partner_id(mem_partner_id),
      .mem_pipe_rd_ok(mem_pipe_rd_ok),
      .pipe_mem_rd_s4(pipe_mem_rd_s4),
      .pipe_mem_rd_line_addr_s4(pipe_mem_rd_line_addr_s4),
      .pipe_mem_rd_mirror_s4(pipe_mem_rd_mirror_s4),
      .pipe_mem_rd_buf_s4(pipe_mem_rd_buf_s4),
      .pipe_mem_rd_tag_s4(pipe_mem_rd_tag_s4),
      .pipe_mem_rd_class_s4(pipe_mem_rd_class_s4),
      .trk_mem_rd_valid(trk_mem_rd_valid),
      .mem_trk_rd_ready(mem_trk_rd_ready),
      .trk_mem_rd_line_addr(trk_mem_rd_line_addr),
      .trk_mem_rd_mirror(trk_mem_rd_mirror),
      .trk_mem_rd_buf(trk_mem_rd_buf),
      .trk_mem_rd_tag(trk_mem_rd_tag),
      .trk_mem_rd_class(trk_mem_rd_class),
      .min_mem_rd_valid(min_mem_rd_valid),
      .mem_min_rd_ready(mem_min_rd_ready),
      .min_mem_rd_line_addr(min_mem_rd_line_addr),
      .min_mem_rd_mirror(min_mem_rd_mirror),
      .min_mem_rd_buf(min_mem_rd_buf),
      .min_mem_rd_tag(min_mem_rd_tag),
      .min_mem_rd_class(min_mem_rd_class),
      .trk_mem_wr_valid(trk_mem_wr_valid),
      .mem_trk_wr_ready(mem_trk_wr_ready),
      .trk_mem_wr_line_addr(trk_mem_wr_line_addr),
      .trk_mem_wr_mirror(trk_mem_wr_mirror),
      .trk_mem_wr_buf(trk_mem_wr_buf),
      .trk_mem_wr_tag(trk_mem_wr_tag),
      .trk_mem_wr_class(trk_mem_wr_class),
      .trk_mem_wr_strb(trk_mem_wr_strb),
      .trk_mem_wr_poison(trk_mem_wr_poison),
      .trk_mem_wr_free(trk_mem_wr_free),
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
      .mem_dbuf_wr_valid(mem_dbuf_wr_valid),
      .mem_dbuf_wr_pool(mem_dbuf_wr_pool),
      .mem_dbuf_wr_line(mem_dbuf_wr_line),
      .mem_dbuf_wr_beat(mem_dbuf_wr_beat),
      .mem_dbuf_wr_data(mem_dbuf_wr_data),
      .mem_dbuf_wr_poison(mem_dbuf_wr_poison),
      .mem_dbuf_rd_valid(mem_dbuf_rd_valid),
      .mem_dbuf_rd_pool(mem_dbuf_rd_pool),
      .mem_dbuf_rd_line(mem_dbuf_rd_line),
      .mem_dbuf_rd_beat(mem_dbuf_rd_beat),
      .dbuf_mem_rd_ready(dbuf_mem_rd_ready),
      .dbuf_mem_rd_data(dbuf_mem_rd_data),
      .dbuf_mem_rd_poison(dbuf_mem_rd_poison),
      .mem_trk_rd_done(mem_trk_rd_done),
      .mem_trk_rd_tag(mem_trk_rd_tag),
      .mem_trk_rd_buf(mem_trk_rd_buf),
      .mem_trk_rd_poisoned(mem_trk_rd_poisoned),
      .mem_min_rd_done(mem_min_rd_done),
      .mem_min_rd_tag(mem_min_rd_tag),
      .mem_min_rd_buf(mem_min_rd_buf),
      .mem_min_rd_poisoned(mem_min_rd_poisoned),
      .mem_trk_wr_done(mem_trk_wr_done),
      .mem_trk_wr_tag(mem_trk_wr_tag),
      .mem_trk_wr_error(mem_trk_wr_error),
      .mem_min_wr_done(mem_min_wr_done),
      .mem_min_wr_tag(mem_min_wr_tag),
      .mem_min_wr_error(mem_min_wr_error),
      .mem_dbuf_free(mem_dbuf_free),
      .mem_min_free(mem_min_free),
      .mem_ras_err_valid(mem_ras_err_valid),
      .mem_ras_err_event(mem_ras_err_event),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(m_axi_ruser)
  );

  // Egress. A snoop waits while the mirror sender has a record to send, so a
  // snoop leaves behind the records decided with it unless the window is full.
  wire mout_egr_snp_valid;
  wire snp_egr_offer = snp_egr_valid && !mout_egr_snp_valid;
  wire [SNP_W-1:0] mout_egr_snp_flit;
  wire min_egr_rsp_valid;
  wire [RSP_W-1:0] min_egr_rsp_flit;
  wire min_egr_dat_valid;
  wire [DAT_W-1:0] min_egr_dat_flit;

  // Unused in a build without mirroring
  /* verilator lint_off UNUSEDSIGNAL */
  wire egr_mout_snp_ready;
  wire egr_min_rsp_ready;
  wire egr_min_dat_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // HomeData leaves from the trackers' own DAT port
  /* verilator lint_off UNUSEDSIGNAL */
  wire egr_mout_dat_ready;
  wire egr_mout_dat_sent;
  /* verilator lint_on UNUSEDSIGNAL */

  sch_egress #(
      .MIRROR_EN(MIRROR_BUILT)
  ) u_egress (
      .clk(clk),
      .rst_n(core_rst_n),
      .snp_out_valid(snp_out_valid),
      .snp_out_flit(snp_out_flit),
      .snp_out_credit(snp_out_credit),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit(rsp_out_flit),
      .rsp_out_credit(rsp_out_credit),
      .dat_out_valid(dat_out_valid),
      .dat_out_flit(dat_out_flit),
      .dat_out_credit(dat_out_credit),
      .snp_egr_valid(snp_egr_offer),
      .snp_egr_flit(snp_egr_flit),
      .egr_snp_ready(egr_snp_ready),
      .mout_egr_snp_valid(mout_egr_snp_valid),
      .mout_egr_snp_flit(mout_egr_snp_flit),
      .egr_mout_snp_ready(egr_mout_snp_ready),
      .ing_egr_rsp_valid(ing_egr_rsp_valid),
      .ing_egr_rsp_flit(ing_egr_rsp_flit),
      .ing_egr_rsp_final(ing_egr_rsp_final),
      .egr_ing_rsp_ready(egr_ing_rsp_ready),
      .egr_trk_retry_grant_sent(egr_trk_retry_grant_sent),
      .egr_trk_retry_grant_trk(egr_trk_retry_grant_trk),
      .egr_ing_close_rsp_valid(egr_ing_close_rsp_valid),
      .egr_ing_close_rsp_agent(egr_ing_close_rsp_agent),
      .egr_ing_close_dat_valid(egr_ing_close_dat_valid),
      .egr_ing_close_dat_agent(egr_ing_close_dat_agent),
      .egr_ing_close_snp_valid(egr_ing_close_snp_valid),
      .egr_ing_close_snp_agent(egr_ing_close_snp_agent),
      .trk_egr_rsp_valid(trk_egr_rsp_valid),
      .trk_egr_rsp_flit(trk_egr_rsp_flit),
      .egr_trk_rsp_ready(egr_trk_rsp_ready),
      .min_egr_rsp_valid(min_egr_rsp_valid),
      .min_egr_rsp_flit(min_egr_rsp_flit),
      .egr_min_rsp_ready(egr_min_rsp_ready),
      .trk_egr_dat_valid(trk_egr_dat_valid),
      .trk_egr_dat_hdr(trk_egr_dat_hdr),
      .trk_egr_dat_buf(trk_egr_dat_buf),
      .trk_egr_dat_hdr_only(trk_egr_dat_hdr_only),
      .trk_egr_dat_fwd(trk_egr_dat_fwd),
      .egr_trk_dat_ready(egr_trk_dat_ready),
      .egr_trk_dat_sent(egr_trk_dat_sent),
      .egr_trk_dat_poison(egr_trk_dat_poison),
      .mout_egr_dat_valid(1'b0),
      .mout_egr_dat_hdr({DAT_W{1'b0}}),
      .mout_egr_dat_buf({DBUF_W{1'b0}}),
      .mout_egr_dat_hdr_only(1'b0),
      .egr_mout_dat_ready(egr_mout_dat_ready),
      .egr_mout_dat_sent(egr_mout_dat_sent),
      .min_egr_dat_valid(min_egr_dat_valid),
      .min_egr_dat_flit(min_egr_dat_flit),
      .egr_min_dat_ready(egr_min_dat_ready),
      .egr_dbuf_rd_valid(egr_dbuf_rd_valid),
      .egr_dbuf_rd_line(egr_dbuf_rd_line),
      .egr_dbuf_rd_beat(egr_dbuf_rd_beat),
      .dbuf_egr_rd_ready(dbuf_egr_rd_ready),
      .dbuf_egr_rd_data(dbuf_egr_rd_data),
      .dbuf_egr_rd_poison(dbuf_egr_rd_poison)
  );

  // Mirror sender and receiver
  /* verilator lint_off UNUSEDSIGNAL */
  wire ras_mirror_on;
  wire ras_fill_en;
  wire ras_mirror_abort;
  wire [TIMER_W-1:0] ras_mirror_timeout;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mout_ras_mirror_active;
  wire mout_ras_mirror_draining;
  wire mout_ras_mirror_timeout;
  wire mout_ras_mirror_off_done;
  wire mout_ras_err_valid;
  wire [ERR_EVENT_W-1:0] mout_ras_err_event;
  wire min_ras_err_valid;
  wire [ERR_EVENT_W-1:0] min_ras_err_event;
  wire mout_ras_failover_done;
  wire mout_ras_failover_refused;
  wire mout_ras_mirror_on_clear;

  // Failover at both slices: the home's own failover is under way, and the
  // mirror role will take the partner's Handover once it has ended. A build
  // without mirroring reads neither.
  /* verilator lint_off UNUSEDSIGNAL */
  wire mout_min_failover_busy;
  wire min_mout_failover_yield;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  wire ras_failover_start;
  /* verilator lint_on UNUSEDSIGNAL */

  // Mirror data pool read port, unused in a build without mirroring
  /* verilator lint_off UNUSEDSIGNAL */
  wire min_mem_pool_rd_ready;
  wire [DATA_W-1:0] min_mem_pool_rd_data;
  wire min_mem_pool_rd_poison;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (MIRROR_BUILT != 0) begin : g_mirror
      // W-data reads go to the pool or the data buffer by their pool flag.
      // Read data follows the accept by one cycle, so its select is registered.
      reg pool_rd_q;

      always @(posedge clk or negedge core_rst_n) begin
        if (!core_rst_n) begin
          pool_rd_q <= 1'b0;
        end else begin
          pool_rd_q <= mem_dbuf_rd_pool;
        end
      end

      assign dbuf_mem_rd_ready  = mem_dbuf_rd_pool ? min_mem_pool_rd_ready : dbuf_home_rd_ready;
      assign dbuf_mem_rd_data   = pool_rd_q ? min_mem_pool_rd_data : dbuf_home_rd_data;
      assign dbuf_mem_rd_poison = pool_rd_q ? min_mem_pool_rd_poison : dbuf_home_rd_poison;

      sch_mout u_mout (
          .clk(clk),
          .rst_n(core_rst_n),
          .strap_slice_id(strap_slice_id_q),
          .strap_partner_id(strap_partner_id_q),
          .ras_mirror_on(ras_mirror_on),
          .ras_fill_en(ras_fill_en),
          .ras_mirror_abort(ras_mirror_abort),
          .ras_mirror_timeout(ras_mirror_timeout),
          .ras_failover_start(ras_failover_start),
          .min_promoted(min_ras_promoted),
          .min_mout_failover_yield(min_mout_failover_yield),
          .fo_recall_done(fo_recall_done),
          .mout_min_failover_busy(mout_min_failover_busy),
          .mout_ras_mirror_active(mout_ras_mirror_active),
          .mout_ras_mirror_draining(mout_ras_mirror_draining),
          .mout_ras_mirror_timeout(mout_ras_mirror_timeout),
          .mout_ras_mirror_off_done(mout_ras_mirror_off_done),
          .mout_fo_draining(mout_fo_draining),
          .mout_fo_handed_over(mout_fo_handed_over),
          .mout_ras_failover_done(mout_ras_failover_done),
          .mout_ras_failover_refused(mout_ras_failover_refused),
          .mout_ras_mirror_on_clear(mout_ras_mirror_on_clear),
          .pipe_mout_rec_valid_s4(pipe_mout_rec_valid_s4),
          .pipe_mout_rec_s4(pipe_mout_rec_s4),
          .mout_pipe_room(mout_pipe_room),
          .mout_pipe_mirrored(mout_pipe_mirrored),
          .mout_pipe_fill_en(mout_pipe_fill_en),
          .mout_early_ok(mout_early_ok),
          .trk_mout_rec_valid(trk_mout_rec_valid),
          .trk_mout_rec(trk_mout_rec),
          .mout_trk_rec_ready(mout_trk_rec_ready),
          .trk_mout_rec_owed(trk_mout_rec_owed),
          .mout_retire_valid(mout_retire_valid),
          .mout_retire_xid(mout_retire_xid),
          .mout_abort(mout_abort),
          .mout_fill_sent_valid(mout_fill_sent_valid),
          .mout_fill_sent_xid(mout_fill_sent_xid),
          .mout_fill_wait_end(mout_fill_wait_end),
          .ing_mout_rsp_valid(ing_mout_rsp_valid),
          .ing_mout_rsp_flit(ing_mout_rsp_flit),
          .mout_egr_snp_valid(mout_egr_snp_valid),
          .mout_egr_snp_flit(mout_egr_snp_flit),
          .egr_mout_snp_ready(egr_mout_snp_ready),
          .mout_ras_err_valid(mout_ras_err_valid),
          .mout_ras_err_event(mout_ras_err_event)
      );

      sch_min #(
          .SF_SETS(SF_SETS)
      ) u_min (
          .clk(clk),
          .rst_n(core_rst_n),
          .strap_slice_id(strap_slice_id_q),
          .strap_partner_id(strap_partner_id_q),
          .mout_min_failover_busy(mout_min_failover_busy),
          .min_mout_failover_yield(min_mout_failover_yield),
          .ing_min_snp_valid(ing_min_snp_valid),
          .ing_min_snp_flit(ing_min_snp_flit),
          .min_ing_snp_ready(min_ing_snp_ready),
          .ing_min_dat_valid(ing_min_dat_valid),
          .ing_min_dat_flit(ing_min_dat_flit),
          .min_ing_dat_ready(min_ing_dat_ready),
          .min_egr_rsp_valid(min_egr_rsp_valid),
          .min_egr_rsp_flit(min_egr_rsp_flit),
          .egr_min_rsp_ready(egr_min_rsp_ready),
          .min_egr_dat_valid(min_egr_dat_valid),
          .min_egr_dat_flit(min_egr_dat_flit),
          .egr_min_dat_ready(egr_min_dat_ready),
          .min_mem_rd_valid(min_mem_rd_valid),
          .mem_min_rd_ready(mem_min_rd_ready),
          .min_mem_rd_line_addr(min_mem_rd_line_addr),
          .min_mem_rd_mirror(min_mem_rd_mirror),
          .min_mem_rd_buf(min_mem_rd_buf),
          .min_mem_rd_tag(min_mem_rd_tag),
          .min_mem_rd_class(min_mem_rd_class),
          .mem_min_rd_done(mem_min_rd_done),
          .mem_min_rd_tag(mem_min_rd_tag),
          .mem_min_rd_buf(mem_min_rd_buf),
          .mem_min_rd_poisoned(mem_min_rd_poisoned),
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
          .mem_min_wr_done(mem_min_wr_done),
          .mem_min_wr_tag(mem_min_wr_tag),
          .mem_min_wr_error(mem_min_wr_error),
          .mem_min_free(mem_min_free),
          .mem_min_pool_wr_valid(mem_dbuf_wr_valid && mem_dbuf_wr_pool),
          .mem_min_pool_wr_line(mem_dbuf_wr_line),
          .mem_min_pool_wr_beat(mem_dbuf_wr_beat),
          .mem_min_pool_wr_data(mem_dbuf_wr_data),
          .mem_min_pool_wr_poison(mem_dbuf_wr_poison),
          .mem_min_pool_rd_valid(mem_dbuf_rd_valid && mem_dbuf_rd_pool),
          .mem_min_pool_rd_line(mem_dbuf_rd_line),
          .mem_min_pool_rd_beat(mem_dbuf_rd_beat),
          .min_mem_pool_rd_ready(min_mem_pool_rd_ready),
          .min_mem_pool_rd_data(min_mem_pool_rd_data),
          .min_mem_pool_rd_poison(min_mem_pool_rd_poison),
          .min_init_done(min_init_done),
          .min_ras_err_valid(min_ras_err_valid),
          .min_ras_err_event(min_ras_err_event),
          .min_ras_promoted(min_ras_promoted)
      );
      assign mem_partner_id = strap_partner_id_q;
    end else begin : g_no_mirror
      assign dbuf_mem_rd_ready = dbuf_home_rd_ready;
      assign dbuf_mem_rd_data = dbuf_home_rd_data;
      assign dbuf_mem_rd_poison = dbuf_home_rd_poison;
      assign mout_ras_mirror_active = 1'b0;
      assign mout_ras_mirror_draining = 1'b0;
      assign mout_ras_mirror_timeout = 1'b0;
      assign mout_ras_mirror_off_done = 1'b0;
      assign mout_fo_draining = 1'b0;
      assign mout_fo_handed_over = 1'b0;
      assign mout_ras_failover_done = 1'b0;
      assign mout_ras_failover_refused = 1'b0;
      assign mout_ras_mirror_on_clear = 1'b0;
      assign mout_min_failover_busy = 1'b0;
      assign min_mout_failover_yield = 1'b0;
      assign mout_pipe_room = 1'b0;
      assign mout_pipe_mirrored = 1'b0;
      assign mout_pipe_fill_en = 1'b0;
      assign mout_trk_rec_ready = 1'b0;
      assign mout_retire_valid = 1'b0;
      assign mout_retire_xid = {XID_W{1'b0}};
      assign mout_abort = 1'b0;
      assign mout_fill_sent_valid = 1'b0;
      assign mout_fill_sent_xid = {XID_W{1'b0}};
      assign mout_fill_wait_end = 1'b0;
      assign mout_early_ok = 1'b0;
      assign mout_egr_snp_valid = 1'b0;
      assign mout_egr_snp_flit = {SNP_W{1'b0}};
      assign mout_ras_err_valid = 1'b0;
      assign mout_ras_err_event = {ERR_EVENT_W{1'b0}};
      assign min_mem_pool_rd_ready = 1'b0;
      assign min_mem_pool_rd_data = {DATA_W{1'b0}};
      assign min_mem_pool_rd_poison = 1'b0;
      assign min_init_done = 1'b1;
      assign min_ing_snp_ready = 1'b0;
      assign min_ing_dat_ready = 1'b0;
      assign min_egr_rsp_valid = 1'b0;
      assign min_egr_rsp_flit = {RSP_W{1'b0}};
      assign min_egr_dat_valid = 1'b0;
      assign min_egr_dat_flit = {DAT_W{1'b0}};
      assign min_mem_rd_valid = 1'b0;
      assign min_mem_rd_line_addr = {LINE_ADDR_W{1'b0}};
      assign min_mem_rd_mirror = 1'b0;
      assign min_mem_rd_buf = {DBUF_W{1'b0}};
      assign min_mem_rd_tag = {MEM_TAG_W{1'b0}};
      assign min_mem_rd_class = {MEM_CLASS_W{1'b0}};
      assign min_mem_wr_valid = 1'b0;
      assign min_mem_wr_line_addr = {LINE_ADDR_W{1'b0}};
      assign min_mem_wr_mirror = 1'b0;
      assign min_mem_wr_buf = {DBUF_W{1'b0}};
      assign min_mem_wr_tag = {MEM_TAG_W{1'b0}};
      assign min_mem_wr_class = {MEM_CLASS_W{1'b0}};
      assign min_mem_wr_strb = {MASK_W{1'b0}};
      assign min_mem_wr_poison = 1'b0;
      assign min_mem_wr_free = 1'b0;
      assign min_ras_err_valid = 1'b0;
      assign min_ras_err_event = {ERR_EVENT_W{1'b0}};
      assign min_ras_promoted = 1'b0;
      assign mem_partner_id = {SLICE_W{1'b0}};
    end
  endgenerate

  // Registers and error collection
  wire [ERR_SRCS-1:0] ras_err_valid;
  wire [ERR_SRCS*ERR_EVENT_W-1:0] ras_err_event;

  assign ras_err_valid = {
    min_ras_err_valid,
    1'b0,
    mem_ras_err_valid,
    mout_ras_err_valid,
    trk_ras_err_valid,
    sf_ras_err_valid,
    pipe_ras_err_valid,
    ing_ras_err_valid
  };
  assign ras_err_event = {
    min_ras_err_event,
    {ERR_EVENT_W{1'b0}},
    mem_ras_err_event,
    mout_ras_err_event,
    trk_ras_err_event,
    sf_ras_err_event,
    pipe_ras_err_event,
    ing_ras_err_event
  };

  sch_ras #(
      .MIRROR_EN(MIRROR_BUILT),
      .AMO_EN(AMO_BUILT),
      .DCT_EN(DCT_BUILT),
      .SF_SETS(SF_SETS)
  ) u_ras (
      .clk(clk),
      .rst_n(core_rst_n),
      .strap_slice_id(strap_slice_id_q),
      .strap_partner_id(strap_partner_id_q),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .ras_err_valid_in(ras_err_valid),
      .ras_err_event_in(ras_err_event),
      .sf_ras_init_done(init_done),
      .mout_ras_mirror_active(mout_ras_mirror_active),
      .mout_ras_mirror_draining(mout_ras_mirror_draining),
      .mout_ras_failover_draining(mout_fo_draining),
      .mout_ras_handed_over(mout_fo_handed_over),
      .min_ras_promoted(min_ras_promoted),
      .trk_ras_open_trackers(trk_ras_open_trackers),
      .mout_ras_mirror_timeout(mout_ras_mirror_timeout),
      .mout_ras_failover_done(mout_ras_failover_done),
      .mout_ras_failover_refused(mout_ras_failover_refused),
      .mout_ras_mirror_off_done(mout_ras_mirror_off_done),
      .mout_ras_mirror_on_clear(mout_ras_mirror_on_clear),
      .sf_ras_inject_done(sf_ras_inject_done),
      .ras_mirror_on(ras_mirror_on),
      .ras_fill_en(ras_fill_en),
      .ras_failover_start(ras_failover_start),
      .ras_mirror_abort(ras_mirror_abort),
      .ras_nearby_mask(ras_nearby_mask),
      .ras_progress_timeout(ras_progress_timeout),
      .ras_rsv_timeout(ras_rsv_timeout),
      .ras_starve_bound(ras_starve_bound),
      .ras_mirror_timeout(ras_mirror_timeout),
      .ras_ecc_inject_arm(ras_ecc_inject_arm),
      .ras_ecc_inject_double(ras_ecc_inject_double),
      .ras_ecc_inject_bit_a(ras_ecc_inject_bit_a),
      .ras_ecc_inject_bit_b(ras_ecc_inject_bit_b)
  );

endmodule
