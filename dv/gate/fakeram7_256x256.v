// Model of the fakeram7_256x256 macro, for gate-level simulation

module fakeram7_256x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input clk;
  input ce_in;
  input we_in;
  input [7:0] addr_in;
  input [255:0] wd_in;
  output [255:0] rd_out;

  sch_fakeram7_model #(
      .WIDTH(256),
      .DEPTH(256)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule
