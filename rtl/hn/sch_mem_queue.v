// Home and mirror class queues of one side of the memory master, over its slots.
// A slot joins its class queue when its request is accepted and leaves when it is issued. Each
// class picks its oldest slot that is not blocked, so a slot held by an open write of its line
// does not hold up the slots behind it. Age is kept in a matrix: row s has bit j set when slot j
// joined before slot s.

module sch_mem_queue (
    clk,
    rst_n,
    push_a,
    push_a_mirror,
    push_b,
    push_b_mirror,
    pop,
    blocked,
    home_queued,
    mirror_queued,
    home_pick,
    mirror_pick
);
  parameter SLOTS = 32;

  input clk;
  input rst_n;

  // Joining slots, one-hot or zero. Push A is older than push B of the same cycle.
  input [SLOTS-1:0] push_a;
  input push_a_mirror;
  input [SLOTS-1:0] push_b;
  input push_b_mirror;

  // Issued slot, one-hot or zero
  input [SLOTS-1:0] pop;

  input [SLOTS-1:0] blocked;
  output reg [SLOTS-1:0] home_queued;
  output reg [SLOTS-1:0] mirror_queued;
  output [SLOTS-1:0] home_pick;
  output [SLOTS-1:0] mirror_pick;

  integer i;

  reg [SLOTS-1:0] older_q[0:SLOTS-1];

  // Class membership
  wire [SLOTS-1:0] push_home = (push_a_mirror ? {SLOTS{1'b0}} : push_a) |
      (push_b_mirror ? {SLOTS{1'b0}} : push_b);
  wire [SLOTS-1:0] push_mirror = (push_a_mirror ? push_a : {SLOTS{1'b0}}) |
      (push_b_mirror ? push_b : {SLOTS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_queued   <= {SLOTS{1'b0}};
      mirror_queued <= {SLOTS{1'b0}};
    end else begin
      home_queued   <= (home_queued & ~pop) | push_home;
      mirror_queued <= (mirror_queued & ~pop) | push_mirror;
    end
  end

  // Age matrix
  // A joining slot is younger than every other slot, whatever they hold. Bits of slots that are
  // not queued are never looked at, and a slot clears its column when it joins again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        older_q[i] <= {SLOTS{1'b0}};
      end
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (push_a[i]) begin
          older_q[i] <= ~push_a & ~push_b;
        end else if (push_b[i]) begin
          older_q[i] <= ~push_b;
        end else begin
          older_q[i] <= older_q[i] & ~push_a & ~push_b;
        end
      end
    end
  end

  // Oldest eligible slot per class
  wire [SLOTS-1:0] home_eligible = home_queued & ~blocked;
  wire [SLOTS-1:0] mirror_eligible = mirror_queued & ~blocked;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_pick
      assign home_pick[g]   = home_eligible[g] && !(|(older_q[g] & home_eligible));
      assign mirror_pick[g] = mirror_eligible[g] && !(|(older_q[g] & mirror_eligible));
    end
  endgenerate

endmodule
