// Atomics between the trackers and sch_amo. Operands are kept in a RAM by
// tracker id from the S4 allocation, because 64 trackers of operand flops
// would be larger than the rest of a tracker. A tracker that has recalled
// its line asks for a job, a round-robin pick reads its operands, and the job
// waits in one register for sch_amo. Completions go back to the tracker by id.

module sch_trk_amo (
    clk,
    rst_n,
    alloc,
    alloc_id,
    alloc_word,
    alloc_op,
    alloc_opa,
    alloc_opb,
    job_req,
    job_taken,
    pick_id,
    pick_line,
    trk_amo_valid,
    amo_trk_ready,
    trk_amo_id,
    trk_amo_line,
    trk_amo_word,
    trk_amo_op,
    trk_amo_opa,
    trk_amo_opb,
    amo_trk_done,
    amo_trk_done_id,
    done,
    wr_id,
    wr_strb,
    rsp_id,
    rsp_word
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  localparam WORD_BYTES = WORD_W / 8;
  localparam OPERAND_W = REQ_AMO_OP_W + 2 * WORD_W;

  input clk;
  input rst_n;
  input alloc;
  input [TRK_W-1:0] alloc_id;
  input [WORD_IDX_W-1:0] alloc_word;
  input [REQ_AMO_OP_W-1:0] alloc_op;
  input [WORD_W-1:0] alloc_opa;
  input [WORD_W-1:0] alloc_opb;
  input [TRACKERS-1:0] job_req;
  output [TRACKERS-1:0] job_taken;
  output [TRK_W-1:0] pick_id;
  input [DBUF_W-1:0] pick_line;
  output trk_amo_valid;
  input amo_trk_ready;
  output reg [TRK_W-1:0] trk_amo_id;
  output reg [DBUF_W-1:0] trk_amo_line;
  output reg [WORD_IDX_W-1:0] trk_amo_word;
  output [REQ_AMO_OP_W-1:0] trk_amo_op;
  output [WORD_W-1:0] trk_amo_opa;
  output [WORD_W-1:0] trk_amo_opb;
  input amo_trk_done;
  input [TRK_W-1:0] amo_trk_done_id;
  output [TRACKERS-1:0] done;
  input [TRK_W-1:0] wr_id;
  output [MASK_W-1:0] wr_strb;
  input [TRK_W-1:0] rsp_id;
  output [WORD_IDX_W-1:0] rsp_word;

  genvar g;

  // Word of each tracker's request
  reg [WORD_IDX_W-1:0] word_q[0:TRACKERS-1];
  always @(posedge clk) begin
    if (alloc) begin
      word_q[alloc_id] <= alloc_word;
    end
  end

  // Pick
  wire pick_any;
  wire [TRACKERS-1:0] pick_grant;
  reg job_valid;
  wire job_fire = job_valid && amo_trk_ready;
  wire pick_take = pick_any && (!job_valid || job_fire);

  sch_trk_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(job_req),
      .advance(pick_take),
      .grant(pick_grant),
      .grant_id(pick_id),
      .any(pick_any)
  );

  assign job_taken = pick_take ? pick_grant : {TRACKERS{1'b0}};

  // Operands, read in the pick cycle. The read data stays put while the job waits, because
  // the next read comes only with the next pick.
  wire [OPERAND_W-1:0] operand_rdata;

  sch_ram_1r1w #(
      .WIDTH(OPERAND_W),
      .DEPTH(TRACKERS)
  ) u_operands (
      .clk(clk),
      .re(pick_take),
      .raddr(pick_id),
      .rdata(operand_rdata),
      .we(alloc),
      .waddr(alloc_id),
      .wdata({alloc_op, alloc_opa, alloc_opb})
  );

  // Job register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else if (pick_take) begin
      job_valid <= 1'b1;
    end else if (job_fire) begin
      job_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pick_take) begin
      trk_amo_id   <= pick_id;
      trk_amo_line <= pick_line;
      trk_amo_word <= word_q[pick_id];
    end
  end

  assign trk_amo_valid = job_valid;
  assign {trk_amo_op, trk_amo_opa, trk_amo_opb} = operand_rdata;

  // Completion by id
  generate
    for (g = 0; g < TRACKERS; g = g + 1) begin : g_done
      localparam [TRK_W-1:0] ID = g;
      assign done[g] = amo_trk_done && (amo_trk_done_id == ID);
    end
  endgenerate

  // AMO_RESP carries the request address
  assign rsp_word = word_q[rsp_id];

  // Write strobes of the word
  wire [WORD_IDX_W-1:0] wr_word = word_q[wr_id];
  generate
    for (g = 0; g < MASK_W; g = g + 1) begin : g_strb
      localparam integer WORD = g / WORD_BYTES;
      assign wr_strb[g] = wr_word == WORD[WORD_IDX_W-1:0];
    end
  endgenerate

endmodule
