// Behavioural model of a fakeram7 single-port macro, for gate-level simulation

module sch_fakeram7_model (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  parameter WIDTH = 256;
  parameter DEPTH = 64;
  localparam ADDR_W = $clog2(DEPTH);

  input clk;
  input ce_in;
  input we_in;
  input [ADDR_W-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer row;

  // rd_out changes only on a read and holds otherwise. An unknown enable or address makes whatever it
  // could have touched unknown, so that a gate-level run from X cannot hide an uncontrolled access.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in !== 1'b1 || ^we_in === 1'bx || ^addr_in === 1'bx) begin
        if (we_in !== 1'b0) begin
          for (row = 0; row < DEPTH; row = row + 1) begin
            mem[row] <= {WIDTH{1'bx}};
          end
        end
        if (we_in !== 1'b1) begin
          rd_out <= {WIDTH{1'bx}};
        end
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
