// Single-port RAM wrapper with synchronous read and no write mask

module sch_ram_sp (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);
  parameter WIDTH = 32;
  parameter DEPTH = 64;
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input en;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output reg [WIDTH-1:0] rdata;

  // Behavioural array; synthesis maps arrays over 4,096 bits to macros here
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
