// Bound assertions for the round-robin arbiter

module sch_rr_arb_chk #(
    parameter int N = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic advance,
    input logic [N-1:0] grant
);

  // Grants to others since each requester last won or stopped asking, and the most of them.
  // One assertion per arbiter keeps the cost down, as there are many arbiters.
  int passed[N];
  int most;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) passed[i] <= 0;
      most <= 0;
    end else begin : update
      int top;
      int count;
      top = 0;
      for (int i = 0; i < N; i++) begin
        count = (!req[i] || (advance && grant[i])) ? 0 : passed[i] + int'(advance);
        passed[i] <= count;
        if (count > top) top = count;
      end
      most <= top;
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(grant) && (grant & ~req) == '0 && (|req == |grant));

  // A steady requester waits behind at most N-1 other grants
  a_grant_within_n :
  assert property (@(posedge clk) disable iff (!rst_n) most <= N - 1);

endmodule

bind sch_rr_arb sch_rr_arb_chk #(
    .N(N)
) u_rr_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .advance(advance),
    .grant(grant)
);
