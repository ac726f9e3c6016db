// Round-robin arbiter: a steady requester waits behind at most N-1 other grants
module rr_arb_bound #(
    parameter int N = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic advance
);
  logic [N-1:0] grant;

  sch_rr_arb #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .advance(advance),
      .grant(grant)
  );

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Grants to others since each requester last won or stopped asking
  logic [$clog2(N+1)-1:0] passed[N];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) passed[i] <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (advance && grant[i])) passed[i] <= '0;
        else if (advance) passed[i] <= passed[i] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (((grant & (grant - 1'b1)) == '0) && ((grant & ~req) == '0) && ((req != '0) == (grant != '0)));
      for (int i = 0; i < N; i++) assert (passed[i] <= N - 1);
    end
  end
endmodule
