// Reset synchronizer, asynchronous assert and two-flop synchronous release

module sch_rst_sync (
    clk,
    rst_n_in,
    rst_n_out
);
  input clk;
  input rst_n_in;
  output rst_n_out;

  // The synchronizer output is the asynchronous reset of the core, by design
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] stages;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stages <= 2'b00;
    end else begin
      stages <= {stages[0], 1'b1};
    end
  end

  assign rst_n_out = stages[1];

endmodule
