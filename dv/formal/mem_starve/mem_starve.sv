// Memory master read side: a mirror read waits at most STARVE_BOUND cycles plus one for each
// slot, counting the cycles in which the AR register is free and no write is open or taken.
// AR backpressure and open writes are free, so a read may wait past the stamp range.
module mem_starve (
    clk,
    rst_n,
    ras_mem_starve_bound,
    mem_promoted,
    strap_partner_id,
    pipe_mem_rd_s4,
    pipe_mem_rd_line_addr_s4,
    pipe_mem_rd_mirror_s4,
    pipe_mem_rd_buf_s4,
    pipe_mem_rd_tag_s4,
    pipe_mem_rd_class_s4,
    trk_mem_rd_valid,
    trk_mem_rd_line_addr,
    trk_mem_rd_mirror,
    trk_mem_rd_buf,
    trk_mem_rd_tag,
    trk_mem_rd_class,
    min_mem_rd_valid,
    min_mem_rd_line_addr,
    min_mem_rd_mirror,
    min_mem_rd_buf,
    min_mem_rd_tag,
    min_mem_rd_class,
    mem_wr_open,
    mem_wr_lines,
    mem_wr_new,
    mem_wr_new_line,
    m_axi_arready,
    m_axi_rvalid,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_ruser
);
  `include "sch_params.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"
  localparam LINE_W = LINE_ADDR_W + 1;
  localparam STAMP_W = TIMER_W + 1;

  input logic clk;
  input logic rst_n;
  input logic [TIMER_W-1:0] ras_mem_starve_bound;
  input logic mem_promoted;
  input logic [SLICE_W-1:0] strap_partner_id;
  input logic pipe_mem_rd_s4;
  input logic [LINE_ADDR_W-1:0] pipe_mem_rd_line_addr_s4;
  input logic pipe_mem_rd_mirror_s4;
  input logic [DBUF_W-1:0] pipe_mem_rd_buf_s4;
  input logic [MEM_TAG_W-1:0] pipe_mem_rd_tag_s4;
  input logic [MEM_CLASS_W-1:0] pipe_mem_rd_class_s4;
  input logic trk_mem_rd_valid;
  input logic [LINE_ADDR_W-1:0] trk_mem_rd_line_addr;
  input logic trk_mem_rd_mirror;
  input logic [DBUF_W-1:0] trk_mem_rd_buf;
  input logic [MEM_TAG_W-1:0] trk_mem_rd_tag;
  input logic [MEM_CLASS_W-1:0] trk_mem_rd_class;
  input logic min_mem_rd_valid;
  input logic [LINE_ADDR_W-1:0] min_mem_rd_line_addr;
  input logic min_mem_rd_mirror;
  input logic [DBUF_W-1:0] min_mem_rd_buf;
  input logic [MEM_TAG_W-1:0] min_mem_rd_tag;
  input logic [MEM_CLASS_W-1:0] min_mem_rd_class;
  input logic [MEM_WRITES-1:0] mem_wr_open;
  input logic [MEM_WRITES*LINE_W-1:0] mem_wr_lines;
  input logic mem_wr_new;
  input logic [LINE_W-1:0] mem_wr_new_line;
  input logic m_axi_arready;
  input logic m_axi_rvalid;
  input logic [AXI_ID_W-1:0] m_axi_rid;
  input logic [AXI_DATA_W-1:0] m_axi_rdata;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rlast;
  input logic m_axi_ruser;

  logic mem_pipe_rd_ok;
  logic mem_trk_rd_ready;
  logic mem_min_rd_ready;
  logic m_axi_arvalid;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic m_axi_rready;
  logic mem_dbuf_wr_valid;
  logic mem_dbuf_wr_pool;
  logic [DBUF_W-1:0] mem_dbuf_wr_line;
  logic [BEAT_W-1:0] mem_dbuf_wr_beat;
  logic [DATA_W-1:0] mem_dbuf_wr_data;
  logic mem_dbuf_wr_poison;
  logic mem_trk_rd_done;
  logic [MEM_TAG_W-1:0] mem_trk_rd_tag;
  logic [DBUF_W-1:0] mem_trk_rd_buf;
  logic mem_trk_rd_poisoned;
  logic mem_min_rd_done;
  logic [MEM_TAG_W-1:0] mem_min_rd_tag;
  logic [DBUF_W-1:0] mem_min_rd_buf;
  logic mem_min_rd_poisoned;
  logic mem_rd_err_valid;
  logic [ERR_CODE_W-1:0] mem_rd_err_code;
  logic [ADDR_W-1:0] mem_rd_err_addr;
  logic [ERR_ID_W-1:0] mem_rd_err_id;
  logic [STAMP_W-1:0] mem_now;

  sch_mem_rd dut (
      .clk(clk),
      .rst_n(rst_n),
      .mem_now(mem_now),
      .ras_mem_starve_bound(ras_mem_starve_bound),
      .mem_promoted(mem_promoted),
      .strap_partner_id(strap_partner_id),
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
      .mem_wr_open(mem_wr_open),
      .mem_wr_lines(mem_wr_lines),
      .mem_wr_new(mem_wr_new),
      .mem_wr_new_line(mem_wr_new_line),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(m_axi_ruser),
      .mem_dbuf_wr_valid(mem_dbuf_wr_valid),
      .mem_dbuf_wr_pool(mem_dbuf_wr_pool),
      .mem_dbuf_wr_line(mem_dbuf_wr_line),
      .mem_dbuf_wr_beat(mem_dbuf_wr_beat),
      .mem_dbuf_wr_data(mem_dbuf_wr_data),
      .mem_dbuf_wr_poison(mem_dbuf_wr_poison),
      .mem_trk_rd_done(mem_trk_rd_done),
      .mem_trk_rd_tag(mem_trk_rd_tag),
      .mem_trk_rd_buf(mem_trk_rd_buf),
      .mem_trk_rd_poisoned(mem_trk_rd_poisoned),
      .mem_min_rd_done(mem_min_rd_done),
      .mem_min_rd_tag(mem_min_rd_tag),
      .mem_min_rd_buf(mem_min_rd_buf),
      .mem_min_rd_poisoned(mem_min_rd_poisoned),
      .mem_rd_err_valid(mem_rd_err_valid),
      .mem_rd_err_code(mem_rd_err_code),
      .mem_rd_err_addr(mem_rd_err_addr),
      .mem_rd_err_id(mem_rd_err_id)
  );

  localparam int SLOT_W = 5;

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Cycle stamp as the memory master keeps it, and the bound register, which holds still
  logic [TIMER_W-1:0] bound;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mem_now <= '0;
    else mem_now <= mem_now + 1'b1;
  end
  always_ff @(posedge clk) if (!rst_n) bound <= ras_mem_starve_bound;

  // Slots on the AR channel and their beats, so that memory answers only what was asked
  logic [MEM_READS-1:0] issued;
  logic [MEM_READS-1:0] second_beat;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued <= '0;
      second_beat <= '0;
    end else begin
      for (int s = 0; s < MEM_READS; s++) begin
        if (m_axi_rvalid && m_axi_rready && m_axi_rid == AXI_ID_W'(s)) begin
          second_beat[s] <= !m_axi_rlast;
          if (m_axi_rlast) issued[s] <= 1'b0;
        end
        if (m_axi_arvalid && m_axi_arready && m_axi_arid == AXI_ID_W'(s)) begin
          issued[s] <= 1'b1;
          second_beat[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n) begin
      assume (ras_mem_starve_bound == bound);
      assume (!pipe_mem_rd_s4 || mem_pipe_rd_ok);
      if (m_axi_rvalid) begin
        assume (m_axi_rid < MEM_READS && issued[m_axi_rid[SLOT_W-1:0]]);
        assume (m_axi_rlast == second_beat[m_axi_rid[SLOT_W-1:0]]);
      end
    end
  end

  // Mirror reads waiting in their class queue, the counted cycles they waited and all cycles
  // since they came, the latter held at its top value
  localparam int ELAPSED_W = STAMP_W + 1;
  logic [MEM_READS-1:0] waiting;
  logic [$clog2(MEM_READS)+TIMER_W+1:0] waited[MEM_READS];
  logic [ELAPSED_W-1:0] elapsed[MEM_READS];
  logic counted;
  assign counted = (!m_axi_arvalid || m_axi_arready) && mem_wr_open == '0 && !mem_wr_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= '0;
      for (int s = 0; s < MEM_READS; s++) begin
        waited[s] <= '0;
        elapsed[s] <= '0;
      end
    end else begin
      for (int s = 0; s < MEM_READS; s++) begin
        if (waiting[s] && counted) waited[s] <= waited[s] + 1'b1;
        if (waiting[s] && elapsed[s] != '1) elapsed[s] <= elapsed[s] + 1'b1;
        if (dut.rd_ar_load && dut.rd_ar_slot == SLOT_W'(s)) waiting[s] <= 1'b0;
        if ((pipe_mem_rd_s4 && dut.rd_p_mirror_class && dut.rd_p_slot == SLOT_W'(s)) ||
            (dut.rd_q_take && dut.rd_q_mirror_class && dut.rd_q_slot == SLOT_W'(s))) begin
          waiting[s] <= 1'b1;
          waited[s] <= '0;
          elapsed[s] <= '0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < MEM_READS; s++) assert (!waiting[s] || waited[s] <= bound + MEM_READS);
    end
  end

  // Helpers for the induction. The mirror queue holds exactly the waiting slots, oldest first,
  // each stamped when it came, and an entry at position p has waited at most bound + slots - 1 - p
  // counted cycles. A slot's half-lap count is the number of half-lap ends since it came, up to
  // three, and below three the stamp age is still exact.
  localparam int HALF = 1 << (TIMER_W - 1);
  localparam int PTR_W = $clog2(MEM_READS);
  logic [PTR_W-1:0] position[MEM_READS];
  logic [PTR_W-1:0] home_position[MEM_READS];
  logic [MEM_READS-1:0] queued;
  logic [SLOT_W-1:0] slot[MEM_READS];
  logic [STAMP_W-1:0] age[MEM_READS];
  int laps[MEM_READS];
  logic [$clog2(MEM_READS+1)-1:0] waiting_count;
  logic [$clog2(MEM_READS+1)-1:0] busy_count;
  always_comb begin
    waiting_count = '0;
    busy_count = '0;
    for (int k = 0; k < MEM_READS; k++) begin
      position[k] = PTR_W'(k) - dut.u_mirror_queue.read_ptr;
      home_position[k] = PTR_W'(k) - dut.u_home_queue.read_ptr;
      queued[k] = position[k] < dut.u_mirror_queue.count;
      slot[k] = dut.u_mirror_queue.entries[k][SLOT_W-1:0];
      age[k] = mem_now - dut.u_mirror_queue.entries[k][SLOT_W+:STAMP_W];
      begin
        int offset;
        int first;
        offset = int'(dut.u_mirror_queue.entries[k][SLOT_W+:STAMP_W]) % HALF;
        first = (offset == HALF - 1) ? HALF : HALF - 1 - offset;
        laps[k] = (int'(elapsed[slot[k]]) >= first) ? (int'(elapsed[slot[k]]) - first) / HALF + 1 : 0;
      end
      waiting_count += waiting[k];
      busy_count += dut.rd_busy_q[k];
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (waiting_count == dut.u_mirror_queue.count);
      assert (dut.u_mirror_queue.write_ptr == PTR_W'(dut.u_mirror_queue.read_ptr + dut.u_mirror_queue.count));
      assert ((waiting & ~dut.rd_busy_q) == '0);
      assert ((waiting & issued) == '0);
      assert ((issued & ~dut.rd_busy_q) == '0);
      assert (dut.rd_free_count_q == MEM_READS - busy_count);
      if (m_axi_arvalid) begin
        assert (m_axi_arid < MEM_READS && dut.rd_busy_q[m_axi_arid[SLOT_W-1:0]]);
        assert (!issued[m_axi_arid[SLOT_W-1:0]] && !waiting[m_axi_arid[SLOT_W-1:0]]);
      end
      if (dut.rd_beat_valid) begin
        assert (dut.rd_beat_slot < MEM_READS && dut.rd_busy_q[dut.rd_beat_slot]);
        assert (!waiting[dut.rd_beat_slot]);
        assert (dut.rd_beat_last == !issued[dut.rd_beat_slot]);
      end
      for (int k = 0; k < MEM_READS; k++) begin
        if (home_position[k] < dut.u_home_queue.count) begin
          assert (dut.u_home_queue.entries[k] < MEM_READS);
          assert (dut.rd_busy_q[dut.u_home_queue.entries[k]] && !waiting[dut.u_home_queue.entries[k]]);
          assert (!issued[dut.u_home_queue.entries[k]]);
          assert (!m_axi_arvalid || m_axi_arid != AXI_ID_W'(dut.u_home_queue.entries[k]));
          for (int other = 0; other < MEM_READS; other++) begin
            if (other != k && home_position[other] < dut.u_home_queue.count)
              assert (dut.u_home_queue.entries[other] != dut.u_home_queue.entries[k]);
          end
        end
      end
      assert (dut.u_home_queue.write_ptr == PTR_W'(dut.u_home_queue.read_ptr + dut.u_home_queue.count));
      assert (dut.u_home_queue.count <= MEM_READS);
      for (int k = 0; k < MEM_READS; k++) begin
        if (queued[k]) begin
          assert (slot[k] < MEM_READS && waiting[slot[k]]);
          assert (waited[slot[k]] <= elapsed[slot[k]]);
          assert (waited[slot[k]] <= bound + MEM_READS - 1 - position[k]);
          if (dut.rd_lap_q[slot[k]] != 2'd3) begin
            assert (int'(dut.rd_lap_q[slot[k]]) == laps[k]);
            assert (int'(age[k]) == int'(elapsed[slot[k]]) + 1);
          end else begin
            assert (laps[k] >= 3);
          end
          for (int other = 0; other < MEM_READS; other++) begin
            if (other != k && queued[other]) begin
              assert (slot[other] != slot[k]);
              if (position[other] > position[k]) begin
                assert (waited[slot[other]] <= waited[slot[k]]);
                assert (elapsed[slot[other]] <= elapsed[slot[k]]);
              end
            end
          end
        end
      end
    end
  end
endmodule
