// Gate netlist of sch_top from unknown state through reset: control outputs must be known
`timescale 1ns / 1ps

module tb_reset_x;
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_regs.vh"

  localparam CONTROLS = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  // Stimulus: no traffic, every payload unknown
  reg req_in_valid = 1'b0;
  reg snp_in_valid = 1'b0;
  reg rsp_in_valid = 1'b0;
  reg dat_in_valid = 1'b0;
  reg snp_out_credit = 1'b0;
  reg rsp_out_credit = 1'b0;
  reg dat_out_credit = 1'b0;
  reg m_axi_awready = 1'b0;
  reg m_axi_wready = 1'b0;
  reg m_axi_bvalid = 1'b0;
  reg m_axi_arready = 1'b0;
  reg m_axi_rvalid = 1'b0;
  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [APB_ADDR_W-1:0] apb_paddr = {APB_ADDR_W{1'bx}};
  wire [REQ_W-1:0] req_in_flit = {REQ_W{1'bx}};
  wire [SNP_W-1:0] snp_in_flit = {SNP_W{1'bx}};
  wire [RSP_W-1:0] rsp_in_flit = {RSP_W{1'bx}};
  wire [DAT_W-1:0] dat_in_flit = {DAT_W{1'bx}};
  wire [AXI_ID_W-1:0] m_axi_bid = {AXI_ID_W{1'bx}};
  wire [1:0] m_axi_bresp = 2'bxx;
  wire [AXI_ID_W-1:0] m_axi_rid = {AXI_ID_W{1'bx}};
  wire [AXI_DATA_W-1:0] m_axi_rdata = {AXI_DATA_W{1'bx}};
  wire [1:0] m_axi_rresp = 2'bxx;
  wire m_axi_rlast = 1'bx;
  wire m_axi_ruser = 1'bx;
  wire [APB_DATA_W-1:0] apb_pwdata = {APB_DATA_W{1'bx}};

  wire req_in_credit;
  wire snp_in_credit;
  wire rsp_in_credit;
  wire dat_in_credit;
  wire snp_out_valid;
  wire [SNP_W-1:0] snp_out_flit;
  wire rsp_out_valid;
  wire [RSP_W-1:0] rsp_out_flit;
  wire dat_out_valid;
  wire [DAT_W-1:0] dat_out_flit;
  wire m_axi_awvalid;
  wire [AXI_ID_W-1:0] m_axi_awid;
  wire [AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [AXI_LEN_W-1:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_wvalid;
  wire [AXI_DATA_W-1:0] m_axi_wdata;
  wire [AXI_STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wuser;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire [AXI_ID_W-1:0] m_axi_arid;
  wire [AXI_ADDR_W-1:0] m_axi_araddr;
  wire [AXI_LEN_W-1:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_rready;
  wire [APB_DATA_W-1:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  sch_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_id(SLICE_W'(0)),
      .strap_partner_id(SLICE_W'(1)),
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
      .snp_out_valid(snp_out_valid),
      .snp_out_flit(snp_out_flit),
      .snp_out_credit(snp_out_credit),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit(rsp_out_flit),
      .rsp_out_credit(rsp_out_credit),
      .dat_out_valid(dat_out_valid),
      .dat_out_flit(dat_out_flit),
      .dat_out_credit(dat_out_credit),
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
      .m_axi_ruser(m_axi_ruser),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  // Control outputs under check
  wire [CONTROLS-1:0] control = {
    req_in_credit,
    snp_in_credit,
    rsp_in_credit,
    dat_in_credit,
    snp_out_valid,
    rsp_out_valid,
    dat_out_valid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    apb_pready,
    apb_pslverr,
    irq,
    m_axi_wvalid ? m_axi_wlast : 1'b0
  };
  string control_name[CONTROLS] = '{
      "req_in_credit",
      "snp_in_credit",
      "rsp_in_credit",
      "dat_in_credit",
      "snp_out_valid",
      "rsp_out_valid",
      "dat_out_valid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "apb_pready",
      "apb_pslverr",
      "irq",
      "m_axi_wlast (with wvalid)"
  };

  always #1.25 clk = !clk;

  int reset_cycles;
  int check_cycles;
  int unknown_count = 0;
  int failures = 0;
  int checked = 0;
  bit in_reset = 1'b1;
  int cycle = 0;
  int first_rsp_credit = -1;
  int first_req_credit = -1;

  // Every control output is sampled mid-cycle from the second cycle of reset on. While in reset and
  // until the synchronizer releases, no valid and no credit may be asserted.
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 2) begin
      checked <= checked + 1;
      for (int i = CONTROLS - 1; i >= 0; i--) begin
        if ($isunknown(control[i])) begin
          unknown_count++;
          failures++;
          $error("cycle %0d: %s is %b %s", cycle, control_name[CONTROLS-1-i], control[i],
                 in_reset ? "before the release" : "after the release");
        end
      end
      if (in_reset && (control[CONTROLS-1-:12] !== 12'd0 || irq !== 1'b0)) begin
        failures++;
        $error("cycle %0d: a valid, credit or irq is asserted in reset (%b)", cycle, control);
      end
      if (!in_reset && rsp_in_credit === 1'b1 && first_rsp_credit < 0) first_rsp_credit <= cycle;
      if (!in_reset && req_in_credit === 1'b1 && first_req_credit < 0) first_req_credit <= cycle;
    end
  end

  initial begin
    logic [APB_DATA_W-1:0] status;

    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 16;
    if (!$value$plusargs("cycles=%d", check_cycles)) check_cycles = 400;

    // Reset from unknown state, then release between edges
    repeat (reset_cycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
    // The synchronizer holds the core in reset for two more edges
    repeat (2) @(posedge clk);
    #0.5 in_reset = 1'b0;
    repeat (check_cycles) @(posedge clk);

    // STATUS by APB: no wait states, INIT_DONE set once the clear walk is over
    #0.5;
    apb_psel = 1'b1;
    apb_paddr = REG_STATUS;
    @(posedge clk);
    #0.5 apb_penable = 1'b1;
    @(negedge clk);
    status = apb_prdata;
    if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0) begin
      failures++;
      $error("STATUS read: pready %b pslverr %b", apb_pready, apb_pslverr);
    end
    if ($isunknown(status) || status[STATUS_INIT_DONE_BIT] !== 1'b1) begin
      failures++;
      $error("STATUS read: %h, INIT_DONE not set", status);
    end
    @(posedge clk);
    #0.5;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_paddr = {APB_ADDR_W{1'bx}};
    repeat (4) @(posedge clk);
    @(negedge clk);

    if (first_rsp_credit < 0) begin
      failures++;
      $error("no RSP credit returned after reset");
    end
    if (first_req_credit < 0) begin
      failures++;
      $error("no REQ credit returned after the clear walk");
    end
    $display("reset_x: %0d cycles checked (reset held %0d cycles), %0d unknown control values, first RSP credit at cycle %0d, first REQ credit at cycle %0d, STATUS %h",
             checked, reset_cycles, unknown_count, first_rsp_credit, first_req_credit, status);
    if (failures == 0) $display("reset_x: PASS");
    else $error("reset_x: FAIL");
    $finish;
  end

endmodule
