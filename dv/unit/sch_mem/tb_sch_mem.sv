// Memory master and data buffer testbench with an AXI4 slave model and a reference image

module tb_sch_mem;
  `include "sch_params.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"
  `include "sch_hash.vh"

  localparam KEY_W = LINE_ADDR_W + 1;
  localparam LINE_BITS = LINE_BYTES * 8;
  localparam TAGS = 256;
  localparam MIRROR_TAG_BASE = 128;
  localparam POOL_LINES = 64;

  // Op kinds and states
  localparam K_HRD = 0;
  localparam K_HWR = 1;
  localparam K_MRD = 2;
  localparam K_MWR = 3;
  localparam K_HAM = 4;
  localparam S_FREE = 0;
  localparam S_ALLOC = 1;
  localparam S_PRE = 2;
  localparam S_REQ = 3;
  localparam S_MEM = 4;
  localparam S_POST = 5;
  localparam S_CHECK = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------------------------
  // DUT signals
  logic [TIMER_W-1:0] starve_bound;
  logic ar_hold;
  wire dbuf_ar_hold;
  wire mem_ar_hold = ar_hold || dbuf_ar_hold;
  logic promoted;
  localparam [SLICE_W-1:0] PARTNER = 4'd9;
  wire mem_pipe_rd_ok;
  wire pipe_mem_rd_s4;
  logic [LINE_ADDR_W-1:0] p_line;
  logic p_mirror;
  logic [MEM_TAG_W-1:0] p_tag;
  logic [MEM_CLASS_W-1:0] p_class;
  logic trk_rd_valid;
  wire trk_rd_ready;
  logic [KEY_W-1:0] trk_rd_key;
  logic [DBUF_W-1:0] trk_rd_buf;
  logic [MEM_TAG_W-1:0] trk_rd_tag;
  logic [MEM_CLASS_W-1:0] trk_rd_class;
  logic min_rd_valid;
  wire min_rd_ready;
  logic [KEY_W-1:0] min_rd_key;
  logic [DBUF_W-1:0] min_rd_buf;
  logic [MEM_TAG_W-1:0] min_rd_tag;
  logic [MEM_CLASS_W-1:0] min_rd_class;
  logic trk_wr_valid;
  wire trk_wr_ready;
  logic [KEY_W-1:0] trk_wr_key;
  logic [DBUF_W-1:0] trk_wr_buf;
  logic [MEM_TAG_W-1:0] trk_wr_tag;
  logic [MEM_CLASS_W-1:0] trk_wr_class;
  logic [MASK_W-1:0] trk_wr_strb;
  logic trk_wr_poison;
  logic trk_wr_free;
  logic min_wr_valid;
  wire min_wr_ready;
  logic [KEY_W-1:0] min_wr_key;
  logic [DBUF_W-1:0] min_wr_buf;
  logic [MEM_TAG_W-1:0] min_wr_tag;
  logic [MEM_CLASS_W-1:0] min_wr_class;
  logic [MASK_W-1:0] min_wr_strb;
  logic min_wr_poison;
  logic min_wr_free;

  wire stream_valid;
  wire stream_pool;
  wire [DBUF_W-1:0] stream_line;
  wire [BEAT_W-1:0] stream_beat;
  wire [DATA_W-1:0] stream_data;
  wire stream_poison;
  wire wread_valid;
  wire wread_pool;
  wire [DBUF_W-1:0] wread_line;
  wire [BEAT_W-1:0] wread_beat;
  wire wread_ready;
  wire [DATA_W-1:0] wread_data;
  wire wread_poison;

  wire trk_rd_done;
  wire [MEM_TAG_W-1:0] trk_rd_done_tag;
  wire [DBUF_W-1:0] trk_rd_done_buf;
  wire trk_rd_done_poisoned;
  wire min_rd_done;
  wire [MEM_TAG_W-1:0] min_rd_done_tag;
  wire [DBUF_W-1:0] min_rd_done_buf;
  wire min_rd_done_poisoned;
  wire trk_wr_done;
  wire [MEM_TAG_W-1:0] trk_wr_done_tag;
  wire trk_wr_done_error;
  wire min_wr_done;
  wire [MEM_TAG_W-1:0] min_wr_done_tag;
  wire min_wr_done_error;
  wire [DBUF_LINES-1:0] mem_free_vec;
  wire [DBUF_LINES-1:0] pool_free_vec;
  wire err_valid;
  wire [ERR_EVENT_W-1:0] err_event;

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

  // Data buffer side
  wire dbuf_pipe_avail;
  wire dbuf_pipe_avail_dat_wait;
  wire [DBUF_W-1:0] dbuf_pipe_line;
  wire pipe_dbuf_alloc_s4;
  wire pipe_dbuf_alloc_dat_wait_s4;
  wire dbuf_ing_avail;
  wire [DBUF_W-1:0] dbuf_ing_line;
  wire ing_dbuf_alloc;
  logic [DBUF_LINES-1:0] trk_free_vec;
  logic [DBUF_LINES-1:0] ing_free_vec;
  logic [DBUF_LINES-1:0] egr_free_vec;
  logic [DBUF_LINES-1:0] dat_wait_done_vec;
  logic ing_valid;
  wire ing_ready;
  logic [DBUF_W-1:0] ing_line;
  logic [BEAT_W-1:0] ing_beat;
  logic [DATA_W-1:0] ing_data;
  logic [BEAT_BYTES-1:0] ing_be;
  logic ing_merge;
  logic ing_poison;
  logic amo_wr_valid;
  wire amo_wr_ready;
  logic [DBUF_W-1:0] amo_wr_line;
  logic [BEAT_W-1:0] amo_wr_beat;
  logic [DATA_W-1:0] amo_wr_data;
  logic [BEAT_BYTES-1:0] amo_wr_be;
  wire egr_valid;
  wire egr_ready;
  wire [DBUF_W-1:0] egr_line;
  wire [BEAT_W-1:0] egr_beat;
  wire [DATA_W-1:0] egr_data;
  wire egr_poison;
  logic egr_valid_q;
  logic [DBUF_W-1:0] egr_line_q;
  logic [BEAT_W-1:0] egr_beat_q;
  logic amo_rd_valid;
  wire amo_rd_ready;
  logic [DBUF_W-1:0] amo_rd_line;
  logic [BEAT_W-1:0] amo_rd_beat;
  wire [DATA_W-1:0] amo_rd_data;
  wire amo_rd_poison;
  wire dbuf_wread_ready;
  wire [DATA_W-1:0] dbuf_wread_data;
  wire dbuf_wread_poison;

  // Port A is shared by S4 reads and plain allocations
  logic p_want;
  logic a_want;
  logic a_dw;
  logic b_want;
  assign pipe_mem_rd_s4 = p_want && mem_pipe_rd_ok && dbuf_pipe_avail;
  wire a_fire = a_want && dbuf_pipe_avail && (!a_dw || dbuf_pipe_avail_dat_wait);
  assign pipe_dbuf_alloc_s4 = pipe_mem_rd_s4 || a_fire;
  assign pipe_dbuf_alloc_dat_wait_s4 = a_fire && a_dw;
  assign ing_dbuf_alloc = b_want && dbuf_ing_avail;

  // Egress: in first-beat mode beat 0 is read in the cycle of the completion
  logic first_beat_mode;
  wire  first_beat_read = first_beat_mode && trk_rd_done;
  assign egr_valid = first_beat_read || egr_valid_q;
  assign egr_line  = first_beat_read ? trk_rd_done_buf : egr_line_q;
  assign egr_beat  = first_beat_read ? 1'b0 : egr_beat_q;

  // Mirror pool model: one-cycle reads, writes from the R stream
  logic [DATA_W-1:0] pool_data[POOL_LINES*2];
  logic pool_psn[POOL_LINES];
  logic pool_ready;
  logic [DATA_W-1:0] pool_rd_data;
  logic pool_rd_poison;
  logic wread_pool_q;
  assign wread_ready  = wread_pool ? pool_ready : dbuf_wread_ready;
  assign wread_data   = wread_pool_q ? pool_rd_data : dbuf_wread_data;
  assign wread_poison = wread_pool_q ? pool_rd_poison : dbuf_wread_poison;

  sch_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .ras_mem_starve_bound(starve_bound),
      .dbuf_mem_ar_hold(mem_ar_hold),
      .min_promoted(promoted),
      .strap_partner_id(PARTNER),
      .mem_pipe_rd_ok(mem_pipe_rd_ok),
      .pipe_mem_rd_s4(pipe_mem_rd_s4),
      .pipe_mem_rd_line_addr_s4(p_line),
      .pipe_mem_rd_mirror_s4(p_mirror),
      .pipe_mem_rd_buf_s4(dbuf_pipe_line),
      .pipe_mem_rd_tag_s4(p_tag),
      .pipe_mem_rd_class_s4(p_class),
      .trk_mem_rd_valid(trk_rd_valid),
      .mem_trk_rd_ready(trk_rd_ready),
      .trk_mem_rd_line_addr(trk_rd_key[LINE_ADDR_W-1:0]),
      .trk_mem_rd_mirror(trk_rd_key[LINE_ADDR_W]),
      .trk_mem_rd_buf(trk_rd_buf),
      .trk_mem_rd_tag(trk_rd_tag),
      .trk_mem_rd_class(trk_rd_class),
      .min_mem_rd_valid(min_rd_valid),
      .mem_min_rd_ready(min_rd_ready),
      .min_mem_rd_line_addr(min_rd_key[LINE_ADDR_W-1:0]),
      .min_mem_rd_mirror(min_rd_key[LINE_ADDR_W]),
      .min_mem_rd_buf(min_rd_buf),
      .min_mem_rd_tag(min_rd_tag),
      .min_mem_rd_class(min_rd_class),
      .trk_mem_wr_valid(trk_wr_valid),
      .mem_trk_wr_ready(trk_wr_ready),
      .trk_mem_wr_line_addr(trk_wr_key[LINE_ADDR_W-1:0]),
      .trk_mem_wr_mirror(trk_wr_key[LINE_ADDR_W]),
      .trk_mem_wr_buf(trk_wr_buf),
      .trk_mem_wr_tag(trk_wr_tag),
      .trk_mem_wr_class(trk_wr_class),
      .trk_mem_wr_strb(trk_wr_strb),
      .trk_mem_wr_poison(trk_wr_poison),
      .trk_mem_wr_free(trk_wr_free),
      .min_mem_wr_valid(min_wr_valid),
      .mem_min_wr_ready(min_wr_ready),
      .min_mem_wr_line_addr(min_wr_key[LINE_ADDR_W-1:0]),
      .min_mem_wr_mirror(min_wr_key[LINE_ADDR_W]),
      .min_mem_wr_buf(min_wr_buf),
      .min_mem_wr_tag(min_wr_tag),
      .min_mem_wr_class(min_wr_class),
      .min_mem_wr_strb(min_wr_strb),
      .min_mem_wr_poison(min_wr_poison),
      .min_mem_wr_free(min_wr_free),
      .mem_dbuf_wr_valid(stream_valid),
      .mem_dbuf_wr_pool(stream_pool),
      .mem_dbuf_wr_line(stream_line),
      .mem_dbuf_wr_beat(stream_beat),
      .mem_dbuf_wr_data(stream_data),
      .mem_dbuf_wr_poison(stream_poison),
      .mem_dbuf_rd_valid(wread_valid),
      .mem_dbuf_rd_pool(wread_pool),
      .mem_dbuf_rd_line(wread_line),
      .mem_dbuf_rd_beat(wread_beat),
      .dbuf_mem_rd_ready(wread_ready),
      .dbuf_mem_rd_data(wread_data),
      .dbuf_mem_rd_poison(wread_poison),
      .mem_trk_rd_done(trk_rd_done),
      .mem_trk_rd_tag(trk_rd_done_tag),
      .mem_trk_rd_buf(trk_rd_done_buf),
      .mem_trk_rd_poisoned(trk_rd_done_poisoned),
      .mem_min_rd_done(min_rd_done),
      .mem_min_rd_tag(min_rd_done_tag),
      .mem_min_rd_buf(min_rd_done_buf),
      .mem_min_rd_poisoned(min_rd_done_poisoned),
      .mem_trk_wr_done(trk_wr_done),
      .mem_trk_wr_tag(trk_wr_done_tag),
      .mem_trk_wr_error(trk_wr_done_error),
      .mem_min_wr_done(min_wr_done),
      .mem_min_wr_tag(min_wr_done_tag),
      .mem_min_wr_error(min_wr_done_error),
      .mem_dbuf_free(mem_free_vec),
      .mem_min_free(pool_free_vec),
      .mem_ras_err_valid(err_valid),
      .mem_ras_err_event(err_event),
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

  sch_dbuf u_dbuf (
      .clk(clk),
      .rst_n(rst_n),
      .dbuf_pipe_avail(dbuf_pipe_avail),
      .dbuf_pipe_avail_dat_wait(dbuf_pipe_avail_dat_wait),
      .dbuf_pipe_line(dbuf_pipe_line),
      .pipe_dbuf_alloc_s4(pipe_dbuf_alloc_s4),
      .pipe_dbuf_alloc_dat_wait_s4(pipe_dbuf_alloc_dat_wait_s4),
      .dbuf_ing_avail(dbuf_ing_avail),
      .dbuf_ing_line(dbuf_ing_line),
      .ing_dbuf_want(b_want),
      .ing_dbuf_alloc(ing_dbuf_alloc),
      .trk_dbuf_free(trk_free_vec),
      .mem_dbuf_free(mem_free_vec),
      .ing_dbuf_free(ing_free_vec),
      .egr_dbuf_free(egr_free_vec),
      .trk_dbuf_dat_wait_done(dat_wait_done_vec),
      .dbuf_mem_ar_hold(dbuf_ar_hold),
      .mem_dbuf_wr_valid(stream_valid && !stream_pool),
      .mem_dbuf_wr_line(stream_line),
      .mem_dbuf_wr_beat(stream_beat),
      .mem_dbuf_wr_data(stream_data),
      .mem_dbuf_wr_poison(stream_poison),
      .ing_dbuf_wr_valid(ing_valid),
      .dbuf_ing_wr_ready(ing_ready),
      .ing_dbuf_wr_line(ing_line),
      .ing_dbuf_wr_beat(ing_beat),
      .ing_dbuf_wr_data(ing_data),
      .ing_dbuf_wr_be(ing_be),
      .ing_dbuf_wr_merge(ing_merge),
      .ing_dbuf_wr_poison(ing_poison),
      .amo_dbuf_wr_valid(amo_wr_valid),
      .dbuf_amo_wr_ready(amo_wr_ready),
      .amo_dbuf_wr_line(amo_wr_line),
      .amo_dbuf_wr_beat(amo_wr_beat),
      .amo_dbuf_wr_data(amo_wr_data),
      .amo_dbuf_wr_be(amo_wr_be),
      .egr_dbuf_rd_valid(egr_valid),
      .dbuf_egr_rd_ready(egr_ready),
      .egr_dbuf_rd_line(egr_line),
      .egr_dbuf_rd_beat(egr_beat),
      .dbuf_egr_rd_data(egr_data),
      .dbuf_egr_rd_poison(egr_poison),
      .mem_dbuf_rd_valid(wread_valid && !wread_pool),
      .dbuf_mem_rd_ready(dbuf_wread_ready),
      .mem_dbuf_rd_line(wread_line),
      .mem_dbuf_rd_beat(wread_beat),
      .dbuf_mem_rd_data(dbuf_wread_data),
      .dbuf_mem_rd_poison(dbuf_wread_poison),
      .amo_dbuf_rd_valid(amo_rd_valid),
      .dbuf_amo_rd_ready(amo_rd_ready),
      .amo_dbuf_rd_line(amo_rd_line),
      .amo_dbuf_rd_beat(amo_rd_beat),
      .dbuf_amo_rd_data(amo_rd_data),
      .dbuf_amo_rd_poison(amo_rd_poison)
  );

  // ---------------------------------------------------------------------------------------------
  // Random numbers, identical in every simulator
  int unsigned rng_state;
  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction
  function automatic bit chance(int pct);
    return int'(rnd() % 100) < pct;
  endfunction
  function automatic int pick(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction
  function automatic logic [DATA_W-1:0] rnd_beat();
    logic [DATA_W-1:0] v;
    for (int w = 0; w < DATA_W / 32; w++) v[w*32+:32] = rnd();
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Test configuration
  string test_name;
  string report_name;
  int seed;
  int n_ops;
  int max_cycles;
  int w_hrd, w_hwr, w_mrd, w_mwr, w_ham;
  int gen_pct;
  int max_active;
  int p_pct;
  int pre_pct, post_pct, amo_pct, amo_rd_pct, merge_pct, partial_strb_pct;
  int ar_ready_pct, aw_ready_pct, w_ready_pct, r_gap_pct, b_gap_pct, pool_ready_pct;
  int egr_gap_pct, ing_gap_pct;
  int rd_lat_min, rd_lat_max, wr_lat_min, wr_lat_max;
  int poison_pct, slverr_pct, decerr_pct, berr_pct, wpoison_pct, dat_poison_pct;
  int full_be_pct;
  int poison_replaced;
  int nkeys;
  int recovery_pct;
  int free_on_done_pct;
  int dw_hold;
  int dw_pct;
  int b_stall_until;
  bit r_stall;
  int r_stall_cycle = -1;
  int via_b_pct;
  int aw_mirror_stall;
  int ar_mirror_stall;
  int ar_hold_pct;
  int ar_hold_left;
  bit directed;
  bit check_starve;
  bit check_wrap;

  // Wrap tests, below
  localparam STAMP_RANGE = 1 << (TIMER_W + 1);
  localparam WRAP_HOMES = 4;
  int wrap_kind;
  int wrap_phase;
  int wrap_mirror;
  int wrap_homes[$];
  int wrap_open_at;
  int wrap_wait;
  bit chan_hold;
  bit line_block;
  bit order_test;
  bit unissued_test;
  bit turn_test;
  int block_write;
  int block_read;
  bit check_full;
  bit check_first_beat;
  bit check_same_line;
  bit check_merge;
  bit check_poison;
  bit check_replaced;

  // ---------------------------------------------------------------------------------------------
  // Failure reporting
  int cyc;
  bit failed;
  string fail_reason;
  task automatic fail(string why);
    if (!failed) begin
      failed = 1'b1;
      fail_reason = why;
      $display("[%0d] FAIL: %s", cyc, why);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference and slave images. The reference follows request order, the slave applies writes
  // when it sends B.
  logic [LINE_BITS-1:0] ref_img[logic [KEY_W-1:0]];
  logic [1:0] ref_psn[logic [KEY_W-1:0]];
  logic [LINE_BITS-1:0] slv_img[logic [KEY_W-1:0]];
  logic [1:0] slv_psn[logic [KEY_W-1:0]];
  logic [KEY_W-1:0] keys[$];
  int key_rd_active[logic [KEY_W-1:0]];
  int key_wr_unaccepted[logic [KEY_W-1:0]];
  int key_wr_open[logic [KEY_W-1:0]];

  function automatic logic [LINE_BITS-1:0] line_init(logic [KEY_W-1:0] key);
    logic [LINE_BITS-1:0] v;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      v[w*32+:32] = key[31:0] * 32'h9E3779B1 ^ (w * 32'h85EBCA6B) ^ {17'd0, key[KEY_W-1:32]};
    end
    return v;
  endfunction

  function automatic logic [LINE_BITS-1:0] ref_get(logic [KEY_W-1:0] key);
    if (!ref_img.exists(key)) begin
      ref_img[key] = line_init(key);
      ref_psn[key] = 2'b00;
    end
    return ref_img[key];
  endfunction

  function automatic logic [LINE_BITS-1:0] slv_get(logic [KEY_W-1:0] key);
    if (!slv_img.exists(key)) begin
      slv_img[key] = line_init(key);
      slv_psn[key] = 2'b00;
    end
    return slv_img[key];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Data buffer model, written from the buffer's rules
  logic [LINE_BITS-1:0] dm_data[DBUF_LINES];
  logic [LINE_BYTES-1:0] dm_mask[DBUF_LINES];
  logic [LINE_BYTES-1:0] dm_known[DBUF_LINES];
  bit dm_fill_psn[DBUF_LINES][2];
  bit dm_mark_psn[DBUF_LINES][2];
  bit dm_busy[DBUF_LINES];
  bit dm_dw[DBUF_LINES];
  int dm_owner[DBUF_LINES];
  bit pool_busy[POOL_LINES];
  int pool_owner[POOL_LINES];

  function automatic int dm_free_count();
    int n = 0;
    for (int l = 0; l < DBUF_LINES; l++) if (!dm_busy[l]) n++;
    return n;
  endfunction
  function automatic int dm_dw_count();
    int n = 0;
    for (int l = 0; l < DBUF_LINES; l++) if (dm_dw[l]) n++;
    return n;
  endfunction

  task automatic dm_alloc(int line, int tag, bit dw);
    if (dm_busy[line]) fail($sformatf("line %0d handed out while in use", line));
    dm_busy[line] = 1'b1;
    dm_dw[line] = dw;
    dm_mask[line] = '0;
    dm_known[line] = '0;
    dm_fill_psn[line] = '{1'b0, 1'b0};
    dm_mark_psn[line] = '{1'b0, 1'b0};
    dm_owner[line] = tag;
  endtask

  task automatic dm_release(int line);
    if (!dm_busy[line]) fail($sformatf("line %0d freed while free", line));
    dm_busy[line] = 1'b0;
    dm_dw[line] = 1'b0;
    dm_owner[line] = -1;
  endtask

  // A line reads poisoned when either poison bit of either beat is set
  function automatic bit dm_line_poison(int line);
    return dm_fill_psn[line][0] || dm_fill_psn[line][1] || dm_mark_psn[line][0] ||
        dm_mark_psn[line][1];
  endfunction

  // Memory data fills bytes not yet written and leaves the mask alone. A fill that writes a byte
  // sets the beat's fill poison to its own.
  task automatic dm_fill(int line, int beat, logic [DATA_W-1:0] data, bit psn);
    bit wrote = 1'b0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      int idx = beat * BEAT_BYTES + b;
      if (!dm_mask[line][idx]) begin
        dm_data[line][idx*8+:8] = data[b*8+:8];
        dm_known[line][idx] = 1'b1;
        wrote = 1'b1;
      end
    end
    if (wrote) dm_fill_psn[line][beat] = psn;
  endtask

  task automatic dm_write(int line, int beat, logic [DATA_W-1:0] data, logic [BEAT_BYTES-1:0] be,
                          bit merge, bit psn);
    logic [BEAT_BYTES-1:0] old = dm_mask[line][beat*BEAT_BYTES+:BEAT_BYTES];
    bit wrote = 1'b0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      int idx = beat * BEAT_BYTES + b;
      if (be[b] && !(merge && dm_mask[line][idx])) begin
        dm_data[line][idx*8+:8] = data[b*8+:8];
        dm_known[line][idx] = 1'b1;
        wrote = 1'b1;
      end
      if (be[b]) dm_mask[line][idx] = 1'b1;
    end
    // A merge that fills every unmarked byte is a fill, and one that leaves some keeps its poison
    // with the marked bytes. Other writes clear the fill poison once the beat is marked in full,
    // alone or, unless a fill marked it in full before, with the bytes marked before.
    if (merge && (&(old | be))) begin
      if (wrote) dm_fill_psn[line][beat] = psn;
    end else if (merge) begin
      if (wrote && psn) dm_mark_psn[line][beat] = 1'b1;
    end else if (&be) begin
      if (dm_fill_psn[line][beat]) poison_replaced++;
      dm_fill_psn[line][beat] = 1'b0;
      dm_mark_psn[line][beat] = psn;
    end else begin
      if (!(&old) && (&(old | be)) && dm_fill_psn[line][beat]) poison_replaced++;
      if (!(&old) && (&(old | be))) dm_fill_psn[line][beat] = 1'b0;
      if (psn && (|be)) dm_mark_psn[line][beat] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Ops, one per tag
  int op_kind[TAGS];
  int op_state[TAGS];
  logic [KEY_W-1:0] op_key[TAGS];
  int op_buf[TAGS];
  bit op_via_p[TAGS];
  bit op_via_b[TAGS];
  bit op_dw[TAGS];
  bit op_post[TAGS];
  bit op_amo[TAGS];
  bit op_amo_rd[TAGS];
  int op_pending[TAGS];
  logic [MASK_W-1:0] op_strb[TAGS];
  bit op_poison[TAGS];
  bit op_free[TAGS];
  logic [MEM_CLASS_W-1:0] op_class[TAGS];
  int op_t_accept[TAGS];
  int op_t_issue[TAGS];
  int free_tags_home[$];
  int free_tags_mirror[$];
  int active_ops;
  int ops_started;

  // Promotion test: ops per kind of line, before and after the change
  int promote_at;
  int partner_before;
  int partner_after;
  int own_after;
  int mirror_after;
  int mirror_copy_reads;
  bit mirror_written[logic [KEY_W-1:0]];
  int ops_done;

  // Pending work queues
  typedef struct packed {
    logic [7:0] tag;
    logic [DBUF_W-1:0] line;
    logic beat;
    logic [DATA_W-1:0] data;
    logic [BEAT_BYTES-1:0] be;
    logic merge;
    logic poison;
  } dat_item_t;
  typedef struct packed {
    logic [7:0] tag;
    logic [DBUF_W-1:0] line;
    logic beat;
  } rd_item_t;
  int q_p[$];
  int q_alloc_a[$];
  int q_alloc_b[$];
  dat_item_t q_ing[$];
  dat_item_t q_amo_wr[$];
  int q_trk_rd[$];
  int q_min_rd[$];
  int q_trk_wr[$];
  int q_min_wr[$];
  rd_item_t q_egr[$];
  rd_item_t q_amo_rd[$];
  int q_free[$];
  int q_dw_done[$];

  // Reads in flight on the buffer read ports
  bit egr_pend;
  rd_item_t egr_pend_item;
  logic [DATA_W-1:0] egr_pend_exp;
  logic [BEAT_BYTES-1:0] egr_pend_known;
  bit egr_pend_psn;
  bit amo_pend;
  rd_item_t amo_pend_item;
  logic [DATA_W-1:0] amo_pend_exp;
  logic [BEAT_BYTES-1:0] amo_pend_known;
  bit amo_pend_psn;
  bit pool_pend;
  int pool_pend_line;
  int pool_pend_beat;

  // ---------------------------------------------------------------------------------------------
  // AXI slave model state
  typedef struct {
    int id;
    logic [KEY_W-1:0] key;
    int ready_at;
    int beat;
    bit psn_acc;
  } slv_rd_t;
  typedef struct {
    int id;
    logic [KEY_W-1:0] key;
  } slv_aw_t;
  typedef struct {
    logic [DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    bit last;
    bit user;
  } slv_w_t;
  typedef struct {
    int id;
    logic [KEY_W-1:0] key;
    logic [LINE_BITS-1:0] data;
    logic [MASK_W-1:0] strb;
    logic [1:0] user;
    int ready_at;
    logic [1:0] resp;
  } slv_b_t;
  typedef struct {
    logic [KEY_W-1:0] key;
    int beat;
    logic [DATA_W-1:0] data;
    bit poison;
  } sent_beat_t;
  typedef struct {
    logic [ERR_CODE_W-1:0] code;
    logic [ADDR_W-1:0] addr;
  } exp_event_t;
  slv_rd_t slv_rd[$];
  slv_aw_t slv_aw[$];
  slv_w_t slv_w[$];
  slv_b_t slv_b[$];
  sent_beat_t sent_beats[$];
  exp_event_t exp_events[$];
  bit slv_rd_psn[logic [KEY_W-1:0]];
  bit r_busy;
  int r_idx_id;
  int b_busy;
  int rd_open;
  int wr_open;
  int max_rd_open;
  int max_wr_open;
  bit ar_id_used[64];
  bit aw_id_used[64];
  int b_err_count;
  int wr_err_done_count;
  int event_count[64];
  int same_line_overlaps;
  int rmw_writes;
  int first_beat_checks;
  int ar_latency_checks;
  int mirror_waits;
  int mirror_wait_max;
  int mirror_wait_bounded;
  int home_wait_sum;
  int home_waits;
  int p_check_cycle;
  logic [KEY_W-1:0] p_check_key;
  bit ar_hold_last;
  int ar_hold_waits;
  int dbuf_hold_cycles;
  int last_r_cycle[logic [KEY_W-1:0]];
  int dw_peak;
  int b_first_seen = 0;
  int dw_cap_cycle = -1;

  // ---------------------------------------------------------------------------------------------
  // Slave: AR, R
  task automatic slave_ar_r();
    if (arvalid && arready) begin
      slv_rd_t e;
      if (arlen != AXI_LINE_LEN || arsize != AXI_BEAT_SIZE || arburst != AXI_BURST_INCR)
        fail("AR is not a one-line INCR burst");
      if (araddr[LINE_OFS_W-1:0] != 0) fail("AR address not line aligned");
      if (ar_id_used[arid]) fail($sformatf("ARID %0d reused while open", arid));
      ar_id_used[arid] = 1'b1;
      e.id = arid;
      e.key = araddr[AXI_ADDR_W-1:LINE_OFS_W];
      e.ready_at = cyc + pick(rd_lat_min, rd_lat_max);
      e.beat = 0;
      e.psn_acc = 1'b0;
      slv_rd.push_back(e);
      rd_open++;
      if (rd_open > max_rd_open) max_rd_open = rd_open;
      if (rd_open > MEM_READS) fail("more than 32 reads open");
    end

    // R beat accepted
    if (rvalid && rready) begin
      int k = -1;
      for (int j = 0; j < slv_rd.size(); j++) if (slv_rd[j].id == int'(rid)) k = j;
      if (k < 0) fail("R beat of unknown id");
      else begin
        sent_beat_t s;
        s.key = slv_rd[k].key;
        s.beat = slv_rd[k].beat;
        s.data = rdata;
        s.poison = ruser || rresp[1];
        sent_beats.push_back(s);
        slv_rd[k].psn_acc = slv_rd[k].psn_acc || s.poison;
        if (s.poison) begin
          exp_event_t ev;
          ev.code = (rresp == AXI_RESP_DECERR) ? ERR_MEM_DECERR :
              (rresp == AXI_RESP_SLVERR) ? ERR_MEM_SLVERR : ERR_MEM_POISON;
          ev.addr = {s.key[LINE_ADDR_W-1:0], {LINE_OFS_W{1'b0}}};
          exp_events.push_back(ev);
        end
        if (rlast) begin
          slv_rd_psn[slv_rd[k].key] = slv_rd[k].psn_acc;
          last_r_cycle[slv_rd[k].key] = cyc;
          ar_id_used[slv_rd[k].id] = 1'b0;
          slv_rd.delete(k);
          rd_open--;
        end else begin
          slv_rd[k].beat = 1;
        end
      end
      r_busy = 1'b0;
    end
  endtask

  task automatic slave_r_drive();
    if (!r_busy && !r_stall && !chance(r_gap_pct)) begin
      int cand[$];
      for (int j = 0; j < slv_rd.size(); j++) if (slv_rd[j].ready_at <= cyc) cand.push_back(j);
      if (cand.size() > 0) begin
        int k = cand[rnd()%cand.size()];
        logic [LINE_BITS-1:0] line = slv_get(slv_rd[k].key);
        bit inj_psn = chance(poison_pct);
        int e = int'(rnd() % 100);
        r_busy = 1'b1;
        rvalid <= 1'b1;
        rid <= slv_rd[k].id[AXI_ID_W-1:0];
        rdata <= line[slv_rd[k].beat*DATA_W+:DATA_W];
        rlast <= (slv_rd[k].beat == 1);
        ruser <= slv_psn[slv_rd[k].key][slv_rd[k].beat] || inj_psn;
        rresp <= (e < decerr_pct) ? AXI_RESP_DECERR :
            (e < decerr_pct + slverr_pct) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else begin
        rvalid <= 1'b0;
      end
    end else if (!r_busy) begin
      rvalid <= 1'b0;
    end
  endtask

  // A line is free for an issue decision when no write of it was open in the decision cycle, two
  // cycles before the AR or AW is seen here. The counts below are as of the last cycle, so a
  // write whose B was seen last cycle still held the line then.
  int key_b_cyc[logic [KEY_W-1:0]];
  function automatic bit line_held(logic [KEY_W-1:0] key);
    return (key_wr_open.exists(key) && key_wr_open[key] > 0) ||
        (key_b_cyc.exists(key) && key_b_cyc[key] == cyc - 1);
  endfunction

  // A waiting write is held by an older write of its line that is still open
  function automatic bit write_held(int t);
    if (key_b_cyc.exists(op_key[t]) && key_b_cyc[op_key[t]] == cyc - 1) return 1'b1;
    for (int w = 0; w < TAGS; w++) begin
      if (w != t && op_state[w] == S_MEM && (op_kind[w] == K_HWR || op_kind[w] == K_MWR) &&
          op_key[w] == op_key[t] && op_t_accept[w] < op_t_accept[t])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit mirror_class(int t);
    return op_class[t] == MEM_CLASS_MIRROR;
  endfunction

  // New AR on the bus: S4 latency, the class order and the starvation rule. Each class issues
  // its oldest read whose line is free.
  bit ar_prev_valid;
  bit ar_prev_hs;
  int aw_wait;
  int ar_wait;
  // A starved mirror request gives home the next turn, so a home request may pass a starved one
  // when a starved one has gone since the last home request of its channel
  bit ar_home_turn;
  bit aw_home_turn;
  int home_rd_past_starved;
  int home_wr_past_starved;
  task automatic observe_ar_presentation();
    bit fresh = arvalid && (!ar_prev_valid || ar_prev_hs);
    logic [KEY_W-1:0] key = araddr[AXI_ADDR_W-1:LINE_OFS_W];
    int oldest_free = -1;
    int t_found = -1;
    bit held = ar_hold_last;
    ar_prev_valid = arvalid;
    ar_prev_hs = arvalid && arready;
    ar_hold_last = mem_ar_hold;
    if (dbuf_ar_hold) dbuf_hold_cycles++;
    // Hold cycles in which a read waited to be issued
    if (mem_ar_hold) begin
      for (int t = 0; t < TAGS; t++) begin
        if (op_state[t] == S_MEM && (op_kind[t] == K_HRD || op_kind[t] == K_MRD) &&
            op_t_issue[t] < 0) begin
          ar_hold_waits++;
          break;
        end
      end
    end
    if (!fresh) return;
    if (held) fail("AR loaded in a cycle with the data buffer's hold asserted");
    if (p_check_cycle >= 0 && key == p_check_key) begin
      if (cyc - p_check_cycle != 1)
        fail($sformatf("ARVALID %0d cycles after S4, expected 1", cyc - p_check_cycle));
      ar_latency_checks++;
      p_check_cycle = -1;
    end
    for (int t = 0; t < TAGS; t++) begin
      if (op_state[t] == S_MEM && (op_kind[t] == K_HRD || op_kind[t] == K_MRD) &&
          op_t_issue[t] < 0) begin
        if (op_key[t] == key && (t_found < 0 || op_t_accept[t] < op_t_accept[t_found])) t_found = t;
        if (mirror_class(t) && !line_held(op_key[t]) &&
            (oldest_free < 0 || op_t_accept[t] < op_t_accept[oldest_free]))
          oldest_free = t;
      end
    end
    if (t_found < 0) begin
      fail($sformatf("AR for line %h that no op waits for", key));
      return;
    end
    if (key_wr_open.exists(key) && key_wr_open[key] > 0)
      fail($sformatf("read of line %h issued while an accepted write of it has no B", key));
    for (int t = 0; t < TAGS; t++) begin
      if (op_state[t] == S_MEM && (op_kind[t] == K_HRD || op_kind[t] == K_MRD) &&
          op_t_issue[t] < 0 && t != t_found && mirror_class(t) == mirror_class(t_found) &&
          op_t_accept[t] < op_t_accept[t_found] && !line_held(op_key[t]))
        fail($sformatf("read of line %h passed an older read of free line %h in its class", key,
                       op_key[t]));
    end
    op_t_issue[t_found] = cyc;
    if (mirror_class(t_found)) begin
      int wait_cycles = cyc - op_t_accept[t_found] - 1;
      mirror_waits++;
      if (wait_cycles > mirror_wait_max) mirror_wait_max = wait_cycles;
      if (wait_cycles >= int'(starve_bound)) begin
        mirror_wait_bounded++;
        ar_home_turn = 1'b1;
      end
      if (t_found == wrap_mirror) wrap_wait = wait_cycles;
    end else begin
      home_wait_sum += cyc - op_t_accept[t_found] - 1;
      home_waits++;
      if (oldest_free >= 0 && cyc - op_t_accept[oldest_free] - 1 >= int'(starve_bound)) begin
        if ((check_starve || check_wrap || turn_test) && !ar_home_turn)
          fail($sformatf(
               "home read issued while a mirror read of a free line had waited %0d cycles",
               cyc - op_t_accept[oldest_free] - 1
               ));
        home_rd_past_starved++;
      end
      ar_home_turn = 1'b0;
    end
  endtask

  // New AW on the bus: the class order and, in the wrap tests, the starvation rule. Writes of one
  // line leave in the order they were taken, so the oldest waiting one of the line is the one
  // issued.
  bit aw_prev_valid;
  bit aw_prev_hs;
  task automatic observe_aw_presentation();
    bit fresh = awvalid && (!aw_prev_valid || aw_prev_hs);
    logic [KEY_W-1:0] key = awaddr[AXI_ADDR_W-1:LINE_OFS_W];
    int oldest_free = -1;
    int t_found = -1;
    aw_prev_valid = awvalid;
    aw_prev_hs = awvalid && awready;
    if (!fresh) return;
    for (int t = 0; t < TAGS; t++) begin
      if (op_state[t] == S_MEM && (op_kind[t] == K_HWR || op_kind[t] == K_MWR) &&
          op_t_issue[t] < 0) begin
        if (op_key[t] == key && (t_found < 0 || op_t_accept[t] < op_t_accept[t_found]))
          t_found = t;
        if (mirror_class(t) && !write_held(t) &&
            (oldest_free < 0 || op_t_accept[t] < op_t_accept[oldest_free]))
          oldest_free = t;
      end
    end
    if (t_found < 0) begin
      fail($sformatf("AW for line %h that no write waits for", key));
      return;
    end
    for (int t = 0; t < TAGS; t++) begin
      if (op_state[t] == S_MEM && (op_kind[t] == K_HWR || op_kind[t] == K_MWR) &&
          op_t_issue[t] < 0 && t != t_found && mirror_class(t) == mirror_class(t_found) &&
          op_t_accept[t] < op_t_accept[t_found] && !write_held(t))
        fail($sformatf("write of line %h passed an older write of free line %h in its class", key,
                       op_key[t]));
    end
    op_t_issue[t_found] = cyc;
    if (mirror_class(t_found)) begin
      if (t_found == wrap_mirror) wrap_wait = cyc - op_t_accept[t_found] - 1;
      if (cyc - op_t_accept[t_found] - 1 >= int'(starve_bound)) aw_home_turn = 1'b1;
    end else begin
      if (oldest_free >= 0 && cyc - op_t_accept[oldest_free] - 1 >= int'(starve_bound)) begin
        if ((check_wrap || turn_test) && !aw_home_turn)
          fail($sformatf(
               "home write issued while a mirror write of a free line had waited %0d cycles",
               cyc - op_t_accept[oldest_free] - 1
               ));
        home_wr_past_starved++;
      end
      aw_home_turn = 1'b0;
    end
  endtask

  // Slave: AW, W, B
  task automatic slave_aw_w_b();
    if (awvalid && awready) begin
      slv_aw_t a;
      if (awlen != AXI_LINE_LEN || awsize != AXI_BEAT_SIZE || awburst != AXI_BURST_INCR)
        fail("AW is not a one-line INCR burst");
      if (awaddr[LINE_OFS_W-1:0] != 0) fail("AW address not line aligned");
      if (aw_id_used[awid]) fail($sformatf("AWID %0d reused while open", awid));
      aw_id_used[awid] = 1'b1;
      a.id = awid;
      a.key = awaddr[AXI_ADDR_W-1:LINE_OFS_W];
      key_aw_cycle[a.key] = cyc;
      slv_aw.push_back(a);
      wr_open++;
      if (wr_open > max_wr_open) max_wr_open = wr_open;
      if (wr_open > MEM_WRITES) fail("more than 16 writes open");
    end
    if (wvalid && wready) begin
      slv_w_t w;
      w.data = wdata;
      w.strb = wstrb;
      w.last = wlast;
      w.user = wuser;
      slv_w.push_back(w);
    end

    // A write is complete once its AW and both W beats are in
    while (slv_aw.size() > 0 && slv_w.size() >= 2) begin
      slv_b_t b;
      if (slv_w[0].last) fail("WLAST on the first beat");
      if (!slv_w[1].last) fail("WLAST missing on the second beat");
      b.id = slv_aw[0].id;
      b.key = slv_aw[0].key;
      b.data = {slv_w[1].data, slv_w[0].data};
      b.strb = {slv_w[1].strb, slv_w[0].strb};
      b.user = {slv_w[1].user, slv_w[0].user};
      b.ready_at = cyc + pick(wr_lat_min, wr_lat_max);
      b.resp = chance(berr_pct) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      slv_b.push_back(b);
      void'(slv_aw.pop_front());
      void'(slv_w.pop_front());
      void'(slv_w.pop_front());
    end

    // B accepted: the write lands in the slave image now
    if (bvalid && bready) begin
      slv_b_t b = slv_b[b_busy];
      logic [LINE_BITS-1:0] line = slv_get(b.key);
      for (int i = 0; i < LINE_BYTES; i++) if (b.strb[i]) line[i*8+:8] = b.data[i*8+:8];
      slv_img[b.key] = line;
      for (int beat = 0; beat < 2; beat++)
      if (|b.strb[beat*BEAT_BYTES+:BEAT_BYTES]) slv_psn[b.key][beat] = b.user[beat];
      if (b.resp != AXI_RESP_OKAY) begin
        exp_event_t ev;
        ev.code = ERR_MEM_WRITE_ERROR;
        ev.addr = {b.key[LINE_ADDR_W-1:0], {LINE_OFS_W{1'b0}}};
        exp_events.push_back(ev);
        b_err_count++;
      end
      $display("[%0d] B id %0d key %h strb %h", cyc, b.id, b.key, b.strb);
      aw_id_used[b.id] = 1'b0;
      slv_b.delete(b_busy);
      b_busy = -1;
      wr_open--;
    end
  endtask

  task automatic slave_b_drive();
    if (b_busy < 0 && cyc > b_stall_until && !chance(b_gap_pct)) begin
      int cand[$];
      for (int j = 0; j < slv_b.size(); j++) if (slv_b[j].ready_at <= cyc) cand.push_back(j);
      if (cand.size() > 0) begin
        b_busy = cand[rnd()%cand.size()];
        bvalid <= 1'b1;
        bid <= slv_b[b_busy].id[AXI_ID_W-1:0];
        bresp <= slv_b[b_busy].resp;
      end else bvalid <= 1'b0;
    end else if (b_busy < 0) bvalid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Buffer writes seen this cycle, in the order the buffer applies them
  task automatic observe_buffer_writes();
    if (stream_valid) begin
      if (sent_beats.size() == 0) fail("R stream beat without an R beat");
      else begin
        sent_beat_t s = sent_beats.pop_front();
        logic [LINE_BITS-1:0] exp_line = ref_get(s.key);
        int tag = stream_pool ? pool_owner[stream_line] : dm_owner[stream_line];
        if (stream_beat != s.beat[0]) fail("R stream beat index wrong");
        if (stream_poison != s.poison) fail("R stream poison wrong");
        if (stream_data != s.data) fail("R stream data differs from the R beat");
        if (s.data != exp_line[s.beat*DATA_W+:DATA_W])
          fail($sformatf("read of line %h returned stale data", s.key));
        if (tag < 0 || op_key[tag] != s.key || op_state[tag] != S_MEM)
          fail($sformatf(
               "R stream to line %0d (pool %0d) that waits for no read", stream_line, stream_pool));
        else if (stream_pool) begin
          pool_data[stream_line*2+s.beat] = s.data;
          if (s.poison) pool_psn[stream_line] = 1'b1;
        end else begin
          dm_fill(stream_line, s.beat, exp_line[s.beat*DATA_W+:DATA_W], s.poison);
        end
      end
    end
    if (ing_valid && ing_ready) begin
      dat_item_t d = q_ing.pop_front();
      if (d.be != '1 || d.merge) begin
        if (d.merge ? |(d.be & ~dm_mask[d.line][d.beat*BEAT_BYTES+:BEAT_BYTES]) : 1'b1)
          rmw_writes++;
      end
      dm_write(d.line, d.beat, d.data, d.be, d.merge, d.poison);
      op_pending[d.tag]--;
    end
    if (amo_wr_valid && amo_wr_ready) begin
      dat_item_t d = q_amo_wr.pop_front();
      dm_write(d.line, d.beat, d.data, d.be, 1'b0, 1'b0);
      op_pending[d.tag]--;
      rmw_writes++;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Read results, compared one cycle after the accept
  task automatic compare_reads();
    if (egr_pend) begin
      for (int b = 0; b < BEAT_BYTES; b++)
      if (egr_pend_known[b] && egr_data[b*8+:8] !== egr_pend_exp[b*8+:8]) begin
        fail($sformatf(
             "egress read line %0d beat %0d byte %0d: %h, expected %h",
             egr_pend_item.line,
             egr_pend_item.beat,
             b,
             egr_data[b*8+:8],
             egr_pend_exp[b*8+:8]
             ));
        break;
      end
      if (egr_poison !== egr_pend_psn) fail("egress read poison wrong");
      egr_pend = 1'b0;
    end
    if (amo_pend) begin
      for (int b = 0; b < BEAT_BYTES; b++)
      if (amo_pend_known[b] && amo_rd_data[b*8+:8] !== amo_pend_exp[b*8+:8]) begin
        fail($sformatf(
             "AMO read line %0d beat %0d byte %0d wrong", amo_pend_item.line, amo_pend_item.beat, b
             ));
        break;
      end
      if (amo_rd_poison !== amo_pend_psn) fail("AMO read poison wrong");
      amo_pend = 1'b0;
    end
  endtask

  task automatic observe_buffer_reads();
    if (egr_valid && egr_ready) begin
      rd_item_t r;
      r = '0;
      if (first_beat_read) begin
        if (egr_valid_q) fail("egress request collided with the first-beat read");
        r.tag  = trk_rd_done_tag;
        r.line = trk_rd_done_buf;
        r.beat = 1'b0;
      end else begin
        r = q_egr.pop_front();
      end
      egr_pend = 1'b1;
      egr_pend_item = r;
      egr_pend_exp = dm_data[r.line][r.beat*DATA_W+:DATA_W];
      egr_pend_known = dm_known[r.line][r.beat*BEAT_BYTES+:BEAT_BYTES];
      egr_pend_psn = dm_line_poison(r.line);
      if (!first_beat_read) op_pending[r.tag]--;
    end else if (first_beat_mode && trk_rd_done) begin
      fail("egress could not read beat 0 in the completion cycle");
    end
    if (amo_rd_valid && amo_rd_ready) begin
      rd_item_t r = q_amo_rd.pop_front();
      amo_pend = 1'b1;
      amo_pend_item = r;
      amo_pend_exp = dm_data[r.line][r.beat*DATA_W+:DATA_W];
      amo_pend_known = dm_known[r.line][r.beat*BEAT_BYTES+:BEAT_BYTES];
      amo_pend_psn = dm_line_poison(r.line);
      op_pending[r.tag]--;
    end
    if (wread_valid && wread_pool && pool_ready) begin
      pool_pend = 1'b1;
      pool_pend_line = wread_line;
      pool_pend_beat = wread_beat;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Allocation checks and line release
  // Port B's request of the cycle before, which keeps a last free line for it
  logic b_want_before = 1'b0;

  task automatic observe_alloc_free();
    int nfree = dm_free_count();
    int ndw = dm_dw_count();
    bit b_first;
    // The registered offers are still at their reset value in the first cycle
    if (cyc == 1) nfree = 0;
    b_first = b_want_before && nfree == 1;
    b_want_before = b_want;
    if (dbuf_pipe_avail !== (nfree >= 1 && !b_first))
      fail($sformatf("avail %0d with %0d free lines", dbuf_pipe_avail, nfree));
    if (dbuf_pipe_avail_dat_wait !== (nfree >= 1 && !b_first && ndw < DBUF_DAT_WAIT_MAX))
      fail($sformatf(
           "avail_dat_wait %0d with %0d free, %0d waiting", dbuf_pipe_avail_dat_wait, nfree, ndw));
    if (dbuf_ing_avail !== (nfree >= 2 || b_first)) fail("ingress avail wrong");
    if (b_first) b_first_seen++;
    if (dbuf_pipe_avail && dm_busy[dbuf_pipe_line]) fail("port A offers a busy line");
    if (dbuf_ing_avail && dm_busy[dbuf_ing_line]) fail("port B offers a busy line");
    if (ndw > dw_peak) dw_peak = ndw;

    // Releases of the last cycle
    for (int l = 0; l < DBUF_LINES; l++) begin
      if (trk_free_vec[l] || ing_free_vec[l] || egr_free_vec[l] || mem_free_vec[l]) dm_release(l);
      if (dat_wait_done_vec[l]) dm_dw[l] = 1'b0;
    end

    // Allocations of the last cycle
    if (pipe_mem_rd_s4) begin
      int t = q_p.pop_front();
      op_buf[t] = dbuf_pipe_line;
      dm_alloc(dbuf_pipe_line, t, 1'b0);
      op_state[t] = S_MEM;
      op_t_accept[t] = cyc;
      op_t_issue[t] = -1;
      if (check_first_beat) begin
        p_check_cycle = cyc;
        p_check_key   = op_key[t];
      end
    end else if (a_fire) begin
      int t = q_alloc_a.pop_front();
      op_buf[t] = dbuf_pipe_line;
      dm_alloc(dbuf_pipe_line, t, a_dw);
      start_fill(t);
    end
    if (ing_dbuf_alloc) begin
      int t = q_alloc_b.pop_front();
      op_buf[t] = dbuf_ing_line;
      dm_alloc(dbuf_ing_line, t, 1'b0);
      start_fill(t);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Op steps
  task automatic queue_dat_fill(int t, bit cover_all);
    for (int beat = 0; beat < 2; beat++) begin
      logic [BEAT_BYTES-1:0] covered = '0;
      int n = cover_all ? pick(1, 3) : 1;
      for (int i = 0; i < n; i++) begin
        dat_item_t d;
        d.tag  = t[7:0];
        d.line = op_buf[t][DBUF_W-1:0];
        d.beat = beat[0];
        d.data = rnd_beat();
        if (cover_all && i == n - 1) begin
          d.merge = chance(50);
          d.be = d.merge ? '1 : ~covered;
          if (d.be == '0) d.be = '1;
        end else begin
          d.be = rnd() & rnd();
          d.be[pick(0, BEAT_BYTES-1)] = 1'b1;
          d.merge = chance(merge_pct);
        end
        d.poison = chance(dat_poison_pct);
        covered |= d.be;
        q_ing.push_back(d);
        op_pending[t]++;
      end
    end
  endtask

  // Writes and reads of one line mixed in a burst, so reads meet writes in flight
  task automatic start_hammer(int t);
    int n = pick(4, 10);
    for (int i = 0; i < n; i++) begin
      dat_item_t d;
      rd_item_t  r;
      d.tag = t[7:0];
      d.line = op_buf[t][DBUF_W-1:0];
      d.beat = chance(50);
      d.data = rnd_beat();
      d.merge = 1'b0;
      d.poison = 1'b0;
      r.tag = t[7:0];
      r.line = op_buf[t][DBUF_W-1:0];
      r.beat = chance(50);
      case (rnd() % 5)
        0: begin
          d.be = '1;
          q_ing.push_back(d);
        end
        1: begin
          d.be = rnd();
          d.merge = chance(50);
          q_ing.push_back(d);
        end
        2: begin
          d.be = 32'hFF << (pick(0, 3) * 8);
          q_amo_wr.push_back(d);
        end
        3: q_egr.push_back(r);
        default: q_amo_rd.push_back(r);
      endcase
      op_pending[t]++;
    end
    op_state[t] = S_CHECK;
  endtask

  task automatic start_fill(int t);
    op_pending[t] = 0;
    if (op_kind[t] == K_HAM) begin
      start_hammer(t);
    end else if (op_kind[t] == K_HRD) begin
      // A read into a line that already holds agent bytes
      if (chance(pre_pct)) begin
        dat_item_t d;
        d.tag = t[7:0];
        d.line = op_buf[t][DBUF_W-1:0];
        d.beat = chance(50);
        d.data = rnd_beat();
        d.be = rnd();
        if (full_be_pct > 0 && chance(full_be_pct)) d.be = '1;
        d.merge = 1'b0;
        d.poison = 1'b0;
        q_ing.push_back(d);
        op_pending[t]++;
      end
      op_state[t] = S_PRE;
    end else begin
      queue_dat_fill(t, 1'b1);
      if (chance(amo_pct)) begin
        dat_item_t d;
        int word = pick(0, WORDS_PER_LINE - 1);
        d.tag = t[7:0];
        d.line = op_buf[t][DBUF_W-1:0];
        d.beat = word / 4;
        d.data = rnd_beat();
        d.be = 32'hFF << ((word % 4) * 8);
        d.merge = 1'b0;
        d.poison = 1'b0;
        q_amo_wr.push_back(d);
        op_pending[t]++;
        op_amo[t] = 1'b1;
        if (chance(partial_strb_pct + 40)) op_strb[t] = 64'hFF << (word * 8);
      end
      op_state[t] = S_PRE;
    end
  endtask

  task automatic queue_readback(int t);
    for (int beat = 0; beat < 2; beat++) begin
      rd_item_t r;
      r.tag  = t[7:0];
      r.line = op_buf[t][DBUF_W-1:0];
      r.beat = beat[0];
      q_egr.push_back(r);
      op_pending[t]++;
    end
    if (chance(amo_rd_pct)) begin
      rd_item_t r;
      r.tag  = t[7:0];
      r.line = op_buf[t][DBUF_W-1:0];
      r.beat = chance(50);
      q_amo_rd.push_back(r);
      op_pending[t]++;
    end
    op_state[t] = S_CHECK;
  endtask

  task automatic finish_op(int t);
    if (op_kind[t] == K_HRD || op_kind[t] == K_MRD) key_rd_active[op_key[t]]--;
    op_state[t] = S_FREE;
    active_ops--;
    ops_done++;
    if (t >= MIRROR_TAG_BASE) free_tags_mirror.push_back(t);
    else free_tags_home.push_back(t);
  endtask

  // Advance ops whose pending work finished
  task automatic advance_ops();
    for (int t = 0; t < TAGS; t++) begin
      case (op_state[t])
        S_PRE:
        if (op_pending[t] == 0) begin
          if (op_kind[t] == K_HRD) begin
            q_trk_rd.push_back(t);
            op_state[t] = S_REQ;
          end else if (op_kind[t] == K_HWR) begin
            if (op_dw[t]) q_dw_done.push_back(op_buf[t] * TAGS + t);
            q_trk_wr.push_back(t);
            op_state[t] = S_REQ;
          end
        end
        S_POST:  if (op_pending[t] == 0) queue_readback(t);
        S_CHECK:
        if (op_pending[t] == 0 && !egr_pend && !amo_pend) begin
          if (op_kind[t] == K_HRD || op_kind[t] == K_HAM) q_free.push_back(op_buf[t]);
          finish_op(t);
        end
        default: ;
      endcase
    end
  endtask

  // Request handshakes
  task automatic accept_write(int t);
    logic [LINE_BITS-1:0] line = ref_get(op_key[t]);
    logic [LINE_BITS-1:0] src;
    bit src_psn;
    if (op_kind[t] == K_MWR) begin
      for (int beat = 0; beat < 2; beat++) src[beat*DATA_W+:DATA_W] = pool_data[op_buf[t]*2+beat];
      src_psn = pool_psn[op_buf[t]];
    end else begin
      src = dm_data[op_buf[t]];
      src_psn = dm_line_poison(op_buf[t]);
      for (int i = 0; i < LINE_BYTES; i++)
      if (op_strb[t][i] && !dm_known[op_buf[t]][i]) fail("write of a byte never filled");
    end
    for (int i = 0; i < LINE_BYTES; i++) if (op_strb[t][i]) line[i*8+:8] = src[i*8+:8];
    ref_img[op_key[t]] = line;
    for (int beat = 0; beat < 2; beat++)
      if (|op_strb[t][beat*BEAT_BYTES+:BEAT_BYTES])
        ref_psn[op_key[t]][beat] = op_poison[t] || src_psn;
    key_wr_unaccepted[op_key[t]]--;
    $display("[%0d] write accepted tag %0d key %h strb %h", cyc, t, op_key[t], op_strb[t]);
    if (key_wr_open[op_key[t]] > 0) same_line_overlaps++;
    key_wr_open[op_key[t]]++;
    op_state[t] = S_MEM;
    op_t_accept[t] = cyc;
  endtask

  task automatic observe_requests();
    if (trk_rd_valid && trk_rd_ready) begin
      int t = q_trk_rd.pop_front();
      op_state[t] = S_MEM;
      op_t_accept[t] = cyc;
      op_t_issue[t] = -1;
    end
    if (min_rd_valid && min_rd_ready) begin
      int t = q_min_rd.pop_front();
      op_state[t] = S_MEM;
      op_t_accept[t] = cyc;
      op_t_issue[t] = -1;
    end
    if (trk_wr_valid && trk_wr_ready) accept_write(q_trk_wr.pop_front());
    if (min_wr_valid && min_wr_ready) accept_write(q_min_wr.pop_front());
  endtask

  // Completions
  task automatic read_done(int t, bit is_min, int buf_line, bit poisoned);
    if (t < 0 || op_state[t] != S_MEM || !(op_kind[t] == (is_min ? K_MRD : K_HRD))) begin
      fail($sformatf("read completion for tag %0d that has no read open", t));
      return;
    end
    if (buf_line != op_buf[t]) fail("read completion names the wrong line");
    if (!slv_rd_psn.exists(op_key[t])) fail("read completion before the last beat");
    else if (poisoned != slv_rd_psn[op_key[t]]) fail("read completion poison flag wrong");
    if (check_first_beat && !is_min) begin
      if (cyc - last_r_cycle[op_key[t]] != 1)
        fail($sformatf("completion %0d cycles after the last R beat", cyc - last_r_cycle[op_key[t]]
             ));
      first_beat_checks++;
    end
    slv_rd_psn.delete(op_key[t]);
    if (is_min) begin
      logic [LINE_BITS-1:0] exp_line = ref_get(op_key[t]);
      for (int beat = 0; beat < 2; beat++)
      if (pool_data[op_buf[t]*2+beat] != exp_line[beat*DATA_W+:DATA_W])
        fail("mirror pool line differs from memory");
      if (pool_psn[op_buf[t]] != poisoned) fail("mirror pool poison wrong");
      pool_busy[op_buf[t]]  = 1'b0;
      pool_owner[op_buf[t]] = -1;
      finish_op(t);
    end else if (first_beat_mode) begin
      // Beat 0 was read by the egress in the completion cycle; beat 1 follows normally
      rd_item_t r;
      r.tag  = t[7:0];
      r.line = op_buf[t][DBUF_W-1:0];
      r.beat = 1'b1;
      q_egr.push_back(r);
      op_pending[t] = 1;
      op_state[t]   = S_CHECK;
    end else if (op_post[t]) begin
      dat_item_t d;
      d.tag = t[7:0];
      d.line = op_buf[t][DBUF_W-1:0];
      d.beat = chance(50);
      d.data = rnd_beat();
      d.be = rnd() | rnd();
      if (full_be_pct > 0 && chance(full_be_pct)) d.be = '1;
      d.merge = chance(50);
      d.poison = 1'b0;
      q_ing.push_back(d);
      op_pending[t] = 1;
      op_state[t]   = S_POST;
    end else begin
      op_pending[t] = 0;
      queue_readback(t);
    end
  endtask

  task automatic write_done(int t, bit is_min, bit error);
    if (t < 0 || op_state[t] != S_MEM || !(op_kind[t] == (is_min ? K_MWR : K_HWR))) begin
      fail($sformatf("write completion for tag %0d that has no write open", t));
      return;
    end
    if (error) wr_err_done_count++;
    key_wr_open[op_key[t]]--;
    key_b_cyc[op_key[t]] = cyc;
    if (order_test) for (int i = 0; i < 4; i++) if (order_writes[i] == t) order_done[i] = cyc;
    if (is_min) begin
      if (op_free[t] != pool_free_vec[op_buf[t]]) fail("mirror pool release on B wrong");
      pool_busy[op_buf[t]]  = 1'b0;
      pool_owner[op_buf[t]] = -1;
    end else begin
      if (op_free[t] != mem_free_vec[op_buf[t]]) fail("buffer release on B wrong");
      if (!op_free[t]) q_free.push_back(op_buf[t]);
    end
    finish_op(t);
  endtask

  task automatic observe_done();
    logic [DBUF_LINES-1:0] exp_free = '0;
    logic [DBUF_LINES-1:0] exp_pool_free = '0;
    if (trk_wr_done && op_free[trk_wr_done_tag]) exp_free[op_buf[trk_wr_done_tag]] = 1'b1;
    if (min_wr_done && op_free[min_wr_done_tag]) exp_pool_free[op_buf[min_wr_done_tag]] = 1'b1;
    if (mem_free_vec != exp_free) fail("buffer release vector wrong");
    if (pool_free_vec != exp_pool_free) fail("pool release vector wrong");
    if (trk_rd_done)
      read_done(int'(trk_rd_done_tag), 1'b0, int'(trk_rd_done_buf), trk_rd_done_poisoned);
    if (min_rd_done)
      read_done(int'(min_rd_done_tag), 1'b1, int'(min_rd_done_buf), min_rd_done_poisoned);
    if (trk_wr_done) write_done(int'(trk_wr_done_tag), 1'b0, trk_wr_done_error);
    if (min_wr_done) write_done(int'(min_wr_done_tag), 1'b1, min_wr_done_error);
  endtask

  task automatic observe_events();
    if (err_valid) begin
      logic [ERR_CODE_W-1:0] code = err_event[ERR_EVENT_W-1-:ERR_CODE_W];
      logic [ADDR_W-1:0] addr = err_event[NODE_W+ERR_ID_W+:ADDR_W];
      int k = -1;
      for (int j = 0; j < exp_events.size(); j++)
      if (k < 0 && exp_events[j].code == code && exp_events[j].addr == addr) k = j;
      if (k < 0) fail($sformatf("unexpected error event code %0d addr %h", code, addr));
      else exp_events.delete(k);
      event_count[code]++;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // New ops
  // Keys are where a line sits in memory. A home op of a partner line after promotion sits in the
  // mirror region, but its port gives the line with the mirror bit clear.
  function automatic logic [KEY_W-1:0] port_key(int t);
    logic [KEY_W-1:0] k = op_key[t];
    if (op_kind[t] == K_HRD || op_kind[t] == K_HWR || op_kind[t] == K_HAM) k[LINE_ADDR_W] = 1'b0;
    return k;
  endfunction

  function automatic bit partner_line(logic [KEY_W-1:0] k);
    return slice_of_line(k[LINE_ADDR_W-1:0]) == PARTNER;
  endfunction

  function automatic logic [KEY_W-1:0] pick_key(bit mirror);
    logic [KEY_W-1:0] k = keys[rnd()%keys.size()];
    k[LINE_ADDR_W] = mirror;
    return k;
  endfunction

  function automatic int free_pool_line();
    int cand[$];
    for (int l = 0; l < POOL_LINES; l++) if (!pool_busy[l]) cand.push_back(l);
    if (cand.size() == 0) return -1;
    return cand[rnd()%cand.size()];
  endfunction

  function automatic bit key_readable(logic [KEY_W-1:0] k);
    return !(key_rd_active.exists(k) && key_rd_active[k] > 0) &&
        !(key_wr_unaccepted.exists(k) && key_wr_unaccepted[k] > 0);
  endfunction
  function automatic bit key_writable(logic [KEY_W-1:0] k);
    return !(key_rd_active.exists(k) && key_rd_active[k] > 0);
  endfunction

  task automatic generate_op();
    int total = w_hrd + w_hwr + w_mrd + w_mwr + w_ham;
    int r;
    int kind;
    int pl = -1;
    logic [KEY_W-1:0] k;
    if (ops_started >= n_ops || active_ops >= max_active || !chance(gen_pct)) return;
    r = int'(rnd() % total);
    kind = (r < w_hrd) ? K_HRD : (r < w_hrd + w_hwr) ? K_HWR :
        (r < w_hrd + w_hwr + w_mrd) ? K_MRD : (r < w_hrd + w_hwr + w_mrd + w_mwr) ? K_MWR : K_HAM;
    // The full test starts with dat_wait writes only, until the cap is reached
    if (dw_hold != 0) kind = K_HWR;
    // The promotion test changes over with nothing open
    if (promote_at > 0 && ops_started >= promote_at && !promoted) begin
      if (active_ops == 0) begin
        promoted = 1'b1;
        $display("[%0d] promoted after %0d ops", cyc, ops_started);
      end
      return;
    end
    if (kind == K_MRD || kind == K_MWR) begin
      if (free_tags_mirror.size() == 0) return;
      pl = free_pool_line();
      if (pl < 0) return;
      k = pick_key(1'b1);
      // Only the home side uses partner lines once promoted
      if (promoted && partner_line(k)) return;
    end else begin
      if (free_tags_home.size() == 0) return;
      k = pick_key(1'b0);
      if (promoted && partner_line(k)) k[LINE_ADDR_W] = 1'b1;
    end
    if ((kind == K_HRD || kind == K_MRD) ? !key_readable(k) : !key_writable(k)) return;
    void'(launch_op(kind, k, pl, -1, 1'b0));
  endtask

  // Start one op on line k and return its tag. Mirror ops take pool line pl. via_p picks the
  // S4 port for a home read (-1 at random), and hold_p keeps that read off port A for now.
  function automatic int launch_op(int kind, logic [KEY_W-1:0] k, int pl, int via_p, bit hold_p);
    int t;
    if (kind == K_MRD || kind == K_MWR) begin
      t = free_tags_mirror.pop_front();
      pool_busy[pl] = 1'b1;
      pool_owner[pl] = t;
      op_buf[t] = pl;
    end else begin
      t = free_tags_home.pop_front();
    end
    op_kind[t] = kind;
    op_key[t] = k;
    if (promote_at > 0) begin
      if (kind == K_MRD || kind == K_MWR) begin
        if (promoted) mirror_after++;
        else if (kind == K_MWR) mirror_written[k] = 1'b1;
      end else if (!promoted) begin
        if (partner_line(k)) partner_before++;
      end else if (k[LINE_ADDR_W]) begin
        partner_after++;
        if (kind == K_HRD && mirror_written.exists(k)) mirror_copy_reads++;
      end else begin
        own_after++;
      end
    end
    op_pending[t] = 0;
    op_post[t] = chance(post_pct);
    op_amo[t] = 1'b0;
    op_poison[t] = chance(wpoison_pct);
    op_free[t] = chance(free_on_done_pct);
    op_strb[t] = '1;
    op_t_issue[t] = -1;
    op_class[t] = MEM_CLASS_HOME;
    active_ops++;
    ops_started++;
    case (kind)
      K_HRD: begin
        key_rd_active[k] = key_rd_active.exists(k) ? key_rd_active[k] + 1 : 1;
        op_class[t] = chance(recovery_pct) ? MEM_CLASS_RECOVERY : MEM_CLASS_HOME;
        op_via_p[t] = (via_p < 0) ? chance(p_pct) : (via_p != 0);
        if (op_via_p[t]) begin
          op_state[t] = S_ALLOC;
          if (!hold_p) q_p.push_back(t);
        end else begin
          op_state[t] = S_ALLOC;
          op_dw[t] = 1'b0;
          q_alloc_a.push_back(t);
        end
      end
      K_HWR: begin
        key_wr_unaccepted[k] = key_wr_unaccepted.exists(k) ? key_wr_unaccepted[k] + 1 : 1;
        if (!key_wr_open.exists(k)) key_wr_open[k] = 0;
        op_state[t] = S_ALLOC;
        op_via_b[t] = dw_hold == 0 && chance(via_b_pct);
        op_dw[t] = !op_via_b[t] && chance(dw_pct);
        if (op_via_b[t]) q_alloc_b.push_back(t);
        else q_alloc_a.push_back(t);
      end
      K_HAM: begin
        op_state[t] = S_ALLOC;
        op_dw[t] = 1'b0;
        q_alloc_a.push_back(t);
      end
      K_MRD: begin
        key_rd_active[k] = key_rd_active.exists(k) ? key_rd_active[k] + 1 : 1;
        op_class[t] = chance(recovery_pct) ? MEM_CLASS_RECOVERY : MEM_CLASS_MIRROR;
        pool_psn[op_buf[t]] = 1'b0;
        op_state[t] = S_REQ;
        q_min_rd.push_back(t);
      end
      default: begin
        key_wr_unaccepted[k] = key_wr_unaccepted.exists(k) ? key_wr_unaccepted[k] + 1 : 1;
        if (!key_wr_open.exists(k)) key_wr_open[k] = 0;
        op_class[t] = MEM_CLASS_MIRROR;
        for (int beat = 0; beat < 2; beat++) pool_data[op_buf[t]*2+beat] = rnd_beat();
        pool_psn[op_buf[t]] = chance(dat_poison_pct);
        op_state[t] = S_REQ;
        q_min_wr.push_back(t);
      end
    endcase
    return t;
  endfunction


  // ---------------------------------------------------------------------------------------------
  // Directed rounds on same-line order under the starvation bound. Each round parks mirror-region
  // writes at AW until they are starved, then writes line L and reads it back while that write
  // still waits behind them. Round kinds, in turn:
  //   0  home write, read through the tracker port
  //   1  home write, S4 read
  //   2  mirror-role write of a mirror line, mirror-role read of it
  //   3  home write and S4 read of L offered in the same cycle
  localparam DIR_BLOCKERS = 4;
  int dir_rounds;
  int dir_round;
  int dir_phase;
  int dir_blockers[$];
  int dir_wr;
  int dir_rd;
  bit dir_gate;
  int dir_held;
  int dir_same_cycle;
  int key_aw_cycle[logic [KEY_W-1:0]];

  function automatic bit dir_all_free();
    if (op_state[dir_wr] != S_FREE || op_state[dir_rd] != S_FREE) return 1'b0;
    foreach (dir_blockers[i]) if (op_state[dir_blockers[i]] != S_FREE) return 1'b0;
    return 1'b1;
  endfunction

  task automatic directed_step();
    int kind = dir_round % 4;
    int half = keys.size() / 2;
    logic [KEY_W-1:0] line_key = keys[dir_round%half];
    case (dir_phase)
      0:
      if (dir_round < dir_rounds) begin
        for (int i = 0; i < DIR_BLOCKERS; i++) begin
          logic [KEY_W-1:0] k = keys[half+(dir_round*DIR_BLOCKERS+i)%half];
          k[LINE_ADDR_W] = 1'b1;
          dir_blockers.push_back(launch_op(K_MWR, k, free_pool_line(), 0, 1'b0));
        end
        dir_phase = 1;
      end
      1: begin
        bit starved = 1'b1;
        foreach (dir_blockers[i]) begin
          int t = dir_blockers[i];
          if (op_state[t] != S_MEM || cyc - op_t_accept[t] <= int'(starve_bound)) starved = 1'b0;
        end
        if (starved) begin
          if (kind == 2) begin
            line_key[LINE_ADDR_W] = 1'b1;
            dir_wr = launch_op(K_MWR, line_key, free_pool_line(), 0, 1'b0);
          end else begin
            dir_wr = launch_op(K_HWR, line_key, -1, 0, 1'b0);
          end
          if (kind == 3) begin
            dir_rd = launch_op(K_HRD, line_key, -1, 1, 1'b1);
            dir_gate = 1'b1;
          end
          dir_phase = 2;
        end
      end
      2:
      if (kind == 3) begin
        // Let the write request and the S4 read go in the same cycle
        if (op_state[dir_wr] == S_REQ && q_trk_wr.size() > 0 && q_trk_wr[0] == dir_wr &&
            q_alloc_a.size() == 0 && q_p.size() == 0 && !trk_wr_valid && !p_want) begin
          q_p.push_back(dir_rd);
          dir_gate  = 1'b0;
          dir_phase = 3;
        end
      end else if (op_state[dir_wr] == S_MEM) begin
        if (kind == 2) dir_rd = launch_op(K_MRD, op_key[dir_wr], free_pool_line(), 0, 1'b0);
        else dir_rd = launch_op(K_HRD, op_key[dir_wr], -1, kind, 1'b0);
        dir_phase = 3;
      end
      default:
      if (dir_all_free()) begin
        if (!key_aw_cycle.exists(op_key[dir_wr]) || key_aw_cycle[op_key[dir_wr]] < op_t_accept[dir_rd])
          fail($sformatf("round %0d: the write of line %h left before its read came", dir_round,
                         op_key[dir_wr]));
        else dir_held++;
        if (kind == 3 && op_t_accept[dir_rd] == op_t_accept[dir_wr]) dir_same_cycle++;
        dir_blockers.delete();
        dir_round++;
        dir_phase = 0;
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // Wrap tests. The AR (or AW) channel is held while one mirror request waits for longer than
  // the stamp range of the memory master, 2^(TIMER_W+1) cycles, with home requests of other
  // lines queued behind it. The channel opens a few cycles past the range, when the stamp age
  // alone would say the mirror request is young, and the mirror request must still go first.
  task automatic wrap_step();
    bit read = (wrap_kind == K_MRD);
    int home_kind = read ? K_HRD : K_HWR;
    logic [KEY_W-1:0] k;
    case (wrap_phase)
      // A home request takes the channel register and stays there
      0: begin
        chan_hold = 1'b1;
        void'(launch_op(home_kind, keys[0], -1, 0, 1'b0));
        wrap_phase = 1;
      end
      1:
      if (read ? arvalid : awvalid) begin
        k = keys[1];
        k[LINE_ADDR_W] = 1'b1;
        wrap_mirror = launch_op(wrap_kind, k, free_pool_line(), 0, 1'b0);
        wrap_phase = 2;
      end
      2:
      if (op_state[wrap_mirror] == S_MEM) begin
        for (int i = 0; i < WRAP_HOMES; i++)
          wrap_homes.push_back(launch_op(home_kind, keys[2+i], -1, 0, 1'b0));
        wrap_open_at = op_t_accept[wrap_mirror] + STAMP_RANGE + 2;
        wrap_phase = 3;
      end
      3:
      if (cyc >= wrap_open_at) begin
        foreach (wrap_homes[i])
        if (op_state[wrap_homes[i]] != S_MEM) fail("a home request was not queued in time");
        chan_hold  = 1'b0;
        wrap_phase = 4;
      end
      default: ;
    endcase
  endtask

  // Line-block test. A mirror write of line X is held open by stalling B, and a mirror read of X
  // waits for it. A mirror read of line Y comes next, while home reads keep the AR channel busy.
  // The read of Y must pass the read of X and go once it has waited the bound.
  localparam BLOCK_HOMES = 60;
  int block_homes;

  function automatic int home_reads_waiting();
    int n = 0;
    for (int t = 0; t < MIRROR_TAG_BASE; t++)
      if (op_kind[t] == K_HRD && op_state[t] != S_FREE && op_t_issue[t] < 0) n++;
    return n;
  endfunction

  task automatic line_block_step();
    logic [KEY_W-1:0] k;
    int index;
    if (wrap_phase >= 2 && block_homes < BLOCK_HOMES &&
        home_reads_waiting() < 12 && free_tags_home.size() > 0) begin
      index = 2 + int'(rnd() % (keys.size() - 2));
      k = keys[index];
      if (key_readable(k)) begin
        void'(launch_op(K_HRD, k, -1, 0, 1'b0));
        block_homes++;
      end
    end
    case (wrap_phase)
      0: begin
        b_stall_until = 1 << 30;
        k = keys[0];
        k[LINE_ADDR_W] = 1'b1;
        block_write = launch_op(K_MWR, k, free_pool_line(), 0, 1'b0);
        wrap_phase = 1;
      end
      1:
      if (op_state[block_write] == S_MEM) begin
        block_read = launch_op(K_MRD, op_key[block_write], free_pool_line(), 0, 1'b0);
        wrap_phase = 2;
      end
      2:
      if (op_state[block_read] == S_MEM && home_reads_waiting() >= 4) begin
        k = keys[1];
        k[LINE_ADDR_W] = 1'b1;
        wrap_mirror = launch_op(K_MRD, k, free_pool_line(), 0, 1'b0);
        wrap_phase = 3;
      end
      3:
      if (op_t_issue[wrap_mirror] >= 0) begin
        if (op_t_issue[block_read] >= 0) fail("the read of the held line left before its write");
        wrap_open_at = cyc + 100;
        wrap_phase = 4;
      end
      4:
      if (cyc >= wrap_open_at) begin
        b_stall_until = cyc;
        wrap_phase = 5;
      end
      default: ;
    endcase
  endtask

  // Pass tests. A write of line X is held open by stalling B. An older request of pass_kind for
  // X waits for it, and a younger one of the same kind for line Y must go while B is still held.
  // For writes, the older request is a second write of X, which waits for the first one's B.
  int pass_kind;
  int pass_blocker;
  int pass_older;
  int pass_younger;
  int pass_deadline;

  function automatic logic [KEY_W-1:0] pass_key(int index);
    logic [KEY_W-1:0] k = keys[index];
    k[LINE_ADDR_W] = (pass_kind == K_MRD || pass_kind == K_MWR);
    return k;
  endfunction

  function automatic int pass_launch(int kind, logic [KEY_W-1:0] k);
    int pl = (kind == K_MRD || kind == K_MWR) ? free_pool_line() : -1;
    return launch_op(kind, k, pl, 0, 1'b0);
  endfunction

  task automatic pass_step();
    bit mirror = (pass_kind == K_MRD || pass_kind == K_MWR);
    case (wrap_phase)
      0: begin
        b_stall_until = 1 << 30;
        pass_blocker = pass_launch(mirror ? K_MWR : K_HWR, pass_key(0));
        wrap_phase = 1;
      end
      1:
      if (op_state[pass_blocker] == S_MEM && op_t_issue[pass_blocker] >= 0) begin
        pass_older = pass_launch(pass_kind, pass_key(0));
        wrap_phase = 2;
      end
      2:
      if (op_state[pass_older] == S_MEM) begin
        pass_younger = pass_launch(pass_kind, pass_key(1));
        pass_deadline = cyc + 200;
        wrap_phase = 3;
      end
      3:
      if (op_state[pass_younger] == S_MEM && op_t_issue[pass_younger] >= 0) begin
        if (op_t_issue[pass_older] >= 0) fail("the held request left before the write's B");
        wrap_open_at = cyc + 50;
        wrap_phase = 4;
      end else if (cyc > pass_deadline) begin
        fail("the younger request waits behind the held one");
        wrap_phase = 6;
      end
      4:
      if (cyc >= wrap_open_at) begin
        b_stall_until = cyc;
        wrap_phase = 5;
      end
      default: ;
    endcase
  endtask

  // Same-line order behind a held write. Rounds alternate the home and the mirror class. Write
  // W0 of X is issued and its B held, W1 and W2 of X wait behind it, and a write of Y goes past
  // them. Once B is let go, W0, W1 and W2 must complete in that order.
  localparam ORDER_ROUNDS = 4;
  int order_round;
  int order_writes[4];
  int order_done[4];

  task automatic order_step();
    int kind = (order_round % 2 == 0) ? K_HWR : K_MWR;
    logic [KEY_W-1:0] kx;
    logic [KEY_W-1:0] ky;
    kx = keys[2*order_round];
    ky = keys[2*order_round+1];
    kx[LINE_ADDR_W] = (kind == K_MWR);
    ky[LINE_ADDR_W] = (kind == K_MWR);
    case (wrap_phase)
      0:
      if (order_round < ORDER_ROUNDS) begin
        b_stall_until = 1 << 30;
        for (int i = 0; i < 4; i++) begin
          order_writes[i] = -1;
          order_done[i] = -1;
        end
        order_writes[0] = pass_launch(kind, kx);
        wrap_phase = 1;
      end
      1:
      if (op_state[order_writes[0]] == S_MEM && op_t_issue[order_writes[0]] >= 0) begin
        order_writes[1] = pass_launch(kind, kx);
        wrap_phase = 2;
      end
      2:
      if (op_state[order_writes[1]] == S_MEM) begin
        order_writes[2] = pass_launch(kind, kx);
        wrap_phase = 3;
      end
      3:
      if (op_state[order_writes[2]] == S_MEM) begin
        order_writes[3] = pass_launch(kind, ky);
        pass_deadline = cyc + 200;
        wrap_phase = 4;
      end
      4:
      if (op_state[order_writes[3]] == S_MEM && op_t_issue[order_writes[3]] >= 0) begin
        wrap_open_at = cyc + 50;
        wrap_phase = 5;
      end else if (cyc > pass_deadline) begin
        fail("the write of another line waits behind the held ones");
        wrap_phase = 9;
      end
      5:
      if (cyc >= wrap_open_at) begin
        if (order_done[0] >= 0 || order_done[1] >= 0 || order_done[2] >= 0)
          fail("a write of the held line completed while its B was held");
        b_stall_until = cyc;
        wrap_phase = 6;
      end
      6:
      if (order_done[0] >= 0 && order_done[1] >= 0 && order_done[2] >= 0 && order_done[3] >= 0 &&
          active_ops == 0) begin
        if (!(order_done[0] < order_done[1] && order_done[1] < order_done[2]))
          fail($sformatf("round %0d: writes of one line completed at %0d, %0d, %0d", order_round,
                         order_done[0], order_done[1], order_done[2]));
        order_round++;
        wrap_phase = 0;
      end
      default: ;
    endcase
  endtask

  // Home turn test. Mirror-region AR and AW are held, so mirror reads and writes pile up and
  // starve, and more keep coming. One home read and one home write then join, and each must go
  // within TURN_LIMIT cycles, ahead of starved mirror requests that are still waiting.
  localparam TURN_STALL = 24;
  localparam TURN_LIMIT = 3 * TURN_STALL;
  int turn_phase;
  int turn_read;
  int turn_write;
  int turn_deadline;

  function automatic bit mirror_starved_waiting(bit read);
    for (int t = 0; t < TAGS; t++) begin
      if (op_state[t] == S_MEM && op_t_issue[t] < 0 && op_kind[t] == (read ? K_MRD : K_MWR) &&
          cyc - op_t_accept[t] > int'(starve_bound) + TURN_STALL)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic turn_step();
    logic [KEY_W-1:0] k;
    int kind;
    int pl;
    int index;
    if (turn_phase < 2 && free_tags_mirror.size() > 0) begin
      pl = free_pool_line();
      kind = chance(50) ? K_MRD : K_MWR;
      index = 2 + int'(rnd() % (keys.size() - 2));
      k = keys[index];
      k[LINE_ADDR_W] = 1'b1;
      if (pl >= 0 && (kind == K_MRD ? key_readable(k) : key_writable(k)))
        void'(launch_op(kind, k, pl, 0, 1'b0));
    end
    case (turn_phase)
      0:
      if (mirror_starved_waiting(1'b1) && mirror_starved_waiting(1'b0) &&
          free_tags_home.size() >= 2) begin
        turn_read = launch_op(K_HRD, keys[0], -1, 0, 1'b0);
        turn_write = launch_op(K_HWR, keys[1], -1, 0, 1'b0);
        turn_deadline = cyc + 20 * TURN_LIMIT;
        turn_phase = 1;
      end
      1:
      if (op_t_issue[turn_read] >= 0 && op_t_issue[turn_write] >= 0) begin
        int read_wait = op_t_issue[turn_read] - op_t_accept[turn_read];
        int write_wait = op_t_issue[turn_write] - op_t_accept[turn_write];
        $display("stats: home read waited %0d cycles, home write %0d, limit %0d", read_wait,
                 write_wait, TURN_LIMIT);
        if (read_wait > TURN_LIMIT || write_wait > TURN_LIMIT)
          fail($sformatf("home requests waited %0d (read) and %0d (write) cycles", read_wait,
                         write_wait));
        if (!mirror_starved_waiting(1'b1) || !mirror_starved_waiting(1'b0))
          fail("the mirror stream was not starved while the home requests waited");
        n_ops = ops_started;
        turn_phase = 2;
      end else if (cyc > turn_deadline) begin
        fail("a home request never left behind the starved mirror stream");
        turn_phase = 3;
      end
      default: ;
    endcase
  endtask

  // Read after a write that is taken but not yet issued. AW is held with a home write of another
  // line in the AW register, then a write of X is taken in one class and a read of X in the
  // other. The read must wait for the write's B. Round 0 has a mirror write and a recovery read,
  // round 1 a home write and a mirror read.
  int unissued_round;
  int unissued_write;
  int unissued_read;
  int unissued_b_cyc;

  task automatic unissued_step();
    logic [KEY_W-1:0] kx;
    kx = keys[1+unissued_round];
    kx[LINE_ADDR_W] = (unissued_round == 0);
    case (wrap_phase)
      0:
      if (unissued_round < 2) begin
        chan_hold = 1'b1;
        void'(pass_launch(K_HWR, keys[0]));
        wrap_phase = 1;
      end
      1:
      if (awvalid) begin
        unissued_write = pass_launch(unissued_round == 0 ? K_MWR : K_HWR, kx);
        wrap_phase = 2;
      end
      2:
      if (op_state[unissued_write] == S_MEM) begin
        unissued_read = pass_launch(K_MRD, kx);
        if (unissued_round == 0) op_class[unissued_read] = MEM_CLASS_RECOVERY;
        wrap_open_at = cyc + 60;
        wrap_phase = 3;
      end
      3:
      if (cyc >= wrap_open_at) begin
        if (op_state[unissued_read] != S_MEM) fail("the read was not taken in time");
        if (op_t_issue[unissued_read] >= 0) fail("the read left before its line's write was issued");
        if (op_t_issue[unissued_write] >= 0) fail("the write left while AW was held");
        chan_hold = 1'b0;
        wrap_phase = 4;
      end
      4:
      if (op_state[unissued_write] == S_FREE) begin
        unissued_b_cyc = cyc;
        wrap_phase = 5;
      end
      5:
      if (active_ops == 0) begin
        if (op_t_issue[unissued_read] <= unissued_b_cyc)
          fail("the read left before its line's write had its B");
        unissued_round++;
        wrap_phase = 0;
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // Drivers for the next cycle
  bit ing_hold;
  bit amo_hold;
  bit trk_rd_hold;
  bit min_rd_hold;
  bit trk_wr_hold;
  bit min_wr_hold;
  bit egr_hold;
  bit amo_rd_hold;

  task automatic drive_inputs();
    // Port A: S4 reads or plain allocations, never both
    if (q_p.size() > 0 && (q_alloc_a.size() == 0 || chance(50))) begin
      int t = q_p[0];
      p_want <= 1'b1;
      a_want <= 1'b0;
      p_line <= op_key[t][LINE_ADDR_W-1:0];
      p_mirror <= port_key(t)[LINE_ADDR_W];
      p_tag <= t[MEM_TAG_W-1:0];
      p_class <= op_class[t];
    end else if (q_alloc_a.size() > 0) begin
      p_want <= 1'b0;
      a_want <= 1'b1;
      a_dw   <= op_dw[q_alloc_a[0]];
    end else begin
      p_want <= 1'b0;
      a_want <= 1'b0;
    end
    b_want <= (q_alloc_b.size() > 0);

    // AR hold from the data buffer, in runs of up to 80 cycles
    if (ar_hold_left > 0) ar_hold_left--;
    else if (chance(ar_hold_pct)) ar_hold_left = pick(1, 80);
    ar_hold <= (ar_hold_left > 0);

    // Valid/ready ports hold their payload until taken
    if (!(ing_valid && !ing_ready)) begin
      if (q_ing.size() > 0 && !chance(ing_gap_pct)) begin
        dat_item_t d = q_ing[0];
        ing_valid <= 1'b1;
        ing_line <= d.line;
        ing_beat <= d.beat;
        ing_data <= d.data;
        ing_be <= d.be;
        ing_merge <= d.merge;
        ing_poison <= d.poison;
      end else ing_valid <= 1'b0;
    end
    if (!(amo_wr_valid && !amo_wr_ready)) begin
      if (q_amo_wr.size() > 0 && !chance(ing_gap_pct)) begin
        dat_item_t d = q_amo_wr[0];
        amo_wr_valid <= 1'b1;
        amo_wr_line <= d.line;
        amo_wr_beat <= d.beat;
        amo_wr_data <= d.data;
        amo_wr_be <= d.be;
      end else amo_wr_valid <= 1'b0;
    end
    if (!(trk_rd_valid && !trk_rd_ready)) begin
      if (q_trk_rd.size() > 0 && !chance(ing_gap_pct)) begin
        int t = q_trk_rd[0];
        trk_rd_valid <= 1'b1;
        trk_rd_key   <= port_key(t);
        trk_rd_buf   <= op_buf[t][DBUF_W-1:0];
        trk_rd_tag   <= t[MEM_TAG_W-1:0];
        trk_rd_class <= op_class[t];
      end else trk_rd_valid <= 1'b0;
    end
    if (!(min_rd_valid && !min_rd_ready)) begin
      if (q_min_rd.size() > 0 && !chance(ing_gap_pct)) begin
        int t = q_min_rd[0];
        min_rd_valid <= 1'b1;
        min_rd_key   <= op_key[t];
        min_rd_buf   <= op_buf[t][DBUF_W-1:0];
        min_rd_tag   <= t[MEM_TAG_W-1:0];
        min_rd_class <= op_class[t];
      end else min_rd_valid <= 1'b0;
    end
    if (!(trk_wr_valid && !trk_wr_ready)) begin
      if (q_trk_wr.size() > 0 && !(dir_gate && q_trk_wr[0] == dir_wr) && !chance(ing_gap_pct)) begin
        int t = q_trk_wr[0];
        trk_wr_valid <= 1'b1;
        trk_wr_key <= port_key(t);
        trk_wr_buf <= op_buf[t][DBUF_W-1:0];
        trk_wr_tag <= t[MEM_TAG_W-1:0];
        trk_wr_class <= op_class[t];
        trk_wr_strb <= op_strb[t];
        trk_wr_poison <= op_poison[t];
        trk_wr_free <= op_free[t];
      end else trk_wr_valid <= 1'b0;
    end
    if (!(min_wr_valid && !min_wr_ready)) begin
      if (q_min_wr.size() > 0 && !chance(ing_gap_pct)) begin
        int t = q_min_wr[0];
        min_wr_valid <= 1'b1;
        min_wr_key <= op_key[t];
        min_wr_buf <= op_buf[t][DBUF_W-1:0];
        min_wr_tag <= t[MEM_TAG_W-1:0];
        min_wr_class <= op_class[t];
        min_wr_strb <= op_strb[t];
        min_wr_poison <= op_poison[t];
        min_wr_free <= op_free[t];
      end else min_wr_valid <= 1'b0;
    end
    if (!(egr_valid_q && !egr_ready)) begin
      if (q_egr.size() > 0 && !chance(egr_gap_pct)) begin
        egr_valid_q <= 1'b1;
        egr_line_q  <= q_egr[0].line;
        egr_beat_q  <= q_egr[0].beat;
      end else egr_valid_q <= 1'b0;
    end
    if (!(amo_rd_valid && !amo_rd_ready)) begin
      if (q_amo_rd.size() > 0 && !chance(egr_gap_pct)) begin
        amo_rd_valid <= 1'b1;
        amo_rd_line  <= q_amo_rd[0].line;
        amo_rd_beat  <= q_amo_rd[0].beat;
      end else amo_rd_valid <= 1'b0;
    end

    // One-cycle pulses
    begin
      logic [DBUF_LINES-1:0] tv = '0;
      logic [DBUF_LINES-1:0] iv = '0;
      logic [DBUF_LINES-1:0] ev = '0;
      logic [DBUF_LINES-1:0] dv = '0;
      while (q_free.size() > 0) begin
        int l = q_free.pop_front();
        case (rnd() % 3)
          0: tv[l] = 1'b1;
          1: iv[l] = 1'b1;
          default: ev[l] = 1'b1;
        endcase
      end
      if (dw_hold == 0) begin
        while (q_dw_done.size() > 0) begin
          int e = q_dw_done.pop_front();
          if (dm_dw[e/TAGS] && dm_owner[e/TAGS] == e % TAGS) dv[e/TAGS] = 1'b1;
        end
      end
      trk_free_vec <= tv;
      ing_free_vec <= iv;
      egr_free_vec <= ev;
      dat_wait_done_vec <= dv;
    end

    // Slave ready signals
    // Mirror-region reads and writes are taken only once they have waited their stall
    if (arvalid && !arready) ar_wait++;
    else ar_wait = 0;
    arready <= chance(ar_ready_pct) &&
        (ar_mirror_stall == 0 || (arvalid && (!araddr[AXI_ADDR_W-1] || ar_wait >= ar_mirror_stall))) &&
        !(chan_hold && wrap_kind == K_MRD);
    if (awvalid && !awready) aw_wait++;
    else aw_wait = 0;
    awready <= chance(aw_ready_pct) &&
        (aw_mirror_stall == 0 || (awvalid && (!awaddr[AXI_ADDR_W-1] || aw_wait >= aw_mirror_stall))) &&
        !(chan_hold && wrap_kind == K_MWR);
    wready <= chance(w_ready_pct);
    pool_ready <= chance(pool_ready_pct);
    if (pool_pend) begin
      pool_rd_data   <= pool_data[pool_pend_line*2+pool_pend_beat];
      pool_rd_poison <= pool_psn[pool_pend_line];
      pool_pend = 1'b0;
    end
    wread_pool_q <= wread_valid && wread_pool && pool_ready;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main loop
  always @(posedge clk) begin
    if (rst_n) begin
      cyc++;
      compare_reads();
      observe_ar_presentation();
      observe_aw_presentation();
      slave_ar_r();
      slave_aw_w_b();
      observe_buffer_writes();
      observe_alloc_free();
      observe_requests();
      observe_done();
      observe_buffer_reads();
      observe_events();
      advance_ops();
      if (directed) directed_step();
      else if (line_block) line_block_step();
      else if (pass_kind >= 0) pass_step();
      else if (order_test) order_step();
      else if (unissued_test) unissued_step();
      else if (turn_test) turn_step();
      else if (check_wrap) wrap_step();
      else generate_op();
      slave_r_drive();
      slave_b_drive();
      drive_inputs();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Configuration per test
  // Directed tests: a ready slave, no errors and no extra buffer traffic
  task automatic quiet();
    max_cycles = 20000;
    nkeys = 8;
    starve_bound = 20'd64;
    pre_pct = 0;
    post_pct = 0;
    amo_pct = 0;
    amo_rd_pct = 0;
    via_b_pct = 0;
    dw_pct = 0;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_gap_pct = 0;
    b_gap_pct = 0;
    pool_ready_pct = 100;
    egr_gap_pct = 0;
    ing_gap_pct = 0;
    poison_pct = 0;
    slverr_pct = 0;
    decerr_pct = 0;
    berr_pct = 0;
    wpoison_pct = 0;
    dat_poison_pct = 0;
    recovery_pct = 0;
  endtask

  task automatic configure();
    n_ops = 400;
    max_cycles = 200000;
    w_hrd = 40;
    w_hwr = 30;
    w_mrd = 15;
    w_mwr = 15;
    w_ham = 5;
    gen_pct = 50;
    max_active = 60;
    p_pct = 50;
    pre_pct = 10;
    post_pct = 10;
    amo_pct = 10;
    amo_rd_pct = 20;
    merge_pct = 30;
    partial_strb_pct = 10;
    ar_ready_pct = 70;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    r_gap_pct = 20;
    b_gap_pct = 20;
    pool_ready_pct = 70;
    egr_gap_pct = 20;
    ing_gap_pct = 20;
    rd_lat_min = 5;
    rd_lat_max = 40;
    wr_lat_min = 3;
    wr_lat_max = 30;
    poison_pct = 2;
    slverr_pct = 1;
    decerr_pct = 1;
    berr_pct = 2;
    wpoison_pct = 5;
    dat_poison_pct = 3;
    full_be_pct = 0;
    nkeys = 48;
    recovery_pct = 10;
    free_on_done_pct = 50;
    dw_hold = 0;
    dw_pct = 70;
    b_stall_until = 0;
    via_b_pct = 30;
    aw_mirror_stall = 0;
    ar_mirror_stall = 0;
    ar_hold_pct = 0;
    directed = 1'b0;
    dir_rounds = 0;
    wrap_kind = -1;
    starve_bound = STARVE_BOUND_RESET;
    first_beat_mode = 1'b0;
    promote_at = 0;
    case (test_name)
      "mem_basic": begin
        n_ops = 40;
        gen_pct = 10;
        max_active = 2;
        ar_ready_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        r_gap_pct = 0;
        b_gap_pct = 0;
        pool_ready_pct = 100;
        egr_gap_pct = 0;
        ing_gap_pct = 0;
        poison_pct = 0;
        slverr_pct = 0;
        decerr_pct = 0;
        berr_pct = 0;
        wpoison_pct = 0;
        dat_poison_pct = 0;
        nkeys = 4;
        check_first_beat = 1'b0;
      end
      "mem_random": begin
        n_ops = 2000;
      end
      "mem_ar_hold": begin
        n_ops = 2000;
        ar_hold_pct = 2;
      end
      "mem_promoted": begin
        n_ops = 2400;
        promote_at = 1200;
        nkeys = 24;
      end
      "mem_same_line_order": begin
        n_ops = 1200;
        nkeys = 3;
        w_hrd = 30;
        w_hwr = 50;
        w_mrd = 5;
        w_mwr = 15;
        gen_pct = 80;
        wr_lat_min = 1;
        wr_lat_max = 60;
        check_same_line = 1'b1;
      end
      "mem_starvation": begin
        n_ops = 1500;
        w_hrd = 80;
        w_hwr = 0;
        w_mrd = 20;
        w_mwr = 0;
        w_ham = 0;
        gen_pct = 100;
        max_active = 120;
        p_pct = 70;
        pre_pct = 0;
        post_pct = 0;
        amo_rd_pct = 0;
        ar_ready_pct = 40;
        r_gap_pct = 0;
        egr_gap_pct = 0;
        ing_gap_pct = 0;
        rd_lat_min = 30;
        rd_lat_max = 40;
        poison_pct = 0;
        slverr_pct = 0;
        decerr_pct = 0;
        recovery_pct = 0;
        nkeys = 200;
        starve_bound = 20'd24;
        check_starve = 1'b1;
      end
      "mem_poison": begin
        n_ops = 800;
        poison_pct = 15;
        slverr_pct = 8;
        decerr_pct = 8;
        berr_pct = 15;
        wpoison_pct = 20;
        dat_poison_pct = 15;
        nkeys = 16;
        check_poison = 1'b1;
      end
      "mem_poison_cover": begin
        n_ops = 800;
        poison_pct = 30;
        slverr_pct = 0;
        decerr_pct = 0;
        dat_poison_pct = 0;
        pre_pct = 60;
        post_pct = 60;
        full_be_pct = 50;
        nkeys = 16;
        check_replaced = 1'b1;
      end
      "mem_merge": begin
        n_ops = 800;
        w_hrd = 50;
        w_hwr = 50;
        w_mrd = 0;
        w_mwr = 0;
        w_ham = 40;
        pre_pct = 60;
        post_pct = 60;
        amo_pct = 50;
        amo_rd_pct = 60;
        merge_pct = 50;
        partial_strb_pct = 40;
        egr_gap_pct = 0;
        r_gap_pct = 0;
        rd_lat_min = 2;
        rd_lat_max = 8;
        check_merge = 1'b1;
      end
      "mem_first_beat": begin
        n_ops = 60;
        w_hrd = 100;
        w_hwr = 0;
        w_mrd = 0;
        w_mwr = 0;
        w_ham = 0;
        gen_pct = 5;
        max_active = 1;
        p_pct = 100;
        pre_pct = 0;
        post_pct = 0;
        amo_rd_pct = 0;
        ar_ready_pct = 100;
        r_gap_pct = 0;
        poison_pct = 0;
        slverr_pct = 0;
        decerr_pct = 0;
        first_beat_mode = 1'b1;
        check_first_beat = 1'b1;
      end
      "mem_full": begin
        n_ops = 1500;
        dw_pct = 100;
        via_b_pct = 5;
        w_ham = 0;
        b_stall_until = 1 << 30;
        w_hrd = 45;
        w_hwr = 40;
        w_mrd = 10;
        w_mwr = 5;
        gen_pct = 100;
        max_active = 200;
        rd_lat_min = 60;
        rd_lat_max = 120;
        wr_lat_min = 60;
        wr_lat_max = 120;
        ar_ready_pct = 60;
        aw_ready_pct = 60;
        w_ready_pct = 50;
        r_gap_pct = 30;
        b_gap_pct = 30;
        nkeys = 400;
        dw_hold = 1;
        check_full = 1'b1;
      end
      "mem_order_starved": begin
        directed = 1'b1;
        dir_rounds = 24;
        n_ops = dir_rounds * (DIR_BLOCKERS + 2);
        max_cycles = 60000;
        nkeys = 32;
        starve_bound = 20'd16;
        aw_mirror_stall = 24;
        pre_pct = 0;
        post_pct = 0;
        amo_pct = 0;
        amo_rd_pct = 0;
        ar_ready_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        r_gap_pct = 0;
        b_gap_pct = 0;
        pool_ready_pct = 100;
        egr_gap_pct = 0;
        ing_gap_pct = 0;
        rd_lat_min = 5;
        rd_lat_max = 10;
        wr_lat_min = 3;
        wr_lat_max = 10;
        poison_pct = 0;
        slverr_pct = 0;
        decerr_pct = 0;
        berr_pct = 0;
        wpoison_pct = 0;
        dat_poison_pct = 0;
        recovery_pct = 0;
      end
      "mem_read_wrap", "mem_write_wrap": begin
        wrap_kind = (test_name == "mem_read_wrap") ? K_MRD : K_MWR;
        check_wrap = 1'b1;
        n_ops = WRAP_HOMES + 2;
        max_cycles = STAMP_RANGE + 20000;
        nkeys = 8;
        starve_bound = 20'd64;
        pre_pct = 0;
        post_pct = 0;
        amo_pct = 0;
        amo_rd_pct = 0;
        via_b_pct = 0;
        dw_pct = 0;
        ar_ready_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        r_gap_pct = 0;
        b_gap_pct = 0;
        pool_ready_pct = 100;
        egr_gap_pct = 0;
        ing_gap_pct = 0;
        poison_pct = 0;
        slverr_pct = 0;
        decerr_pct = 0;
        berr_pct = 0;
        wpoison_pct = 0;
        dat_poison_pct = 0;
        recovery_pct = 0;
      end
      "mem_read_line_block": begin
        line_block = 1'b1;
        check_wrap = 1'b1;
        quiet();
        n_ops = BLOCK_HOMES + 3;
        nkeys = 16;
        ar_ready_pct = 10;
      end
      "mem_pass_home_read", "mem_pass_home_write", "mem_pass_mirror_read",
          "mem_pass_mirror_write": begin
        pass_kind = (test_name == "mem_pass_home_read") ? K_HRD :
            (test_name == "mem_pass_home_write") ? K_HWR :
            (test_name == "mem_pass_mirror_read") ? K_MRD : K_MWR;
        quiet();
        n_ops = 3;
      end
      "mem_same_line_held": begin
        order_test = 1'b1;
        quiet();
        n_ops = ORDER_ROUNDS * 4;
        nkeys = 2 * ORDER_ROUNDS;
      end
      "mem_home_turn": begin
        turn_test = 1'b1;
        quiet();
        n_ops = 1 << 20;
        nkeys = 64;
        starve_bound = 20'd16;
        ar_mirror_stall = TURN_STALL;
        aw_mirror_stall = TURN_STALL;
        rd_lat_min = 5;
        rd_lat_max = 10;
        wr_lat_min = 3;
        wr_lat_max = 10;
      end
      "mem_read_unissued_write": begin
        unissued_test = 1'b1;
        wrap_kind = K_MWR;
        quiet();
        n_ops = 6;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  initial begin
    int rc;
    check_starve = 1'b0;
    check_wrap = 1'b0;
    line_block = 1'b0;
    order_test = 1'b0;
    unissued_test = 1'b0;
    turn_test = 1'b0;
    turn_phase = 0;
    ar_home_turn = 1'b0;
    aw_home_turn = 1'b0;
    home_rd_past_starved = 0;
    home_wr_past_starved = 0;
    pass_kind = -1;
    block_homes = 0;
    order_round = 0;
    unissued_round = 0;
    for (int i = 0; i < 4; i++) begin
      order_writes[i] = -1;
      order_done[i] = -1;
    end
    wrap_phase = 0;
    wrap_mirror = -1;
    wrap_wait = -1;
    chan_hold = 1'b0;
    check_full = 1'b0;
    check_first_beat = 1'b0;
    check_same_line = 1'b0;
    check_merge = 1'b0;
    check_poison = 1'b0;
    check_replaced = 1'b0;
    poison_replaced = 0;
    failed = 1'b0;
    cyc = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "mem_basic";
    if (!$value$plusargs("name=%s", report_name)) report_name = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h1234_5678 ^ (seed * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 1;
    configure();
    for (int i = 0; i < nkeys; i++) begin
      logic [KEY_W-1:0] k;
      int unsigned hi;
      hi = rnd();
      k  = {1'b0, hi[13:0], rnd()};
      // Half the lines of the promotion test hash to the partner
      if (promote_at > 0 && i % 2 == 0) k[3:0] = k[3:0] ^ slice_of_line(k[LINE_ADDR_W-1:0]) ^ PARTNER;
      keys.push_back(k);
    end
    for (int t = 0; t < MIRROR_TAG_BASE; t++) free_tags_home.push_back(t);
    for (int t = MIRROR_TAG_BASE; t < TAGS; t++) free_tags_mirror.push_back(t);
    for (int t = 0; t < TAGS; t++) op_state[t] = S_FREE;
    for (int l = 0; l < DBUF_LINES; l++) begin
      dm_busy[l] = 1'b0;
      dm_dw[l] = 1'b0;
      dm_owner[l] = -1;
    end
    for (int l = 0; l < POOL_LINES; l++) begin
      pool_busy[l]  = 1'b0;
      pool_owner[l] = -1;
      pool_psn[l]   = 1'b0;
    end
    for (int i = 0; i < 64; i++) begin
      ar_id_used[i]  = 1'b0;
      aw_id_used[i]  = 1'b0;
      event_count[i] = 0;
    end
    b_busy = -1;
    aw_wait = 0;
    dir_round = 0;
    dir_phase = 0;
    dir_wr = 0;
    dir_rd = 0;
    dir_gate = 1'b0;
    dir_held = 0;
    dir_same_cycle = 0;
    r_busy = 1'b0;
    r_stall = 1'b0;
    p_check_cycle = -1;
    ar_hold = 1'b0;
    ar_hold_left = 0;
    ar_hold_last = 1'b0;
    ar_hold_waits = 0;
    dbuf_hold_cycles = 0;
    active_ops = 0;
    ops_started = 0;
    ops_done = 0;
    p_want = 1'b0;
    a_want = 1'b0;
    a_dw = 1'b0;
    b_want = 1'b0;
    trk_rd_valid = 1'b0;
    min_rd_valid = 1'b0;
    trk_wr_valid = 1'b0;
    min_wr_valid = 1'b0;
    ing_valid = 1'b0;
    amo_wr_valid = 1'b0;
    egr_valid_q = 1'b0;
    amo_rd_valid = 1'b0;
    trk_free_vec = '0;
    ing_free_vec = '0;
    egr_free_vec = '0;
    dat_wait_done_vec = '0;
    arready = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    pool_ready = 1'b0;
    wread_pool_q = 1'b0;
    promoted = 1'b0;
    p_line = '0;
    p_mirror = 1'b0;
    p_tag = '0;
    p_class = '0;
    repeat (5) @(posedge clk);
    // Nothing moves on AXI while in reset
    if (arvalid || awvalid || wvalid || rready || bready) fail("AXI activity during reset");
    @(negedge clk);
    rst_n = 1'b1;

    // Run until every op is done or the watchdog fires
    while (!failed && cyc < max_cycles && (ops_done < n_ops || active_ops > 0)) begin
      @(posedge clk);
      // In the full test, dat_wait lines are held until the cap has been reached for a while
      if (dw_hold != 0 && dw_peak >= DBUF_DAT_WAIT_MAX && dw_cap_cycle < 0) dw_cap_cycle = cyc;
      if (dw_hold != 0 && ((dw_cap_cycle >= 0 && cyc > dw_cap_cycle + 50) || cyc > 20000)) begin
        dw_hold = 0;
        b_stall_until = cyc;
        r_stall = check_full;
        r_stall_cycle = cyc;
      end
      // Then read data is held back until every read slot is in use for a while
      if (r_stall && rd_open < MEM_READS) r_stall_cycle = cyc;
      if (r_stall && cyc > r_stall_cycle + 20) r_stall = 1'b0;
    end
    repeat (200) @(posedge clk);
    if (!failed && cyc >= max_cycles)
      fail($sformatf("watchdog: %0d of %0d ops done after %0d cycles", ops_done, n_ops, cyc));

    // Final checks
    if (!failed) begin
      if (slv_rd.size() != 0 || slv_b.size() != 0 || slv_aw.size() != 0 || slv_w.size() != 0)
        fail("AXI traffic left over at the end");
      if (exp_events.size() != 0)
        fail($sformatf("%0d expected error events never came", exp_events.size()));
      if (wr_err_done_count != b_err_count) fail("write completions with error do not match B");
      foreach (ref_img[k]) begin
        logic [LINE_BITS-1:0] s;
        s = slv_get(k);
        if (s != ref_img[k]) begin
          fail($sformatf("memory line %h differs from the reference: %h vs %h", k, s, ref_img[k]));
          break;
        end
        if (slv_psn[k] != ref_psn[k]) begin
          fail($sformatf("memory poison of line %h differs from the reference", k));
          break;
        end
      end
    end
    if (!failed && check_full) begin
      if (max_rd_open != MEM_READS) fail($sformatf("only %0d reads open at most", max_rd_open));
      if (max_wr_open != MEM_WRITES) fail($sformatf("only %0d writes open at most", max_wr_open));
      if (dw_peak != DBUF_DAT_WAIT_MAX) fail($sformatf("dat_wait lines peaked at %0d", dw_peak));
      if (b_first_seen == 0) fail("a last free line was never kept for port B");
    end
    if (!failed && check_starve) begin
      if (mirror_waits < 50) fail("too few mirror reads measured");
      if (mirror_wait_bounded * 2 < mirror_waits)
        fail($sformatf(
             "home did not go first: %0d of %0d mirror reads reached the bound",
             mirror_wait_bounded,
             mirror_waits
             ));
    end
    if (!failed && line_block) begin
      if (wrap_phase != 5) fail("the write was never released");
      else if (wrap_wait < int'(starve_bound))
        fail($sformatf("the mirror read waited only %0d cycles, home reads never went first",
                       wrap_wait));
    end else if (!failed && pass_kind >= 0) begin
      if (wrap_phase != 5) fail("the pass test did not finish");
    end else if (!failed && order_test) begin
      if (order_round != ORDER_ROUNDS) fail($sformatf("%0d of %0d rounds ran", order_round,
                                                      ORDER_ROUNDS));
    end else if (!failed && unissued_test) begin
      if (unissued_round != 2) fail($sformatf("%0d of 2 rounds ran", unissued_round));
    end else if (!failed && turn_test) begin
      if (turn_phase != 2) fail("the home requests were never measured");
      else if (home_rd_past_starved == 0 || home_wr_past_starved == 0)
        fail("no home request went ahead of a starved mirror request");
    end else if (!failed && check_wrap) begin
      if (wrap_phase != 4) fail("the channel was never opened");
      else if (wrap_wait < STAMP_RANGE)
        fail($sformatf("the mirror request waited only %0d cycles", wrap_wait));
    end
    if (!failed && check_first_beat) begin
      if (first_beat_checks < 40) fail("too few first-beat measurements");
      if (ar_latency_checks < 20) fail("too few S4 to AR measurements");
    end
    if (!failed && check_same_line && same_line_overlaps < 50)
      fail($sformatf("only %0d overlapping same-line writes", same_line_overlaps));
    if (!failed && directed) begin
      if (dir_round != dir_rounds) fail($sformatf("%0d of %0d rounds ran", dir_round, dir_rounds));
      if (dir_same_cycle * 2 < dir_rounds / 4)
        fail($sformatf("write and S4 read met in one cycle in only %0d rounds", dir_same_cycle));
    end
    if (!failed && promote_at > 0) begin
      $display("stats: partner lines before %0d after %0d, own lines after %0d, mirror after %0d, home reads of mirror copies %0d",
               partner_before, partner_after, own_after, mirror_after, mirror_copy_reads);
      if (!promoted) fail("the test never promoted");
      if (partner_before < 100 || partner_after < 100 || own_after < 100 || mirror_after < 50 ||
          mirror_copy_reads < 20)
        fail("too few ops of some kind around the promotion");
    end
    if (!failed && ar_hold_pct > 0 && ar_hold_waits < 1000)
      fail($sformatf("reads waited under the hold in only %0d cycles", ar_hold_waits));
    if (!failed && check_merge && rmw_writes < 200)
      fail($sformatf("only %0d merging writes", rmw_writes));
    if (!failed && check_replaced && poison_replaced == 0)
      fail("no poisoned fill was replaced by a full DAT-in write");
    if (!failed && check_poison) begin
      if (event_count[ERR_MEM_POISON] == 0 || event_count[ERR_MEM_SLVERR] == 0 ||
          event_count[ERR_MEM_DECERR] == 0 || event_count[ERR_MEM_WRITE_ERROR] == 0)
        fail("an error event kind was never seen");
    end
    $display(
        "stats: cycles %0d ops %0d max reads %0d max writes %0d overlaps %0d merges %0d cap at %0d",
        cyc, ops_done, max_rd_open, max_wr_open, same_line_overlaps, rmw_writes, dw_cap_cycle);
    $display(
        "stats: mirror waits %0d max %0d at bound %0d, home waits %0d avg %0d, dat_wait peak %0d",
        mirror_waits, mirror_wait_max, mirror_wait_bounded, home_waits,
        home_waits > 0 ? home_wait_sum / home_waits : 0, dw_peak);
    if (ar_hold_pct > 0) $display("stats: hold cycles with a read waiting %0d", ar_hold_waits);
    if (check_replaced) $display("stats: poisoned fills replaced %0d", poison_replaced);
    $display("stats: data buffer hold cycles %0d", dbuf_hold_cycles);
    if (check_wrap)
      $display("stats: mirror request waited %0d cycles, stamp range %0d", wrap_wait, STAMP_RANGE);
    if (directed)
      $display("stats: directed rounds %0d, reads held behind their write %0d, same-cycle pairs %0d",
               dir_round, dir_held, dir_same_cycle);
    if (failed) begin
      $display("TEST FAILED %s: %s", report_name, fail_reason);
      $error("test failed");
    end else begin
      $display("TEST PASSED %s", report_name);
    end
    $finish;
  end

endmodule
