// Snoop filter victim pick: invalid ways first, then the lowest sharer class, then tree pseudo-LRU.
// The pseudo-LRU tree is heap ordered (node n has children 2n+1 and 2n+2, the leaves are the ways),
// and a node bit of 1 points the victim to its right (upper) half. A walk that turns away from a half
// with no candidate picks the candidate of highest rank, where a way's rank is its tier (invalid,
// class one, class two, other) and then, level by level from the root, whether the tree points to it.
// Ranks do not depend on the candidates, which arrive late in S3, so they are compared first and the
// candidates only gate the result.

module sch_sf_victim (
    candidate,
    empty,
    classes,
    plru,
    victim_ok,
    victim_way,
    victim_onehot
);
  `include "sch_params.vh"
  `include "sch_dir.vh"

  localparam TIER_W = 2;
  localparam RANK_W = TIER_W + WAY_W;

  input [SF_WAYS-1:0] candidate;
  input [SF_WAYS-1:0] empty;
  input [SF_WAYS*SF_CLASS_W-1:0] classes;
  input [PLRU_W-1:0] plru;
  output victim_ok;
  output reg [WAY_W-1:0] victim_way;
  output [SF_WAYS-1:0] victim_onehot;

  reg [SF_WAYS*RANK_W-1:0] rank;
  reg [SF_WAYS*SF_WAYS-1:0] beats;
  reg [SF_CLASS_W-1:0] class_bits;
  reg [TIER_W-1:0] tier;
  reg [WAY_W-1:0] toward;
  reg [WAY_W-1:0] way_bits;
  reg [SF_WAYS-1:0] chosen;
  integer way;
  integer other;
  integer level;

  // Rank of each way
  always @(*) begin
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      class_bits = classes[way*SF_CLASS_W+:SF_CLASS_W];
      if (empty[way]) begin
        tier = 2'd3;
      end else if (class_bits == SF_CLASS_ONE) begin
        tier = 2'd2;
      end else if (class_bits == SF_CLASS_TWO) begin
        tier = 2'd1;
      end else begin
        tier = 2'd0;
      end
      way_bits = way[WAY_W-1:0];
      for (level = 0; level < WAY_W; level = level + 1) begin
        toward[WAY_W-1-level] = plru[(1<<level)-1+(way>>(WAY_W-level))] == way_bits[WAY_W-1-level];
      end
      rank[way*RANK_W+:RANK_W] = {tier, toward};
    end
  end

  // Pairwise order, then the candidate that no other candidate beats
  always @(*) begin
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      for (other = 0; other < SF_WAYS; other = other + 1) begin
        beats[way*SF_WAYS+other] = rank[way*RANK_W+:RANK_W] > rank[other*RANK_W+:RANK_W];
      end
    end
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      chosen[way] = candidate[way];
      for (other = 0; other < SF_WAYS; other = other + 1) begin
        if (other != way && candidate[other] && !beats[way*SF_WAYS+other]) begin
          chosen[way] = 1'b0;
        end
      end
    end
  end

  // With no candidate the walk ends at the last way
  always @(*) begin
    victim_way = {WAY_W{1'b0}};
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      if (chosen[way]) begin
        victim_way = victim_way | way[WAY_W-1:0];
      end
    end
    if (!victim_ok) begin
      victim_way = {WAY_W{1'b1}};
    end
  end

  assign victim_ok = |candidate;
  assign victim_onehot = chosen;

endmodule
