// Data buffer testbench: random writes and reads on a few held lines, with reads that meet a write
// of their own line in the same cycle. The bound checker's byte model judges data and poison.

module tb_sch_dbuf;
  `include "sch_params.vh"

  localparam int CYCLES = 40000;
  localparam int HOT_LINES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  string test_name;

  // DUT
  logic pipe_dbuf_alloc_s4 = 1'b0;
  logic ing_dbuf_alloc = 1'b0;
  logic [DBUF_LINES-1:0] trk_dbuf_free = '0;
  logic mem_dbuf_wr_valid = 1'b0;
  logic [DBUF_W-1:0] mem_dbuf_wr_line = '0;
  logic [BEAT_W-1:0] mem_dbuf_wr_beat = '0;
  logic [DATA_W-1:0] mem_dbuf_wr_data = '0;
  logic mem_dbuf_wr_poison = 1'b0;
  logic ing_dbuf_wr_valid = 1'b0;
  logic [DBUF_W-1:0] ing_dbuf_wr_line = '0;
  logic [BEAT_W-1:0] ing_dbuf_wr_beat = '0;
  logic [DATA_W-1:0] ing_dbuf_wr_data = '0;
  logic [BEAT_BYTES-1:0] ing_dbuf_wr_be = '0;
  logic ing_dbuf_wr_merge = 1'b0;
  logic ing_dbuf_wr_poison = 1'b0;
  logic amo_dbuf_wr_valid = 1'b0;
  logic [DBUF_W-1:0] amo_dbuf_wr_line = '0;
  logic [BEAT_W-1:0] amo_dbuf_wr_beat = '0;
  logic [DATA_W-1:0] amo_dbuf_wr_data = '0;
  logic [BEAT_BYTES-1:0] amo_dbuf_wr_be = '0;
  logic egr_dbuf_rd_valid = 1'b0;
  logic [DBUF_W-1:0] egr_dbuf_rd_line = '0;
  logic [BEAT_W-1:0] egr_dbuf_rd_beat = '0;
  logic mem_dbuf_rd_valid = 1'b0;
  logic [DBUF_W-1:0] mem_dbuf_rd_line = '0;
  logic [BEAT_W-1:0] mem_dbuf_rd_beat = '0;
  logic amo_dbuf_rd_valid = 1'b0;
  logic [DBUF_W-1:0] amo_dbuf_rd_line = '0;
  logic [BEAT_W-1:0] amo_dbuf_rd_beat = '0;
  wire dbuf_pipe_avail;
  wire dbuf_pipe_avail_dat_wait;
  wire [DBUF_W-1:0] dbuf_pipe_line;
  wire dbuf_ing_avail;
  wire [DBUF_W-1:0] dbuf_ing_line;
  wire dbuf_mem_ar_hold;
  wire dbuf_ing_wr_ready;
  wire dbuf_amo_wr_ready;
  wire dbuf_egr_rd_ready;
  wire dbuf_mem_rd_ready;
  wire dbuf_amo_rd_ready;
  wire [DATA_W-1:0] dbuf_egr_rd_data;
  wire [DATA_W-1:0] dbuf_mem_rd_data;
  wire [DATA_W-1:0] dbuf_amo_rd_data;
  wire dbuf_egr_rd_poison;
  wire dbuf_mem_rd_poison;
  wire dbuf_amo_rd_poison;

  sch_dbuf u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .dbuf_pipe_avail(dbuf_pipe_avail),
      .dbuf_pipe_avail_dat_wait(dbuf_pipe_avail_dat_wait),
      .dbuf_pipe_line(dbuf_pipe_line),
      .pipe_dbuf_alloc_s4(pipe_dbuf_alloc_s4),
      .pipe_dbuf_alloc_dat_wait_s4(1'b0),
      .dbuf_ing_avail(dbuf_ing_avail),
      .dbuf_ing_line(dbuf_ing_line),
      .ing_dbuf_want(1'b0),
      .ing_dbuf_alloc(ing_dbuf_alloc),
      .trk_dbuf_free(trk_dbuf_free),
      .mem_dbuf_free({DBUF_LINES{1'b0}}),
      .ing_dbuf_free({DBUF_LINES{1'b0}}),
      .egr_dbuf_free({DBUF_LINES{1'b0}}),
      .trk_dbuf_dat_wait_done({DBUF_LINES{1'b0}}),
      .dbuf_mem_ar_hold(dbuf_mem_ar_hold),
      .mem_dbuf_wr_valid(mem_dbuf_wr_valid),
      .mem_dbuf_wr_line(mem_dbuf_wr_line),
      .mem_dbuf_wr_beat(mem_dbuf_wr_beat),
      .mem_dbuf_wr_data(mem_dbuf_wr_data),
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
      .dbuf_amo_rd_poison(dbuf_amo_rd_poison)
  );

  // Held lines
  // The bench takes lines from the pipe port until HOT_LINES are held, and gives one back now and
  // then so that allocation clears meet old writes.
  logic [DBUF_LINES-1:0] held = '0;
  logic [DBUF_W-1:0] hot[HOT_LINES];
  logic [HOT_LINES-1:0] hot_valid = '0;

  function automatic logic [BEAT_BYTES-1:0] pick_be();
    case ($urandom % 5)
      0, 1: return '1;
      2: return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      3: return ~(BEAT_BYTES'(1) << ($urandom % BEAT_BYTES));
      default: return BEAT_BYTES'(1) << ($urandom % BEAT_BYTES);
    endcase
  endfunction

  function automatic int pick_hot();
    int slot = $urandom % HOT_LINES;
    for (int n = 0; n < HOT_LINES; n++) begin
      if (hot_valid[(slot+n)%HOT_LINES]) return (slot + n) % HOT_LINES;
    end
    return -1;
  endfunction

  // Counts that show the bench reached the case it is for
  int reads = 0;
  int poisoned_reads = 0;
  int reads_at_write = 0;

  wire read_take = (egr_dbuf_rd_valid && dbuf_egr_rd_ready) || (mem_dbuf_rd_valid && dbuf_mem_rd_ready) ||
      (amo_dbuf_rd_valid && dbuf_amo_rd_ready);
  wire [DBUF_W-1:0] read_line = (egr_dbuf_rd_valid && dbuf_egr_rd_ready) ? egr_dbuf_rd_line :
      (mem_dbuf_rd_valid && dbuf_mem_rd_ready) ? mem_dbuf_rd_line : amo_dbuf_rd_line;
  wire write_on_read_line = (mem_dbuf_wr_valid && mem_dbuf_wr_line == read_line) ||
      (ing_dbuf_wr_valid && dbuf_ing_wr_ready && ing_dbuf_wr_line == read_line);
  logic read_prev = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (read_take) reads++;
      if (read_take && write_on_read_line) reads_at_write++;
      if (read_prev && dbuf_egr_rd_poison) poisoned_reads++;
      read_prev <= read_take;
    end
  end

  // Ready as the DUT gave it at the last edge
  logic dbuf_ing_wr_ready_seen = 1'b1;
  logic dbuf_amo_wr_ready_seen = 1'b1;
  logic dbuf_egr_rd_ready_seen = 1'b1;
  logic dbuf_mem_rd_ready_seen = 1'b1;
  logic dbuf_amo_rd_ready_seen = 1'b1;
  always @(posedge clk) begin
    dbuf_ing_wr_ready_seen <= dbuf_ing_wr_ready;
    dbuf_amo_wr_ready_seen <= dbuf_amo_wr_ready;
    dbuf_egr_rd_ready_seen <= dbuf_egr_rd_ready;
    dbuf_mem_rd_ready_seen <= dbuf_mem_rd_ready;
    dbuf_amo_rd_ready_seen <= dbuf_amo_rd_ready;
  end

  task automatic step();
    int slot;
    int taken;
    @(negedge clk);

    // Allocation and release
    pipe_dbuf_alloc_s4 = 1'b0;
    ing_dbuf_alloc = 1'b0;
    trk_dbuf_free = '0;
    taken = -1;
    for (int n = 0; n < HOT_LINES; n++) if (!hot_valid[n]) taken = n;
    if (taken >= 0 && dbuf_pipe_avail && ($urandom % 2 == 0)) begin
      pipe_dbuf_alloc_s4 = 1'b1;
      hot[taken] = dbuf_pipe_line;
    end else begin
      taken = -1;
    end

    // Memory data stops under the AR hold
    slot = pick_hot();
    mem_dbuf_wr_valid = slot >= 0 && !dbuf_mem_ar_hold && ($urandom % 4 == 0) &&
        !pipe_dbuf_alloc_s4;
    if (mem_dbuf_wr_valid) begin
      mem_dbuf_wr_line   = hot[slot];
      mem_dbuf_wr_beat   = $urandom;
      mem_dbuf_wr_data   = {8{$urandom}};
      mem_dbuf_wr_poison = $urandom % 3 == 0;
    end

    // A refused DAT-in or AMO write is held
    if (!ing_dbuf_wr_valid || dbuf_ing_wr_ready_seen) begin
      slot = pick_hot();
      ing_dbuf_wr_valid = slot >= 0 && ($urandom % 2 == 0);
      if (ing_dbuf_wr_valid) begin
        ing_dbuf_wr_line = hot[slot];
        ing_dbuf_wr_beat = $urandom;
        ing_dbuf_wr_data = {8{$urandom}};
        ing_dbuf_wr_be = pick_be();
        ing_dbuf_wr_merge = $urandom % 3 == 0;
        ing_dbuf_wr_poison = $urandom % 3 == 0;
      end
    end
    if (!amo_dbuf_wr_valid || dbuf_amo_wr_ready_seen) begin
      slot = pick_hot();
      amo_dbuf_wr_valid = slot >= 0 && ($urandom % 6 == 0);
      if (amo_dbuf_wr_valid) begin
        amo_dbuf_wr_line = hot[slot];
        amo_dbuf_wr_beat = $urandom;
        amo_dbuf_wr_data = {8{$urandom}};
        amo_dbuf_wr_be   = pick_be();
      end
    end

    // Reads, most of them on the line being written
    if (!egr_dbuf_rd_valid || dbuf_egr_rd_ready_seen) begin
      slot = pick_hot();
      egr_dbuf_rd_valid = slot >= 0 && ($urandom % 2 == 0);
      egr_dbuf_rd_line = ($urandom % 3 != 0 && ing_dbuf_wr_valid) ? ing_dbuf_wr_line :
          ($urandom % 2 == 0 && mem_dbuf_wr_valid) ? mem_dbuf_wr_line : hot[slot];
      egr_dbuf_rd_beat = $urandom;
    end
    if (!mem_dbuf_rd_valid || dbuf_mem_rd_ready_seen) begin
      slot = pick_hot();
      mem_dbuf_rd_valid = slot >= 0 && ($urandom % 4 == 0);
      mem_dbuf_rd_line = mem_dbuf_wr_valid ? mem_dbuf_wr_line : hot[slot];
      mem_dbuf_rd_beat = $urandom;
    end
    if (!amo_dbuf_rd_valid || dbuf_amo_rd_ready_seen) begin
      slot = pick_hot();
      amo_dbuf_rd_valid = slot >= 0 && ($urandom % 4 == 0);
      amo_dbuf_rd_line = hot[slot];
      amo_dbuf_rd_beat = $urandom;
    end

    // Give back a line that no request of this cycle names
    slot = $urandom % HOT_LINES;
    if (hot_valid == '1 && ($urandom % 100 == 0) &&
        !(mem_dbuf_wr_valid && mem_dbuf_wr_line == hot[slot]) &&
        !(ing_dbuf_wr_valid && ing_dbuf_wr_line == hot[slot]) &&
        !(amo_dbuf_wr_valid && amo_dbuf_wr_line == hot[slot]) &&
        !(egr_dbuf_rd_valid && egr_dbuf_rd_line == hot[slot]) &&
        !(mem_dbuf_rd_valid && mem_dbuf_rd_line == hot[slot]) &&
        !(amo_dbuf_rd_valid && amo_dbuf_rd_line == hot[slot])) begin
      trk_dbuf_free[hot[slot]] = 1'b1;
      hot_valid[slot] = 1'b0;
    end

    // A line is written and read only from the cycle after it is taken
    if (taken >= 0) hot_valid[taken] = 1'b1;
  endtask

  initial begin
    string test_kind;
    if (!$value$plusargs("test=%s", test_kind)) test_kind = "dbuf_same_cycle";
    if (!$value$plusargs("name=%s", test_name)) test_name = test_kind;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < CYCLES; n++) step();
    @(negedge clk);
    $display("reads %0d, poisoned %0d, in the cycle of a write of their line %0d", reads,
             poisoned_reads, reads_at_write);
    if (reads_at_write < 1000 || poisoned_reads < 1000) begin
      $display("TEST FAILED %s: too few reads at a write or poisoned reads", test_name);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
