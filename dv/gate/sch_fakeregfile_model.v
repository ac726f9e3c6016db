// Behavioural model of a fakeregfile one-read one-write macro, for gate-level simulation

module sch_fakeregfile_model (
    rclk,
    wclk,
    ren_in,
    raddr_in,
    rdata_out,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);
  parameter WIDTH = 64;
  parameter DEPTH = 64;
  localparam ADDR_W = $clog2(DEPTH);

  input rclk;
  input wclk;
  input ren_in;
  input [ADDR_W-1:0] raddr_in;
  output reg [WIDTH-1:0] rdata_out;
  input wen_in;
  input [ADDR_W-1:0] waddr_in;
  input [WIDTH-1:0] wdata_in;
  input [WIDTH-1:0] wmask_in;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer row;

  // Read: rdata_out changes only when ren_in is high. Both ports use nonblocking assignments, so a read
  // of the row being written on the same edge returns the old row.
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in !== 1'b1 || ^raddr_in === 1'bx) begin
        rdata_out <= {WIDTH{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

  // Write under the bit mask
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in !== 1'b1 || ^waddr_in === 1'bx) begin
        for (row = 0; row < DEPTH; row = row + 1) begin
          mem[row] <= {WIDTH{1'bx}};
        end
      end else begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end
  end

endmodule
