// Bound assertions for the data buffer

module sch_dbuf_chk (
    clk,
    rst_n,
    dbuf_pipe_avail,
    dbuf_pipe_avail_dat_wait,
    dbuf_pipe_line,
    pipe_dbuf_alloc_s4,
    pipe_dbuf_alloc_dat_wait_s4,
    dbuf_ing_avail,
    dbuf_ing_line,
    ing_dbuf_want,
    ing_dbuf_alloc,
    dbuf_free_q,
    dbuf_free_next,
    dbuf_dat_wait_q,
    dbuf_release,
    trk_dbuf_dat_wait_done,
    dbuf_mem_ar_hold,
    mem_dbuf_wr_valid,
    mem_dbuf_wr_line,
    mem_dbuf_wr_beat,
    mem_dbuf_wr_poison,
    ing_dbuf_wr_valid,
    dbuf_ing_wr_ready,
    ing_dbuf_wr_line,
    ing_dbuf_wr_beat,
    ing_dbuf_wr_data,
    ing_dbuf_wr_be,
    ing_dbuf_wr_merge,
    ing_dbuf_wr_poison,
    amo_dbuf_wr_valid,
    dbuf_amo_wr_ready,
    amo_dbuf_wr_line,
    amo_dbuf_wr_beat,
    amo_dbuf_wr_data,
    amo_dbuf_wr_be,
    egr_dbuf_rd_valid,
    dbuf_egr_rd_ready,
    egr_dbuf_rd_line,
    egr_dbuf_rd_beat,
    dbuf_egr_rd_data,
    dbuf_egr_rd_poison,
    mem_dbuf_rd_valid,
    dbuf_mem_rd_ready,
    mem_dbuf_rd_line,
    mem_dbuf_rd_beat,
    dbuf_mem_rd_data,
    dbuf_mem_rd_poison,
    amo_dbuf_rd_valid,
    dbuf_amo_rd_ready,
    amo_dbuf_rd_line,
    amo_dbuf_rd_beat,
    dbuf_amo_rd_data,
    dbuf_amo_rd_poison,
    dbuf_mem_be,
    dbuf_ing_be,
    dbuf_ram_we,
    dbuf_w1_addr,
    dbuf_ram_wdata,
    dbuf_ing_rmw,
    dbuf_ram_re,
    dbuf_ram_raddr
);
  `include "sch_params.vh"

  localparam BEAT_ADDR_W = DBUF_W + BEAT_W;

  input clk;
  input rst_n;
  input dbuf_pipe_avail;
  input dbuf_pipe_avail_dat_wait;
  input [DBUF_W-1:0] dbuf_pipe_line;
  input pipe_dbuf_alloc_s4;
  input pipe_dbuf_alloc_dat_wait_s4;
  input dbuf_ing_avail;
  input [DBUF_W-1:0] dbuf_ing_line;
  input ing_dbuf_want;
  input ing_dbuf_alloc;
  input [DBUF_LINES-1:0] dbuf_free_q;
  input [DBUF_LINES-1:0] dbuf_free_next;
  input [DBUF_LINES-1:0] dbuf_dat_wait_q;
  input [DBUF_LINES-1:0] dbuf_release;
  input [DBUF_LINES-1:0] trk_dbuf_dat_wait_done;
  input dbuf_mem_ar_hold;
  input mem_dbuf_wr_valid;
  input [DBUF_W-1:0] mem_dbuf_wr_line;
  input [BEAT_W-1:0] mem_dbuf_wr_beat;
  input mem_dbuf_wr_poison;
  input ing_dbuf_wr_valid;
  input dbuf_ing_wr_ready;
  input [DBUF_W-1:0] ing_dbuf_wr_line;
  input [BEAT_W-1:0] ing_dbuf_wr_beat;
  input [DATA_W-1:0] ing_dbuf_wr_data;
  input [BEAT_BYTES-1:0] ing_dbuf_wr_be;
  input ing_dbuf_wr_merge;
  input ing_dbuf_wr_poison;
  input amo_dbuf_wr_valid;
  input dbuf_amo_wr_ready;
  input [DBUF_W-1:0] amo_dbuf_wr_line;
  input [BEAT_W-1:0] amo_dbuf_wr_beat;
  input [DATA_W-1:0] amo_dbuf_wr_data;
  input [BEAT_BYTES-1:0] amo_dbuf_wr_be;
  input egr_dbuf_rd_valid;
  input dbuf_egr_rd_ready;
  input [DBUF_W-1:0] egr_dbuf_rd_line;
  input [BEAT_W-1:0] egr_dbuf_rd_beat;
  input [DATA_W-1:0] dbuf_egr_rd_data;
  input dbuf_egr_rd_poison;
  input mem_dbuf_rd_valid;
  input dbuf_mem_rd_ready;
  input [DBUF_W-1:0] mem_dbuf_rd_line;
  input [BEAT_W-1:0] mem_dbuf_rd_beat;
  input [DATA_W-1:0] dbuf_mem_rd_data;
  input dbuf_mem_rd_poison;
  input amo_dbuf_rd_valid;
  input dbuf_amo_rd_ready;
  input [DBUF_W-1:0] amo_dbuf_rd_line;
  input [BEAT_W-1:0] amo_dbuf_rd_beat;
  input [DATA_W-1:0] dbuf_amo_rd_data;
  input dbuf_amo_rd_poison;
  input [BEAT_BYTES-1:0] dbuf_mem_be;
  input [BEAT_BYTES-1:0] dbuf_ing_be;
  input dbuf_ram_we;
  input [BEAT_ADDR_W-1:0] dbuf_w1_addr;
  input [DATA_W-1:0] dbuf_ram_wdata;
  input dbuf_ing_rmw;
  input dbuf_ram_re;
  input [BEAT_ADDR_W-1:0] dbuf_ram_raddr;

  // Allocation
  a_alloc_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_dbuf_alloc_s4 |-> dbuf_pipe_avail && dbuf_free_q[dbuf_pipe_line]);
  a_alloc_dat_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_dbuf_alloc_dat_wait_s4 |-> pipe_dbuf_alloc_s4 && dbuf_pipe_avail_dat_wait);
  a_alloc_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_dbuf_alloc |-> dbuf_ing_avail && dbuf_free_q[dbuf_ing_line] &&
      !(pipe_dbuf_alloc_s4 && dbuf_pipe_line == dbuf_ing_line));
  a_avail_line_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_pipe_avail |-> dbuf_free_q[dbuf_pipe_line]);

  // A last free line goes to ingress while it waits, and ingress is offered a line whenever two
  // are free
  a_last_line_to_ingress :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_dbuf_want && $countones(dbuf_free_next) == 1 |=> dbuf_ing_avail && !dbuf_pipe_avail);
  a_ingress_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(dbuf_free_next) >= 2 |=> dbuf_ing_avail);

  // Release
  a_free_of_free :
  assert property (@(posedge clk) disable iff (!rst_n) (dbuf_release & dbuf_free_q) == '0);
  a_dat_wait_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (dbuf_dat_wait_q & dbuf_free_q) == '0);
  // Every line is free or held by one client, and the two ports are never offered the same line
  logic [DBUF_LINES-1:0] held;
  logic [DBUF_LINES-1:0] taken;
  always_comb begin
    taken = '0;
    if (pipe_dbuf_alloc_s4) taken[dbuf_pipe_line] = 1'b1;
    if (ing_dbuf_alloc) taken[dbuf_ing_line] = 1'b1;
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else held <= (held | taken) & ~dbuf_release;
  end
  a_line_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_free_q == ~held);
  a_ing_avail_line_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_ing_avail |-> dbuf_free_q[dbuf_ing_line]);
  a_avail_lines_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_pipe_avail && dbuf_ing_avail |-> dbuf_pipe_line != dbuf_ing_line);
  a_dat_wait_cap :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      dbuf_dat_wait_q
  ) <= DBUF_DAT_WAIT_MAX);

  // Producers hold a refused request
  a_ing_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_dbuf_wr_valid && !dbuf_ing_wr_ready |=> ing_dbuf_wr_valid && $stable(
      {ing_dbuf_wr_line, ing_dbuf_wr_beat, ing_dbuf_wr_data, ing_dbuf_wr_be, ing_dbuf_wr_merge,
       ing_dbuf_wr_poison}
  ));
  a_amo_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_dbuf_wr_valid && !dbuf_amo_wr_ready |=> amo_dbuf_wr_valid && $stable(
      {amo_dbuf_wr_line, amo_dbuf_wr_beat, amo_dbuf_wr_data, amo_dbuf_wr_be}
  ));
  a_egr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_dbuf_rd_valid && !dbuf_egr_rd_ready |=> egr_dbuf_rd_valid && $stable(
      {egr_dbuf_rd_line, egr_dbuf_rd_beat}
  ));
  a_mem_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dbuf_rd_valid && !dbuf_mem_rd_ready |=> mem_dbuf_rd_valid && $stable(
      {mem_dbuf_rd_line, mem_dbuf_rd_beat}
  ));
  a_amo_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_dbuf_rd_valid && !dbuf_amo_rd_ready |=> amo_dbuf_rd_valid && $stable(
      {amo_dbuf_rd_line, amo_dbuf_rd_beat}
  ));

  // DAT-in wait on W0
  // The head is refused DBUF_AR_HOLD_WAIT times before AR is held, and after that at most once
  // for each beat of the reads that were already open.
  localparam int DAT_IN_WAIT_MAX = DBUF_AR_HOLD_WAIT + BEATS * MEM_READS;
  int ing_refused;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ing_refused <= 0;
    else if (ing_dbuf_wr_valid && !dbuf_ing_wr_ready) ing_refused <= ing_refused + 1;
    else ing_refused <= 0;
  end
  a_dat_in_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_dbuf_wr_valid && !dbuf_ing_wr_ready |-> ing_refused < DAT_IN_WAIT_MAX)
  else $error("DAT-in write refused %0d times in a row", ing_refused + 1);
  a_ar_hold_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_mem_ar_hold == (ing_refused >= DBUF_AR_HOLD_WAIT));
  a_hold_takes_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_mem_ar_hold && ing_dbuf_wr_valid && !mem_dbuf_wr_valid |-> dbuf_ing_wr_ready);
  a_hold_merge_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_mem_ar_hold && ing_dbuf_wr_valid && !mem_dbuf_wr_valid && dbuf_ing_rmw |->
      dbuf_ram_re && dbuf_ram_raddr == {ing_dbuf_wr_line, ing_dbuf_wr_beat} &&
      !dbuf_egr_rd_ready && !dbuf_mem_rd_ready && !dbuf_amo_rd_ready);

  // One read per cycle
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {egr_dbuf_rd_valid && dbuf_egr_rd_ready, mem_dbuf_rd_valid && dbuf_mem_rd_ready,
       amo_dbuf_rd_valid && dbuf_amo_rd_ready}
  ) <= 1);

  // Poison by byte
  // A read must report its line poisoned exactly when a byte that stands in the line came from a
  // poisoned write. The buffer keeps poison per beat, so a beat stays poisoned after an AMO result,
  // a partial merge or a second partial DAT-in write has replaced its poisoned bytes. Such a beat
  // is loose until a DAT-in write replaces it in full, and a loose line is only checked not to
  // lose poison.
  logic [BEAT_BYTES-1:0] byte_poison[DBUF_BEATS];
  logic [DBUF_BEATS-1:0] beat_marked;
  logic [DBUF_BEATS-1:0] beat_loose;
  logic ing_take;
  logic amo_take;
  logic [BEAT_ADDR_W-1:0] ing_beat_addr;
  logic [BEAT_ADDR_W-1:0] mem_beat_addr;
  logic [BEAT_ADDR_W-1:0] amo_beat_addr;
  assign ing_take = ing_dbuf_wr_valid && dbuf_ing_wr_ready && !mem_dbuf_wr_valid;
  assign amo_take = amo_dbuf_wr_valid && dbuf_amo_wr_ready && !mem_dbuf_wr_valid &&
      !ing_dbuf_wr_valid;
  assign ing_beat_addr = {ing_dbuf_wr_line, ing_dbuf_wr_beat};
  assign mem_beat_addr = {mem_dbuf_wr_line, mem_dbuf_wr_beat};
  assign amo_beat_addr = {amo_dbuf_wr_line, amo_dbuf_wr_beat};

  // Writers hold their line
  // A pipe allocation never meets a write of its own line, so a poison update that W1 drops for
  // one is never seen.
  a_mem_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dbuf_wr_valid |-> !dbuf_free_q[mem_dbuf_wr_line]);
  a_ing_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_take |-> !dbuf_free_q[ing_dbuf_wr_line] ||
      (ing_dbuf_alloc && dbuf_ing_line == ing_dbuf_wr_line));
  a_amo_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_take |-> !dbuf_free_q[amo_dbuf_wr_line]);

  task automatic clear_line(logic [DBUF_W-1:0] line);
    for (int b = 0; b < BEATS; b++) begin
      byte_poison[{line, BEAT_W'(b)}] <= '0;
      beat_marked[{line, BEAT_W'(b)}] <= 1'b0;
      beat_loose[{line, BEAT_W'(b)}]  <= 1'b0;
    end
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < DBUF_BEATS; a++) byte_poison[a] <= '0;
      beat_marked <= '0;
      beat_loose  <= '0;
    end else begin
      if (ing_dbuf_alloc) clear_line(dbuf_ing_line);
      if (mem_dbuf_wr_valid) begin
        for (int k = 0; k < BEAT_BYTES; k++)
        if (dbuf_mem_be[k]) byte_poison[mem_beat_addr][k] <= mem_dbuf_wr_poison;
      end else if (ing_take) begin
        for (int k = 0; k < BEAT_BYTES; k++)
        if (dbuf_ing_be[k]) byte_poison[ing_beat_addr][k] <= ing_dbuf_wr_poison;
        if (ing_dbuf_wr_merge) begin
          if (!(&ing_dbuf_wr_be)) beat_loose[ing_beat_addr] <= 1'b1;
        end else if (&ing_dbuf_wr_be) begin
          beat_loose[ing_beat_addr] <= 1'b0;
        end else if (beat_marked[ing_beat_addr]) begin
          beat_loose[ing_beat_addr] <= 1'b1;
        end
        beat_marked[ing_beat_addr] <= 1'b1;
      end else if (amo_take) begin
        for (int k = 0; k < BEAT_BYTES; k++) if (amo_dbuf_wr_be[k]) byte_poison[amo_beat_addr][k] <= 1'b0;
        beat_loose[amo_beat_addr] <= 1'b1;
      end
      if (pipe_dbuf_alloc_s4) clear_line(dbuf_pipe_line);
    end
  end

  function automatic logic line_poisoned(logic [DBUF_W-1:0] line);
    logic any = 1'b0;
    for (int b = 0; b < BEATS; b++) any |= |byte_poison[{line, BEAT_W'(b)}];
    return any;
  endfunction

  function automatic logic line_loose(logic [DBUF_W-1:0] line);
    logic any = 1'b0;
    for (int b = 0; b < BEATS; b++) any |= beat_loose[{line, BEAT_W'(b)}];
    return any;
  endfunction

  // Read data one cycle after the accept. A shadow of the RAM write port gives the beat as it
  // stands once every write accepted up to the read's cycle is in.
  logic [DATA_W-1:0] shadow[DBUF_BEATS];
  logic [DBUF_BEATS-1:0] shadow_ok;
  logic read_pend;
  logic [1:0] read_port;
  logic [BEAT_ADDR_W-1:0] read_addr;
  logic [DATA_W-1:0] expected;
  logic [DATA_W-1:0] observed;
  logic observed_poison;
  logic known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pend <= 1'b0;
      shadow_ok <= '0;
    end else begin
      if (read_pend) begin
        known = shadow_ok[read_addr] || (dbuf_ram_we && dbuf_w1_addr == read_addr);
        expected = (dbuf_ram_we && dbuf_w1_addr == read_addr) ? dbuf_ram_wdata : shadow[read_addr];
        observed = (read_port == 2'd0) ? dbuf_egr_rd_data :
            (read_port == 2'd1) ? dbuf_mem_rd_data : dbuf_amo_rd_data;
        a_read_data :
        assert (!known || observed === expected)
        else $error("data buffer read of beat %0d returned the wrong data", read_addr);
        observed_poison = (read_port == 2'd0) ? dbuf_egr_rd_poison :
            (read_port == 2'd1) ? dbuf_mem_rd_poison : dbuf_amo_rd_poison;
        a_read_poison_kept :
        assert (!line_poisoned(read_addr[BEAT_ADDR_W-1:BEAT_W]) || observed_poison)
        else $error("data buffer read of beat %0d lost its poison", read_addr);
        a_read_poison_exact :
        assert (!observed_poison || line_poisoned(read_addr[BEAT_ADDR_W-1:BEAT_W]) ||
                line_loose(read_addr[BEAT_ADDR_W-1:BEAT_W]))
        else $error("data buffer read of beat %0d poisoned with no poisoned byte", read_addr);
      end
      read_pend <= 1'b1;
      if (egr_dbuf_rd_valid && dbuf_egr_rd_ready) begin
        read_port <= 2'd0;
        read_addr <= {egr_dbuf_rd_line, egr_dbuf_rd_beat};
      end else if (mem_dbuf_rd_valid && dbuf_mem_rd_ready) begin
        read_port <= 2'd1;
        read_addr <= {mem_dbuf_rd_line, mem_dbuf_rd_beat};
      end else if (amo_dbuf_rd_valid && dbuf_amo_rd_ready) begin
        read_port <= 2'd2;
        read_addr <= {amo_dbuf_rd_line, amo_dbuf_rd_beat};
      end else begin
        read_pend <= 1'b0;
      end
      if (dbuf_ram_we) begin
        shadow[dbuf_w1_addr] <= dbuf_ram_wdata;
        shadow_ok[dbuf_w1_addr] <= 1'b1;
      end
    end
  end

endmodule

bind sch_dbuf sch_dbuf_chk u_dbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dbuf_pipe_avail(dbuf_pipe_avail),
    .dbuf_pipe_avail_dat_wait(dbuf_pipe_avail_dat_wait),
    .dbuf_pipe_line(dbuf_pipe_line),
    .pipe_dbuf_alloc_s4(pipe_dbuf_alloc_s4),
    .pipe_dbuf_alloc_dat_wait_s4(pipe_dbuf_alloc_dat_wait_s4),
    .dbuf_ing_avail(dbuf_ing_avail),
    .dbuf_ing_line(dbuf_ing_line),
    .ing_dbuf_want(ing_dbuf_want),
    .ing_dbuf_alloc(ing_dbuf_alloc),
    .dbuf_free_q(dbuf_free_q),
    .dbuf_free_next(dbuf_free_next),
    .dbuf_dat_wait_q(dbuf_dat_wait_q),
    .dbuf_release(dbuf_release),
    .trk_dbuf_dat_wait_done(trk_dbuf_dat_wait_done),
    .dbuf_mem_ar_hold(dbuf_mem_ar_hold),
    .mem_dbuf_wr_valid(mem_dbuf_wr_valid),
    .mem_dbuf_wr_line(mem_dbuf_wr_line),
    .mem_dbuf_wr_beat(mem_dbuf_wr_beat),
    .mem_dbuf_wr_poison(mem_dbuf_wr_poison),
    .ing_dbuf_wr_valid(ing_dbuf_wr_valid),
    .dbuf_ing_wr_ready(dbuf_ing_wr_ready),
    .ing_dbuf_wr_line(ing_dbuf_wr_line),
    .ing_dbuf_wr_beat(ing_dbuf_wr_beat),
    .ing_dbuf_wr_data(ing_dbuf_wr_data),
    .ing_dbuf_wr_be(ing_dbuf_wr_be),
    .ing_dbuf_wr_merge(ing_dbuf_wr_merge),
    .ing_dbuf_wr_poison(ing_dbuf_wr_poison),
    .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
    .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
    .amo_dbuf_wr_line(amo_dbuf_wr_line),
    .amo_dbuf_wr_beat(amo_dbuf_wr_beat),
    .amo_dbuf_wr_data(amo_dbuf_wr_data),
    .amo_dbuf_wr_be(amo_dbuf_wr_be),
    .egr_dbuf_rd_valid(egr_dbuf_rd_valid),
    .dbuf_egr_rd_ready(dbuf_egr_rd_ready),
    .egr_dbuf_rd_line(egr_dbuf_rd_line),
    .egr_dbuf_rd_beat(egr_dbuf_rd_beat),
    .dbuf_egr_rd_data(dbuf_egr_rd_data),
    .dbuf_egr_rd_poison(dbuf_egr_rd_poison),
    .mem_dbuf_rd_valid(mem_dbuf_rd_valid),
    .dbuf_mem_rd_ready(dbuf_mem_rd_ready),
    .mem_dbuf_rd_line(mem_dbuf_rd_line),
    .mem_dbuf_rd_beat(mem_dbuf_rd_beat),
    .dbuf_mem_rd_data(dbuf_mem_rd_data),
    .dbuf_mem_rd_poison(dbuf_mem_rd_poison),
    .amo_dbuf_rd_valid(amo_dbuf_rd_valid),
    .dbuf_amo_rd_ready(dbuf_amo_rd_ready),
    .amo_dbuf_rd_line(amo_dbuf_rd_line),
    .amo_dbuf_rd_beat(amo_dbuf_rd_beat),
    .dbuf_amo_rd_data(dbuf_amo_rd_data),
    .dbuf_amo_rd_poison(dbuf_amo_rd_poison),
    .dbuf_mem_be(dbuf_mem_be),
    .dbuf_ing_be(dbuf_ing_be),
    .dbuf_ram_we(dbuf_ram_we),
    .dbuf_w1_addr(dbuf_w1_addr),
    .dbuf_ram_wdata(dbuf_ram_wdata),
    .dbuf_ing_rmw(dbuf_ing_rmw),
    .dbuf_ram_re(dbuf_ram_re),
    .dbuf_ram_raddr(dbuf_ram_raddr)
);
