// Directed testbench for sch_ingress

module tb_sch_ingress;
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_regs.vh"

  localparam int SLICE = 5;
  localparam int PARTNER = 6;
  localparam int OWN_NODE = 32 + SLICE;
  localparam int PARTNER_NODE = 32 + PARTNER;
  localparam int WATCHDOG_CYCLES = 20000;

  typedef logic [REQ_W-1:0] req_t;
  typedef logic [SNP_W-1:0] snp_t;
  typedef logic [RSP_W-1:0] rsp_t;
  typedef logic [DAT_W-1:0] dat_t;
  typedef logic [ERR_EVENT_W-1:0] err_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  string test_name;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT with every option, and a second one built without mirroring or atomics
  logic sf_init_done;
  logic req_in_valid, snp_in_valid, rsp_in_valid, dat_in_valid;
  req_t req_in_flit;
  snp_t snp_in_flit;
  rsp_t rsp_in_flit;
  dat_t dat_in_flit;
  logic req_in_credit, snp_in_credit, rsp_in_credit, dat_in_credit;
  logic ing_pipe_req_valid, pipe_ing_req_ready;
  req_t ing_pipe_req_flit;
  logic pipe_ing_retry_valid;
  logic [AGENT_W-1:0] pipe_ing_retry_agent;
  logic [  TXN_W-1:0] pipe_ing_retry_txn;
  logic [ ADDR_W-1:0] pipe_ing_retry_addr;
  logic ing_trk_rsv_valid, trk_ing_rsv_ready;
  logic [AGENT_W-1:0] ing_trk_rsv_agent;
  logic [  TXN_W-1:0] ing_trk_rsv_txn;
  logic [ ADDR_W-1:0] ing_trk_rsv_addr;
  logic [  TRK_W-1:0] trk_ing_rsv_trk;
  logic ing_trk_rsv_replay;
  logic ing_trk_rsv_release;
  logic [TRK_W-1:0] ing_trk_rsv_release_trk;
  logic fo_draining = 1'b0;
  logic fo_handed_over = 1'b0;
  logic min_promoted = 1'b0;
  logic trk_ing_rsv_live;
  logic [AGENT_W-1:0] trk_ing_rsv_live_agent;
  logic [  TXN_W-1:0] trk_ing_rsv_live_txn;
  logic pipe_ing_credit_ok = 1'b1;
  logic pipe_ing_park_spare = 1'b1;
  logic ing_egr_rsp_valid, egr_ing_rsp_ready, ing_egr_rsp_final;
  rsp_t ing_egr_rsp_flit;
  logic close_rsp_valid = 1'b0;
  logic close_dat_valid = 1'b0;
  logic [AGENT_W-1:0] close_rsp_agent = '0;
  logic [AGENT_W-1:0] close_dat_agent = '0;
  logic ing_trk_rsp_valid, ing_mout_rsp_valid;
  rsp_t ing_trk_rsp_flit, ing_mout_rsp_flit;
  logic ing_rsp_wb_open;
  logic ing_wb_valid;
  logic [AGENT_W-1:0] ing_wb_src;
  logic [XID_W-1:0] ing_wb_xid;
  logic ing_min_snp_valid, min_ing_snp_ready;
  snp_t ing_min_snp_flit;
  logic [XID_W-1:0] ing_trk_xid;
  logic [AGENT_W-1:0] ing_trk_src;
  logic [DAT_OPC_W-1:0] ing_trk_opcode;
  logic ing_trk_beat;
  logic [DBUF_W-1:0] trk_ing_buf;
  logic trk_ing_buf_ok;
  logic [MASK_W-1:0] trk_ing_mask;
  logic ing_dbuf_wr_valid, ing_dbuf_wr_beat, ing_dbuf_wr_merge, ing_dbuf_wr_poison;
  logic [DBUF_W-1:0] ing_dbuf_wr_line;
  logic [DATA_W-1:0] ing_dbuf_wr_data;
  logic [BEAT_BYTES-1:0] ing_dbuf_wr_be;
  logic dbuf_ing_wr_ready;
  logic ing_trk_dat_valid;
  dat_t ing_trk_dat_flit;
  logic dbuf_ing_avail, ing_dbuf_want, ing_dbuf_alloc;
  logic [DBUF_W-1:0] dbuf_ing_line;
  logic ing_pipe_vic_valid, ing_pipe_vic_has_data, pipe_ing_vic_ready;
  dat_t ing_pipe_vic_flit;
  logic [DBUF_W-1:0] ing_pipe_vic_buf;
  logic ing_min_dat_valid, min_ing_dat_ready;
  dat_t ing_min_dat_flit;
  logic ing_ras_err_valid;
  err_t ing_ras_err_event;

  sch_ingress #(
      .MIRROR_EN(1),
      .AMO_EN(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_id(SLICE[SLICE_W-1:0]),
      .strap_partner_id(PARTNER[SLICE_W-1:0]),
      .sf_init_done(sf_init_done),
      .fo_draining(fo_draining),
      .fo_handed_over(fo_handed_over),
      .min_promoted(min_promoted),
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
      .trk_ing_rsv_live(trk_ing_rsv_live),
      .trk_ing_rsv_live_agent(trk_ing_rsv_live_agent),
      .trk_ing_rsv_live_txn(trk_ing_rsv_live_txn),
      .pipe_ing_credit_ok(pipe_ing_credit_ok),
      .pipe_ing_park_spare(pipe_ing_park_spare),
      .ing_egr_rsp_valid(ing_egr_rsp_valid),
      .ing_egr_rsp_flit(ing_egr_rsp_flit),
      .ing_egr_rsp_final(ing_egr_rsp_final),
      .egr_ing_rsp_ready(egr_ing_rsp_ready),
      .egr_ing_close_rsp_valid(close_rsp_valid),
      .egr_ing_close_rsp_agent(close_rsp_agent),
      .egr_ing_close_dat_valid(close_dat_valid),
      .egr_ing_close_dat_agent(close_dat_agent),
      .egr_ing_close_snp_valid(1'b0),
      .egr_ing_close_snp_agent({AGENT_W{1'b0}}),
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

  // The reduced build sees only REQ and SNP traffic in its own test
  logic off_req_in_valid, off_snp_in_valid, off_rsp_in_valid;
  req_t off_req_in_flit;
  snp_t off_snp_in_flit;
  rsp_t off_rsp_in_flit;
  logic off_req_in_credit, off_snp_in_credit, off_rsp_in_credit;
  logic off_rsp_valid;
  rsp_t off_rsp_flit;
  logic off_err_valid;
  err_t off_err_event;
  logic off_req_valid;

  sch_ingress #(
      .MIRROR_EN(0),
      .AMO_EN(0)
  ) dut_off (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_id(SLICE[SLICE_W-1:0]),
      .strap_partner_id(PARTNER[SLICE_W-1:0]),
      .sf_init_done(sf_init_done),
      .fo_draining(1'b0),
      .fo_handed_over(1'b0),
      .min_promoted(1'b0),
      .req_in_valid(off_req_in_valid),
      .req_in_flit(off_req_in_flit),
      .req_in_credit(off_req_in_credit),
      .snp_in_valid(off_snp_in_valid),
      .snp_in_flit(off_snp_in_flit),
      .snp_in_credit(off_snp_in_credit),
      .rsp_in_valid(off_rsp_in_valid),
      .rsp_in_flit(off_rsp_in_flit),
      .rsp_in_credit(off_rsp_in_credit),
      .dat_in_valid(1'b0),
      .dat_in_flit({DAT_W{1'b0}}),
      .dat_in_credit(),
      .ing_pipe_req_valid(off_req_valid),
      .ing_pipe_req_flit(),
      .pipe_ing_req_ready(1'b1),
      .pipe_ing_retry_valid(1'b0),
      .pipe_ing_retry_agent({AGENT_W{1'b0}}),
      .pipe_ing_retry_txn({TXN_W{1'b0}}),
      .pipe_ing_retry_addr({ADDR_W{1'b0}}),
      .ing_trk_rsv_valid(),
      .ing_trk_rsv_agent(),
      .ing_trk_rsv_txn(),
      .ing_trk_rsv_addr(),
      .ing_trk_rsv_replay(),
      .ing_trk_rsv_release(),
      .ing_trk_rsv_release_trk(),
      .trk_ing_rsv_ready(1'b0),
      .trk_ing_rsv_trk({TRK_W{1'b0}}),
      .trk_ing_rsv_live(1'b0),
      .trk_ing_rsv_live_agent({AGENT_W{1'b0}}),
      .trk_ing_rsv_live_txn({TXN_W{1'b0}}),
      .pipe_ing_credit_ok(1'b1),
      .pipe_ing_park_spare(1'b1),
      .ing_egr_rsp_valid(off_rsp_valid),
      .ing_egr_rsp_flit(off_rsp_flit),
      .ing_egr_rsp_final(),
      .egr_ing_rsp_ready(1'b1),
      .egr_ing_close_rsp_valid(1'b0),
      .egr_ing_close_rsp_agent({AGENT_W{1'b0}}),
      .egr_ing_close_dat_valid(1'b0),
      .egr_ing_close_dat_agent({AGENT_W{1'b0}}),
      .egr_ing_close_snp_valid(1'b0),
      .egr_ing_close_snp_agent({AGENT_W{1'b0}}),
      .ing_trk_rsp_valid(),
      .ing_trk_rsp_flit(),
      .ing_rsp_wb_open(),
      .ing_wb_valid(),
      .ing_wb_src(),
      .ing_wb_xid(),
      .ing_mout_rsp_valid(),
      .ing_mout_rsp_flit(),
      .ing_min_snp_valid(),
      .ing_min_snp_flit(),
      .min_ing_snp_ready(1'b1),
      .ing_trk_xid(),
      .ing_trk_src(),
      .ing_trk_opcode(),
      .ing_trk_beat(),
      .trk_ing_buf({DBUF_W{1'b0}}),
      .trk_ing_buf_ok(1'b0),
      .trk_ing_mask({MASK_W{1'b0}}),
      .ing_dbuf_wr_valid(),
      .ing_dbuf_wr_line(),
      .ing_dbuf_wr_beat(),
      .ing_dbuf_wr_data(),
      .ing_dbuf_wr_be(),
      .ing_dbuf_wr_merge(),
      .ing_dbuf_wr_poison(),
      .dbuf_ing_wr_ready(1'b1),
      .ing_trk_dat_valid(),
      .ing_trk_dat_flit(),
      .dbuf_ing_avail(1'b0),
      .ing_dbuf_want(),
      .ing_dbuf_alloc(),
      .dbuf_ing_line({DBUF_W{1'b0}}),
      .ing_pipe_vic_valid(),
      .ing_pipe_vic_flit(),
      .ing_pipe_vic_buf(),
      .ing_pipe_vic_has_data(),
      .pipe_ing_vic_ready(1'b1),
      .ing_min_dat_valid(),
      .ing_min_dat_flit(),
      .min_ing_dat_ready(1'b1),
      .ing_ras_err_valid(off_err_valid),
      .ing_ras_err_event(off_err_event)
  );

  // ---------------------------------------------------------------------
  // Reference: slice hash and message builders, from the specification

  function automatic logic [3:0] hash_of(logic [ADDR_W-1:0] addr);
    logic [47:0] line;
    logic [ 3:0] h;
    line = {2'b00, addr[51:6]};
    h = 4'd0;
    for (int g = 0; g < 12; g++) h ^= line[g*4+:4];
    return h;
  endfunction

  // A random line address whose hash names the given slice
  function automatic logic [ADDR_W-1:0] line_for(int slice);
    logic [ADDR_W-1:0] addr;
    addr = {$urandom(), $urandom()};
    addr[5:0] = 6'd0;
    addr[9:6] = addr[9:6] ^ hash_of(addr) ^ slice[3:0];
    return addr;
  endfunction

  function automatic req_t make_req(int opc, int src, int txn, logic [ADDR_W-1:0] addr);
    req_t f;
    f = '0;
    f[REQ_OPC_LSB+:4] = opc[3:0];
    f[REQ_SRC_LSB+:6] = src[5:0];
    f[REQ_TGT_LSB+:6] = OWN_NODE[5:0];
    f[REQ_TXN_LSB+:8] = txn[7:0];
    f[REQ_ADDR_LSB+:52] = addr;
    return f;
  endfunction

  function automatic rsp_t make_rsp(int opc, int src, int xid, logic [ADDR_W-1:0] addr);
    rsp_t f;
    f = '0;
    f[RSP_OPC_LSB+:5] = opc[4:0];
    f[RSP_SRC_LSB+:6] = src[5:0];
    f[RSP_TGT_LSB+:6] = OWN_NODE[5:0];
    f[RSP_XID_LSB+:7] = xid[6:0];
    f[RSP_ADDR_LSB+:52] = addr;
    return f;
  endfunction

  function automatic snp_t make_rec(int opc, int src, logic [ADDR_W-1:0] addr);
    snp_t f;
    f = '0;
    f[SNP_OPC_LSB+:5] = opc[4:0];
    f[SNP_SRC_LSB+:6] = src[5:0];
    f[SNP_TGT_LSB+:6] = OWN_NODE[5:0];
    f[SNP_ADDR_LSB+:52] = addr;
    return f;
  endfunction

  function automatic dat_t make_dat(int opc, int src, int xid, logic [ADDR_W-1:0] addr, int beat,
                                    bit hdr_only, bit poison, logic [DATA_W-1:0] data);
    dat_t f;
    f = '0;
    f[DAT_OPC_LSB+:5] = opc[4:0];
    f[DAT_SRC_LSB+:6] = src[5:0];
    f[DAT_TGT_LSB+:6] = OWN_NODE[5:0];
    f[DAT_XID_LSB+:7] = xid[6:0];
    f[DAT_ADDR_LSB+:52] = addr;
    f[DAT_BEAT_LSB] = beat[0];
    f[DAT_HDR_ONLY_LSB] = hdr_only;
    f[DAT_STATE_LSB+:2] = hdr_only ? GRANT_E : GRANT_M;
    f[DAT_POISON_LSB] = poison;
    f[DAT_DATA_LSB+:DATA_W] = hdr_only ? '0 : data;
    return f;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] d;
    for (int w = 0; w < DATA_W / 32; w++) d[w*32+:32] = $urandom();
    return d;
  endfunction

  // ---------------------------------------------------------------------
  // Failure and watchdog

  task automatic fail(string reason);
    $display("TEST FAILED %s: %s", test_name, reason);
    $fatal(1, "test failed");
  endtask

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) fail("cycle watchdog expired");
  end

  // ---------------------------------------------------------------------
  // Fabric senders with credit counters

  int req_credits, snp_credits, rsp_credits, dat_credits;
  int req_credit_pulses, snp_credit_pulses, rsp_credit_pulses, dat_credit_pulses;
  always @(posedge clk) begin
    if (req_in_credit) begin
      req_credits++;
      req_credit_pulses++;
    end
    if (snp_in_credit) begin
      snp_credits++;
      snp_credit_pulses++;
    end
    if (rsp_in_credit) begin
      rsp_credits++;
      rsp_credit_pulses++;
    end
    if (dat_in_credit) begin
      dat_credits++;
      dat_credit_pulses++;
    end
  end

  task automatic send_req(req_t f);
    while (req_credits == 0) @(negedge clk);
    req_credits--;
    req_in_flit  = f;
    req_in_valid = 1'b1;
    @(negedge clk);
    req_in_valid = 1'b0;
  endtask

  task automatic send_snp(snp_t f);
    while (snp_credits == 0) @(negedge clk);
    snp_credits--;
    snp_in_flit  = f;
    snp_in_valid = 1'b1;
    @(negedge clk);
    snp_in_valid = 1'b0;
  endtask

  task automatic send_rsp(rsp_t f);
    while (rsp_credits == 0) @(negedge clk);
    rsp_credits--;
    rsp_in_flit  = f;
    rsp_in_valid = 1'b1;
    @(negedge clk);
    rsp_in_valid = 1'b0;
  endtask

  task automatic send_dat(dat_t f);
    while (dat_credits == 0) @(negedge clk);
    dat_credits--;
    dat_in_flit  = f;
    dat_in_valid = 1'b1;
    @(negedge clk);
    dat_in_valid = 1'b0;
  endtask

  // The reduced build holds eight credits per channel after reset
  task automatic send_off_req(req_t f);
    off_req_in_flit  = f;
    off_req_in_valid = 1'b1;
    @(negedge clk);
    off_req_in_valid = 1'b0;
  endtask

  task automatic send_off_snp(snp_t f);
    off_snp_in_flit  = f;
    off_snp_in_valid = 1'b1;
    @(negedge clk);
    off_snp_in_valid = 1'b0;
  endtask

  task automatic send_off_rsp(rsp_t f);
    off_rsp_in_flit  = f;
    off_rsp_in_valid = 1'b1;
    @(negedge clk);
    off_rsp_in_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // Consumers: random ready and captured outputs

  int ready_percent = 100;
  bit pipe_stall = 1'b0;
  bit egr_stall = 1'b0;
  logic rsv_coin = 1'b0;
  int rsv_percent = 0;
  int rsv_budget = -1;
  int next_trk = 0;
  logic [DBUF_W-1:0] next_line = 6'd17;

  always @(negedge clk) begin
    pipe_ing_req_ready <= !pipe_stall && ($urandom_range(99) < ready_percent);
    egr_ing_rsp_ready <= !egr_stall && ($urandom_range(99) < ready_percent);
    min_ing_snp_ready <= ($urandom_range(99) < ready_percent);
    min_ing_dat_ready <= ($urandom_range(99) < ready_percent);
    dbuf_ing_wr_ready <= ($urandom_range(99) < ready_percent);
    pipe_ing_vic_ready <= ($urandom_range(99) < ready_percent);
    rsv_coin <= ($urandom_range(99) < rsv_percent);
  end

  // The reservation answer follows the offer of the same cycle
  assign trk_ing_rsv_ready = ing_trk_rsv_valid && rsv_coin && (rsv_budget != 0);

  assign trk_ing_rsv_trk   = next_trk[TRK_W-1:0];

  // Live reservations as the tracker pool keeps them, looked up by the header offered to S0. A
  // reservation ends when its header is taken, which stands for its S4 outcome.
  logic live_valid[TRACKERS];
  logic [AGENT_W-1:0] live_agent[TRACKERS];
  logic [TXN_W-1:0] live_txn[TRACKERS];
  wire [TRK_W-1:0] live_index = ing_pipe_req_flit[REQ_RSV_TRK_LSB+:TRK_W];
  assign trk_ing_rsv_live = live_valid[live_index];
  assign trk_ing_rsv_live_agent = live_agent[live_index];
  assign trk_ing_rsv_live_txn = live_txn[live_index];

  // Tracker lookup of a data buffer line by id, and for ids so marked by sender and opcode too
  logic [DBUF_W-1:0] trk_buf_table[XIDS];
  logic trk_ok_table[XIDS];
  logic [MASK_W-1:0] trk_mask_table[XIDS];
  logic trk_src_check[XIDS];
  logic [AGENT_W-1:0] trk_src_table[XIDS];
  logic [DAT_OPC_W-1:0] trk_opc_table[XIDS];
  always @(*) begin
    if (ing_trk_xid < XIDS) begin
      trk_ing_buf = trk_buf_table[ing_trk_xid];
      trk_ing_buf_ok = trk_ok_table[ing_trk_xid] && (!trk_src_check[ing_trk_xid] ||
          (ing_trk_src == trk_src_table[ing_trk_xid] && ing_trk_opcode == trk_opc_table[ing_trk_xid]));
      trk_ing_mask = trk_mask_table[ing_trk_xid];
    end else begin
      trk_ing_buf = '0;
      trk_ing_buf_ok = 1'b0;
      trk_ing_mask = '0;
    end
  end

  assign dbuf_ing_line = next_line;

  req_t pipe_q[$];
  rsp_t rsp_q[$];
  bit rsp_final_q[$];
  err_t err_q[$];
  rsp_t trk_rsp_q[$];
  rsp_t mout_rsp_q[$];
  snp_t min_snp_q[$];
  dat_t min_dat_q[$];
  dat_t trk_dat_q[$];
  int trk_dat_cycle_q[$];
  typedef struct packed {
    logic [DBUF_W-1:0] line;
    logic beat;
    logic [DATA_W-1:0] data;
    logic [BEAT_BYTES-1:0] be;
    logic merge;
    logic poison;
  } wr_t;
  wr_t wr_q[$];
  int wr_cycle_q[$];
  typedef struct packed {
    dat_t flit;
    logic [DBUF_W-1:0] buf_line;
    logic has_data;
  } vic_t;
  vic_t vic_q[$];
  int vic_cycle_q[$];
  typedef struct packed {
    logic [AGENT_W-1:0] agent;
    logic [TXN_W-1:0]   txn;
    logic [ADDR_W-1:0]  addr;
    logic [TRK_W-1:0]   trk;
    logic               replay;
  } rsv_t;
  rsv_t rsv_q[$];
  int release_q[$];
  int alloc_count = 0;
  rsp_t off_rsp_q[$];
  err_t off_err_q[$];
  int off_req_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ing_pipe_req_valid && pipe_ing_req_ready) begin
        pipe_q.push_back(ing_pipe_req_flit);
        if (ing_pipe_req_flit[REQ_RESEND_LSB] && live_valid[live_index]
            && live_agent[live_index] == ing_pipe_req_flit[REQ_SRC_LSB+:AGENT_W]
            && live_txn[live_index] == ing_pipe_req_flit[REQ_TXN_LSB+:TXN_W])
          live_valid[live_index] <= 1'b0;
      end
      if (ing_egr_rsp_valid && egr_ing_rsp_ready) begin
        rsp_q.push_back(ing_egr_rsp_flit);
        rsp_final_q.push_back(ing_egr_rsp_final);
      end
      if (ing_ras_err_valid) err_q.push_back(ing_ras_err_event);
      if (ing_trk_rsp_valid) trk_rsp_q.push_back(ing_trk_rsp_flit);
      if (ing_mout_rsp_valid) mout_rsp_q.push_back(ing_mout_rsp_flit);
      if (ing_min_snp_valid && min_ing_snp_ready) min_snp_q.push_back(ing_min_snp_flit);
      if (ing_min_dat_valid && min_ing_dat_ready) min_dat_q.push_back(ing_min_dat_flit);
      if (ing_trk_dat_valid) begin
        trk_dat_q.push_back(ing_trk_dat_flit);
        trk_dat_cycle_q.push_back(cycle);
      end
      if (ing_dbuf_wr_valid && dbuf_ing_wr_ready) begin
        wr_q.push_back('{ing_dbuf_wr_line, ing_dbuf_wr_beat, ing_dbuf_wr_data, ing_dbuf_wr_be,
                       ing_dbuf_wr_merge, ing_dbuf_wr_poison});
        wr_cycle_q.push_back(cycle);
      end
      if (ing_pipe_vic_valid && pipe_ing_vic_ready) begin
        vic_q.push_back('{ing_pipe_vic_flit, ing_pipe_vic_buf, ing_pipe_vic_has_data});
        vic_cycle_q.push_back(cycle);
      end
      if (ing_trk_rsv_valid && trk_ing_rsv_ready) begin
        rsv_q.push_back('{ing_trk_rsv_agent, ing_trk_rsv_txn, ing_trk_rsv_addr, trk_ing_rsv_trk,
                          ing_trk_rsv_replay});
        live_valid[trk_ing_rsv_trk] <= 1'b1;
        live_agent[trk_ing_rsv_trk] <= ing_trk_rsv_agent;
        live_txn[trk_ing_rsv_trk] <= ing_trk_rsv_txn;
        // The pool never reserves a tracker that is still reserved
        begin
          int t = next_trk;
          for (int step = 1; step <= TRACKERS; step++) begin
            t = (next_trk + step) % TRACKERS;
            if (!live_valid[t] && t != next_trk) break;
          end
          next_trk <= t;
        end
      end
      // Ingress gives a reservation back only while it is live and no header is on it in the pipe
      if (ing_trk_rsv_release) begin
        if (!live_valid[ing_trk_rsv_release_trk])
          fail($sformatf("tracker %0d given back without a live reservation", ing_trk_rsv_release_trk));
        live_valid[ing_trk_rsv_release_trk] <= 1'b0;
        release_q.push_back(int'(ing_trk_rsv_release_trk));
      end
      if (ing_dbuf_alloc) begin
        alloc_count++;
        next_line <= next_line + 6'd1;
      end
      if (off_rsp_valid) off_rsp_q.push_back(off_rsp_flit);
      if (off_err_valid) off_err_q.push_back(off_err_event);
      if (off_req_valid) off_req_count++;
    end
  end

  // Acks passed to the trackers, each with the writeback flag of its cycle
  typedef struct packed {
    rsp_t flit;
    logic wb_open;
  } ack_t;
  ack_t ack_q[$];
  int ack_cycle_q[$];

  always @(posedge clk) begin
    if (rst_n && ing_trk_rsp_valid) begin
      ack_q.push_back('{ing_trk_rsp_flit, ing_rsp_wb_open});
      ack_cycle_q.push_back(cycle);
    end
  end

  // Taken owner writebacks announced to the entries
  typedef struct packed {
    logic [AGENT_W-1:0] src;
    logic [XID_W-1:0] xid;
  } wb_event_t;
  wb_event_t wb_event_q[$];
  int wb_event_cycle_q[$];

  always @(posedge clk) begin
    if (rst_n && ing_wb_valid) begin
      wb_event_q.push_back('{ing_wb_src, ing_wb_xid});
      wb_event_cycle_q.push_back(cycle);
    end
  end

  task automatic clear_wb_events();
    wb_event_q.delete();
    wb_event_cycle_q.delete();
  endtask

  task automatic expect_wb_event(int src, int xid, string what);
    wb_event_t ev;
    if (wb_event_q.size() == 0) fail({what, ": no writeback event"});
    ev = wb_event_q.pop_front();
    void'(wb_event_cycle_q.pop_front());
    if (ev.src != src[AGENT_W-1:0] || ev.xid != xid[XID_W-1:0])
      fail($sformatf("%s: writeback event for agent %0d id %0d, expected %0d and %0d", what,
                     ev.src, ev.xid, src, xid));
  endtask

  // ---------------------------------------------------------------------
  // Checks against expected messages

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic expect_err(ref err_t q[$], input int code, logic [ADDR_W-1:0] addr, int node,
                            int id, string what);
    err_t e;
    int   waited = 0;
    while (q.size() == 0 && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (q.size() == 0) fail({what, ": no error event"});
    e = q.pop_front();
    if (e[ERR_EVENT_W-1-:ERR_CODE_W] != code[ERR_CODE_W-1:0])
      fail($sformatf("%s: error code %0d, expected %0d", what, e[ERR_EVENT_W-1-:ERR_CODE_W], code));
    if (e[ERR_ID_W+NODE_W+:ADDR_W] != addr) fail({what, ": error address"});
    if (e[ERR_ID_W+:NODE_W] != node[NODE_W-1:0])
      fail($sformatf("%s: error node %0d, expected %0d", what, e[ERR_ID_W+:NODE_W], node));
    if (e[ERR_ID_W-1:0] != id[ERR_ID_W-1:0])
      fail($sformatf("%s: error id %0d, expected %0d", what, e[ERR_ID_W-1:0], id));
  endtask

  task automatic expect_answer(ref rsp_t q[$], input int opc, int agent, int txn, int xid,
                               logic [ADDR_W-1:0] addr, int err, int node, string what);
    rsp_t f;
    rsp_t want;
    int   waited = 0;
    while (q.size() == 0 && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    if (q.size() == 0) fail({what, ": no answer on RSP"});
    f = q.pop_front();
    want = '0;
    want[RSP_OPC_LSB+:5] = opc[4:0];
    want[RSP_SRC_LSB+:6] = OWN_NODE[5:0];
    want[RSP_TGT_LSB+:6] = agent[5:0];
    want[RSP_TXN_LSB+:8] = txn[7:0];
    want[RSP_XID_LSB+:7] = xid[6:0];
    want[RSP_ADDR_LSB+:52] = addr;
    want[RSP_ERR_LSB+:3] = err[2:0];
    want[RSP_NODE_LSB+:6] = node[5:0];
    if (f !== want)
      fail($sformatf(
           "%s: answer opc %0d tgt %0d txn %0d xid %0d err %0d node %0d",
           what,
           f[RSP_OPC_LSB+:5],
           f[RSP_TGT_LSB+:6],
           f[RSP_TXN_LSB+:8],
           f[RSP_XID_LSB+:7],
           f[RSP_ERR_LSB+:3],
           f[RSP_NODE_LSB+:6]
           ));
  endtask

  task automatic expect_quiet(string what);
    if (pipe_q.size() != 0) fail({what, ": unexpected header to the pipe"});
    if (rsp_q.size() != 0) fail({what, ": unexpected answer"});
    if (err_q.size() != 0) fail({what, ": unexpected error event"});
  endtask

  // ---------------------------------------------------------------------
  // Reset and initialization

  task automatic start(bit init_done);
    req_in_valid = 1'b0;
    snp_in_valid = 1'b0;
    rsp_in_valid = 1'b0;
    dat_in_valid = 1'b0;
    off_req_in_valid = 1'b0;
    off_snp_in_valid = 1'b0;
    off_rsp_in_valid = 1'b0;
    pipe_ing_retry_valid = 1'b0;
    pipe_ing_credit_ok = 1'b1;
    fo_draining = 1'b0;
    fo_handed_over = 1'b0;
    min_promoted = 1'b0;
    pipe_ing_park_spare = 1'b1;
    pipe_ing_retry_agent = '0;
    pipe_ing_retry_txn = '0;
    pipe_ing_retry_addr = '0;
    dbuf_ing_avail = 1'b1;
    sf_init_done = 1'b0;
    for (int t = 0; t < TRACKERS; t++) live_valid[t] = 1'b0;
    for (int x = 0; x < XIDS; x++) begin
      trk_buf_table[x]  = '0;
      trk_ok_table[x]   = 1'b0;
      trk_mask_table[x] = '0;
      trk_src_check[x]  = 1'b0;
      trk_src_table[x]  = '0;
      trk_opc_table[x]  = '0;
    end
    #1 rst_n = 1'b0;
    wait_cycles(5);
    req_credits = 0;
    snp_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    req_credit_pulses = 0;
    snp_credit_pulses = 0;
    rsp_credit_pulses = 0;
    dat_credit_pulses = 0;
    rst_n = 1'b1;
    if (init_done) begin
      wait_cycles(20);
      sf_init_done = 1'b1;
      wait_cycles(12);
    end
  endtask

  // ---------------------------------------------------------------------
  // Tests

  task automatic test_credits();
    int first_rsp;
    start(1'b0);
    // The first pulse comes within two cycles of reset, then one per cycle
    wait_cycles(2);
    first_rsp = rsp_credit_pulses;
    if (first_rsp == 0) fail("no RSP credit right after reset");
    wait_cycles(RSP_IN_DEPTH - 1);
    if (rsp_credit_pulses != RSP_IN_DEPTH) fail("RSP credits not one per cycle");
    wait_cycles(30);
    if (req_credit_pulses != 0) fail("REQ credit before init done");
    if (snp_credit_pulses != 0) fail("SNP credit before init done");
    if (rsp_credit_pulses != RSP_IN_DEPTH) fail($sformatf("RSP credits %0d", rsp_credit_pulses));
    if (dat_credit_pulses != DAT_IN_DEPTH) fail($sformatf("DAT credits %0d", dat_credit_pulses));
    sf_init_done = 1'b1;
    wait_cycles(REQ_IN_DEPTH + 2);
    if (req_credit_pulses != REQ_IN_DEPTH) fail($sformatf("REQ credits %0d", req_credit_pulses));
    if (snp_credit_pulses != SNP_IN_DEPTH) fail($sformatf("SNP credits %0d", snp_credit_pulses));
    // Every freed entry returns one credit
    ready_percent = 100;
    for (int i = 0; i < 12; i++) send_req(make_req(REQ_RD_SHARED, i, i, line_for(SLICE)));
    wait_cycles(10);
    if (req_credit_pulses != REQ_IN_DEPTH + 12)
      fail($sformatf("REQ credits after traffic %0d", req_credit_pulses));
    if (pipe_q.size() != 12) fail("headers lost");
    // A second reset returns the depth again
    start(1'b1);
    if (req_credit_pulses != REQ_IN_DEPTH) fail("REQ credits after second reset");
  endtask

  task automatic test_good_req();
    req_t sent[$];
    req_t f;
    start(1'b1);
    ready_percent = 60;
    f = make_req(REQ_RD_SHARED, 1, 7, line_for(SLICE));
    sent.push_back(f);
    f = make_req(REQ_RD_OWN, 31, 8, line_for(SLICE));
    sent.push_back(f);
    f = make_req(REQ_UPGRADE, 0, 9, line_for(SLICE));
    sent.push_back(f);
    f = make_req(REQ_CLEAN_EVICT, 2, 200, line_for(SLICE));
    sent.push_back(f);
    f = make_req(REQ_RD_IO, 3, 11, line_for(SLICE));
    sent.push_back(f);
    f = make_req(REQ_WR_IO, 4, 12, line_for(SLICE));
    f[REQ_MASK_LSB+:64] = 64'h0000_ff00_0000_0001;
    sent.push_back(f);
    f = make_req(REQ_AMO, 5, 13, line_for(SLICE) | 52'h18);
    f[REQ_AMO_OP_LSB+:4] = AMO_CAS;
    f[REQ_OPA_LSB+:64] = 64'h1234;
    f[REQ_OPB_LSB+:64] = 64'h5678;
    sent.push_back(f);
    f = make_req(REQ_RD_OWN, 6, 14, line_for(SLICE));
    f[REQ_RESEND_LSB] = 1'b1;
    f[REQ_RSV_TRK_LSB+:6] = 6'd33;
    sent.push_back(f);
    foreach (sent[i]) send_req(sent[i]);
    wait_cycles(40);
    if (pipe_q.size() != sent.size())
      fail($sformatf("%0d headers reached the pipe", pipe_q.size()));
    foreach (sent[i]) if (pipe_q[i] !== sent[i]) fail($sformatf("header %0d changed", i));
    if (rsp_q.size() != 0 || err_q.size() != 0) fail("good request answered or logged");
  endtask

  task automatic check_bad(req_t f, bit answered, int err, int code, int node, string what);
    int src;
    src = int'(f[REQ_SRC_LSB+:6]);
    send_req(f);
    if (answered)
      expect_answer(rsp_q, RSP_ERR_RESP, src, int'(f[REQ_TXN_LSB+:8]), 0, f[REQ_ADDR_LSB+:52], err,
                    node, what);
    expect_err(err_q, code, f[REQ_ADDR_LSB+:52], src, int'(f[REQ_OPC_LSB+:4]), what);
    wait_cycles(6);
    expect_quiet(what);
  endtask

  task automatic test_bad_req();
    req_t f;
    logic [ADDR_W-1:0] a;
    start(1'b1);
    ready_percent = 100;
    a = line_for(SLICE);
    check_bad(make_req(REQ_RD_SHARED, 40, 1, a), 1'b0, 0, ERR_REQ_MALFORMED, 0, "source");
    check_bad(make_req(0, 3, 2, a), 1'b1, RSP_ERR_MALFORMED, ERR_REQ_MALFORMED, 0, "opcode 0");
    check_bad(make_req(9, 3, 3, a), 1'b1, RSP_ERR_MALFORMED, ERR_REQ_MALFORMED, 0, "opcode 9");
    f = make_req(REQ_RD_SHARED, 3, 4, a);
    f[REQ_MASK_LSB] = 1'b1;
    check_bad(f, 1'b1, RSP_ERR_MALFORMED, ERR_REQ_MALFORMED, 0, "mask on a read");
    f = make_req(REQ_RD_OWN, 3, 5, a);
    f[REQ_RSV_TRK_LSB+:6] = 6'd9;
    check_bad(f, 1'b1, RSP_ERR_MALFORMED, ERR_REQ_MALFORMED, 0, "tracker without resend");
    f = make_req(REQ_AMO, 3, 6, a);
    f[REQ_OPB_LSB+:64] = 64'd1;
    check_bad(f, 1'b1, RSP_ERR_MALFORMED, ERR_REQ_MALFORMED, 0, "operand B on ADD");
    f = make_req(REQ_RD_SHARED, 3, 7, a);
    f[REQ_TGT_LSB+:6] = 6'd33;
    check_bad(f, 1'b1, RSP_ERR_MALFORMED, ERR_REQ_MALFORMED, 0, "target");
    check_bad(make_req(REQ_RD_SHARED, 3, 8, a | 52'h8), 1'b1, RSP_ERR_MALFORMED, ERR_REQ_MALFORMED,
              0, "line alignment");
    check_bad(make_req(REQ_AMO, 3, 9, a | 52'h4), 1'b1, RSP_ERR_MALFORMED, ERR_REQ_MALFORMED, 0,
              "word alignment");
    f = make_req(REQ_AMO, 3, 10, a);
    f[REQ_AMO_OP_LSB+:4] = 4'd10;
    check_bad(f, 1'b1, RSP_ERR_MALFORMED, ERR_REQ_MALFORMED, 0, "AMO operation");
    check_bad(make_req(REQ_WR_IO, 3, 11, a), 1'b1, RSP_ERR_MALFORMED, ERR_REQ_MALFORMED, 0,
              "empty WrIO mask");
    a = line_for(9);
    check_bad(make_req(REQ_RD_OWN, 3, 12, a), 1'b1, RSP_ERR_WRONG_HOME, ERR_REQ_WRONG_SLICE, 32 + 9,
              "wrong home");
    check_bad(make_req(REQ_CLEAN_EVICT, 3, 13, a), 1'b0, 0, ERR_REQ_WRONG_SLICE, 0,
              "CleanEvict to the wrong home");
    // Earlier checks decide: a bad target on a foreign address is malformed
    f = make_req(REQ_RD_SHARED, 3, 14, a);
    f[REQ_TGT_LSB+:6] = 6'd40;
    check_bad(f, 1'b1, RSP_ERR_MALFORMED, ERR_REQ_MALFORMED, 0, "check order");
    // A bad request does not hold back a good one behind it
    send_req(make_req(REQ_RD_SHARED, 40, 1, a));
    send_req(make_req(REQ_RD_SHARED, 2, 15, line_for(SLICE)));
    wait_cycles(10);
    if (pipe_q.size() != 1) fail("good request after a bad one");
    void'(pipe_q.pop_front());
    void'(err_q.pop_front());
  endtask

  task automatic test_disabled();
    req_t f;
    logic [ADDR_W-1:0] a;
    start(1'b1);
    a = line_for(SLICE) | 52'h8;
    f = make_req(REQ_AMO, 7, 21, a);
    f[REQ_AMO_OP_LSB+:4] = AMO_ADD;
    f[REQ_OPA_LSB+:64] = 64'd5;
    send_off_req(f);
    expect_answer(off_rsp_q, RSP_ERR_RESP, 7, 21, 0, a, RSP_ERR_DISABLED, 0, "AMO disabled");
    expect_err(off_err_q, ERR_REQ_MALFORMED, a, 7, REQ_AMO, "AMO disabled");
    a = line_for(PARTNER);
    send_off_snp(make_rec(REC_GRANT, PARTNER_NODE, a));
    expect_err(off_err_q, ERR_SNP_UNEXPECTED, a, PARTNER_NODE, REC_GRANT, "record without mirror");
    send_off_rsp(make_rsp(RSP_MIRROR_ACK, PARTNER_NODE, 0, '0));
    expect_err(off_err_q, ERR_RSP_UNEXPECTED, '0, PARTNER_NODE, RSP_MIRROR_ACK,
               "MirrorAck without mirror");
    wait_cycles(10);
    if (off_req_count != 0 || off_rsp_q.size() != 0 || off_err_q.size() != 0)
      fail("extra output from the reduced build");
  endtask

  // A refusal in S4, as the pipe reports it
  task automatic report(int agent, int txn, logic [ADDR_W-1:0] addr);
    pipe_ing_retry_valid = 1'b1;
    pipe_ing_retry_agent = agent[AGENT_W-1:0];
    pipe_ing_retry_txn   = txn[TXN_W-1:0];
    pipe_ing_retry_addr  = addr;
    @(negedge clk);
    pipe_ing_retry_valid = 1'b0;
  endtask

  // Reference retry list: per agent, oldest first. A held header keeps the whole flit, a request
  // refused in S4 its agent, transaction and address. A refusal goes to the head of its agent's
  // list and a held header to the tail.
  typedef struct {
    bit   refused;
    int   txn;
    logic [ADDR_W-1:0] addr;
    req_t flit;
  } entry_t;
  entry_t model_list[AGENTS][$];
  req_t expect_pipe[$];
  rsv_t expect_grant[$];
  int last_agent = -1;
  bit check_round_robin = 1'b0;

  task automatic model_refuse(int agent, int txn, logic [ADDR_W-1:0] addr);
    entry_t e;
    e.refused = 1'b1;
    e.txn = txn;
    e.addr = addr;
    e.flit = '0;
    model_list[agent].push_front(e);
  endtask

  task automatic model_hold(req_t f);
    entry_t e;
    int agent;
    agent = int'(f[REQ_SRC_LSB+:AGENT_W]);
    e.refused = 1'b0;
    e.txn = int'(f[REQ_TXN_LSB+:TXN_W]);
    e.addr = f[REQ_ADDR_LSB+:ADDR_W];
    e.flit = f;
    model_list[agent].push_back(e);
  endtask

  function automatic int model_size();
    int n = 0;
    for (int k = 0; k < AGENTS; k++) n += model_list[k].size();
    return n;
  endfunction

  // Every reservation must take the oldest entry of its agent, and with the lists filled ahead
  // of time, the next agent in round-robin order. A held header is then replayed with its
  // reservation, and a refused request gets its RetryGrant.
  task automatic check_reservations();
    rsv_t g;
    entry_t e;
    req_t want;
    while (rsv_q.size() != 0) begin
      g = rsv_q.pop_front();
      if (model_list[g.agent].size() == 0)
        fail($sformatf("reservation for agent %0d, whose list is empty", g.agent));
      if (check_round_robin) begin
        int expect_agent = -1;
        for (int s = 1; s <= AGENTS; s++) begin
          int cand = (last_agent + s + AGENTS) % AGENTS;
          if (model_list[cand].size() != 0 && expect_agent < 0) expect_agent = cand;
        end
        if (int'(g.agent) != expect_agent)
          fail($sformatf("reservation went to agent %0d, expected %0d", g.agent, expect_agent));
      end
      last_agent = int'(g.agent);
      e = model_list[g.agent].pop_front();
      if (int'(g.txn) != e.txn || g.addr != e.addr)
        fail($sformatf("agent %0d reserved txn %0d, oldest is %0d", g.agent, g.txn, e.txn));
      if (g.replay == e.refused) fail($sformatf("agent %0d txn %0d reserved as the wrong kind", g.agent, g.txn));
      if (e.refused) begin
        expect_grant.push_back(g);
      end else begin
        want = e.flit;
        want[REQ_RESEND_LSB] = 1'b1;
        want[REQ_RSV_TRK_LSB+:TRK_W] = g.trk;
        expect_pipe.push_back(want);
      end
    end
  endtask

  // Headers at the pipe must each be expected, in any order between agents
  task automatic check_pipe();
    req_t f;
    while (pipe_q.size() != 0) begin
      int found = -1;
      f = pipe_q.pop_front();
      foreach (expect_pipe[i]) if (found < 0 && expect_pipe[i] === f) found = i;
      if (found < 0)
        fail($sformatf("unexpected header at the pipe: agent %0d txn %0d resend %0d",
                       f[REQ_SRC_LSB+:6], f[REQ_TXN_LSB+:8], f[REQ_RESEND_LSB]));
      expect_pipe.delete(found);
    end
  endtask

  // A test can step the list with a budget of reservations
  always @(posedge clk) if (ing_trk_rsv_valid && trk_ing_rsv_ready && rsv_budget > 0) rsv_budget <= rsv_budget - 1;

  task automatic wait_reservations(int n, string what);
    int waited = 0;
    while (rsv_q.size() < n && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    if (rsv_q.size() < n) fail({what, ": reservation missing"});
  endtask

  task automatic wait_pipe(int n, string what);
    int waited = 0;
    while (pipe_q.size() < n && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (pipe_q.size() < n) fail({what, ": header missing at the pipe"});
  endtask

  task automatic settle(int n);
    wait_cycles(n);
    check_reservations();
    check_pipe();
  endtask

  task automatic expect_list_empty(string what);
    if (model_size() != 0) fail({what, ": entries never reserved"});
    if (expect_pipe.size() != 0) fail({what, ": replay never reached the pipe"});
  endtask

  // Refusals in S4 go to the head of their agent's list and are answered Retry. Reservations go
  // round robin over the agents and RetryGrant names the reserved tracker.
  task automatic test_retry_order();
    int agents[3] = '{3, 7, 12};
    rsv_t g;
    logic [ADDR_W-1:0] a;
    start(1'b1);
    ready_percent = 100;
    rsv_percent   = 0;
    foreach (agents[k]) begin
      for (int n = 0; n < 3; n++) begin
        a = line_for(SLICE);
        report(agents[k], agents[k] * 10 + n, a);
        model_refuse(agents[k], agents[k] * 10 + n, a);
        expect_answer(rsp_q, RSP_RETRY, agents[k], agents[k] * 10 + n, 0, a, 0, 0, "Retry");
        expect_final(1'b0, "Retry");
      end
    end
    wait_cycles(5);
    if (rsv_q.size() != 0) fail("reservation without a free tracker");
    check_round_robin = 1'b1;
    last_agent = -1;
    rsv_percent = 30;
    for (int n = 0; n < 9; n++) begin
      wait_reservations(1, "refused request");
      check_reservations();
      g = expect_grant.pop_front();
      expect_answer(rsp_q, RSP_RETRY_GRANT, g.agent, g.txn, g.trk, g.addr, 0, 0, "RetryGrant");
    end
    wait_cycles(50);
    if (rsv_q.size() != 0 || rsp_q.size() != 0 || err_q.size() != 0 || pipe_q.size() != 0)
      fail("extra grants");
    expect_list_empty("end");
  endtask

  // Headers held with no tracker credit are never answered. They are replayed round robin over
  // the agents, oldest first per agent, each with its reservation, and CleanEvict passes them.
  task automatic test_hold_order();
    int agents[3] = '{3, 7, 12};
    req_t f;
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 0;
    pipe_ing_credit_ok = 1'b0;
    foreach (agents[k]) begin
      for (int n = 0; n < 3; n++) begin
        f = make_req(n == 1 ? REQ_RD_OWN : REQ_RD_SHARED, agents[k], agents[k] * 10 + n, line_for(SLICE));
        if (n == 2) begin
          f = make_req(REQ_WR_IO, agents[k], agents[k] * 10 + n, line_for(SLICE));
          f[REQ_MASK_LSB+:64] = 64'h00ff_0000_0000_ff00;
        end
        model_hold(f);
        send_req(f);
      end
    end
    f = make_req(REQ_AMO, 20, 5, line_for(SLICE) | 52'h28);
    f[REQ_AMO_OP_LSB+:4] = AMO_CAS;
    f[REQ_OPA_LSB+:64] = 64'hfeed;
    f[REQ_OPB_LSB+:64] = 64'hbeef;
    model_hold(f);
    send_req(f);
    f = make_req(REQ_CLEAN_EVICT, 7, 200, line_for(SLICE));
    expect_pipe.push_back(f);
    send_req(f);
    wait_cycles(20);
    if (rsv_q.size() != 0) fail("reservation without a free tracker");
    if (rsp_q.size() != 0 || err_q.size() != 0) fail("held header answered");
    check_pipe();
    if (expect_pipe.size() != 0) fail("CleanEvict held");
    check_round_robin = 1'b1;
    last_agent = -1;
    rsv_percent = 40;
    while (model_size() != 0) begin
      wait_reservations(1, "held header");
      settle(3);
    end
    settle(10);
    expect_list_empty("end");
    if (rsp_q.size() != 0 || err_q.size() != 0) fail("answer for a replayed header");
  endtask

  // A header goes straight to S0 only with a credit and the list empty. While the list holds
  // anything, new headers are held even with a credit. Held headers count as open.
  task automatic test_hold_direct();
    req_t f;
    logic [ADDR_W-1:0] a;
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 0;
    f = make_req(REQ_RD_SHARED, 1, 1, line_for(SLICE));
    expect_pipe.push_back(f);
    send_req(f);
    wait_pipe(1, "direct header");
    check_pipe();
    pipe_ing_credit_ok = 1'b0;
    f = make_req(REQ_RD_SHARED, 2, 2, line_for(SLICE));
    model_hold(f);
    send_req(f);
    wait_cycles(4);
    pipe_ing_credit_ok = 1'b1;
    f = make_req(REQ_RD_OWN, 3, 3, line_for(SLICE));
    model_hold(f);
    send_req(f);
    f = make_req(REQ_CLEAN_EVICT, 3, 4, line_for(SLICE));
    expect_pipe.push_back(f);
    send_req(f);
    wait_cycles(10);
    check_pipe();
    if (expect_pipe.size() != 0) fail("CleanEvict held");
    // Eight held requests of one agent are its limit
    pipe_ing_credit_ok = 1'b0;
    for (int n = 0; n < 8; n++) begin
      f = make_req(REQ_RD_SHARED, 5, 50 + n, line_for(SLICE));
      model_hold(f);
      send_req(f);
    end
    a = line_for(SLICE);
    send_req(make_req(REQ_RD_SHARED, 5, 58, a));
    expect_answer(rsp_q, RSP_ERR_RESP, 5, 58, 0, a, RSP_ERR_TOO_MANY, 0, "ninth held");
    expect_err(err_q, ERR_REQ_TOO_MANY, a, 5, REQ_RD_SHARED, "ninth held");
    check_pipe();
    if (rsv_q.size() != 0) fail("reservation without a free tracker");
    check_round_robin = 1'b1;
    last_agent = -1;
    rsv_percent = 100;
    while (model_size() != 0) begin
      wait_reservations(1, "held header");
      settle(2);
    end
    settle(10);
    expect_list_empty("drain");
    // The list is empty again, so a header with a credit goes straight to S0
    pipe_ing_credit_ok = 1'b1;
    f = make_req(REQ_RD_SHARED, 6, 9, line_for(SLICE));
    expect_pipe.push_back(f);
    send_req(f);
    wait_pipe(1, "direct after drain");
    settle(4);
    if (expect_pipe.size() != 0 || rsp_q.size() != 0 || err_q.size() != 0) fail("extra output");
  endtask

  // A replay refused in S4 is answered Retry and goes to the head of its agent's list. Its
  // RetryGrant follows in turn, and the resend on that live reservation goes straight to S0 while
  // the list holds headers and no credit is free. A resend whose reservation is gone is held and
  // replayed on a new one.
  task automatic test_refuse_replay();
    req_t h1, h2, h3, r;
    rsv_t g;
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 100;
    rsv_budget = 0;
    pipe_ing_credit_ok = 1'b0;
    h1 = make_req(REQ_RD_OWN, 6, 1, line_for(SLICE));
    h2 = make_req(REQ_RD_SHARED, 6, 2, line_for(SLICE));
    h3 = make_req(REQ_RD_SHARED, 9, 3, line_for(SLICE));
    model_hold(h1);
    send_req(h1);
    model_hold(h2);
    send_req(h2);
    model_hold(h3);
    send_req(h3);
    wait_cycles(6);
    check_round_robin = 1'b1;
    last_agent = -1;
    rsv_budget = 1;
    wait_reservations(1, "first replay");
    settle(4);
    if (expect_pipe.size() != 0) fail("first replay missing");
    // The pipe refuses the replay of h1
    check_reservations();
    model_refuse(6, 1, h1[REQ_ADDR_LSB+:ADDR_W]);
    report(6, 1, h1[REQ_ADDR_LSB+:ADDR_W]);
    expect_answer(rsp_q, RSP_RETRY, 6, 1, 0, h1[REQ_ADDR_LSB+:ADDR_W], 0, 0, "Retry of a replay");
    expect_final(1'b0, "Retry of a replay");
    // Round robin gives agent 9 its turn, then agent 6 its refused request
    rsv_budget = 2;
    wait_reservations(2, "after refusal");
    settle(4);
    if (expect_grant.size() != 1) fail("refused request not granted");
    g = expect_grant.pop_front();
    expect_answer(rsp_q, RSP_RETRY_GRANT, 6, 1, g.trk, h1[REQ_ADDR_LSB+:ADDR_W], 0, 0, "RetryGrant");
    // h2 is still held and there is no credit, but the resend on its live reservation goes to S0
    r = h1;
    r[REQ_RESEND_LSB] = 1'b1;
    r[REQ_RSV_TRK_LSB+:TRK_W] = g.trk;
    expect_pipe.push_back(r);
    send_req(r);
    wait_pipe(1, "resend on a live reservation");
    settle(2);
    if (expect_pipe.size() != 0) fail("resend on a live reservation held");
    // The same resend again finds no live reservation and is held behind h2
    model_hold(r);
    send_req(r);
    wait_cycles(8);
    if (pipe_q.size() != 0) fail("resend without a live reservation reached the pipe");
    rsv_budget = -1;
    while (model_size() != 0) begin
      wait_reservations(1, "drain");
      settle(2);
    end
    settle(8);
    expect_list_empty("drain");
    if (rsp_q.size() != 0 || err_q.size() != 0) fail("extra answers");
  endtask

  // A refused request at the head of its agent's list waits for a spare park entry, which its
  // RetryGrant needs, without holding up the replays of other agents, which need none.
  task automatic test_refused_yield();
    req_t h;
    logic [ADDR_W-1:0] a;
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 0;
    pipe_ing_credit_ok = 1'b0;
    a = line_for(SLICE);
    report(2, 20, a);
    model_refuse(2, 20, a);
    expect_answer(rsp_q, RSP_RETRY, 2, 20, 0, a, 0, 0, "Retry");
    expect_final(1'b0, "Retry");
    h = make_req(REQ_RD_SHARED, 5, 50, line_for(SLICE));
    model_hold(h);
    send_req(h);
    h = make_req(REQ_RD_OWN, 1, 10, line_for(SLICE));
    model_hold(h);
    send_req(h);
    wait_cycles(6);
    pipe_ing_park_spare = 1'b0;
    rsv_percent = 100;
    wait_reservations(2, "replays without a spare park entry");
    wait_cycles(30);
    if (rsv_q.size() != 2) fail("RetryGrant reserved without a spare park entry");
    settle(4);
    if (model_size() != 1 || model_list[2].size() != 1) fail("the refused request left its list");
    if (rsp_q.size() != 0) fail("answer without a spare park entry");
    pipe_ing_park_spare = 1'b1;
    wait_reservations(1, "RetryGrant");
    settle(4);
    if (expect_grant.size() != 1) fail("RetryGrant missing");
    expect_answer(rsp_q, RSP_RETRY_GRANT, 2, 20, expect_grant[0].trk, a, 0, 0, "RetryGrant");
    expect_list_empty("end");
  endtask

  // A reset drops every held header: nothing is replayed or answered after it, the list is
  // empty for the next header, and the open counts restart.
  task automatic test_hold_reset();
    req_t f;
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 0;
    pipe_ing_credit_ok = 1'b0;
    for (int n = 0; n < 6; n++) begin
      send_req(make_req(REQ_RD_SHARED, 2 + 2 * (n % 2), 30 + n, line_for(SLICE)));
    end
    for (int n = 0; n < 8; n++) send_req(make_req(REQ_RD_SHARED, 10, 40 + n, line_for(SLICE)));
    wait_cycles(10);
    if (pipe_q.size() != 0 || rsp_q.size() != 0 || rsv_q.size() != 0) fail("held header left the list");
    start(1'b1);
    rsv_percent = 100;
    pipe_ing_credit_ok = 1'b0;
    wait_cycles(50);
    if (pipe_q.size() != 0 || rsp_q.size() != 0 || rsv_q.size() != 0 || err_q.size() != 0)
      fail("held header survived the reset");
    pipe_ing_credit_ok = 1'b1;
    for (int n = 0; n < 8; n++) begin
      f = make_req(REQ_RD_SHARED, 10, 60 + n, line_for(SLICE));
      expect_pipe.push_back(f);
      send_req(f);
    end
    wait_pipe(8, "after reset");
    settle(4);
    if (expect_pipe.size() != 0 || rsp_q.size() != 0 || err_q.size() != 0) fail("after reset");
  endtask

  // An open request of the random list test
  typedef struct {
    int txn;
    logic [ADDR_W-1:0] addr;
    req_t flit;
    int state;  // 0 held or refused, 1 in the pipe, 2 granted
    bit refused;
    logic [TRK_W-1:0] trk;
  } open_t;

  // An answer that may come between others: found anywhere in the queue, and a RetryGrant only
  // once no Retry of the same request is ahead of it
  task automatic take_answer(int opc, int agent, int txn, int xid, logic [ADDR_W-1:0] addr,
                             string what);
    int waited = 0;
    int found = -1;
    while (found < 0 && waited < 400) begin
      foreach (rsp_q[i]) begin
        if (found < 0 && rsp_q[i][RSP_OPC_LSB+:5] == opc[4:0] && rsp_q[i][RSP_TGT_LSB+:6] == agent[5:0]
            && rsp_q[i][RSP_TXN_LSB+:8] == txn[7:0] && rsp_q[i][RSP_XID_LSB+:7] == xid[6:0]
            && rsp_q[i][RSP_ADDR_LSB+:52] == addr)
          found = i;
      end
      if (found < 0) begin
        @(negedge clk);
        waited++;
      end
    end
    if (found < 0) fail({what, ": answer missing"});
    for (int i = 0; i < found; i++)
      if (rsp_q[i][RSP_OPC_LSB+:5] == RSP_RETRY && rsp_q[i][RSP_TGT_LSB+:6] == agent[5:0]
          && rsp_q[i][RSP_TXN_LSB+:8] == txn[7:0])
        fail({what, ": RetryGrant ahead of its Retry"});
    rsp_q.delete(found);
    rsp_final_q.delete(found);
  endtask

  // Random held headers, refusals, RetryGrants and resends of up to 8 open requests per agent,
  // with reservations at random times. Every reservation must take its agent's oldest entry and
  // every header must reach the pipe exactly once.
  task automatic test_retry_random();
    open_t open_req[AGENTS][$];
    int next_txn[AGENTS];
    int held = 0;
    int refusals = 0;
    int grants = 0;
    int resends = 0;
    rsv_t g;
    start(1'b1);
    ready_percent = 70;
    rsv_percent = 25;
    pipe_ing_credit_ok = 1'b0;
    for (int k = 0; k < AGENTS; k++) next_txn[k] = k;
    for (int n = 0; n < 600; n++) begin
      int agent;
      int pick;
      agent = $urandom_range(7);
      check_reservations();
      check_pipe();
      // Replays the pipe took are now in the pipe, and grants are answered
      while (expect_grant.size() != 0) begin
        g = expect_grant.pop_front();
        take_answer(RSP_RETRY_GRANT, g.agent, g.txn, g.trk, g.addr, "RetryGrant");
        for (int i = 0; i < open_req[g.agent].size(); i++)
          if (open_req[g.agent][i].txn == int'(g.txn) && open_req[g.agent][i].state == 0
              && open_req[g.agent][i].refused) begin
            open_req[g.agent][i].state = 2;
            open_req[g.agent][i].trk = g.trk;
          end
        grants++;
      end
      pick = $urandom_range(99);
      if (pick < 30 && open_req[agent].size() < 8) begin
        req_t f;
        open_t o;
        f = make_req($urandom_range(1) ? REQ_RD_OWN : REQ_RD_SHARED, agent, next_txn[agent] % 256,
                     line_for(SLICE));
        next_txn[agent] += AGENTS;
        o.txn = int'(f[REQ_TXN_LSB+:8]);
        o.addr = f[REQ_ADDR_LSB+:ADDR_W];
        o.flit = f;
        o.state = 0;
        o.trk = '0;
        o.refused = 1'b0;
        open_req[agent].push_back(o);
        model_hold(f);
        send_req(f);
        held++;
      end else if (pick < 60) begin
        // Refuse or complete a request that is in the pipe: a replay taken, or a resend
        int which = -1;
        wait_cycles(2);
        check_reservations();
        check_pipe();
        for (int i = 0; i < open_req[agent].size(); i++) begin
          bit replayed = 1'b1;
          foreach (expect_pipe[j])
            if (int'(expect_pipe[j][REQ_SRC_LSB+:AGENT_W]) == agent &&
                int'(expect_pipe[j][REQ_TXN_LSB+:8]) == open_req[agent][i].txn)
              replayed = 1'b0;
          if (which < 0 && open_req[agent][i].state == 1 && replayed) which = i;
        end
        if (which >= 0) begin
          if ($urandom_range(1)) begin
            // The refusal reaches the list a cycle after the report, so reservations taken up to
            // then still see the old head
            report(agent, open_req[agent][which].txn, open_req[agent][which].addr);
            check_reservations();
            model_refuse(agent, open_req[agent][which].txn, open_req[agent][which].addr);
            take_answer(RSP_RETRY, agent, open_req[agent][which].txn, 0,
                        open_req[agent][which].addr, "Retry");
            open_req[agent][which].state = 0;
            open_req[agent][which].refused = 1'b1;
            refusals++;
          end else begin
            open_req[agent].delete(which);
            close_answers(agent, -1);
          end
        end
      end else if (pick < 80) begin
        // Resend a granted request on its live reservation
        int which = -1;
        for (int i = 0; i < open_req[agent].size(); i++)
          if (which < 0 && open_req[agent][i].state == 2) which = i;
        if (which >= 0) begin
          req_t r;
          r = open_req[agent][which].flit;
          r[REQ_RESEND_LSB] = 1'b1;
          r[REQ_RSV_TRK_LSB+:TRK_W] = open_req[agent][which].trk;
          expect_pipe.push_back(r);
          send_req(r);
          open_req[agent][which].state = 1;
          open_req[agent][which].refused = 1'b0;
          resends++;
        end
      end else begin
        @(negedge clk);
      end
      // Entries the model has reserved as replays are in the pipe once seen there
      for (int i = 0; i < open_req[agent].size(); i++) begin
        bit listed = 1'b0;
        for (int j = 0; j < model_list[agent].size(); j++) if (model_list[agent][j].txn == open_req[agent][i].txn) listed = 1'b1;
        if (!listed && open_req[agent][i].state == 0 && !open_req[agent][i].refused)
          open_req[agent][i].state = 1;
      end
    end
    // Drain the lists
    rsv_percent = 50;
    for (int w = 0; w < 4000 && model_size() != 0; w++) begin
      @(negedge clk);
      check_reservations();
    end
    settle(20);
    while (expect_grant.size() != 0) begin
      g = expect_grant.pop_front();
      take_answer(RSP_RETRY_GRANT, g.agent, g.txn, g.trk, g.addr, "RetryGrant");
      grants++;
    end
    expect_list_empty("drain");
    if (rsp_q.size() != 0) fail($sformatf("%0d answers left over", rsp_q.size()));
    if (err_q.size() != 0) fail("error logged");
    $display("retry_random: %0d held, %0d refusals, %0d grants, %0d resends", held, refusals,
             grants, resends);
    if (held < 100 || refusals < 20 || resends < 10) fail("too little list traffic");
  endtask

  // A ninth refusal for one agent finds its slots full. It is answered with an error that closes
  // the request and is logged, and the eight entries are still granted, newest refusal first.
  task automatic test_ninth();
    logic [ADDR_W-1:0] a[9];
    rsv_t g;
    start(1'b1);
    ready_percent = 100;
    rsv_percent   = 0;
    for (int n = 0; n < 9; n++) begin
      a[n] = line_for(SLICE);
      report(5, 40 + n, a[n]);
    end
    for (int n = 0; n < 8; n++) expect_answer(rsp_q, RSP_RETRY, 5, 40 + n, 0, a[n], 0, 0, "Retry");
    expect_answer(rsp_q, RSP_ERR_RESP, 5, 48, 0, a[8], RSP_ERR_TOO_MANY, 0, "ninth entry");
    expect_err(err_q, ERR_REQ_TOO_MANY, a[8], 5, 48, "ninth entry");
    rsv_percent = 100;
    for (int n = 0; n < 8; n++) begin
      wait_reservations(1, "grant after overflow");
      g = rsv_q.pop_front();
      if (g.agent != 5 || int'(g.txn) != 47 - n) fail("grant order after overflow");
    end
    wait_cycles(10);
    if (rsv_q.size() != 0) fail("the ninth entry was kept");
  endtask

  task automatic check_write(wr_t w, int line, int beat, logic [DATA_W-1:0] data,
                             logic [BEAT_BYTES-1:0] be, bit merge, bit poison, string what);
    if (w.line != line[DBUF_W-1:0] || w.beat != beat[0] || w.data !== data || w.be != be
        || w.merge != merge || w.poison != poison)
      fail($sformatf(
           "%s: write line %0d beat %0d be %h merge %0d poison %0d",
           what,
           w.line,
           w.beat,
           w.be,
           w.merge,
           w.poison
           ));
  endtask

  function automatic dat_t header_of(dat_t f);
    dat_t h;
    h = f;
    h[DAT_DATA_LSB+:DATA_W] = '0;
    return h;
  endfunction

  task automatic test_victim();
    logic [ADDR_W-1:0] a, b;
    logic [DATA_W-1:0] d0, d1, e0, e1;
    int pulses;
    dat_t f;
    vic_t v;
    start(1'b1);
    ready_percent = 70;
    a = line_for(SLICE);
    b = line_for(SLICE);
    d0 = random_data();
    d1 = random_data();
    e0 = random_data();
    e1 = random_data();
    // No free line: beat 0 is staged and its credit comes back, but nothing is written
    dbuf_ing_avail = 1'b0;
    pulses = dat_credit_pulses;
    send_dat(make_dat(DAT_VICTIM_WB, 4, 0, a, 0, 1'b0, 1'b0, d0));
    wait_cycles(20);
    if (dat_credit_pulses != pulses + 1) fail("beat 0 not taken without a line");
    if (wr_q.size() != 0 || alloc_count != 0) fail("victim written without a line");
    if (ing_dbuf_want) fail("line requested for a staged beat 0");
    // Beat 1 waits for a line
    send_dat(make_dat(DAT_VICTIM_WB, 4, 0, a, 1, 1'b0, 1'b1, d1));
    wait_cycles(20);
    if (wr_q.size() != 0 || alloc_count != 0 || dat_credit_pulses != pulses + 1)
      fail("beat 1 taken without a line");
    if (!ing_dbuf_want) fail("no line requested while beat 1 waits");
    dbuf_ing_avail = 1'b1;
    wait_cycles(20);
    // Two victims interleave their beats, and the second has a poisoned beat 0
    send_dat(make_dat(DAT_VICTIM_WB, 9, 0, b, 0, 1'b0, 1'b1, e0));
    if (alloc_count != 1) fail("line taken for a victim at beat 0");
    f = make_dat(DAT_VICTIM_WB, 9, 0, b, 1, 1'b0, 1'b0, e1);
    send_dat(f);
    wait_cycles(40);
    if (alloc_count != 2) fail($sformatf("%0d lines allocated", alloc_count));
    if (wr_q.size() != 4) fail($sformatf("%0d beats written", wr_q.size()));
    check_write(wr_q[0], 17, 1, d1, '1, 1'b0, 1'b1, "victim beat 1");
    check_write(wr_q[1], 17, 0, d0, '1, 1'b0, 1'b0, "victim staged beat 0");
    check_write(wr_q[2], 18, 1, e1, '1, 1'b0, 1'b0, "second victim beat 1");
    check_write(wr_q[3], 18, 0, e0, '1, 1'b0, 1'b1, "second victim staged beat 0");
    if (vic_q.size() != 2) fail("victims not presented to the pipe");
    v = vic_q.pop_front();
    if (v.buf_line != 17 || !v.has_data || v.flit[DAT_ADDR_LSB+:52] != a
        || v.flit[DAT_SRC_LSB+:6] != 4 || v.flit[DAT_DATA_LSB+:DATA_W] != '0)
      fail("first victim presented wrong");
    v = vic_q.pop_front();
    if (v.buf_line != 18 || !v.has_data || v.flit !== header_of(f))
      fail("second victim presented wrong");
    // A clean victim needs no line
    f = make_dat(DAT_VICTIM_WB, 11, 0, a, 0, 1'b1, 1'b0, '0);
    send_dat(f);
    wait_cycles(20);
    if (vic_q.size() != 1 || alloc_count != 2) fail("clean victim");
    v = vic_q.pop_front();
    if (v.has_data || v.flit !== header_of(f)) fail("clean victim presented wrong");
    // With every ready up, the staged beat is written the cycle after beat 1 and the pipe sees
    // the victim the cycle after that
    ready_percent = 100;
    wait_cycles(2);
    wr_q.delete();
    wr_cycle_q.delete();
    vic_cycle_q.delete();
    send_dat(make_dat(DAT_VICTIM_WB, 12, 0, b, 0, 1'b0, 1'b0, e0));
    send_dat(make_dat(DAT_VICTIM_WB, 12, 0, b, 1, 1'b0, 1'b0, e1));
    wait_cycles(10);
    if (wr_q.size() != 2 || vic_q.size() != 1) fail("victim with every ready up");
    check_write(wr_q[0], 19, 1, e1, '1, 1'b0, 1'b0, "beat 1 with every ready up");
    check_write(wr_q[1], 19, 0, e0, '1, 1'b0, 1'b0, "beat 0 with every ready up");
    if (wr_cycle_q[1] != wr_cycle_q[0] + 1) fail("staged beat not written the cycle after beat 1");
    if (vic_cycle_q[0] != wr_cycle_q[1] + 1) fail("victim not presented the cycle after its last write");
    void'(vic_q.pop_front());
    if (err_q.size() != 0) fail("victim logged as an error");
    if (trk_dat_q.size() != 0) fail("victim sent to the trackers");
  endtask

  // Every agent stops between the beats of its victim while no line is free. DAT in must keep
  // taking flits, so recovery data for a tracker still lands. Then the beats 1 come in a random
  // order with lines offered on and off.
  task automatic test_victim_many();
    logic [ADDR_W-1:0] addr[AGENTS];
    logic [DATA_W-1:0] data0[AGENTS];
    logic [DATA_W-1:0] data1[AGENTS];
    bit poison0[AGENTS];
    int order[AGENTS];
    int line_of[AGENTS];
    bit line_used[DBUF_LINES];
    logic [ADDR_W-1:0] r;
    logic [DATA_W-1:0] r0, r1;
    int pulses;
    int waited = 0;
    vic_t v;
    start(1'b1);
    ready_percent = 70;
    dbuf_ing_avail = 1'b0;
    trk_buf_table[5] = 6'd40;
    trk_ok_table[5] = 1'b1;
    pulses = dat_credit_pulses;
    for (int g = 0; g < AGENTS; g++) begin
      addr[g] = line_for(SLICE);
      data0[g] = random_data();
      data1[g] = random_data();
      poison0[g] = ($urandom_range(3) == 0);
      order[g] = g;
      send_dat(make_dat(DAT_VICTIM_WB, g, 0, addr[g], 0, 1'b0, poison0[g], data0[g]));
    end
    wait_cycles(20);
    if (dat_credit_pulses != pulses + AGENTS) fail("beats 0 not all taken without a line");
    if (wr_q.size() != 0 || alloc_count != 0) fail("line taken with every agent between beats");

    // A second beat 0 from a staged agent is dropped and leaves its staged beat alone
    send_dat(make_dat(DAT_VICTIM_WB, 6, 0, addr[6], 0, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, addr[6], 6, DAT_VICTIM_WB, "beat 0 while staged");

    // Recovery data passes every staged victim
    r = line_for(SLICE);
    r0 = random_data();
    r1 = random_data();
    send_dat(make_dat(DAT_RECOVERY_DATA, PARTNER_NODE, 5, r, 0, 1'b0, 1'b0, r0));
    send_dat(make_dat(DAT_RECOVERY_DATA, PARTNER_NODE, 5, r, 1, 1'b0, 1'b0, r1));
    wait_cycles(30);
    if (wr_q.size() != 2 || trk_dat_q.size() != 1) fail("recovery data held behind staged victims");
    check_write(wr_q[0], 40, 0, r0, '1, 1'b0, 1'b0, "recovery beat 0");
    check_write(wr_q[1], 40, 1, r1, '1, 1'b0, 1'b0, "recovery beat 1");
    wr_q.delete();
    void'(trk_dat_q.pop_front());

    // Beats 1 in a random order, with lines coming and going
    order.shuffle();
    fork
      begin
        for (int k = 0; k < AGENTS; k++)
          send_dat(make_dat(DAT_VICTIM_WB, order[k], 0, addr[order[k]], 1, 1'b0, 1'b0,
                            data1[order[k]]));
      end
      begin
        while (vic_q.size() < AGENTS && waited < 4000) begin
          dbuf_ing_avail = ($urandom_range(99) < 60);
          @(negedge clk);
          waited++;
        end
        dbuf_ing_avail = 1'b1;
      end
    join
    wait_cycles(40);
    if (alloc_count != AGENTS) fail($sformatf("%0d lines for %0d victims", alloc_count, AGENTS));
    if (vic_q.size() != AGENTS) fail($sformatf("%0d victims presented", vic_q.size()));
    if (wr_q.size() != 2 * AGENTS) fail($sformatf("%0d beats written", wr_q.size()));
    for (int k = 0; k < AGENTS; k++) begin
      int g = order[k];
      v = vic_q.pop_front();
      if (v.flit[DAT_SRC_LSB+:6] != g[5:0] || v.flit[DAT_ADDR_LSB+:52] != addr[g] || !v.has_data)
        fail($sformatf("victim %0d presented out of order or wrong", k));
      if (line_used[v.buf_line]) fail($sformatf("line %0d given to two victims", v.buf_line));
      line_used[v.buf_line] = 1'b1;
      line_of[g] = v.buf_line;
      check_write(wr_q[2*k], line_of[g], 1, data1[g], '1, 1'b0, 1'b0, "beat 1 after the stop");
      check_write(wr_q[2*k+1], line_of[g], 0, data0[g], '1, 1'b0, poison0[g],
                  "staged beat 0 after the stop");
    end
    if (err_q.size() != 0) fail("victim logged as an error");
  endtask

  // Reset drops a staged beat: its beat 1 alone is logged, and the agent's next victim uses only
  // its own data
  task automatic test_victim_reset();
    logic [ADDR_W-1:0] a, b;
    logic [DATA_W-1:0] d1, e0, e1;
    start(1'b1);
    ready_percent = 80;
    a = line_for(SLICE);
    b = line_for(SLICE);
    send_dat(make_dat(DAT_VICTIM_WB, 3, 0, a, 0, 1'b0, 1'b1, random_data()));
    send_dat(make_dat(DAT_VICTIM_WB, 7, 0, b, 0, 1'b0, 1'b1, random_data()));
    wait_cycles(10);
    if (wr_q.size() != 0 || alloc_count != 0) fail("staged beats written");
    start(1'b1);
    wr_q.delete();
    vic_q.delete();
    err_q.delete();
    alloc_count = 0;
    d1 = random_data();
    send_dat(make_dat(DAT_VICTIM_WB, 3, 0, a, 1, 1'b0, 1'b0, d1));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_VICTIM_WB, "beat 1 staged before reset");
    wait_cycles(10);
    if (wr_q.size() != 0 || alloc_count != 0 || vic_q.size() != 0) fail("beat 1 after reset used");
    e0 = random_data();
    e1 = random_data();
    send_dat(make_dat(DAT_VICTIM_WB, 7, 0, b, 0, 1'b0, 1'b0, e0));
    send_dat(make_dat(DAT_VICTIM_WB, 7, 0, b, 1, 1'b0, 1'b0, e1));
    wait_cycles(30);
    if (wr_q.size() != 2 || alloc_count != 1 || vic_q.size() != 1) fail("victim after reset");
    check_write(wr_q[0], vic_q[0].buf_line, 1, e1, '1, 1'b0, 1'b0, "beat 1 after reset");
    check_write(wr_q[1], vic_q[0].buf_line, 0, e0, '1, 1'b0, 1'b0, "beat 0 after reset");
    if (err_q.size() != 0) fail("extra error after reset");
  endtask

  // Data from an agent that does not owe it: both beats dropped and logged, nothing written
  task automatic test_wrong_source();
    logic [ADDR_W-1:0] a, b;
    logic [DATA_W-1:0] d0, d1;
    start(1'b1);
    ready_percent = 100;
    trk_buf_table[9] = 6'd33;
    trk_ok_table[9] = 1'b1;
    trk_src_check[9] = 1'b1;
    trk_src_table[9] = 5'd3;
    trk_opc_table[9] = DAT_DGD_WB;
    trk_buf_table[12] = 6'd21;
    trk_ok_table[12] = 1'b1;
    trk_src_check[12] = 1'b1;
    trk_src_table[12] = 5'd5;
    trk_opc_table[12] = DAT_IO_WR_DATA;
    trk_mask_table[12] = '1;
    a = line_for(SLICE);
    b = line_for(SLICE);
    d0 = random_data();
    d1 = random_data();
    send_dat(make_dat(DAT_DGD_WB, 11, 9, a, 0, 1'b0, 1'b0, d0));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 11, DAT_DGD_WB, "DgdWB beat 0 from agent 11");
    send_dat(make_dat(DAT_DGD_WB, 11, 9, a, 1, 1'b0, 1'b0, d1));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 11, DAT_DGD_WB, "DgdWB beat 1 from agent 11");
    send_dat(make_dat(DAT_IO_WR_DATA, 12, 12, b, 0, 1'b0, 1'b0, d0));
    expect_err(err_q, ERR_DAT_UNEXPECTED, b, 12, DAT_IO_WR_DATA, "IoWrData from agent 12");
    send_dat(make_dat(DAT_INV_WB, 3, 9, a, 0, 1'b0, 1'b0, d0));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_INV_WB, "InvWB where DgdWB is owed");
    send_dat(make_dat(DAT_INV_WB, 3, 9, a, 1, 1'b0, 1'b0, d1));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_INV_WB, "InvWB beat 1 where DgdWB is owed");
    wait_cycles(20);
    if (wr_q.size() != 0 || trk_dat_q.size() != 0) fail("data from the wrong agent written");
    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 1, 1'b0, 1'b0, d1));
    send_dat(make_dat(DAT_IO_WR_DATA, 5, 12, b, 0, 1'b0, 1'b0, d1));
    wait_cycles(30);
    if (wr_q.size() != 3 || trk_dat_q.size() != 1) fail("data from the owing agents not taken");
    check_write(wr_q[0], 33, 0, d0, '1, 1'b1, 1'b0, "owner beat 0");
    check_write(wr_q[1], 33, 1, d1, '1, 1'b1, 1'b0, "owner beat 1");
    check_write(wr_q[2], 21, 0, d1, '1, 1'b0, 1'b0, "IO beat 0");
    if (err_q.size() != 0) fail("error event for data that was owed");
  endtask

  task automatic test_owner_wb();
    logic [ADDR_W-1:0] a, b, c;
    logic [DATA_W-1:0] d0, d1, e0, e1;
    dat_t f;
    start(1'b1);
    ready_percent = 60;
    trk_buf_table[9] = 6'd33;
    trk_ok_table[9] = 1'b1;
    trk_buf_table[70] = 6'd40;
    trk_ok_table[70] = 1'b1;
    trk_buf_table[12] = 6'd21;
    trk_ok_table[12] = 1'b1;
    trk_mask_table[12] = {32'h0000_00ff, 32'hf000_0001};
    a = line_for(SLICE);
    b = line_for(SLICE);
    c = line_for(SLICE);
    d0 = random_data();
    d1 = random_data();
    e0 = random_data();
    e1 = random_data();
    // Owner data for tracker 9 and pulled IO data for tracker 12, interleaved
    send_dat(make_dat(DAT_INV_WB, 2, 9, a, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(DAT_IO_WR_DATA, 3, 12, b, 0, 1'b0, 1'b0, e0));
    f = make_dat(DAT_INV_WB, 2, 9, a, 1, 1'b0, 1'b0, d1);
    send_dat(f);
    wait_cycles(30);
    if (wr_q.size() != 3 || trk_dat_q.size() != 1) fail("owner data not written or not told");
    check_write(wr_q[0], 33, 0, d0, '1, 1'b1, 1'b0, "owner beat 0");
    check_write(wr_q[1], 21, 0, e0, 32'hf000_0001, 1'b0, 1'b0, "IO beat 0");
    check_write(wr_q[2], 33, 1, d1, '1, 1'b1, 1'b0, "owner beat 1");
    if (trk_dat_q[0] !== header_of(f)) fail("tracker told the wrong header");
    if (trk_dat_cycle_q[0] != wr_cycle_q[2] + 1)
      fail("tracker not told the cycle after the last beat");
    f = make_dat(DAT_IO_WR_DATA, 3, 12, b, 1, 1'b0, 1'b1, e1);
    send_dat(f);
    wait_cycles(30);
    if (wr_q.size() != 4 || trk_dat_q.size() != 2) fail("IO data");
    check_write(wr_q[3], 21, 1, e1, 32'h0000_00ff, 1'b0, 1'b1, "IO beat 1");
    if (trk_dat_q[1] !== header_of(f)) fail("IO header");
    if (trk_dat_cycle_q[1] != wr_cycle_q[3] + 1) fail("IO tell timing");
    // Clean owner answer for an eviction entry: header only, no write
    f = make_dat(DAT_DGD_WB, 5, 70, c, 0, 1'b1, 1'b0, '0);
    send_dat(f);
    wait_cycles(20);
    if (wr_q.size() != 4 || trk_dat_q.size() != 3 || trk_dat_q[2] !== header_of(f))
      fail("header-only owner answer");
    // Unknown id, beat 1 without beat 0, and a foreign address are dropped
    send_dat(make_dat(DAT_INV_WB, 2, 50, a, 0, 1'b0, 1'b0, d0));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 2, DAT_INV_WB, "unknown id");
    send_dat(make_dat(DAT_INV_WB, 6, 9, a, 1, 1'b0, 1'b0, d0));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 6, DAT_INV_WB, "beat 1 first");
    c = line_for(11);
    send_dat(make_dat(DAT_INV_WB, 2, 9, c, 0, 1'b1, 1'b0, d0));
    expect_err(err_q, ERR_DAT_UNEXPECTED, c, 2, DAT_INV_WB, "foreign address");
    send_dat(make_dat(DAT_DATA_ACK, 2, 9, a, 0, 1'b1, 1'b0, d0));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 2, DAT_DATA_ACK, "opcode");
    wait_cycles(20);
    if (wr_q.size() != 4 || trk_dat_q.size() != 3 || err_q.size() != 0) fail("dropped flits used");
    if (dat_credit_pulses != DAT_IN_DEPTH + 9) fail("dropped flits kept their credit");
  endtask

  // ---------------------------------------------------------------------
  // Writeback flag for the trackers' acks, and the beat state after a dropped beat

  task automatic expect_ack(int src, int xid, bit flagged, string what);
    ack_t ack;
    int   waited = 0;
    while (ack_q.size() == 0 && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    if (ack_q.size() == 0) fail({what, ": ack not passed to the trackers"});
    ack = ack_q.pop_front();
    void'(ack_cycle_q.pop_front());
    if (ack.flit[RSP_SRC_LSB+:6] != src[5:0] || ack.flit[RSP_XID_LSB+:7] != xid[6:0])
      fail($sformatf("%s: ack from %0d to id %0d passed", what, ack.flit[RSP_SRC_LSB+:6],
                     ack.flit[RSP_XID_LSB+:7]));
    if (ack.wb_open !== flagged)
      fail($sformatf("%s: writeback flag %0d, expected %0d", what, ack.wb_open, flagged));
  endtask

  task automatic send_ack(int opc, int src, int xid, bit flagged, string what);
    send_rsp(make_rsp(opc, src, xid, '0));
    expect_ack(src, xid, flagged, what);
  endtask

  task automatic owner_tables();
    trk_buf_table[9] = 6'd33;
    trk_ok_table[9] = 1'b1;
    trk_buf_table[70] = 6'd40;
    trk_ok_table[70] = 1'b1;
    trk_buf_table[12] = 6'd21;
    trk_ok_table[12] = 1'b1;
    trk_mask_table[12] = '1;
    trk_buf_table[10] = 6'd34;
    trk_ok_table[10] = 1'b1;
    trk_src_check[10] = 1'b1;
    trk_src_table[10] = 5'd3;
    trk_opc_table[10] = DAT_DGD_WB;
  endtask

  // Agent 3 writes back to tracker 9 or eviction entry 70 while its ack to the same id moves
  // around beat 0 and then around beat 1. The entry holds the writeback from the second cycle
  // after beat 0 is written, so ingress flags the ack only in the cycle of the write and the one
  // after it, and announces the writeback once, in that second cycle.
  task automatic test_wb_flag_timing();
    logic [ADDR_W-1:0] a, b;
    bit hit_before = 1'b0, hit_first = 1'b0, hit_next = 1'b0, hit_after = 1'b0;
    start(1'b1);
    owner_tables();
    a = line_for(SLICE);
    b = line_for(SLICE);
    for (int round = 0; round < 80; round++) begin
      int id = (round % 2) ? 70 : 9;
      int buf_line = (round % 2) ? 40 : 33;
      int opc = (round % 4 < 2) ? DAT_DGD_WB : DAT_INV_WB;
      int ack = (opc == DAT_DGD_WB) ? RSP_DGD_ACK : RSP_INV_ACK;
      int shift0, shift1;
      int first = -1, last = -1;
      // Sweeps of the ack around beat 0 and then around beat 1 with every ready up, then random
      if (round < 64) begin
        ready_percent = 100;
        shift0 = (round < 32) ? round / 2 : 15;
        shift1 = (round < 32) ? 0 : (round - 32) / 2;
      end else begin
        ready_percent = 60;
        shift0 = $urandom_range(15);
        shift1 = $urandom_range(15);
      end
      wait_cycles(1 + round % 2);
      wr_q.delete();
      wr_cycle_q.delete();
      ack_q.delete();
      ack_cycle_q.delete();
      clear_wb_events();
      fork
        begin
          wait_cycles(7);
          send_dat(make_dat(opc, 3, id, a, 0, 1'b0, 1'b0, random_data()));
        end
        begin
          wait_cycles(shift0);
          send_rsp(make_rsp(ack, 3, id, a));
        end
      join
      send_dat(make_dat(DAT_IO_WR_DATA, 8, 12, b, 0, 1'b0, 1'b0, random_data()));
      send_rsp(make_rsp(RSP_INV_ACK, 3, id, a));
      send_rsp(make_rsp(RSP_DGD_ACK, 8, id, a));
      wait_cycles($urandom_range(6));
      send_dat(make_dat(DAT_IO_WR_DATA, 8, 12, b, 1, 1'b0, 1'b0, random_data()));
      fork
        begin
          wait_cycles(7);
          send_dat(make_dat(opc, 3, id, a, 1, 1'b0, 1'b0, random_data()));
        end
        begin
          wait_cycles(shift1);
          send_rsp(make_rsp(ack, 3, id, a));
        end
      join
      wait_cycles(20);
      if (wr_q.size() != 4) fail($sformatf("round %0d: %0d beats written", round, wr_q.size()));
      foreach (wr_q[k]) begin
        if (wr_q[k].line == buf_line[DBUF_W-1:0]) begin
          if (wr_q[k].beat) last = wr_cycle_q[k];
          else first = wr_cycle_q[k];
        end
      end
      if (first < 0 || last < 0) fail($sformatf("round %0d: writeback not written", round));
      if (wb_event_q.size() != 1)
        fail($sformatf("round %0d: %0d writeback events", round, wb_event_q.size()));
      if (wb_event_cycle_q[0] != first + 1)
        fail($sformatf("round %0d: writeback announced in cycle %0d, beat 0 written in %0d", round,
                       wb_event_cycle_q[0], first));
      expect_wb_event(3, id, $sformatf("round %0d", round));
      if (ack_q.size() != 4) fail($sformatf("round %0d: %0d acks passed", round, ack_q.size()));
      foreach (ack_q[k]) begin
        int src = int'(ack_q[k].flit[RSP_SRC_LSB+:6]);
        int xid = int'(ack_q[k].flit[RSP_XID_LSB+:7]);
        int when = ack_cycle_q[k];
        bit owed = (src == 3) && (xid == id);
        bit flagged = owed && (when == first || when == first + 1);
        if (ack_q[k].wb_open !== flagged)
          fail($sformatf(
               "round %0d: ack from %0d to id %0d in cycle %0d flagged %0d, beats in %0d and %0d",
               round,
               src,
               xid,
               when,
               ack_q[k].wb_open,
               first,
               last
               ));
        if (owed && when == first - 1) hit_before = 1'b1;
        if (owed && when == first) hit_first = 1'b1;
        if (owed && when == first + 1) hit_next = 1'b1;
        if (owed && when == first + 2) hit_after = 1'b1;
      end
    end
    if (!(hit_before && hit_first && hit_next && hit_after))
      fail($sformatf("edges not reached: before %0d first %0d next %0d after %0d", hit_before,
                     hit_first, hit_next, hit_after));
    if (err_q.size() != 0) fail("error event for owed data");
  endtask

  // A header-only writeback from agent 3 to tracker 9 or eviction entry 70 while its ack moves
  // around it. The header reaches the entry one cycle after it is taken, so the flag is up in
  // the cycle of the take and the next, and the writeback is announced in that next cycle.
  task automatic test_wb_flag_header();
    logic [ADDR_W-1:0] a;
    bit hit_before = 1'b0, hit_taken = 1'b0, hit_next = 1'b0, hit_after = 1'b0;
    start(1'b1);
    owner_tables();
    ready_percent = 100;
    a = line_for(SLICE);
    for (int round = 0; round < 32; round++) begin
      int id = (round % 2) ? 70 : 9;
      int opc = (round % 4 < 2) ? DAT_DGD_WB : DAT_INV_WB;
      int ack = (opc == DAT_DGD_WB) ? RSP_DGD_ACK : RSP_INV_ACK;
      int taken;
      wait_cycles(1 + round % 2);
      trk_dat_q.delete();
      trk_dat_cycle_q.delete();
      ack_q.delete();
      ack_cycle_q.delete();
      clear_wb_events();
      fork
        begin
          wait_cycles(7);
          send_dat(make_dat(opc, 3, id, a, 0, 1'b1, 1'b0, '0));
        end
        begin
          wait_cycles(round / 2);
          send_rsp(make_rsp(ack, 3, id, a));
        end
      join
      send_rsp(make_rsp(ack, 3, (id == 9) ? 70 : 9, a));
      wait_cycles(20);
      if (trk_dat_q.size() != 1) fail($sformatf("round %0d: header not taken", round));
      taken = trk_dat_cycle_q[0] - 1;
      if (wb_event_q.size() != 1 || wb_event_cycle_q[0] != taken + 1)
        fail($sformatf("round %0d: %0d writeback events, header taken in %0d", round,
                       wb_event_q.size(), taken));
      expect_wb_event(3, id, $sformatf("round %0d", round));
      if (ack_q.size() != 2) fail($sformatf("round %0d: %0d acks passed", round, ack_q.size()));
      foreach (ack_q[k]) begin
        int xid = int'(ack_q[k].flit[RSP_XID_LSB+:7]);
        int when = ack_cycle_q[k];
        bit flagged = (xid == id) && (when == taken || when == taken + 1);
        if (ack_q[k].wb_open !== flagged)
          fail($sformatf("round %0d: ack to id %0d in cycle %0d flagged %0d, header taken in %0d",
                         round, xid, when, ack_q[k].wb_open, taken));
        if (xid == id && when == taken - 1) hit_before = 1'b1;
        if (xid == id && when == taken) hit_taken = 1'b1;
        if (xid == id && when == taken + 1) hit_next = 1'b1;
        if (xid == id && when == taken + 2) hit_after = 1'b1;
      end
    end
    if (!(hit_before && hit_taken && hit_next && hit_after))
      fail($sformatf("edges not reached: before %0d taken %0d next %0d after %0d", hit_before,
                     hit_taken, hit_next, hit_after));
    if (err_q.size() != 0) fail("error event for owed headers");
  endtask

  // Only an owner writeback that is taken is announced, with its sender and id: a beat 0 once it
  // is written, or a header-only flit. IO data, victims, copies for the mirror, beats 1 and
  // refused flits are not.
  task automatic test_wb_event_other();
    logic [ADDR_W-1:0] a, p;
    logic [DATA_W-1:0] d0, d1;
    start(1'b1);
    owner_tables();
    a = line_for(SLICE);
    p = line_for(PARTNER);
    d0 = random_data();
    d1 = random_data();
    wr_q.delete();
    wr_cycle_q.delete();
    clear_wb_events();

    // Beat 0 waiting for the write port
    ready_percent = 0;
    wait_cycles(2);
    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 0, 1'b0, 1'b0, d0));
    wait_cycles(6);
    if (wb_event_q.size() != 0) fail("writeback announced before its beat 0 was written");
    ready_percent = 100;
    wait_cycles(6);
    if (wr_q.size() != 1) fail("beat 0 not written");
    if (wb_event_q.size() != 1 || wb_event_cycle_q[0] != wr_cycle_q[0] + 1)
      fail("writeback not announced in the cycle after its beat 0 was written");
    expect_wb_event(3, 9, "beat 0 written");

    send_dat(make_dat(DAT_INV_WB, 6, 9, a, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(DAT_INV_WB, 13, 70, a, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(DAT_DGD_WB, 5, 9, a, 0, 1'b1, 1'b0, '0));
    send_dat(make_dat(DAT_IO_WR_DATA, 4, 12, a, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(DAT_VICTIM_WB, 7, 9, a, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(DAT_INV_WB, 2, 9, p, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(DAT_DGD_WB, 11, 10, a, 0, 1'b0, 1'b0, d0));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 11, DAT_DGD_WB, "beat 0 for another agent's id");
    wait_cycles(10);
    if (wr_q.size() != 4 || trk_dat_q.size() != 1 || min_dat_q.size() != 1)
      fail("beats 0 not taken");
    expect_wb_event(6, 9, "second owner to the same id");
    expect_wb_event(13, 70, "owner to its eviction id");
    expect_wb_event(5, 9, "header-only writeback");
    if (wb_event_q.size() != 0)
      fail($sformatf("writeback event for agent %0d id %0d, which is no taken writeback",
                     wb_event_q[0].src, wb_event_q[0].xid));

    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 1, 1'b0, 1'b0, d1));
    send_dat(make_dat(DAT_INV_WB, 6, 9, a, 1, 1'b0, 1'b0, d1));
    send_dat(make_dat(DAT_INV_WB, 13, 70, a, 1, 1'b0, 1'b0, d1));
    send_dat(make_dat(DAT_IO_WR_DATA, 4, 12, a, 1, 1'b0, 1'b0, d1));
    send_dat(make_dat(DAT_VICTIM_WB, 7, 9, a, 1, 1'b0, 1'b0, d1));
    send_dat(make_dat(DAT_INV_WB, 2, 9, p, 1, 1'b0, 1'b0, d1));
    send_dat(make_dat(DAT_DGD_WB, 11, 10, a, 1, 1'b0, 1'b0, d1));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 11, DAT_DGD_WB, "beat 1 for another agent's id");
    wait_cycles(20);
    if (wr_q.size() != 10 || trk_dat_q.size() != 5 || vic_q.size() != 1 || min_dat_q.size() != 2)
      fail($sformatf("beats 1: %0d writes, %0d notices, %0d victims, %0d copies", wr_q.size(),
                     trk_dat_q.size(), vic_q.size(), min_dat_q.size()));
    if (wb_event_q.size() != 0) fail("beat 1 announced as a writeback");

    // A writeback whose beat 1 is dropped is announced once, for its beat 0
    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(DAT_DGD_WB, 3, 50, a, 1, 1'b0, 1'b0, d1));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_DGD_WB, "beat 1 to an unknown id");
    wait_cycles(10);
    expect_wb_event(3, 9, "beat 0 before a dropped beat 1");
    if (wb_event_q.size() != 0) fail("dropped beat 1 announced");
    if (err_q.size() != 0) fail("extra error event");
  endtask

  // The entry learns of a taken writeback a cycle late, and of a header-only one by its header a
  // cycle late, so ingress itself refuses a beat 0 or header-only writeback of the same agent and
  // id that follows a header-only one at once. The lookup model here would find a line for it.
  task automatic test_wb_again();
    logic [ADDR_W-1:0] a;
    logic [DATA_W-1:0] d0, d1;
    dat_t h;
    start(1'b1);
    owner_tables();
    ready_percent = 100;
    a = line_for(SLICE);
    d0 = random_data();
    d1 = random_data();

    // Header-only, then a writeback with data
    wr_q.delete();
    trk_dat_q.delete();
    clear_wb_events();
    h = make_dat(DAT_DGD_WB, 3, 9, a, 0, 1'b1, 1'b0, '0);
    send_dat(h);
    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 1, 1'b0, 1'b0, d1));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_DGD_WB, "beat 0 right behind a header-only one");
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_DGD_WB, "its beat 1");
    wait_cycles(10);
    if (wr_q.size() != 0) fail("second writeback written into the line");
    if (trk_dat_q.size() != 1 || trk_dat_q[0] !== header_of(h)) fail("header-only writeback lost");
    expect_wb_event(3, 9, "header-only writeback");
    if (wb_event_q.size() != 0) fail("refused writeback announced");

    // Two header-only ones
    trk_dat_q.delete();
    h = make_dat(DAT_INV_WB, 3, 70, a, 0, 1'b1, 1'b0, '0);
    send_dat(h);
    send_dat(h);
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_INV_WB, "header-only right behind another");
    wait_cycles(10);
    if (trk_dat_q.size() != 1) fail($sformatf("%0d headers passed, expected one", trk_dat_q.size()));
    expect_wb_event(3, 70, "first header-only writeback");
    if (wb_event_q.size() != 0) fail("refused header announced");

    // Another id, and another agent, right behind are taken
    wr_q.delete();
    trk_dat_q.delete();
    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 0, 1'b1, 1'b0, '0));
    send_dat(make_dat(DAT_INV_WB, 3, 70, a, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(DAT_INV_WB, 3, 70, a, 1, 1'b0, 1'b0, d1));
    send_dat(make_dat(DAT_DGD_WB, 6, 9, a, 0, 1'b1, 1'b0, '0));
    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 0, 1'b1, 1'b0, '0));
    wait_cycles(10);
    if (wr_q.size() != 2 || trk_dat_q.size() != 4)
      fail($sformatf("%0d beats and %0d headers taken, expected 2 and 4", wr_q.size(),
                     trk_dat_q.size()));
    check_write(wr_q[0], 40, 0, d0, '1, 1'b1, 1'b0, "writeback to another id, beat 0");
    check_write(wr_q[1], 40, 1, d1, '1, 1'b1, 1'b0, "writeback to another id, beat 1");
    expect_wb_event(3, 9, "header-only");
    expect_wb_event(3, 70, "another id");
    expect_wb_event(6, 9, "another agent");
    expect_wb_event(3, 9, "same agent and id two flits later");
    if (err_q.size() != 0) fail("writeback to another id or from another agent refused");
  endtask

  // The defect's orders at ingress: beat 0 is written and announced, a beat 1 of another message
  // ends it and is dropped, the owner's ack goes on to the entry unflagged, and the owner's own
  // beat 1 is dropped as out of order. Nothing but beat 0 reaches the line and no header goes to
  // the entry. A whole writeback to another id in between is taken as usual.
  task automatic ended_wb(int src, int opc, int id, int other_id, int buf_line, bit legit,
                          string what);
    logic [ADDR_W-1:0] a;
    logic [DATA_W-1:0] d0, d1;
    int ack;
    a = line_for(SLICE);
    d0 = random_data();
    d1 = random_data();
    ack = (opc == DAT_DGD_WB) ? RSP_DGD_ACK : RSP_INV_ACK;
    wr_q.delete();
    wr_cycle_q.delete();
    trk_dat_q.delete();
    ack_q.delete();
    ack_cycle_q.delete();
    clear_wb_events();
    fork
      begin
        send_dat(make_dat(opc, src, id, a, 0, 1'b0, 1'b0, d0));
        send_dat(make_dat(opc, src, other_id, a, 1, 1'b0, 1'b0, random_data()));
      end
      begin
        wait_cycles(4);
        send_rsp(make_rsp(ack, src, id, a));
      end
    join
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, src, opc, {what, ": beat 1 of another id"});
    if (legit) begin
      send_dat(make_dat(DAT_DGD_WB, src, 11, a, 0, 1'b0, 1'b0, random_data()));
      send_dat(make_dat(DAT_DGD_WB, src, 11, a, 1, 1'b0, 1'b0, random_data()));
    end
    wait_cycles(36);
    send_dat(make_dat(opc, src, id, a, 1, 1'b0, 1'b0, d1));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, src, opc, {what, ": own beat 1 after the end"});
    wait_cycles(10);
    if (wr_q.size() != (legit ? 3 : 1))
      fail($sformatf("%s: %0d beats written", what, wr_q.size()));
    check_write(wr_q[0], buf_line, 0, d0, '1, 1'b1, 1'b0, {what, ": beat 0"});
    if (legit && (wr_q[1].line != 6'd32 || wr_q[2].line != 6'd32 || trk_dat_q.size() != 1 ||
        trk_dat_q[0][DAT_XID_LSB+:7] != 7'd11))
      fail({what, ": writeback to another id not taken whole"});
    if (!legit && trk_dat_q.size() != 0) fail({what, ": header of an ended writeback passed"});
    expect_wb_event(src, id, {what, ": beat 0"});
    if (legit) expect_wb_event(src, 11, {what, ": writeback to another id"});
    if (wb_event_q.size() != 0) fail({what, ": extra writeback event"});
    // The entry refuses the ack by its own record, which it holds by then
    if (ack_q.size() != 1) fail($sformatf("%s: %0d acks passed", what, ack_q.size()));
    if (ack_cycle_q[0] < wr_cycle_q[0] + 2) fail({what, ": ack came before the entry's record"});
    if (ack_q[0].wb_open !== 1'b0) fail({what, ": ack flagged after the event"});
    if (err_q.size() != 0) fail({what, ": extra error event"});
  endtask

  task automatic test_wb_ended();
    start(1'b1);
    owner_tables();
    ready_percent = 100;
    trk_buf_table[0] = 6'd30;
    trk_ok_table[0] = 1'b1;
    trk_buf_table[1] = 6'd31;
    trk_ok_table[1] = 1'b1;
    trk_buf_table[11] = 6'd32;
    trk_ok_table[11] = 1'b1;
    trk_buf_table[64] = 6'd41;
    trk_ok_table[64] = 1'b1;
    trk_buf_table[65] = 6'd42;
    trk_ok_table[65] = 1'b1;
    ended_wb(5, DAT_DGD_WB, 0, 1, 30, 1'b0, "DgdWB");
    ended_wb(3, DAT_INV_WB, 64, 65, 41, 1'b0, "eviction InvWB");
    ended_wb(5, DAT_DGD_WB, 0, 1, 30, 1'b1, "DgdWB with another writeback between");
  endtask

  function automatic dat_t to_node(dat_t f, int node);
    dat_t g;
    g = f;
    g[DAT_TGT_LSB+:6] = node[5:0];
    return g;
  endfunction

  task automatic expect_whole(int src, int opc, int id, logic [ADDR_W-1:0] addr, int buf_line,
                              bit merge, string what);
    logic [DATA_W-1:0] d0, d1;
    d0 = random_data();
    d1 = random_data();
    wr_q.delete();
    trk_dat_q.delete();
    send_dat(make_dat(opc, src, id, addr, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(opc, src, id, addr, 1, 1'b0, 1'b0, d1));
    wait_cycles(20);
    if (wr_q.size() != 2 || trk_dat_q.size() != 1)
      fail($sformatf("%s: %0d beats written, %0d notices", what, wr_q.size(), trk_dat_q.size()));
    check_write(wr_q[0], buf_line, 0, d0, '1, merge, 1'b0, {what, ", beat 0"});
    check_write(wr_q[1], buf_line, 1, d1, '1, merge, 1'b0, {what, ", beat 1"});
    if (err_q.size() != 0) fail({what, ": error event"});
  endtask

  // A beat 1 that comes in order is dropped for its id or target. Its sender's next message
  // starts at beat 0 and is taken whole.
  task automatic test_beat_after_drop();
    logic [ADDR_W-1:0] a;
    logic [DATA_W-1:0] e0, e1;
    start(1'b1);
    owner_tables();
    trk_buf_table[5] = 6'd44;
    trk_ok_table[5]  = 1'b1;
    ready_percent = 80;
    a = line_for(SLICE);

    // Owner writeback whose beat 1 names an id with no tracker
    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 0, 1'b0, 1'b0, random_data()));
    send_dat(make_dat(DAT_DGD_WB, 3, 50, a, 1, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_DGD_WB, "beat 1 to an unknown id");
    expect_whole(3, DAT_DGD_WB, 9, a, 33, 1'b1, "DgdWB after a beat 1 to an unknown id");

    // Owner writeback to an eviction entry whose beat 1 goes to another node
    send_dat(make_dat(DAT_INV_WB, 3, 70, a, 0, 1'b0, 1'b0, random_data()));
    send_dat(to_node(make_dat(DAT_INV_WB, 3, 70, a, 1, 1'b0, 1'b0, random_data()), 40));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_INV_WB, "beat 1 to another node");
    expect_whole(3, DAT_INV_WB, 70, a, 40, 1'b1, "InvWB after a beat 1 to another node");

    // IO write data
    send_dat(make_dat(DAT_IO_WR_DATA, 4, 12, a, 0, 1'b0, 1'b0, random_data()));
    send_dat(make_dat(DAT_IO_WR_DATA, 4, 13, a, 1, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 4, DAT_IO_WR_DATA, "IO beat 1 to an unknown id");
    expect_whole(4, DAT_IO_WR_DATA, 12, a, 21, 1'b0, "IoWrData after a dropped beat 1");

    // Victim: the staged beat is abandoned
    wr_q.delete();
    vic_q.delete();
    send_dat(make_dat(DAT_VICTIM_WB, 7, 0, a, 0, 1'b0, 1'b0, random_data()));
    send_dat(to_node(make_dat(DAT_VICTIM_WB, 7, 0, a, 1, 1'b0, 1'b0, random_data()), 40));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 7, DAT_VICTIM_WB, "victim beat 1 to another node");
    e0 = random_data();
    e1 = random_data();
    send_dat(make_dat(DAT_VICTIM_WB, 7, 0, a, 0, 1'b0, 1'b0, e0));
    send_dat(make_dat(DAT_VICTIM_WB, 7, 0, a, 1, 1'b0, 1'b0, e1));
    wait_cycles(20);
    if (wr_q.size() != 2 || vic_q.size() != 1) fail("victim after a dropped beat 1");
    check_write(wr_q[0], vic_q[0].buf_line, 1, e1, '1, 1'b0, 1'b0, "victim beat 1");
    check_write(wr_q[1], vic_q[0].buf_line, 0, e0, '1, 1'b0, 1'b0, "victim staged beat 0");
    if (err_q.size() != 0) fail("victim after a dropped beat 1 logged");

    // The partner's recovery data, with beat 1 to an unknown id and then a HomeData beat 1
    send_dat(make_dat(DAT_RECOVERY_DATA, PARTNER_NODE, 5, a, 0, 1'b0, 1'b0, random_data()));
    send_dat(make_dat(DAT_RECOVERY_DATA, PARTNER_NODE, 6, a, 1, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, PARTNER_NODE, DAT_RECOVERY_DATA,
               "recovery beat 1 to an unknown id");
    expect_whole(PARTNER_NODE, DAT_RECOVERY_DATA, 5, a, 44, 1'b0,
                 "RecoveryData after a dropped beat 1");
    send_dat(make_dat(DAT_RECOVERY_DATA, PARTNER_NODE, 5, a, 0, 1'b0, 1'b0, random_data()));
    send_dat(make_dat(DAT_HOME_DATA, PARTNER_NODE, 5, a, 1, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, PARTNER_NODE, DAT_HOME_DATA,
               "HomeData beat 1 of a home line");
    expect_whole(PARTNER_NODE, DAT_RECOVERY_DATA, 5, a, 44, 1'b0,
                 "RecoveryData after a dropped HomeData beat");
  endtask

  // A beat 0 that is dropped takes its beat 1 with it, even where beat 1 alone would pass the
  // lookup, so that no line is written with half a message
  task automatic test_beat0_dropped();
    logic [ADDR_W-1:0] a;
    logic [DATA_W-1:0] e0, e1;
    start(1'b1);
    owner_tables();
    ready_percent = 80;
    a = line_for(SLICE);

    // Owner writeback whose beat 0 names an id with no tracker
    wr_q.delete();
    trk_dat_q.delete();
    send_dat(make_dat(DAT_DGD_WB, 3, 50, a, 0, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_DGD_WB, "beat 0 to an unknown id");
    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 1, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_DGD_WB, "beat 1 after a dropped beat 0");
    wait_cycles(10);
    if (wr_q.size() != 0 || trk_dat_q.size() != 0) fail("beat 1 of a dropped beat 0 written");
    expect_whole(3, DAT_DGD_WB, 9, a, 33, 1'b1, "DgdWB after a dropped beat 0");

    // Eviction writeback whose beat 0 goes to another node
    wr_q.delete();
    trk_dat_q.delete();
    send_dat(to_node(make_dat(DAT_INV_WB, 3, 70, a, 0, 1'b0, 1'b0, random_data()), 40));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_INV_WB, "beat 0 to another node");
    send_dat(make_dat(DAT_INV_WB, 3, 70, a, 1, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_INV_WB, "eviction beat 1 after a dropped beat 0");
    wait_cycles(10);
    if (wr_q.size() != 0 || trk_dat_q.size() != 0) fail("eviction beat 1 of a dropped beat 0 written");
    expect_whole(3, DAT_INV_WB, 70, a, 40, 1'b1, "InvWB after a dropped beat 0");

    // IO write data whose beat 0 names an id with no tracker
    wr_q.delete();
    trk_dat_q.delete();
    send_dat(make_dat(DAT_IO_WR_DATA, 4, 13, a, 0, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 4, DAT_IO_WR_DATA, "IO beat 0 to an unknown id");
    send_dat(make_dat(DAT_IO_WR_DATA, 4, 12, a, 1, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 4, DAT_IO_WR_DATA, "IO beat 1 after a dropped beat 0");
    wait_cycles(10);
    if (wr_q.size() != 0 || trk_dat_q.size() != 0) fail("IO beat 1 of a dropped beat 0 written");
    expect_whole(4, DAT_IO_WR_DATA, 12, a, 21, 1'b0, "IoWrData after a dropped beat 0");

    // IO write data whose beat 1 never comes, then a writeback of the same agent whose beat 0 is
    // dropped as out of order and whose beat 1 would pass its own lookup
    wr_q.delete();
    trk_dat_q.delete();
    send_dat(make_dat(DAT_IO_WR_DATA, 3, 12, a, 0, 1'b0, 1'b0, random_data()));
    wait_cycles(10);
    if (wr_q.size() != 1) fail("IO beat 0 not taken");
    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 0, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_DGD_WB, "beat 0 while IO beat 1 is owed");
    send_dat(make_dat(DAT_DGD_WB, 3, 9, a, 1, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_DGD_WB, "beat 1 of another id");
    wait_cycles(10);
    if (wr_q.size() != 1 || trk_dat_q.size() != 0) fail("beat 1 of another id written");
    expect_whole(3, DAT_DGD_WB, 9, a, 33, 1'b1, "DgdWB after a beat 1 of another id");

    // The same with one id and another opcode
    wr_q.delete();
    trk_dat_q.delete();
    send_dat(make_dat(DAT_IO_WR_DATA, 3, 12, a, 0, 1'b0, 1'b0, random_data()));
    wait_cycles(10);
    if (wr_q.size() != 1) fail("IO beat 0 not taken, second time");
    send_dat(make_dat(DAT_INV_WB, 3, 12, a, 1, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 3, DAT_INV_WB, "beat 1 of another opcode");
    wait_cycles(10);
    if (wr_q.size() != 1 || trk_dat_q.size() != 0) fail("beat 1 of another opcode written");
    expect_whole(3, DAT_DGD_WB, 9, a, 33, 1'b1, "DgdWB after a beat 1 of another opcode");

    // Victim whose beat 0 goes to another node
    wr_q.delete();
    vic_q.delete();
    send_dat(to_node(make_dat(DAT_VICTIM_WB, 7, 0, a, 0, 1'b0, 1'b0, random_data()), 40));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 7, DAT_VICTIM_WB, "victim beat 0 to another node");
    send_dat(make_dat(DAT_VICTIM_WB, 7, 0, a, 1, 1'b0, 1'b0, random_data()));
    expect_err(err_q, ERR_DAT_UNEXPECTED, a, 7, DAT_VICTIM_WB, "victim beat 1 after a dropped beat 0");
    e0 = random_data();
    e1 = random_data();
    send_dat(make_dat(DAT_VICTIM_WB, 7, 0, a, 0, 1'b0, 1'b0, e0));
    send_dat(make_dat(DAT_VICTIM_WB, 7, 0, a, 1, 1'b0, 1'b0, e1));
    wait_cycles(20);
    if (wr_q.size() != 2 || vic_q.size() != 1) fail("victim after a dropped beat 0");
    check_write(wr_q[0], vic_q[0].buf_line, 1, e1, '1, 1'b0, 1'b0, "victim beat 1");
    check_write(wr_q[1], vic_q[0].buf_line, 0, e0, '1, 1'b0, 1'b0, "victim staged beat 0");
    if (err_q.size() != 0) fail("victim after a dropped beat 0 logged");
  endtask

  task automatic test_rsp_snp();
    logic [ADDR_W-1:0] a, p;
    rsp_t r;
    snp_t s;
    dat_t f0, f1;
    start(1'b1);
    ready_percent = 80;
    a = line_for(SLICE);
    p = line_for(PARTNER);
    r = make_rsp(RSP_INV_ACK, 2, 5, a);
    send_rsp(r);
    wait_cycles(6);
    if (trk_rsp_q.size() != 1 || trk_rsp_q[0] !== r) fail("InvAck not routed to the trackers");
    void'(trk_rsp_q.pop_front());
    r = make_rsp(RSP_COMP_ACK, 2, 70, a);
    send_rsp(r);
    expect_err(err_q, ERR_RSP_UNEXPECTED, a, 2, RSP_COMP_ACK, "CompAck for an eviction id");
    r = make_rsp(RSP_DGD_ACK, 40, 3, a);
    send_rsp(r);
    expect_err(err_q, ERR_RSP_UNEXPECTED, a, 40, RSP_DGD_ACK, "ack from a slice");
    r = make_rsp(RSP_RETRY, 2, 3, a);
    send_rsp(r);
    expect_err(err_q, ERR_RSP_UNEXPECTED, a, 2, RSP_RETRY, "opcode");
    r = make_rsp(RSP_MIRROR_ACK, PARTNER_NODE, 0, '0);
    r[RSP_CREDITS_LSB+:6] = 6'd4;
    send_rsp(r);
    wait_cycles(6);
    if (mout_rsp_q.size() != 1 || mout_rsp_q[0] !== r || trk_rsp_q.size() != 0)
      fail("MirrorAck routing");
    void'(mout_rsp_q.pop_front());
    // The trackers decide whether a FillFail was awaited, so ingress logs none of them
    r = make_rsp(RSP_FILL_FAIL, PARTNER_NODE, 3, a);
    send_rsp(r);
    wait_cycles(6);
    if (err_q.size() != 0) fail("FillFail logged at ingress");
    if (mout_rsp_q.size() != 0 || trk_rsp_q.size() != 1 || trk_rsp_q[0] !== r)
      fail("FillFail routing");
    void'(trk_rsp_q.pop_front());
    r = make_rsp(RSP_FILL_FAIL, PARTNER_NODE, 70, a);
    send_rsp(r);
    expect_err(err_q, ERR_RSP_UNEXPECTED, a, PARTNER_NODE, RSP_FILL_FAIL, "FillFail for an eviction id");
    if (mout_rsp_q.size() != 0 || trk_rsp_q.size() != 0) fail("FillFail for an eviction id routed");
    s = make_rec(REC_GRANT, PARTNER_NODE, p);
    send_snp(s);
    wait_cycles(8);
    if (min_snp_q.size() != 1 || min_snp_q[0] !== s) fail("record not routed to the mirror");
    void'(min_snp_q.pop_front());
    s = make_rec(REC_GRANT, 3, p);
    send_snp(s);
    expect_err(err_q, ERR_SNP_UNEXPECTED, p, 3, REC_GRANT, "record from an agent");
    s = make_rec(SNP_INV, PARTNER_NODE, p);
    send_snp(s);
    expect_err(err_q, ERR_SNP_UNEXPECTED, p, PARTNER_NODE, SNP_INV, "snoop to a slice");
    // Writeback copies for the mirror pass whole
    f0 = make_dat(DAT_VICTIM_WB, 1, 0, p, 0, 1'b0, 1'b0, random_data());
    f1 = make_dat(DAT_VICTIM_WB, 1, 0, p, 1, 1'b0, 1'b0, random_data());
    send_dat(f0);
    send_dat(f1);
    wait_cycles(10);
    if (min_dat_q.size() != 2 || min_dat_q[0] !== f0 || min_dat_q[1] !== f1)
      fail("mirror copy not passed whole");
    wait_cycles(10);
    if (err_q.size() != 0 || trk_rsp_q.size() != 0 || mout_rsp_q.size() != 0) fail("extra output");
  endtask

  // ---------------------------------------------------------------------
  // Open request limit, with the final answers reported as egress would

  task automatic close_answers(int rsp_agent, int dat_agent);
    close_rsp_valid = (rsp_agent >= 0);
    close_rsp_agent = rsp_agent[AGENT_W-1:0];
    close_dat_valid = (dat_agent >= 0);
    close_dat_agent = dat_agent[AGENT_W-1:0];
    @(negedge clk);
    close_rsp_valid = 1'b0;
    close_dat_valid = 1'b0;
  endtask

  task automatic expect_final(bit final_bit, string what);
    if (rsp_final_q.size() == 0) fail({what, ": answer without its final marker"});
    if (rsp_final_q.pop_front() != final_bit)
      fail($sformatf("%s: final marker should be %0d", what, final_bit));
  endtask

  task automatic expect_taken(req_t f, string what);
    int waited = 0;
    send_req(f);
    while (pipe_q.size() == 0 && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    if (pipe_q.size() == 0) fail({what, ": request did not reach the pipe"});
    if (pipe_q.pop_front() !== f) fail({what, ": header changed"});
    wait_cycles(2);
    if (rsp_q.size() != 0 || err_q.size() != 0) fail({what, ": request answered or logged"});
  endtask

  task automatic expect_too_many(req_t f, string what);
    int agent;
    agent = int'(f[REQ_SRC_LSB+:6]);
    send_req(f);
    expect_answer(rsp_q, RSP_ERR_RESP, agent, int'(f[REQ_TXN_LSB+:8]), 0, f[REQ_ADDR_LSB+:52],
                  RSP_ERR_TOO_MANY, 0, what);
    expect_final(1'b0, what);
    expect_err(err_q, ERR_REQ_TOO_MANY, f[REQ_ADDR_LSB+:52], agent, int'(f[REQ_OPC_LSB+:4]), what);
    wait_cycles(4);
    expect_quiet(what);
  endtask

  task automatic test_open_limit();
    req_t f;
    logic [ADDR_W-1:0] a;
    start(1'b1);
    ready_percent = 100;
    rsv_percent   = 0;

    // Eight open, the ninth is refused
    for (int n = 0; n < 8; n++)
      expect_taken(make_req(n % 2 ? REQ_RD_OWN : REQ_RD_SHARED, 4, 60 + n, line_for(SLICE)),
                   $sformatf("request %0d", n));
    expect_too_many(make_req(REQ_RD_SHARED, 4, 70, line_for(SLICE)), "ninth request");
    expect_too_many(make_req(REQ_WR_IO, 4, 71, line_for(SLICE)) | (req_t'(1) << REQ_MASK_LSB),
                    "ninth WrIO");

    // Earlier checks still decide first
    a = line_for(9);
    send_req(make_req(REQ_RD_SHARED, 4, 72, a));
    expect_answer(rsp_q, RSP_ERR_RESP, 4, 72, 0, a, RSP_ERR_WRONG_HOME, 32 + 9, "wrong home at limit");
    expect_final(1'b0, "wrong home at limit");
    expect_err(err_q, ERR_REQ_WRONG_SLICE, a, 4, REQ_RD_SHARED, "wrong home at limit");

    // CleanEvict and a resend are not held to the limit, other agents are free
    expect_taken(make_req(REQ_CLEAN_EVICT, 4, 73, line_for(SLICE)), "CleanEvict at limit");
    f = make_req(REQ_RD_OWN, 4, 61, line_for(SLICE));
    f[REQ_RESEND_LSB] = 1'b1;
    f[REQ_RSV_TRK_LSB+:6] = 6'd12;
    expect_taken(f, "resend at limit");
    expect_taken(make_req(REQ_RD_SHARED, 9, 74, line_for(SLICE)), "other agent");

    // Retry does not close a request
    a = line_for(SLICE);
    report(4, 62, a);
    expect_answer(rsp_q, RSP_RETRY, 4, 62, 0, a, 0, 0, "Retry");
    expect_final(1'b0, "Retry");
    expect_too_many(make_req(REQ_RD_SHARED, 4, 75, line_for(SLICE)), "after Retry");

    // Its RetryGrant empties the list again
    rsv_percent = 100;
    wait_reservations(1, "grant after Retry");
    rsv_percent = 0;
    void'(rsv_q.pop_front());
    expect_answer(rsp_q, RSP_RETRY_GRANT, 4, 62, 0, a, 0, 0, "RetryGrant");
    expect_final(1'b0, "RetryGrant");

    // Answers to other agents leave agent 4 full
    close_answers(9, 3);
    wait_cycles(2);
    expect_too_many(make_req(REQ_RD_SHARED, 4, 76, line_for(SLICE)), "after other answers");

    // One final answer opens one place
    close_answers(4, -1);
    wait_cycles(2);
    expect_taken(make_req(REQ_RD_SHARED, 4, 77, line_for(SLICE)), "after one answer");
    expect_too_many(make_req(REQ_RD_SHARED, 4, 78, line_for(SLICE)), "full again");

    // An RSP and a DAT answer in one cycle open two
    close_answers(4, 4);
    wait_cycles(2);
    expect_taken(make_req(REQ_RD_SHARED, 4, 79, line_for(SLICE)), "first after two answers");
    expect_taken(make_req(REQ_RD_OWN, 4, 80, line_for(SLICE)), "second after two answers");
    expect_too_many(make_req(REQ_RD_SHARED, 4, 81, line_for(SLICE)), "full after two");

    // A resend counts once: with seven open, a resend and one new request fit
    close_answers(-1, 4);
    wait_cycles(2);
    f = make_req(REQ_RD_SHARED, 4, 63, line_for(SLICE));
    f[REQ_RESEND_LSB] = 1'b1;
    f[REQ_RSV_TRK_LSB+:6] = 6'd40;
    expect_taken(f, "resend with seven open");
    expect_taken(make_req(REQ_RD_SHARED, 4, 82, line_for(SLICE)), "eighth after resend");
    expect_too_many(make_req(REQ_RD_SHARED, 4, 83, line_for(SLICE)), "ninth after resend");

    // Every request closed, then more answers than requests: the count stays at zero
    for (int n = 0; n < 4; n++) close_answers(4, 4);
    close_answers(4, 4);
    close_answers(4, -1);
    wait_cycles(2);
    for (int n = 0; n < 8; n++)
      expect_taken(make_req(REQ_RD_SHARED, 4, 90 + n, line_for(SLICE)), $sformatf("refill %0d", n));
    expect_too_many(make_req(REQ_RD_SHARED, 4, 98, line_for(SLICE)), "ninth after refill");

    // An error answer to a resend closes its request, one to a new request does not
    a = line_for(9);
    f = make_req(REQ_RD_OWN, 4, 90, a);
    f[REQ_RESEND_LSB] = 1'b1;
    f[REQ_RSV_TRK_LSB+:6] = 6'd7;
    send_req(f);
    expect_answer(rsp_q, RSP_ERR_RESP, 4, 90, 0, a, RSP_ERR_WRONG_HOME, 32 + 9, "resend refused");
    expect_final(1'b1, "resend refused");
    expect_err(err_q, ERR_REQ_WRONG_SLICE, a, 4, REQ_RD_OWN, "resend refused");
    close_answers(-1, 4);
    wait_cycles(2);
    expect_taken(make_req(REQ_RD_SHARED, 4, 99, line_for(SLICE)), "after refused resend");
    expect_too_many(make_req(REQ_RD_SHARED, 4, 100, line_for(SLICE)), "full after refused resend");

    // A ninth retry list entry is refused and its answer closes the request
    for (int n = 0; n < 9; n++) begin
      a = line_for(SLICE);
      report(11, 100 + n, a);
      expect_answer(rsp_q, n < 8 ? RSP_RETRY : RSP_ERR_RESP, 11, 100 + n, 0, a,
                    n < 8 ? RSP_ERR_NONE : RSP_ERR_TOO_MANY, 0, "retry list entry");
      expect_final(n == 8, "retry list entry");
    end
    expect_err(err_q, ERR_REQ_TOO_MANY, a, 11, 108, "ninth list entry");
    wait_cycles(4);
    expect_quiet("end of test");
  endtask

  // ---------------------------------------------------------------------
  // Failover

  // The drain answers every held header Retry, so the model's entries all become refused in place
  task automatic model_convert(ref entry_t held[$]);
    for (int k = 0; k < AGENTS; k++) begin
      for (int i = 0; i < model_list[k].size(); i++) begin
        if (!model_list[k][i].refused) begin
          held.push_back(model_list[k][i]);
          model_list[k][i].refused = 1'b1;
        end
      end
    end
  endtask

  // Retry answers for the given entries, each agent's in the order given and any order between
  // agents
  task automatic expect_retries(entry_t want[$], string what);
    int waited = 0;
    while (rsp_q.size() < want.size() && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(4);
    if (rsp_q.size() != want.size())
      fail($sformatf("%s: %0d answers, expected %0d", what, rsp_q.size(), want.size()));
    for (int k = 0; k < AGENTS; k++) begin
      int next = 0;
      foreach (rsp_q[i]) begin
        if (int'(rsp_q[i][RSP_TGT_LSB+:6]) == k) begin
          while (next < want.size() && int'(want[next].flit[REQ_SRC_LSB+:6]) != k) next++;
          if (next == want.size()) fail($sformatf("%s: extra answer to agent %0d", what, k));
          if (rsp_q[i][RSP_OPC_LSB+:5] != RSP_RETRY || int'(rsp_q[i][RSP_TXN_LSB+:8]) != want[next].txn
              || rsp_q[i][RSP_ADDR_LSB+:52] != want[next].addr || rsp_final_q[i])
            fail($sformatf("%s: agent %0d got opc %0d txn %0d, expected Retry of txn %0d", what, k,
                           rsp_q[i][RSP_OPC_LSB+:5], rsp_q[i][RSP_TXN_LSB+:8], want[next].txn));
          next++;
        end
      end
    end
    rsp_q.delete();
    rsp_final_q.delete();
  endtask

  // An error response found anywhere among the answers, checked in every field
  task automatic take_error(int agent, int txn, logic [ADDR_W-1:0] addr, int err, int node,
                            bit final_bit, string what);
    int waited = 0;
    int found = -1;
    while (found < 0 && waited < 400) begin
      foreach (rsp_q[i]) begin
        if (found < 0 && rsp_q[i][RSP_OPC_LSB+:5] == RSP_ERR_RESP
            && rsp_q[i][RSP_TGT_LSB+:6] == agent[5:0] && rsp_q[i][RSP_TXN_LSB+:8] == txn[7:0])
          found = i;
      end
      if (found < 0) begin
        @(negedge clk);
        waited++;
      end
    end
    if (found < 0) fail({what, ": error response missing"});
    if (rsp_q[found][RSP_ADDR_LSB+:52] != addr || rsp_q[found][RSP_ERR_LSB+:3] != err[2:0]
        || rsp_q[found][RSP_NODE_LSB+:6] != node[5:0] || rsp_q[found][RSP_XID_LSB+:7] != 0
        || rsp_q[found][RSP_SRC_LSB+:6] != OWN_NODE[5:0] || rsp_final_q[found] != final_bit)
      fail($sformatf("%s: error %0d node %0d final %0d", what, rsp_q[found][RSP_ERR_LSB+:3],
                     rsp_q[found][RSP_NODE_LSB+:6], rsp_final_q[found]));
    rsp_q.delete(found);
    rsp_final_q.delete(found);
  endtask

  // Every list entry is granted in turn, each agent's oldest first
  task automatic grant_all(string what);
    rsv_t g;
    while (model_size() != 0) begin
      wait_reservations(1, what);
      check_reservations();
      while (expect_grant.size() != 0) begin
        g = expect_grant.pop_front();
        take_answer(RSP_RETRY_GRANT, g.agent, g.txn, g.trk, g.addr, what);
      end
    end
    settle(10);
    expect_list_empty(what);
  endtask

  task automatic expect_nothing_offered(int cycles, string what);
    wait_cycles(cycles);
    if (rsv_q.size() != 0) fail({what, ": reservation offered during the drain"});
    if (pipe_q.size() != 0) fail({what, ": header sent to the pipe during the drain"});
  endtask

  // The held headers are answered Retry when the drain starts and become refused entries behind
  // the refused one already there. Nothing is reserved while the drain runs, even with trackers
  // free. New requests are answered Retry and join their lists, and CleanEvict still passes. When
  // the drain ends without a handover every entry gets its RetryGrant.
  task automatic test_drain_held();
    int agents[3] = '{3, 7, 12};
    entry_t held[$];
    entry_t fresh[$];
    req_t f;
    logic [ADDR_W-1:0] a;
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 0;
    pipe_ing_credit_ok = 1'b0;
    a = line_for(SLICE);
    report(3, 1, a);
    model_refuse(3, 1, a);
    expect_answer(rsp_q, RSP_RETRY, 3, 1, 0, a, 0, 0, "Retry before the drain");
    expect_final(1'b0, "Retry before the drain");
    foreach (agents[k]) begin
      for (int n = 0; n < 3; n++) begin
        f = make_req(n == 1 ? REQ_RD_OWN : REQ_RD_SHARED, agents[k], agents[k] * 10 + n,
                     line_for(SLICE));
        model_hold(f);
        send_req(f);
      end
    end
    wait_cycles(10);
    if (rsp_q.size() != 0 || pipe_q.size() != 0 || rsv_q.size() != 0) fail("held header left the list");
    rsv_percent = 100;
    pipe_ing_credit_ok = 1'b1;
    fo_draining = 1'b1;
    model_convert(held);
    expect_retries(held, "held headers at the drain");
    expect_nothing_offered(40, "held headers");
    // New requests during the drain
    for (int n = 0; n < 4; n++) begin
      entry_t e;
      f = make_req(REQ_RD_SHARED, n < 2 ? 7 : 20, 100 + n, line_for(SLICE));
      e.refused = 1'b1;
      e.txn = 100 + n;
      e.addr = f[REQ_ADDR_LSB+:ADDR_W];
      e.flit = f;
      model_list[n < 2 ? 7 : 20].push_back(e);
      fresh.push_back(e);
      send_req(f);
    end
    expect_retries(fresh, "new requests during the drain");
    f = make_req(REQ_CLEAN_EVICT, 7, 0, line_for(SLICE));
    expect_taken(f, "CleanEvict during the drain");
    a = line_for(9);
    send_req(make_req(REQ_RD_SHARED, 7, 110, a));
    expect_answer(rsp_q, RSP_ERR_RESP, 7, 110, 0, a, RSP_ERR_WRONG_HOME, 32 + 9, "other slice");
    expect_final(1'b0, "other slice");
    expect_err(err_q, ERR_REQ_WRONG_SLICE, a, 7, REQ_RD_SHARED, "other slice");
    expect_nothing_offered(40, "new requests");
    // Abort: the list runs again
    fo_draining = 1'b0;
    grant_all("after the abort");
    if (rsp_q.size() != 0 || err_q.size() != 0 || release_q.size() != 0) fail("extra output");
  endtask

  // Replays queued when the drain starts never entered the pipe: each is answered Retry, gives its
  // tracker back and returns to the head of its list. A resend on a live reservation is answered
  // Retry and gives its tracker back too, and a resend without one is refused like a new request.
  task automatic test_drain_resend();
    req_t h1, h2, r, late;
    rsv_t g;
    entry_t e;
    logic [ADDR_W-1:0] a;
    int replay_trk[2];
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 0;
    pipe_ing_credit_ok = 1'b0;
    a = line_for(SLICE);
    report(6, 1, a);
    model_refuse(6, 1, a);
    expect_answer(rsp_q, RSP_RETRY, 6, 1, 0, a, 0, 0, "Retry");
    expect_final(1'b0, "Retry");
    rsv_percent = 100;
    rsv_budget = 1;
    wait_reservations(1, "RetryGrant before the drain");
    check_reservations();
    g = expect_grant.pop_front();
    expect_answer(rsp_q, RSP_RETRY_GRANT, 6, 1, g.trk, a, 0, 0, "RetryGrant before the drain");
    // Two replays wait in the queue while S0 takes nothing
    pipe_stall = 1'b1;
    h1 = make_req(REQ_RD_OWN, 9, 11, line_for(SLICE));
    h2 = make_req(REQ_RD_SHARED, 9, 12, line_for(SLICE));
    model_hold(h1);
    send_req(h1);
    model_hold(h2);
    send_req(h2);
    wait_cycles(4);
    rsv_budget = 2;
    wait_reservations(2, "replays");
    replay_trk[0] = rsv_q[0].trk;
    replay_trk[1] = rsv_q[1].trk;
    check_reservations();
    wait_cycles(6);
    if (pipe_q.size() != 0) fail("replay taken by a stalled pipe");
    expect_pipe.delete();
    rsv_budget = -1;
    fo_draining = 1'b1;
    wait_cycles(1);
    pipe_stall = 1'b0;
    model_refuse(9, 11, h1[REQ_ADDR_LSB+:ADDR_W]);
    model_refuse(9, 12, h2[REQ_ADDR_LSB+:ADDR_W]);
    expect_answer(rsp_q, RSP_RETRY, 9, 11, 0, h1[REQ_ADDR_LSB+:ADDR_W], 0, 0, "queued replay");
    expect_answer(rsp_q, RSP_RETRY, 9, 12, 0, h2[REQ_ADDR_LSB+:ADDR_W], 0, 0, "second queued replay");
    rsp_final_q.delete();
    wait_cycles(2);
    if (release_q.size() != 2 || release_q[0] != replay_trk[0] || release_q[1] != replay_trk[1])
      fail("queued replays did not give their trackers back");
    release_q.delete();
    // The resend on its live reservation
    r = make_req(REQ_RD_SHARED, 6, 1, a);
    r[REQ_RESEND_LSB] = 1'b1;
    r[REQ_RSV_TRK_LSB+:TRK_W] = g.trk;
    send_req(r);
    model_refuse(6, 1, a);
    expect_answer(rsp_q, RSP_RETRY, 6, 1, 0, a, 0, 0, "resend during the drain");
    expect_final(1'b0, "resend during the drain");
    wait_cycles(2);
    if (release_q.size() != 1 || release_q[0] != int'(g.trk)) fail("resend kept its reservation");
    release_q.delete();
    // A resend whose reservation is gone goes to the tail like a new request
    late = make_req(REQ_RD_OWN, 6, 2, line_for(SLICE));
    late[REQ_RESEND_LSB] = 1'b1;
    late[REQ_RSV_TRK_LSB+:TRK_W] = 6'd44;
    send_req(late);
    e.refused = 1'b1;
    e.txn = 2;
    e.addr = late[REQ_ADDR_LSB+:ADDR_W];
    e.flit = late;
    model_list[6].push_back(e);
    expect_answer(rsp_q, RSP_RETRY, 6, 2, 0, e.addr, 0, 0, "resend without a reservation");
    expect_final(1'b0, "resend without a reservation");
    if (release_q.size() != 0) fail("tracker given back for a dead reservation");
    expect_nothing_offered(60, "resends");
    if (err_q.size() != 0) fail("error logged during the drain");
    fo_draining = 1'b0;
    grant_all("after the abort");
    if (rsp_q.size() != 0 || err_q.size() != 0 || release_q.size() != 0) fail("extra output");
  endtask

  // After the handover the list runs again. Every retried request gets its RetryGrant and its
  // resend is answered WRONG_HOME naming the partner, which closes it and frees the tracker.
  // Requests for the former range get the same answer, and a CleanEvict for it is logged and
  // dropped.
  task automatic test_handover();
    req_t f;
    rsv_t g;
    entry_t held[$];
    logic [ADDR_W-1:0] a;
    int granted = 0;
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 0;
    pipe_ing_credit_ok = 1'b0;
    a = line_for(SLICE);
    report(8, 5, a);
    model_refuse(8, 5, a);
    expect_answer(rsp_q, RSP_RETRY, 8, 5, 0, a, 0, 0, "Retry");
    expect_final(1'b0, "Retry");
    for (int n = 0; n < 3; n++) begin
      f = make_req(REQ_RD_OWN, 4, 40 + n, line_for(SLICE));
      model_hold(f);
      send_req(f);
    end
    wait_cycles(6);
    rsv_percent = 100;
    fo_draining = 1'b1;
    model_convert(held);
    expect_retries(held, "held headers");
    expect_nothing_offered(30, "drain");
    fo_draining = 1'b0;
    fo_handed_over = 1'b1;
    while (model_size() != 0) begin
      wait_reservations(1, "grant after the handover");
      check_reservations();
      while (expect_grant.size() != 0) begin
        g = expect_grant.pop_front();
        take_answer(RSP_RETRY_GRANT, g.agent, g.txn, g.trk, g.addr, "grant after the handover");
        f = make_req(REQ_RD_OWN, g.agent, g.txn, g.addr);
        f[REQ_RESEND_LSB] = 1'b1;
        f[REQ_RSV_TRK_LSB+:TRK_W] = g.trk;
        send_req(f);
        take_error(g.agent, g.txn, g.addr, RSP_ERR_WRONG_HOME, PARTNER_NODE, 1'b1,
                   "resend after the handover");
        expect_err(err_q, ERR_REQ_WRONG_SLICE, g.addr, g.agent, REQ_RD_OWN, "resend after the handover");
        wait_cycles(2);
        if (release_q.size() != 1 || release_q[0] != int'(g.trk))
          fail("resend after the handover kept its reservation");
        release_q.delete();
        granted++;
      end
    end
    if (granted != 4) fail($sformatf("%0d grants after the handover", granted));
    settle(10);
    expect_list_empty("after the handover");
    if (pipe_q.size() != 0) fail("header sent to the pipe after the handover");
    // New requests for the former range, the partner's range and a third slice
    a = line_for(SLICE);
    f = make_req(REQ_RD_SHARED, 2, 60, a);
    send_req(f);
    expect_answer(rsp_q, RSP_ERR_RESP, 2, 60, 0, a, RSP_ERR_WRONG_HOME, PARTNER_NODE, "former range");
    expect_final(1'b0, "former range");
    expect_err(err_q, ERR_REQ_WRONG_SLICE, a, 2, REQ_RD_SHARED, "former range");
    a = line_for(PARTNER);
    send_req(make_req(REQ_RD_OWN, 2, 61, a));
    expect_answer(rsp_q, RSP_ERR_RESP, 2, 61, 0, a, RSP_ERR_WRONG_HOME, PARTNER_NODE, "partner range");
    expect_final(1'b0, "partner range");
    expect_err(err_q, ERR_REQ_WRONG_SLICE, a, 2, REQ_RD_OWN, "partner range");
    a = line_for(9);
    send_req(make_req(REQ_RD_OWN, 2, 62, a));
    expect_answer(rsp_q, RSP_ERR_RESP, 2, 62, 0, a, RSP_ERR_WRONG_HOME, 32 + 9, "third slice");
    expect_final(1'b0, "third slice");
    expect_err(err_q, ERR_REQ_WRONG_SLICE, a, 2, REQ_RD_OWN, "third slice");
    a = line_for(SLICE);
    send_req(make_req(REQ_CLEAN_EVICT, 2, 0, a));
    expect_err(err_q, ERR_REQ_WRONG_SLICE, a, 2, REQ_CLEAN_EVICT, "CleanEvict");
    wait_cycles(10);
    expect_quiet("after the handover");
    if (release_q.size() != 0) fail("extra tracker given back");
  endtask

  // The error code and node of the resend's answer after the handover
  task automatic test_handover_answer();
    rsv_t g;
    req_t f;
    logic [ADDR_W-1:0] a;
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 0;
    a = line_for(SLICE);
    report(13, 9, a);
    expect_answer(rsp_q, RSP_RETRY, 13, 9, 0, a, 0, 0, "Retry");
    expect_final(1'b0, "Retry");
    fo_draining = 1'b1;
    rsv_percent = 100;
    expect_nothing_offered(30, "drain");
    if (rsp_q.size() != 0) fail("answer during the drain");
    fo_draining = 1'b0;
    fo_handed_over = 1'b1;
    wait_reservations(1, "grant");
    g = rsv_q.pop_front();
    if (g.replay || g.agent != 13 || g.txn != 9) fail("wrong reservation");
    expect_answer(rsp_q, RSP_RETRY_GRANT, 13, 9, g.trk, a, 0, 0, "RetryGrant");
    rsp_final_q.delete();
    f = make_req(REQ_RD_SHARED, 13, 9, a);
    f[REQ_RESEND_LSB] = 1'b1;
    f[REQ_RSV_TRK_LSB+:TRK_W] = g.trk;
    send_req(f);
    expect_answer(rsp_q, RSP_ERR_RESP, 13, 9, 0, a, RSP_ERR_WRONG_HOME, PARTNER_NODE, "resend");
    expect_final(1'b1, "resend");
    expect_err(err_q, ERR_REQ_WRONG_SLICE, a, 13, REQ_RD_SHARED, "resend");
    wait_cycles(2);
    if (release_q.size() != 1 || release_q[0] != int'(g.trk)) fail("reservation kept");
    wait_cycles(10);
    expect_quiet("end");
  endtask

  // A held header that is still in the list at the handover passes the range check before it is
  // replayed: it is answered WRONG_HOME naming the partner, closed and logged, with no reservation.
  task automatic test_handover_held();
    req_t f[$];
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 0;
    pipe_ing_credit_ok = 1'b0;
    for (int n = 0; n < 3; n++) begin
      f.push_back(make_req(n == 2 ? REQ_RD_IO : REQ_RD_OWN, 5 + n % 2, 20 + n, line_for(SLICE)));
      send_req(f[n]);
    end
    wait_cycles(8);
    rsv_percent = 100;
    fo_handed_over = 1'b1;
    foreach (f[n]) begin
      take_error(int'(f[n][REQ_SRC_LSB+:6]), 20 + n, f[n][REQ_ADDR_LSB+:ADDR_W], RSP_ERR_WRONG_HOME,
                 PARTNER_NODE, 1'b1, "held header after the handover");
    end
    wait_cycles(10);
    if (rsv_q.size() != 0 || pipe_q.size() != 0) fail("held header replayed after the handover");
    for (int n = 0; n < 3; n++) begin
      err_t e;
      int found = -1;
      foreach (err_q[i])
        if (found < 0 && err_q[i][ERR_ID_W+NODE_W+:ADDR_W] == f[n][REQ_ADDR_LSB+:ADDR_W]) found = i;
      if (found < 0) fail("held header's answer not logged");
      e = err_q[found];
      if (e[ERR_EVENT_W-1-:ERR_CODE_W] != ERR_REQ_WRONG_SLICE || e[ERR_ID_W-1:0] != f[n][REQ_OPC_LSB+:4])
        fail("held header logged wrong");
      err_q.delete(found);
    end
    expect_quiet("end");
  endtask

  // A promoted slice is home for its partner's range too: such requests enter the pipe, are held
  // and replayed like its own, and agents' writebacks of those lines are home data. Before
  // promotion the same victim is a mirror copy.
  task automatic test_promoted();
    logic [ADDR_W-1:0] p, q;
    logic [DATA_W-1:0] d0, d1;
    req_t f;
    vic_t v;
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 0;
    p = line_for(PARTNER);
    d0 = random_data();
    d1 = random_data();
    send_dat(make_dat(DAT_VICTIM_WB, 1, 0, p, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(DAT_VICTIM_WB, 1, 0, p, 1, 1'b0, 1'b0, d1));
    wait_cycles(10);
    if (min_dat_q.size() != 2 || vic_q.size() != 0 || alloc_count != 0)
      fail("victim of a partner line not sent to the mirror before promotion");
    min_dat_q.delete();
    send_req(make_req(REQ_RD_SHARED, 2, 1, p));
    expect_answer(rsp_q, RSP_ERR_RESP, 2, 1, 0, p, RSP_ERR_WRONG_HOME, PARTNER_NODE, "before promotion");
    expect_final(1'b0, "before promotion");
    expect_err(err_q, ERR_REQ_WRONG_SLICE, p, 2, REQ_RD_SHARED, "before promotion");
    min_promoted = 1'b1;
    wait_cycles(2);
    expect_taken(make_req(REQ_RD_SHARED, 2, 2, p), "partner line");
    expect_taken(make_req(REQ_RD_OWN, 2, 3, line_for(SLICE)), "own line");
    expect_taken(make_req(REQ_CLEAN_EVICT, 2, 0, line_for(PARTNER)), "partner CleanEvict");
    q = line_for(9);
    send_req(make_req(REQ_RD_SHARED, 2, 4, q));
    expect_answer(rsp_q, RSP_ERR_RESP, 2, 4, 0, q, RSP_ERR_WRONG_HOME, 32 + 9, "third slice");
    expect_final(1'b0, "third slice");
    expect_err(err_q, ERR_REQ_WRONG_SLICE, q, 2, REQ_RD_SHARED, "third slice");
    // Held and replayed on a reservation
    pipe_ing_credit_ok = 1'b0;
    f = make_req(REQ_RD_OWN, 3, 5, line_for(PARTNER));
    model_hold(f);
    send_req(f);
    wait_cycles(6);
    if (pipe_q.size() != 0 || rsp_q.size() != 0) fail("partner line not held");
    rsv_percent = 100;
    wait_reservations(1, "partner line replay");
    settle(6);
    expect_list_empty("partner line replay");
    // Writebacks of partner lines are home data now
    send_dat(make_dat(DAT_VICTIM_WB, 1, 0, p, 0, 1'b0, 1'b0, d0));
    send_dat(make_dat(DAT_VICTIM_WB, 1, 0, p, 1, 1'b0, 1'b1, d1));
    wait_cycles(20);
    if (min_dat_q.size() != 0) fail("victim of a partner line sent to the mirror after promotion");
    if (alloc_count != 1 || wr_q.size() != 2 || vic_q.size() != 1) fail("victim of a partner line not taken");
    // Beat 1 is written as the line is taken, and the staged beat 0 follows it
    check_write(wr_q[0], 17, 1, d1, '1, 1'b0, 1'b1, "partner victim beat 1");
    check_write(wr_q[1], 17, 0, d0, '1, 1'b0, 1'b0, "partner victim staged beat 0");
    v = vic_q.pop_front();
    if (v.buf_line != 17 || !v.has_data || v.flit[DAT_ADDR_LSB+:52] != p) fail("partner victim presented wrong");
    // An owner writeback to a tracker
    trk_buf_table[12] = 6'd30;
    trk_ok_table[12] = 1'b1;
    send_dat(make_dat(DAT_INV_WB, 4, 12, p, 0, 1'b1, 1'b0, '0));
    wait_cycles(10);
    if (trk_dat_q.size() != 1 || trk_dat_q[0][DAT_XID_LSB+:7] != 12 || min_dat_q.size() != 0)
      fail("owner writeback of a partner line not given to its tracker");
    wait_cycles(4);
    if (err_q.size() != 0 || rsp_q.size() != 0) fail("extra output");
  endtask

  // A reset during the drain clears the list, and the slice comes out of it with nothing to
  // answer or replay. A drain that is still running after the reset refuses new requests again.
  task automatic test_drain_reset();
    req_t f;
    entry_t fresh[$];
    entry_t e;
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 0;
    pipe_ing_credit_ok = 1'b0;
    for (int n = 0; n < 12; n++) send_req(make_req(REQ_RD_SHARED, 2 + n % 3, 30 + n, line_for(SLICE)));
    wait_cycles(6);
    egr_stall = 1'b1;
    fo_draining = 1'b1;
    wait_cycles(5);
    start(1'b1);
    egr_stall = 1'b0;
    rsp_q.delete();
    rsp_final_q.delete();
    err_q.delete();
    rsv_percent = 100;
    pipe_ing_credit_ok = 1'b0;
    wait_cycles(50);
    if (pipe_q.size() != 0 || rsp_q.size() != 0 || rsv_q.size() != 0 || err_q.size() != 0
        || release_q.size() != 0)
      fail("the list survived the reset");
    pipe_ing_credit_ok = 1'b1;
    f = make_req(REQ_RD_SHARED, 2, 30, line_for(SLICE));
    expect_taken(f, "after the reset");
    fo_draining = 1'b1;
    f = make_req(REQ_RD_OWN, 3, 31, line_for(SLICE));
    e.refused = 1'b1;
    e.txn = 31;
    e.addr = f[REQ_ADDR_LSB+:ADDR_W];
    e.flit = f;
    model_list[3].push_back(e);
    fresh.push_back(e);
    send_req(f);
    expect_retries(fresh, "drain after the reset");
    expect_nothing_offered(20, "drain after the reset");
    fo_draining = 1'b0;
    grant_all("after the drain");
    if (rsp_q.size() != 0 || err_q.size() != 0 || release_q.size() != 0) fail("extra output");
  endtask

  // A RetryGrant that is still queued when the drain starts is never sent. The request goes back
  // to the head of its list and its tracker is given back, and it is granted again after the drain.
  task automatic test_drain_grant();
    rsv_t g;
    logic [ADDR_W-1:0] a;
    start(1'b1);
    ready_percent = 100;
    rsv_percent = 0;
    a = line_for(SLICE);
    report(17, 3, a);
    model_refuse(17, 3, a);
    expect_answer(rsp_q, RSP_RETRY, 17, 3, 0, a, 0, 0, "Retry");
    expect_final(1'b0, "Retry");
    egr_stall = 1'b1;
    wait_cycles(2);
    rsv_percent = 100;
    rsv_budget = 1;
    wait_reservations(1, "RetryGrant queued");
    g = rsv_q[0];
    check_reservations();
    expect_grant.delete();
    wait_cycles(4);
    fo_draining = 1'b1;
    model_refuse(17, 3, a);
    wait_cycles(4);
    egr_stall = 1'b0;
    rsv_budget = -1;
    wait_cycles(40);
    if (rsp_q.size() != 0) fail("RetryGrant sent during the drain");
    if (release_q.size() != 1 || release_q[0] != int'(g.trk)) fail("queued RetryGrant kept its tracker");
    release_q.delete();
    expect_nothing_offered(20, "queued RetryGrant");
    fo_draining = 1'b0;
    grant_all("after the abort");
    if (rsp_q.size() != 0 || err_q.size() != 0 || release_q.size() != 0) fail("extra output");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "credits";
    case (test_name)
      "credits": test_credits();
      "good_req": test_good_req();
      "bad_req": test_bad_req();
      "disabled": test_disabled();
      "retry_order": test_retry_order();
      "retry_random": test_retry_random();
      "hold_order": test_hold_order();
      "hold_direct": test_hold_direct();
      "refuse_replay": test_refuse_replay();
      "hold_reset": test_hold_reset();
      "refused_yield": test_refused_yield();
      "ninth": test_ninth();
      "victim": test_victim();
      "victim_many": test_victim_many();
      "victim_reset": test_victim_reset();
      "owner_wb": test_owner_wb();
      "wrong_source": test_wrong_source();
      "rsp_snp": test_rsp_snp();
      "open_limit": test_open_limit();
      "drain_held": test_drain_held();
      "drain_resend": test_drain_resend();
      "drain_grant": test_drain_grant();
      "handover": test_handover();
      "handover_answer": test_handover_answer();
      "handover_held": test_handover_held();
      "promoted": test_promoted();
      "drain_reset": test_drain_reset();
      "wb_flag_timing": test_wb_flag_timing();
      "wb_event_other": test_wb_event_other();
      "beat_after_drop": test_beat_after_drop();
      "beat0_dropped": test_beat0_dropped();
      "wb_flag_header": test_wb_flag_header();
      "wb_again": test_wb_again();
      "wb_ended": test_wb_ended();
      default: fail("unknown test");
    endcase
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
