// Directed testbench for sch_ras

module tb_sch_ras;
  `include "sch_params.vh"
  `include "sch_regs.vh"

  localparam int WATCHDOG_CYCLES = 40000;
  localparam int SETS = 256;

  typedef logic [ERR_EVENT_W-1:0] err_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  string test_name;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic apb_psel = 1'b0, apb_penable = 1'b0, apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;
  logic [APB_DATA_W-1:0] apb_prdata, off_prdata;
  logic apb_pready, apb_pslverr, off_pready, off_pslverr;
  logic irq, off_irq;
  logic [ERR_SRCS-1:0] err_valid = '0;
  logic [ERR_SRCS*ERR_EVENT_W-1:0] err_event = '0;
  logic init_done = 1'b0, mirror_active = 1'b0, mirror_draining = 1'b0;
  logic failover_draining = 1'b0, handed_over = 1'b0, promoted = 1'b0;
  logic [6:0] open_trackers = '0;
  logic mirror_timeout = 1'b0, failover_done = 1'b0, mirror_off_done = 1'b0, inject_done = 1'b0;
  logic mirror_on_clear = 1'b0, failover_refused = 1'b0;
  logic ras_mirror_on, ras_fill_en, ras_failover_start, ras_mirror_abort;
  logic [AGENTS-1:0] ras_nearby_mask;
  logic [TIMER_W-1:0] ras_progress_timeout, ras_rsv_timeout, ras_starve_bound, ras_mirror_timeout;
  logic ras_ecc_inject_arm, ras_ecc_inject_double;
  logic [ECC_BIT_INDEX_W-1:0] ras_ecc_inject_bit_a, ras_ecc_inject_bit_b;
  logic off_mirror_on, off_fill_en, off_failover_start, off_mirror_abort;
  logic [AGENTS-1:0] off_nearby_mask;
  logic [TIMER_W-1:0] off_starve_bound, off_mirror_timeout;

  sch_ras #(
      .MIRROR_EN(1),
      .AMO_EN(1),
      .DCT_EN(0),
      .SF_SETS(SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_id(4'd5),
      .strap_partner_id(4'd6),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .ras_err_valid_in(err_valid),
      .ras_err_event_in(err_event),
      .sf_ras_init_done(init_done),
      .mout_ras_mirror_active(mirror_active),
      .mout_ras_mirror_draining(mirror_draining),
      .mout_ras_failover_draining(failover_draining),
      .mout_ras_handed_over(handed_over),
      .min_ras_promoted(promoted),
      .trk_ras_open_trackers(open_trackers),
      .mout_ras_mirror_timeout(mirror_timeout),
      .mout_ras_failover_done(failover_done),
      .mout_ras_failover_refused(failover_refused),
      .mout_ras_mirror_off_done(mirror_off_done),
      .mout_ras_mirror_on_clear(mirror_on_clear),
      .sf_ras_inject_done(inject_done),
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

  // Build without options, on the same bus
  sch_ras #(
      .MIRROR_EN(0),
      .AMO_EN(0),
      .DCT_EN(1),
      .SF_SETS(8)
  ) dut_off (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_id(4'd5),
      .strap_partner_id(4'd6),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(off_prdata),
      .apb_pready(off_pready),
      .apb_pslverr(off_pslverr),
      .irq(off_irq),
      .ras_err_valid_in(err_valid),
      .ras_err_event_in(err_event),
      .sf_ras_init_done(init_done),
      .mout_ras_mirror_active(mirror_active),
      .mout_ras_mirror_draining(mirror_draining),
      .mout_ras_failover_draining(failover_draining),
      .mout_ras_handed_over(handed_over),
      .min_ras_promoted(promoted),
      .trk_ras_open_trackers(open_trackers),
      .mout_ras_mirror_timeout(mirror_timeout),
      .mout_ras_failover_done(failover_done),
      .mout_ras_failover_refused(failover_refused),
      .mout_ras_mirror_off_done(mirror_off_done),
      .mout_ras_mirror_on_clear(mirror_on_clear),
      .sf_ras_inject_done(inject_done),
      .ras_mirror_on(off_mirror_on),
      .ras_fill_en(off_fill_en),
      .ras_failover_start(off_failover_start),
      .ras_mirror_abort(off_mirror_abort),
      .ras_nearby_mask(off_nearby_mask),
      .ras_progress_timeout(),
      .ras_rsv_timeout(),
      .ras_starve_bound(off_starve_bound),
      .ras_mirror_timeout(off_mirror_timeout),
      .ras_ecc_inject_arm(),
      .ras_ecc_inject_double(),
      .ras_ecc_inject_bit_a(),
      .ras_ecc_inject_bit_b()
  );

  // ---------------------------------------------------------------------
  // Failure, watchdog and bus tasks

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

  int start_pulses = 0, abort_pulses = 0, off_pulses = 0;
  always @(posedge clk) begin
    if (ras_failover_start) start_pulses++;
    if (ras_mirror_abort) abort_pulses++;
    if (off_failover_start || off_mirror_abort) off_pulses++;
  end

  logic last_err;
  logic [APB_DATA_W-1:0] last_off_data;
  int last_waits;

  // Wait states are allowed only while the block is in reset
  task automatic apb_wait_ready();
    last_waits = 0;
    while (apb_pready !== 1'b1 || off_pready !== 1'b1) begin
      if (rst_n) fail("wait state out of reset");
      last_waits++;
      @(posedge clk);
    end
  endtask

  task automatic apb_write(int addr, logic [31:0] data);
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = addr[APB_ADDR_W-1:0];
    apb_pwdata = data;
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    apb_wait_ready();
    last_err = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
  endtask

  task automatic apb_read(int addr, output logic [31:0] data);
    apb_psel   = 1'b1;
    apb_pwrite = 1'b0;
    apb_paddr  = addr[APB_ADDR_W-1:0];
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    apb_wait_ready();
    data = apb_prdata;
    last_off_data = off_prdata;
    last_err = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic expect_read(int addr, logic [31:0] want, string what);
    logic [31:0] got;
    apb_read(addr, got);
    if (last_err) fail($sformatf("%s: PSLVERR on a mapped register", what));
    if (got !== want) fail($sformatf("%s: read %h, expected %h", what, got, want));
  endtask

  // ---------------------------------------------------------------------
  // Error events

  function automatic err_t make_event(int code, logic [ADDR_W-1:0] addr, int node, int id);
    return {code[ERR_CODE_W-1:0], addr, node[NODE_W-1:0], id[ERR_ID_W-1:0]};
  endfunction

  // One cycle of events, one per set bit of the mask
  task automatic pulse_events(logic [ERR_SRCS-1:0] mask, err_t events[ERR_SRCS]);
    err_valid = mask;
    for (int s = 0; s < ERR_SRCS; s++) err_event[s*ERR_EVENT_W+:ERR_EVENT_W] = events[s];
    @(negedge clk);
    err_valid = '0;
  endtask

  task automatic one_event(int src, err_t e);
    err_t events[ERR_SRCS];
    for (int s = 0; s < ERR_SRCS; s++) events[s] = '0;
    events[src] = e;
    pulse_events(ERR_SRCS'(1) << src, events);
  endtask

  function automatic logic [31:0] code_word(err_t e);
    logic [31:0] w;
    w = '0;
    w[5:0] = e[ERR_EVENT_W-1-:ERR_CODE_W];
    w[13:8] = e[ERR_ID_W+:NODE_W];
    w[23:16] = e[ERR_ID_W-1:0];
    return w;
  endfunction

  function automatic logic [ADDR_W-1:0] addr_of(err_t e);
    return e[ERR_ID_W+NODE_W+:ADDR_W];
  endfunction

  task automatic expect_log_head(err_t e, string what);
    logic [ADDR_W-1:0] a;
    a = addr_of(e);
    expect_read(REG_ERRLOG_CODE, code_word(e), {what, " code"});
    expect_read(REG_ERRLOG_ADDR_LO, a[31:0], {what, " address low"});
    expect_read(REG_ERRLOG_ADDR_HI, {12'd0, a[51:32]}, {what, " address high"});
  endtask

  function automatic err_t random_event(int code);
    return make_event(code, {$urandom(), $urandom()}, $urandom_range(63), $urandom_range(255));
  endfunction

  task automatic start();
    #1 rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Tests

  typedef struct {
    int offset;
    logic [31:0] reset;
    logic [31:0] writable;
    int kind;  // 0 RW, 1 RO, 2 WO, 3 W1C
  } reg_t;

  localparam int RW = 0, RO = 1, WO = 2, W1C = 3;

  task automatic test_reset_values();
    reg_t regs[$];
    int unmapped[11] = '{
        32'h028,
        32'h02C,
        32'h038,
        32'h054,
        32'h070,
        32'h0D4,
        32'h0F8,
        32'h180,
        32'hFFC,
        32'h001,
        32'h102
    };
    logic [31:0] got;
    logic [31:0] status;
    regs.push_back('{REG_ID, 32'h5C1A_0001, 32'h0, RO});
    // MIRROR, AMO, no DCT, 256 sets, 64 trackers
    regs.push_back('{REG_BUILD, 32'h0000_4083, 32'h0, RO});
    regs.push_back('{REG_CTRL, 32'h0, 32'h9, RW});
    regs.push_back('{REG_NEARBY_MASK, 32'h0, 32'hFFFF_FFFF, RW});
    regs.push_back('{REG_PROGRESS_TIMEOUT, 32'd65536, 32'h000F_FFFF, RW});
    regs.push_back('{REG_RSV_TIMEOUT, 32'd1024, 32'h000F_FFFF, RW});
    regs.push_back('{REG_STARVE_BOUND, 32'd64, 32'h000F_FFFF, RW});
    regs.push_back('{REG_MIRROR_TIMEOUT, 32'd65536, 32'h000F_FFFF, RW});
    regs.push_back('{REG_ERR_THRESHOLD, 32'h0, 32'h0000_FFFF, RW});
    regs.push_back('{REG_IRQ_STATUS, 32'h0, 32'h0, W1C});
    regs.push_back('{REG_IRQ_ENABLE, 32'h0, 32'h1FF, RW});
    regs.push_back('{REG_ERRLOG_STATUS, 32'h0, 32'h0, W1C});
    regs.push_back('{REG_ERRLOG_CODE, 32'h0, 32'h0, RO});
    regs.push_back('{REG_ERRLOG_ADDR_LO, 32'h0, 32'h0, RO});
    regs.push_back('{REG_ERRLOG_ADDR_HI, 32'h0, 32'h0, RO});
    regs.push_back('{REG_ERRLOG_POP, 32'h0, 32'h0, WO});
    regs.push_back('{REG_FIRST_CODE, 32'h0, 32'h0, RO});
    regs.push_back('{REG_FIRST_ADDR_LO, 32'h0, 32'h0, RO});
    regs.push_back('{REG_FIRST_ADDR_HI, 32'h0, 32'h0, RO});
    regs.push_back('{REG_FIRST_CLEAR, 32'h0, 32'h0, WO});
    regs.push_back('{REG_ECC_INJECT, 32'h0, 32'h0000_FFFF, RW});
    regs.push_back('{REG_ERR_COUNT_CLEAR, 32'h0, 32'h0, WO});
    for (int c = 0; c < 32; c++) regs.push_back('{REG_ERR_COUNT_BASE + 4 * c, 32'h0, 32'h0, RO});

    init_done = 1'b1;
    mirror_draining = 1'b1;
    handed_over = 1'b1;
    open_trackers = 7'd37;
    start();
    // Access in the first cycle after reset
    expect_read(REG_ID, 32'h5C1A_0001, "first access");
    foreach (regs[i])
      expect_read(regs[i].offset, regs[i].reset, $sformatf("reset of %h", regs[i].offset));
    status = 32'h0025_6515;
    expect_read(REG_STATUS, status, "STATUS");
    // Access types, with MIRROR_ON writable again
    handed_over = 1'b0;
    foreach (regs[i]) begin
      apb_write(regs[i].offset, 32'hFFFF_FFFF);
      if (last_err) fail($sformatf("PSLVERR on a write to %h", regs[i].offset));
      case (regs[i].kind)
        RW: expect_read(regs[i].offset, regs[i].writable, $sformatf("RW %h", regs[i].offset));
        default:
        expect_read(regs[i].offset, regs[i].reset, $sformatf("read-only %h", regs[i].offset));
      endcase
      apb_write(regs[i].offset, 32'h0);
      expect_read(regs[i].offset, regs[i].kind == RW ? 32'h0 : regs[i].reset, $sformatf(
                  "cleared %h", regs[i].offset));
    end
    handed_over = 1'b1;
    expect_read(REG_STATUS, status, "STATUS after writes");
    apb_write(REG_STATUS, 32'h0);
    expect_read(REG_STATUS, status, "STATUS is read-only");
    // Unmapped offsets
    foreach (unmapped[k]) begin
      apb_read(unmapped[k], got);
      if (!last_err || got !== 32'h0) fail($sformatf("unmapped read of %h", unmapped[k]));
      apb_write(unmapped[k], 32'hFFFF_FFFF);
      if (!last_err) fail($sformatf("unmapped write of %h", unmapped[k]));
    end
    // The reduced build: no mirror fields, its own BUILD value
    apb_read(REG_BUILD, got);
    if (last_off_data !== 32'h0000_4034) fail($sformatf("reduced BUILD %h", last_off_data));
    apb_write(REG_CTRL, 32'hF);
    apb_read(REG_CTRL, got);
    if (last_off_data !== 32'h0 || off_mirror_on || off_fill_en) fail("reduced CTRL");
    if (off_pulses != 0) fail("reduced build pulsed a mirror control");
  endtask

  task automatic test_ctrl_pulses();
    start();
    apb_write(REG_CTRL, 32'hF);
    if (!ras_mirror_on || !ras_fill_en) fail("CTRL levels");
    expect_read(REG_CTRL, 32'h9, "CTRL pulses read as zero");
    if (start_pulses != 1 || abort_pulses != 1) fail("CTRL pulses");
    wait_cycles(5);
    if (start_pulses != 1 || abort_pulses != 1) fail("CTRL pulses longer than a cycle");
    apb_write(REG_CTRL, 32'h2);
    wait_cycles(2);
    if (ras_mirror_on || ras_fill_en || start_pulses != 2 || abort_pulses != 1)
      fail("CTRL write 2");
    apb_write(REG_NEARBY_MASK, 32'hA5A5_0F0F);
    apb_write(REG_PROGRESS_TIMEOUT, 32'hFFF1_2345);
    apb_write(REG_RSV_TIMEOUT, 32'd77);
    apb_write(REG_STARVE_BOUND, 32'd9);
    apb_write(REG_MIRROR_TIMEOUT, 32'd123456);
    if (ras_nearby_mask != 32'hA5A5_0F0F || ras_progress_timeout != 20'h12345 || ras_rsv_timeout != 77
        || ras_starve_bound != 9 || ras_mirror_timeout != 20'd123456)
      fail("configuration outputs");
  endtask

  task automatic test_w1c();
    start();
    mirror_timeout = 1'b1;
    failover_done  = 1'b1;
    @(negedge clk);
    mirror_timeout = 1'b0;
    failover_done  = 1'b0;
    wait_cycles(2);
    expect_read(REG_IRQ_STATUS, 32'h60, "causes set");
    apb_write(REG_IRQ_STATUS, 32'h20);
    expect_read(REG_IRQ_STATUS, 32'h40, "one cause cleared");
    // A cause set in the cycle of its clear stays set
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = REG_IRQ_STATUS;
    apb_pwdata = 32'hFF;
    @(negedge clk);
    apb_penable = 1'b1;
    mirror_off_done = 1'b1;
    @(negedge clk);
    mirror_off_done = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    expect_read(REG_IRQ_STATUS, 32'h80, "set wins over clear");
    apb_write(REG_IRQ_STATUS, 32'h0);
    expect_read(REG_IRQ_STATUS, 32'h80, "writing zero clears nothing");
  endtask

  task automatic test_errlog();
    err_t events[ERR_SRCS];
    err_t expect_q[$];
    logic [31:0] got;
    start();
    for (int s = 0; s < ERR_SRCS; s++) events[s] = random_event(s + 1);
    // Sources of one cycle are logged in index order
    pulse_events(8'b0100_0101, events);
    expect_q.push_back(events[0]);
    expect_q.push_back(events[2]);
    expect_q.push_back(events[6]);
    events[1] = random_event(ERR_MEM_POISON);
    pulse_events(8'b0000_0010, events);
    expect_q.push_back(events[1]);
    wait_cycles(6);
    expect_read(REG_ERRLOG_STATUS, 32'h41, "four entries");
    expect_read(REG_IRQ_STATUS, 32'h11, "logged and memory poison");
    expect_log_head(expect_q[0], "oldest");
    apb_write(REG_ERRLOG_POP, 32'h0);
    void'(expect_q.pop_front());
    expect_log_head(expect_q[0], "second");
    expect_read(REG_ERRLOG_STATUS, 32'h31, "three entries");
    // Fill the log, then two more overflow it
    for (int n = 0; n < 7; n++) begin
      err_t e = random_event(20);
      one_event(n % ERR_SRCS, e);
      if (expect_q.size() < 8) expect_q.push_back(e);
    end
    wait_cycles(6);
    expect_read(REG_ERRLOG_STATUS, 32'h83, "full with overflow");
    expect_read(REG_IRQ_STATUS, 32'h13, "overflow cause");
    for (int n = 0; n < 8; n++) begin
      expect_log_head(expect_q[n], $sformatf("entry %0d", n));
      apb_write(REG_ERRLOG_POP, 32'h0);
    end
    expect_read(REG_ERRLOG_STATUS, 32'h2, "empty, overflow kept");
    expect_read(REG_ERRLOG_CODE, 32'h0, "empty log reads zero");
    apb_write(REG_ERRLOG_POP, 32'h0);
    expect_read(REG_ERRLOG_STATUS, 32'h2, "pop of an empty log");
    apb_write(REG_ERRLOG_STATUS, 32'h1);
    expect_read(REG_ERRLOG_STATUS, 32'h2, "W1C needs the overflow bit");
    apb_write(REG_ERRLOG_STATUS, 32'h2);
    expect_read(REG_ERRLOG_STATUS, 32'h0, "overflow cleared");
    // A burst from every source for three cycles keeps the eight oldest
    expect_q.delete();
    for (int c = 0; c < 3; c++) begin
      for (int s = 0; s < ERR_SRCS; s++) begin
        events[s] = random_event(21);
        if (c == 0) expect_q.push_back(events[s]);
      end
      pulse_events('1, events);
    end
    wait_cycles(12);
    expect_read(REG_ERRLOG_STATUS, 32'h83, "burst");
    for (int n = 0; n < 8; n++) begin
      expect_log_head(expect_q[n], $sformatf("burst entry %0d", n));
      apb_write(REG_ERRLOG_POP, 32'h0);
    end
    expect_read(REG_ERR_COUNT_BASE + 4 * 21, 32'd24, "every burst event counted");
    expect_read(REG_ERR_COUNT_BASE + 4 * 20, 32'd7, "every fill event counted");
  endtask

  task automatic test_first_error();
    err_t events[ERR_SRCS];
    err_t e;
    logic [ADDR_W-1:0] a;
    start();
    expect_read(REG_FIRST_CODE, 32'h0, "no first error");
    for (int s = 0; s < ERR_SRCS; s++) events[s] = random_event(s + 3);
    pulse_events(8'b1010_1000, events);
    e = random_event(9);
    one_event(0, e);
    wait_cycles(3);
    a = addr_of(events[3]);
    expect_read(REG_FIRST_CODE, code_word(events[3]), "first is the lowest source");
    expect_read(REG_FIRST_ADDR_LO, a[31:0], "first address low");
    expect_read(REG_FIRST_ADDR_HI, {12'd0, a[51:32]}, "first address high");
    apb_write(REG_FIRST_CLEAR, 32'h0);
    expect_read(REG_FIRST_CODE, 32'h0, "cleared");
    e = random_event(12);
    one_event(7, e);
    one_event(2, random_event(13));
    wait_cycles(3);
    a = addr_of(e);
    expect_read(REG_FIRST_CODE, code_word(e), "first after clear");
    expect_read(REG_FIRST_ADDR_LO, a[31:0], "first after clear, address");
  endtask

  task automatic test_counters();
    int model[ERR_COUNTERS];
    err_t events[ERR_SRCS];
    start();
    for (int c = 0; c < ERR_COUNTERS; c++) model[c] = 0;
    for (int n = 0; n < 400; n++) begin
      logic [ERR_SRCS-1:0] mask;
      mask = ERR_SRCS'($urandom());
      for (int s = 0; s < ERR_SRCS; s++) begin
        int code = $urandom_range(40);
        events[s] = random_event(code);
        if (mask[s] && code < ERR_COUNTERS) model[code]++;
      end
      pulse_events(mask, events);
    end
    wait_cycles(4);
    for (int c = 0; c < ERR_COUNTERS; c++)
      expect_read(REG_ERR_COUNT_BASE + 4 * c, model[c], $sformatf("count of code %0d", c));
    // Saturation at the top of the counter
    for (int s = 0; s < ERR_SRCS; s++) events[s] = random_event(30);
    err_valid = '1;
    for (int s = 0; s < ERR_SRCS; s++) err_event[s*ERR_EVENT_W+:ERR_EVENT_W] = events[s];
    wait_cycles(8200);
    err_valid = '0;
    wait_cycles(4);
    expect_read(REG_ERR_COUNT_BASE + 4 * 30, 32'hFFFF, "saturated");
    apb_write(REG_ERR_COUNT_CLEAR, 32'h0);
    for (int c = 0; c < ERR_COUNTERS; c++)
      expect_read(REG_ERR_COUNT_BASE + 4 * c, 32'h0, $sformatf("cleared code %0d", c));
  endtask

  task automatic test_irq();
    start();
    apb_write(REG_IRQ_ENABLE, 32'h04);
    one_event(2, random_event(ERR_TRK_TIMEOUT));
    wait_cycles(5);
    if (irq) fail("disabled cause raised irq");
    expect_read(REG_IRQ_STATUS, 32'h09, "tracker timeout and logged");
    one_event(2, random_event(ERR_SF_UNCORRECTABLE));
    wait_cycles(5);
    if (!irq) fail("enabled cause did not raise irq");
    apb_write(REG_IRQ_STATUS, 32'h04);
    wait_cycles(2);
    if (irq) fail("irq stayed after clear");
    apb_write(REG_IRQ_ENABLE, 32'hFF);
    wait_cycles(2);
    if (!irq) fail("enabling a pending cause");
    apb_write(REG_IRQ_ENABLE, 32'h00);
    wait_cycles(2);
    if (irq) fail("irq with nothing enabled");
  endtask

  task automatic test_ecc_inject();
    start();
    apb_write(REG_ECC_INJECT, 32'h0000_9A17);
    if (!ras_ecc_inject_arm || !ras_ecc_inject_double || ras_ecc_inject_bit_a != 7'h05
        || ras_ecc_inject_bit_b != 7'h4D)
      fail("inject fields");
    wait_cycles(10);
    if (!ras_ecc_inject_arm) fail("arm cleared without being applied");
    inject_done = 1'b1;
    @(negedge clk);
    inject_done = 1'b0;
    expect_read(REG_ECC_INJECT, 32'h0000_9A16, "arm clears itself");
    if (ras_ecc_inject_arm) fail("arm output");
  endtask

  task automatic test_threshold();
    start();
    apb_write(REG_ERR_THRESHOLD, 32'd3);
    for (int n = 0; n < 2; n++) begin
      one_event(5, random_event(ERR_MEM_POISON));
      one_event(5, random_event(ERR_MEM_SLVERR));
      one_event(5, random_event(ERR_MEM_DECERR));
      one_event(3, random_event(ERR_TRK_TIMEOUT));
    end
    wait_cycles(6);
    if (start_pulses != 0) fail("failover before any counter reached the threshold");
    one_event(5, random_event(ERR_MEM_SLVERR));
    wait_cycles(6);
    if (start_pulses != 1) fail($sformatf("%0d failover pulses at the threshold", start_pulses));
    one_event(5, random_event(ERR_MEM_POISON));
    one_event(5, random_event(ERR_MEM_SLVERR));
    wait_cycles(6);
    if (start_pulses != 1) fail("failover started twice");
    if (off_pulses != 0) fail("reduced build started failover");
    // Zero disables
    apb_write(REG_ERR_THRESHOLD, 32'd0);
    one_event(5, random_event(ERR_MEM_DECERR));
    wait_cycles(6);
    if (start_pulses != 1) fail("failover with the threshold off");
  endtask

  // Mirror control and status in both builds: the reduced build shows no
  // mirror state and raises no mirror interrupt, whatever its inputs say
  task automatic test_mirror_fields();
    logic [31:0] got;
    start();
    init_done = 1'b1;
    apb_write(REG_CTRL, 32'h1);
    if (!ras_mirror_on || ras_fill_en || abort_pulses != 0) fail("MIRROR_ON alone");
    expect_read(REG_CTRL, 32'h1, "MIRROR_ON");
    if (last_off_data !== 32'h0) fail("reduced CTRL after MIRROR_ON");
    apb_write(REG_CTRL, 32'h9);
    expect_read(REG_CTRL, 32'h9, "MIRROR_ON and FILL_EN");
    // Clearing MIRROR_ON with the abort bit pulses abort once and keeps FILL_EN as written
    apb_write(REG_CTRL, 32'hC);
    wait_cycles(3);
    if (ras_mirror_on || !ras_fill_en || abort_pulses != 1 || start_pulses != 0)
      fail("abort write");
    expect_read(REG_CTRL, 32'h8, "abort reads as zero");
    if (off_mirror_on || off_fill_en || off_pulses != 0) fail("reduced build took a CTRL write");
    // STATUS follows the sender
    for (int k = 0; k < 4; k++) begin
      mirror_active = k[0];
      mirror_draining = k[1];
      failover_draining = k[0];
      handed_over = k[1];
      promoted = k[0];
      @(negedge clk);
      expect_read(REG_STATUS, {16'h0, 4'd6, 4'd5, 2'b00, k[0], k[1], k[0], k[1], k[0], 1'b1},
                  $sformatf("STATUS mirror bits %0d", k));
      if (last_off_data !== 32'h0000_6501) fail($sformatf("reduced STATUS %h", last_off_data));
    end
    mirror_active = 1'b0;
    mirror_draining = 1'b0;
    failover_draining = 1'b0;
    handed_over = 1'b0;
    promoted = 1'b0;
    // Timeout and off-done interrupts
    apb_write(REG_IRQ_ENABLE, 32'hA0);
    mirror_timeout = 1'b1;
    @(negedge clk);
    mirror_timeout = 1'b0;
    wait_cycles(3);
    if (!irq || off_irq) fail("mirror timeout interrupt");
    expect_read(REG_IRQ_STATUS, 32'h20, "MIRROR_TIMEOUT");
    if (last_off_data !== 32'h0) fail("reduced build raised MIRROR_TIMEOUT");
    apb_write(REG_IRQ_STATUS, 32'h20);
    mirror_off_done = 1'b1;
    @(negedge clk);
    mirror_off_done = 1'b0;
    wait_cycles(3);
    expect_read(REG_IRQ_STATUS, 32'h80, "MIRROR_OFF_DONE");
    if (last_off_data !== 32'h0) fail("reduced build raised MIRROR_OFF_DONE");
    // Mirror configuration reaches the units
    apb_write(REG_NEARBY_MASK, 32'h8000_0001);
    apb_write(REG_MIRROR_TIMEOUT, 32'd300);
    apb_write(REG_STARVE_BOUND, 32'd17);
    if (ras_nearby_mask != 32'h8000_0001 || ras_mirror_timeout != 20'd300 || ras_starve_bound != 20'd17)
      fail("mirror configuration outputs");
    apb_read(REG_NEARBY_MASK, got);
    if (got !== 32'h8000_0001) fail("NEARBY_MASK read");
  endtask

  // CTRL.MIRROR_ON around failover: cleared by the sender's request and by the
  // promotion, locked while handed over or promoted
  task automatic pulse_on_clear();
    mirror_on_clear = 1'b1;
    @(negedge clk);
    mirror_on_clear = 1'b0;
  endtask

  task automatic test_failover_ctrl();
    start();
    init_done = 1'b1;
    apb_write(REG_CTRL, 32'h9);
    if (!ras_mirror_on || !ras_fill_en) fail("MIRROR_ON and FILL_EN");
    // Cleared at the handover or a failover abort, FILL_EN kept
    pulse_on_clear();
    if (ras_mirror_on || !ras_fill_en) fail("clear request");
    expect_read(REG_CTRL, 32'h8, "CTRL after the clear request");
    if (off_mirror_on) fail("reduced build");
    // A CTRL write in the cycle of the clear request wins
    apb_write(REG_CTRL, 32'h1);
    apb_psel = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr = REG_CTRL;
    apb_pwdata = 32'h1;
    @(negedge clk);
    apb_penable = 1'b1;
    mirror_on_clear = 1'b1;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    mirror_on_clear = 1'b0;
    if (!ras_mirror_on) fail("write in the cycle of the clear request");
    pulse_on_clear();
    // Handed over: a write that sets MIRROR_ON is ignored, the rest is taken
    handed_over = 1'b1;
    @(negedge clk);
    apb_write(REG_CTRL, 32'h9);
    wait_cycles(2);
    if (ras_mirror_on || !ras_fill_en) fail("MIRROR_ON set while handed over");
    expect_read(REG_CTRL, 32'h8, "CTRL while handed over");
    apb_write(REG_CTRL, 32'h0);
    if (ras_fill_en) fail("FILL_EN write while handed over");
    // Failover done raises its interrupt
    apb_write(REG_IRQ_ENABLE, 32'h40);
    failover_done = 1'b1;
    @(negedge clk);
    failover_done = 1'b0;
    wait_cycles(3);
    if (!irq || off_irq) fail("failover done interrupt");
    expect_read(REG_IRQ_STATUS, 32'h40, "FAILOVER_DONE");
    if (last_off_data !== 32'h0) fail("reduced build raised FAILOVER_DONE");
    apb_write(REG_IRQ_STATUS, 32'h40);
    // Reset unlocks. The promotion clears MIRROR_ON once, on its rising edge.
    handed_over = 1'b0;
    start();
    apb_write(REG_CTRL, 32'h1);
    if (!ras_mirror_on) fail("MIRROR_ON after reset");
    // A failover that ended refused raises its own interrupt and leaves CTRL alone
    apb_write(REG_IRQ_ENABLE, 32'h100);
    failover_refused = 1'b1;
    @(negedge clk);
    failover_refused = 1'b0;
    wait_cycles(3);
    if (!irq || off_irq) fail("failover refused interrupt");
    expect_read(REG_IRQ_STATUS, 32'h100, "FAILOVER_REFUSED");
    if (last_off_data !== 32'h0) fail("reduced build raised FAILOVER_REFUSED");
    expect_read(REG_CTRL, 32'h1, "CTRL after a refused failover");
    apb_write(REG_IRQ_STATUS, 32'h100);
    expect_read(REG_IRQ_STATUS, 32'h0, "FAILOVER_REFUSED cleared");
    apb_write(REG_IRQ_ENABLE, 32'h0);
    promoted = 1'b1;
    @(negedge clk);
    @(negedge clk);
    if (ras_mirror_on) fail("MIRROR_ON kept at the promotion");
    expect_read(REG_CTRL, 32'h0, "CTRL after the promotion");
    apb_write(REG_CTRL, 32'h1);
    wait_cycles(2);
    if (ras_mirror_on) fail("MIRROR_ON set while promoted");
    if (start_pulses != 0 || abort_pulses != 0) fail("pulses from MIRROR_ON writes");
    // Writes of FAILOVER_START and MIRROR_ABORT still pulse; the sender refuses them
    apb_write(REG_CTRL, 32'h6);
    wait_cycles(2);
    if (start_pulses != 1 || abort_pulses != 1 || ras_mirror_on) fail("pulses while promoted");
    promoted = 1'b0;
  endtask

  // An access set up while the block is in reset waits with PREADY low and completes once the
  // block is out of reset, with the value the register then holds
  task automatic test_read_in_reset();
    logic [31:0] got;
    init_done = 1'b1;
    open_trackers = 7'd37;
    #1 rst_n = 1'b0;
    wait_cycles(2);
    fork
      apb_read(REG_STATUS, got);
      begin
        wait_cycles(3);
        if (apb_pready !== 1'b0 || off_pready !== 1'b0) fail("PREADY high in reset");
        rst_n = 1'b1;
      end
    join
    if (last_waits == 0) fail("STATUS read completed in reset");
    if (last_err !== 1'b0 || got !== 32'h0025_6501) fail($sformatf("STATUS held read %h", got));
    #1 rst_n = 1'b0;
    fork
      apb_read(32'h028, got);
      begin
        wait_cycles(2);
        rst_n = 1'b1;
      end
    join
    if (last_waits == 0) fail("unmapped read completed in reset");
    if (last_err !== 1'b1 || got !== 32'h0) fail("unmapped held read");
    expect_read(REG_ID, 32'h5C1A_0001, "ID after reset");
  endtask

  // A write set up in reset takes effect once, after the release
  task automatic test_write_in_reset();
    start();
    #1 rst_n = 1'b0;
    wait_cycles(1);
    fork
      apb_write(REG_NEARBY_MASK, 32'h100);
      begin
        wait_cycles(2);
        rst_n = 1'b1;
      end
    join
    if (last_waits == 0 || last_err !== 1'b0) fail("NEARBY_MASK write not held in reset");
    expect_read(REG_NEARBY_MASK, 32'h100, "NEARBY_MASK written at the release");
    #1 rst_n = 1'b0;
    fork
      apb_write(REG_CTRL, 32'h3);
      begin
        wait_cycles(4);
        rst_n = 1'b1;
      end
    join
    wait_cycles(2);
    if (last_waits == 0 || start_pulses != 1 || !ras_mirror_on) fail("CTRL write held in reset");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    case (test_name)
      "reset_values": test_reset_values();
      "ctrl_pulses": test_ctrl_pulses();
      "w1c": test_w1c();
      "errlog": test_errlog();
      "first_error": test_first_error();
      "counters": test_counters();
      "irq": test_irq();
      "ecc_inject": test_ecc_inject();
      "threshold": test_threshold();
      "mirror_fields": test_mirror_fields();
      "failover_ctrl": test_failover_ctrl();
      "read_in_reset": test_read_in_reset();
      "write_in_reset": test_write_in_reset();
      default: fail("unknown test");
    endcase
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
