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

  // Grants to others since each requester last won or stopped asking
  int passed[N];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) passed[i] <= 0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (advance && grant[i])) passed[i] <= 0;
        else if (advance) passed[i] <= passed[i] + 1;
      end
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(grant) && (grant & ~req) == '0 && (|req == |grant));

  // A steady requester waits behind at most N-1 other grants
  generate
    for (genvar i = 0; i < N; i++) begin : g_bound
      a_grant_within_n :
      assert property (@(posedge clk) disable iff (!rst_n) passed[i] <= N - 1);
    end
  endgenerate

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
