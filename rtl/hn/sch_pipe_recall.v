// Recall walk of the failover drain. Once no tracker is open and no request is in the pipe, it
// offers S0 one recall op after another for the current set, at the lowest priority. Each op that
// finds a valid way free moves it into the eviction buffer, and the first op that finds no valid
// entry ends the set. The walk is done when the last set has ended and the evictions are over.

module sch_pipe_recall (
    clk,
    rst_n,
    mout_fo_draining,
    recall_idle,
    recall_drained,
    evict_pipe_avail,
    recall_result_valid,
    recall_result_set,
    recall_result_empty,
    recall_valid,
    recall_set,
    fo_recall_done
);
  parameter SF_SETS = 2048;

  localparam SET_W = $clog2(SF_SETS);
  localparam LAST_SET_INT = SF_SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_INT[SET_W-1:0];

  input clk;
  input rst_n;
  input mout_fo_draining;
  input recall_idle;
  input recall_drained;
  input evict_pipe_avail;
  input recall_result_valid;
  input [SET_W-1:0] recall_result_set;
  input recall_result_empty;
  output recall_valid;
  output [SET_W-1:0] recall_set;
  output reg fo_recall_done;

  reg walking;
  reg walked;
  reg [SET_W-1:0] current_set;

  // Ops still in flight for a set that has ended come back empty and are ignored
  wire set_ended = walking && recall_result_valid && recall_result_empty
      && (recall_result_set == current_set);

  // An op is offered only while the buffer has an entry free, so a full buffer costs no S0 slots.
  // The drain can end in any cycle of the walk (a yield or an abort), and walking only falls in the
  // cycle after, so the offer also follows the drain level itself.
  assign recall_valid = walking && evict_pipe_avail && mout_fo_draining;
  assign recall_set   = current_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking <= 1'b0;
      walked <= 1'b0;
      current_set <= {SET_W{1'b0}};
      fo_recall_done <= 1'b0;
    end else if (!mout_fo_draining) begin
      walking <= 1'b0;
      walked <= 1'b0;
      current_set <= {SET_W{1'b0}};
      fo_recall_done <= 1'b0;
    end else begin
      if (!walking && !walked && recall_idle) begin
        walking <= 1'b1;
      end
      if (set_ended) begin
        if (current_set == LAST_SET) begin
          walking <= 1'b0;
          walked  <= 1'b1;
        end else begin
          current_set <= current_set + 1'b1;
        end
      end
      // Once every line is recalled nothing can open a tracker or an eviction again, because
      // ingress retries every request, so the flag holds until the drain ends
      if (walked && recall_drained) begin
        fo_recall_done <= 1'b1;
      end
    end
  end

endmodule
