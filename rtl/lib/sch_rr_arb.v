// Round-robin arbiter, one-hot grant, pointer moves past a used grant

module sch_rr_arb (
    clk,
    rst_n,
    req,
    advance,
    grant
);
  parameter N = 4;

  input clk;
  input rst_n;
  input [N-1:0] req;
  input advance;
  output [N-1:0] grant;

  // Mask of requesters after the last winner
  reg  [N-1:0] mask;

  wire [N-1:0] masked_req = req & mask;
  wire [N-1:0] masked_grant = masked_req & ~(masked_req - 1'b1);
  wire [N-1:0] plain_grant = req & ~(req - 1'b1);

  assign grant = (|masked_req) ? masked_grant : plain_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= {N{1'b1}};
    end else if (advance && |req) begin
      // Requesters above the winner keep priority next time
      mask <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
