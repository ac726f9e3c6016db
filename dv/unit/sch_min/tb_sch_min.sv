// Mirror receiver testbench, with the memory master, an AXI slave and a protocol model

module tb_sch_min;
  `include "sch_params.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"
  `include "sch_msg.vh"
  `include "sch_min.vh"

  localparam SF_SETS = 64;
  localparam SET_W = 6;
  localparam LINE_BITS = LINE_BYTES * 8;
  localparam SRCS = AGENTS + 1;
  localparam HOME_SRC = AGENTS;
  localparam GATE_AGENT = AGENTS - 1;
  localparam GATE_SET = SF_SETS - 1;
  // The home may queue 16 records and send 32 ahead of the mirror
  localparam HOME_AHEAD = MIRROR_WINDOW + MOUT_QUEUE;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [LINE_BITS-1:0] data_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Straps, swapped by the tests that need this slice to have the higher id
  logic [SLICE_W-1:0] own_slice = 4'd1;
  logic [SLICE_W-1:0] partner_slice = 4'd2;
  wire [NODE_W-1:0] own_node = SLICE_NODE_BASE + own_slice;
  wire [NODE_W-1:0] partner_node = SLICE_NODE_BASE + partner_slice;

  // ---------------------------------------------------------------------------------------------
  // DUT, memory master and the pool routing of the top

  logic snp_valid;
  logic [SNP_W-1:0] snp_flit;
  wire snp_ready;
  logic dat_valid;
  logic [DAT_W-1:0] dat_flit;
  wire dat_ready;
  wire rsp_valid;
  wire [RSP_W-1:0] rsp_flit;
  logic rsp_ready;
  wire dout_valid;
  wire [DAT_W-1:0] dout_flit;
  logic dout_ready;

  wire min_rd_valid;
  wire mem_rd_ready;
  wire [LINE_ADDR_W-1:0] min_rd_line;
  wire min_rd_mirror;
  wire [DBUF_W-1:0] min_rd_buf;
  wire [MEM_TAG_W-1:0] min_rd_tag;
  wire [MEM_CLASS_W-1:0] min_rd_class;
  wire rd_done;
  wire [MEM_TAG_W-1:0] rd_done_tag;
  wire [DBUF_W-1:0] rd_done_buf;
  wire rd_done_poisoned;
  wire min_wr_valid;
  wire mem_wr_ready;
  wire [LINE_ADDR_W-1:0] min_wr_line;
  wire min_wr_mirror;
  wire [DBUF_W-1:0] min_wr_buf;
  wire [MEM_TAG_W-1:0] min_wr_tag;
  wire [MEM_CLASS_W-1:0] min_wr_class;
  wire [MASK_W-1:0] min_wr_strb;
  wire min_wr_poison;
  wire min_wr_free;
  wire wr_done;
  wire [MEM_TAG_W-1:0] wr_done_tag;
  wire wr_done_error;
  wire [DBUF_LINES-1:0] pool_free;
  wire [DBUF_LINES-1:0] dbuf_free;

  wire beat_valid;
  wire beat_pool;
  wire [DBUF_W-1:0] beat_line;
  wire [BEAT_W-1:0] beat_num;
  wire [DATA_W-1:0] beat_data;
  wire beat_poison;
  wire wread_valid;
  wire wread_pool;
  wire [DBUF_W-1:0] wread_line;
  wire [BEAT_W-1:0] wread_beat;
  wire wread_ready;
  wire [DATA_W-1:0] wread_data;
  wire wread_poison;

  wire err_valid;
  wire [ERR_EVENT_W-1:0] err_event;
  wire init_done;
  wire promoted;
  logic failover_busy = 1'b0;
  wire failover_yield;

  // Unused completions of the home side
  wire trk_rd_done;
  wire [MEM_TAG_W-1:0] trk_rd_tag;
  wire [DBUF_W-1:0] trk_rd_buf;
  wire trk_rd_poisoned;
  wire trk_wr_done;
  wire [MEM_TAG_W-1:0] trk_wr_tag;
  wire trk_wr_error;
  wire mem_err_valid;
  wire [ERR_EVENT_W-1:0] mem_err_event;
  wire pipe_rd_ok;
  wire trk_rd_ready;
  wire trk_wr_ready;

  wire awvalid;
  logic awready;
  wire [AXI_ID_W-1:0] awid;
  wire [AXI_ADDR_W-1:0] awaddr;
  wire [AXI_LEN_W-1:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire wvalid;
  logic wready;
  wire [AXI_DATA_W-1:0] wdata;
  wire [AXI_STRB_W-1:0] wstrb;
  wire wlast;
  wire wuser;
  logic bvalid;
  wire bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  wire arvalid;
  logic arready;
  wire [AXI_ID_W-1:0] arid;
  wire [AXI_ADDR_W-1:0] araddr;
  wire [AXI_LEN_W-1:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  logic rvalid;
  wire rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic ruser;

  wire pool_rd_ready;
  wire [DATA_W-1:0] pool_rd_data;
  wire pool_rd_poison;
  assign wread_ready = wread_pool && pool_rd_ready;
  assign wread_data = pool_rd_data;
  assign wread_poison = pool_rd_poison;

  sch_min #(
      .SF_SETS(SF_SETS)
  ) u_min (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_id(own_slice),
      .strap_partner_id(partner_slice),
      .ing_min_snp_valid(snp_valid),
      .ing_min_snp_flit(snp_flit),
      .min_ing_snp_ready(snp_ready),
      .ing_min_dat_valid(dat_valid),
      .ing_min_dat_flit(dat_flit),
      .min_ing_dat_ready(dat_ready),
      .min_egr_rsp_valid(rsp_valid),
      .min_egr_rsp_flit(rsp_flit),
      .egr_min_rsp_ready(rsp_ready),
      .min_egr_dat_valid(dout_valid),
      .min_egr_dat_flit(dout_flit),
      .egr_min_dat_ready(dout_ready),
      .min_mem_rd_valid(min_rd_valid),
      .mem_min_rd_ready(mem_rd_ready),
      .min_mem_rd_line_addr(min_rd_line),
      .min_mem_rd_mirror(min_rd_mirror),
      .min_mem_rd_buf(min_rd_buf),
      .min_mem_rd_tag(min_rd_tag),
      .min_mem_rd_class(min_rd_class),
      .mem_min_rd_done(rd_done),
      .mem_min_rd_tag(rd_done_tag),
      .mem_min_rd_buf(rd_done_buf),
      .mem_min_rd_poisoned(rd_done_poisoned),
      .min_mem_wr_valid(min_wr_valid),
      .mem_min_wr_ready(mem_wr_ready),
      .min_mem_wr_line_addr(min_wr_line),
      .min_mem_wr_mirror(min_wr_mirror),
      .min_mem_wr_buf(min_wr_buf),
      .min_mem_wr_tag(min_wr_tag),
      .min_mem_wr_class(min_wr_class),
      .min_mem_wr_strb(min_wr_strb),
      .min_mem_wr_poison(min_wr_poison),
      .min_mem_wr_free(min_wr_free),
      .mem_min_wr_done(wr_done),
      .mem_min_wr_tag(wr_done_tag),
      .mem_min_wr_error(wr_done_error),
      .mem_min_free(pool_free),
      .mem_min_pool_wr_valid(beat_valid && beat_pool),
      .mem_min_pool_wr_line(beat_line),
      .mem_min_pool_wr_beat(beat_num),
      .mem_min_pool_wr_data(beat_data),
      .mem_min_pool_wr_poison(beat_poison),
      .mem_min_pool_rd_valid(wread_valid && wread_pool),
      .mem_min_pool_rd_line(wread_line),
      .mem_min_pool_rd_beat(wread_beat),
      .min_mem_pool_rd_ready(pool_rd_ready),
      .min_mem_pool_rd_data(pool_rd_data),
      .min_mem_pool_rd_poison(pool_rd_poison),
      .min_init_done(init_done),
      .min_ras_err_valid(err_valid),
      .min_ras_err_event(err_event),
      .mout_min_failover_busy(failover_busy),
      .min_mout_failover_yield(failover_yield),
      .min_ras_promoted(promoted)
  );

  sch_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .ras_mem_starve_bound(TIMER_W'(64)),
      .dbuf_mem_ar_hold(1'b0),
      .min_promoted(promoted),
      .strap_partner_id(partner_slice),
      .mem_pipe_rd_ok(pipe_rd_ok),
      .pipe_mem_rd_s4(1'b0),
      .pipe_mem_rd_line_addr_s4({LINE_ADDR_W{1'b0}}),
      .pipe_mem_rd_mirror_s4(1'b0),
      .pipe_mem_rd_buf_s4({DBUF_W{1'b0}}),
      .pipe_mem_rd_tag_s4({MEM_TAG_W{1'b0}}),
      .pipe_mem_rd_class_s4(MEM_CLASS_HOME),
      .trk_mem_rd_valid(1'b0),
      .mem_trk_rd_ready(trk_rd_ready),
      .trk_mem_rd_line_addr({LINE_ADDR_W{1'b0}}),
      .trk_mem_rd_mirror(1'b0),
      .trk_mem_rd_buf({DBUF_W{1'b0}}),
      .trk_mem_rd_tag({MEM_TAG_W{1'b0}}),
      .trk_mem_rd_class(MEM_CLASS_HOME),
      .min_mem_rd_valid(min_rd_valid),
      .mem_min_rd_ready(mem_rd_ready),
      .min_mem_rd_line_addr(min_rd_line),
      .min_mem_rd_mirror(min_rd_mirror),
      .min_mem_rd_buf(min_rd_buf),
      .min_mem_rd_tag(min_rd_tag),
      .min_mem_rd_class(min_rd_class),
      .trk_mem_wr_valid(1'b0),
      .mem_trk_wr_ready(trk_wr_ready),
      .trk_mem_wr_line_addr({LINE_ADDR_W{1'b0}}),
      .trk_mem_wr_mirror(1'b0),
      .trk_mem_wr_buf({DBUF_W{1'b0}}),
      .trk_mem_wr_tag({MEM_TAG_W{1'b0}}),
      .trk_mem_wr_class(MEM_CLASS_HOME),
      .trk_mem_wr_strb({MASK_W{1'b0}}),
      .trk_mem_wr_poison(1'b0),
      .trk_mem_wr_free(1'b0),
      .min_mem_wr_valid(min_wr_valid),
      .mem_min_wr_ready(mem_wr_ready),
      .min_mem_wr_line_addr(min_wr_line),
      .min_mem_wr_mirror(min_wr_mirror),
      .min_mem_wr_buf(min_wr_buf),
      .min_mem_wr_tag(min_wr_tag),
      .min_mem_wr_class(min_wr_class),
      .min_mem_wr_strb(min_wr_strb),
      .min_mem_wr_poison(min_wr_poison),
      .min_mem_wr_free(min_wr_free),
      .mem_dbuf_wr_valid(beat_valid),
      .mem_dbuf_wr_pool(beat_pool),
      .mem_dbuf_wr_line(beat_line),
      .mem_dbuf_wr_beat(beat_num),
      .mem_dbuf_wr_data(beat_data),
      .mem_dbuf_wr_poison(beat_poison),
      .mem_dbuf_rd_valid(wread_valid),
      .mem_dbuf_rd_pool(wread_pool),
      .mem_dbuf_rd_line(wread_line),
      .mem_dbuf_rd_beat(wread_beat),
      .dbuf_mem_rd_ready(wread_ready),
      .dbuf_mem_rd_data(wread_data),
      .dbuf_mem_rd_poison(wread_poison),
      .mem_trk_rd_done(trk_rd_done),
      .mem_trk_rd_tag(trk_rd_tag),
      .mem_trk_rd_buf(trk_rd_buf),
      .mem_trk_rd_poisoned(trk_rd_poisoned),
      .mem_min_rd_done(rd_done),
      .mem_min_rd_tag(rd_done_tag),
      .mem_min_rd_buf(rd_done_buf),
      .mem_min_rd_poisoned(rd_done_poisoned),
      .mem_trk_wr_done(trk_wr_done),
      .mem_trk_wr_tag(trk_wr_tag),
      .mem_trk_wr_error(trk_wr_error),
      .mem_min_wr_done(wr_done),
      .mem_min_wr_tag(wr_done_tag),
      .mem_min_wr_error(wr_done_error),
      .mem_dbuf_free(dbuf_free),
      .mem_min_free(pool_free),
      .mem_ras_err_valid(mem_err_valid),
      .mem_ras_err_event(mem_err_event),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wuser(wuser),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_ruser(ruser)
  );

  // ---------------------------------------------------------------------------------------------
  // Failure reporting

  int cyc;
  int max_cycles;
  bit failed;
  string fail_reason;
  string test_name;
  string report_name;

  function automatic void fail(string why);
    if (!failed) begin
      failed = 1'b1;
      fail_reason = why;
      $display("[%0d] FAIL: %s", cyc, why);
    end
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  // ---------------------------------------------------------------------------------------------
  // AXI slave: reads and write responses after a programmable latency, images of the mirror region

  data_t axi_img[line_t];
  bit axi_psn[line_t];
  int rd_lat_min = 20;
  int rd_lat_max = 40;
  int b_lat = 4;
  int ar_pct = 100;
  int aw_pct = 100;
  int w_pct = 100;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t line;
    int due;
  } axi_req_t;
  axi_req_t ar_q[$];
  axi_req_t aw_q[$];
  axi_req_t b_q[$];
  logic [AXI_DATA_W-1:0] w_data_q[$];
  bit w_user_q[$];
  bit r_busy;
  bit r_beat;
  axi_req_t r_cur;
  int axi_wr_open;

  function automatic data_t line_init(line_t line);
    data_t v;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      v[w*32+:32] = line[31:0] * 32'h9E3779B1 ^ (w * 32'h85EBCA6B) ^ {18'd0, line[LINE_ADDR_W-1:32]};
    end
    return v;
  endfunction

  function automatic data_t axi_get(line_t line);
    return axi_img.exists(line) ? axi_img[line] : line_init(line);
  endfunction

  function automatic line_t axi_line(logic [AXI_ADDR_W-1:0] addr);
    if (!addr[AXI_MIRROR_BIT]) fail($sformatf("mirror role access outside the mirror region: %h", addr));
    if (addr[LINE_OFS_W-1:0] != '0) fail($sformatf("unaligned line address %h", addr));
    return addr[ADDR_W-1:LINE_OFS_W];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q.delete();
      aw_q.delete();
      b_q.delete();
      w_data_q.delete();
      w_user_q.delete();
      r_busy = 1'b0;
      axi_wr_open = 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rlast <= 1'b0;
      ruser <= 1'b0;
      rresp <= AXI_RESP_OKAY;
      bresp <= AXI_RESP_OKAY;
    end else begin
      // AR
      if (arvalid && arready) begin
        axi_req_t a;
        if (arlen != AXI_LINE_LEN || arsize != AXI_BEAT_SIZE || arburst != AXI_BURST_INCR)
          fail("AR is not one line");
        a.id = arid;
        a.line = axi_line(araddr);
        a.due = cyc + rd_lat_min + $urandom_range(rd_lat_max - rd_lat_min);
        ar_q.push_back(a);
      end
      arready <= ($urandom_range(99) < ar_pct);

      // R, one line at a time in AR order
      if (rvalid && rready) begin
        if (r_beat) r_busy = 1'b0;
        r_beat = !r_beat;
      end
      if (!r_busy && ar_q.size() > 0 && ar_q[0].due <= cyc) begin
        r_cur = ar_q.pop_front();
        r_busy = 1'b1;
        r_beat = 1'b0;
      end
      rvalid <= r_busy;
      if (r_busy) begin
        data_t v;
        v = axi_get(r_cur.line);
        rid <= r_cur.id;
        rdata <= r_beat ? v[LINE_BITS-1:AXI_DATA_W] : v[AXI_DATA_W-1:0];
        rlast <= r_beat;
        ruser <= axi_psn.exists(r_cur.line) && axi_psn[r_cur.line];
      end

      // AW and W, joined in order
      if (awvalid && awready) begin
        axi_req_t a;
        if (awlen != AXI_LINE_LEN || awsize != AXI_BEAT_SIZE || awburst != AXI_BURST_INCR)
          fail("AW is not one line");
        a.id = awid;
        a.line = axi_line(awaddr);
        aw_q.push_back(a);
        axi_wr_open++;
      end
      awready <= ($urandom_range(99) < aw_pct);
      if (wvalid && wready) begin
        if (wstrb != '1) fail("a mirror line write without all strobes");
        if (wlast != (w_data_q.size() % 2 == 1)) fail("WLAST out of place");
        w_data_q.push_back(wdata);
        w_user_q.push_back(wuser);
      end
      wready <= ($urandom_range(99) < w_pct);
      if (aw_q.size() > 0 && w_data_q.size() >= 2) begin
        axi_req_t a;
        a = aw_q.pop_front();
        axi_img[a.line] = {w_data_q[1], w_data_q[0]};
        axi_psn[a.line] = w_user_q[0] || w_user_q[1];
        void'(w_data_q.pop_front());
        void'(w_data_q.pop_front());
        void'(w_user_q.pop_front());
        void'(w_user_q.pop_front());
        a.due = cyc + b_lat;
        b_q.push_back(a);
      end

      // B
      if (bvalid && bready) begin
        void'(b_q.pop_front());
        axi_wr_open--;
      end
      bvalid <= b_q.size() > 0 && b_q[0].due <= cyc && !(bvalid && bready && b_q.size() == 0);
      if (b_q.size() > 0) bid <= b_q[0].id;
    end
  end

  function automatic bit axi_idle();
    return ar_q.size() == 0 && !r_busy && aw_q.size() == 0 && b_q.size() == 0 &&
        w_data_q.size() == 0 && axi_wr_open == 0 && !arvalid && !awvalid && !wvalid;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Partner home: record queue, sequence numbers and the window

  logic [SNP_W-1:0] home_q[$];
  // 0: a good record, 1: a wrong sequence number, 2: the right one, but the mirror must drop it
  int home_bad_q[$];
  bit rec_hold;
  int rec_gap_pct = 20;
  int seq_next;
  int rec_gen;
  int rec_taken;
  int acked;
  bit snp_busy;
  bit snp_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_busy = 1'b0;
      snp_valid <= 1'b0;
    end else begin
      if (snp_busy && snp_ready) begin
        snp_busy = 1'b0;
        if (!snp_bad) rec_taken++;
      end
      if (!snp_busy && home_q.size() > 0 && !rec_hold && ($urandom_range(99) >= rec_gap_pct) &&
          (home_bad_q[0] || rec_taken - acked < MIRROR_WINDOW)) begin
        logic [SNP_W-1:0] f;
        int kind;
        f = home_q.pop_front();
        kind = home_bad_q.pop_front();
        snp_bad = (kind != 0);
        f[SNP_SEQ_LSB+:SEQ_W] = (kind == 1) ? SEQ_W'(seq_next + 9) : SEQ_W'(seq_next);
        if (!snp_bad) seq_next = (f[SNP_OPC_LSB+:SNP_OPC_W] == REC_STOP) ? 0 : seq_next + 1;
        snp_flit <= f;
        snp_busy = 1'b1;
      end
      snp_valid <= snp_busy;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Agents and the home's HomeData: one queue of DAT flits per source, interleaved by flit

  logic [DAT_W-1:0] src_q[SRCS][$];
  bit src_hold[SRCS];
  int dat_gap_pct = 20;
  bit dat_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_busy = 1'b0;
      dat_valid <= 1'b0;
    end else begin
      if (dat_busy && dat_ready) dat_busy = 1'b0;
      if (!dat_busy && ($urandom_range(99) >= dat_gap_pct)) begin
        int ready_srcs[$];
        ready_srcs.delete();
        for (int s = 0; s < SRCS; s++) begin
          if (src_q[s].size() > 0 && !src_hold[s]) ready_srcs.push_back(s);
        end
        if (ready_srcs.size() > 0) begin
          int pick;
          pick = ready_srcs[$urandom_range(ready_srcs.size() - 1)];
          dat_flit <= src_q[pick].pop_front();
          dat_busy = 1'b1;
        end
      end
      dat_valid <= dat_busy;
    end
  end

  // Every source that is not held has sent all it has
  function automatic bit dat_drained();
    for (int s = 0; s < SRCS; s++) begin
      if (src_q[s].size() > 0 && !src_hold[s]) return 1'b0;
    end
    return !dat_busy;
  endfunction

  function automatic bit dat_empty();
    for (int s = 0; s < SRCS; s++) begin
      if (src_q[s].size() > 0) return 1'b0;
    end
    return !dat_busy;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Protocol model: line owners, the mirror image in protocol order and the answers it predicts

  data_t exp_img[line_t];
  bit exp_psn[line_t];
  int owner[line_t];
  data_t owner_val[line_t];
  bit owner_dirty[line_t];
  int way_of[line_t];
  int ways_used[SF_SETS];
  // Data writes of each line that the protocol puts ahead of its next Fill or Fetch, and that
  // count for each read not yet issued, oldest first
  int wr_due[line_t];
  int rd_due_q[line_t][$];
  int xid_next;
  int wb_poison_pct;
  int cross_pct = 30;

  typedef struct {
    bit fill;
    bit fail;
    int xid;
    int node;
    int txn;
    line_t line;
    data_t data;
  } answer_t;
  answer_t exp_q[$];
  int answers;
  int exp_ev[64];
  int got_ev[64];
  // Shadow error events by set
  int got_ev_set[64][SF_SETS];

  function automatic data_t rand_line();
    data_t v;
    for (int w = 0; w < LINE_BITS / 32; w++) v[w*32+:32] = $urandom;
    return v;
  endfunction

  function automatic data_t exp_get(line_t line);
    return exp_img.exists(line) ? exp_img[line] : line_init(line);
  endfunction

  function automatic bit psn_get(line_t line);
    return exp_psn.exists(line) && exp_psn[line];
  endfunction

  function automatic int owner_of(line_t line);
    return owner.exists(line) ? owner[line] : -1;
  endfunction

  function automatic int way(line_t line);
    if (!way_of.exists(line)) begin
      way_of[line] = ways_used[line[SET_W-1:0]] % SF_WAYS;
      ways_used[line[SET_W-1:0]]++;
    end
    return way_of[line];
  endfunction

  task automatic rec(logic [SNP_OPC_W-1:0] opc, line_t line, int who = 0, int xid = 0,
                     int node = 0, int txn = 0, int bad = 0);
    logic [SNP_W-1:0] f;
    f = '0;
    f[SNP_OPC_LSB+:SNP_OPC_W] = opc;
    f[SNP_SRC_LSB+:NODE_W] = partner_node;
    f[SNP_TGT_LSB+:NODE_W] = own_node;
    if (opc != REC_STOP && opc != REC_HANDOVER) begin
      f[SNP_XID_LSB+:XID_W] = XID_W'(xid);
      f[SNP_ADDR_LSB+:ADDR_W] = {line, {LINE_OFS_W{1'b0}}};
      f[SNP_REC_OWNER_LSB+:NODE_W] = NODE_W'(who);
      f[SNP_REC_SET_LSB+:SET_W] = line[SET_W-1:0];
      f[SNP_REC_WAY_LSB+:WAY_W] = WAY_W'(way(line));
      f[SNP_REC_NODE_LSB+:NODE_W] = NODE_W'(node);
      f[SNP_REC_TXN_LSB+:TXN_W] = TXN_W'(txn);
    end
    home_q.push_back(f);
    home_bad_q.push_back(bad);
    if (bad == 0) rec_gen++;
  endtask

  task automatic copy(int src, logic [DAT_OPC_W-1:0] opc, line_t line, data_t data, bit hdr,
                      bit psn, int xid = 0);
    logic [DAT_W-1:0] f;
    int q;
    q = (src == HOME_SRC) ? HOME_SRC : src;
    f = '0;
    f[DAT_OPC_LSB+:DAT_OPC_W] = opc;
    f[DAT_SRC_LSB+:NODE_W] = (src == HOME_SRC) ? partner_node : NODE_W'(src);
    f[DAT_TGT_LSB+:NODE_W] = own_node;
    f[DAT_XID_LSB+:XID_W] = XID_W'(xid);
    f[DAT_ADDR_LSB+:ADDR_W] = {line, {LINE_OFS_W{1'b0}}};
    f[DAT_HDR_ONLY_LSB] = hdr;
    f[DAT_STATE_LSB+:DAT_STATE_W] = hdr ? GRANT_E : GRANT_M;
    f[DAT_MIRRORED_LSB] = (src != HOME_SRC);
    if (hdr) begin
      src_q[q].push_back(f);
    end else begin
      f[DAT_POISON_LSB] = psn;
      f[DAT_DATA_LSB+:DATA_W] = data[DATA_W-1:0];
      src_q[q].push_back(f);
      f[DAT_BEAT_LSB] = 1'b1;
      f[DAT_DATA_LSB+:DATA_W] = data[LINE_BITS-1:DATA_W];
      src_q[q].push_back(f);
    end
  endtask

  function automatic void count_write(line_t line);
    if (!wr_due.exists(line)) wr_due[line] = 0;
    wr_due[line]++;
  endfunction

  // The owner's writeback reaches the mirror as a copy, and dirty data becomes the image
  task automatic writeback(line_t line, logic [DAT_OPC_W-1:0] opc);
    int z;
    bit psn;
    z = owner_of(line);
    psn = ($urandom_range(99) < wb_poison_pct);
    copy(z, opc, line, owner_val[line], !owner_dirty[line], psn);
    if (owner_dirty[line]) begin
      exp_img[line] = owner_val[line];
      exp_psn[line] = psn;
      count_write(line);
    end
    owner[line] = -1;
  endtask

  function automatic logic [DAT_OPC_W-1:0] snoop_answer(logic [DAT_OPC_W-1:0] opc);
    return ($urandom_range(99) < cross_pct) ? DAT_VICTIM_WB : opc;
  endfunction

  // Ownership to agent r, recalling the old owner first
  task automatic op_grant(line_t line, int r, bit dirty = 1'b1);
    // An owner does not ask for its own line
    if (r == owner_of(line)) r = (r + 1) % AGENTS;
    if (owner_of(line) >= 0) begin
      rec(REC_OWNER_SNOOP, line, owner_of(line));
      writeback(line, snoop_answer(DAT_INV_WB));
    end
    rec(REC_INV, line);
    rec(REC_GRANT, line, r);
    owner[line] = r;
    owner_dirty[line] = dirty;
    owner_val[line] = dirty ? rand_line() : exp_get(line);
  endtask

  task automatic op_evict(line_t line);
    writeback(line, DAT_VICTIM_WB);
  endtask

  task automatic op_downgrade(line_t line);
    rec(REC_OWNER_SNOOP, line, owner_of(line));
    writeback(line, snoop_answer(DAT_DGD_WB));
  endtask

  task automatic op_home_write(line_t line, bit data_first = 1'b0);
    data_t v;
    int x;
    if (owner_of(line) >= 0) begin
      rec(REC_OWNER_SNOOP, line, owner_of(line));
      writeback(line, snoop_answer(DAT_INV_WB));
    end
    x = xid_next;
    xid_next = (xid_next + 1) % TRACKERS;
    v = rand_line();
    if (data_first) copy(HOME_SRC, DAT_HOME_DATA, line, v, 1'b0, 1'b0, x);
    rec(REC_HOME_WRITE, line, 0, x);
    if (!data_first) copy(HOME_SRC, DAT_HOME_DATA, line, v, 1'b0, 1'b0, x);
    exp_img[line] = v;
    exp_psn[line] = 1'b0;
    count_write(line);
  endtask

  task automatic op_read(line_t line, bit fill);
    answer_t a;
    a.fill = fill;
    a.fail = psn_get(line);
    a.xid = xid_next;
    xid_next = (xid_next + 1) % TRACKERS;
    a.node = $urandom_range(AGENTS - 1);
    a.txn = $urandom_range(255);
    a.line = line;
    a.data = exp_get(line);
    exp_q.push_back(a);
    if (a.fail) begin
      exp_ev[ERR_MIRROR_FILL_FAIL]++;
    end
    rec(fill ? REC_FILL : REC_FETCH, line, 0, a.xid, a.node, a.txn);
    rd_due_q[line].push_back(wr_due.exists(line) ? wr_due[line] : 0);
  endtask

  // Poison a mirror line in memory, as a failing memory would
  task automatic poison_line(line_t line);
    axi_img[line] = axi_get(line);
    axi_psn[line] = 1'b1;
    exp_img[line] = exp_get(line);
    exp_psn[line] = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Egress stand-in and monitors

  // Answers to different records may come in any order; each is found by its tracker id
  function automatic int answer_of(logic [XID_W-1:0] xid);
    foreach (exp_q[k]) begin
      if (XID_W'(exp_q[k].xid) === xid) return k;
    end
    return -1;
  endfunction

  int rsp_ready_pct = 80;
  int dout_ready_pct = 80;
  bit dout_mid;
  int acks;
  int ack_cycle[$];
  int ack_total[$];
  int hand_index;
  bit refuse_expected;
  int refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_ready  <= 1'b0;
      dout_ready <= 1'b0;
      dout_mid = 1'b0;
    end else begin
      rsp_ready  <= ($urandom_range(99) < rsp_ready_pct);
      dout_ready <= ($urandom_range(99) < dout_ready_pct);
    end
  end

  // Anything on the outputs during reset is an error, once the first edge has applied it
  always @(posedge clk) begin
    if (cyc > 1 && $isunknown({rsp_valid, dout_valid, err_valid, snp_ready, dat_ready, min_rd_valid,
                               min_wr_valid, init_done, promoted, arvalid, awvalid, wvalid}))
      fail("a valid, ready or status output is unknown");
    if (!rst_n && cyc > 1 && (rsp_valid || dout_valid || err_valid || min_rd_valid || min_wr_valid))
      fail("an output is valid during reset");
    if (!rst_n && cyc > 1 && (snp_ready || init_done)) fail("records taken or init done during reset");
  end

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      logic [RSP_OPC_W-1:0] opc;
      opc = rsp_flit[RSP_OPC_LSB+:RSP_OPC_W];
      if (rsp_flit[RSP_SRC_LSB+:NODE_W] !== own_node || rsp_flit[RSP_TGT_LSB+:NODE_W] !== partner_node)
        fail("RSP source or target wrong");
      if (opc == RSP_MIRROR_ACK) begin
        int c;
        c = rsp_flit[RSP_CREDITS_LSB+:SEQ_W];
        if (c < 1 || c > MIRROR_WINDOW) fail($sformatf("MirrorAck with %0d credits", c));
        acked += c;
        acks++;
        ack_cycle.push_back(cyc);
        ack_total.push_back(acked);
        if (acked > rec_taken) fail("more credits than records taken");
        if (refuse_expected && refused == 0 && hand_index > 0 && acked >= hand_index)
          fail("MirrorAck counts the Handover that should be refused");
      end else if (opc == RSP_HANDOVER_REFUSED) begin
        int c;
        c = rsp_flit[RSP_CREDITS_LSB+:SEQ_W];
        refused++;
        if (!refuse_expected) fail("HandoverRefused without a refusal due");
        if (refused > 1) fail("a second HandoverRefused");
        acked += c;
        if (acked != hand_index)
          fail($sformatf("HandoverRefused brings the credits to %0d, Handover is record %0d", acked, hand_index));
      end else if (opc == RSP_FILL_FAIL) begin
        answer_t a;
        int k;
        k = answer_of(rsp_flit[RSP_XID_LSB+:XID_W]);
        if (k < 0) begin
          fail("FillFail without a Fill or Fetch");
        end else begin
          a = exp_q[k];
          exp_q.delete(k);
          answers++;
          if (!a.fail) fail($sformatf("FillFail for line %h whose mirror copy is good", a.line));
          if (rsp_flit[RSP_XID_LSB+:XID_W] !== XID_W'(a.xid)) fail("FillFail XID wrong");
          if (rsp_flit[RSP_ADDR_LSB+:ADDR_W] !== {a.line, 6'd0}) fail("FillFail address wrong");
        end
      end else begin
        fail($sformatf("unexpected RSP opcode %0d", opc));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dout_valid && dout_ready) begin
      answer_t a;
      bit beat;
      int k;
      beat = dout_flit[DAT_BEAT_LSB];
      if (beat !== dout_mid) fail("DAT out beats out of order");
      k = answer_of(dout_flit[DAT_XID_LSB+:XID_W]);
      if (k < 0) begin
        fail("FillData or RecoveryData without a record");
      end else begin
        a = exp_q[k];
        if (a.fail) fail($sformatf("data sent for line %h whose mirror copy is poisoned", a.line));
        if (dout_flit[DAT_OPC_LSB+:DAT_OPC_W] !== (a.fill ? DAT_FILL_DATA : DAT_RECOVERY_DATA))
          fail("DAT out opcode wrong");
        if (dout_flit[DAT_SRC_LSB+:NODE_W] !== own_node) fail("DAT out source wrong");
        if (dout_flit[DAT_TGT_LSB+:NODE_W] !== (a.fill ? NODE_W'(a.node) : partner_node))
          fail("DAT out target wrong");
        if (dout_flit[DAT_XID_LSB+:XID_W] !== XID_W'(a.xid)) fail("DAT out XID wrong");
        if (dout_flit[DAT_ADDR_LSB+:ADDR_W] !== {a.line, 6'd0}) fail("DAT out address wrong");
        if (a.fill && (dout_flit[DAT_TXN_LSB+:TXN_W] !== TXN_W'(a.txn) ||
            dout_flit[DAT_STATE_LSB+:DAT_STATE_W] !== GRANT_S || dout_flit[DAT_MIRRORED_LSB] !== 1'b1))
          fail("FillData fields wrong");
        if ({dout_flit[DAT_POISON_LSB], dout_flit[DAT_HDR_ONLY_LSB]} !== 2'b00) fail("DAT out flags wrong");
        if (dout_flit[DAT_DATA_LSB+:DATA_W] !== a.data[beat*DATA_W+:DATA_W])
          fail($sformatf("stale data for line %h beat %0d", a.line, beat));
        if (beat) begin
          exp_q.delete(k);
          answers++;
        end
      end
      dout_mid = !beat;
    end
  end

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      int code;
      code = err_event[ERR_EVENT_W-1-:ERR_CODE_W];
      got_ev[code]++;
      got_ev_set[code][err_event[ERR_EVENT_W-ERR_CODE_W-ADDR_W+LINE_OFS_W+:SET_W]]++;
      $display("[%0d] event %0d line %h node %0d id %0d", cyc, code,
               err_event[ERR_EVENT_W-ERR_CODE_W-1-:ADDR_W], err_event[ERR_ID_W+:NODE_W],
               err_event[ERR_ID_W-1:0]);
    end
  end

  // Port trace with +trace
  bit trace;
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (snp_valid && snp_ready)
        $display("[%0d] record opc %0d seq %0d line %h owner %0d way %0d", cyc, snp_flit[SNP_OPC_LSB+:SNP_OPC_W],
                 snp_flit[SNP_SEQ_LSB+:SEQ_W], snp_flit[SNP_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W],
                 snp_flit[SNP_REC_OWNER_LSB+:NODE_W], snp_flit[SNP_REC_WAY_LSB+:WAY_W]);
      if (dat_valid && dat_ready)
        $display("[%0d] copy opc %0d from %0d line %h beat %0d hdr %0d", cyc, dat_flit[DAT_OPC_LSB+:DAT_OPC_W],
                 dat_flit[DAT_SRC_LSB+:NODE_W], dat_flit[DAT_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W],
                 dat_flit[DAT_BEAT_LSB], dat_flit[DAT_HDR_ONLY_LSB]);
      if (rsp_valid && rsp_ready)
        $display("[%0d] rsp opc %0d credits %0d", cyc, rsp_flit[RSP_OPC_LSB+:RSP_OPC_W],
                 rsp_flit[RSP_CREDITS_LSB+:SEQ_W]);
      if (min_wr_valid && mem_wr_ready) $display("[%0d] write line %h", cyc, min_wr_line);
      if (min_rd_valid && mem_rd_ready) $display("[%0d] read line %h", cyc, min_rd_line);
      if (rd_done) $display("[%0d] read done", cyc);
      if (wr_done) $display("[%0d] write done", cyc);
      if (dout_valid && dout_ready) $display("[%0d] answer xid %0d beat %0d", cyc, dout_flit[DAT_XID_LSB+:XID_W],
                                             dout_flit[DAT_BEAT_LSB]);
    end
  end

  // Pool use, DAT in back-pressure and mirror reads open at once
  int pool_peak;
  int dat_stall_cycles;
  int read_peak;
  always @(posedge clk) begin
    if (rst_n) begin
      if (MIN_DESC - int'(u_min.u_pool.free_count_q) > pool_peak)
        pool_peak = MIN_DESC - int'(u_min.u_pool.free_count_q);
      if (dat_valid && !dat_ready) dat_stall_cycles++;
    end
  end

  // Reads and writes open between the receiver and the memory master
  int rd_open;
  int wr_open;
  int wr_accepted[line_t];
  int rd_issued[line_t];
  bit order_check;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open = 0;
      wr_open = 0;
      wr_accepted.delete();
      rd_issued.delete();
      rd_due_q.delete();
    end else begin
      if (min_wr_valid && mem_wr_ready) begin
        wr_open++;
        if (!wr_accepted.exists(min_wr_line)) wr_accepted[min_wr_line] = 0;
        wr_accepted[min_wr_line]++;
      end
      if (wr_done) wr_open--;
      if (min_rd_valid && mem_rd_ready) begin
        line_t line;
        line = min_rd_line;
        rd_open++;
        if (!rd_issued.exists(line)) rd_issued[line] = 0;
        rd_issued[line]++;
        if (order_check) begin
          if (!rd_due_q.exists(line) || rd_due_q[line].size() == 0) begin
            fail($sformatf("mirror read of line %h without a Fill or Fetch", line));
          end else begin
            int due;
            int done;
            due = rd_due_q[line].pop_front();
            done = wr_accepted.exists(line) ? wr_accepted[line] : 0;
            if (done < due)
              fail($sformatf("read of line %h issued with %0d of its %0d earlier writes not accepted",
                             line, due - done, due));
          end
        end
      end
      if (rd_done) rd_open--;
      if (rd_open > read_peak) read_peak = rd_open;
      if (rd_open > MIN_READS) fail($sformatf("%0d mirror reads open", rd_open));
      if (rd_open < 0 || wr_open < 0) fail("a memory completion without a request");
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test helpers

  task automatic step(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  function automatic int held_count();
    return $countones(u_min.u_pool.held_q | u_min.u_pool.fill_q);
  endfunction

  function automatic bit settled();
    return home_q.size() == 0 && !snp_busy && dat_empty() && acked == rec_taken &&
        exp_q.size() == 0 && axi_idle() && rd_open == 0 && wr_open == 0 && !min_rd_valid &&
        !min_wr_valid && !rsp_valid;
  endfunction

  // Settled for 16 cycles in a row, because a write can leave the receiver a few cycles after
  // the record that took its copy has retired
  task automatic quiesce(int limit = 200000);
    int start;
    int calm;
    start = cyc;
    calm = 0;
    while (calm < 16 && !failed) begin
      step();
      calm = settled() ? calm + 1 : 0;
      if (cyc - start > limit) begin
        fail($sformatf("watchdog: not settled after %0d cycles (records %0d of %0d acked, %0d answers due, %0d held)",
                       limit, acked, rec_gen, exp_q.size(), held_count()));
      end
    end
    step(20);
  endtask

  // Wait until the home has room for n more records
  task automatic home_room(int n);
    int start;
    start = cyc;
    while (rec_gen - acked + n > HOME_AHEAD && !failed) begin
      step();
      // Stalls end after a while, as a fabric's do
      if (cyc - start == 300) begin
        rec_hold = 1'b0;
        for (int s = 0; s < SRCS; s++) src_hold[s] = 1'b0;
      end
      if (cyc - start > 100000) fail("watchdog: home queue never drains");
    end
  endtask

  task automatic wait_acked(int n, int limit = 100000);
    int start;
    start = cyc;
    while (acked < n && !failed) begin
      step();
      if (cyc - start > limit) fail($sformatf("watchdog: %0d of %0d records acknowledged", acked, n));
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    step(5);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic check_image();
    foreach (exp_img[line]) begin
      if (axi_get(line) !== exp_img[line]) begin
        fail($sformatf("mirror image of line %h differs: %h, expected %h", line, axi_get(line),
                       exp_img[line]));
        return;
      end
      if ((axi_psn.exists(line) && axi_psn[line]) !== psn_get(line)) begin
        fail($sformatf("mirror poison of line %h differs", line));
        return;
      end
    end
  endtask

  // Random traffic on a few lines by a few agents, with the stream and the copies lagging
  task automatic random_traffic(int count, int lines, int agents, line_t base);
    for (int n = 0; n < count && !failed; n++) begin
      line_t line;
      int pick;
      home_room(4);
      // Lines spread over eight sets, so several tags share each set
      pick = (n * 7 + $urandom_range(lines - 1)) % lines;
      line = base + line_t'(pick % 8) + line_t'(pick / 8) * SF_SETS;
      pick = $urandom_range(99);
      if (owner_of(line) >= 0) begin
        if (pick < 35) op_grant(line, $urandom_range(agents - 1), $urandom_range(3) != 0);
        else if (pick < 60) op_evict(line);
        else if (pick < 80) op_downgrade(line);
        else op_home_write(line, $urandom_range(1));
      end else begin
        if (pick < 45) op_grant(line, $urandom_range(agents - 1), $urandom_range(3) != 0);
        else if (pick < 65) op_read(line, 1'b1);
        else if (pick < 80) op_read(line, 1'b0);
        else op_home_write(line, $urandom_range(1));
      end
      // Stalls of the stream or of one agent's copies
      if ($urandom_range(99) < 4) rec_hold = !rec_hold;
      if ($urandom_range(99) < 4) begin
        int a;
        a = $urandom_range(agents - 1);
        src_hold[a] = !src_hold[a];
      end
      if ($urandom_range(99) < 30) step($urandom_range(20));
    end
    rec_hold = 1'b0;
    for (int s = 0; s < SRCS; s++) src_hold[s] = 1'b0;
    // Owners give their lines back so that the image is final
    foreach (owner[line]) begin
      if (owner[line] >= 0) op_evict(line);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests

  line_t line_a = 46'h0000_1234_0005;
  line_t line_b = 46'h0000_1234_0009;
  line_t line_c = 46'h0000_5678_0011;

  task automatic t_records_credits();
    // Many records, the RSP port often blocked so that MirrorAcks batch
    rsp_ready_pct = 30;
    for (int n = 0; n < 300 && !failed; n++) begin
      line_t line;
      home_room(3);
      line = line_a + line_t'(n % 40);
      if (owner_of(line) >= 0 && $urandom_range(1)) op_evict(line);
      else op_grant(line, n % 8, 1'b1);
    end
    foreach (owner[line]) if (owner[line] >= 0) op_evict(line);
    quiesce();
    if (acks >= rec_gen) fail($sformatf("%0d MirrorAcks for %0d records: none batched", acks, rec_gen));
  endtask

  task automatic t_worked_timeline();
    // Three agents take the line in turn while the stream is held, so their three writebacks
    // wait in three source lists; the last owner's victim must be the final image
    int acked_then;
    cross_pct = 0;
    acked_then = acked;
    rec_hold = 1'b1;
    op_grant(line_a, 3);
    op_grant(line_a, 7);
    op_grant(line_a, 12);
    op_evict(line_a);
    while (!dat_empty() && !failed) step();
    step(50);
    if (held_count() != 3) fail($sformatf("%0d copies held, expected three", held_count()));
    begin
      int held_srcs[int];
      for (int i = 0; i < MIN_DESC; i++) begin
        if (u_min.u_pool.held_q[i]) held_srcs[int'(u_min.u_pool.src_q[i])] = 1;
      end
      if (held_srcs.num() != 3) fail("the three writebacks are not in three source lists");
    end
    if (acked != acked_then) fail("records acknowledged while the stream was held");
    rec_hold = 1'b0;
    quiesce();
    op_read(line_a, 1'b1);
    quiesce();
  endtask

  task automatic t_victim_before_grant();
    // The victim arrives before the Grant that names its sender, and waits for it
    rec_hold = 1'b1;
    op_grant(line_a, 5);
    op_evict(line_a);
    while (!dat_empty() && !failed) step();
    step(40);
    if (held_count() != 1) fail("victim not held before its Grant");
    if (axi_get(line_a) === exp_get(line_a)) fail("victim written before its Grant");
    rec_hold = 1'b0;
    quiesce();
    // A victim of a line granted long ago is written at once, with no record after it
    op_grant(line_b, 6);
    quiesce();
    op_evict(line_b);
    while (!dat_empty() && !failed) step();
    step(200);
    if (axi_get(line_b) !== exp_get(line_b)) fail("victim of an owned line not written at once");
    op_read(line_a, 1'b1);
    op_read(line_b, 1'b0);
    quiesce();
  endtask

  task automatic t_victim_crosses_osnp();
    // The owner's victim crosses the home's snoop. First the copy is late, so the OwnerSnoop
    // takes it; then the copy is early, is written at once, and the OwnerSnoop retires at once.
    cross_pct = 100;
    op_grant(line_a, 4);
    quiesce();
    src_hold[4] = 1'b1;
    op_grant(line_a, 9);
    step(300);
    if (acked >= rec_gen - 2) fail("OwnerSnoop retired without the victim");
    src_hold[4] = 1'b0;
    quiesce();
    rec_hold = 1'b1;
    op_grant(line_a, 11);
    while (!dat_empty() && !failed) step();
    step(100);
    if (axi_get(line_a) !== exp_get(line_a)) fail("victim of the named owner not written at once");
    rec_hold = 1'b0;
    quiesce();
    cross_pct = 0;
    op_grant(line_a, 2);
    op_read(line_b, 1'b1);
    op_evict(line_a);
    op_read(line_a, 1'b1);
    quiesce();
  endtask

  task automatic t_rule3_reads();
    // Victims still in the fabric when a Fill, a Fetch and a HomeWrite of their lines arrive
    op_grant(line_a, 1);
    op_grant(line_b, 2);
    op_grant(line_c, 3);
    quiesce();
    src_hold[1] = 1'b1;
    src_hold[2] = 1'b1;
    src_hold[3] = 1'b1;
    op_evict(line_a);
    op_evict(line_b);
    op_evict(line_c);
    op_read(line_a, 1'b1);
    op_read(line_b, 1'b0);
    op_home_write(line_c);
    step(400);
    if (answers != 0) fail("a Fill or Fetch answered before the victim of its line");
    if (acked != rec_taken - 3 && acked != rec_taken - 4)
      fail($sformatf("records retired past the waiting Fill: %0d of %0d", acked, rec_taken));
    src_hold[1] = 1'b0;
    step(200);
    if (answers != 1) fail("Fill not answered once its victim arrived");
    src_hold[2] = 1'b0;
    src_hold[3] = 1'b0;
    quiesce();
  endtask

  task automatic t_fill_poison();
    poison_line(line_b);
    op_read(line_a, 1'b1);
    op_read(line_b, 1'b1);
    op_grant(line_c, 6);
    op_evict(line_c);
    op_read(line_c, 1'b1);
    quiesce();
  endtask

  task automatic t_fetch_poison();
    poison_line(line_b);
    op_read(line_a, 1'b0);
    op_read(line_b, 1'b0);
    // A good victim write clears the poison, so the next Fetch gets the data
    op_grant(line_b, 6);
    op_evict(line_b);
    op_read(line_b, 1'b0);
    quiesce();
  endtask

  task automatic t_home_write();
    // HomeData first, while the record is held
    rec_hold = 1'b1;
    op_home_write(line_a, 1'b1);
    while (!dat_empty() && !failed) step();
    step(20);
    rec_hold = 1'b0;
    quiesce();
    // HomeData after the record, which waits for it
    src_hold[HOME_SRC] = 1'b1;
    op_home_write(line_b, 1'b0);
    step(200);
    if (acked == rec_taken) fail("HomeWrite retired without its HomeData");
    src_hold[HOME_SRC] = 1'b0;
    quiesce();
    // Owned line: OwnerSnoop and the owner's data, then the home's write
    op_grant(line_c, 8);
    op_home_write(line_c, 1'b0);
    op_read(line_a, 1'b1);
    op_read(line_b, 1'b1);
    op_read(line_c, 1'b1);
    quiesce();
  endtask

  // Wait until the mirror has taken every record queued so far
  task automatic wait_taken(int limit = 20000);
    int start;
    start = cyc;
    while ((home_q.size() > 0 || snp_busy) && !failed) begin
      step();
      if (cyc - start > limit) fail("watchdog: records not taken");
    end
  endtask

  // Hold the stream, send HomeData, wait lag cycles with the data at the mirror, then release
  task automatic home_data_ahead(line_t line, int lag);
    rec_hold = 1'b1;
    op_home_write(line, 1'b1);
    while (!dat_empty() && !failed) step();
    step(lag);
    if (held_count() == 0) fail($sformatf("HomeData of line %h dropped before its record", line));
    if (axi_img.exists(line) && axi_img[line] === exp_get(line))
      fail($sformatf("HomeData of line %h written before its record", line));
    rec_hold = 1'b0;
  endtask

  task automatic t_home_data_early();
    // Turn-on: the first HomeWrite is still in flight when its HomeData arrives, so the data
    // reaches the mirror before record SEQ 0 and must be kept
    home_data_ahead(line_a, 300);
    quiesce();
    if (axi_get(line_a) !== exp_get(line_a)) fail("HomeData that came before SEQ 0 not written");
    // Mid-stream: HomeData 300 cycles ahead of its record, with other records and copies between
    op_grant(line_b, 3);
    op_grant(line_b + 1, 4);
    quiesce();
    rec_hold = 1'b1;
    op_evict(line_b);
    op_grant(line_c, 7);
    op_home_write(line_a, 1'b1);
    op_grant(line_b + 1, 9);
    op_evict(line_c);
    op_home_write(line_c + 2, 1'b1);
    op_evict(line_b + 1);
    while (!dat_empty() && !failed) step();
    step(300);
    rec_hold = 1'b0;
    quiesce();
    // After Stop the next period starts with HomeData ahead of SEQ 0 again
    rec(REC_STOP, line_a);
    wait_acked(rec_gen);
    step(SF_SETS + 20);
    home_data_ahead(line_c + 3, 300);
    op_grant(line_c + 4, 2);
    quiesce();
    op_evict(line_c + 4);
    op_read(line_c + 3, 1'b1);
    op_read(line_a, 1'b0);
    quiesce();
  endtask

  task automatic t_bad_seq();
    // Records with a wrong sequence number are logged and dropped and earn no credit
    for (int n = 0; n < 40 && !failed; n++) begin
      home_room(3);
      if (n % 9 == 4) begin
        rec(REC_INV, line_c, 0, 0, 0, 0, 1);
        exp_ev[ERR_SNP_UNEXPECTED]++;
      end
      op_grant(line_a + line_t'(n % 5), n % 4);
    end
    foreach (owner[line]) if (owner[line] >= 0) op_evict(line);
    quiesce();
  endtask

  task automatic t_unmatched_copy();
    logic [DAT_W-1:0] f;
    // A victim that no record will ever match is dropped once 48 records have retired
    copy(20, DAT_VICTIM_WB, line_c, rand_line(), 1'b0, 1'b0);
    exp_ev[ERR_DAT_UNEXPECTED]++;
    // A second beat with no first is dropped at once
    f = '0;
    f[DAT_OPC_LSB+:DAT_OPC_W] = DAT_VICTIM_WB;
    f[DAT_SRC_LSB+:NODE_W] = 21;
    f[DAT_TGT_LSB+:NODE_W] = own_node;
    f[DAT_ADDR_LSB+:ADDR_W] = {line_c, 6'd0};
    f[DAT_BEAT_LSB] = 1'b1;
    src_q[21].push_back(f);
    exp_ev[ERR_DAT_UNEXPECTED]++;
    while (!dat_empty() && !failed) step();
    step(50);
    if (held_count() != 1) fail("unmatched victim not held");
    for (int n = 0; n < 30 && !failed; n++) begin
      home_room(3);
      op_grant(line_a + line_t'(n % 3), n % 4);
    end
    foreach (owner[line]) if (owner[line] >= 0) op_evict(line);
    quiesce();
    if (held_count() != 0) fail("unmatched victim still held after 48 records");
    if (axi_img.exists(line_c)) fail("unmatched victim was written");
  endtask

  task automatic t_stop_late();
    int answers_then;
    // Agent 9 owns line a when Stop comes; an unmatched copy is held
    op_grant(line_a, 9);
    quiesce();
    copy(14, DAT_VICTIM_WB, line_c, rand_line(), 1'b0, 1'b0);
    while (!dat_empty() && !failed) step();
    step(20);
    rec(REC_STOP, line_a);
    exp_ev[ERR_DAT_UNEXPECTED]++;
    wait_acked(rec_gen);
    step(5);
    // Late copies after Stop are dropped without an event
    copy(9, DAT_VICTIM_WB, line_a, rand_line(), 1'b0, 1'b0);
    copy(3, DAT_INV_WB, line_b, rand_line(), 1'b0, 1'b0);
    owner[line_a] = -1;
    while (!dat_empty() && !failed) step();
    step(SF_SETS + 20);
    if (held_count() != 0) fail("copies held after Stop");
    if (axi_img.exists(line_a) || axi_img.exists(line_c)) fail("a copy after Stop was written");
    // The next turn-on starts at SEQ 0 and the walk has cleared the entry naming agent 9
    answers_then = answers;
    op_read(line_a, 1'b1);
    quiesce();
    if (answers != answers_then + 1) fail("Fill after Stop not answered");
  endtask

  task automatic t_stop_during_read();
    // Stop waits behind a slow Fill; a victim whose entry names its sender arrives meanwhile and
    // is still written, and the walk after Stop clears the shadow directory
    op_grant(line_a, 9);
    quiesce();
    rd_lat_min = 300;
    rd_lat_max = 300;
    op_read(line_b, 1'b1);
    rec(REC_STOP, line_a);
    step(60);
    if (acked == rec_gen) fail("Stop retired before the Fill ahead of it");
    op_evict(line_a);
    wait_acked(rec_gen);
    quiesce();
    rd_lat_min = 20;
    rd_lat_max = 40;
    // Copies of the next turn-on follow its first records (see turn_on_race)
    op_grant(line_b, 4);
    wait_acked(rec_gen);
    op_read(line_a, 1'b1);
    op_evict(line_b);
    op_read(line_b, 1'b0);
    quiesce();
  endtask

  task automatic t_memory_starved();
    // Slow memory while copies stream in: the data pool must keep taking DAT in
    rd_lat_min = 150;
    rd_lat_max = 400;
    b_lat = 150;
    aw_pct = 20;
    w_pct = 30;
    cross_pct = 30;
    wb_poison_pct = 2;
    random_traffic(400, 24, 12, line_a);
    quiesce(400000);
    // Then a burst of victims of lines granted earlier, all written at once: the writes back
    // up into the pool, DAT in waits for lines and Fills still get theirs
    for (int n = 0; n < 120 && !failed; n++) begin
      home_room(3);
      op_grant(line_c + line_t'(n), n % 30);
    end
    quiesce(400000);
    for (int n = 0; n < 120; n++) begin
      op_evict(line_c + line_t'(n));
      if (n % 20 == 0) op_read(line_c + line_t'(n), 1'b1);
    end
    quiesce(400000);
    if (pool_peak < MIN_DESC - 2) fail($sformatf("the pool peaked at %0d lines", pool_peak));
    if (dat_stall_cycles == 0) fail("DAT in never waited for the pool");
  endtask

  task automatic t_reset_mid();
    int start;
    int took;
    random_traffic(150, 16, 8, line_a);
    step($urandom_range(200));
    @(negedge clk);
    rst_n = 1'b0;
    step(3);
    // Channels and the model start again; memory keeps what was written
    home_q.delete();
    home_bad_q.delete();
    for (int s = 0; s < SRCS; s++) src_q[s].delete();
    exp_q.delete();
    owner.delete();
    exp_img.delete();
    exp_psn.delete();
    foreach (axi_img[line]) begin
      exp_img[line] = axi_img[line];
      exp_psn[line] = axi_psn[line];
    end
    for (int c = 0; c < 64; c++) begin
      exp_ev[c] = got_ev[c];
    end
    seq_next = 0;
    rec_gen = 0;
    rec_taken = 0;
    acked = 0;
    rec_gap_pct = 0;
    step(2);
    rec(REC_INV, line_b);
    rec(REC_GRANT, line_b, 3);
    owner[line_b] = 3;
    owner_dirty[line_b] = 1'b1;
    owner_val[line_b] = rand_line();
    @(negedge clk);
    rst_n = 1'b1;
    start = cyc;
    took = -1;
    while (took < 0 && !failed) begin
      @(posedge clk);
      if (snp_valid && snp_ready) took = cyc;
      if (snp_ready && !init_done) fail("record taken during the walk");
      // The record waiting since reset goes in the first cycle after the walk
      if (init_done && snp_valid && !snp_ready) fail("record not taken in the first cycle after the walk");
      if (cyc - start > 4 * SF_SETS) fail("record not taken after the walk");
    end
    if (took - start > SF_SETS + 4) fail($sformatf("first record taken %0d cycles after reset", took - start));
    rec_gap_pct = 20;
    random_traffic(150, 16, 8, line_a);
    quiesce();
  endtask

  task automatic t_way_reuse();
    // Agent 4's victim of line a is in the fabric when line b takes its set and way
    line_b = line_a + (line_t'(1) << SET_W);
    way_of[line_b] = way(line_a);
    op_grant(line_a, 4);
    quiesce();
    src_hold[4] = 1'b1;
    op_evict(line_a);
    op_grant(line_b, 6);
    op_read(line_a, 1'b1);
    step(300);
    if (acked != rec_taken - 2 && acked != rec_taken - 3)
      fail("the Inv of the new line retired before the old owner's victim");
    src_hold[4] = 1'b0;
    quiesce();
    op_evict(line_b);
    op_read(line_b, 1'b0);
    quiesce();
  endtask

  // Handover as the last record of the home, and the promotion it brings

  task automatic send_handover();
    rec(REC_HANDOVER, line_a);
    hand_index = rec_gen;
  endtask

  // Handover must not retire within hold cycles, and promotion waits for it
  task automatic handover_held(int hold, string why);
    int start;
    start = cyc;
    while (cyc - start < hold && !failed) begin
      step();
      if (acked >= hand_index) fail($sformatf("Handover retired while %s", why));
      if (promoted) fail($sformatf("promoted while %s", why));
    end
  endtask

  // Once Handover retires the mirror is promoted, with no memory access left open
  task automatic handover_done(int limit = 100000);
    int start;
    start = cyc;
    while (!promoted && !failed) begin
      step();
      if (acked >= hand_index && !promoted) fail("Handover retired without promotion");
      if (cyc - start > limit) fail("watchdog: Handover never retired");
    end
    if (!axi_idle()) fail("promoted with memory accesses open");
    if (exp_q.size() != 0) fail("promoted with a Fill or Fetch unanswered");
    wait_acked(hand_index);
  endtask

  task automatic t_handover();
    // Agent 7's victim of an owned line is still in the fabric when Handover arrives
    op_grant(line_c, 7);
    quiesce();
    src_hold[7] = 1'b1;
    op_evict(line_c);
    for (int n = 0; n < 12; n++) begin
      op_grant(line_a + line_t'(n), n % 5);
      op_evict(line_a + line_t'(n));
    end
    send_handover();
    wait_acked(hand_index - 1);
    handover_held(400, "a shadow entry waits for its victim");
    src_hold[7] = 1'b0;
    handover_done();
    if (axi_get(line_c) !== exp_get(line_c)) fail("the awaited victim was not written before promotion");
  endtask

  task automatic t_handover_write();
    // The last victims are written with a slow write response, and Handover waits for every B
    op_grant(line_a, 3);
    op_grant(line_b, 4);
    quiesce();
    b_lat = 400;
    op_evict(line_a);
    op_evict(line_b);
    while (!dat_empty() && !failed) step();
    send_handover();
    wait_taken();
    step(20);
    if (wr_open == 0) fail("no memory write open at Handover");
    handover_held(300, "a memory write is open");
    handover_done();
  endtask

  task automatic t_handover_order();
    // A slow Fill and a HomeWrite whose HomeData is held come before Handover
    op_grant(line_c, 5);
    op_evict(line_c);
    quiesce();
    rd_lat_min = 400;
    rd_lat_max = 400;
    op_read(line_c, 1'b1);
    src_hold[HOME_SRC] = 1'b1;
    op_home_write(line_b);
    send_handover();
    wait_taken();
    handover_held(300, "earlier records are not applied");
    if (answers != 0) fail("Fill answered before its read returned");
    src_hold[HOME_SRC] = 1'b0;
    handover_done();
    if (answers != 1) fail("promoted before the Fill was answered");
    if (axi_get(line_b) !== exp_get(line_b)) fail("promoted before the HomeData was written");
  endtask

  task automatic t_promoted_late();
    int acked_then;
    int index;
    // Records and copies that come after promotion are dropped, records with an event
    op_grant(line_a, 2);
    op_evict(line_a);
    send_handover();
    handover_done();
    quiesce();
    acked_then = acked;
    rec(REC_INV, line_b, 0, 0, 0, 0, 2);
    rec(REC_GRANT, line_b, 6, 0, 0, 0, 2);
    rec(REC_FILL, line_a, 0, 3, 4, 5, 2);
    exp_ev[ERR_SNP_UNEXPECTED] += 3;
    // A copy is dropped as after Stop, and HomeData with one event
    copy(6, DAT_VICTIM_WB, line_b, rand_line(), 1'b0, 1'b0);
    copy(HOME_SRC, DAT_HOME_DATA, line_c, rand_line(), 1'b0, 1'b0, 9);
    exp_ev[ERR_DAT_UNEXPECTED]++;
    wait_taken();
    while (!dat_empty() && !failed) step();
    step(200);
    if (acked != acked_then || rsp_valid) fail("a record after promotion was acknowledged");
    if (held_count() != 0) fail("a copy after promotion was kept");
    if (axi_img.exists(line_b) || axi_img.exists(line_c)) fail("a copy after promotion was written");
    if (!promoted) fail("promotion did not hold");
    index = rec_gen;
    if (index != hand_index) fail("record count moved after promotion");
  endtask

  task automatic t_promoted_reset();
    // Reset ends the promotion, and the mirror takes records from SEQ 0 again
    op_grant(line_a, 2);
    op_evict(line_a);
    send_handover();
    handover_done();
    quiesce();
    @(negedge clk);
    rst_n = 1'b0;
    step(3);
    if (promoted) fail("promotion survived reset");
    seq_next = 0;
    rec_gen = 0;
    rec_taken = 0;
    acked = 0;
    @(negedge clk);
    rst_n = 1'b1;
    step(2);
    if (promoted) fail("promoted after reset");
    rec(REC_OWNER_SNOOP, line_t'(46'h3f_0000_0000), 0);
    wait_acked(1, 4 * SF_SETS);
    random_traffic(120, 16, 8, line_b);
    quiesce();
    if (promoted) fail("promoted without Handover");
    op_read(line_b, 1'b1);
    quiesce();
  endtask

  // A shadow row holds the entries' code words, then one owned bit per way and their parity.
  // The width is read inside a function, because Verilator sizes the RAM wrapper wrongly when a
  // parameter of the bench refers to it.
  function automatic int owned_lsb();
    return $bits(u_min.u_shadow.u_ram.mem[0]) - SF_WAYS - 1;
  endfunction

  // Flip bits of one entry's code word in the RAM model, as a failing cell would
  task automatic flip_entry(line_t line, int way_index, int bit_a, int bit_b = -1);
    int set;
    int code_w;
    set = line[SET_W-1:0];
    code_w = owned_lsb() / SF_WAYS;
    u_min.u_shadow.u_ram.mem[set][way_index*code_w+bit_a] =
        !u_min.u_shadow.u_ram.mem[set][way_index*code_w+bit_a];
    if (bit_b >= 0)
      u_min.u_shadow.u_ram.mem[set][way_index*code_w+bit_b] =
          !u_min.u_shadow.u_ram.mem[set][way_index*code_w+bit_b];
  endtask

  // Flip the owned bit of a way, or with SF_WAYS the parity bit, of a line's shadow row
  task automatic flip_owned(line_t line, int bit_index);
    int set;
    set = line[SET_W-1:0];
    u_min.u_shadow.u_ram.mem[set][owned_lsb()+bit_index] =
        !u_min.u_shadow.u_ram.mem[set][owned_lsb()+bit_index];
  endtask

  // The owned bits' field on top of the row: their check bits if the row has them, one bit per
  // way, and the parity bit
  function automatic int owned_field_lsb();
    return (owned_lsb() / SF_WAYS) * SF_WAYS;
  endfunction

  function automatic int owned_field_w();
    return $bits(u_min.u_shadow.u_ram.mem[0]) - owned_field_lsb();
  endfunction

  function automatic logic [31:0] owned_field(line_t line);
    logic [31:0] field;
    for (int b = 0; b < 32; b++)
      field[b] = (b < owned_field_w()) ? u_min.u_shadow.u_ram.mem[line[SET_W-1:0]][owned_field_lsb()+b] : 1'b0;
    return field;
  endfunction

  task automatic flip_field(line_t line, int bit_index);
    int set;
    set = line[SET_W-1:0];
    u_min.u_shadow.u_ram.mem[set][owned_field_lsb()+bit_index] =
        !u_min.u_shadow.u_ram.mem[set][owned_field_lsb()+bit_index];
  endtask

  function automatic logic [SF_WAYS:0] owned_bits(line_t line);
    return u_min.u_shadow.u_ram.mem[line[SET_W-1:0]][owned_lsb()+:SF_WAYS+1];
  endfunction

  // A Fill or Fetch the mirror must fail, because the shadow set of its line is lost
  task automatic op_read_lost(line_t line, bit fill);
    int fails;
    fails = exp_ev[ERR_MIRROR_FILL_FAIL];
    op_read(line, fill);
    exp_q[exp_q.size()-1].fail = 1'b1;
    exp_ev[ERR_MIRROR_FILL_FAIL] = fails + 1;
  endtask

  task automatic t_shadow_ecc();
    line_t same_set;
    data_t stale;
    // A single flipped bit in an owned entry and in an invalid one of the same row is corrected
    // on read and logged once, so the Fill still waits for the owner's victim
    op_grant(line_a, 5);
    quiesce();
    flip_entry(line_a, way(line_a), 9);
    flip_entry(line_a, 5, 2);
    exp_ev[ERR_SF_CORRECTED]++;
    src_hold[5] = 1'b1;
    op_evict(line_a);
    op_read(line_a, 1'b1);
    step(300);
    if (answers != 0) fail("Fill answered before the victim named by a corrected entry");
    src_hold[5] = 1'b0;
    quiesce();
    op_grant(line_a, 6);
    op_evict(line_a);
    op_read(line_a, 1'b0);
    quiesce();

    // Two flipped bits in the entry that names agent 7 as owner of line b: the set is lost, so the
    // owner's victim is not written, reads of any line of the set fail, and the rest goes on
    same_set = line_b + line_t'(SF_SETS);
    op_grant(line_b, 7);
    op_grant(line_c, 8);
    quiesce();
    flip_entry(line_b, way(line_b), 3, 11);
    exp_ev[ERR_SF_UNCORRECTABLE]++;
    stale = exp_get(line_b);
    op_evict(line_b);
    exp_img[line_b] = stale;
    exp_psn[line_b] = 1'b0;
    exp_ev[ERR_DAT_UNEXPECTED]++;
    while (!dat_empty() && !failed) step();
    step(50);
    if (held_count() != 1) fail("victim of a lost entry not held");
    op_read_lost(line_b, 1'b1);
    op_read_lost(same_set, 1'b0);
    op_evict(line_c);
    op_read(line_c, 1'b1);
    quiesce();
    // The held victim matches no record and is dropped after 48 more
    for (int n = 0; n < 30 && !failed; n++) begin
      home_room(3);
      op_grant(line_a + line_t'(n % 3), n % 4);
    end
    foreach (owner[line]) if (owner[line] >= 0) op_evict(line);
    quiesce();
    if (held_count() != 0) fail("victim of a lost entry still held");
    if (axi_get(line_b) !== stale) fail("victim of a lost entry written");
    op_read_lost(same_set, 1'b1);
    quiesce();

    // Stop clears the shadow directory, and with it the lost set
    rec(REC_STOP, line_a);
    wait_acked(rec_gen);
    step(SF_SETS + 20);
    rec(REC_INV, line_c);
    wait_acked(rec_gen);
    op_read(same_set, 1'b1);
    op_read(line_b, 1'b0);
    quiesce();
  endtask

  task automatic t_handover_lost();
    data_t stale;
    // The entry naming agent 7 as owner of line b is lost. Handover does not wait for that victim,
    // which is held and dropped with an event at promotion, but it does wait for agent 8's.
    op_grant(line_b, 7);
    op_grant(line_c, 8);
    quiesce();
    flip_entry(line_b, way(line_b), 3, 11);
    exp_ev[ERR_SF_UNCORRECTABLE]++;
    stale = exp_get(line_b);
    op_evict(line_b);
    exp_img[line_b] = stale;
    exp_psn[line_b] = 1'b0;
    exp_ev[ERR_DAT_UNEXPECTED]++;
    while (!dat_empty() && !failed) step();
    // A record of the set reads the row and finds the error
    op_read_lost(line_b + line_t'(SF_SETS), 1'b0);
    quiesce();
    if (held_count() != 1) fail("victim of a lost entry not held");
    src_hold[8] = 1'b1;
    op_evict(line_c);
    send_handover();
    wait_acked(hand_index - 1);
    handover_held(300, "agent 8's victim is still awaited");
    src_hold[8] = 1'b0;
    handover_done(2000);
    quiesce();
    if (held_count() != 0) fail("victim of a lost entry still held after promotion");
    if (axi_get(line_b) !== stale) fail("victim of a lost entry written");
  endtask

  task automatic t_handover_lost_invalid();
    // Two flipped bits in an invalid way lose a set in which no entry names an owner. Handover must
    // still wait for agent 8's victim of line c, whose entry is good.
    op_grant(line_c, 8);
    quiesce();
    flip_entry(line_b, SF_WAYS - 1, 3, 11);
    exp_ev[ERR_SF_UNCORRECTABLE]++;
    op_read_lost(line_b, 1'b0);
    quiesce();
    src_hold[8] = 1'b1;
    op_evict(line_c);
    send_handover();
    wait_acked(hand_index - 1);
    handover_held(300, "agent 8's victim is still awaited");
    src_hold[8] = 1'b0;
    handover_done(2000);
    if (axi_get(line_c) !== exp_get(line_c)) fail("promoted before agent 8's victim was written");
  endtask

  task automatic t_handover_lost_owned_bit();
    data_t stale;
    // The entry naming agent 7 as owner of line b is lost and its owned bit is flipped. The owned
    // bit is corrected, so the lost way counts as owned and Handover goes without agent 7's victim.
    op_grant(line_b, 7);
    op_grant(line_c, 8);
    quiesce();
    flip_entry(line_b, way(line_b), 3, 11);
    flip_owned(line_b, way(line_b));
    exp_ev[ERR_SF_UNCORRECTABLE]++;
    stale = exp_get(line_b);
    op_evict(line_b);
    exp_img[line_b] = stale;
    exp_psn[line_b] = 1'b0;
    exp_ev[ERR_DAT_UNEXPECTED]++;
    while (!dat_empty() && !failed) step();
    op_read_lost(line_b + line_t'(SF_SETS), 1'b0);
    quiesce();
    src_hold[8] = 1'b1;
    op_evict(line_c);
    send_handover();
    wait_acked(hand_index - 1);
    handover_held(300, "agent 8's victim is still awaited");
    src_hold[8] = 1'b0;
    handover_done(2000);
    quiesce();
    if (held_count() != 0) fail("victim of a lost entry still held after promotion");
    if (axi_get(line_b) !== stale) fail("victim of a lost entry written");
    if (axi_get(line_c) !== exp_get(line_c)) fail("promoted before agent 8's victim was written");
  endtask

  // Lose an invalid way of line c's row, so Handover must still wait for agent 8's victim
  task automatic lose_invalid_way(line_t read_line);
    exp_ev[ERR_SF_UNCORRECTABLE]++;
    flip_entry(line_c, SF_WAYS - 1, 3, 11);
    op_read_lost(read_line, 1'b0);
    quiesce();
  endtask

  task automatic handover_after_agent8();
    src_hold[8] = 1'b1;
    op_evict(line_c);
    send_handover();
    wait_acked(hand_index - 1);
    handover_held(300, "agent 8's victim is still awaited");
    src_hold[8] = 1'b0;
    handover_done(2000);
    if (axi_get(line_c) !== exp_get(line_c)) fail("promoted before agent 8's victim was written");
  endtask

  task automatic t_handover_lost_owned_field();
    // Two flipped bits in an invalid way of line c's row, one of them at the owned field's index. The
    // bad entry reads as empty and its owned bit stays clear, so Handover must still wait for agent
    // 8's victim of line c when the row is written again.
    op_grant(line_c, 8);
    quiesce();
    exp_ev[ERR_SF_UNCORRECTABLE]++;
    flip_entry(line_c, SF_WAYS - 1, SHD_OWNED_BIT, 11);
    op_read_lost(line_c + line_t'(SF_SETS), 1'b0);
    quiesce();
    handover_after_agent8();
  endtask

  task automatic t_handover_lost_valid_bit();
    data_t stale;
    line_t later;
    // The entry naming agent 7 as owner of line b is lost with its valid bit flipped. Its owned bit
    // must survive later writes of the row, so Handover goes without agent 7's victim and still
    // waits for agent 8's.
    later = line_b + line_t'(2 * SF_SETS);
    op_grant(line_b, 7);
    op_grant(line_c, 8);
    quiesce();
    flip_entry(line_b, way(line_b), SHD_VALID_BIT, 11);
    exp_ev[ERR_SF_UNCORRECTABLE]++;
    stale = exp_get(line_b);
    op_evict(line_b);
    exp_img[line_b] = stale;
    exp_psn[line_b] = 1'b0;
    exp_ev[ERR_DAT_UNEXPECTED]++;
    while (!dat_empty() && !failed) step();
    op_read_lost(line_b + line_t'(SF_SETS), 1'b0);
    quiesce();

    // Write the row again with an entry of another line
    op_grant(later, 9);
    quiesce();
    op_evict(later);
    quiesce();
    handover_after_agent8();
  endtask

  // One way's code word in a line's shadow row
  function automatic logic [127:0] entry_word(line_t line, int way_index);
    int code_w;
    logic [127:0] word;
    code_w = owned_lsb() / SF_WAYS;
    if (code_w > 128) fail($sformatf("shadow code word of %0d bits is wider than the bench's", code_w));
    word = '0;
    for (int b = 0; b < code_w && b < 128; b++)
      word[b] = u_min.u_shadow.u_ram.mem[line[SET_W-1:0]][way_index*code_w+b];
    return word;
  endfunction

  task automatic put_entry_word(line_t line, int way_index, logic [127:0] word);
    int code_w;
    code_w = owned_lsb() / SF_WAYS;
    for (int b = 0; b < code_w && b < 128; b++)
      u_min.u_shadow.u_ram.mem[line[SET_W-1:0]][way_index*code_w+b] = word[b];
  endtask

  localparam ENTRY_BITS = SHD_TAG_LSB + LINE_ADDR_W - SET_W;

  // The engine checker keeps its own copy of every row written, which a planted word must match
  function automatic logic [ENTRY_BITS-1:0] model_entry(line_t line, int way_index);
    return u_min.u_engine.u_min_engine_chk.model_row[line[SET_W-1:0]][way_index*ENTRY_BITS+:ENTRY_BITS];
  endfunction

  task automatic put_model_entry(line_t line, int way_index, logic [ENTRY_BITS-1:0] entry);
    u_min.u_engine.u_min_engine_chk.model_row[line[SET_W-1:0]][way_index*ENTRY_BITS+:ENTRY_BITS] = entry;
  endtask

  task automatic t_handover_invalid_owned();
    line_t later;
    int spare;
    logic [127:0] empty_word;
    logic [127:0] inv_word;
    logic [127:0] grant_word;
    logic [SF_WAYS:0] bits;
    logic [ENTRY_BITS-1:0] empty_entry;
    logic [ENTRY_BITS-1:0] inv_entry;
    logic [ENTRY_BITS-1:0] planted;
    // SECDED is linear, so the sum of an empty way's word and the Inv and Grant words of line c is
    // itself a good code word, of an entry with its valid bit clear and its owned field and owner
    // set. We plant it in a spare way of the row, as a fault the decoder cannot see would leave it.
    later = line_c + line_t'(SF_SETS);
    spare = SF_WAYS - 1;
    empty_word = entry_word(line_c, spare);
    empty_entry = model_entry(line_c, spare);
    rec(REC_INV, line_c);
    quiesce();
    inv_word = entry_word(line_c, way(line_c));
    inv_entry = model_entry(line_c, way(line_c));
    rec(REC_GRANT, line_c, 9);
    owner[line_c] = 9;
    owner_dirty[line_c] = 1'b1;
    owner_val[line_c] = rand_line();
    quiesce();
    grant_word = entry_word(line_c, way(line_c));
    planted = empty_entry ^ inv_entry ^ model_entry(line_c, way(line_c));
    if (planted[SHD_VALID_BIT] || !planted[SHD_OWNED_BIT] || planted[SHD_OWNER_LSB+:AGENT_W] == '0 ||
        planted[SHD_LOST_BIT])
      fail($sformatf("planted entry %h is not an invalid entry with an owner", planted));
    op_evict(line_c);
    quiesce();
    put_entry_word(line_c, spare, empty_word ^ inv_word ^ grant_word);
    put_model_entry(line_c, spare, planted);

    // Another line of the set takes the row
    op_grant(later, 11);
    quiesce();
    bits = owned_bits(later);
    if (bits[SF_WAYS-1:0] != (1 << way(later)))
      fail($sformatf("owned bits %b with one owned entry and an invalid one", bits[SF_WAYS-1:0]));
    op_evict(later);
    quiesce();

    // Nothing is owned, so Handover retires without waiting
    send_handover();
    handover_done(2000);
    check_image();
  endtask

  task automatic t_owned_bit_scrub();
    line_t other;
    logic [SF_WAYS:0] expect_bits;
    logic [31:0] field;
    // A flipped owned bit is rewritten from the entries when a Fill reads its row, with no event,
    // and a later loss of an invalid way of that row is then told from an owned one
    other = line_c + (line_t'(1) << SET_W);
    op_grant(line_c, 8);
    quiesce();
    expect_bits = owned_bits(line_c);
    if (expect_bits[SF_WAYS-1:0] != (1 << way(line_c)))
      fail($sformatf("owned bits %b after one grant", expect_bits));
    field = owned_field(line_c);
    flip_owned(line_c, way(line_c));
    op_read(other, 1'b1);
    quiesce();
    if (owned_field(line_c) != field)
      fail($sformatf("owned bits %h not rewritten, expected %h", owned_field(line_c), field));
    lose_invalid_way(other + (line_t'(1) << SET_W));
    handover_after_agent8();
  endtask

  task automatic t_owned_bit_located();
    // The owned bit of an invalid way is flipped, and the row is next read with another invalid
    // way lost. The parity fails, but the bad bit disagrees with its good entry, so the lost way
    // is still known not to be owned.
    op_grant(line_c, 8);
    quiesce();
    flip_owned(line_c, SF_WAYS - 2);
    lose_invalid_way(line_c + (line_t'(1) << SET_W));
    handover_after_agent8();
  endtask

  task automatic t_owned_bit_double();
    // The lost invalid way's own owned bit is flipped as well. The bit is corrected, so the lost
    // way does not count as owned and Handover still waits for agent 8's victim.
    op_grant(line_c, 8);
    quiesce();
    flip_owned(line_c, SF_WAYS - 1);
    lose_invalid_way(line_c + (line_t'(1) << SET_W));
    handover_after_agent8();
  endtask

  task automatic t_owned_check_bits();
    line_t other;
    logic [31:0] field;
    int checks;
    // Single faults in the owned bits' check bits and parity bit are corrected with no event, and
    // the row is written back whole
    checks = owned_field_w() - SF_WAYS - 1;
    if (checks < 1) fail($sformatf("the owned bits have %0d check bits besides parity", checks));
    other = line_c + (line_t'(1) << SET_W);
    op_grant(line_c, 8);
    quiesce();
    field = owned_field(line_c);
    for (int b = 0; b < checks && !failed; b++) begin
      flip_field(line_c, b);
      op_read(other, b % 2);
      quiesce();
      if (owned_field(line_c) != field) fail($sformatf("check bit %0d of the owned bits not rewritten", b));
    end
    flip_field(line_c, owned_field_w() - 1);
    op_read(other, 1'b0);
    quiesce();
    if (owned_field(line_c) != field) fail("parity bit of the owned bits not rewritten");
    no_events("for single faults in the owned bits");

    // A check bit flipped in the read that loses an invalid way: the lost way is not owned
    flip_field(line_c, 0);
    lose_invalid_way(other + (line_t'(1) << SET_W));
    handover_after_agent8();
  endtask

  task automatic t_owned_two_faults();
    line_t other;
    logic [31:0] field;
    // Two faults in the owned bits of a row with no lost entry: nothing is lost or logged, and the
    // row is written back with its owned bits rebuilt
    other = line_c + (line_t'(1) << SET_W);
    op_grant(line_c, 8);
    quiesce();
    field = owned_field(line_c);
    flip_owned(line_c, SF_WAYS - 2);
    flip_owned(line_c, way(line_c));
    op_read(other, 1'b1);
    quiesce();
    if (owned_field(line_c) != field) fail("owned bits with two faults not rebuilt from the entries");
    no_events("for two faults in the owned bits");

    // Two faults in the owned bits in the read that loses an invalid way: no lost way counts as
    // owned, so Handover still waits for agent 8
    flip_owned(line_c, SF_WAYS - 1);
    flip_owned(line_c, SF_WAYS - 2);
    lose_invalid_way(other + (line_t'(1) << SET_W));
    handover_after_agent8();
  endtask

  task automatic t_owned_double_lost_owner();
    data_t stale;
    int start;
    // The entry naming agent 7 is lost in the same read as two faults in its row's owned bits.
    // The lost way counts as not owned, so Handover waits for a victim that no entry can take and
    // never retires. Only the entry's event is logged. A reset ends it.
    op_grant(line_b, 7);
    op_grant(line_c, 8);
    quiesce();
    flip_entry(line_b, way(line_b), 3, 11);
    flip_owned(line_b, way(line_b));
    flip_owned(line_b, (way(line_b) + 1) % SF_WAYS);
    exp_ev[ERR_SF_UNCORRECTABLE]++;
    op_read_lost(line_b + line_t'(SF_SETS), 1'b0);
    quiesce();
    stale = exp_get(line_b);
    op_evict(line_b);
    exp_img[line_b] = stale;
    exp_psn[line_b] = 1'b0;
    op_evict(line_c);
    send_handover();
    wait_acked(hand_index - 1);
    start = cyc;
    while (cyc - start < 3000 && !failed) begin
      step();
      if (acked >= hand_index || promoted) fail("Handover retired without the victim of a lost owned way");
    end
    if (axi_get(line_c) !== exp_get(line_c)) fail("agent 8's victim not written");
    if (axi_get(line_b) !== stale) fail("victim of a lost entry written");
    no_events("while Handover waits");
    reset_resync();
    @(negedge clk);
    rst_n = 1'b1;
    rec(REC_OWNER_SNOOP, line_t'(46'h3f_0000_0000), 0);
    wait_acked(1, 4 * SF_SETS);
    op_grant(line_b, 3);
    op_evict(line_b);
    op_read(line_b, 1'b1);
    quiesce();
    if (promoted) fail("promoted after reset");
  endtask

  task automatic t_read_overlap();
    int start;
    // Fills and Fetches of eight lines with slow memory overlap, and a write of a line whose read
    // is still open waits for it, so that read still gets the old copy
    rd_lat_min = 200;
    rd_lat_max = 260;
    start = cyc;
    op_read(line_a, 1'b1);
    op_home_write(line_a);
    op_read(line_a + 1, 1'b0);
    op_grant(line_a + 1, 3);
    op_evict(line_a + 1);
    for (int n = 2; n < 8; n++) op_read(line_a + line_t'(n), n % 2 == 0);
    op_read(line_a, 1'b1);
    op_read(line_a + 1, 1'b0);
    quiesce();
    if (read_peak < MIN_READS) fail($sformatf("only %0d mirror reads open at once", read_peak));
    if (cyc - start > 6 * rd_lat_max) fail($sformatf("ten reads took %0d cycles", cyc - start));
  endtask

  // A late copy of the last period, before record SEQ 0: dropped without an event
  task automatic late_copy(int src, line_t line);
    copy(src, DAT_VICTIM_WB, line, rand_line(), 1'b0, 1'b0);
    while (!dat_empty() && !failed) step();
    step(20);
    if (held_count() != 0) fail($sformatf("copy of line %h before SEQ 0 held", line));
  endtask

  // First grant of a period: its Inv is record SEQ 0, and the new owner's victim reaches the
  // mirror after that record and before the Grant, so it is kept until the Grant and written.
  // With split_src, that agent's late copy has its first beat before SEQ 0 and its second after.
  task automatic turn_on_grant(line_t line, int r, int split_src = -1, line_t split_line = '0);
    logic [DAT_W-1:0] beat1;
    if (split_src >= 0) begin
      copy(split_src, DAT_INV_WB, split_line, rand_line(), 1'b0, 1'b0);
      beat1 = src_q[split_src].pop_back();
      while (!dat_empty() && !failed) step();
    end
    rec(REC_INV, line);
    wait_taken();
    if (split_src >= 0) begin
      src_q[split_src].push_back(beat1);
      while (!dat_empty() && !failed) step();
    end
    rec_hold = 1'b1;
    rec(REC_GRANT, line, r);
    owner[line] = r;
    owner_dirty[line] = 1'b1;
    owner_val[line] = rand_line();
    op_evict(line);
    while (!dat_empty() && !failed) step();
    step(40);
    if (held_count() != 1) fail($sformatf("victim of line %h before its Grant not kept", line));
    if (axi_img.exists(line) && axi_img[line] === exp_get(line))
      fail($sformatf("victim of line %h written before its Grant", line));
    rec_hold = 1'b0;
    quiesce();
    if (axi_get(line) !== exp_get(line)) fail($sformatf("victim of line %h not written", line));
  endtask

  task automatic t_turn_on_race();
    // After reset
    late_copy(5, line_b);
    turn_on_grant(line_a, 5);
    op_read(line_a, 1'b1);
    quiesce();
    // After Stop, with a late copy split around record SEQ 0
    op_grant(line_c, 8);
    op_evict(line_c);
    quiesce();
    rec(REC_STOP, line_a);
    wait_acked(rec_gen);
    step(SF_SETS + 20);
    late_copy(9, line_b + 1);
    turn_on_grant(line_c, 3, 12, line_b + 2);
    op_read(line_c, 1'b0);
    quiesce();
    if (axi_img.exists(line_b) || axi_img.exists(line_b + 1) || axi_img.exists(line_b + 2))
      fail("a copy before SEQ 0 was written");
  endtask

  task automatic t_random();
    int ops;
    // +ops cuts a failing run short with the same stimulus up to that point
    if (!$value$plusargs("ops=%d", ops)) ops = 600;
    cross_pct = 30;
    wb_poison_pct = 3;
    poison_line(line_a + 3);
    random_traffic(ops, 20, 10, line_a);
    quiesce();
  endtask

  // Pool lines in use, the engine's read lines included
  function automatic int pool_used();
    return MIN_DESC - int'(u_min.u_pool.free_count_q);
  endfunction

  task automatic no_events(string when);
    foreach (got_ev[c]) begin
      if (got_ev[c] != exp_ev[c]) fail($sformatf("%0d events of code %0d %s", got_ev[c] - exp_ev[c], c, when));
    end
  endtask

  task automatic t_pool_bound();
    int start;
    int taken_then;
    int fillers;
    int split_src;
    int blocked_src;
    line_t split_line;
    line_t blocked_line;
    logic [DAT_W-1:0] beat1;
    // Lines owned long ago: 48 for early copies, the rest for victims that are written on arrival
    cross_pct = 0;
    for (int n = 0; n < HOME_AHEAD + 16 && !failed; n++) begin
      home_room(3);
      op_grant(line_c + line_t'(n), n % AGENTS);
    end
    quiesce();

    // 48 OwnerSnoops held at the home, each copy sent behind all of them
    rec_hold = 1'b1;
    taken_then = rec_taken;
    for (int n = 0; n < HOME_AHEAD; n++) op_downgrade(line_c + line_t'(n));
    while (!dat_empty() && !failed) step();
    step(50);
    if (held_count() != HOME_AHEAD)
      fail($sformatf("%0d early copies held, expected %0d", held_count(), HOME_AHEAD));

    // Victims of owned lines wait for memory in the pool until two lines are left
    aw_pct = 0;
    fillers = MIN_POOL_LINES - 2 - pool_used();
    for (int n = 0; n < fillers; n++) op_evict(line_c + line_t'(HOME_AHEAD + n));
    while (!dat_empty() && !failed) step();
    step(50);
    if (pool_used() != MIN_POOL_LINES - 2) fail($sformatf("%0d pool lines in use", pool_used()));

    // One more victim whose agent stops between its beats, then another whose first beat finds
    // the pool at its bound and holds DAT in, with the first victim's second beat behind it
    split_line = line_c + line_t'(HOME_AHEAD + fillers);
    split_src = owner_of(split_line);
    op_evict(split_line);
    beat1 = src_q[split_src].pop_back();
    while (!dat_empty() && !failed) step();
    blocked_line = split_line + 1;
    blocked_src = owner_of(blocked_line);
    if (blocked_src == split_src) fail("the two victims have one owner");
    op_evict(blocked_line);
    start = cyc;
    while (!(dat_valid && !dat_ready) && !failed) begin
      step();
      if (cyc - start > 1000) fail($sformatf("DAT in never waited, %0d pool lines in use", pool_used()));
    end
    src_q[split_src].push_back(beat1);
    step(500);
    if (pool_used() != MIN_POOL_LINES - 1) fail($sformatf("%0d pool lines in use at the bound", pool_used()));
    if (!(dat_valid && !dat_ready)) fail("DAT in moved with the pool at its bound");
    if (held_count() != HOME_AHEAD + 1)
      fail($sformatf("%0d copies held at the bound, expected %0d", held_count(), HOME_AHEAD + 1));
    if (rec_taken != taken_then) fail("the held stream moved");
    no_events("with the pool at its bound");

    // The records take their copies with memory still stalled. The split victim is written on
    // arrival and waits for no record, so it must not be dropped as stale.
    rec_hold = 1'b0;
    wait_taken();
    step(1000);
    $display("[%0d] stream released with writes stalled: %0d of %0d records retired, pool %0d lines",
             cyc, acked, rec_gen, pool_used());
    no_events("after the stream was released");

    // Writes resume and everything drains; Fills read the new copies
    aw_pct = 100;
    quiesce();
    op_read(line_c + line_t'(HOME_AHEAD - 1), 1'b1);
    op_read(split_line, 1'b0);
    quiesce();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Pipelined engine: bursts of records held back at a gate, then released at one per cycle

  localparam RATE_SLACK = 2;
  line_t eng_base = 46'h0000_2000_0000;
  int gate_count;
  line_t gate_line;
  int gate_opened;

  function automatic line_t line_at(int set, int index);
    return eng_base + line_t'(set) + line_t'(index) * SF_SETS;
  endfunction

  task automatic rec_grant(line_t line, int r, bit dirty = 1'b1);
    rec(REC_GRANT, line, r);
    owner[line] = r;
    owner_dirty[line] = dirty;
    owner_val[line] = dirty ? rand_line() : exp_get(line);
  endtask

  task automatic rec_owner_snoop(line_t line, logic [DAT_OPC_W-1:0] opc);
    rec(REC_OWNER_SNOOP, line, owner_of(line));
    writeback(line, opc);
  endtask

  // The gate agent keeps its copy of the gate line, so the OwnerSnoop that takes it waits at the
  // head of the stream and the records queued after it pile up in the stream queue
  task automatic gate_close();
    gate_line = line_at(GATE_SET, gate_count);
    gate_count++;
    rec(REC_INV, gate_line);
    rec_grant(gate_line, GATE_AGENT, 1'b0);
    src_hold[GATE_AGENT] = 1'b1;
    rec_owner_snoop(gate_line, DAT_DGD_WB);
  endtask

  task automatic gate_primed(bit copies_in = 1'b1, int limit = 20000);
    int start;
    start = cyc;
    while (!((home_q.size() == 0 && !snp_busy) || rec_taken - acked >= MIRROR_WINDOW) && !failed) begin
      step();
      if (cyc - start > limit) fail("watchdog: records not taken behind the gate");
    end
    if (copies_in) begin
      while (!dat_drained() && !failed) step();
      step(20);
    end
  endtask

  task automatic gate_open();
    src_hold[GATE_AGENT] = 1'b0;
    gate_opened = cyc;
  endtask

  // Records retired per cycle, from the MirrorAck credits between the first MirrorAck that brings
  // the count past base + skip and the first that brings it past base + skip + count
  task automatic measure_rate(int base, int skip, int count, string what);
    int first;
    int last;
    int credits;
    int cycles;
    wait_acked(base + skip + count);
    if (failed) return;
    first = -1;
    last = -1;
    foreach (ack_total[k]) begin
      if (first < 0 && ack_total[k] >= base + skip) first = k;
      if (last < 0 && ack_total[k] >= base + skip + count) last = k;
    end
    credits = ack_total[last] - ack_total[first];
    cycles = ack_cycle[last] - ack_cycle[first];
    $display("[%0d] rate, %s: %0d records retired in %0d cycles (%0.3f a cycle)", cyc, what, credits,
             cycles, real'(credits) / real'(cycles > 0 ? cycles : 1));
    if (cycles > credits + RATE_SLACK)
      fail($sformatf("%s: %0d records retired in %0d cycles, not one a cycle", what, credits, cycles));
  endtask

  task automatic all_owners_evict();
    foreach (owner[line]) begin
      if (owner[line] >= 0) op_evict(line);
    end
  endtask

  task automatic engine_defaults();
    rec_gap_pct = 0;
    dat_gap_pct = 0;
    rsp_ready_pct = 100;
    cross_pct = 0;
  endtask

  function automatic line_t rate_line(int n);
    return line_at(n % GATE_SET, n / GATE_SET);
  endfunction

  task automatic t_stream_rate();
    int base;
    // Invs of sixteen lines, then their Grants, each record on another set than the one before
    engine_defaults();
    gate_close();
    base = rec_gen;
    for (int n = 0; n < 256; n += 16) begin
      for (int k = 0; k < 16; k++) rec(REC_INV, rate_line(n + k));
      for (int k = 0; k < 16; k++) rec_grant(rate_line(n + k), (n + k) % GATE_AGENT);
    end
    gate_primed();
    if (acked >= base) fail("records retired past the closed gate");
    gate_open();
    measure_rate(base, 16, 448, "records on different sets");
    all_owners_evict();
    quiesce();
    for (int n = 0; n < 8; n++) op_read(rate_line(n * 29), n % 2);
  endtask

  task automatic t_inv_grant_pairs();
    int base;
    line_t line;
    // Inv and Grant of one line back to back, the pairs on rotating sets
    engine_defaults();
    gate_close();
    base = rec_gen;
    for (int n = 0; n < 224; n++) begin
      rec(REC_INV, rate_line(n));
      rec_grant(rate_line(n), n % GATE_AGENT);
    end
    gate_primed();
    gate_open();
    measure_rate(base, 16, 416, "Inv and Grant pairs");
    all_owners_evict();
    quiesce();

    // Sixteen pairs on one set fill its ways, each Grant right behind its Inv and each pair right
    // behind a pair of the same set
    gate_close();
    base = rec_gen;
    for (int w = 0; w < SF_WAYS; w++) begin
      line = line_at(20, 100 + w);
      way_of[line] = w;
      rec(REC_INV, line);
      rec_grant(line, (w * 3) % GATE_AGENT);
    end
    gate_primed();
    gate_open();
    measure_rate(base, 2, 28, "Inv and Grant pairs on one set");
    // Every entry must name its owner, so each victim is written on arrival
    all_owners_evict();
    quiesce();
    for (int w = 0; w < SF_WAYS; w += 5) op_read(line_at(20, 100 + w), w % 2);
  endtask

  task automatic t_same_set_back_to_back();
    line_t line;
    line_t l1;
    line_t l2;
    line_t l3;
    line_t l4;
    int answers_then;
    engine_defaults();
    order_check = 1'b1;

    // One line passes through three owners in one burst. Agent 3's InvWB and agent 4's crossing
    // victim both arrive before the records.
    line = line_at(7, 0);
    gate_close();
    rec(REC_INV, line);
    rec_grant(line, 3);
    rec_owner_snoop(line, DAT_INV_WB);
    rec_grant(line, 4);
    rec_owner_snoop(line, DAT_VICTIM_WB);
    rec_grant(line, 5);
    gate_primed();
    gate_open();
    quiesce();
    if (axi_get(line) !== exp_get(line)) fail("line passed along three owners: agent 4's data not written");

    // The entry must now name agent 5, so a Fill waits for agent 5's victim
    answers_then = answers;
    src_hold[5] = 1'b1;
    op_evict(line);
    op_read(line, 1'b1);
    step(300);
    if (answers != answers_then) fail("Fill answered before the victim of the owner that the burst left");
    src_hold[5] = 1'b0;
    quiesce();

    // Four lines of one set in one burst, the last taking the way of the second, whose owner's
    // victim the home has already absorbed
    l1 = line_at(9, 0);
    l2 = line_at(9, 1);
    l3 = line_at(9, 2);
    l4 = line_at(9, 3);
    void'(way(l1));
    void'(way(l2));
    void'(way(l3));
    way_of[l4] = way(l2);
    gate_close();
    rec(REC_INV, l1);
    rec_grant(l1, 6);
    rec(REC_INV, l2);
    rec_grant(l2, 7);
    op_evict(l2);
    rec(REC_INV, l3);
    rec_grant(l3, 8);
    rec(REC_INV, l4);
    rec_grant(l4, 10);
    rec_owner_snoop(l1, DAT_INV_WB);
    rec_grant(l1, 9);
    gate_primed();
    gate_open();
    quiesce();
    if (axi_get(l2) !== exp_get(l2)) fail("agent 7's victim not written before its way was reused");
    if (axi_get(l1) !== exp_get(l1)) fail("agent 6's copy not written");

    // Agent 8 still owns l3, so its Fill waits
    answers_then = answers;
    src_hold[8] = 1'b1;
    op_evict(l3);
    op_read(l3, 1'b1);
    step(300);
    if (answers != answers_then) fail("Fill of l3 answered before agent 8's victim");
    src_hold[8] = 1'b0;
    quiesce();

    // Agents 9 and 10 own l1 and l4, so their victims are written with no record behind them
    op_evict(l1);
    op_evict(l4);
    while (!dat_empty() && !failed) step();
    step(200);
    if (axi_get(l1) !== exp_get(l1) || axi_get(l4) !== exp_get(l4))
      fail("victims of owners named in the burst not written on arrival");
    op_read(l2, 1'b0);
    op_read(l4, 1'b1);
    quiesce();

    // Grant, HomeWrite and Fill of one line back to back. The owner's victim comes before the
    // Grant, the HomeWrite must take it first, and the Fill must read the HomeData.
    line = line_at(11, 0);
    gate_close();
    rec(REC_INV, line);
    rec_grant(line, 11);
    op_evict(line);
    op_home_write(line);
    op_read(line, 1'b1);
    rec(REC_INV, line);
    rec_grant(line, 12);
    gate_primed();
    gate_open();
    quiesce();
    op_evict(line);
    op_read(line, 1'b0);
    quiesce();
  endtask

  task automatic t_same_source_takes();
    line_t lines[8];
    line_t others[4];
    int order[8] = '{5, 2, 7, 0, 3, 6, 1, 4};
    int answers_then;
    engine_defaults();
    order_check = 1'b1;

    // Agent 12 owns eight lines, two pairs of them on a shared set, and agent 13 owns four
    lines = '{line_at(13, 0), line_at(14, 0), line_at(13, 1), line_at(15, 0), line_at(16, 0),
              line_at(14, 1), line_at(17, 0), line_at(18, 0)};
    others = '{line_at(13, 2), line_at(19, 0), line_at(15, 1), line_at(21, 0)};
    foreach (lines[k]) op_grant(lines[k], 12);
    foreach (others[k]) op_grant(others[k], 13);
    quiesce();

    // Back-to-back OwnerSnoops of agent 12, with agent 13's between some of them. All copies are
    // in the pool before the first record, agent 12's in another order than the records.
    gate_close();
    for (int k = 0; k < 8; k++) begin
      rec(REC_OWNER_SNOOP, lines[k], 12);
      if (k % 2 == 1) rec(REC_OWNER_SNOOP, others[k/2], 13);
    end
    for (int k = 0; k < 8; k++) begin
      writeback(lines[order[k]], k < 4 ? DAT_INV_WB : DAT_DGD_WB);
      if (k % 2 == 0) writeback(others[k/2], DAT_INV_WB);
    end
    gate_primed();
    if (held_count() != 12) fail($sformatf("%0d copies held before the burst, expected 12", held_count()));
    gate_open();
    quiesce();
    foreach (lines[k]) begin
      if (axi_get(lines[k]) !== exp_get(lines[k])) fail($sformatf("agent 12's copy of line %h lost", lines[k]));
    end
    foreach (others[k]) begin
      if (axi_get(others[k]) !== exp_get(others[k])) fail($sformatf("agent 13's copy of line %h lost", others[k]));
    end

    // Three reads hold three of the four read slots, then six reads arrive back to back
    rd_lat_min = 300;
    rd_lat_max = 300;
    for (int k = 0; k < MIN_READS - 1; k++) op_read(line_at(22, k), k % 2);
    while (rd_open < MIN_READS - 1 && !failed) step();
    answers_then = answers;
    gate_close();
    for (int k = 0; k < 6; k++) op_read(line_at(23 + k % 3, k), k % 2 == 0);
    gate_primed();
    gate_open();
    step(100);
    if (rd_open != MIN_READS) fail($sformatf("%0d reads open with one slot left and six waiting", rd_open));
    if (answers != answers_then) fail("a read answered before the slow reads returned");
    quiesce();
    rd_lat_min = 20;
    rd_lat_max = 40;
  endtask

  // Victims of lines granted long ago arrive while the stream waits, and must be written meanwhile
  task automatic victims_while_waiting(int index, int stuck, string why);
    int start;
    bit done;
    for (int k = 0; k < 4; k++) op_evict(line_at(40 + k, index));
    start = cyc;
    done = 1'b0;
    while (!done && !failed) begin
      step();
      done = 1'b1;
      for (int k = 0; k < 4; k++) begin
        if (axi_get(line_at(40 + k, index)) !== exp_get(line_at(40 + k, index))) done = 1'b0;
      end
      if (cyc - start > 400) fail($sformatf("victims not written while %s", why));
    end
    if (acked >= stuck) fail($sformatf("the stream went past the record waiting for %s", why));
  endtask

  task automatic t_wait_sendback();
    line_t line;
    line_t other;
    int head;
    engine_defaults();
    order_check = 1'b1;
    for (int index = 0; index < 4; index++) begin
      for (int k = 0; k < 4; k++) op_grant(line_at(40 + k, index), 20 + k);
    end
    quiesce();

    // HomeWrite without its data. Behind it a Grant of the same line, whose owner's victim comes
    // early, so the victim must be written after the HomeData.
    line = line_at(30, 0);
    src_hold[HOME_SRC] = 1'b1;
    op_home_write(line);
    head = rec_gen;
    rec(REC_INV, line);
    rec_grant(line, 14);
    op_evict(line);
    op_grant(line_at(31, 0), 15);
    op_read(line_at(32, 0), 1'b1);
    wait_taken();
    step(50);
    victims_while_waiting(0, head, "HomeData");
    src_hold[HOME_SRC] = 1'b0;
    quiesce();

    // OwnerSnoop whose copy is late, with a HomeWrite and a Fetch of the line behind it
    line = line_at(33, 0);
    op_grant(line, 16);
    quiesce();
    src_hold[16] = 1'b1;
    rec_owner_snoop(line, DAT_INV_WB);
    head = rec_gen;
    op_home_write(line);
    op_read(line, 1'b0);
    op_grant(line_at(33, 1), 17);
    wait_taken();
    step(50);
    victims_while_waiting(1, head, "an OwnerSnoop copy");
    src_hold[16] = 1'b0;
    quiesce();

    // Fill waiting for the victim of the line's owner, with a HomeWrite of the line behind it
    line = line_at(34, 0);
    other = line_at(34, 1);
    op_grant(line, 18);
    quiesce();
    src_hold[18] = 1'b1;
    op_evict(line);
    op_read(line, 1'b1);
    head = rec_gen;
    op_home_write(line);
    rec(REC_INV, other);
    rec_grant(other, 19);
    op_evict(other);
    wait_taken();
    step(50);
    victims_while_waiting(2, head, "the victim of a Fill's line");
    src_hold[18] = 1'b0;
    quiesce();

    // A read with every slot taken, and a Grant of its line behind it whose victim comes early
    rd_lat_min = 400;
    rd_lat_max = 400;
    for (int k = 0; k < MIN_READS; k++) op_read(line_at(35, k), k % 2);
    while (rd_open < MIN_READS && !failed) step();
    line = line_at(36, 0);
    op_read(line, 1'b1);
    head = rec_gen;
    rec(REC_INV, line);
    rec_grant(line, 24);
    op_evict(line);
    op_home_write(line_at(37, 0));
    wait_taken();
    step(50);
    victims_while_waiting(3, head, "a read slot");
    rd_lat_min = 20;
    rd_lat_max = 40;
    quiesce();
  endtask

  task automatic t_victim_in_grant();
    line_t line;
    int agent;
    // The victim is let go a given number of cycles after the gate, so that across the sweep it
    // reaches the engine before, during and after its Grant's pass
    engine_defaults();
    for (int offset = 0; offset < 24 && !failed; offset++) begin
      line = line_at(offset, 1);
      agent = 1 + offset % 8;
      gate_close();
      for (int k = 0; k < 3; k++) begin
        rec(REC_INV, line_at(24 + k, offset));
        rec_grant(line_at(24 + k, offset), 10 + k);
      end
      rec(REC_INV, line);
      rec_grant(line, agent);
      src_hold[agent] = 1'b1;
      op_evict(line);
      gate_primed();
      gate_open();
      step(offset);
      src_hold[agent] = 1'b0;
      quiesce();
      if (axi_get(line) !== exp_get(line))
        fail($sformatf("victim let go %0d cycles after the gate not written", offset));
      if (held_count() != 0) fail($sformatf("victim let go %0d cycles after the gate still held", offset));
      for (int k = 0; k < 3; k++) op_evict(line_at(24 + k, offset));
    end
  endtask

  task automatic t_read_behind_write();
    line_t fetch_line;
    line_t fill_line;
    line_t home_line;
    int answers_then;
    int start;
    engine_defaults();
    order_check = 1'b1;
    for (int n = 0; n < 40; n++) op_grant(line_at(n, 0), n % 24);
    fetch_line = line_at(50, 0);
    fill_line = line_at(51, 0);
    home_line = line_at(52, 0);
    op_grant(fetch_line, 25);
    op_grant(fill_line, 26);
    quiesce();

    // Memory takes no AW, so the memory master fills up and the receiver's writes wait
    aw_pct = 0;
    for (int n = 0; n < 40; n++) op_evict(line_at(n, 0));
    while (!dat_empty() && !failed) step();
    start = cyc;
    while (!(min_wr_valid && !mem_wr_ready) && !failed) begin
      step();
      if (cyc - start > 500) fail("the memory master never held a write back");
    end
    answers_then = answers;

    // Victim first, then its Fetch. Fill first, then the victim it takes. HomeWrite, then a Fill.
    op_evict(fetch_line);
    while (!dat_empty() && !failed) step();
    step(20);
    op_read(fetch_line, 1'b0);
    src_hold[26] = 1'b1;
    op_evict(fill_line);
    op_read(fill_line, 1'b1);
    step(50);
    src_hold[26] = 1'b0;
    op_home_write(home_line);
    op_read(home_line, 1'b1);
    step(600);
    if (answers != answers_then) fail("a Fill or Fetch answered while the write of its line waited");
    aw_pct = 100;
    quiesce();
  endtask

  // Reset with the channels and the model started again, the memory keeping what was written
  task automatic reset_resync();
    @(negedge clk);
    rst_n = 1'b0;
    step(3);
    home_q.delete();
    home_bad_q.delete();
    for (int s = 0; s < SRCS; s++) begin
      src_q[s].delete();
      src_hold[s] = 1'b0;
    end
    exp_q.delete();
    owner.delete();
    exp_img.delete();
    exp_psn.delete();
    wr_due.delete();
    foreach (axi_img[line]) begin
      exp_img[line] = axi_img[line];
      exp_psn[line] = axi_psn[line];
    end
    for (int c = 0; c < 64; c++) exp_ev[c] = got_ev[c];
    seq_next = 0;
    rec_gen = 0;
    rec_taken = 0;
    acked = 0;
    ack_cycle.delete();
    ack_total.delete();
  endtask

  task automatic t_reset_engine();
    line_t owned;
    line_t copy_line;
    int start;
    int took;
    int answers_then;
    engine_defaults();
    for (int round = 0; round < 8 && !failed; round++) begin
      // A burst of every kind of job, with victims of owned lines arriving beside it
      owned = line_at(30 + round, 5);
      for (int k = 0; k < 4; k++) op_grant(line_at(40 + k, round), 20 + k);
      op_grant(owned, 9);
      quiesce();
      gate_close();
      for (int k = 0; k < 6; k++) begin
        rec(REC_INV, line_at(k, 10 + round));
        rec_grant(line_at(k, 10 + round), k + 1);
      end
      for (int k = 0; k < 4; k++) rec_owner_snoop(line_at(40 + k, round), DAT_INV_WB);
      op_read(line_at(10, round), 1'b1);
      op_home_write(line_at(11, round));
      op_read(line_at(12, round), 1'b0);
      gate_primed();
      gate_open();
      op_evict(line_at(0, 10 + round));
      op_evict(line_at(1, 10 + round));
      step(2 + round);

      // Reset mid-burst. A late copy is presented in the first cycle after reset, and a record
      // waits for the walk.
      reset_resync();
      copy_line = line_at(13, round);
      copy(9, DAT_VICTIM_WB, owned, rand_line(), 1'b0, 1'b0);
      @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      if (!dat_valid) fail("the late copy was not presented in the first cycle after reset");
      while (!dat_empty() && !failed) step();
      step(2);
      if (held_count() != 0) fail("a copy that came before the first record is held");
      rec(REC_INV, copy_line);
      start = cyc;
      took = -1;
      while (took < 0 && !failed) begin
        @(posedge clk);
        if (snp_valid && snp_ready) took = cyc;
        if (snp_ready && !init_done) fail("record taken during the walk");
        if (init_done && snp_valid && !snp_ready) fail("record not taken in the first cycle after the walk");
        if (cyc - start > 4 * SF_SETS) fail("record not taken after the walk");
      end
      rec_grant(copy_line, 4);
      op_evict(copy_line);
      // The walk cleared the entry that named agent 9, so the Fill does not wait for it
      answers_then = answers;
      op_read(owned, 1'b1);
      quiesce();
      if (answers != answers_then + 1) fail("Fill of a line owned before reset not answered");
      if (axi_get(copy_line) !== exp_get(copy_line)) fail("victim of the first Grant after reset not written");
    end
  endtask

  // Set the expected count of an event that each row read finding the error logs once, when the
  // jobs on that row may each have read it or had the corrected row forwarded
  task automatic events_per_row(int code, int count_then, int reads, string what);
    if (got_ev[code] - count_then < 1 || got_ev[code] - count_then > reads)
      fail($sformatf("%0d events of code %0d for %s, expected 1 to %0d", got_ev[code] - count_then, code, what,
                     reads));
    exp_ev[code] = got_ev[code];
  endtask

  task automatic t_ecc_same_set();
    line_t owned;
    line_t lost;
    line_t l1;
    line_t l2;
    line_t l3;
    data_t stale;
    int count_then;
    int answers_then;
    engine_defaults();

    // A corrected entry in a burst on its set: the Fill behind it must still wait for agent 5
    owned = line_at(5, 0);
    l1 = line_at(5, 1);
    l2 = line_at(5, 2);
    op_grant(owned, 5);
    quiesce();
    flip_entry(owned, way(owned), 9);
    count_then = got_ev[ERR_SF_CORRECTED];
    answers_then = answers;
    gate_close();
    src_hold[5] = 1'b1;
    op_evict(owned);
    rec(REC_INV, l1);
    rec_grant(l1, 6);
    rec(REC_INV, l2);
    rec_grant(l2, 7);
    op_read(owned, 1'b1);
    gate_primed();
    gate_open();
    step(300);
    if (answers != answers_then) fail("Fill answered before the victim named by a corrected entry");
    src_hold[5] = 1'b0;
    quiesce();
    events_per_row(ERR_SF_CORRECTED, count_then, 5, "one corrected entry");
    op_evict(l1);
    op_evict(l2);
    while (!dat_empty() && !failed) step();
    step(200);
    if (axi_get(l1) !== exp_get(l1) || axi_get(l2) !== exp_get(l2))
      fail("victims of lines granted behind a corrected entry not written on arrival");

    // A lost entry in a burst on its set: the rest of the set goes on, and reads of it fail
    lost = line_at(6, 0);
    l3 = line_at(6, 1);
    op_grant(lost, 8);
    quiesce();
    flip_entry(lost, way(lost), 3, 11);
    count_then = got_ev[ERR_SF_UNCORRECTABLE];
    stale = exp_get(lost);
    gate_close();
    rec(REC_INV, l3);
    rec_grant(l3, 9);
    op_read_lost(lost, 1'b1);
    op_read_lost(line_at(6, 2), 1'b0);
    gate_primed();
    gate_open();
    quiesce();
    events_per_row(ERR_SF_UNCORRECTABLE, count_then, 4, "one lost entry");
    op_evict(lost);
    exp_img[lost] = stale;
    exp_psn[lost] = 1'b0;
    exp_ev[ERR_DAT_UNEXPECTED]++;
    op_evict(l3);
    while (!dat_empty() && !failed) step();
    step(200);
    if (axi_get(l3) !== exp_get(l3)) fail("victim of a good entry in a lost set not written");

    // Corrected entries in three rows, each row read by one job of a burst, the jobs back to
    // back: one event for each row, whichever job has to read its row again
    for (int k = 0; k < 3; k++) op_grant(line_at(12 + k, 0), 14 + k);
    quiesce();
    for (int k = 0; k < 3; k++) flip_entry(line_at(12 + k, 0), way(line_at(12 + k, 0)), 5 + k);
    count_then = got_ev[ERR_SF_CORRECTED];
    gate_close();
    for (int k = 0; k < 3; k++) op_read(line_at(12 + k, 1), k % 2);
    gate_primed();
    gate_open();
    quiesce();
    exp_ev[ERR_SF_CORRECTED] += 3;
    for (int k = 0; k < 3; k++) begin
      if (got_ev_set[ERR_SF_CORRECTED][12 + k] != 1)
        fail($sformatf("%0d corrected events for set %0d, read once with one error",
                       got_ev_set[ERR_SF_CORRECTED][12 + k], 12 + k));
    end
    // Agent 8's victim matches no entry and ages out behind 48 records
    for (int n = 0; n < 30 && !failed; n++) begin
      home_room(3);
      op_grant(line_a + line_t'(n % 3), n % 4);
    end
    all_owners_evict();
    quiesce();
    if (axi_get(lost) !== stale) fail("victim of a lost entry written");
  endtask

  // Fetch of a line, then two grants and a downgrade of it. The first owner's victim crosses its
  // OwnerSnoop, and it and the second owner's DgdWB arrive before the Grants that name them.
  task automatic t_sendback_early_victim();
    line_t line;
    line_t other;
    engine_defaults();
    for (int n = 0; n < 12 && !failed; n++) begin
      line = line_at(10 + n, 0);
      other = line_at(30 + n, 0);
      rec_gap_pct = (n % 2) ? 20 : 0;
      if (n >= 8) begin
        rec_hold = 1'b1;
      end else if (n >= 4) begin
        gate_close();
      end
      if (n >= 8) begin
        op_grant(other, 1);
        op_home_write(line_at(40 + n, 0), 1'b1);
      end
      op_read(line, 1'b0);
      op_grant(line, 5);
      cross_pct = 100;
      op_grant(line, 7);
      cross_pct = 0;
      if (n >= 8) op_read(line_at(50 + n, 0), 1'b1);
      op_downgrade(line);
      if (n >= 8) op_evict(other);
      if (n >= 8) begin
        // Records and copies interleave as in random traffic
        dat_gap_pct = 20;
        rsp_ready_pct = 80;
        rd_lat_min = (n % 2) ? 100 : 20;
        rd_lat_max = (n % 2) ? 150 : 40;
        step($urandom_range(6));
        rec_hold = 1'b0;
      end else if (n >= 4) begin
        gate_primed();
        gate_open();
      end
      quiesce(20000);
    end
  endtask

  // A victim of a line granted long ago arrives while records of another line of its set pass
  // through the engine. It must be taken (and written, when dirty) with no record of its own.
  task automatic t_victim_check_same_set();
    line_t line;
    line_t other;
    engine_defaults();
    for (int round = 0; round < 48 && !failed; round++) begin
      int offset;
      offset = round % 24;
      line = line_at(offset, 3 * (round / 24));
      other = line_at(offset, 3 * (round / 24) + 1);
      void'(way(line));
      void'(way(other));
      op_grant(line, 10, offset % 2 == 0);
      quiesce();
      // In the second half every read slot is taken, so the Fetch waits and sends the jobs
      // behind it back while the victim check is in the engine
      if (round >= 24) begin
        rd_lat_min = 150;
        rd_lat_max = 150;
        for (int k = 0; k < MIN_READS; k++) op_read(line_at(40 + k, round), 1'b1);
        while (rd_open < MIN_READS && !failed) step();
      end
      gate_close();
      op_read(other, 1'b0);
      rec(REC_INV, other);
      rec_grant(other, 5);
      op_home_write(line_at(offset, 3 * (round / 24) + 2));
      rec(REC_INV, other);
      rec_owner_snoop(other, DAT_INV_WB);
      rec_grant(other, 6);
      src_hold[10] = 1'b1;
      op_evict(line);
      gate_primed();
      gate_open();
      step(offset);
      src_hold[10] = 1'b0;
      quiesce();
      if (axi_get(line) !== exp_get(line))
        fail($sformatf("victim let go %0d cycles after the gate not written", offset));
      if (held_count() != 0) fail($sformatf("victim let go %0d cycles after the gate still held", offset));
      op_evict(other);
      rd_lat_min = 20;
      rd_lat_max = 40;
    end
  endtask

  // The opening of random seed 101, cut down and replayed cycle by cycle. HomeData of one line and
  // agent 5's VictimWB of another come first, then the HomeWrite and two grants of the second
  // line, the first owner's victim crossing its OwnerSnoop. Each record or copy flit is let go at
  // its offset below, and the records are shifted by up to three cycles against the copies,
  // because the simulators do not start the replay in the same phase.
  task automatic t_replay_early_victim();
    int rec_at[$] = '{4, 7, 8, 9, 10, 13};
    int flit_src[$] = '{HOME_SRC, HOME_SRC, 5, -1, 5};
    line_t home_line;
    line_t line;
    rec_gap_pct = 0;
    dat_gap_pct = 0;
    rsp_ready_pct = 100;
    for (int shift = -1; shift <= 2 && !failed; shift++) begin
      home_line = 46'h0000_1234_0006 + line_t'(shift + 1) * SF_SETS;
      line = 46'h0000_1234_004a + line_t'(shift + 1) * SF_SETS;
      rec_hold = 1'b1;
      for (int k = 0; k < SRCS; k++) src_hold[k] = 1'b1;
      op_home_write(home_line, 1'b1);
      op_grant(line, 5);
      cross_pct = 100;
      op_grant(line, 7);
      cross_pct = 0;
      for (int t = 0; t < 20; t++) begin
        @(negedge clk);
        rec_hold = 1'b1;
        foreach (rec_at[k]) if (rec_at[k] + shift == t) rec_hold = 1'b0;
        for (int k = 0; k < SRCS; k++) src_hold[k] = 1'b1;
        if (t < flit_src.size() && flit_src[t] >= 0) src_hold[flit_src[t]] = 1'b0;
      end
      rec_hold = 1'b0;
      for (int k = 0; k < SRCS; k++) src_hold[k] = 1'b0;
      quiesce(20000);
      op_evict(line);
      op_read(line, 1'b1);
      quiesce();
    end
  endtask

  // Agent 20's unmatched victim ages out in the middle of a burst in which OwnerSnoops take agent
  // 20's other copies from the same source list
  task automatic t_stale_drop_burst();
    line_t stray;
    engine_defaults();
    for (int k = 0; k < 8; k++) op_grant(line_at(30 + k, 0), 20);
    quiesce();
    stray = line_at(45, 3);
    copy(20, DAT_VICTIM_WB, stray, rand_line(), 1'b0, 1'b0);
    exp_ev[ERR_DAT_UNEXPECTED]++;
    while (!dat_empty() && !failed) step();
    step(20);

    gate_close();
    for (int k = 0; k < 14; k++) begin
      rec(REC_INV, line_at(k, 20));
      rec_grant(line_at(k, 20), k);
    end
    gate_primed();
    gate_open();
    wait_acked(rec_gen);
    if (got_ev[ERR_DAT_UNEXPECTED] != 0) fail("unmatched victim dropped before 48 records retired");

    gate_close();
    for (int k = 0; k < 8; k++) begin
      rec(REC_OWNER_SNOOP, line_at(30 + k, 0), 20);
      rec(REC_INV, line_at(k, 21));
      rec_grant(line_at(k, 21), k);
    end
    for (int k = 0; k < 8; k++) writeback(line_at(30 + (k * 3) % 8, 0), DAT_INV_WB);
    gate_primed();
    gate_open();
    quiesce();
    for (int k = 0; k < 8; k++) begin
      if (axi_get(line_at(30 + k, 0)) !== exp_get(line_at(30 + k, 0)))
        fail($sformatf("agent 20's copy of line %h not written", line_at(30 + k, 0)));
    end
    if (axi_img.exists(stray)) fail("unmatched victim written");
    all_owners_evict();
  endtask

  // A drain's snoops send copies that no record names. They fill the pool while a HomeWrite
  // waits for its HomeData, which then sits in DAT in behind the next such copy. Once Stop is in,
  // the copies that no record ahead of it names must go, and the copy that the OwnerSnoop behind
  // the HomeWrite needs must stay.
  task automatic t_drain_orphans();
    cross_pct = 0;
    op_grant(line_b, 5);
    quiesce();

    src_hold[HOME_SRC] = 1'b1;
    op_home_write(line_a, 1'b0);
    op_downgrade(line_b);
    wait_taken();
    drain_fill(line_c, 7, MIN_DESC - 1);

    // Without Stop every copy may still be named by a record to come
    step(2000);
    if (held_count() != MIN_DESC - 1) fail($sformatf("%0d copies held before Stop", held_count()));
    if (acked != rec_gen - 2) fail("the stream moved without the HomeData");
    no_events("before Stop");

    exp_ev[ERR_DAT_UNEXPECTED] += MIN_DESC - 1;
    rec(REC_STOP, line_a);
    src_hold[HOME_SRC] = 1'b0;
    wait_acked(rec_gen, 20000);
    step(SF_SETS + 20);
    if (axi_get(line_b) !== exp_get(line_b)) fail("the OwnerSnoop's copy of line b was not written");
  endtask

  // Fill the pool with drain copies of the given lines until DAT in waits, with the HomeData of
  // the HomeWrite ahead held at the home's source
  task automatic drain_fill(line_t first, int stride, int count);
    int start;
    for (int n = 0; n < count; n++) begin
      copy(n % AGENTS, (n % 2) ? DAT_DGD_WB : DAT_INV_WB, first + line_t'(n * stride), rand_line(),
           n % 3 == 0, 1'b0);
    end
    start = cyc;
    while (!(dat_valid && !dat_ready && pool_used() == MIN_DESC - 1) && !failed) begin
      step();
      if (cyc - start > 5000) fail($sformatf("DAT in never waited, %0d pool lines in use", pool_used()));
    end
  endtask

  // Once the stream has moved, every copy that got a line was logged and dropped, and the last
  // one may have arrived after Stop had retired
  task automatic drain_end(string why);
    int logged;
    int start;
    int sweeps;
    start = cyc;
    sweeps = 0;
    while (acked < rec_gen && !failed) begin
      step();
      if (u_min.sweep_start) sweeps++;
      if (cyc - start > 20000)
        fail($sformatf("%s: %0d of %0d records acknowledged after %0d cycles, %0d sweeps, %0d copies held, %0d pool lines in use",
                       why, acked, rec_gen, cyc - start, sweeps, held_count(), pool_used()));
    end
    if (failed) return;
    step(SF_SETS + 20);
    logged = got_ev[ERR_DAT_UNEXPECTED] - exp_ev[ERR_DAT_UNEXPECTED];
    if (logged < MIN_DESC - 1 || logged > MIN_DESC)
      fail($sformatf("%0d drain copies logged, expected %0d or %0d", logged, MIN_DESC - 1, MIN_DESC));
    exp_ev[ERR_DAT_UNEXPECTED] += logged;
  endtask

  // The drain copies are all of lines in the set of an Inv and a Grant behind the HomeWrite. The
  // sweep keeps every copy of that set, so the HomeData must still find a line some other way.
  task automatic t_drain_orphans_same_set();
    cross_pct = 0;
    src_hold[HOME_SRC] = 1'b1;
    op_home_write(line_a, 1'b0);
    op_grant(line_b, 7);
    wait_taken();
    drain_fill(line_b + line_t'(SF_SETS), SF_SETS, MIN_DESC);

    rec(REC_STOP, line_a);
    src_hold[HOME_SRC] = 1'b0;
    drain_end("HomeData kept out by drain copies of the Grant's set");
  endtask

  // The HomeWrite and 31 Invs fill the stream queue, so Stop stays at the home and no sweep can
  // start. The drain copies are all of line c's set, which no record names.
  task automatic t_drain_orphans_queue_full();
    cross_pct = 0;
    src_hold[HOME_SRC] = 1'b1;
    op_home_write(line_a, 1'b0);
    for (int n = 0; n < MIN_STREAM_QUEUE - 1; n++) rec(REC_INV, line_b + line_t'(n * SF_SETS));
    wait_taken();
    drain_fill(line_c, SF_SETS, MIN_DESC);

    rec(REC_STOP, line_a);
    src_hold[HOME_SRC] = 1'b0;
    step(2000);
    if (rec_taken != rec_gen - 1) fail("Stop was taken into a full stream queue");
    drain_end("Stop held at the home by a full stream queue");
  endtask

  // Memory takes no writes and victims fill the data pool to two free lines, then six Fills and
  // Fetches arrive back to back and must share what is left
  task automatic t_reads_pool_short();
    int fillers;
    int answers_then;
    engine_defaults();
    fillers = MIN_POOL_LINES - 2;
    for (int n = 0; n < fillers && !failed; n++) begin
      home_room(3);
      op_grant(line_at(n % 40, 1 + n / 40), n % 30);
    end
    quiesce();
    aw_pct = 0;
    for (int n = 0; n < fillers; n++) op_evict(line_at(n % 40, 1 + n / 40));
    while (!dat_empty() && !failed) step();
    step(100);
    $display("[%0d] pool lines in use before the reads: %0d", cyc, pool_used());
    answers_then = answers;
    gate_close();
    for (int k = 0; k < 6; k++) op_read(line_at(50 + k, 0), k % 2);
    gate_primed();
    gate_open();
    step(600);
    $display("[%0d] %0d of 6 reads answered with writes stalled", cyc, answers - answers_then);
    aw_pct = 100;
    quiesce();
    if (pool_peak > MIN_POOL_LINES) fail($sformatf("%0d pool lines in use", pool_peak));
  endtask

  // Records of the next period come right behind the MirrorAck of Stop, while the walk still
  // clears the entries that named agents 9 and 10
  task automatic t_stop_then_records();
    line_t first;
    line_t second;
    int answers_then;
    engine_defaults();
    first = line_at(8, 0);
    second = line_at(9, 0);
    op_grant(first, 9);
    op_grant(second, 10);
    quiesce();
    gate_close();
    for (int k = 0; k < 6; k++) begin
      rec(REC_INV, line_at(k, 30));
      rec_grant(line_at(k, 30), k);
    end
    rec(REC_STOP, line_a);
    gate_primed();
    gate_open();
    wait_acked(rec_gen);

    // Mirroring is off and on again: no agent holds a line, the late copies are not sent
    owner.delete();
    rec(REC_INV, first);
    rec_grant(first, 4);
    answers_then = answers;
    op_read(second, 1'b1);
    rec(REC_INV, line_at(8, 1));
    rec_grant(line_at(8, 1), 5);
    quiesce(4 * SF_SETS + 2000);
    if (answers != answers_then + 1) fail("Fill after Stop not answered");
    op_evict(first);
    op_evict(line_at(8, 1));
    quiesce();
  endtask

  // Random traffic in bursts behind the gate, so that jobs of few lines and agents meet in the
  // engine at one per cycle
  task automatic t_random_bursts();
    line_t line;
    int pick;
    engine_defaults();
    dat_gap_pct = 10;
    cross_pct = 30;
    wb_poison_pct = 2;
    poison_line(line_at(3, 1));
    for (int round = 0; round < 80 && !failed; round++) begin
      // A copy may be at most 48 records ahead of the record that takes it
      wait_acked(rec_gen);
      gate_close();
      for (int n = 0; n < 14 && rec_gen - acked <= HOME_AHEAD - 3; n++) begin
        line = line_at(1 + $urandom_range(7), $urandom_range(2));
        pick = $urandom_range(99);
        if (owner_of(line) >= 0) begin
          if (pick < 35) op_grant(line, $urandom_range(9), $urandom_range(3) != 0);
          else if (pick < 60) op_evict(line);
          else if (pick < 80) op_downgrade(line);
          else op_home_write(line, $urandom_range(1));
        end else begin
          if (pick < 45) op_grant(line, $urandom_range(9), $urandom_range(3) != 0);
          else if (pick < 65) op_read(line, 1'b1);
          else if (pick < 80) op_read(line, 1'b0);
          else op_home_write(line, $urandom_range(1));
        end
      end
      // Either every copy is in before the burst, or they stream in beside it
      gate_primed($urandom_range(1));
      gate_open();
      if ($urandom_range(3) == 0) quiesce();
    end
    all_owners_evict();
    quiesce();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Handover answered by the failover ports

  bit yield_seen;
  always @(posedge clk) begin
    if (rst_n && failover_yield === 1'b1) yield_seen = 1'b1;
    if (rst_n && $isunknown(failover_yield)) fail("failover yield unknown");
  end

  // Agent 7's victim keeps Handover from retiring for a while, and nothing may answer it meanwhile
  task automatic handover_behind_victim();
    op_grant(line_c, 7);
    quiesce();
    src_hold[7] = 1'b1;
    op_evict(line_c);
    for (int n = 0; n < 6; n++) op_grant(line_a + line_t'(n), n % 5);
    all_owners_evict();
    send_handover();
    wait_acked(hand_index - 1);
    handover_held(300, "agent 7's victim is awaited");
    if (yield_seen) fail("yield asserted before Handover could retire");
    if (refused != 0) fail("Handover refused before it could retire");
    src_hold[7] = 1'b0;
  endtask

  task automatic t_handover_accept();
    failover_busy = 1'b0;
    handover_behind_victim();
    handover_done();
    if (yield_seen) fail("yield asserted with no failover under way");
    if (axi_get(line_c) !== exp_get(line_c)) fail("promoted before agent 7's victim was written");
  endtask

  task automatic t_handover_refuse();
    int start;
    // This slice has the lower id. Credits pile up unsent, so the refusal carries several.
    failover_busy = 1'b1;
    refuse_expected = 1'b1;
    rsp_ready_pct = 10;
    handover_behind_victim();
    start = cyc;
    while (refused == 0 && !failed) begin
      step();
      if (promoted) fail("promoted with its own failover under way and the lower id");
      if (cyc - start > 5000) fail("watchdog: Handover neither refused nor retired");
    end
    step(200);
    if (promoted) fail("promoted after refusing Handover");
    if (yield_seen) fail("yield asserted by the slice with the lower id");
    if (axi_get(line_c) !== exp_get(line_c)) fail("agent 7's victim not written before the refusal");

    // The stream goes on from the sequence number after Handover
    rsp_ready_pct = 80;
    op_grant(line_b, 3);
    op_read(line_c, 1'b1);
    op_evict(line_b);
    op_read(line_b, 1'b0);
    quiesce();
    if (promoted) fail("promoted by records after a refused Handover");
  endtask

  task automatic t_handover_yield();
    int start;
    // This slice has the higher id (straps swapped before reset), so it yields until busy drops
    failover_busy = 1'b1;
    handover_behind_victim();
    start = cyc;
    while (failover_yield !== 1'b1 && !failed) begin
      step();
      if (cyc - start > 2000) fail("no yield once Handover could retire");
    end
    start = cyc;
    while (cyc - start < 500 && !failed) begin
      step();
      if (failover_yield !== 1'b1) fail("yield dropped while busy");
      if (promoted) fail("promoted while yielding");
      if (acked >= hand_index) fail("Handover acknowledged while yielding");
      if (refused != 0) fail("Handover refused by the slice with the higher id");
    end
    @(negedge clk);
    failover_busy = 1'b0;
    handover_done(200);
    step(2);
    if (failover_yield !== 1'b0) fail("yield still asserted after promotion");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Run

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("name=%s", report_name)) report_name = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    max_cycles = 2000000;
    cyc = 0;
    for (int c = 0; c < 64; c++) begin
      exp_ev[c] = 0;
      got_ev[c] = 0;
    end
    rec_hold = 1'b0;
    for (int s = 0; s < SRCS; s++) src_hold[s] = 1'b0;
    wb_poison_pct = 0;
    refuse_expected = 1'b0;
    refused = 0;
    yield_seen = 1'b0;
    order_check = 1'b0;
    gate_count = 0;
    if (test_name == "handover_yield") begin
      own_slice = 4'd3;
      partner_slice = 4'd2;
    end
    snp_flit = '0;
    dat_flit = '0;
    rst_n = 1'b0;
    step(5);
    @(negedge clk);
    rst_n = 1'b1;

    // Mirroring starts with a record. The home grants nothing early before the first MirrorAck,
    // so no copy of the new period comes ahead of it (see the turn_on_race test).
    if (test_name != "turn_on_race" && test_name != "home_data_early") begin
      rec(REC_OWNER_SNOOP, line_t'(46'h3f_0000_0000), 0);
      wait_acked(1);
    end

    case (test_name)
      "records_credits": t_records_credits();
      "worked_timeline": t_worked_timeline();
      "victim_before_grant": t_victim_before_grant();
      "victim_crosses_osnp": t_victim_crosses_osnp();
      "rule3_reads": t_rule3_reads();
      "fill_poison": t_fill_poison();
      "fetch_poison": t_fetch_poison();
      "home_write": t_home_write();
      "home_data_early": t_home_data_early();
      "bad_seq": t_bad_seq();
      "unmatched_copy": t_unmatched_copy();
      "stop_late": t_stop_late();
      "stop_during_read": t_stop_during_read();
      "memory_starved": t_memory_starved();
      "pool_bound": t_pool_bound();
      "reset_mid": t_reset_mid();
      "way_reuse": t_way_reuse();
      "handover": t_handover();
      "handover_write": t_handover_write();
      "handover_order": t_handover_order();
      "handover_lost": t_handover_lost();
      "handover_lost_invalid": t_handover_lost_invalid();
      "handover_lost_owned_bit": t_handover_lost_owned_bit();
      "owned_bit_scrub": t_owned_bit_scrub();
      "owned_bit_located": t_owned_bit_located();
      "owned_bit_double": t_owned_bit_double();
      "owned_check_bits": t_owned_check_bits();
      "owned_two_faults": t_owned_two_faults();
      "owned_double_lost_owner": t_owned_double_lost_owner();
      "promoted_late": t_promoted_late();
      "promoted_reset": t_promoted_reset();
      "turn_on_race": t_turn_on_race();
      "shadow_ecc": t_shadow_ecc();
      "read_overlap": t_read_overlap();
      "random": t_random();
      "stream_rate": t_stream_rate();
      "inv_grant_pairs": t_inv_grant_pairs();
      "same_set_back_to_back": t_same_set_back_to_back();
      "same_source_takes": t_same_source_takes();
      "wait_sendback": t_wait_sendback();
      "victim_in_grant": t_victim_in_grant();
      "read_behind_write": t_read_behind_write();
      "reset_engine": t_reset_engine();
      "random_bursts": t_random_bursts();
      "replay_early_victim": t_replay_early_victim();
      "victim_check_same_set": t_victim_check_same_set();
      "handover_lost_owned_field": t_handover_lost_owned_field();
      "handover_lost_valid_bit": t_handover_lost_valid_bit();
      "handover_invalid_owned": t_handover_invalid_owned();
      "reads_pool_short": t_reads_pool_short();
      "stop_then_records": t_stop_then_records();
      "stale_drop_burst": t_stale_drop_burst();
      "drain_orphans": t_drain_orphans();
      "drain_orphans_same_set": t_drain_orphans_same_set();
      "drain_orphans_queue_full": t_drain_orphans_queue_full();
      "sendback_early_victim": t_sendback_early_victim();
      "ecc_same_set": t_ecc_same_set();
      "handover_accept": t_handover_accept();
      "handover_refuse": t_handover_refuse();
      "handover_yield": t_handover_yield();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (!failed) quiesce();
    if (!failed) check_image();
    if (!failed && held_count() != 0) begin
      string sources;
      sources = "";
      for (int i = 0; i < MIN_DESC; i++) begin
        if (u_min.u_pool.held_q[i]) sources = {sources, $sformatf(" %0d", u_min.u_pool.src_q[i])};
      end
      fail($sformatf("%0d copies left in the pool, from sources%s", held_count(), sources));
    end
    if (!failed) begin
      for (int c = 0; c < 64; c++) begin
        if (got_ev[c] != exp_ev[c])
          fail($sformatf("%0d events of code %0d, expected %0d", got_ev[c], c, exp_ev[c]));
      end
    end
    if (!failed && rec_taken != rec_gen) fail("records left at the home");
    $display("stats: cycles %0d records %0d acks %0d answers %0d lines %0d pool peak %0d DAT stalls %0d reads open %0d",
             cyc, rec_gen, acks, answers, exp_img.num(), pool_peak, dat_stall_cycles, read_peak);
    if (failed) begin
      $display("TEST FAILED %s: %s", report_name, fail_reason);
      $error("test failed");
    end else begin
      $display("TEST PASSED %s", report_name);
    end
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cyc > max_cycles && !failed) begin
      fail("watchdog: cycle limit");
      $display("TEST FAILED %s: %s", report_name, fail_reason);
      $finish;
    end
  end

endmodule
