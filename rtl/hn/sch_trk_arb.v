// Round-robin pick among the 64 trackers as a tree of eight groups of eight,
// each level with its own pointer. The grant is one-hot with its index.

module sch_trk_arb (
    clk,
    rst_n,
    req,
    advance,
    grant,
    grant_id,
    any
);
  `include "sch_params.vh"

  localparam GROUPS = 8;
  localparam GROUP_SIZE = TRACKERS / GROUPS;

  input clk;
  input rst_n;
  input [TRACKERS-1:0] req;
  input advance;
  output [TRACKERS-1:0] grant;
  output reg [TRK_W-1:0] grant_id;
  output any;

  wire [  GROUPS-1:0] group_req;
  wire [  GROUPS-1:0] group_grant;
  wire [TRACKERS-1:0] member_grant;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      assign group_req[g] = |req[g*GROUP_SIZE+:GROUP_SIZE];
      sch_rr_arb #(
          .N(GROUP_SIZE)
      ) u_member_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(req[g*GROUP_SIZE+:GROUP_SIZE]),
          .advance(advance && group_grant[g]),
          .grant(member_grant[g*GROUP_SIZE+:GROUP_SIZE])
      );
      assign grant[g*GROUP_SIZE+:GROUP_SIZE] = group_grant[g] ?
          member_grant[g*GROUP_SIZE+:GROUP_SIZE] : {GROUP_SIZE{1'b0}};
    end
  endgenerate

  sch_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(group_req),
      .advance(advance),
      .grant(group_grant)
  );

  assign any = |group_req;

  // Index of the one-hot grant
  integer i;
  always @(*) begin
    grant_id = {TRK_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      grant_id = grant_id | (grant[i] ? i[TRK_W-1:0] : {TRK_W{1'b0}});
    end
  end

endmodule
