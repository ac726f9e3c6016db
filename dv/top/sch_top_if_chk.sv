// Port protocol checks of one slice: credits, reset quiet, AXI handshakes, APB
module sch_top_if_chk #(
    parameter SF_SETS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic req_in_valid,
    input logic req_in_credit,
    input logic snp_in_valid,
    input logic snp_in_credit,
    input logic rsp_in_valid,
    input logic rsp_in_credit,
    input logic dat_in_valid,
    input logic dat_in_credit,
    input logic snp_out_valid,
    input logic snp_out_credit,
    input logic rsp_out_valid,
    input logic rsp_out_credit,
    input logic dat_out_valid,
    input logic [345:0] dat_out_flit,
    input logic dat_out_credit,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [5:0] m_axi_awid,
    input logic [52:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [255:0] m_axi_wdata,
    input logic [31:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wuser,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [5:0] m_axi_arid,
    input logic [52:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic irq
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  // Outputs are allowed a few cycles after reset release for the synchronizer
  localparam SETTLE_CYCLES = 4;
  localparam SYNC_EDGES = 2;
  localparam CNT_W = 8;

  logic [CNT_W-1:0] req_in_open;
  logic [CNT_W-1:0] snp_in_open;
  logic [CNT_W-1:0] rsp_in_open;
  logic [CNT_W-1:0] dat_in_open;
  logic [CNT_W-1:0] snp_out_avail;
  logic [CNT_W-1:0] rsp_out_avail;
  logic [CNT_W-1:0] dat_out_avail;
  logic [31:0] cycles_since_reset;
  logic w_second_beat;
  logic dat_beat1_due;
  logic [DAT_BEAT_LSB-1:0] dat_beat0_header;

  // Credit counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_in_open   <= '0;
      snp_in_open   <= '0;
      rsp_in_open   <= '0;
      dat_in_open   <= '0;
      snp_out_avail <= '0;
      rsp_out_avail <= '0;
      dat_out_avail <= '0;
    end else begin
      req_in_open   <= req_in_open + CNT_W'(req_in_credit) - CNT_W'(req_in_valid);
      snp_in_open   <= snp_in_open + CNT_W'(snp_in_credit) - CNT_W'(snp_in_valid);
      rsp_in_open   <= rsp_in_open + CNT_W'(rsp_in_credit) - CNT_W'(rsp_in_valid);
      dat_in_open   <= dat_in_open + CNT_W'(dat_in_credit) - CNT_W'(dat_in_valid);
      snp_out_avail <= snp_out_avail + CNT_W'(snp_out_credit) - CNT_W'(snp_out_valid);
      rsp_out_avail <= rsp_out_avail + CNT_W'(rsp_out_credit) - CNT_W'(rsp_out_valid);
      dat_out_avail <= dat_out_avail + CNT_W'(dat_out_credit) - CNT_W'(dat_out_valid);
    end
  end

  // Time since reset and beat tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_reset <= '0;
      w_second_beat <= 1'b0;
      dat_beat1_due <= 1'b0;
      dat_beat0_header <= '0;
    end else begin
      if (cycles_since_reset != '1) cycles_since_reset <= cycles_since_reset + 1'b1;
      if (m_axi_wvalid && m_axi_wready) w_second_beat <= !w_second_beat;
      dat_beat1_due <= dat_out_valid && !dat_out_flit[DAT_HDR_ONLY_LSB] && !dat_out_flit[DAT_BEAT_LSB];
      dat_beat0_header <= dat_out_flit[DAT_BEAT_LSB-1:0];
    end
  end

  // Inbound credits: the slice never has more than its buffer depth outstanding
  a_req_in_depth :
  assert property (@(posedge clk) disable iff (!rst_n) req_in_open <= CNT_W'(REQ_IN_DEPTH));
  a_snp_in_depth :
  assert property (@(posedge clk) disable iff (!rst_n) snp_in_open <= CNT_W'(SNP_IN_DEPTH));
  a_rsp_in_depth :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_in_open <= CNT_W'(RSP_IN_DEPTH));
  a_dat_in_depth :
  assert property (@(posedge clk) disable iff (!rst_n) dat_in_open <= CNT_W'(DAT_IN_DEPTH));

  // Inbound flits only against a credit (a testbench rule)
  a_req_in_credit :
  assert property (@(posedge clk) disable iff (!rst_n) req_in_valid |-> req_in_open != '0);
  a_snp_in_credit :
  assert property (@(posedge clk) disable iff (!rst_n) snp_in_valid |-> snp_in_open != '0);
  a_rsp_in_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_in_valid |-> rsp_in_open != '0);
  a_dat_in_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_in_valid |-> dat_in_open != '0);

  // Outbound flits only with a credit in hand
  a_snp_out_credit :
  assert property (@(posedge clk) disable iff (!rst_n) snp_out_valid |-> snp_out_avail != '0);
  a_rsp_out_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_out_valid |-> rsp_out_avail != '0);
  a_dat_out_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_out_valid |-> dat_out_avail != '0);

  // REQ credits wait for the clear walk
  a_req_credit_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles_since_reset < 32'(SF_SETS) |-> !req_in_credit);

  // Flops reset at the first clock edge in reset when the simulation starts from a
  // random state with reset already low, so the checks below start one edge later
  bit reset_edge_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_edge_seen <= 1'b1;

  // Nothing moves while in reset
  a_reset_quiet_fabric :
  assert property (@(posedge clk) reset_edge_seen && !rst_n |-> !snp_out_valid && !rsp_out_valid && !dat_out_valid
      && !req_in_credit && !snp_in_credit && !rsp_in_credit && !dat_in_credit);
  a_reset_quiet_axi :
  assert property (@(posedge clk) reset_edge_seen && !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid
      && !m_axi_rready && !m_axi_bready);
  a_reset_quiet_irq :
  assert property (@(posedge clk) reset_edge_seen && !rst_n |-> !irq);
  a_no_input_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_in_valid && !snp_in_valid && !rsp_in_valid
      && !dat_in_valid && !m_axi_rvalid && !m_axi_bvalid);

  // The two beats of a line leave in consecutive cycles
  a_dat_beats_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_beat1_due |-> dat_out_valid && dat_out_flit[DAT_BEAT_LSB]
      && dat_out_flit[DAT_BEAT_LSB-1:0] == dat_beat0_header);

  // AXI requests hold until accepted
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid
      && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid
      && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser}
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid
      && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  // Every transfer is one line of two 32-byte beats
  a_aw_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == AXI_LEN_W'(AXI_LINE_LEN)
      && m_axi_awsize == 3'(AXI_BEAT_SIZE) && m_axi_awburst == AXI_BURST_INCR
      && m_axi_awaddr[LINE_OFS_W-1:0] == '0);
  a_ar_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == AXI_LEN_W'(AXI_LINE_LEN)
      && m_axi_arsize == 3'(AXI_BEAT_SIZE) && m_axi_arburst == AXI_BURST_INCR
      && m_axi_araddr[LINE_OFS_W-1:0] == '0);
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wlast == w_second_beat);

  // Strobes cover the beat, nothing, or one aligned 64-bit word
  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wstrb == '1 || m_axi_wstrb == '0
      || m_axi_wstrb == 32'h0000_00ff || m_axi_wstrb == 32'h0000_ff00
      || m_axi_wstrb == 32'h00ff_0000 || m_axi_wstrb == 32'hff00_0000);

  // Responses are always taken once out of reset
  a_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles_since_reset >= SETTLE_CYCLES |-> m_axi_rready && m_axi_bready);

  // APB waits until the synchronizer releases the registers, and has no wait states after that
  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready == (cycles_since_reset >= SYNC_EDGES));

endmodule

bind sch_top sch_top_if_chk #(.SF_SETS(SF_SETS)) u_if_chk (.*);
