// Data buffer line free list: every line is free or held by exactly one client
module dbuf_lines (
    clk,
    rst_n,
    pipe_dbuf_alloc_s4,
    pipe_dbuf_alloc_dat_wait_s4,
    ing_dbuf_want,
    ing_dbuf_alloc,
    trk_dbuf_free,
    mem_dbuf_free,
    ing_dbuf_free,
    egr_dbuf_free,
    trk_dbuf_dat_wait_done
);
  `include "sch_params.vh"
  localparam int LINES = DBUF_LINES;
  localparam int LINE_W = DBUF_W;

  input logic clk;
  input logic rst_n;
  input logic pipe_dbuf_alloc_s4;
  input logic pipe_dbuf_alloc_dat_wait_s4;
  input logic ing_dbuf_want;
  input logic ing_dbuf_alloc;
  input logic [LINES-1:0] trk_dbuf_free;
  input logic [LINES-1:0] mem_dbuf_free;
  input logic [LINES-1:0] ing_dbuf_free;
  input logic [LINES-1:0] egr_dbuf_free;
  input logic [LINES-1:0] trk_dbuf_dat_wait_done;

  logic dbuf_pipe_avail;
  logic dbuf_pipe_avail_dat_wait;
  logic [LINE_W-1:0] dbuf_pipe_line;
  logic dbuf_ing_avail;
  logic [LINE_W-1:0] dbuf_ing_line;

  // Data ports stay idle, they do not touch the free list
  sch_dbuf dut (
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
      .trk_dbuf_free(trk_dbuf_free),
      .mem_dbuf_free(mem_dbuf_free),
      .ing_dbuf_free(ing_dbuf_free),
      .egr_dbuf_free(egr_dbuf_free),
      .trk_dbuf_dat_wait_done(trk_dbuf_dat_wait_done),
      .mem_dbuf_wr_valid(1'b0),
      .mem_dbuf_wr_line('0),
      .mem_dbuf_wr_beat('0),
      .mem_dbuf_wr_data('0),
      .mem_dbuf_wr_poison(1'b0),
      .ing_dbuf_wr_valid(1'b0),
      .dbuf_ing_wr_ready(),
      .ing_dbuf_wr_line('0),
      .ing_dbuf_wr_beat('0),
      .ing_dbuf_wr_data('0),
      .ing_dbuf_wr_be('0),
      .ing_dbuf_wr_merge(1'b0),
      .ing_dbuf_wr_poison(1'b0),
      .amo_dbuf_wr_valid(1'b0),
      .dbuf_amo_wr_ready(),
      .amo_dbuf_wr_line('0),
      .amo_dbuf_wr_beat('0),
      .amo_dbuf_wr_data('0),
      .amo_dbuf_wr_be('0),
      .egr_dbuf_rd_valid(1'b0),
      .dbuf_egr_rd_ready(),
      .egr_dbuf_rd_line('0),
      .egr_dbuf_rd_beat('0),
      .dbuf_egr_rd_data(),
      .dbuf_egr_rd_poison(),
      .mem_dbuf_rd_valid(1'b0),
      .dbuf_mem_rd_ready(),
      .mem_dbuf_rd_line('0),
      .mem_dbuf_rd_beat('0),
      .dbuf_mem_rd_data(),
      .dbuf_mem_rd_poison(),
      .amo_dbuf_rd_valid(1'b0),
      .dbuf_amo_rd_ready(),
      .amo_dbuf_rd_line('0),
      .amo_dbuf_rd_beat('0),
      .dbuf_amo_rd_data(),
      .dbuf_amo_rd_poison()
  );

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Lines held by a client
  logic [LINES-1:0] held;
  logic [LINES-1:0] pipe_vec;
  logic [LINES-1:0] ing_vec;
  logic [LINES-1:0] release_vec;
  assign pipe_vec = pipe_dbuf_alloc_s4 ? (LINES'(1) << dbuf_pipe_line) : '0;
  assign ing_vec = ing_dbuf_alloc ? (LINES'(1) << dbuf_ing_line) : '0;
  assign release_vec = trk_dbuf_free | mem_dbuf_free | ing_dbuf_free | egr_dbuf_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else held <= (held | pipe_vec | ing_vec) & ~release_vec;
  end

  // Clients allocate only what is offered, and each holder frees its own line once
  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n) begin
      assume (!pipe_dbuf_alloc_s4 || dbuf_pipe_avail);
      assume (!pipe_dbuf_alloc_dat_wait_s4 || (pipe_dbuf_alloc_s4 && dbuf_pipe_avail_dat_wait));
      assume (!ing_dbuf_alloc || dbuf_ing_avail);
      assume ((release_vec & ~held) == '0);
      assume ((trk_dbuf_free & mem_dbuf_free) == '0);
      assume ((trk_dbuf_free & ing_dbuf_free) == '0);
      assume ((trk_dbuf_free & egr_dbuf_free) == '0);
      assume ((mem_dbuf_free & ing_dbuf_free) == '0);
      assume ((mem_dbuf_free & egr_dbuf_free) == '0);
      assume ((ing_dbuf_free & egr_dbuf_free) == '0);
    end
  end

  logic [$clog2(LINES+1)-1:0] waiting;
  always_comb begin
    waiting = '0;
    for (int i = 0; i < LINES; i++) waiting += dut.dbuf_dat_wait_q[i];
  end

  always_comb begin
    if (rst_n) begin
      assert (dut.dbuf_free_q == ~held);
      assert (!dbuf_pipe_avail || dut.dbuf_free_q[dbuf_pipe_line]);
      assert (!dbuf_ing_avail || dut.dbuf_free_q[dbuf_ing_line]);
      assert (!(dbuf_pipe_avail && dbuf_ing_avail) || (dbuf_pipe_line != dbuf_ing_line));
      assert ((dut.dbuf_dat_wait_q & ~held) == '0);
      assert (waiting <= DBUF_DAT_WAIT_MAX);
    end
  end
endmodule
