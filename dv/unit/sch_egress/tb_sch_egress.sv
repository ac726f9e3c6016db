// Directed testbench for sch_egress

module tb_sch_egress;
  `include "sch_params.vh"
  `include "sch_msg.vh"

  localparam int WATCHDOG_CYCLES = 30000;

  typedef logic [SNP_W-1:0] snp_t;
  typedef logic [RSP_W-1:0] rsp_t;
  typedef logic [DAT_W-1:0] dat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  string test_name;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic snp_out_valid, rsp_out_valid, dat_out_valid;
  snp_t snp_out_flit;
  rsp_t rsp_out_flit;
  dat_t dat_out_flit;
  logic snp_out_credit = 1'b0, rsp_out_credit = 1'b0, dat_out_credit = 1'b0;
  logic snp_egr_valid = 1'b0, mout_egr_snp_valid = 1'b0;
  snp_t snp_egr_flit, mout_egr_snp_flit;
  logic egr_snp_ready, egr_mout_snp_ready;
  logic ing_egr_rsp_valid = 1'b0, trk_egr_rsp_valid = 1'b0, min_egr_rsp_valid = 1'b0;
  rsp_t ing_egr_rsp_flit, trk_egr_rsp_flit, min_egr_rsp_flit;
  logic egr_ing_rsp_ready, egr_trk_rsp_ready, egr_min_rsp_ready;
  logic ing_egr_rsp_final = 1'b0;
  logic egr_ing_close_rsp_valid, egr_ing_close_dat_valid, egr_ing_close_snp_valid;
  logic [AGENT_W-1:0] egr_ing_close_rsp_agent, egr_ing_close_dat_agent, egr_ing_close_snp_agent;
  logic trk_egr_dat_valid = 1'b0, trk_egr_dat_hdr_only, trk_egr_dat_fwd = 1'b0;
  dat_t trk_egr_dat_hdr;
  logic [DBUF_W-1:0] trk_egr_dat_buf;
  logic egr_trk_dat_ready, egr_trk_dat_sent, egr_trk_dat_poison;
  logic egr_trk_retry_grant_sent;
  logic [TRK_W-1:0] egr_trk_retry_grant_trk;
  logic mout_egr_dat_valid = 1'b0, mout_egr_dat_hdr_only;
  dat_t mout_egr_dat_hdr;
  logic [DBUF_W-1:0] mout_egr_dat_buf;
  logic egr_mout_dat_ready, egr_mout_dat_sent;
  logic min_egr_dat_valid = 1'b0;
  dat_t min_egr_dat_flit;
  logic egr_min_dat_ready;
  logic egr_dbuf_rd_valid, egr_dbuf_rd_beat;
  logic [DBUF_W-1:0] egr_dbuf_rd_line;
  logic dbuf_egr_rd_ready;
  logic [DATA_W-1:0] dbuf_egr_rd_data;
  logic dbuf_egr_rd_poison;

  sch_egress #(
      .MIRROR_EN(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .snp_out_valid(snp_out_valid),
      .snp_out_flit(snp_out_flit),
      .snp_out_credit(snp_out_credit),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit(rsp_out_flit),
      .rsp_out_credit(rsp_out_credit),
      .dat_out_valid(dat_out_valid),
      .dat_out_flit(dat_out_flit),
      .dat_out_credit(dat_out_credit),
      .snp_egr_valid(snp_egr_valid),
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
      .mout_egr_dat_valid(mout_egr_dat_valid),
      .mout_egr_dat_hdr(mout_egr_dat_hdr),
      .mout_egr_dat_buf(mout_egr_dat_buf),
      .mout_egr_dat_hdr_only(mout_egr_dat_hdr_only),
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

  // Build without mirroring, its mirror clients held valid
  logic off_snp_valid, off_rsp_valid, off_dat_valid;
  logic off_credits = 1'b0;
  logic off_mout_snp_ready, off_min_rsp_ready, off_mout_dat_ready, off_min_dat_ready;

  sch_egress #(
      .MIRROR_EN(0)
  ) dut_off (
      .clk(clk),
      .rst_n(rst_n),
      .snp_out_valid(off_snp_valid),
      .snp_out_flit(),
      .snp_out_credit(snp_out_credit && off_credits),
      .rsp_out_valid(off_rsp_valid),
      .rsp_out_flit(),
      .rsp_out_credit(rsp_out_credit && off_credits),
      .dat_out_valid(off_dat_valid),
      .dat_out_flit(),
      .dat_out_credit(dat_out_credit && off_credits),
      .snp_egr_valid(1'b0),
      .snp_egr_flit({SNP_W{1'b0}}),
      .egr_snp_ready(),
      .mout_egr_snp_valid(1'b1),
      .mout_egr_snp_flit({SNP_W{1'b1}}),
      .egr_mout_snp_ready(off_mout_snp_ready),
      .ing_egr_rsp_valid(1'b0),
      .ing_egr_rsp_flit({RSP_W{1'b0}}),
      .ing_egr_rsp_final(1'b0),
      .egr_ing_rsp_ready(),
      .egr_trk_retry_grant_sent(),
      .egr_trk_retry_grant_trk(),
      .egr_ing_close_rsp_valid(),
      .egr_ing_close_rsp_agent(),
      .egr_ing_close_dat_valid(),
      .egr_ing_close_dat_agent(),
      .egr_ing_close_snp_valid(),
      .egr_ing_close_snp_agent(),
      .trk_egr_rsp_valid(1'b0),
      .trk_egr_rsp_flit({RSP_W{1'b0}}),
      .egr_trk_rsp_ready(),
      .min_egr_rsp_valid(1'b1),
      .min_egr_rsp_flit({RSP_W{1'b1}}),
      .egr_min_rsp_ready(off_min_rsp_ready),
      .trk_egr_dat_valid(1'b0),
      .trk_egr_dat_hdr({DAT_W{1'b0}}),
      .trk_egr_dat_buf({DBUF_W{1'b0}}),
      .trk_egr_dat_hdr_only(1'b0),
      .trk_egr_dat_fwd(1'b0),
      .egr_trk_dat_ready(),
      .egr_trk_dat_sent(),
      .egr_trk_dat_poison(),
      .mout_egr_dat_valid(1'b1),
      .mout_egr_dat_hdr({DAT_W{1'b0}}),
      .mout_egr_dat_buf({DBUF_W{1'b0}}),
      .mout_egr_dat_hdr_only(1'b1),
      .egr_mout_dat_ready(off_mout_dat_ready),
      .egr_mout_dat_sent(),
      .min_egr_dat_valid(1'b1),
      .min_egr_dat_flit({DAT_W{1'b0}}),
      .egr_min_dat_ready(off_min_dat_ready),
      .egr_dbuf_rd_valid(),
      .egr_dbuf_rd_line(),
      .egr_dbuf_rd_beat(),
      .dbuf_egr_rd_ready(1'b1),
      .dbuf_egr_rd_data({DATA_W{1'b0}}),
      .dbuf_egr_rd_poison(1'b0)
  );

  // ---------------------------------------------------------------------
  // Failure and watchdog

  task automatic fail(string reason);
    $display("TEST FAILED %s: %s", test_name, reason);
    $fatal(1, "test failed");
  endtask

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) fail("cycle watchdog expired");
  end

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // Data buffer model: data one cycle after an accepted read

  logic [DATA_W-1:0] line_data[DBUF_LINES][2];
  logic line_poison[DBUF_LINES] = '{default: 1'b0};
  int rd_ready_percent = 100;

  always @(negedge clk) dbuf_egr_rd_ready <= ($urandom_range(99) < rd_ready_percent);

  always @(posedge clk) begin
    if (egr_dbuf_rd_valid && dbuf_egr_rd_ready) begin
      dbuf_egr_rd_data   <= line_data[egr_dbuf_rd_line][egr_dbuf_rd_beat];
      dbuf_egr_rd_poison <= line_poison[egr_dbuf_rd_line];
    end else begin
      dbuf_egr_rd_data   <= 'x;
      dbuf_egr_rd_poison <= 1'bx;
    end
  end

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] d;
    for (int w = 0; w < DATA_W / 32; w++) d[w*32+:32] = $urandom();
    return d;
  endfunction

  // ---------------------------------------------------------------------
  // Fabric model: random credit return and flit capture

  int snp_credit_percent = 0, rsp_credit_percent = 0, dat_credit_percent = 0;
  int snp_budget = 0, rsp_budget = 0, dat_budget = 0;
  int snp_returned = 0, rsp_returned = 0, dat_returned = 0;
  bit dat_recycle = 1'b0;

  always @(negedge clk) begin
    snp_out_credit <= 1'b0;
    rsp_out_credit <= 1'b0;
    dat_out_credit <= 1'b0;
    if (rst_n) begin
      if (snp_budget > 0 && $urandom_range(99) < snp_credit_percent) begin
        snp_out_credit <= 1'b1;
        snp_budget--;
        snp_returned++;
      end
      if (rsp_budget > 0 && $urandom_range(99) < rsp_credit_percent) begin
        rsp_out_credit <= 1'b1;
        rsp_budget--;
        rsp_returned++;
      end
      if (dat_budget > 0 && $urandom_range(99) < dat_credit_percent) begin
        dat_out_credit <= 1'b1;
        dat_budget--;
        dat_returned++;
      end
    end
  end

  snp_t snp_seen[$];
  rsp_t rsp_seen[$];
  dat_t dat_seen[$];
  int dat_seen_cycle[$];
  int trk_sent_cycle[$];
  int mout_sent_cycle[$];
  int rd_cycle[$];
  int off_sent = 0;
  int off_ready = 0;

  always @(posedge clk) begin
    if (snp_out_valid) snp_seen.push_back(snp_out_flit);
    if (rsp_out_valid) rsp_seen.push_back(rsp_out_flit);
    if (dat_out_valid) begin
      if (dat_recycle) dat_budget++;
      dat_seen.push_back(dat_out_flit);
      dat_seen_cycle.push_back(cycle);
    end
    if (egr_trk_dat_sent) trk_sent_cycle.push_back(cycle);
    if (egr_mout_dat_sent) mout_sent_cycle.push_back(cycle);
    if (egr_dbuf_rd_valid && dbuf_egr_rd_ready && !egr_dbuf_rd_beat) rd_cycle.push_back(cycle);
    if (off_snp_valid || off_rsp_valid || off_dat_valid) off_sent++;
    if (off_mout_snp_ready || off_min_rsp_ready || off_mout_dat_ready || off_min_dat_ready)
      off_ready++;
  end

  // Close reports, keyed by the address of the flit they came with
  logic [ADDR_W-1:0] rsp_closed_addr[$], dat_closed_addr[$], snp_closed_addr[$];

  always @(posedge clk) begin
    if (rst_n && egr_ing_close_rsp_valid) begin
      if (!rsp_out_valid) fail("RSP close without a flit on the port");
      if (egr_ing_close_rsp_agent != rsp_out_flit[RSP_TGT_LSB+:AGENT_W])
        fail("RSP close names another agent than the flit target");
      rsp_closed_addr.push_back(rsp_out_flit[RSP_ADDR_LSB+:ADDR_W]);
    end
    if (rst_n && egr_ing_close_dat_valid) begin
      if (!dat_out_valid || !(dat_out_flit[DAT_BEAT_LSB] || dat_out_flit[DAT_HDR_ONLY_LSB]))
        fail("DAT close without the last flit of a message on the port");
      if (egr_ing_close_dat_agent != dat_out_flit[DAT_TGT_LSB+:AGENT_W])
        fail("DAT close names another agent than the flit target");
      dat_closed_addr.push_back(dat_out_flit[DAT_ADDR_LSB+:ADDR_W]);
    end
    if (rst_n && egr_ing_close_snp_valid) begin
      if (!snp_out_valid) fail("SNP close without a flit on the port");
      if (egr_ing_close_snp_agent != snp_out_flit[SNP_FWD_NODE_LSB+:AGENT_W])
        fail("SNP close names another agent than the forward requester");
      snp_closed_addr.push_back(snp_out_flit[SNP_ADDR_LSB+:ADDR_W]);
    end
  end

  // Reports to the trackers: each RetryGrant in the cycle it leaves, and the poison of each
  // tracker line as the data buffer held it
  logic [DBUF_W-1:0] trk_accept_line[$];
  bit trk_accept_hdr_only[$];
  int retry_grants_reported = 0;
  int poisoned_lines_reported = 0;

  always @(posedge clk) begin
    if (rst_n && egr_trk_dat_ready) begin
      trk_accept_line.push_back(trk_egr_dat_buf);
      trk_accept_hdr_only.push_back(trk_egr_dat_hdr_only);
    end
    if (rst_n && egr_trk_dat_sent) begin
      logic [DBUF_W-1:0] line;
      bit hdr_only;
      line = trk_accept_line.pop_front();
      hdr_only = trk_accept_hdr_only.pop_front();
      if (egr_trk_dat_poison !== (!hdr_only && line_poison[line]))
        fail($sformatf("tracker line %0d sent with poison reported %0d", line, egr_trk_dat_poison));
      poisoned_lines_reported += egr_trk_dat_poison;
    end
    if (rst_n && egr_trk_dat_poison && !egr_trk_dat_sent) fail("poison reported without a line");
    if (rst_n && (egr_trk_retry_grant_sent !== (rsp_out_valid &&
        rsp_out_flit[RSP_OPC_LSB+:RSP_OPC_W] == RSP_RETRY_GRANT)))
      fail("RetryGrant not reported in the cycle it left");
    if (rst_n && egr_trk_retry_grant_sent) begin
      if ({1'b0, egr_trk_retry_grant_trk} != rsp_out_flit[RSP_XID_LSB+:XID_W])
        fail("RetryGrant reported for another tracker");
      retry_grants_reported++;
    end
  end

  // ---------------------------------------------------------------------
  // Clients: queues drained on ready

  snp_t snp_src_q[$], mout_snp_q[$];
  rsp_t ing_q[$], trk_rsp_q[$], min_rsp_q[$];
  bit ing_final_q[$];
  typedef struct packed {
    dat_t hdr;
    logic [DBUF_W-1:0] buf_line;
    logic hdr_only;
    logic fwd;
  } line_req_t;
  line_req_t trk_line_q[$], mout_line_q[$];
  dat_t min_dat_q[$];
  int trk_accept_cycle[$];

  always @(posedge clk) begin
    if (egr_snp_ready) void'(snp_src_q.pop_front());
    if (egr_mout_snp_ready) void'(mout_snp_q.pop_front());
    if (egr_ing_rsp_ready) begin
      void'(ing_q.pop_front());
      if (ing_final_q.size() != 0) void'(ing_final_q.pop_front());
    end
    if (egr_trk_rsp_ready) void'(trk_rsp_q.pop_front());
    if (egr_min_rsp_ready) void'(min_rsp_q.pop_front());
    if (egr_trk_dat_ready) begin
      void'(trk_line_q.pop_front());
      trk_accept_cycle.push_back(cycle);
    end
    if (egr_mout_dat_ready) void'(mout_line_q.pop_front());
    if (egr_min_dat_ready) void'(min_dat_q.pop_front());
  end

  always @(negedge clk) begin
    snp_egr_valid = (snp_src_q.size() != 0);
    if (snp_egr_valid) snp_egr_flit = snp_src_q[0];
    mout_egr_snp_valid = (mout_snp_q.size() != 0);
    if (mout_egr_snp_valid) mout_egr_snp_flit = mout_snp_q[0];
    ing_egr_rsp_valid = (ing_q.size() != 0);
    if (ing_egr_rsp_valid) ing_egr_rsp_flit = ing_q[0];
    ing_egr_rsp_final = (ing_final_q.size() != 0) && ing_final_q[0];
    trk_egr_rsp_valid = (trk_rsp_q.size() != 0);
    if (trk_egr_rsp_valid) trk_egr_rsp_flit = trk_rsp_q[0];
    min_egr_rsp_valid = (min_rsp_q.size() != 0);
    if (min_egr_rsp_valid) min_egr_rsp_flit = min_rsp_q[0];
    trk_egr_dat_valid = (trk_line_q.size() != 0);
    if (trk_egr_dat_valid) begin
      trk_egr_dat_hdr = trk_line_q[0].hdr;
      trk_egr_dat_buf = trk_line_q[0].buf_line;
      trk_egr_dat_hdr_only = trk_line_q[0].hdr_only;
      trk_egr_dat_fwd = trk_line_q[0].fwd;
    end
    mout_egr_dat_valid = (mout_line_q.size() != 0);
    if (mout_egr_dat_valid) begin
      mout_egr_dat_hdr = mout_line_q[0].hdr;
      mout_egr_dat_buf = mout_line_q[0].buf_line;
      mout_egr_dat_hdr_only = mout_line_q[0].hdr_only;
    end
    min_egr_dat_valid = (min_dat_q.size() != 0);
    if (min_egr_dat_valid) min_egr_dat_flit = min_dat_q[0];
  end

  // Tagged flits: client number in the opcode field, sequence in the address
  function automatic snp_t snp_tagged(int client, int seq);
    snp_t f;
    f = '0;
    f[SNP_OPC_LSB+:5] = client[4:0];
    f[SNP_ADDR_LSB+:52] = seq;
    return f;
  endfunction

  function automatic rsp_t rsp_tagged(int client, int seq);
    rsp_t f;
    f = '0;
    f[RSP_OPC_LSB+:5] = client[4:0];
    f[RSP_ADDR_LSB+:52] = seq;
    return f;
  endfunction

  function automatic dat_t dat_header(int opc, int seq, int xid);
    dat_t f;
    f = '0;
    f[DAT_OPC_LSB+:5] = opc[4:0];
    f[DAT_SRC_LSB+:6] = 6'd37;
    f[DAT_TGT_LSB+:6] = seq[5:0] & 6'd31;
    f[DAT_TXN_LSB+:8] = seq[7:0];
    f[DAT_XID_LSB+:7] = xid[6:0];
    f[DAT_ADDR_LSB+:52] = {seq, 6'd0};
    f[DAT_STATE_LSB+:2] = GRANT_S;
    return f;
  endfunction

  task automatic start();
    snp_budget = 0;
    rsp_budget = 0;
    dat_budget = 0;
    for (int l = 0; l < DBUF_LINES; l++) begin
      line_data[l][0] = random_data();
      line_data[l][1] = random_data();
      line_poison[l]  = ($urandom_range(3) == 0);
    end
    #1 rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // ---------------------------------------------------------------------
  // Tests

  task automatic test_reset_quiet();
    off_credits = 1'b1;
    #1 rst_n = 1'b0;
    // Clients and credits are busy during reset
    for (int n = 0; n < 4; n++) begin
      ing_q.push_back(rsp_tagged(1, n));
      snp_src_q.push_back(snp_tagged(1, n));
      trk_line_q.push_back('{dat_header(DAT_DATA_ACK, n, 3), 6'(n), 1'b0, 1'b0});
    end
    snp_credit_percent = 100;
    rsp_credit_percent = 100;
    dat_credit_percent = 100;
    snp_budget = 100;
    rsp_budget = 100;
    dat_budget = 100;
    wait_cycles(10);
    if (snp_seen.size() || rsp_seen.size() || dat_seen.size()) fail("valid during reset");
    snp_budget = 0;
    rsp_budget = 0;
    dat_budget = 0;
    wait_cycles(2);
    rst_n = 1'b1;
    // Credits pulsed in reset count for nothing
    wait_cycles(20);
    if (snp_seen.size() || rsp_seen.size() || dat_seen.size()) fail("sent without a credit");
    snp_budget = 1;
    rsp_budget = 1;
    dat_budget = 1;
    wait_cycles(20);
    if (snp_seen.size() != 1 || rsp_seen.size() != 1) fail("one credit, one flit");
    if (dat_seen.size() != 0) fail("two-beat line started with one credit");
    dat_budget = 1;
    wait_cycles(20);
    if (dat_seen.size() != 2) fail("line not sent with two credits");
    if (off_sent != 0 || off_ready != 0) fail("mirror clients served in a build without mirroring");
  endtask

  task automatic test_credits();
    start();
    for (int n = 0; n < 100; n++) begin
      snp_src_q.push_back(snp_tagged(1, n));
      mout_snp_q.push_back(snp_tagged(2, n));
    end
    for (int n = 0; n < 300; n++) begin
      ing_q.push_back(rsp_tagged(1, n));
      trk_rsp_q.push_back(rsp_tagged(2, n));
    end
    snp_credit_percent = 30;
    rsp_credit_percent = 45;
    snp_budget = 250;
    rsp_budget = 400;
    wait_cycles(3000);
    if (snp_seen.size() != 200) fail($sformatf("%0d SNP flits of 200", snp_seen.size()));
    if (rsp_seen.size() != 400) fail($sformatf("%0d RSP flits for 400 credits", rsp_seen.size()));
    // The 50 credits left over stay in the counter while the clients idle
    for (int n = 0; n < 60; n++) snp_src_q.push_back(snp_tagged(1, 100 + n));
    wait_cycles(80);
    if (snp_seen.size() != 250)
      fail($sformatf("%0d SNP flits with stored credits", snp_seen.size()));
    snp_budget = 10;
    snp_credit_percent = 100;
    wait_cycles(30);
    if (snp_seen.size() != 260) fail("last credits not used");
    // Per-client order is kept
    begin
      int next[3] = '{0, 0, 0};
      foreach (rsp_seen[i]) begin
        int c = int'(rsp_seen[i][RSP_OPC_LSB+:5]);
        if (int'(rsp_seen[i][RSP_ADDR_LSB+:52]) != next[c]) fail("RSP client order");
        next[c]++;
      end
    end
  endtask

  task automatic test_rr_fairness();
    start();
    for (int n = 0; n < 30; n++) begin
      snp_src_q.push_back(snp_tagged(1, n));
      mout_snp_q.push_back(snp_tagged(2, n));
      ing_q.push_back(rsp_tagged(1, n));
      trk_rsp_q.push_back(rsp_tagged(2, n));
      min_rsp_q.push_back(rsp_tagged(3, n));
    end
    snp_credit_percent = 100;
    rsp_credit_percent = 100;
    snp_budget = 60;
    rsp_budget = 90;
    wait_cycles(150);
    if (snp_seen.size() != 60 || rsp_seen.size() != 90) fail("not every flit sent");
    // Busy clients take turns
    for (int i = 1; i < 60; i++)
      if (snp_seen[i][SNP_OPC_LSB+:5] == snp_seen[i-1][SNP_OPC_LSB+:5]) fail("SNP turn skipped");
    for (int i = 0; i < 90; i++) begin
      if (int'(rsp_seen[i][RSP_OPC_LSB+:5]) != (i % 3) + 1)
        fail($sformatf("RSP flit %0d from client %0d", i, rsp_seen[i][RSP_OPC_LSB+:5]));
      if (int'(rsp_seen[i][RSP_ADDR_LSB+:52]) != i / 3) fail("RSP sequence");
    end
  endtask

  // Expected DAT flits of a line message
  task automatic expect_line(ref int pos, input dat_t hdr, input int line, input bit hdr_only,
                             input string what);
    dat_t want;
    for (int b = 0; b < (hdr_only ? 1 : 2); b++) begin
      want = hdr;
      want[DAT_BEAT_LSB] = b[0];
      want[DAT_HDR_ONLY_LSB] = hdr_only;
      want[DAT_POISON_LSB] = hdr_only ? 1'b0 : line_poison[line];
      want[DAT_DATA_LSB+:DATA_W] = hdr_only ? '0 : line_data[line][b];
      if (pos >= dat_seen.size()) fail({what, ": flit missing"});
      if (dat_seen[pos] !== want)
        fail($sformatf("%s: flit %0d beat %0d differs", what, pos, dat_seen[pos][DAT_BEAT_LSB]));
      if (b == 1 && dat_seen_cycle[pos] != dat_seen_cycle[pos-1] + 1) fail({what, ": beats apart"});
      pos++;
    end
  endtask

  task automatic test_dat_lines();
    line_req_t trk_sent[$], mout_sent[$];
    dat_t min_sent[$];
    int   pos = 0;
    int   seq = 0;
    int   poisoned = 0;
    start();
    rd_ready_percent = 60;
    // The fabric holds three flits and returns a credit for each it passes on
    dat_credit_percent = 35;
    dat_budget = 3;
    dat_recycle = 1'b1;
    for (int n = 0; n < 40; n++) begin
      line_req_t r;
      r = '{dat_header(DAT_DATA_ACK, seq, n), 6'($urandom_range(63)), ($urandom_range(4) == 0), 1'b0};
      seq++;
      trk_line_q.push_back(r);
      trk_sent.push_back(r);
      poisoned += !r.hdr_only && line_poison[r.buf_line];
      r = '{dat_header(DAT_HOME_DATA, seq, n), 6'($urandom_range(63)), ($urandom_range(4) == 0), 1'b0};
      seq++;
      mout_line_q.push_back(r);
      mout_sent.push_back(r);
      if (n % 2 == 0) begin
        dat_t f;
        f = dat_header(DAT_FILL_DATA, seq, n);
        seq++;
        f[DAT_DATA_LSB+:DATA_W] = random_data();
        min_dat_q.push_back(f);
        min_sent.push_back(f);
        f[DAT_BEAT_LSB] = 1'b1;
        f[DAT_DATA_LSB+:DATA_W] = random_data();
        min_dat_q.push_back(f);
        min_sent.push_back(f);
      end
    end
    wait_cycles(2000);
    if (trk_line_q.size() || mout_line_q.size() || min_dat_q.size()) fail("messages left");
    // Walk the port in order, matching each flit to the client it came from
    while (pos < dat_seen.size()) begin
      int opc = int'(dat_seen[pos][DAT_OPC_LSB+:5]);
      if (opc == DAT_DATA_ACK) begin
        line_req_t r = trk_sent.pop_front();
        expect_line(pos, r.hdr, r.buf_line, r.hdr_only, "tracker line");
      end else if (opc == DAT_HOME_DATA) begin
        line_req_t r = mout_sent.pop_front();
        expect_line(pos, r.hdr, r.buf_line, r.hdr_only, "mirror sender line");
      end else if (opc == DAT_FILL_DATA) begin
        if (dat_seen[pos] !== min_sent[0] || dat_seen[pos+1] !== min_sent[1]) fail("mirror flits");
        if (dat_seen_cycle[pos+1] != dat_seen_cycle[pos] + 1) fail("mirror beats apart");
        void'(min_sent.pop_front());
        void'(min_sent.pop_front());
        pos += 2;
      end else begin
        fail("unknown flit on DAT");
      end
    end
    if (trk_sent.size() || mout_sent.size() || min_sent.size()) fail("flits lost");
    if (trk_sent_cycle.size() != 40 || mout_sent_cycle.size() != 40) fail("sent pulses");
    if (poisoned == 0 || poisoned_lines_reported != poisoned)
      fail($sformatf("%0d poisoned tracker lines reported, %0d sent", poisoned_lines_reported, poisoned));
  endtask

  task automatic test_dat_latency();
    int accept;
    int first;
    start();
    rd_ready_percent = 100;
    dat_credit_percent = 100;
    dat_budget = 8;
    wait_cycles(12);
    for (int n = 0; n < 3; n++) begin
      int p;
      int pos;
      trk_line_q.push_back('{dat_header(DAT_DATA_ACK, n, 5), 6'(10 + n), 1'b0, 1'b0});
      wait_cycles(10);
      if (trk_accept_cycle.size() != n + 1 || rd_cycle.size() != n + 1) fail("line not taken");
      accept = trk_accept_cycle[n];
      if (rd_cycle[n] != accept) fail("beat 0 not read in the request cycle");
      p = dat_seen.size() - 2;
      first = dat_seen_cycle[p];
      // Both are sampled at the end of their cycle
      if (first != accept + 2)
        fail($sformatf("beat 0 on the port %0d cycles after the request", first - accept));
      if (trk_sent_cycle[n] != first + 1) fail("sent pulse not with the last beat");
      pos = p;
      expect_line(pos, dat_header(DAT_DATA_ACK, n, 5), 10 + n, 1'b0, "latency line");
      dat_budget = 2;
    end
  endtask

  // Final answers to agents are reported once per message, others never
  function automatic rsp_t rsp_answer(int opc, int tgt, int seq);
    rsp_t f;
    f = '0;
    f[RSP_OPC_LSB+:5] = opc[4:0];
    f[RSP_SRC_LSB+:6] = 6'd37;
    f[RSP_TGT_LSB+:6] = tgt[5:0];
    f[RSP_TXN_LSB+:8] = seq[7:0];
    f[RSP_ADDR_LSB+:52] = seq;
    return f;
  endfunction

  task automatic test_final_answers();
    bit rsp_expect[int];
    bit dat_expect[int];
    bit snp_expect[int];
    int snp_closes = 0;
    int rsp_closes = 0;
    int dat_closes = 0;
    int seq = 1;
    int retry_grants = 0;
    int rsp_opcs[6] = '{RSP_UPGRADE_ACK, RSP_WR_DONE, RSP_AMO_RESP, RSP_ERR_RESP, RSP_WR_PULL,
                        RSP_RETRY};
    int dat_opcs[4] = '{DAT_DATA_ACK, DAT_OWN_ACK, DAT_IO_RD_DATA, DAT_HOME_DATA};
    start();
    rd_ready_percent = 70;
    rsp_credit_percent = 60;
    dat_credit_percent = 50;
    // Exactly one RSP credit per flit, and a fabric that holds eight DAT flits
    rsp_budget = 900;
    snp_credit_percent = 60;
    snp_budget = 600;
    dat_budget = 8;
    dat_recycle = 1'b1;
    for (int n = 0; n < 300; n++) begin
      int opc;
      int tgt;
      bit fin;
      bit closes;
      line_req_t r;
      // Ingress answers close only when marked
      case ($urandom_range(3))
        0: opc = RSP_RETRY;
        1: opc = RSP_RETRY_GRANT;
        default: opc = RSP_ERR_RESP;
      endcase
      fin = (opc == RSP_ERR_RESP) && $urandom_range(1);
      begin
        rsp_t f;
        f = rsp_answer(opc, $urandom_range(31), seq);
        if (opc == RSP_RETRY_GRANT) begin
          f[RSP_XID_LSB+:XID_W] = XID_W'($urandom_range(TRACKERS - 1));
          retry_grants++;
        end
        ing_q.push_back(f);
      end
      ing_final_q.push_back(fin);
      rsp_expect[seq] = fin;
      rsp_closes += fin;
      seq++;
      // Tracker answers close by opcode, to agents only
      opc = rsp_opcs[$urandom_range(5)];
      tgt = ($urandom_range(5) == 0) ? 38 : $urandom_range(31);
      closes = (tgt < 32) && (opc != RSP_WR_PULL) && (opc != RSP_RETRY);
      trk_rsp_q.push_back(rsp_answer(opc, tgt, seq));
      rsp_expect[seq] = closes;
      rsp_closes += closes;
      seq++;
      // The mirror receiver answers for its partner
      min_rsp_q.push_back(rsp_answer(RSP_ERR_RESP, $urandom_range(31), seq));
      rsp_expect[seq] = 1'b0;
      seq++;
      // Tracker lines, header-only or two beats
      opc = dat_opcs[$urandom_range(3)];
      tgt = ($urandom_range(5) == 0) ? 38 : $urandom_range(31);
      r.hdr = dat_header(opc, seq, n);
      r.hdr[DAT_TGT_LSB+:6] = tgt[5:0];
      r.buf_line = 6'($urandom_range(63));
      r.hdr_only = ($urandom_range(3) == 0);
      // A home grant after a forward closes nothing, the forward did
      r.fwd = ($urandom_range(3) == 0);
      trk_line_q.push_back(r);
      closes = (tgt < 32) && (opc != DAT_HOME_DATA) && !r.fwd;
      dat_expect[seq] = closes;
      dat_closes += closes;
      seq++;
      // Snoops: a forward closes its requester's request when it leaves
      begin
        snp_t f;
        int k;
        k = $urandom_range(3);
        f = '0;
        f[SNP_OPC_LSB+:SNP_OPC_W] = (k == 0) ? SNP_INV : (k == 1) ? SNP_DGD : (k == 2) ? SNP_INV_FWD : SNP_DGD_FWD;
        f[SNP_ADDR_LSB+:ADDR_W] = seq;
        f[SNP_FWD_NODE_LSB+:NODE_W] = NODE_W'($urandom_range(31));
        snp_src_q.push_back(f);
        snp_expect[seq] = (k >= 2);
        snp_closes += (k >= 2);
        seq++;
        // Records of the mirror sender never close
        f[SNP_OPC_LSB+:SNP_OPC_W] = SNP_INV_FWD;
        f[SNP_ADDR_LSB+:ADDR_W] = seq;
        mout_snp_q.push_back(f);
        snp_expect[seq] = 1'b0;
        seq++;
      end
      // Lines of the mirror sender and flits of the mirror receiver never close here
      if (n % 3 == 0) begin
        r.fwd = 1'b0;
        r.hdr = dat_header(DAT_DATA_ACK, seq, n);
        r.hdr_only = ($urandom_range(1) == 0);
        mout_line_q.push_back(r);
        dat_expect[seq] = 1'b0;
        seq++;
        r.hdr = dat_header(DAT_DATA_ACK, seq, n);
        r.hdr[DAT_HDR_ONLY_LSB] = 1'b1;
        min_dat_q.push_back(r.hdr);
        dat_expect[seq] = 1'b0;
        seq++;
      end
    end
    wait_cycles(6000);
    if (snp_src_q.size() || mout_snp_q.size() || ing_q.size() || trk_rsp_q.size() || min_rsp_q.size() || trk_line_q.size()
        || mout_line_q.size() || min_dat_q.size())
      fail("messages left");
    foreach (rsp_closed_addr[i]) begin
      int a = int'(rsp_closed_addr[i]);
      if (!rsp_expect.exists(a) || !rsp_expect[a])
        fail($sformatf("RSP flit %0d reported as a final answer or twice", a));
      rsp_expect[a] = 1'b0;
    end
    foreach (dat_closed_addr[i]) begin
      int a = int'(dat_closed_addr[i] >> 6);
      if (!dat_expect.exists(a) || !dat_expect[a])
        fail($sformatf("DAT message %0d reported as a final answer or twice", a));
      dat_expect[a] = 1'b0;
    end
    // No message is reported twice, so equal totals mean none was missed
    if (rsp_closed_addr.size() != rsp_closes)
      fail($sformatf("%0d RSP closes, expected %0d", rsp_closed_addr.size(), rsp_closes));
    if (dat_closed_addr.size() != dat_closes)
      fail($sformatf("%0d DAT closes, expected %0d", dat_closed_addr.size(), dat_closes));
    foreach (snp_closed_addr[i]) begin
      int a = int'(snp_closed_addr[i]);
      if (!snp_expect.exists(a) || !snp_expect[a])
        fail($sformatf("SNP flit %0d reported as a forward or twice", a));
      snp_expect[a] = 1'b0;
    end
    if (snp_closed_addr.size() != snp_closes)
      fail($sformatf("%0d SNP closes, expected %0d", snp_closed_addr.size(), snp_closes));
    if (rsp_closes == 0 || dat_closes == 0 || snp_closes == 0) fail("no final answers were generated");
    if (retry_grants == 0 || retry_grants_reported != retry_grants)
      fail($sformatf("%0d RetryGrants reported, %0d sent", retry_grants_reported, retry_grants));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_quiet";
    case (test_name)
      "reset_quiet": test_reset_quiet();
      "credits": test_credits();
      "rr_fairness": test_rr_fairness();
      "dat_lines": test_dat_lines();
      "dat_latency": test_dat_latency();
      "final_answers": test_final_answers();
      default: fail("unknown test");
    endcase
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
