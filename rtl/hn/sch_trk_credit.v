// Tracker credits and reservations. Every cycle we count the free trackers and pick the lowest
// for the pipe's next allocation and the highest for the retry list's next reservation, so
// both can be handed out in one cycle. The count of park entries held by reservations is
// reported back to the pipe.

module sch_trk_credit (
    clk,
    rst_n,
    active,
    wake_req,
    rsv,
    rsv_park,
    pipe_trk_alloc_s4,
    pipe_trk_id_s4,
    pipe_trk_rsv_open,
    pipe_trk_park_spare,
    ing_trk_rsv_valid,
    ing_trk_rsv_replay,
    trk_pipe_free_count,
    trk_pipe_next_free_valid,
    trk_pipe_next_free_id,
    trk_pipe_rsv_count,
    trk_ing_rsv_ready,
    trk_ing_rsv_trk,
    rsv_take
);
  `include "sch_params.vh"

  localparam COUNT_W = TRK_W + 1;

  input clk;
  input rst_n;
  input [TRACKERS-1:0] active;
  input [TRACKERS-1:0] wake_req;
  input [TRACKERS-1:0] rsv;
  input [TRACKERS-1:0] rsv_park;
  input pipe_trk_alloc_s4;
  input [TRK_W-1:0] pipe_trk_id_s4;
  input pipe_trk_rsv_open;
  input pipe_trk_park_spare;
  input ing_trk_rsv_valid;
  input ing_trk_rsv_replay;
  output reg [COUNT_W-1:0] trk_pipe_free_count;
  output reg trk_pipe_next_free_valid;
  output reg [TRK_W-1:0] trk_pipe_next_free_id;
  output [COUNT_W-1:0] trk_pipe_rsv_count;
  output trk_ing_rsv_ready;
  output [TRK_W-1:0] trk_ing_rsv_trk;
  output rsv_take;

  integer i;
  genvar g;

  reg rsv_cand_valid;
  reg [TRK_W-1:0] rsv_cand_id;
  assign rsv_take = ing_trk_rsv_valid && trk_ing_rsv_ready;

  wire [TRACKERS-1:0] alloc_vec;
  wire [TRACKERS-1:0] reserve_vec;
  generate
    for (g = 0; g < TRACKERS; g = g + 1) begin : g_free
      localparam [TRK_W-1:0] ID = g;
      assign alloc_vec[g]   = pipe_trk_alloc_s4 && (pipe_trk_id_s4 == ID);
      assign reserve_vec[g] = rsv_take && (rsv_cand_id == ID);
    end
  endgenerate

  wire [TRACKERS-1:0] free_now = ~active & ~wake_req & ~rsv;
  wire [TRACKERS-1:0] free_cand = free_now & ~alloc_vec & ~reserve_vec;

  reg [COUNT_W-1:0] free_cand_count;
  reg [TRK_W-1:0] free_low;
  reg [TRK_W-1:0] free_high;
  always @(*) begin
    free_cand_count = {COUNT_W{1'b0}};
    free_low = {TRK_W{1'b0}};
    free_high = {TRK_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      free_cand_count = free_cand_count + {{(COUNT_W - 1) {1'b0}}, free_cand[i]};
      if (free_cand[TRACKERS-1-i]) begin
        free_low = TRACKERS[TRK_W-1:0] - 1'b1 - i[TRK_W-1:0];
      end
      if (free_cand[i]) begin
        free_high = i[TRK_W-1:0];
      end
    end
  end

  // New requests take the lowest free tracker and reservations the highest,
  // so both can be handed out in one cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_pipe_free_count <= {COUNT_W{1'b0}};
      trk_pipe_next_free_valid <= 1'b0;
      trk_pipe_next_free_id <= {TRK_W{1'b0}};
      rsv_cand_valid <= 1'b0;
      rsv_cand_id <= {TRK_W{1'b0}};
    end else begin
      trk_pipe_free_count <= free_cand_count;
      trk_pipe_next_free_valid <= |free_cand;
      trk_pipe_next_free_id <= free_low;
      rsv_cand_valid <= |free_cand;
      rsv_cand_id <= free_high;
    end
  end

  // The pipe opens a reservation only while a tracker is left over for the headers that already
  // hold a credit, so the reserved tracker is never the one S4 allocates. Only a RetryGrant takes
  // a park entry with its reservation.
  assign trk_ing_rsv_ready = rsv_cand_valid && pipe_trk_rsv_open &&
      (pipe_trk_park_spare || ing_trk_rsv_replay);
  assign trk_ing_rsv_trk = rsv_cand_id;

  // Park entries held by reservations
  // The count is taken from registers and lags a cycle, so a grant is added
  // back for the cycle after it. It may run high for a cycle after a release
  // or a time-out, never low.
  reg [COUNT_W-1:0] rsv_count_q;
  reg rsv_took_q;
  reg [COUNT_W-1:0] rsv_count_now;
  always @(*) begin
    rsv_count_now = {COUNT_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      rsv_count_now = rsv_count_now + {{(COUNT_W - 1) {1'b0}}, rsv_park[i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_count_q <= {COUNT_W{1'b0}};
      rsv_took_q  <= 1'b0;
    end else begin
      rsv_count_q <= rsv_count_now;
      rsv_took_q  <= rsv_take && !ing_trk_rsv_replay;
    end
  end

  assign trk_pipe_rsv_count = rsv_count_q + {{(COUNT_W - 1) {1'b0}}, rsv_took_q};

endmodule
