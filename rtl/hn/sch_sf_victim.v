// Snoop filter victim pick: invalid ways first, then the lowest sharer class, then tree pseudo-LRU.
// The pseudo-LRU tree is heap ordered (node n has children 2n+1 and 2n+2, the leaves are the ways),
// and a node bit of 1 points the victim to its right (upper) half. The walk turns away from a half
// with no candidate, so the pick is always a candidate when there is one.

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

  localparam NODES = 2 * SF_WAYS - 1;

  input [SF_WAYS-1:0] candidate;
  input [SF_WAYS-1:0] empty;
  input [SF_WAYS*SF_CLASS_W-1:0] classes;
  input [PLRU_W-1:0] plru;
  output victim_ok;
  output reg [WAY_W-1:0] victim_way;
  output [SF_WAYS-1:0] victim_onehot;

  reg [SF_WAYS-1:0] class_one;
  reg [SF_WAYS-1:0] class_two;
  reg [SF_WAYS-1:0] pool;
  reg [NODES-1:0] has;
  reg [PLRU_W-1:0] go_right;
  reg [SF_WAYS-1:0] chosen;
  integer way;
  integer slot;
  integer leaf;
  integer node;
  integer level;
  reg [WAY_W-1:0] way_bits;

  // Narrow the candidates
  always @(*) begin
    for (slot = 0; slot < SF_WAYS; slot = slot + 1) begin
      class_one[slot] = classes[slot*SF_CLASS_W+:SF_CLASS_W] == SF_CLASS_ONE;
      class_two[slot] = classes[slot*SF_CLASS_W+:SF_CLASS_W] == SF_CLASS_TWO;
    end
    if (|(candidate & empty)) begin
      pool = candidate & empty;
    end else if (|(candidate & class_one)) begin
      pool = candidate & class_one;
    end else if (|(candidate & class_two)) begin
      pool = candidate & class_two;
    end else begin
      pool = candidate;
    end
  end

  // Tree walk, every node decided in parallel
  always @(*) begin
    has = {NODES{1'b0}};
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      has[PLRU_W+way] = pool[way];
    end
    for (node = PLRU_W - 1; node >= 0; node = node - 1) begin
      has[node] = has[2*node+1] | has[2*node+2];
    end
    for (node = 0; node < PLRU_W; node = node + 1) begin
      if (has[2*node+1] && has[2*node+2]) begin
        go_right[node] = plru[node];
      end else begin
        go_right[node] = !has[2*node+1];
      end
    end
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      chosen[way] = 1'b1;
      way_bits = way[WAY_W-1:0];
      for (level = 0; level < WAY_W; level = level + 1) begin
        node = (1 << level) - 1 + (way >> (WAY_W - level));
        if (go_right[node] != way_bits[WAY_W-1-level]) begin
          chosen[way] = 1'b0;
        end
      end
    end
  end

  always @(*) begin
    victim_way = {WAY_W{1'b0}};
    for (leaf = 0; leaf < SF_WAYS; leaf = leaf + 1) begin
      if (chosen[leaf]) begin
        victim_way = victim_way | leaf[WAY_W-1:0];
      end
    end
  end

  assign victim_ok = |candidate;
  assign victim_onehot = chosen & {SF_WAYS{victim_ok}};

endmodule
