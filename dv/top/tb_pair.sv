// Two partner slices with every port brought out for the C++ testbench
module tb_pair (
    clk,
    s0_rst_n,
    s0_req_in_valid,
    s0_req_in_flit,
    s0_req_in_credit,
    s0_snp_in_valid,
    s0_snp_in_flit,
    s0_snp_in_credit,
    s0_rsp_in_valid,
    s0_rsp_in_flit,
    s0_rsp_in_credit,
    s0_dat_in_valid,
    s0_dat_in_flit,
    s0_dat_in_credit,
    s0_snp_out_valid,
    s0_snp_out_flit,
    s0_snp_out_credit,
    s0_rsp_out_valid,
    s0_rsp_out_flit,
    s0_rsp_out_credit,
    s0_dat_out_valid,
    s0_dat_out_flit,
    s0_dat_out_credit,
    s0_m_axi_awvalid,
    s0_m_axi_awready,
    s0_m_axi_awid,
    s0_m_axi_awaddr,
    s0_m_axi_awlen,
    s0_m_axi_awsize,
    s0_m_axi_awburst,
    s0_m_axi_wvalid,
    s0_m_axi_wready,
    s0_m_axi_wdata,
    s0_m_axi_wstrb,
    s0_m_axi_wlast,
    s0_m_axi_wuser,
    s0_m_axi_bvalid,
    s0_m_axi_bready,
    s0_m_axi_bid,
    s0_m_axi_bresp,
    s0_m_axi_arvalid,
    s0_m_axi_arready,
    s0_m_axi_arid,
    s0_m_axi_araddr,
    s0_m_axi_arlen,
    s0_m_axi_arsize,
    s0_m_axi_arburst,
    s0_m_axi_rvalid,
    s0_m_axi_rready,
    s0_m_axi_rid,
    s0_m_axi_rdata,
    s0_m_axi_rresp,
    s0_m_axi_rlast,
    s0_m_axi_ruser,
    s0_apb_psel,
    s0_apb_penable,
    s0_apb_pwrite,
    s0_apb_paddr,
    s0_apb_pwdata,
    s0_apb_prdata,
    s0_apb_pready,
    s0_apb_pslverr,
    s0_irq,
    s1_rst_n,
    s1_req_in_valid,
    s1_req_in_flit,
    s1_req_in_credit,
    s1_snp_in_valid,
    s1_snp_in_flit,
    s1_snp_in_credit,
    s1_rsp_in_valid,
    s1_rsp_in_flit,
    s1_rsp_in_credit,
    s1_dat_in_valid,
    s1_dat_in_flit,
    s1_dat_in_credit,
    s1_snp_out_valid,
    s1_snp_out_flit,
    s1_snp_out_credit,
    s1_rsp_out_valid,
    s1_rsp_out_flit,
    s1_rsp_out_credit,
    s1_dat_out_valid,
    s1_dat_out_flit,
    s1_dat_out_credit,
    s1_m_axi_awvalid,
    s1_m_axi_awready,
    s1_m_axi_awid,
    s1_m_axi_awaddr,
    s1_m_axi_awlen,
    s1_m_axi_awsize,
    s1_m_axi_awburst,
    s1_m_axi_wvalid,
    s1_m_axi_wready,
    s1_m_axi_wdata,
    s1_m_axi_wstrb,
    s1_m_axi_wlast,
    s1_m_axi_wuser,
    s1_m_axi_bvalid,
    s1_m_axi_bready,
    s1_m_axi_bid,
    s1_m_axi_bresp,
    s1_m_axi_arvalid,
    s1_m_axi_arready,
    s1_m_axi_arid,
    s1_m_axi_araddr,
    s1_m_axi_arlen,
    s1_m_axi_arsize,
    s1_m_axi_arburst,
    s1_m_axi_rvalid,
    s1_m_axi_rready,
    s1_m_axi_rid,
    s1_m_axi_rdata,
    s1_m_axi_rresp,
    s1_m_axi_rlast,
    s1_m_axi_ruser,
    s1_apb_psel,
    s1_apb_penable,
    s1_apb_pwrite,
    s1_apb_paddr,
    s1_apb_pwdata,
    s1_apb_prdata,
    s1_apb_pready,
    s1_apb_pslverr,
    s1_irq
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  parameter MIRROR_EN = 0;
  parameter AMO_EN = 0;
  parameter DCT_EN = 0;
  parameter SF_SETS = 64;

  input clk;
  input s0_rst_n;
  input s0_req_in_valid;
  input [REQ_W-1:0] s0_req_in_flit;
  output s0_req_in_credit;
  input s0_snp_in_valid;
  input [SNP_W-1:0] s0_snp_in_flit;
  output s0_snp_in_credit;
  input s0_rsp_in_valid;
  input [RSP_W-1:0] s0_rsp_in_flit;
  output s0_rsp_in_credit;
  input s0_dat_in_valid;
  input [DAT_W-1:0] s0_dat_in_flit;
  output s0_dat_in_credit;
  output s0_snp_out_valid;
  output [SNP_W-1:0] s0_snp_out_flit;
  input s0_snp_out_credit;
  output s0_rsp_out_valid;
  output [RSP_W-1:0] s0_rsp_out_flit;
  input s0_rsp_out_credit;
  output s0_dat_out_valid;
  output [DAT_W-1:0] s0_dat_out_flit;
  input s0_dat_out_credit;
  output s0_m_axi_awvalid;
  input s0_m_axi_awready;
  output [AXI_ID_W-1:0] s0_m_axi_awid;
  output [AXI_ADDR_W-1:0] s0_m_axi_awaddr;
  output [AXI_LEN_W-1:0] s0_m_axi_awlen;
  output [3-1:0] s0_m_axi_awsize;
  output [2-1:0] s0_m_axi_awburst;
  output s0_m_axi_wvalid;
  input s0_m_axi_wready;
  output [AXI_DATA_W-1:0] s0_m_axi_wdata;
  output [AXI_STRB_W-1:0] s0_m_axi_wstrb;
  output s0_m_axi_wlast;
  output s0_m_axi_wuser;
  input s0_m_axi_bvalid;
  output s0_m_axi_bready;
  input [AXI_ID_W-1:0] s0_m_axi_bid;
  input [2-1:0] s0_m_axi_bresp;
  output s0_m_axi_arvalid;
  input s0_m_axi_arready;
  output [AXI_ID_W-1:0] s0_m_axi_arid;
  output [AXI_ADDR_W-1:0] s0_m_axi_araddr;
  output [AXI_LEN_W-1:0] s0_m_axi_arlen;
  output [3-1:0] s0_m_axi_arsize;
  output [2-1:0] s0_m_axi_arburst;
  input s0_m_axi_rvalid;
  output s0_m_axi_rready;
  input [AXI_ID_W-1:0] s0_m_axi_rid;
  input [AXI_DATA_W-1:0] s0_m_axi_rdata;
  input [2-1:0] s0_m_axi_rresp;
  input s0_m_axi_rlast;
  input s0_m_axi_ruser;
  input s0_apb_psel;
  input s0_apb_penable;
  input s0_apb_pwrite;
  input [APB_ADDR_W-1:0] s0_apb_paddr;
  input [APB_DATA_W-1:0] s0_apb_pwdata;
  output [APB_DATA_W-1:0] s0_apb_prdata;
  output s0_apb_pready;
  output s0_apb_pslverr;
  output s0_irq;
  input s1_rst_n;
  input s1_req_in_valid;
  input [REQ_W-1:0] s1_req_in_flit;
  output s1_req_in_credit;
  input s1_snp_in_valid;
  input [SNP_W-1:0] s1_snp_in_flit;
  output s1_snp_in_credit;
  input s1_rsp_in_valid;
  input [RSP_W-1:0] s1_rsp_in_flit;
  output s1_rsp_in_credit;
  input s1_dat_in_valid;
  input [DAT_W-1:0] s1_dat_in_flit;
  output s1_dat_in_credit;
  output s1_snp_out_valid;
  output [SNP_W-1:0] s1_snp_out_flit;
  input s1_snp_out_credit;
  output s1_rsp_out_valid;
  output [RSP_W-1:0] s1_rsp_out_flit;
  input s1_rsp_out_credit;
  output s1_dat_out_valid;
  output [DAT_W-1:0] s1_dat_out_flit;
  input s1_dat_out_credit;
  output s1_m_axi_awvalid;
  input s1_m_axi_awready;
  output [AXI_ID_W-1:0] s1_m_axi_awid;
  output [AXI_ADDR_W-1:0] s1_m_axi_awaddr;
  output [AXI_LEN_W-1:0] s1_m_axi_awlen;
  output [3-1:0] s1_m_axi_awsize;
  output [2-1:0] s1_m_axi_awburst;
  output s1_m_axi_wvalid;
  input s1_m_axi_wready;
  output [AXI_DATA_W-1:0] s1_m_axi_wdata;
  output [AXI_STRB_W-1:0] s1_m_axi_wstrb;
  output s1_m_axi_wlast;
  output s1_m_axi_wuser;
  input s1_m_axi_bvalid;
  output s1_m_axi_bready;
  input [AXI_ID_W-1:0] s1_m_axi_bid;
  input [2-1:0] s1_m_axi_bresp;
  output s1_m_axi_arvalid;
  input s1_m_axi_arready;
  output [AXI_ID_W-1:0] s1_m_axi_arid;
  output [AXI_ADDR_W-1:0] s1_m_axi_araddr;
  output [AXI_LEN_W-1:0] s1_m_axi_arlen;
  output [3-1:0] s1_m_axi_arsize;
  output [2-1:0] s1_m_axi_arburst;
  input s1_m_axi_rvalid;
  output s1_m_axi_rready;
  input [AXI_ID_W-1:0] s1_m_axi_rid;
  input [AXI_DATA_W-1:0] s1_m_axi_rdata;
  input [2-1:0] s1_m_axi_rresp;
  input s1_m_axi_rlast;
  input s1_m_axi_ruser;
  input s1_apb_psel;
  input s1_apb_penable;
  input s1_apb_pwrite;
  input [APB_ADDR_W-1:0] s1_apb_paddr;
  input [APB_DATA_W-1:0] s1_apb_pwdata;
  output [APB_DATA_W-1:0] s1_apb_prdata;
  output s1_apb_pready;
  output s1_apb_pslverr;
  output s1_irq;

  // Slice 0, partner 1
  sch_top #(
      .MIRROR_EN(MIRROR_EN),
      .AMO_EN(AMO_EN),
      .DCT_EN(DCT_EN),
      .SF_SETS(SF_SETS)
  ) u_slice0 (
      .clk(clk),
      .strap_slice_id(SLICE_W'(0)),
      .strap_partner_id(SLICE_W'(1)),
      .rst_n(s0_rst_n),
      .req_in_valid(s0_req_in_valid),
      .req_in_flit(s0_req_in_flit),
      .req_in_credit(s0_req_in_credit),
      .snp_in_valid(s0_snp_in_valid),
      .snp_in_flit(s0_snp_in_flit),
      .snp_in_credit(s0_snp_in_credit),
      .rsp_in_valid(s0_rsp_in_valid),
      .rsp_in_flit(s0_rsp_in_flit),
      .rsp_in_credit(s0_rsp_in_credit),
      .dat_in_valid(s0_dat_in_valid),
      .dat_in_flit(s0_dat_in_flit),
      .dat_in_credit(s0_dat_in_credit),
      .snp_out_valid(s0_snp_out_valid),
      .snp_out_flit(s0_snp_out_flit),
      .snp_out_credit(s0_snp_out_credit),
      .rsp_out_valid(s0_rsp_out_valid),
      .rsp_out_flit(s0_rsp_out_flit),
      .rsp_out_credit(s0_rsp_out_credit),
      .dat_out_valid(s0_dat_out_valid),
      .dat_out_flit(s0_dat_out_flit),
      .dat_out_credit(s0_dat_out_credit),
      .m_axi_awvalid(s0_m_axi_awvalid),
      .m_axi_awready(s0_m_axi_awready),
      .m_axi_awid(s0_m_axi_awid),
      .m_axi_awaddr(s0_m_axi_awaddr),
      .m_axi_awlen(s0_m_axi_awlen),
      .m_axi_awsize(s0_m_axi_awsize),
      .m_axi_awburst(s0_m_axi_awburst),
      .m_axi_wvalid(s0_m_axi_wvalid),
      .m_axi_wready(s0_m_axi_wready),
      .m_axi_wdata(s0_m_axi_wdata),
      .m_axi_wstrb(s0_m_axi_wstrb),
      .m_axi_wlast(s0_m_axi_wlast),
      .m_axi_wuser(s0_m_axi_wuser),
      .m_axi_bvalid(s0_m_axi_bvalid),
      .m_axi_bready(s0_m_axi_bready),
      .m_axi_bid(s0_m_axi_bid),
      .m_axi_bresp(s0_m_axi_bresp),
      .m_axi_arvalid(s0_m_axi_arvalid),
      .m_axi_arready(s0_m_axi_arready),
      .m_axi_arid(s0_m_axi_arid),
      .m_axi_araddr(s0_m_axi_araddr),
      .m_axi_arlen(s0_m_axi_arlen),
      .m_axi_arsize(s0_m_axi_arsize),
      .m_axi_arburst(s0_m_axi_arburst),
      .m_axi_rvalid(s0_m_axi_rvalid),
      .m_axi_rready(s0_m_axi_rready),
      .m_axi_rid(s0_m_axi_rid),
      .m_axi_rdata(s0_m_axi_rdata),
      .m_axi_rresp(s0_m_axi_rresp),
      .m_axi_rlast(s0_m_axi_rlast),
      .m_axi_ruser(s0_m_axi_ruser),
      .apb_psel(s0_apb_psel),
      .apb_penable(s0_apb_penable),
      .apb_pwrite(s0_apb_pwrite),
      .apb_paddr(s0_apb_paddr),
      .apb_pwdata(s0_apb_pwdata),
      .apb_prdata(s0_apb_prdata),
      .apb_pready(s0_apb_pready),
      .apb_pslverr(s0_apb_pslverr),
      .irq(s0_irq)
  );

  // Slice 1, partner 0
  sch_top #(
      .MIRROR_EN(MIRROR_EN),
      .AMO_EN(AMO_EN),
      .DCT_EN(DCT_EN),
      .SF_SETS(SF_SETS)
  ) u_slice1 (
      .clk(clk),
      .strap_slice_id(SLICE_W'(1)),
      .strap_partner_id(SLICE_W'(0)),
      .rst_n(s1_rst_n),
      .req_in_valid(s1_req_in_valid),
      .req_in_flit(s1_req_in_flit),
      .req_in_credit(s1_req_in_credit),
      .snp_in_valid(s1_snp_in_valid),
      .snp_in_flit(s1_snp_in_flit),
      .snp_in_credit(s1_snp_in_credit),
      .rsp_in_valid(s1_rsp_in_valid),
      .rsp_in_flit(s1_rsp_in_flit),
      .rsp_in_credit(s1_rsp_in_credit),
      .dat_in_valid(s1_dat_in_valid),
      .dat_in_flit(s1_dat_in_flit),
      .dat_in_credit(s1_dat_in_credit),
      .snp_out_valid(s1_snp_out_valid),
      .snp_out_flit(s1_snp_out_flit),
      .snp_out_credit(s1_snp_out_credit),
      .rsp_out_valid(s1_rsp_out_valid),
      .rsp_out_flit(s1_rsp_out_flit),
      .rsp_out_credit(s1_rsp_out_credit),
      .dat_out_valid(s1_dat_out_valid),
      .dat_out_flit(s1_dat_out_flit),
      .dat_out_credit(s1_dat_out_credit),
      .m_axi_awvalid(s1_m_axi_awvalid),
      .m_axi_awready(s1_m_axi_awready),
      .m_axi_awid(s1_m_axi_awid),
      .m_axi_awaddr(s1_m_axi_awaddr),
      .m_axi_awlen(s1_m_axi_awlen),
      .m_axi_awsize(s1_m_axi_awsize),
      .m_axi_awburst(s1_m_axi_awburst),
      .m_axi_wvalid(s1_m_axi_wvalid),
      .m_axi_wready(s1_m_axi_wready),
      .m_axi_wdata(s1_m_axi_wdata),
      .m_axi_wstrb(s1_m_axi_wstrb),
      .m_axi_wlast(s1_m_axi_wlast),
      .m_axi_wuser(s1_m_axi_wuser),
      .m_axi_bvalid(s1_m_axi_bvalid),
      .m_axi_bready(s1_m_axi_bready),
      .m_axi_bid(s1_m_axi_bid),
      .m_axi_bresp(s1_m_axi_bresp),
      .m_axi_arvalid(s1_m_axi_arvalid),
      .m_axi_arready(s1_m_axi_arready),
      .m_axi_arid(s1_m_axi_arid),
      .m_axi_araddr(s1_m_axi_araddr),
      .m_axi_arlen(s1_m_axi_arlen),
      .m_axi_arsize(s1_m_axi_arsize),
      .m_axi_arburst(s1_m_axi_arburst),
      .m_axi_rvalid(s1_m_axi_rvalid),
      .m_axi_rready(s1_m_axi_rready),
      .m_axi_rid(s1_m_axi_rid),
      .m_axi_rdata(s1_m_axi_rdata),
      .m_axi_rresp(s1_m_axi_rresp),
      .m_axi_rlast(s1_m_axi_rlast),
      .m_axi_ruser(s1_m_axi_ruser),
      .apb_psel(s1_apb_psel),
      .apb_penable(s1_apb_penable),
      .apb_pwrite(s1_apb_pwrite),
      .apb_paddr(s1_apb_paddr),
      .apb_pwdata(s1_apb_pwdata),
      .apb_prdata(s1_apb_prdata),
      .apb_pready(s1_apb_pready),
      .apb_pslverr(s1_apb_pslverr),
      .irq(s1_irq)
  );

endmodule
