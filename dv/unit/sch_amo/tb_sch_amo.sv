// Atomics unit testbench: sch_amo on the real data buffer, checked against a model of the operations

module tb_sch_amo;
  `include "sch_params.vh"
  `include "sch_msg.vh"

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int AMO_LINES = 56;
  localparam int WORD_BYTES = WORD_W / 8;
  localparam int WORDS_PER_BEAT = WORDS_PER_LINE / BEATS;
  localparam logic [WORD_W-1:0] MOST_NEGATIVE = 64'h8000_0000_0000_0000;
  localparam logic [WORD_W-1:0] MOST_POSITIVE = 64'h7fff_ffff_ffff_ffff;
  localparam logic [WORD_W-1:0] ALL_ONES = 64'hffff_ffff_ffff_ffff;
  localparam logic [WORD_W-1:0] SPARE_B = 64'hdead_beef_0bad_f00d;

  // Operand A for a random job can follow the old word, resolved when the job is shown
  localparam logic [1:0] A_FIXED = 2'd0;
  localparam logic [1:0] A_OLD = 2'd1;
  localparam logic [1:0] A_OLD_PLUS = 2'd2;
  localparam logic [1:0] A_OLD_MINUS = 2'd3;

  typedef struct packed {
    logic [REQ_AMO_OP_W-1:0] op;
    logic [DBUF_W-1:0] line;
    logic [WORD_IDX_W-1:0] word;
    logic [1:0] a_mode;
    logic [WORD_W-1:0] a;
    logic [WORD_W-1:0] b;
  } job_t;

  typedef struct packed {
    logic mem;
    logic [DBUF_W-1:0] line;
    logic [BEAT_W-1:0] beat;
    logic [DATA_W-1:0] data;
    logic [BEAT_BYTES-1:0] be;
    logic poison;
  } setup_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  string test_name;
  int cycle = 0;

  // ---------------------------------------------------------------------------------------------
  // DUT and data buffer
  logic trk_amo_valid = 1'b0;
  wire amo_trk_ready;
  logic [TRK_W-1:0] trk_amo_id;
  logic [DBUF_W-1:0] trk_amo_line;
  logic [WORD_IDX_W-1:0] trk_amo_word;
  logic [REQ_AMO_OP_W-1:0] trk_amo_op;
  logic [WORD_W-1:0] trk_amo_opa;
  logic [WORD_W-1:0] trk_amo_opb;
  wire amo_dbuf_rd_valid;
  wire dbuf_amo_rd_ready;
  wire [DBUF_W-1:0] amo_dbuf_rd_line;
  wire [BEAT_W-1:0] amo_dbuf_rd_beat;
  wire [DATA_W-1:0] dbuf_amo_rd_data;
  wire dbuf_amo_rd_poison;
  wire amo_dbuf_wr_valid;
  wire dbuf_amo_wr_ready;
  wire [DBUF_W-1:0] amo_dbuf_wr_line;
  wire [BEAT_W-1:0] amo_dbuf_wr_beat;
  wire [DATA_W-1:0] amo_dbuf_wr_data;
  wire [BEAT_BYTES-1:0] amo_dbuf_wr_be;
  wire amo_trk_done;
  wire [TRK_W-1:0] amo_trk_done_id;
  wire [WORD_W-1:0] amo_trk_done_old;
  wire amo_trk_done_poison;
  wire [MASK_W-1:0] amo_trk_done_strb;

  wire dbuf_pipe_avail;
  wire dbuf_pipe_avail_dat_wait;
  wire [DBUF_W-1:0] dbuf_pipe_line;
  logic pipe_dbuf_alloc_s4 = 1'b0;
  wire dbuf_ing_avail;
  wire [DBUF_W-1:0] dbuf_ing_line;
  logic [DBUF_LINES-1:0] trk_dbuf_free = '0;
  logic mem_wr_valid = 1'b0;
  logic [DBUF_W-1:0] mem_wr_line;
  logic [BEAT_W-1:0] mem_wr_beat;
  logic [DATA_W-1:0] mem_wr_data;
  logic mem_wr_poison;
  logic ing_wr_valid = 1'b0;
  wire ing_wr_ready;
  logic [DBUF_W-1:0] ing_wr_line;
  logic [BEAT_W-1:0] ing_wr_beat;
  logic [DATA_W-1:0] ing_wr_data;
  logic [BEAT_BYTES-1:0] ing_wr_be;
  logic ing_wr_merge;
  logic ing_wr_poison;
  logic egr_rd_valid = 1'b0;
  wire egr_rd_ready;
  logic [DBUF_W-1:0] egr_rd_line;
  logic [BEAT_W-1:0] egr_rd_beat;
  wire [DATA_W-1:0] egr_rd_data;
  wire egr_rd_poison;
  logic mem_rd_valid = 1'b0;
  wire mem_rd_ready;
  logic [DBUF_W-1:0] mem_rd_line;
  logic [BEAT_W-1:0] mem_rd_beat;
  wire [DATA_W-1:0] mem_rd_data;
  wire mem_rd_poison;

  sch_amo u_amo (
      .clk(clk),
      .rst_n(rst_n),
      .trk_amo_valid(trk_amo_valid),
      .amo_trk_ready(amo_trk_ready),
      .trk_amo_id(trk_amo_id),
      .trk_amo_line(trk_amo_line),
      .trk_amo_word(trk_amo_word),
      .trk_amo_op(trk_amo_op),
      .trk_amo_opa(trk_amo_opa),
      .trk_amo_opb(trk_amo_opb),
      .amo_dbuf_rd_valid(amo_dbuf_rd_valid),
      .dbuf_amo_rd_ready(dbuf_amo_rd_ready),
      .amo_dbuf_rd_line(amo_dbuf_rd_line),
      .amo_dbuf_rd_beat(amo_dbuf_rd_beat),
      .dbuf_amo_rd_data(dbuf_amo_rd_data),
      .dbuf_amo_rd_poison(dbuf_amo_rd_poison),
      .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
      .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
      .amo_dbuf_wr_line(amo_dbuf_wr_line),
      .amo_dbuf_wr_beat(amo_dbuf_wr_beat),
      .amo_dbuf_wr_data(amo_dbuf_wr_data),
      .amo_dbuf_wr_be(amo_dbuf_wr_be),
      .amo_trk_done(amo_trk_done),
      .amo_trk_done_id(amo_trk_done_id),
      .amo_trk_done_old(amo_trk_done_old),
      .amo_trk_done_poison(amo_trk_done_poison),
      .amo_trk_done_strb(amo_trk_done_strb)
  );

  sch_dbuf u_dbuf (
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
      .ing_dbuf_alloc(1'b0),
      .trk_dbuf_free(trk_dbuf_free),
      .mem_dbuf_free({DBUF_LINES{1'b0}}),
      .ing_dbuf_free({DBUF_LINES{1'b0}}),
      .egr_dbuf_free({DBUF_LINES{1'b0}}),
      .trk_dbuf_dat_wait_done({DBUF_LINES{1'b0}}),
      .mem_dbuf_wr_valid(mem_wr_valid),
      .mem_dbuf_wr_line(mem_wr_line),
      .mem_dbuf_wr_beat(mem_wr_beat),
      .mem_dbuf_wr_data(mem_wr_data),
      .mem_dbuf_wr_poison(mem_wr_poison),
      .ing_dbuf_wr_valid(ing_wr_valid),
      .dbuf_ing_wr_ready(ing_wr_ready),
      .ing_dbuf_wr_line(ing_wr_line),
      .ing_dbuf_wr_beat(ing_wr_beat),
      .ing_dbuf_wr_data(ing_wr_data),
      .ing_dbuf_wr_be(ing_wr_be),
      .ing_dbuf_wr_merge(ing_wr_merge),
      .ing_dbuf_wr_poison(ing_wr_poison),
      .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
      .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
      .amo_dbuf_wr_line(amo_dbuf_wr_line),
      .amo_dbuf_wr_beat(amo_dbuf_wr_beat),
      .amo_dbuf_wr_data(amo_dbuf_wr_data),
      .amo_dbuf_wr_be(amo_dbuf_wr_be),
      .egr_dbuf_rd_valid(egr_rd_valid),
      .dbuf_egr_rd_ready(egr_rd_ready),
      .egr_dbuf_rd_line(egr_rd_line),
      .egr_dbuf_rd_beat(egr_rd_beat),
      .dbuf_egr_rd_data(egr_rd_data),
      .dbuf_egr_rd_poison(egr_rd_poison),
      .mem_dbuf_rd_valid(mem_rd_valid),
      .dbuf_mem_rd_ready(mem_rd_ready),
      .mem_dbuf_rd_line(mem_rd_line),
      .mem_dbuf_rd_beat(mem_rd_beat),
      .dbuf_mem_rd_data(mem_rd_data),
      .dbuf_mem_rd_poison(mem_rd_poison),
      .amo_dbuf_rd_valid(amo_dbuf_rd_valid),
      .dbuf_amo_rd_ready(dbuf_amo_rd_ready),
      .amo_dbuf_rd_line(amo_dbuf_rd_line),
      .amo_dbuf_rd_beat(amo_dbuf_rd_beat),
      .dbuf_amo_rd_data(dbuf_amo_rd_data),
      .dbuf_amo_rd_poison(dbuf_amo_rd_poison)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference model of the ten operations
  function automatic logic [WORD_W-1:0] amo_model(
      input logic [REQ_AMO_OP_W-1:0] op, input logic [WORD_W-1:0] old, input logic [WORD_W-1:0] a,
      input logic [WORD_W-1:0] b);
    logic signed [WORD_W-1:0] old_signed;
    logic signed [WORD_W-1:0] a_signed;
    old_signed = old;
    a_signed   = a;
    case (op)
      AMO_ADD:  return old + a;
      AMO_AND:  return old & a;
      AMO_OR:   return old | a;
      AMO_XOR:  return old ^ a;
      AMO_SWAP: return a;
      AMO_CAS:  return (old == a) ? b : old;
      AMO_SMIN: return (a_signed < old_signed) ? a : old;
      AMO_SMAX: return (a_signed > old_signed) ? a : old;
      AMO_UMIN: return (a < old) ? a : old;
      AMO_UMAX: return (a > old) ? a : old;
      default:  return old;
    endcase
  endfunction

  // Line image, poison and open jobs
  logic [DATA_W-1:0] ref_beat[DBUF_BEATS];
  logic ref_poison[DBUF_LINES];
  logic line_busy[DBUF_LINES];
  logic id_busy[TRACKERS];
  logic [WORD_W-1:0] exp_old[TRACKERS];
  logic exp_poison[TRACKERS];
  logic [DBUF_W-1:0] exp_line[TRACKERS];
  logic [WORD_IDX_W-1:0] exp_word[TRACKERS];
  logic [REQ_AMO_OP_W-1:0] exp_op[TRACKERS];
  logic exp_cas_match[TRACKERS];

  job_t job_q[$];
  setup_t setup_q[$];
  int recycle_q[$];

  // Knobs, in percent per cycle
  int gap_pct = 0;
  int egr_pct = 0;
  int memrd_pct = 0;
  int memwr_pct = 0;
  int ing_pct = 0;

  // Counters
  int jobs_shown = 0;
  int jobs_done = 0;
  int poisoned_done = 0;
  int cas_match_done = 0;
  int cas_miss_done = 0;
  int op_done[16];
  int compares = 0;
  int readback_next = -1;
  int readback_checked = 0;
  int first_take = -1;
  int last_done = -1;
  int allocated = 0;
  bit jobs_hold = 1'b0;
  bit failed = 1'b0;

  // Failure and watchdog
  task automatic fail(input string reason);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED %s: %s", test_name, reason);
      $fatal(1, "test failed");
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("cycle watchdog expired");
  end

  function automatic int beat_of(input int line, input int word);
    return line * BEATS + word / WORDS_PER_BEAT;
  endfunction

  function automatic logic [WORD_W-1:0] ref_word(input int line, input int word);
    return ref_beat[beat_of(line, word)][(word%WORDS_PER_BEAT)*WORD_W+:WORD_W];
  endfunction

  function automatic logic [BEAT_BYTES-1:0] word_be(input int word);
    return {{(BEAT_BYTES - WORD_BYTES) {1'b0}}, {WORD_BYTES{1'b1}}} <<
        ((word % WORDS_PER_BEAT) * WORD_BYTES);
  endfunction

  function automatic logic [DATA_W-1:0] random_beat();
    logic [DATA_W-1:0] value;
    for (int w = 0; w < DATA_W / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Bench. One block owns every port so that model updates and samples keep a fixed order
  // within a clock edge: read checks, write accepts, completions, read snapshots, new jobs,
  // new writes.
  logic egr_due = 1'b0;
  logic egr_check;
  logic egr_readback;
  int egr_addr;
  int mem_addr;
  logic [DATA_W-1:0] egr_expect;
  logic egr_expect_poison;
  logic mem_due = 1'b0;
  logic mem_check;
  logic [DATA_W-1:0] mem_expect;
  logic mem_expect_poison;
  logic readback_port;
  int recycle_line = -1;
  int recycle_state = 0;
  int recycle_wait = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // Read data of last cycle's accepted reads
      if (egr_due && egr_check) begin
        if (egr_rd_data !== egr_expect || egr_rd_poison !== egr_expect_poison)
          fail($sformatf(
               "buffer read of line %0d beat %0d differs from the model",
               egr_addr / BEATS,
               egr_addr % BEATS
               ));
        compares++;
        if (egr_readback) readback_checked++;
      end else if (egr_due && egr_readback) begin
        fail($sformatf("read-back of line %0d found the line still open", egr_addr / BEATS));
      end
      if (mem_due && mem_check) begin
        if (mem_rd_data !== mem_expect || mem_rd_poison !== mem_expect_poison)
          fail($sformatf(
               "memory-port read of line %0d beat %0d differs from the model",
               mem_addr / BEATS,
               mem_addr % BEATS
               ));
        compares++;
      end
      egr_due = 1'b0;
      mem_due = 1'b0;

      // Pokes through the DAT-in port land when accepted
      if (ing_wr_valid && ing_wr_ready) begin
        if (ing_wr_line < AMO_LINES) begin
          for (int b = 0; b < BEAT_BYTES; b++)
          if (ing_wr_be[b]) ref_beat[ing_wr_line*BEATS+ing_wr_beat][b*8+:8] = ing_wr_data[b*8+:8];
        end
        ing_wr_valid <= 1'b0;
      end

      // Completions
      if (amo_trk_done) begin
        int id;
        id = amo_trk_done_id;
        if (!id_busy[id]) fail($sformatf("completion for tracker %0d with no open job", id));
        if (amo_trk_done_poison !== exp_poison[id])
          fail($sformatf(
               "tracker %0d poison %0b, expected %0b", id, amo_trk_done_poison, exp_poison[id]));
        if (amo_trk_done_old !== exp_old[id])
          fail($sformatf("tracker %0d old value %h, expected %h", id, amo_trk_done_old, exp_old[id]
               ));
        if (amo_trk_done_strb !== ({{(MASK_W - WORD_BYTES) {1'b0}}, {WORD_BYTES{1'b1}}} <<
                                   (exp_word[id] * WORD_BYTES)))
          fail($sformatf("tracker %0d strobes %h for word %0d", id, amo_trk_done_strb, exp_word[id]
               ));
        id_busy[id] = 1'b0;
        line_busy[exp_line[id]] = 1'b0;
        jobs_done++;
        last_done = cycle;
        if (exp_poison[id]) begin
          poisoned_done++;
        end else begin
          op_done[exp_op[id]]++;
          if (exp_op[id] == AMO_CAS && exp_cas_match[id]) cas_match_done++;
          if (exp_op[id] == AMO_CAS && !exp_cas_match[id]) cas_miss_done++;
        end
      end

      // Read snapshots and new reads
      if (egr_rd_valid && egr_rd_ready) begin
        egr_due = 1'b1;
        egr_readback = readback_port;
        egr_addr = egr_rd_line * BEATS + egr_rd_beat;
        egr_check = egr_rd_line < AMO_LINES && !line_busy[egr_rd_line];
        egr_expect = ref_beat[egr_rd_line*BEATS+egr_rd_beat];
        egr_expect_poison = ref_poison[egr_rd_line];
        egr_rd_valid <= 1'b0;
      end
      if (mem_rd_valid && mem_rd_ready) begin
        mem_due = 1'b1;
        mem_addr = mem_rd_line * BEATS + mem_rd_beat;
        mem_check = mem_rd_line < AMO_LINES && !line_busy[mem_rd_line];
        mem_expect = ref_beat[mem_rd_line*BEATS+mem_rd_beat];
        mem_expect_poison = ref_poison[mem_rd_line];
        mem_rd_valid <= 1'b0;
      end
      if (!egr_rd_valid || egr_rd_ready) begin
        if (readback_next >= 0) begin
          egr_rd_valid <= 1'b1;
          egr_rd_line  <= readback_next / BEATS;
          egr_rd_beat  <= readback_next % BEATS;
          readback_port = 1'b1;
          readback_next = (readback_next + 1 < AMO_LINES * BEATS) ? readback_next + 1 : -1;
        end else if ($urandom_range(99) < egr_pct) begin
          egr_rd_valid <= 1'b1;
          egr_rd_line  <= $urandom_range(DBUF_LINES - 1);
          egr_rd_beat  <= $urandom_range(1);
          readback_port = 1'b0;
        end
      end
      if ((!mem_rd_valid || mem_rd_ready) && $urandom_range(99) < memrd_pct) begin
        mem_rd_valid <= 1'b1;
        mem_rd_line  <= $urandom_range(DBUF_LINES - 1);
        mem_rd_beat  <= $urandom_range(1);
      end

      // Tracker
      if (trk_amo_valid && amo_trk_ready) begin
        trk_amo_valid <= 1'b0;
        if (first_take < 0) first_take = cycle;
      end
      if ((!trk_amo_valid || amo_trk_ready) && job_q.size() != 0 &&
          !jobs_hold && !line_busy[job_q[0].line] && $urandom_range(
              99
          ) >= gap_pct) begin
        job_t job;
        int id;
        logic [WORD_W-1:0] old;
        logic [WORD_W-1:0] a;
        job = job_q.pop_front();
        id  = $urandom_range(TRACKERS - 1);
        while (id_busy[id]) id = (id + 1) % TRACKERS;
        old = ref_word(job.line, job.word);
        case (job.a_mode)
          A_OLD: a = old;
          A_OLD_PLUS: a = old + 1'b1;
          A_OLD_MINUS: a = old - 1'b1;
          default: a = job.a;
        endcase
        id_busy[id] = 1'b1;
        line_busy[job.line] = 1'b1;
        exp_old[id] = old;
        exp_poison[id] = ref_poison[job.line];
        exp_line[id] = job.line;
        exp_word[id] = job.word;
        exp_op[id] = job.op;
        exp_cas_match[id] = old == a;
        if (!ref_poison[job.line]) begin
          ref_beat[beat_of(job.line, job.word)][(job.word%WORDS_PER_BEAT)*WORD_W+:WORD_W] =
              amo_model(job.op, old, a, job.b);
        end
        trk_amo_valid <= 1'b1;
        trk_amo_id <= id;
        trk_amo_line <= job.line;
        trk_amo_word <= job.word;
        trk_amo_op <= job.op;
        trk_amo_opa <= a;
        trk_amo_opb <= job.b;
        jobs_shown++;
      end

      // Line recycling: free, take it back from the allocator, which clears poison and mask
      pipe_dbuf_alloc_s4 <= 1'b0;
      trk_dbuf_free <= '0;
      case (recycle_state)
        0: begin
          if (allocated < DBUF_LINES) begin
            if (dbuf_pipe_avail && !pipe_dbuf_alloc_s4) begin
              if (dbuf_pipe_line != allocated[DBUF_W-1:0])
                fail($sformatf(
                     "allocator handed out line %0d, expected %0d", dbuf_pipe_line, allocated));
              pipe_dbuf_alloc_s4 <= 1'b1;
              allocated++;
            end
          end else if (recycle_q.size() != 0 && !line_busy[recycle_q[0]]) begin
            recycle_line = recycle_q.pop_front();
            line_busy[recycle_line] = 1'b1;
            trk_dbuf_free[recycle_line] <= 1'b1;
            recycle_state = 1;
          end
        end
        1: begin
          if (dbuf_pipe_avail && dbuf_pipe_line == recycle_line[DBUF_W-1:0]) begin
            pipe_dbuf_alloc_s4 <= 1'b1;
            recycle_state = 2;
            recycle_wait  = 0;
          end
        end
        default: begin
          recycle_wait++;
          if (recycle_wait == 3) begin
            ref_poison[recycle_line] = 1'b0;
            line_busy[recycle_line] = 1'b0;
            recycle_state = 0;
          end
        end
      endcase

      // Memory data port, never refused: setup first, then scratch lines
      mem_wr_valid <= 1'b0;
      if (setup_q.size() != 0 && setup_q[0].mem) begin
        setup_t entry;
        entry = setup_q.pop_front();
        ref_beat[entry.line*BEATS+entry.beat] = entry.data;
        if (entry.poison) ref_poison[entry.line] = 1'b1;
        mem_wr_valid  <= 1'b1;
        mem_wr_line   <= entry.line;
        mem_wr_beat   <= entry.beat;
        mem_wr_data   <= entry.data;
        mem_wr_poison <= entry.poison;
      end else if ($urandom_range(99) < memwr_pct) begin
        mem_wr_valid  <= 1'b1;
        mem_wr_line   <= AMO_LINES + $urandom_range(DBUF_LINES - AMO_LINES - 1);
        mem_wr_beat   <= $urandom_range(1);
        mem_wr_data   <= random_beat();
        mem_wr_poison <= 1'b0;
      end

      // DAT-in port: pokes first, then scratch lines
      if (!ing_wr_valid || ing_wr_ready) begin
        if (setup_q.size() != 0 && !setup_q[0].mem) begin
          setup_t entry;
          entry = setup_q.pop_front();
          ing_wr_valid <= 1'b1;
          ing_wr_line <= entry.line;
          ing_wr_beat <= entry.beat;
          ing_wr_data <= entry.data;
          ing_wr_be <= entry.be;
          ing_wr_merge <= 1'b0;
          ing_wr_poison <= 1'b0;
        end else if ($urandom_range(99) < ing_pct) begin
          ing_wr_valid <= 1'b1;
          ing_wr_line <= AMO_LINES + $urandom_range(DBUF_LINES - AMO_LINES - 1);
          ing_wr_beat <= $urandom_range(1);
          ing_wr_data <= random_beat();
          ing_wr_be <= random_beat();
          ing_wr_merge <= $urandom_range(1);
          ing_wr_poison <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequences
  task automatic settle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_setup();
    while (setup_q.size() != 0 || ing_wr_valid || recycle_q.size() != 0 || recycle_state != 0)
      @(posedge clk);
    settle(3);
  endtask

  task automatic wait_jobs();
    while (job_q.size() != 0 || jobs_done != jobs_shown) @(posedge clk);
    settle(2);
  endtask

  task automatic fill_line(input int line, input bit poison);
    setup_t entry;
    for (int beat = 0; beat < BEATS; beat++) begin
      entry.mem = 1'b1;
      entry.line = line;
      entry.beat = beat;
      entry.data = random_beat();
      entry.be = '1;
      entry.poison = poison;
      setup_q.push_back(entry);
    end
  endtask

  // Poison a line without changing it, so its byte mask does not matter
  task automatic poison_line(input int line);
    setup_t entry;
    entry.mem = 1'b1;
    entry.line = line;
    entry.beat = 0;
    entry.data = ref_beat[line*BEATS];
    entry.be = '1;
    entry.poison = 1'b1;
    setup_q.push_back(entry);
  endtask

  task automatic poke_word(input int line, input int word, input logic [WORD_W-1:0] value);
    setup_t entry;
    entry.mem = 1'b0;
    entry.line = line;
    entry.beat = word / WORDS_PER_BEAT;
    entry.data = {WORDS_PER_BEAT{value}};
    entry.be = word_be(word);
    entry.poison = 1'b0;
    setup_q.push_back(entry);
  endtask

  task automatic push_job(input logic [REQ_AMO_OP_W-1:0] op, input int line, input int word,
                          input logic [1:0] a_mode, input logic [WORD_W-1:0] a,
                          input logic [WORD_W-1:0] b);
    job_t job;
    job.op = op;
    job.line = line;
    job.word = word;
    job.a_mode = a_mode;
    job.a = a;
    job.b = b;
    job_q.push_back(job);
  endtask

  task automatic quiet();
    gap_pct   = 0;
    egr_pct   = 0;
    memrd_pct = 0;
    memwr_pct = 0;
    ing_pct   = 0;
  endtask

  // Whole image read back through the egress port, which checks bytes outside every word
  task automatic readback();
    int readback_start;
    quiet();
    settle(4);
    readback_start = readback_checked;
    readback_next  = 0;
    while (readback_checked - readback_start < AMO_LINES * BEATS) @(posedge clk);
  endtask

  function automatic logic [WORD_W-1:0] pick_value();
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return ALL_ONES;
      2: return MOST_NEGATIVE;
      3: return MOST_POSITIVE;
      4: return 64'd1;
      5: return {32'd0, $urandom};
      default: return {$urandom, $urandom};
    endcase
  endfunction

  task automatic random_jobs(input int count);
    for (int n = 0; n < count; n++) begin
      logic [1:0] a_mode;
      case ($urandom_range(
          9
      ))
        0, 1: a_mode = A_OLD;
        2: a_mode = A_OLD_PLUS;
        3: a_mode = A_OLD_MINUS;
        default: a_mode = A_FIXED;
      endcase
      push_job($urandom_range(AMO_UMAX), $urandom_range(AMO_LINES - 1), $urandom_range(
               WORDS_PER_LINE - 1), a_mode, pick_value(), pick_value());
    end
  endtask

  // Directed table: operation, old word, A, B and the new word written out by hand
  logic [REQ_AMO_OP_W-1:0] vec_op[$];
  logic [WORD_W-1:0] vec_old[$];
  logic [WORD_W-1:0] vec_a[$];
  logic [WORD_W-1:0] vec_b[$];

  task automatic vector(input logic [REQ_AMO_OP_W-1:0] op, input logic [WORD_W-1:0] old,
                        input logic [WORD_W-1:0] a, input logic [WORD_W-1:0] b,
                        input logic [WORD_W-1:0] expect_new);
    if (amo_model(op, old, a, b) !== expect_new)
      fail($sformatf(
           "model gives %h for op %0d on %h, %h; the table says %h",
           amo_model(
               op, old, a, b
           ),
           op,
           old,
           a,
           expect_new
           ));
    vec_op.push_back(op);
    vec_old.push_back(old);
    vec_a.push_back(a);
    vec_b.push_back(b);
  endtask

  // Each table run uses its own words: index n goes to line n mod 56, a different word per lap
  function automatic int vec_line(input int index);
    return index % AMO_LINES;
  endfunction

  function automatic int vec_word(input int index);
    return (index / AMO_LINES + index * 3) % WORDS_PER_LINE;
  endfunction

  task automatic directed_table();
    vector(AMO_ADD, 64'd1, 64'd2, SPARE_B, 64'd3);
    vector(AMO_ADD, ALL_ONES, 64'd1, SPARE_B, 64'd0);
    vector(AMO_ADD, MOST_POSITIVE, 64'd1, SPARE_B, MOST_NEGATIVE);
    vector(AMO_ADD, MOST_NEGATIVE, MOST_NEGATIVE, SPARE_B, 64'd0);
    vector(AMO_ADD, 64'h1234_5678_9abc_def0, 64'hfedc_ba98_7654_3211, SPARE_B,
           64'h1111_1111_1111_1101);
    vector(AMO_AND, 64'hf0f0_f0f0_f0f0_f0f0, 64'hff00_ff00_ff00_ff00, SPARE_B,
           64'hf000_f000_f000_f000);
    vector(AMO_AND, ALL_ONES, 64'd0, SPARE_B, 64'd0);
    vector(AMO_OR, 64'hf0f0_f0f0_f0f0_f0f0, 64'h0ff0_0ff0_0ff0_0ff0, SPARE_B,
           64'hfff0_fff0_fff0_fff0);
    vector(AMO_OR, 64'd0, MOST_NEGATIVE, SPARE_B, MOST_NEGATIVE);
    vector(AMO_XOR, 64'ha5a5_a5a5_a5a5_a5a5, 64'hffff_ffff_0000_0000, SPARE_B,
           64'h5a5a_5a5a_a5a5_a5a5);
    vector(AMO_XOR, 64'h0123_4567_89ab_cdef, 64'h0123_4567_89ab_cdef, SPARE_B, 64'd0);
    vector(AMO_SWAP, 64'h0123_4567_89ab_cdef, 64'hfedc_ba98_7654_3210, SPARE_B,
           64'hfedc_ba98_7654_3210);
    vector(AMO_SWAP, ALL_ONES, 64'd0, SPARE_B, 64'd0);
    vector(AMO_CAS, 64'd5, 64'd5, 64'd9, 64'd9);
    vector(AMO_CAS, 64'd5, 64'd6, 64'd9, 64'd5);
    vector(AMO_CAS, MOST_NEGATIVE, MOST_NEGATIVE, 64'd0, 64'd0);
    vector(AMO_CAS, 64'h8000_0000_0000_0001, 64'd1, ALL_ONES, 64'h8000_0000_0000_0001);
    vector(AMO_CAS, ALL_ONES, ALL_ONES, MOST_POSITIVE, MOST_POSITIVE);
    vector(AMO_SMIN, MOST_NEGATIVE, MOST_POSITIVE, SPARE_B, MOST_NEGATIVE);
    vector(AMO_SMIN, MOST_POSITIVE, MOST_NEGATIVE, SPARE_B, MOST_NEGATIVE);
    vector(AMO_SMIN, ALL_ONES, 64'd0, SPARE_B, ALL_ONES);
    vector(AMO_SMIN, 64'd0, 64'd1, SPARE_B, 64'd0);
    vector(AMO_SMIN, 64'd5, 64'd5, SPARE_B, 64'd5);
    vector(AMO_SMAX, MOST_NEGATIVE, MOST_POSITIVE, SPARE_B, MOST_POSITIVE);
    vector(AMO_SMAX, MOST_POSITIVE, MOST_NEGATIVE, SPARE_B, MOST_POSITIVE);
    vector(AMO_SMAX, ALL_ONES, 64'd0, SPARE_B, 64'd0);
    vector(AMO_SMAX, MOST_NEGATIVE, MOST_NEGATIVE, SPARE_B, MOST_NEGATIVE);
    vector(AMO_UMIN, MOST_NEGATIVE, MOST_POSITIVE, SPARE_B, MOST_POSITIVE);
    vector(AMO_UMIN, 64'd0, ALL_ONES, SPARE_B, 64'd0);
    vector(AMO_UMIN, MOST_NEGATIVE, 64'h8000_0000_0000_0001, SPARE_B, MOST_NEGATIVE);
    vector(AMO_UMIN, ALL_ONES, ALL_ONES, SPARE_B, ALL_ONES);
    vector(AMO_UMAX, MOST_NEGATIVE, MOST_POSITIVE, SPARE_B, MOST_NEGATIVE);
    vector(AMO_UMAX, 64'd0, ALL_ONES, SPARE_B, ALL_ONES);
    vector(AMO_UMAX, 64'd3, 64'd3, SPARE_B, 64'd3);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  task automatic test_ops();
    int count;
    int burst_cycles;

    // One job at a time
    directed_table();
    count = vec_op.size();
    for (int n = 0; n < count; n++) begin
      poke_word(vec_line(n), vec_word(n), vec_old[n]);
      wait_setup();
      push_job(vec_op[n], vec_line(n), vec_word(n), A_FIXED, vec_a[n], vec_b[n]);
      wait_jobs();
    end
    readback();

    // The same table back to back on fresh words with the other ports idle. The buffer takes an
    // AMO write only in a cycle without reads, so the peak is one job every two cycles.
    for (int n = 0; n < count; n++) poke_word(vec_line(count + n), vec_word(count + n), vec_old[n]);
    wait_setup();
    jobs_hold = 1'b1;
    for (int n = 0; n < count; n++)
      push_job(vec_op[n], vec_line(count + n), vec_word(count + n), A_FIXED, vec_a[n], vec_b[n]);
    first_take = -1;
    jobs_hold  = 1'b0;
    wait_jobs();
    burst_cycles = last_done - first_take;
    $display("burst of %0d jobs took %0d cycles", count, burst_cycles);
    if (burst_cycles > 2 * count + 8)
      fail($sformatf(
           "burst of %0d jobs took %0d cycles, more than %0d", count, burst_cycles, 2 * count + 8));
    readback();

    for (int op = 0; op <= AMO_UMAX; op++)
      if (op_done[op] < 4) fail($sformatf("operation %0d ran %0d times", op, op_done[op]));
    if (cas_match_done == 0 || cas_miss_done == 0) fail("CAS match and mismatch not both seen");
  endtask

  task automatic test_random();
    int poisoned[4];
    for (int n = 0; n < 4; n++) begin
      poisoned[n] = $urandom_range(AMO_LINES - 1);
      poison_line(poisoned[n]);
    end
    wait_setup();
    gap_pct   = 30;
    egr_pct   = 20;
    memrd_pct = 20;
    memwr_pct = 10;
    ing_pct   = 20;
    random_jobs(600);
    wait_jobs();
    readback();
    if (cas_match_done == 0 || cas_miss_done == 0) fail("CAS match and mismatch not both seen");
    if (poisoned_done == 0) fail("no job met a poisoned line");
  endtask

  task automatic test_poison();
    int lines[4] = '{1, 9, 22, 47};
    int expect_poisoned;

    // Poisoned from memory before any atomic
    foreach (lines[n]) fill_line(lines[n], 1'b1);
    wait_setup();
    for (int round = 0; round < 3; round++) begin
      foreach (lines[n]) begin
        push_job(AMO_SWAP, lines[n], (round * 3 + n) % WORDS_PER_LINE, A_FIXED, ALL_ONES, 0);
        push_job(AMO_ADD, lines[n] + 1, (round * 5 + n) % WORDS_PER_LINE, A_FIXED, 64'd7, 0);
      end
    end
    wait_jobs();
    expect_poisoned = 12;
    if (poisoned_done != expect_poisoned)
      fail($sformatf("%0d poisoned completions, expected %0d", poisoned_done, expect_poisoned));

    // Poisoned after atomics have written the line
    push_job(AMO_XOR, 30, 2, A_FIXED, ALL_ONES, 0);
    push_job(AMO_CAS, 30, 6, A_OLD, 0, 64'd42);
    wait_jobs();
    poison_line(30);
    wait_setup();
    push_job(AMO_ADD, 30, 2, A_FIXED, 64'd1, 0);
    push_job(AMO_CAS, 30, 6, A_OLD, 0, 64'd43);
    push_job(AMO_UMAX, 31, 0, A_FIXED, ALL_ONES, 0);
    wait_jobs();
    expect_poisoned += 2;
    if (poisoned_done != expect_poisoned)
      fail($sformatf("%0d poisoned completions, expected %0d", poisoned_done, expect_poisoned));
    readback();

    // Reallocation clears the poison and atomics run again
    foreach (lines[n]) recycle_q.push_back(lines[n]);
    recycle_q.push_back(30);
    wait_setup();
    foreach (lines[n]) fill_line(lines[n], 1'b0);
    wait_setup();
    foreach (lines[n]) push_job(AMO_SMAX, lines[n], n, A_FIXED, MOST_POSITIVE, 0);
    push_job(AMO_SWAP, 30, 2, A_FIXED, 64'd99, 0);
    gap_pct   = 0;
    egr_pct   = 30;
    memrd_pct = 30;
    random_jobs(100);
    wait_jobs();
    if (poisoned_done != expect_poisoned)
      fail($sformatf(
           "%0d poisoned completions after reallocation, expected %0d",
           poisoned_done,
           expect_poisoned
           ));
    readback();
  endtask

  task automatic test_backpressure();
    // Busy neighbours
    gap_pct   = 0;
    egr_pct   = 60;
    memrd_pct = 50;
    memwr_pct = 30;
    ing_pct   = 60;
    random_jobs(300);
    settle(300);

    // Read port held by egress: nothing may complete past the reserved slots
    egr_pct = 100;
    settle(20);
    begin
      int done_before;
      done_before = jobs_done;
      settle(200);
      if (jobs_done != done_before)
        fail($sformatf("%0d jobs completed while the read port was held", jobs_done - done_before));
    end
    egr_pct = 60;
    wait_jobs();

    // Writes on both higher-priority ports
    egr_pct   = 0;
    memrd_pct = 0;
    memwr_pct = 90;
    ing_pct   = 90;
    random_jobs(100);
    wait_jobs();
    readback();
    if (compares < 1000) fail($sformatf("only %0d buffer reads were compared", compares));
  endtask

  // ---------------------------------------------------------------------------------------------
  initial begin
    string test_kind;
    if (!$value$plusargs("test=%s", test_kind)) test_kind = "amo_ops";
    if (!$value$plusargs("name=%s", test_name)) test_name = test_kind;
    foreach (op_done[n]) op_done[n] = 0;
    for (int n = 0; n < DBUF_LINES; n++) begin
      line_busy[n]  = 1'b0;
      ref_poison[n] = 1'b0;
    end
    for (int n = 0; n < TRACKERS; n++) id_busy[n] = 1'b0;

    settle(3);
    rst_n = 1'b1;
    while (allocated < DBUF_LINES) @(posedge clk);
    settle(3);
    for (int line = 0; line < DBUF_LINES; line++) fill_line(line, 1'b0);
    wait_setup();

    case (test_kind)
      "amo_ops": test_ops();
      "amo_random": test_random();
      "amo_poison": test_poison();
      "amo_backpressure": test_backpressure();
      default: fail("unknown test");
    endcase

    if (jobs_done != jobs_shown) fail("jobs left open");
    if (jobs_done == 0) fail("no job completed");
    $display("%0d jobs, %0d poisoned, %0d buffer reads compared", jobs_done, poisoned_done,
             compares);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
