// Dual-port RAM wrapper, one read and one write port, synchronous read

module sch_ram_1r1w (
    clk,
    re,
    raddr,
    rdata,
    we,
    waddr,
    wdata
);
  parameter WIDTH = 32;
  parameter DEPTH = 64;
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input re;
  input [ADDR_W-1:0] raddr;
  output reg [WIDTH-1:0] rdata;
  input we;
  input [ADDR_W-1:0] waddr;
  input [WIDTH-1:0] wdata;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // A read of the address being written returns the old row
  always @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

endmodule
