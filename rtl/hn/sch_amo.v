// Far atomics: the ten 64-bit operations on one word of a data buffer line.
// A job reads the beat holding its word, runs the adder and comparators in stage 1 and the
// result select in stage 2, then writes the new word back under that word's byte enables and
// reports the old value. A poisoned beat is reported and never written. Jobs are taken only
// while a slot in the result queue is reserved for them, because read data cannot be held.

module sch_amo (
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
    amo_trk_done_strb
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  localparam WORD_BYTES = WORD_W / 8;
  localparam WORDS_PER_BEAT = WORDS_PER_LINE / BEATS;
  localparam WORD_SEL_W = WORD_IDX_W - BEAT_W;
  localparam AMO_SLOTS = 4;
  localparam SLOT_CNT_W = 3;
  localparam OUT_W = TRK_W + DBUF_W + WORD_IDX_W + 1 + 2 * WORD_W;

  input clk;
  input rst_n;

  // Jobs from the trackers
  input trk_amo_valid;
  output amo_trk_ready;
  input [TRK_W-1:0] trk_amo_id;
  input [DBUF_W-1:0] trk_amo_line;
  input [WORD_IDX_W-1:0] trk_amo_word;
  input [REQ_AMO_OP_W-1:0] trk_amo_op;
  input [WORD_W-1:0] trk_amo_opa;
  input [WORD_W-1:0] trk_amo_opb;

  // Data buffer read
  output amo_dbuf_rd_valid;
  input dbuf_amo_rd_ready;
  output [DBUF_W-1:0] amo_dbuf_rd_line;
  output [BEAT_W-1:0] amo_dbuf_rd_beat;
  input [DATA_W-1:0] dbuf_amo_rd_data;
  input dbuf_amo_rd_poison;

  // Data buffer write
  output amo_dbuf_wr_valid;
  input dbuf_amo_wr_ready;
  output [DBUF_W-1:0] amo_dbuf_wr_line;
  output [BEAT_W-1:0] amo_dbuf_wr_beat;
  output [DATA_W-1:0] amo_dbuf_wr_data;
  output [BEAT_BYTES-1:0] amo_dbuf_wr_be;

  // Completion
  output reg amo_trk_done;
  output reg [TRK_W-1:0] amo_trk_done_id;
  output reg [WORD_W-1:0] amo_trk_done_old;
  output reg amo_trk_done_poison;
  output reg [MASK_W-1:0] amo_trk_done_strb;

  integer i;
  genvar g;

  // Result queue head
  wire amo_out_empty;
  // Queue level is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire amo_out_full;
  wire [SLOT_CNT_W-1:0] amo_out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] amo_out_head;
  wire [TRK_W-1:0] amo_out_id;
  wire [DBUF_W-1:0] amo_out_line;
  wire [WORD_IDX_W-1:0] amo_out_word;
  wire amo_out_poison;
  wire [WORD_W-1:0] amo_out_old;
  wire [WORD_W-1:0] amo_out_new;
  assign {amo_out_id, amo_out_line, amo_out_word, amo_out_poison, amo_out_old, amo_out_new} =
      amo_out_head;

  wire amo_wr_want = !amo_out_empty && !amo_out_poison;
  wire amo_out_pop = !amo_out_empty && (amo_out_poison || dbuf_amo_wr_ready);

  // Slot reservation
  reg [SLOT_CNT_W-1:0] amo_inflight_q;
  wire amo_room = amo_inflight_q < AMO_SLOTS;

  // S0, job waiting for its read
  reg amo_valid_s0;
  reg amo_shown_s0;
  reg [TRK_W-1:0] amo_id_s0;
  reg [DBUF_W-1:0] amo_line_s0;
  reg [WORD_IDX_W-1:0] amo_word_s0;
  reg [REQ_AMO_OP_W-1:0] amo_op_s0;
  reg [WORD_W-1:0] amo_opa_s0;
  reg [WORD_W-1:0] amo_opb_s0;

  // The AMO write is a merge and needs the read port to itself, so a new read waits while a
  // result is queued. A read already shown stays up, as the port requires.
  assign amo_dbuf_rd_valid = amo_valid_s0 && (amo_shown_s0 || !amo_wr_want);
  assign amo_dbuf_rd_line  = amo_line_s0;
  assign amo_dbuf_rd_beat  = amo_word_s0[WORD_IDX_W-1];
  wire amo_rd_fire = amo_dbuf_rd_valid && dbuf_amo_rd_ready;

  assign amo_trk_ready = amo_room && (!amo_valid_s0 || amo_rd_fire);
  wire amo_take = trk_amo_valid && amo_trk_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_inflight_q <= {SLOT_CNT_W{1'b0}};
      amo_valid_s0   <= 1'b0;
      amo_shown_s0   <= 1'b0;
    end else begin
      if (amo_take && !amo_out_pop) begin
        amo_inflight_q <= amo_inflight_q + 1'b1;
      end else if (amo_out_pop && !amo_take) begin
        amo_inflight_q <= amo_inflight_q - 1'b1;
      end
      if (amo_take) begin
        amo_valid_s0 <= 1'b1;
      end else if (amo_rd_fire) begin
        amo_valid_s0 <= 1'b0;
      end
      amo_shown_s0 <= amo_dbuf_rd_valid && !dbuf_amo_rd_ready;
    end
  end

  always @(posedge clk) begin
    if (amo_take) begin
      amo_id_s0   <= trk_amo_id;
      amo_line_s0 <= trk_amo_line;
      amo_word_s0 <= trk_amo_word;
      amo_op_s0   <= trk_amo_op;
      amo_opa_s0  <= trk_amo_opa;
      amo_opb_s0  <= trk_amo_opb;
    end
  end

  // Read return
  reg amo_valid_rd;
  reg [TRK_W-1:0] amo_id_rd;
  reg [DBUF_W-1:0] amo_line_rd;
  reg [WORD_IDX_W-1:0] amo_word_rd;
  reg [REQ_AMO_OP_W-1:0] amo_op_rd;
  reg [WORD_W-1:0] amo_opa_rd;
  reg [WORD_W-1:0] amo_opb_rd;

  always @(posedge clk) begin
    if (amo_rd_fire) begin
      amo_id_rd   <= amo_id_s0;
      amo_line_rd <= amo_line_s0;
      amo_word_rd <= amo_word_s0;
      amo_op_rd   <= amo_op_s0;
      amo_opa_rd  <= amo_opa_s0;
      amo_opb_rd  <= amo_opb_s0;
    end
  end

  reg [WORD_W-1:0] amo_beat_word;
  always @(*) begin
    amo_beat_word = {WORD_W{1'b0}};
    for (i = 0; i < WORDS_PER_BEAT; i = i + 1) begin
      if (amo_word_rd[WORD_SEL_W-1:0] == i[WORD_SEL_W-1:0]) begin
        amo_beat_word = dbuf_amo_rd_data[i*WORD_W+:WORD_W];
      end
    end
  end

  // S1, old word captured
  reg amo_valid_s1;
  reg amo_poison_s1;
  reg [TRK_W-1:0] amo_id_s1;
  reg [DBUF_W-1:0] amo_line_s1;
  reg [WORD_IDX_W-1:0] amo_word_s1;
  reg [REQ_AMO_OP_W-1:0] amo_op_s1;
  reg [WORD_W-1:0] amo_old_s1;
  reg [WORD_W-1:0] amo_opa_s1;
  reg [WORD_W-1:0] amo_opb_s1;

  always @(posedge clk) begin
    if (amo_valid_rd) begin
      amo_poison_s1 <= dbuf_amo_rd_poison;
      amo_id_s1 <= amo_id_rd;
      amo_line_s1 <= amo_line_rd;
      amo_word_s1 <= amo_word_rd;
      amo_op_s1 <= amo_op_rd;
      amo_old_s1 <= amo_beat_word;
      amo_opa_s1 <= amo_opa_rd;
      amo_opb_s1 <= amo_opb_rd;
    end
  end

  // Stage 1 arithmetic. The sum and the three compares run side by side from flops, so
  // each path holds one 64-bit carry chain.
  wire [WORD_W-1:0] amo_sum = amo_old_s1 + amo_opa_s1;
  wire amo_equal = amo_old_s1 == amo_opa_s1;
  wire amo_ult = amo_old_s1 < amo_opa_s1;
  wire amo_slt = $signed(amo_old_s1) < $signed(amo_opa_s1);

  // S2, arithmetic results
  reg amo_valid_s2;
  reg amo_poison_s2;
  reg [TRK_W-1:0] amo_id_s2;
  reg [DBUF_W-1:0] amo_line_s2;
  reg [WORD_IDX_W-1:0] amo_word_s2;
  reg [REQ_AMO_OP_W-1:0] amo_op_s2;
  reg [WORD_W-1:0] amo_old_s2;
  reg [WORD_W-1:0] amo_opa_s2;
  reg [WORD_W-1:0] amo_opb_s2;
  reg [WORD_W-1:0] amo_sum_s2;
  reg amo_equal_s2;
  reg amo_ult_s2;
  reg amo_slt_s2;

  always @(posedge clk) begin
    if (amo_valid_s1) begin
      amo_poison_s2 <= amo_poison_s1;
      amo_id_s2 <= amo_id_s1;
      amo_line_s2 <= amo_line_s1;
      amo_word_s2 <= amo_word_s1;
      amo_op_s2 <= amo_op_s1;
      amo_old_s2 <= amo_old_s1;
      amo_opa_s2 <= amo_opa_s1;
      amo_opb_s2 <= amo_opb_s1;
      amo_sum_s2 <= amo_sum;
      amo_equal_s2 <= amo_equal;
      amo_ult_s2 <= amo_ult;
      amo_slt_s2 <= amo_slt;
    end
  end

  // Stage 2 select
  reg [WORD_W-1:0] amo_new_s2;
  always @(*) begin
    case (amo_op_s2)
      AMO_ADD:  amo_new_s2 = amo_sum_s2;
      AMO_AND:  amo_new_s2 = amo_old_s2 & amo_opa_s2;
      AMO_OR:   amo_new_s2 = amo_old_s2 | amo_opa_s2;
      AMO_XOR:  amo_new_s2 = amo_old_s2 ^ amo_opa_s2;
      AMO_SWAP: amo_new_s2 = amo_opa_s2;
      AMO_CAS:  amo_new_s2 = amo_equal_s2 ? amo_opb_s2 : amo_old_s2;
      AMO_SMIN: amo_new_s2 = amo_slt_s2 ? amo_old_s2 : amo_opa_s2;
      AMO_SMAX: amo_new_s2 = amo_slt_s2 ? amo_opa_s2 : amo_old_s2;
      AMO_UMIN: amo_new_s2 = amo_ult_s2 ? amo_old_s2 : amo_opa_s2;
      AMO_UMAX: amo_new_s2 = amo_ult_s2 ? amo_opa_s2 : amo_old_s2;
      default:  amo_new_s2 = amo_old_s2;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_valid_rd <= 1'b0;
      amo_valid_s1 <= 1'b0;
      amo_valid_s2 <= 1'b0;
    end else begin
      amo_valid_rd <= amo_rd_fire;
      amo_valid_s1 <= amo_valid_rd;
      amo_valid_s2 <= amo_valid_s1;
    end
  end

  // Result queue, never full on a push because every job holds a slot
  sch_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(AMO_SLOTS)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (amo_valid_s2),
      .push_data({amo_id_s2, amo_line_s2, amo_word_s2, amo_poison_s2, amo_old_s2, amo_new_s2}),
      .pop      (amo_out_pop),
      .pop_data (amo_out_head),
      .empty    (amo_out_empty),
      .full     (amo_out_full),
      .count    (amo_out_count)
  );

  // Write merge: the word is repeated across the beat and the enables pick its place
  assign amo_dbuf_wr_valid = amo_wr_want;
  assign amo_dbuf_wr_line  = amo_out_line;
  assign amo_dbuf_wr_beat  = amo_out_word[WORD_IDX_W-1];
  assign amo_dbuf_wr_data  = {WORDS_PER_BEAT{amo_out_new}};
  generate
    for (g = 0; g < BEAT_BYTES; g = g + 1) begin : g_wr_be
      localparam integer SLOT = g / WORD_BYTES;
      assign amo_dbuf_wr_be[g] = amo_out_word[WORD_SEL_W-1:0] == SLOT[WORD_SEL_W-1:0];
    end
  endgenerate

  // Completion
  wire [MASK_W-1:0] amo_out_strb;
  generate
    for (g = 0; g < MASK_W; g = g + 1) begin : g_strb
      localparam integer WORD = g / WORD_BYTES;
      assign amo_out_strb[g] = amo_out_word == WORD[WORD_IDX_W-1:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_trk_done <= 1'b0;
    end else begin
      amo_trk_done <= amo_out_pop;
    end
  end

  always @(posedge clk) begin
    if (amo_out_pop) begin
      amo_trk_done_id <= amo_out_id;
      amo_trk_done_old <= amo_out_old;
      amo_trk_done_poison <= amo_out_poison;
      amo_trk_done_strb <= amo_out_strb;
    end
  end

endmodule
