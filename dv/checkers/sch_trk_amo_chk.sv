// Bound assertions for the tracker side of atomics: one job per tracker, a job held
// until sch_amo takes it, and completions only for jobs that were sent

module sch_trk_amo_chk (
    clk,
    rst_n,
    alloc,
    alloc_id,
    job_req,
    job_taken,
    pick_take,
    pick_id,
    trk_amo_valid,
    amo_trk_ready,
    trk_amo_id,
    trk_amo_line,
    trk_amo_word,
    trk_amo_op,
    trk_amo_opa,
    trk_amo_opb,
    amo_trk_done,
    amo_trk_done_id
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  input logic clk;
  input logic rst_n;
  input logic alloc;
  input logic [TRK_W-1:0] alloc_id;
  input logic [TRACKERS-1:0] job_req;
  input logic [TRACKERS-1:0] job_taken;
  input logic pick_take;
  input logic [TRK_W-1:0] pick_id;
  input logic trk_amo_valid;
  input logic amo_trk_ready;
  input logic [TRK_W-1:0] trk_amo_id;
  input logic [DBUF_W-1:0] trk_amo_line;
  input logic [WORD_IDX_W-1:0] trk_amo_word;
  input logic [REQ_AMO_OP_W-1:0] trk_amo_op;
  input logic [WORD_W-1:0] trk_amo_opa;
  input logic [WORD_W-1:0] trk_amo_opb;
  input logic amo_trk_done;
  input logic [TRK_W-1:0] amo_trk_done_id;

  // Pick
  a_taken_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(job_taken));
  a_taken_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (job_taken & ~job_req) == '0);
  a_taken_is_pick :
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> job_taken[pick_id]);

  // A job stays put until sch_amo takes it
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_amo_valid && !amo_trk_ready |=> trk_amo_valid && $stable(
      {trk_amo_id, trk_amo_line, trk_amo_word, trk_amo_op, trk_amo_opa, trk_amo_opb}
  ));

  // A waiting request is picked in its first cycle, so sch_amo sees a job whenever one waits
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) (|job_req) |=> trk_amo_valid);

  // Jobs in flight, from the pick to the completion
  logic [TRACKERS-1:0] busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      if (pick_take) begin
        a_one_job :
        assert (!busy[pick_id])
        else $error("tracker %0d picked for a second AMO job", pick_id);
      end
      if (amo_trk_done) begin
        a_done_sent :
        assert (busy[amo_trk_done_id])
        else $error("AMO completion for tracker %0d that has no job", amo_trk_done_id);
      end
      if (alloc) begin
        a_alloc_no_job :
        assert (!busy[alloc_id])
        else $error("tracker %0d allocated with an AMO job in flight", alloc_id);
      end
      for (int t = 0; t < TRACKERS; t++) begin
        if (pick_take && pick_id == TRK_W'(t)) busy[t] <= 1'b1;
        else if (amo_trk_done && amo_trk_done_id == TRK_W'(t)) busy[t] <= 1'b0;
      end
    end
  end

endmodule

bind sch_trk_amo sch_trk_amo_chk u_trk_amo_chk (.*);
