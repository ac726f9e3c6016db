// Bound assertions for the atomics unit

module sch_amo_chk (
    clk,
    rst_n,
    trk_amo_valid,
    amo_trk_ready,
    trk_amo_id,
    trk_amo_line,
    trk_amo_word,
    trk_amo_op,
    trk_amo_opa,
    trk_amo_opb,
    amo_dbuf_rd_valid,
    dbuf_amo_rd_ready,
    amo_dbuf_rd_line,
    amo_dbuf_rd_beat,
    dbuf_amo_rd_data,
    dbuf_amo_rd_poison,
    amo_dbuf_wr_valid,
    dbuf_amo_wr_ready,
    amo_dbuf_wr_line,
    amo_dbuf_wr_beat,
    amo_dbuf_wr_data,
    amo_dbuf_wr_be,
    amo_trk_done,
    amo_trk_done_id,
    amo_trk_done_old,
    amo_trk_done_poison,
    amo_trk_done_strb,
    amo_inflight_q,
    amo_valid_s2,
    amo_out_full
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  localparam WORD_BYTES = WORD_W / 8;
  localparam WORDS_PER_BEAT = WORDS_PER_LINE / BEATS;
  localparam AMO_SLOTS = 4;
  localparam RING = 8;
  localparam RING_W = 3;

  input clk;
  input rst_n;
  input trk_amo_valid;
  input amo_trk_ready;
  input [TRK_W-1:0] trk_amo_id;
  input [DBUF_W-1:0] trk_amo_line;
  input [WORD_IDX_W-1:0] trk_amo_word;
  input [REQ_AMO_OP_W-1:0] trk_amo_op;
  input [WORD_W-1:0] trk_amo_opa;
  input [WORD_W-1:0] trk_amo_opb;
  input amo_dbuf_rd_valid;
  input dbuf_amo_rd_ready;
  input [DBUF_W-1:0] amo_dbuf_rd_line;
  input [BEAT_W-1:0] amo_dbuf_rd_beat;
  input [DATA_W-1:0] dbuf_amo_rd_data;
  input dbuf_amo_rd_poison;
  input amo_dbuf_wr_valid;
  input dbuf_amo_wr_ready;
  input [DBUF_W-1:0] amo_dbuf_wr_line;
  input [BEAT_W-1:0] amo_dbuf_wr_beat;
  input [DATA_W-1:0] amo_dbuf_wr_data;
  input [BEAT_BYTES-1:0] amo_dbuf_wr_be;
  input amo_trk_done;
  input [TRK_W-1:0] amo_trk_done_id;
  input [WORD_W-1:0] amo_trk_done_old;
  input amo_trk_done_poison;
  input [MASK_W-1:0] amo_trk_done_strb;
  input [2:0] amo_inflight_q;
  input amo_valid_s2;
  input amo_out_full;

  wire take = trk_amo_valid && amo_trk_ready;
  wire rd_fire = amo_dbuf_rd_valid && dbuf_amo_rd_ready;
  wire wr_fire = amo_dbuf_wr_valid && dbuf_amo_wr_ready;

  function automatic logic [BEAT_BYTES-1:0] word_be(input logic [WORD_IDX_W-1:0] word);
    for (int b = 0; b < BEAT_BYTES; b++) word_be[b] = (b / WORD_BYTES) == (word % WORDS_PER_BEAT);
  endfunction

  function automatic logic [MASK_W-1:0] word_strb(input logic [WORD_IDX_W-1:0] word);
    for (int b = 0; b < MASK_W; b++) word_strb[b] = (b / WORD_BYTES) == word;
  endfunction

  function automatic logic be_is_word(input logic [BEAT_BYTES-1:0] be);
    be_is_word = 1'b0;
    for (int w = 0; w < WORDS_PER_BEAT; w++)
    if (be == word_be(w[WORD_IDX_W-1:0])) be_is_word = 1'b1;
  endfunction

  // Handshakes
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_amo_valid && !amo_trk_ready |=> trk_amo_valid && $stable(
      {trk_amo_id, trk_amo_line, trk_amo_word, trk_amo_op, trk_amo_opa, trk_amo_opb}
  ));
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_dbuf_rd_valid && !dbuf_amo_rd_ready |=> amo_dbuf_rd_valid && $stable(
      {amo_dbuf_rd_line, amo_dbuf_rd_beat}
  ));
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_dbuf_wr_valid && !dbuf_amo_wr_ready |=> amo_dbuf_wr_valid && $stable(
      {amo_dbuf_wr_line, amo_dbuf_wr_beat, amo_dbuf_wr_data, amo_dbuf_wr_be}
  ));
  a_job_op :
  assert property (@(posedge clk) disable iff (!rst_n) trk_amo_valid |-> trk_amo_op <= AMO_UMAX);

  // Slots
  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) amo_inflight_q <= AMO_SLOTS);
  a_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) amo_valid_s2 |-> !amo_out_full);

  // Enables cover exactly one word
  a_wr_be_word :
  assert property (@(posedge clk) disable iff (!rst_n) amo_dbuf_wr_valid |-> be_is_word(
      amo_dbuf_wr_be
  ));

  // Job order. Jobs complete in the order taken; reads and writes follow that order, and a
  // poisoned read is never written.
  logic [TRK_W-1:0] ring_id[RING];
  logic [DBUF_W-1:0] ring_line[RING];
  logic [WORD_IDX_W-1:0] ring_word[RING];
  logic ring_poison[RING];
  logic [WORD_W-1:0] ring_old[RING];
  logic [RING_W-1:0] take_ptr;
  logic [RING_W-1:0] read_ptr;
  logic [RING_W-1:0] data_ptr;
  logic [RING_W-1:0] done_ptr;
  wire [RING_W-1:0] write_ptr = done_ptr + amo_trk_done;
  logic [RING_W:0] open_jobs;
  logic data_due;
  logic wrote_last;
  logic [DBUF_LINES-1:0] line_busy;
  logic [TRACKERS-1:0] id_busy;
  logic [DBUF_W-1:0] line_of_id[TRACKERS];
  logic [DBUF_LINES-1:0] line_release;
  logic [TRACKERS-1:0] id_release;

  always_comb begin
    line_release = '0;
    id_release   = '0;
    if (amo_trk_done) begin
      id_release[amo_trk_done_id] = 1'b1;
      line_release[line_of_id[amo_trk_done_id]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_ptr <= '0;
      read_ptr <= '0;
      data_ptr <= '0;
      done_ptr <= '0;
      open_jobs <= '0;
      data_due <= 1'b0;
      wrote_last <= 1'b0;
      line_busy <= '0;
      id_busy <= '0;
    end else begin
      if (take) begin
        a_same_line :
        assert (!(line_busy[trk_amo_line] && !line_release[trk_amo_line]))
        else $error("AMO job for line %0d while a job for it is open", trk_amo_line);
        a_same_id :
        assert (!(id_busy[trk_amo_id] && !id_release[trk_amo_id]))
        else $error("AMO job from tracker %0d while its last job is open", trk_amo_id);
        a_open_bound :
        assert (open_jobs < RING - 1)
        else $error("more AMO jobs open than the unit can hold");
        ring_id[take_ptr] <= trk_amo_id;
        ring_line[take_ptr] <= trk_amo_line;
        ring_word[take_ptr] <= trk_amo_word;
        line_of_id[trk_amo_id] <= trk_amo_line;
        take_ptr <= take_ptr + 1'b1;
      end
      line_busy <= (line_busy & ~line_release) |
          (take ? ({{(DBUF_LINES - 1) {1'b0}}, 1'b1} << trk_amo_line) : '0);
      id_busy <= (id_busy & ~id_release) | (take ? ({{(TRACKERS - 1) {1'b0}}, 1'b1} << trk_amo_id) : '0);
      open_jobs <= open_jobs + take - amo_trk_done;

      if (rd_fire) begin
        a_read_order :
        assert (read_ptr != take_ptr && amo_dbuf_rd_line == ring_line[read_ptr] &&
                amo_dbuf_rd_beat == ring_word[read_ptr][WORD_IDX_W-1])
        else
          $error(
              "AMO read of line %0d beat %0d is not the next job's",
              amo_dbuf_rd_line,
              amo_dbuf_rd_beat
          );
        read_ptr <= read_ptr + 1'b1;
      end
      data_due <= rd_fire;
      if (data_due) begin
        ring_poison[data_ptr] <= dbuf_amo_rd_poison;
        ring_old[data_ptr] <= dbuf_amo_rd_data[(ring_word[data_ptr]%WORDS_PER_BEAT)*WORD_W+:WORD_W];
        data_ptr <= data_ptr + 1'b1;
      end

      // A write can fire in the cycle its predecessor completes
      if (wr_fire) begin
        a_write_order :
        assert (write_ptr != data_ptr && !ring_poison[write_ptr] &&
                amo_dbuf_wr_line == ring_line[write_ptr] &&
                amo_dbuf_wr_beat == ring_word[write_ptr][WORD_IDX_W-1] &&
                amo_dbuf_wr_be == word_be(
            ring_word[write_ptr]
        ))
        else
          $error(
              "AMO write of line %0d beat %0d be %h is not the next job's (line %0d word %0d%s)",
              amo_dbuf_wr_line,
              amo_dbuf_wr_beat,
              amo_dbuf_wr_be,
              ring_line[write_ptr],
              ring_word[write_ptr],
              ring_poison[write_ptr] ? ", poisoned" : ""
          );
      end
      wrote_last <= wr_fire;
      if (amo_trk_done) begin
        a_done_order :
        assert (done_ptr != take_ptr && amo_trk_done_id == ring_id[done_ptr] &&
                amo_trk_done_strb == word_strb(
            ring_word[done_ptr]
        ))
        else $error("AMO completion for tracker %0d is out of order", amo_trk_done_id);
        a_done_poison :
        assert (amo_trk_done_poison == ring_poison[done_ptr] &&
                wrote_last == !ring_poison[done_ptr])
        else
          $error(
              "AMO completion for tracker %0d disagrees with its read poison or write",
              amo_trk_done_id
          );
        a_done_old :
        assert (amo_trk_done_old == ring_old[done_ptr])
        else $error("AMO completion for tracker %0d does not carry the word read", amo_trk_done_id);
        done_ptr <= done_ptr + 1'b1;
      end else begin
        a_write_done :
        assert (!wrote_last)
        else $error("AMO write not followed by its completion");
      end
    end
  end

endmodule

bind sch_amo sch_amo_chk u_amo_chk (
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
    .amo_trk_done_strb(amo_trk_done_strb),
    .amo_inflight_q(amo_inflight_q),
    .amo_valid_s2(amo_valid_s2),
    .amo_out_full(amo_out_full)
);
