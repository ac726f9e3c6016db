// Testbench for sch_mout: drivers for S4, the tracker port and the partner,
// and a scoreboard of the record stream and the retirements

module tb_sch_mout;
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_regs.vh"

  localparam int WATCHDOG_CYCLES = 200000;
  localparam logic [SLICE_W-1:0] SLICE = 4'd3;
  localparam logic [SLICE_W-1:0] PARTNER = 4'd9;
  localparam logic [NODE_W-1:0] OWN_NODE = 6'd35;
  localparam logic [NODE_W-1:0] PARTNER_NODE = 6'd41;

  typedef logic [SNP_W-1:0] snp_t;
  typedef logic [RSP_W-1:0] rsp_t;
  typedef logic [ERR_EVENT_W-1:0] err_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  string test_name;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic ras_mirror_on = 1'b0, ras_fill_en = 1'b0, ras_mirror_abort = 1'b0;
  logic [TIMER_W-1:0] ras_mirror_timeout = 20'd65536;
  logic mout_ras_mirror_active, mout_ras_mirror_draining;
  logic mout_ras_mirror_timeout, mout_ras_mirror_off_done;
  logic ras_failover_start = 1'b0, min_promoted = 1'b0, fo_recall_done = 1'b0;
  logic mout_fo_draining, mout_fo_handed_over, mout_ras_failover_done, mout_ras_mirror_on_clear;
  logic min_mout_failover_yield = 1'b0, mout_min_failover_busy, mout_ras_failover_refused;
  logic [1:0] pipe_mout_rec_valid_s4 = 2'b00;
  logic [2*SNP_W-1:0] pipe_mout_rec_s4 = '0;
  logic mout_pipe_room, mout_pipe_mirrored, mout_pipe_fill_en;
  logic trk_mout_rec_valid = 1'b0;
  snp_t trk_mout_rec = '0;
  logic mout_trk_rec_ready;
  logic trk_mout_rec_owed = 1'b0;
  logic mout_retire_valid;
  logic [XID_W-1:0] mout_retire_xid;
  logic mout_abort;
  logic mout_fill_sent_valid;
  logic [XID_W-1:0] mout_fill_sent_xid;
  logic mout_fill_wait_end;
  logic mout_early_ok;
  logic ing_mout_rsp_valid = 1'b0;
  rsp_t ing_mout_rsp_flit = '0;
  logic mout_egr_snp_valid;
  snp_t mout_egr_snp_flit;
  logic egr_mout_snp_ready = 1'b0;
  logic mout_ras_err_valid;
  err_t mout_ras_err_event;

  sch_mout dut (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_id(SLICE),
      .strap_partner_id(PARTNER),
      .ras_mirror_on(ras_mirror_on),
      .ras_fill_en(ras_fill_en),
      .ras_mirror_abort(ras_mirror_abort),
      .ras_mirror_timeout(ras_mirror_timeout),
      .ras_failover_start(ras_failover_start),
      .min_promoted(min_promoted),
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

  // ---------------------------------------------------------------------
  // Failure and watchdog

  task automatic fail(string reason);
    $display("TEST FAILED %s: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1, "test failed");
  endtask

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) fail("cycle watchdog expired");
  end

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // Records

  function automatic snp_t random_record();
    snp_t r;
    logic [4:0] opc;
    r = '0;
    for (int w = 0; w < SNP_W; w += 32) r[w+:32] = $urandom();
    opc = REC_INV + 5'($urandom_range(5));
    r[SNP_OPC_LSB+:SNP_OPC_W] = opc;
    r[SNP_XID_LSB+:XID_W] = 7'($urandom_range(XIDS - 1));
    return r;
  endfunction

  // What the partner must see for a record queued as r
  function automatic snp_t expected_flit(snp_t r, logic [SEQ_W-1:0] seq);
    snp_t f;
    f = '0;
    f[SNP_OPC_LSB+:SNP_OPC_W] = r[SNP_OPC_LSB+:SNP_OPC_W];
    f[SNP_SRC_LSB+:NODE_W] = OWN_NODE;
    f[SNP_TGT_LSB+:NODE_W] = PARTNER_NODE;
    f[SNP_XID_LSB+:XID_W] = r[SNP_XID_LSB+:XID_W];
    f[SNP_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W] = r[SNP_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W];
    f[SNP_SEQ_LSB+:SEQ_W] = seq;
    f[SNP_REC_OWNER_LSB+:SNP_W-SNP_REC_OWNER_LSB] = r[SNP_REC_OWNER_LSB+:SNP_W-SNP_REC_OWNER_LSB];
    return f;
  endfunction

  // ---------------------------------------------------------------------
  // Scoreboard

  snp_t expect_q[$];
  logic [XID_W:0] sent_q[$];  // {notifies, xid} sent and not yet acknowledged
  logic [XID_W-1:0] acked_q[$];  // retirements owed to trackers, in order
  int sent_total = 0, stop_sent = 0, retired_total = 0, off_done_count = 0;
  int timeout_count = 0, abort_count = 0;
  int handover_sent = 0, handover_total = 0, failover_done_count = 0, on_clear_count = 0;
  int max_unacked = 0;
  logic [SEQ_W-1:0] expect_seq = '0;
  err_t errors[$];
  logic allow_s4_while_off = 1'b0;

  // Every Fill that leaves is reported to its tracker in the next cycle
  logic fill_left = 1'b0;
  logic [XID_W-1:0] fill_left_xid;
  always @(posedge clk) begin
    if (rst_n) begin
      if (mout_fill_sent_valid !== fill_left) fail("Fill sent report");
      if (fill_left && (mout_fill_sent_xid !== fill_left_xid)) fail("Fill sent xid");
      fill_left <= mout_egr_snp_valid && egr_mout_snp_ready &&
          (mout_egr_snp_flit[SNP_OPC_LSB+:SNP_OPC_W] == REC_FILL);
      fill_left_xid <= mout_egr_snp_flit[SNP_XID_LSB+:XID_W];
    end
  end

  // The fill wait ends MIRROR_TIMEOUT cycles after the latest abort pulse, in the same cycle
  // for zero
  logic [TIMER_W-1:0] timeout_before;
  int fill_wait_left = -1;
  int fill_wait_ends = 0;
  always @(posedge clk) begin
    int left;
    if (!rst_n) begin
      fill_wait_left <= -1;
    end else begin
      left = mout_abort ? int'(timeout_before) : fill_wait_left;
      if (mout_fill_wait_end !== (left == 0))
        fail($sformatf("fill wait end %0d with %0d cycles left", mout_fill_wait_end, left));
      if (mout_fill_wait_end) fill_wait_ends++;
      fill_wait_left <= (left > 0) ? left - 1 : -1;
    end
    timeout_before <= ras_mirror_timeout;
  end

  int refused_count = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      // A refused failover goes on with the same stream, so a record may follow Handover
      if (mout_ras_failover_refused) begin
        handover_sent = 0;
        refused_count++;
      end
      if (mout_fo_draining && !mout_min_failover_busy) fail("busy low during the failover drain");
      if (mout_min_failover_busy && !mout_fo_draining && !ras_failover_start)
        fail("busy high without a failover or a start");
      // Queued this cycle: S4 slots first, then the tracker
      if (mout_ras_mirror_active) begin
        if (pipe_mout_rec_valid_s4[0]) expect_q.push_back(pipe_mout_rec_s4[0+:SNP_W]);
        if (pipe_mout_rec_valid_s4[1]) expect_q.push_back(pipe_mout_rec_s4[SNP_W+:SNP_W]);
        if (trk_mout_rec_valid && mout_trk_rec_ready) expect_q.push_back(trk_mout_rec);
      end
      if (mout_egr_snp_valid && egr_mout_snp_ready) begin
        snp_t want;
        logic [4:0] opc;
        opc = mout_egr_snp_flit[SNP_OPC_LSB+:SNP_OPC_W];
        if (handover_sent != 0) fail("record sent behind Handover");
        if (opc == REC_STOP) begin
          if (expect_q.size() != 0) fail($sformatf("Stop sent ahead of %0d records", expect_q.size()));
          if (trk_mout_rec_owed) fail("Stop sent while a tracker owes a record");
          want = '0;
          want[SNP_OPC_LSB+:SNP_OPC_W] = REC_STOP;
          want = expected_flit(want, expect_seq);
          stop_sent++;
        end else if (opc == REC_HANDOVER) begin
          if (expect_q.size() != 0) fail($sformatf("Handover sent ahead of %0d records", expect_q.size()));
          if (trk_mout_rec_owed) fail("Handover sent while a tracker owes a record");
          if (!fo_recall_done) fail("Handover sent before the recall walk ended");
          want = '0;
          want[SNP_OPC_LSB+:SNP_OPC_W] = REC_HANDOVER;
          want = expected_flit(want, expect_seq);
          handover_sent++;
          handover_total++;
        end else begin
          if (expect_q.size() == 0) fail("record sent that was never queued");
          want = expected_flit(expect_q.pop_front(), expect_seq);
        end
        if (mout_egr_snp_flit !== want)
          fail($sformatf("record %0d: sent %h, expected %h", sent_total, mout_egr_snp_flit, want));
        sent_q.push_back({(opc != REC_STOP) && (opc != REC_HANDOVER),
                          mout_egr_snp_flit[SNP_XID_LSB+:XID_W]});
        if (sent_q.size() > MIRROR_WINDOW) fail("more than 32 records unretired");
        if (sent_q.size() > max_unacked) max_unacked = sent_q.size();
        expect_seq++;
        sent_total++;
      end
      if (mout_retire_valid) begin
        if (acked_q.size() == 0) fail($sformatf("retirement of xid %0d never acknowledged", mout_retire_xid));
        if (mout_retire_xid !== acked_q[0])
          fail($sformatf("retired xid %0d, expected %0d", mout_retire_xid, acked_q[0]));
        void'(acked_q.pop_front());
        retired_total++;
      end
      if (mout_ras_mirror_off_done) off_done_count++;
      if (mout_ras_mirror_timeout) timeout_count++;
      if (mout_abort) abort_count++;
      if (mout_ras_err_valid) errors.push_back(mout_ras_err_event);
      if (mout_ras_failover_done) failover_done_count++;
      if (mout_ras_mirror_on_clear) on_clear_count++;
      if (!mout_ras_mirror_active) handover_sent = 0;
      if (mout_ras_mirror_draining && !mout_ras_mirror_active) fail("draining while not active");
      if (mout_fo_draining && (!mout_ras_mirror_active || mout_ras_mirror_draining))
        fail("failover drain outside active mirroring");
      if (mout_fo_draining && mout_fo_handed_over) fail("failover draining after the handover");
      // Mirrored follows the status bits, except once Handover is queued
      if (mout_pipe_mirrored && !(mout_ras_mirror_active && !mout_ras_mirror_draining))
        fail("mirrored while not active or draining");
      if (!mout_pipe_mirrored && mout_ras_mirror_active && !mout_ras_mirror_draining && !mout_fo_draining)
        fail("not mirrored while active");
      if (mout_pipe_fill_en != (mout_pipe_mirrored && ras_fill_en)) fail("fill enable");
    end
  end

  // ---------------------------------------------------------------------
  // Drivers

  int s4_rate = 0;  // percent of cycles S4 writes
  int trk_rate = 0;  // percent of cycles a tracker offers a record
  int egr_rate = 100;  // percent of cycles egress takes a record
  int ack_rate = 0;  // percent of cycles the partner acknowledges
  int ack_max = 32;

  always @(negedge clk) begin
    if (rst_n) begin
      egr_mout_snp_ready <= ($urandom_range(99) < egr_rate);
    end
  end

  // S4: one or two slots, only with room and while mirrored
  always @(negedge clk) begin
    pipe_mout_rec_valid_s4 <= 2'b00;
    if (rst_n && mout_pipe_room && mout_pipe_mirrored && ($urandom_range(99) < s4_rate)) begin
      logic [1:0] slots;
      slots = 2'($urandom_range(1, 3));
      pipe_mout_rec_valid_s4 <= slots;
      pipe_mout_rec_s4 <= {random_record(), random_record()};
    end
  end

  // Tracker: a record stays offered until taken
  logic mout_trk_rec_ready_seen = 1'b0;
  always @(posedge clk) mout_trk_rec_ready_seen <= mout_trk_rec_ready;

  logic trk_auto = 1'b0;
  always @(negedge clk) begin
    if (rst_n && trk_auto) begin
      if (trk_mout_rec_valid && mout_trk_rec_ready_seen) begin
        trk_mout_rec_valid <= 1'b0;
      end
      if ((!trk_mout_rec_valid || mout_trk_rec_ready_seen) && ($urandom_range(99) < trk_rate)) begin
        trk_mout_rec_valid <= 1'b1;
        trk_mout_rec <= random_record();
      end
    end
  end

  // Partner: MirrorAck for some of what it has received
  task automatic send_rsp(logic [4:0] opc, int credits, logic [XID_W-1:0] xid);
    rsp_t f;
    f = '0;
    f[RSP_OPC_LSB+:RSP_OPC_W] = opc;
    f[RSP_SRC_LSB+:NODE_W] = PARTNER_NODE;
    f[RSP_TGT_LSB+:NODE_W] = OWN_NODE;
    f[RSP_XID_LSB+:XID_W] = xid;
    f[RSP_ADDR_LSB+:ADDR_W] = {$urandom(), $urandom()};
    f[RSP_CREDITS_LSB+:6] = credits[5:0];
    ing_mout_rsp_flit = f;
    ing_mout_rsp_valid = 1'b1;
    @(negedge clk);
    ing_mout_rsp_valid = 1'b0;
  endtask

  // Acknowledge n of the records sent so far, as the partner would
  task automatic ack(int n);
    for (int k = 0; k < n; k++) begin
      logic [XID_W:0] s;
      s = sent_q.pop_front();
      if (s[XID_W]) acked_q.push_back(s[XID_W-1:0]);
    end
    send_rsp(RSP_MIRROR_ACK, n, '0);
  endtask

  always @(negedge clk) begin
    if (rst_n && !ing_mout_rsp_valid && sent_q.size() != 0 && ($urandom_range(99) < ack_rate)) begin
      int n;
      n = $urandom_range(1, sent_q.size() < ack_max ? sent_q.size() : ack_max);
      ack(n);
    end
  end

  // Registers: MIRROR_ON is cleared the cycle after the request, as sch_ras does
  always @(posedge clk) begin
    if (rst_n && mout_ras_mirror_on_clear) ras_mirror_on <= 1'b0;
  end

  // ---------------------------------------------------------------------
  // Helpers

  task automatic start();
    #1 rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  task automatic turn_on();
    ras_mirror_on = 1'b1;
    wait_cycles(2);
    if (!mout_ras_mirror_active || !mout_pipe_mirrored) fail("mirroring did not turn on");
    expect_seq = '0;
  endtask

  task automatic wait_for(ref int counter, input int value, input int limit, input string what);
    int n;
    n = 0;
    while (counter < value) begin
      @(negedge clk);
      if (++n > limit) fail($sformatf("timed out waiting for %s", what));
    end
  endtask

  task automatic expect_error(int code, string what);
    err_t e;
    if (errors.size() == 0) fail($sformatf("%s: no event logged", what));
    e = errors.pop_front();
    if (e[ERR_EVENT_W-1-:ERR_CODE_W] != code[ERR_CODE_W-1:0])
      fail($sformatf("%s: logged code %0d, expected %0d", what, e[ERR_EVENT_W-1-:ERR_CODE_W], code));
  endtask

  task automatic expect_no_error(string what);
    if (errors.size() != 0)
      fail($sformatf("%s: unexpected event with code %0d", what, errors[0][ERR_EVENT_W-1-:ERR_CODE_W]));
  endtask

  // Offer n tracker records one after another
  task automatic tracker_records(int n);
    for (int k = 0; k < n; k++) begin
      trk_mout_rec_valid = 1'b1;
      trk_mout_rec = random_record();
      do @(posedge clk); while (!mout_trk_rec_ready);
      @(negedge clk);
      trk_mout_rec_valid = 1'b0;
    end
  endtask

  // One S4 dispatch with the given slots, waiting for room
  logic [1:0] forced_slots;
  logic [2*SNP_W-1:0] forced_records;
  task automatic s4_dispatch(logic [1:0] slots);
    while (!(mout_pipe_room && mout_pipe_mirrored)) @(negedge clk);
    forced_slots = slots;
    forced_records = {random_record(), random_record()};
    force pipe_mout_rec_valid_s4 = forced_slots;
    force pipe_mout_rec_s4 = forced_records;
    @(negedge clk);
    release pipe_mout_rec_valid_s4;
    release pipe_mout_rec_s4;
    pipe_mout_rec_valid_s4 = 2'b00;
  endtask

  task automatic drain_and_check();
    int done_before;
    done_before = off_done_count;
    ras_mirror_on = 1'b0;
    wait_cycles(1);
    if (mout_pipe_mirrored || !mout_ras_mirror_draining) fail("drain did not start");
    wait_for(off_done_count, done_before + 1, 20000, "the end of the drain");
    wait_cycles(1);
    if (mout_ras_mirror_active || mout_ras_mirror_draining) fail("status after the drain");
    if (expect_q.size() != 0 || sent_q.size() != 0 || acked_q.size() != 0)
      fail($sformatf("drain ended with %0d queued, %0d unacknowledged, %0d unretired", expect_q.size(),
                     sent_q.size(), acked_q.size()));
  endtask

  // ---------------------------------------------------------------------
  // Tests

  task automatic test_stream();
    start();
    if (mout_ras_mirror_active || mout_egr_snp_valid || !mout_pipe_room) fail("state after reset");
    if (off_done_count != 0 || timeout_count != 0 || errors.size() != 0) fail("pulse after reset");
    ras_fill_en = 1'b1;
    turn_on();
    egr_rate = 100;
    s4_dispatch(2'b01);
    s4_dispatch(2'b11);
    s4_dispatch(2'b10);
    tracker_records(3);
    wait_cycles(10);
    if (sent_total != 7) fail($sformatf("%0d records sent, expected 7", sent_total));
    ack(3);
    ack(4);
    wait_cycles(10);
    if (retired_total != 7) fail($sformatf("%0d retirements, expected 7", retired_total));
    expect_no_error("stream");
    ack_rate = 30;
    drain_and_check();
    if (stop_sent != 1) fail("no Stop");
    // The next turn-on numbers from zero again
    ack_rate = 0;
    turn_on();
    s4_dispatch(2'b11);
    wait_cycles(5);
    if (sent_total != 10) fail("records after the second turn-on");
    ack_rate = 50;
    drain_and_check();
    expect_no_error("second turn-on");
  endtask

  task automatic test_window();
    int t0;
    start();
    ras_mirror_timeout = 20'd200;
    turn_on();
    t0 = cycle;
    // 48 records fill the window and the queue
    for (int k = 0; k < 24; k++) s4_dispatch(2'b11);
    wait_cycles(20);
    if (sent_total != MIRROR_WINDOW) fail($sformatf("%0d sent into a window of 32", sent_total));
    if (mout_pipe_room) fail("room with 16 records queued");
    if (mout_trk_rec_ready) fail("tracker port ready with 16 records queued");
    wait_for(timeout_count, 1, 400, "the MirrorAck timeout");
    if (cycle - t0 < 195) fail($sformatf("timeout after %0d cycles", cycle - t0));
    wait_cycles(400);
    if (timeout_count != 1) fail("timeout raised more than once in one silence");
    ack(5);
    wait_cycles(10);
    if (sent_total != MIRROR_WINDOW + 5) fail("credits did not reopen the window");
    if (retired_total != 5) fail("retirements after the first MirrorAck");
    ack_rate = 20;
    drain_and_check();
    expect_no_error("window");
  endtask

  task automatic test_drain_owed();
    start();
    turn_on();
    ack_rate = 40;
    s4_dispatch(2'b11);
    trk_mout_rec_owed = 1'b1;
    ras_mirror_on = 1'b0;
    wait_cycles(2);
    if (mout_pipe_mirrored || !mout_ras_mirror_draining || !mout_ras_mirror_active)
      fail("status at the drain");
    // Trackers decided before the drain still send their records
    tracker_records(4);
    wait_cycles(50);
    if (stop_sent != 0) fail("Stop sent while a tracker owed a record");
    tracker_records(2);
    trk_mout_rec_owed = 1'b0;
    wait_for(off_done_count, 1, 2000, "the end of the drain");
    if (stop_sent != 1) fail("no Stop");
    if (sent_total != 9) fail($sformatf("%0d records, expected 9", sent_total));
    wait_cycles(2);
    if (expect_q.size() != 0 || acked_q.size() != 0) fail("records left after the drain");
    expect_no_error("drain");
  endtask

  task automatic test_abort();
    int retired_at_abort;
    start();
    turn_on();
    for (int k = 0; k < 20; k++) s4_dispatch(2'b11);
    wait_cycles(20);
    ack(10);
    wait_cycles(20);
    ras_mirror_on = 1'b0;
    wait_cycles(30);
    if (!mout_ras_mirror_draining) fail("not draining");
    if (off_done_count != 0) fail("drain ended without MirrorAcks");
    retired_at_abort = retired_total;
    ras_mirror_timeout = 20'd40;
    ras_mirror_abort = 1'b1;
    @(negedge clk);
    ras_mirror_abort = 1'b0;
    wait_cycles(3);
    if (abort_count != 1) fail("no abort pulse");
    if (off_done_count != 1) fail("no off-done at the abort");
    if (mout_ras_mirror_active || mout_ras_mirror_draining || mout_egr_snp_valid) fail("state after the abort");
    expect_error(ERR_MIRROR_ABORT, "abort");
    // A MirrorAck that arrives afterwards is unexpected. FillFails never reach this unit.
    send_rsp(RSP_MIRROR_ACK, 4, '0);
    wait_cycles(3);
    if (retired_total != retired_at_abort) fail("retirement after the abort");
    expect_error(ERR_RSP_UNEXPECTED, "MirrorAck after the abort");
    expect_no_error("abort");
    // A tracker record after the abort is taken and dropped
    tracker_records(2);
    wait_cycles(5);
    if (mout_egr_snp_valid || mout_retire_valid) fail("record after the abort");
    wait_cycles(40);
    if (fill_wait_ends != 1) fail("fill wait did not end once after the abort");
    expect_q.delete();
    sent_q.delete();
    acked_q.delete();
    // Abort while mirroring runs is ignored
    turn_on();
    ras_mirror_abort = 1'b1;
    @(negedge clk);
    ras_mirror_abort = 1'b0;
    wait_cycles(3);
    if (abort_count != 1 || !mout_pipe_mirrored) fail("abort outside a drain took effect");
    s4_dispatch(2'b01);
    ack_rate = 50;
    drain_and_check();
    expect_no_error("after the abort");
  endtask

  // One CTRL write that clears MIRROR_ON and sets MIRROR_ABORT ends mirroring at once
  task automatic test_abort_with_clear();
    start();
    turn_on();
    for (int k = 0; k < 4; k++) s4_dispatch(2'b11);
    wait_cycles(10);
    ras_mirror_on = 1'b0;
    ras_mirror_abort = 1'b1;
    @(negedge clk);
    ras_mirror_abort = 1'b0;
    wait_cycles(3);
    if (abort_count != 1 || off_done_count != 1) fail("abort in the write that clears MIRROR_ON");
    if (mout_ras_mirror_active || mout_ras_mirror_draining) fail("state after the abort");
    if (stop_sent != 0) fail("Stop sent by an aborted drain");
    expect_error(ERR_MIRROR_ABORT, "abort with clear");
    expect_no_error("abort with clear");
    if (retired_total != 0) fail("retirement without a MirrorAck");
    // A later abort during the fill wait starts it again, and zero ends it at the abort
    if (fill_wait_ends != 0) fail("fill wait ended early");
    ras_mirror_timeout = 20'd30;
    for (int k = 0; k < 2; k++) begin
      turn_on();
      ras_mirror_on = 1'b0;
      ras_mirror_abort = 1'b1;
      @(negedge clk);
      ras_mirror_abort = 1'b0;
      if (k == 0) wait_cycles(15);
    end
    wait_cycles(20);
    if (fill_wait_ends != 0) fail("fill wait ended although a second abort restarted it");
    wait_cycles(15);
    if (fill_wait_ends != 1) fail("restarted fill wait did not end");
    ras_mirror_timeout = 20'd0;
    turn_on();
    ras_mirror_on = 1'b0;
    ras_mirror_abort = 1'b1;
    @(negedge clk);
    ras_mirror_abort = 1'b0;
    wait_cycles(3);
    if (fill_wait_ends != 2) fail("fill wait of zero did not end at the abort");
    for (int k = 0; k < 3; k++) expect_error(ERR_MIRROR_ABORT, "later abort");
    expect_no_error("abort with clear");
  endtask

  task automatic test_excess_credits();
    start();
    turn_on();
    send_rsp(RSP_MIRROR_ACK, 1, '0);
    wait_cycles(3);
    expect_error(ERR_RSP_UNEXPECTED, "MirrorAck with nothing unretired");
    s4_dispatch(2'b11);
    s4_dispatch(2'b01);
    wait_cycles(5);
    // Three unretired, five credits
    for (int k = 0; k < 3; k++) begin
      logic [XID_W:0] s;
      s = sent_q.pop_front();
      acked_q.push_back(s[XID_W-1:0]);
    end
    send_rsp(RSP_MIRROR_ACK, 5, '0);
    wait_cycles(6);
    expect_error(ERR_RSP_UNEXPECTED, "excess credits");
    if (retired_total != 3) fail($sformatf("%0d retirements, expected 3", retired_total));
    // The window is still right: 32 more go out
    for (int k = 0; k < 17; k++) s4_dispatch(2'b11);
    wait_cycles(20);
    if (sent_total != 3 + MIRROR_WINDOW) fail($sformatf("%0d sent after the excess", sent_total));
    ack_rate = 50;
    drain_and_check();
    expect_no_error("excess");
  endtask

  // Early grants wait for the first MirrorAck after each turn-on
  task automatic test_early_ok();
    start();
    if (mout_early_ok) fail("early grants allowed after reset");
    turn_on();
    s4_dispatch(2'b11);
    wait_cycles(20);
    if (sent_total != 2) fail("records not sent");
    if (mout_early_ok) fail("early grants allowed before the first MirrorAck");
    ack(1);
    wait_cycles(2);
    if (!mout_early_ok) fail("early grants still held after the first MirrorAck");
    ack(1);
    ack_rate = 50;
    drain_and_check();
    if (!mout_early_ok) fail("early grants held after the drain");
    // A stray MirrorAck with nothing unretired does not count
    ack_rate = 0;
    turn_on();
    if (mout_early_ok) fail("early grants allowed right after the second turn-on");
    send_rsp(RSP_MIRROR_ACK, 1, '0);
    wait_cycles(3);
    expect_error(ERR_RSP_UNEXPECTED, "stray MirrorAck");
    if (mout_early_ok) fail("a stray MirrorAck allowed early grants");
    s4_dispatch(2'b01);
    wait_cycles(5);
    ack(1);
    wait_cycles(2);
    if (!mout_early_ok) fail("early grants held after the MirrorAck");
    // An abort counts every awaited MirrorAck as received
    turn_on_again_after_drain();
    s4_dispatch(2'b01);
    wait_cycles(5);
    if (mout_early_ok) fail("early grants allowed before the abort");
    ras_mirror_on = 1'b0;
    ras_mirror_abort = 1'b1;
    @(negedge clk);
    ras_mirror_abort = 1'b0;
    wait_cycles(3);
    expect_error(ERR_MIRROR_ABORT, "abort");
    if (!mout_early_ok) fail("early grants held after the abort");
    expect_no_error("early grants");
  endtask

  // ---------------------------------------------------------------------
  // Failover

  task automatic pulse_start();
    ras_failover_start = 1'b1;
    @(negedge clk);
    ras_failover_start = 1'b0;
  endtask

  task automatic pulse_abort();
    ras_mirror_abort = 1'b1;
    @(negedge clk);
    ras_mirror_abort = 1'b0;
  endtask

  task automatic expect_refused(string what);
    pulse_start();
    wait_cycles(3);
    expect_error(ERR_FAILOVER_REFUSED, what);
    expect_no_error(what);
  endtask

  task automatic start_failover();
    pulse_start();
    if (!mout_fo_draining) fail("failover drain did not start");
    if (!mout_pipe_mirrored || !mout_ras_mirror_active || mout_ras_mirror_draining)
      fail("mirroring state at the failover start");
    expect_no_error("failover start");
  endtask

  // Failover drain with records from S4 and the trackers, CTRL.MIRROR_ON
  // cleared on the way, then the walk ends and Handover goes behind them all
  task automatic test_failover();
    int sent_before;
    start();
    turn_on();
    for (int k = 0; k < 5; k++) s4_dispatch(2'b11);
    wait_cycles(20);
    ack(6);
    start_failover();
    // Records still flow during the drain, and trackers still retire
    s4_dispatch(2'b01);
    tracker_records(2);
    ras_mirror_on = 1'b0;
    wait_cycles(10);
    if (!mout_fo_draining || mout_ras_mirror_draining || !mout_pipe_mirrored)
      fail("clearing MIRROR_ON during the failover drain took effect");
    if (stop_sent != 0) fail("Stop during the failover drain");
    for (int k = 0; k < 20; k++) s4_dispatch(2'b11);
    // A tracker still owes a record: no Handover yet
    trk_mout_rec_owed = 1'b1;
    fo_recall_done = 1'b1;
    wait_cycles(40);
    if (handover_sent != 0) fail("Handover while a tracker owed a record");
    if (!mout_pipe_mirrored) fail("mirroring stopped before Handover was queued");
    ack(20);
    tracker_records(1);
    s4_dispatch(2'b11);
    s4_dispatch(2'b11);
    wait_cycles(10);
    if (sent_total != 6 + 20 + MIRROR_WINDOW) fail($sformatf("window not full, %0d sent", sent_total));
    s4_dispatch(2'b01);
    trk_mout_rec_owed = 1'b0;
    wait_cycles(30);
    if (mout_pipe_mirrored) fail("still mirrored with Handover queued");
    if (mout_pipe_fill_en) fail("fills enabled with Handover queued");
    // The window is full, so Handover waits behind the queued record
    if (handover_total != 0) fail("Handover sent into a full window");
    sent_before = sent_total;
    ack_rate = 30;
    wait_for(failover_done_count, 1, 20000, "the handover");
    ack_rate = 0;
    if (handover_total != 1) fail("no Handover");
    if (sent_total != sent_before + 2) fail($sformatf("%0d records after the full window", sent_total - sent_before));
    wait_cycles(1);
    if (!mout_fo_handed_over || mout_fo_draining || mout_ras_mirror_active) fail("state after the handover");
    if (on_clear_count != 1) fail("MIRROR_ON not cleared at the handover");
    if (off_done_count != 0) fail("off-done at the handover");
    if (abort_count != 0) fail("abort pulse at the handover");
    if (expect_q.size() != 0 || sent_q.size() != 0 || acked_q.size() != 0)
      fail("records left after the handover");
    if (retired_total != 10 + 3 + 40 + 1 + 4 + 1) fail($sformatf("%0d retirements", retired_total));
    fo_recall_done = 1'b0;
    expect_no_error("handover");
    // Handed over until reset: no turn-on, no second failover, no late Handover
    ras_mirror_on = 1'b1;
    wait_cycles(10);
    if (mout_ras_mirror_active) fail("mirroring turned on after the handover");
    expect_refused("start after the handover");
    if (failover_done_count != 1 || !mout_fo_handed_over) fail("handed over state");
    start();
    if (mout_fo_handed_over || mout_fo_draining) fail("handed over after reset");
    turn_on();
    ras_mirror_on = 1'b1;
    start_failover();
  endtask

  // Every start that the conditions refuse is logged and changes nothing
  task automatic test_failover_refused();
    start();
    expect_refused("start while mirroring is off");
    if (mout_fo_draining || mout_ras_mirror_active) fail("failover while off");
    turn_on();
    s4_dispatch(2'b11);
    ras_mirror_on = 1'b0;
    wait_cycles(2);
    if (!mout_ras_mirror_draining) fail("drain did not start");
    expect_refused("start during the mirroring drain");
    if (mout_fo_draining) fail("failover during the mirroring drain");
    ack_rate = 50;
    wait_for(off_done_count, 1, 2000, "the end of the drain");
    ack_rate = 0;
    wait_cycles(2);
    // Promoted slice
    turn_on();
    min_promoted = 1'b1;
    expect_refused("start while promoted");
    if (mout_fo_draining) fail("failover while promoted");
    min_promoted = 1'b0;
    // A second start during the failover drain
    start_failover();
    expect_refused("second start");
    if (!mout_fo_draining) fail("second start ended the failover");
    // A start in the cycle of an abort
    ras_failover_start = 1'b1;
    ras_mirror_abort = 1'b1;
    @(negedge clk);
    ras_failover_start = 1'b0;
    ras_mirror_abort = 1'b0;
    wait_cycles(4);
    expect_error(ERR_MIRROR_ABORT, "abort");
    expect_error(ERR_FAILOVER_REFUSED, "start with the abort");
    expect_no_error("start with the abort");
    if (mout_fo_draining || mout_ras_mirror_active) fail("state after the abort");
    // Start and a MIRROR_ON clear in the same cycle: the start wins
    expect_q.delete();
    sent_q.delete();
    acked_q.delete();
    turn_on();
    ras_mirror_on = 1'b0;
    start_failover();
    wait_cycles(5);
    if (!mout_fo_draining || mout_ras_mirror_draining) fail("start lost to the MIRROR_ON clear");
    if (failover_done_count != 0) fail("failover done without a handover");
  endtask

  // An abort during the failover drain ends it without a handover, before
  // Handover is queued and while it waits behind a full window. Once Handover
  // has left, the abort is ignored and the handover follows its MirrorAck.
  task automatic test_failover_abort();
    int sent_before;
    int retired_at_abort;
    start();
    turn_on();
    start_failover();
    for (int k = 0; k < 20; k++) s4_dispatch(2'b11);
    wait_cycles(20);
    ack(8);
    wait_cycles(10);
    retired_at_abort = retired_total;
    pulse_abort();
    // MIRROR_ON is still set in the cycle after the abort, and must not turn mirroring on
    for (int k = 0; k < 4; k++) begin
      if (mout_ras_mirror_active) fail("mirroring active after the failover abort");
      @(negedge clk);
    end
    if (abort_count != 1 || off_done_count != 1 || on_clear_count != 1) fail("abort pulses");
    if (mout_fo_draining || mout_fo_handed_over || failover_done_count != 0) fail("failover state after the abort");
    if (ras_mirror_on) fail("MIRROR_ON not cleared by the abort");
    if (retired_total != retired_at_abort) fail("retirement at the abort");
    expect_error(ERR_MIRROR_ABORT, "failover abort");
    expect_no_error("failover abort");
    expect_q.delete();
    sent_q.delete();
    acked_q.delete();
    // Handover queued behind a full window: the abort is taken, and Handover never leaves
    turn_on();
    start_failover();
    for (int k = 0; k < 17; k++) s4_dispatch(2'b11);
    wait_cycles(20);
    if (sent_q.size() != MIRROR_WINDOW) fail("window not full");
    fo_recall_done = 1'b1;
    wait_cycles(10);
    if (mout_pipe_mirrored || !mout_fo_draining) fail("Handover not queued");
    sent_before = sent_total;
    pulse_abort();
    wait_cycles(3);
    if (abort_count != 2 || off_done_count != 2 || on_clear_count != 2) fail("second abort pulses");
    if (mout_fo_draining || mout_fo_handed_over || mout_ras_mirror_active || failover_done_count != 0)
      fail("state after the abort of a queued Handover");
    expect_error(ERR_MIRROR_ABORT, "abort with Handover queued");
    send_rsp(RSP_MIRROR_ACK, 32, '0);
    wait_cycles(20);
    expect_error(ERR_RSP_UNEXPECTED, "MirrorAck after the abort");
    if (sent_total != sent_before || handover_total != 0) fail("record sent after the abort");
    if (mout_fo_handed_over || failover_done_count != 0) fail("late MirrorAck handed over");
    fo_recall_done = 1'b0;
    expect_no_error("abort with Handover queued");
    expect_q.delete();
    sent_q.delete();
    acked_q.delete();

    // Handover sent: the abort is ignored and logs nothing, and the MirrorAck hands over
    turn_on();
    start_failover();
    s4_dispatch(2'b11);
    fo_recall_done = 1'b1;
    wait_cycles(10);
    if (handover_sent != 1) fail("Handover not sent");
    if (mout_ras_mirror_active != 1 || !mout_fo_draining) fail("state with Handover unretired");
    pulse_abort();
    wait_cycles(3);
    if (abort_count != 2 || off_done_count != 2 || on_clear_count != 2) fail("abort taken after Handover left");
    if (!mout_fo_draining || !mout_ras_mirror_active) fail("abort after Handover left ended the drain");
    expect_no_error("abort after Handover left");
    ack(3);
    wait_for(failover_done_count, 1, 100, "the handover after the ignored abort");
    wait_cycles(2);
    fo_recall_done = 1'b0;
    if (!mout_fo_handed_over || mout_fo_draining || off_done_count != 2 || on_clear_count != 3)
      fail("state after the handover");
    expect_no_error("failover abort");
  endtask

  // Failover at both slices

  task automatic expect_refused_event(int id, string what);
    err_t e;
    if (errors.size() == 0) fail($sformatf("%s: no event logged", what));
    e = errors.pop_front();
    if (e[ERR_EVENT_W-1-:ERR_CODE_W] != ERR_FAILOVER_REFUSED)
      fail($sformatf("%s: logged code %0d", what, e[ERR_EVENT_W-1-:ERR_CODE_W]));
    if (e[ERR_ID_W-1:0] != id[ERR_ID_W-1:0])
      fail($sformatf("%s: reason %0d, expected %0d", what, e[ERR_ID_W-1:0], id));
    if (e[ERR_ID_W+:NODE_W] != PARTNER_NODE) fail($sformatf("%s: node %0d", what, e[ERR_ID_W+:NODE_W]));
    if (e[ERR_ID_W+NODE_W+:ADDR_W] != '0) fail($sformatf("%s: address not zero", what));
  endtask

  // HandoverRefused for every record sent and not yet acknowledged
  task automatic refuse_handover();
    int n;
    n = sent_q.size();
    for (int k = 0; k < n; k++) begin
      logic [XID_W:0] s;
      s = sent_q.pop_front();
      if (s[XID_W]) acked_q.push_back(s[XID_W-1:0]);
    end
    send_rsp(RSP_HANDOVER_REFUSED, n, '0);
  endtask

  task automatic expect_mirroring_again(string what);
    if (mout_fo_draining || mout_fo_handed_over) fail($sformatf("%s: failover state", what));
    if (!mout_ras_mirror_active || mout_ras_mirror_draining || !mout_pipe_mirrored)
      fail($sformatf("%s: mirroring not back on", what));
    if (mout_min_failover_busy) fail($sformatf("%s: still busy", what));
    if (failover_done_count != 0 || on_clear_count != 0 || off_done_count != 0 || abort_count != 0)
      fail($sformatf("%s: handover, clear, off-done or abort pulse", what));
  endtask

  // The partner accepts: busy from the start cycle to the handover, nothing refused
  task automatic test_failover_accept();
    start();
    turn_on();
    s4_dispatch(2'b11);
    ras_failover_start = 1'b1;
    #1;
    if (!mout_min_failover_busy) fail("busy not raised in the start cycle");
    @(negedge clk);
    ras_failover_start = 1'b0;
    if (!mout_fo_draining || !mout_min_failover_busy) fail("failover drain did not start");
    fo_recall_done = 1'b1;
    wait_cycles(10);
    if (handover_sent != 1) fail("Handover not sent");
    wait_cycles(200);
    if (!mout_fo_draining || !mout_min_failover_busy) fail("drain ended before the answer");
    ack(sent_q.size());
    wait_for(failover_done_count, 1, 100, "the handover");
    wait_cycles(2);
    fo_recall_done = 1'b0;
    if (!mout_fo_handed_over || mout_min_failover_busy) fail("state after the handover");
    if (refused_count != 0) fail("refused pulse at the handover");
    expect_no_error("accepted Handover");
  endtask

  // The partner refuses a Handover sent behind a full window. Answers that do
  // not fit are logged and change nothing. The refused home mirrors on with
  // the next SEQ and can start again.
  task automatic test_failover_refuse();
    int cycles;
    start();
    turn_on();
    for (int k = 0; k < 4; k++) s4_dispatch(2'b11);
    wait_cycles(10);
    ack(8);
    start_failover();
    // A refusal before any Handover has left
    send_rsp(RSP_HANDOVER_REFUSED, 1, '0);
    wait_cycles(3);
    expect_error(ERR_RSP_UNEXPECTED, "refusal during the drain");
    expect_no_error("refusal during the drain");
    if (!mout_fo_draining) fail("early refusal ended the drain");
    for (int k = 0; k < 15; k++) s4_dispatch(2'b11);
    s4_dispatch(2'b01);
    wait_cycles(20);
    fo_recall_done = 1'b1;
    wait_cycles(10);
    if (handover_sent != 1 || sent_q.size() != MIRROR_WINDOW) fail("Handover not last in a full window");
    wait_cycles(300);
    if (!mout_fo_draining || !mout_ras_mirror_active) fail("drain ended before the answer");
    // A refusal that leaves Handover unretired does not fit
    send_rsp(RSP_HANDOVER_REFUSED, MIRROR_WINDOW - 1, '0);
    wait_cycles(3);
    expect_error(ERR_RSP_UNEXPECTED, "short refusal");
    expect_no_error("short refusal");
    if (!mout_fo_draining || retired_total != 8) fail("short refusal retired records");
    // The refusal of all 32 ends the failover within 36 cycles of its arrival here
    fork
      refuse_handover();
    join_none
    cycles = 0;
    @(negedge clk);
    while (mout_fo_draining) begin
      @(negedge clk);
      cycles++;
      if (cycles > 36) fail("refused drain still running 36 cycles after the answer");
    end
    $display("failover_refuse: FAILOVER_DRAINING fell %0d cycles after HandoverRefused reached the sender",
             cycles + 1);
    wait_cycles(2);
    expect_mirroring_again("after the refusal");
    if (refused_count != 1) fail("no refused pulse");
    if (acked_q.size() != 0 || retired_total != 8 + MIRROR_WINDOW - 1)
      fail($sformatf("%0d retirements after the refusal", retired_total));
    expect_refused_event(ERR_ID_REFUSED_ANSWER, "refused Handover");
    expect_no_error("refused Handover");
    // A second refusal finds nothing to answer
    send_rsp(RSP_HANDOVER_REFUSED, 1, '0);
    wait_cycles(3);
    expect_error(ERR_RSP_UNEXPECTED, "second refusal");
    expect_mirroring_again("after a second refusal");
    fo_recall_done = 1'b0;
    // The stream goes on with the SEQ after Handover
    for (int k = 0; k < 3; k++) s4_dispatch(2'b11);
    tracker_records(2);
    wait_cycles(10);
    if (sent_q.size() != 8) fail("records after the refusal");
    ack(8);
    // And a new start runs to the handover
    start_failover();
    fo_recall_done = 1'b1;
    wait_cycles(10);
    if (handover_sent != 1) fail("second Handover not sent");
    ack(sent_q.size());
    wait_for(failover_done_count, 1, 100, "the handover after a refusal");
    wait_cycles(2);
    fo_recall_done = 1'b0;
    if (!mout_fo_handed_over || refused_count != 1) fail("state after the second failover");
    expect_no_error("failover after a refusal");
  endtask

  // The mirror role takes the partner's Handover before this slice has queued
  // its own, so the drain ends at once and mirroring stays on. A start taken
  // while it still yields ends the same way. Then the promotion turns
  // mirroring off by the usual drain.
  task automatic test_failover_yield();
    start();
    turn_on();
    trk_rate = 20;
    trk_auto = 1'b1;
    s4_rate = 30;
    ack_rate = 10;
    start_failover();
    wait_cycles(200);
    if (!mout_fo_draining) fail("drain ended early");
    // The walk ends in the same cycle as the yield: Handover must not be queued
    s4_rate = 0;
    trk_rate = 0;
    wait_cycles(3);
    trk_auto = 1'b0;
    trk_mout_rec_valid = 1'b0;
    wait_cycles(2);
    fo_recall_done = 1'b1;
    min_mout_failover_yield = 1'b1;
    @(negedge clk);
    fo_recall_done = 1'b0;
    if (mout_fo_draining) fail("drain still running after the yield");
    if (!mout_pipe_mirrored || !mout_ras_mirror_active) fail("mirroring stopped at the yield");
    if (mout_min_failover_busy) fail("busy kept after the yield");
    wait_cycles(2);
    expect_refused_event(ERR_ID_REFUSED_YIELD, "yield");
    expect_no_error("yield");
    if (refused_count != 1 || handover_total != 0) fail("refused pulse or Handover at the yield");
    // A start while the partner's Handover is still held
    ras_failover_start = 1'b1;
    #1;
    if (!mout_min_failover_busy) fail("busy not raised by a start during the yield");
    @(negedge clk);
    ras_failover_start = 1'b0;
    @(negedge clk);
    if (mout_fo_draining || mout_min_failover_busy) fail("start during the yield kept draining");
    wait_cycles(2);
    expect_refused_event(ERR_ID_REFUSED_YIELD, "start during the yield");
    expect_no_error("start during the yield");
    if (refused_count != 2) fail("refused pulse of the start during the yield");
    min_mout_failover_yield = 1'b0;
    expect_mirroring_again("after the yield");
    // Records queued before the yield all leave and retire
    ack_rate = 50;
    wait_cycles(300);
    if (expect_q.size() != 0 || sent_q.size() != 0 || acked_q.size() != 0) fail("records lost at the yield");
    // Promotion: MIRROR_ON cleared, usual drain, later starts ignored
    min_promoted = 1'b1;
    drain_and_check();
    ack_rate = 0;
    expect_refused("start after the promotion");
    min_promoted = 1'b0;
    if (handover_total != 0) fail("Handover sent");
  endtask

  // The partner's Handover arrives after this slice's own Handover was
  // queued: it waits for the partner's refusal, first with Handover held
  // behind a full window and then with it sent
  task automatic test_failover_yield_late();
    start();
    turn_on();
    start_failover();
    for (int k = 0; k < 16; k++) s4_dispatch(2'b11);
    wait_cycles(30);
    if (sent_q.size() != MIRROR_WINDOW) fail($sformatf("window not full, %0d sent", sent_q.size()));
    fo_recall_done = 1'b1;
    wait_cycles(5);
    if (mout_pipe_mirrored || handover_total != 0) fail("Handover not queued behind the window");
    min_mout_failover_yield = 1'b1;
    wait_cycles(100);
    if (!mout_fo_draining || refused_count != 0 || handover_total != 0) fail("yield with Handover queued");
    expect_no_error("yield with Handover queued");
    ack(4);
    wait_cycles(10);
    if (handover_sent != 1) fail("queued Handover did not leave");
    wait_cycles(100);
    if (!mout_fo_draining || !mout_min_failover_busy || refused_count != 0) fail("yield with Handover sent");
    // An abort now is ignored, as for any Handover that has left
    pulse_abort();
    wait_cycles(3);
    if (!mout_fo_draining || abort_count != 0) fail("abort taken during the yield");
    refuse_handover();
    wait_for(refused_count, 1, 40, "the end of the refused failover");
    wait_cycles(1);
    expect_refused_event(ERR_ID_REFUSED_ANSWER, "crossing Handovers");
    expect_no_error("crossing Handovers");
    if (mout_min_failover_busy) fail("busy after the refusal");
    min_mout_failover_yield = 1'b0;
    fo_recall_done = 1'b0;
    expect_mirroring_again("after crossing Handovers");
    if (acked_q.size() != 0 || retired_total != MIRROR_WINDOW) fail($sformatf("%0d retirements", retired_total));
  endtask

  // Random traffic and every answer in turn: accept, refusal, yield before
  // the walk ends and yield once Handover is queued. Each refused round is
  // followed by another start on the same stream.
  task automatic test_failover_answer_random();
    int refused_before, handovers;
    int events = 0;
    int answers[4] = '{0, 0, 0, 0};
    start();
    ras_fill_en = $urandom_range(1);
    turn_on();
    for (int r = 0; r < 8; r++) begin
      int answer;
      answer = (r == 7) ? 0 : $urandom_range(1, 3);
      s4_rate = $urandom_range(10, 70);
      trk_rate = $urandom_range(5, 60);
      trk_auto = 1'b1;
      egr_rate = $urandom_range(20, 100);
      ack_rate = $urandom_range(2, 30);
      ack_max = $urandom_range(1, 32);
      wait_cycles($urandom_range(50, 500));
      refused_before = refused_count;
      start_failover();
      wait_cycles($urandom_range(20, 400));
      if (answer == 2) begin
        // Yield while the drain still runs
        min_mout_failover_yield = 1'b1;
        wait_cycles(2);
        if (mout_fo_draining || refused_count != refused_before + 1) fail("yield did not end the drain");
        min_mout_failover_yield = 1'b0;
        expect_refused_event(ERR_ID_REFUSED_YIELD, "random yield");
      end else begin
        s4_rate = 0;
        trk_mout_rec_owed = 1'b1;
        wait_cycles(50);
        trk_rate = 0;
        wait_cycles(5);
        trk_auto = 1'b0;
        trk_mout_rec_valid = 1'b0;
        trk_mout_rec_owed = 1'b0;
        // From here the partner acknowledges only what was sent ahead of Handover, so the
        // answer to Handover is the one this round chose
        ack_rate = 0;
        handovers = handover_total;
        fo_recall_done = 1'b1;
        if (answer == 3) begin
          // Yield once Handover is queued, at a random point before or after it leaves
          while (mout_pipe_mirrored) @(negedge clk);
          wait_cycles($urandom_range(0, 40));
          min_mout_failover_yield = 1'b1;
        end
        while (handover_total == handovers) begin
          if (sent_q.size() != 0 && $urandom_range(3) == 0) ack(sent_q.size());
          else @(negedge clk);
        end
        wait_cycles($urandom_range(1, 200));
        if (!mout_fo_draining) fail("drain ended before the answer");
        if (answer == 0) begin
          ack(sent_q.size());
          wait_for(failover_done_count, 1, 100, "the handover");
        end else begin
          refuse_handover();
          wait_for(refused_count, refused_before + 1, 100, "the refused end");
          wait_cycles(1);
          expect_refused_event(ERR_ID_REFUSED_ANSWER, "random refusal");
        end
        min_mout_failover_yield = 1'b0;
        fo_recall_done = 1'b0;
      end
      wait_cycles(2);
      expect_no_error("random answer");
      if (answer == 0) begin
        if (!mout_fo_handed_over || mout_ras_mirror_active) fail("state after the handover");
      end else begin
        expect_mirroring_again("random refused round");
      end
      events++;
      answers[answer]++;
    end
    if (expect_q.size() != 0 || sent_q.size() != 0 || acked_q.size() != 0) fail("records left");
    $display("failover_answer_random: %0d records, %0d retirements, %0d rounds (%0d accepted, %0d refused, %0d early and %0d late yields)",
             sent_total, retired_total, events, answers[0], answers[1], answers[2], answers[3]);
  endtask

  // Random traffic, a failover, and the handover or an abort
  task automatic test_failover_random();
    int handovers;
    int aborts_taken = 0, aborts_ignored = 0;
    for (int r = 0; r < 3; r++) begin
      start();
      handovers = failover_done_count;
      expect_q.delete();
      sent_q.delete();
      acked_q.delete();
      ras_fill_en = $urandom_range(1);
      turn_on();
      s4_rate = $urandom_range(10, 70);
      trk_rate = $urandom_range(5, 60);
      trk_auto = 1'b1;
      egr_rate = $urandom_range(20, 100);
      ack_rate = $urandom_range(2, 30);
      ack_max = $urandom_range(1, 32);
      wait_cycles($urandom_range(100, 1000));
      start_failover();
      // In the first round the partner falls silent at the start, so Handover
      // waits behind a full window when the abort comes
      if (r == 0) ack_rate = 0;
      wait_cycles($urandom_range(100, 1000));
      s4_rate = 0;
      trk_mout_rec_owed = 1'b1;
      wait_cycles(100);
      trk_rate = 0;
      wait_cycles(5);
      trk_mout_rec_owed = 1'b0;
      fo_recall_done = 1'b1;
      if (r < 2) begin
        // Partner stops answering, software aborts. The abort is taken only if
        // Handover has not left by then, else the handover follows.
        ack_rate = 0;
        wait_cycles($urandom_range(1, 60));
        if (handover_sent == 0) begin
          pulse_abort();
          wait_cycles(3);
          if (mout_fo_draining || mout_ras_mirror_active || mout_fo_handed_over) fail("state after the abort");
          expect_error(ERR_MIRROR_ABORT, "random abort");
          aborts_taken++;
        end else begin
          pulse_abort();
          wait_cycles(3);
          if (!mout_fo_draining) fail("abort taken after Handover left");
          ack_rate = 30;
          wait_for(failover_done_count, handovers + 1, 50000, "the handover after the ignored abort");
          wait_cycles(2);
          if (!mout_fo_handed_over) fail("not handed over");
          aborts_ignored++;
        end
      end else begin
        wait_for(failover_done_count, handovers + 1, 50000, "the handover");
        wait_cycles(2);
        if (!mout_fo_handed_over || handover_sent != 0) fail("state after the handover");
        if (expect_q.size() != 0 || sent_q.size() != 0 || acked_q.size() != 0) fail("records left");
      end
      fo_recall_done = 1'b0;
      // A late MirrorAck after an abort would log RSP_UNEXPECTED; none is sent here
      expect_no_error("random failover");
    end
    $display("failover_random: %0d records, %0d retirements, %0d aborts taken, %0d ignored after Handover",
             sent_total, retired_total, aborts_taken, aborts_ignored);
  endtask

  task automatic turn_on_again_after_drain();
    ack_rate = 50;
    drain_and_check();
    ack_rate = 0;
    turn_on();
  endtask

  // Random traffic on every port, then a drain
  task automatic test_random();
    int rounds;
    start();
    rounds = 4;
    for (int r = 0; r < rounds; r++) begin
      ras_fill_en = $urandom_range(1);
      turn_on();
      s4_rate = $urandom_range(10, 70);
      trk_rate = $urandom_range(5, 60);
      trk_auto = 1'b1;
      egr_rate = $urandom_range(20, 100);
      ack_rate = $urandom_range(2, 30);
      ack_max = $urandom_range(1, 32);
      wait_cycles(3000);
      s4_rate = 0;
      trk_mout_rec_owed = 1'b1;
      ras_mirror_on = 1'b0;
      wait_cycles(200);
      trk_rate = 0;
      wait_cycles(5);
      trk_mout_rec_owed = 1'b0;
      if (!mout_ras_mirror_active) fail("drain ended while a tracker owed");
      wait_for(off_done_count, r + 1, 50000, "the end of the drain");
      wait_cycles(2);
      if (expect_q.size() != 0 || sent_q.size() != 0 || acked_q.size() != 0) fail("records left");
      if (stop_sent != r + 1) fail("Stop count");
    end
    if (max_unacked < 20) fail($sformatf("window never filled beyond %0d", max_unacked));
    expect_no_error("random");
    $display("random: %0d records, %0d retirements, window up to %0d", sent_total, retired_total, max_unacked);
  endtask

  initial begin
    string which;
    if (!$value$plusargs("test=%s", which)) which = "stream";
    if (!$value$plusargs("name=%s", test_name)) test_name = which;
    case (which)
      "stream": test_stream();
      "window": test_window();
      "drain_owed": test_drain_owed();
      "abort": test_abort();
      "excess_credits": test_excess_credits();
      "early_ok": test_early_ok();
      "abort_with_clear": test_abort_with_clear();
      "random": test_random();
      "failover": test_failover();
      "failover_refused": test_failover_refused();
      "failover_abort": test_failover_abort();
      "failover_random": test_failover_random();
      "failover_accept": test_failover_accept();
      "failover_refuse": test_failover_refuse();
      "failover_yield": test_failover_yield();
      "failover_yield_late": test_failover_yield_late();
      "failover_answer_random": test_failover_answer_random();
      default: fail("unknown test");
    endcase
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
