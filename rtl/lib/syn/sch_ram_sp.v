// Single-port RAM wrapper for synthesis, with the ports and timing of the simulation wrapper. An array of
// up to 4,096 bits stays in flops. A larger one is tiled from fakeram7 macros: 256-bit columns side by side,
// and stacks of 64 or 256 rows chosen by the high address bits, with the read stack registered for the
// output select. We take the macro's rd_out to change only on a read (ce_in high, we_in low), which is the
// hold the simulation wrapper gives.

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

  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (WIDTH * DEPTH) > FLOP_MAX_BITS;
  localparam MACRO_W = 256;
  localparam MACRO_ROWS = (DEPTH <= 64) ? 64 : 256;
  localparam MACRO_ADDR_W = $clog2(MACRO_ROWS);
  localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam STACKS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam STACK_W = (STACKS > 1) ? $clog2(STACKS) : 1;
  localparam PAD_W = COLUMNS * MACRO_W;

  input clk;
  input en;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  generate
    if (!USE_MACRO) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;
    end else begin : g_macro
      wire [MACRO_ADDR_W-1:0] row;
      wire [STACK_W-1:0] stack;
      wire [PAD_W-1:0] wdata_pad;
      wire [STACKS*PAD_W-1:0] stack_rdata;

      // Row and stack from the address
      if (ADDR_W > MACRO_ADDR_W) begin : g_stacked
        assign row   = addr[MACRO_ADDR_W-1:0];
        assign stack = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_exact
        assign row   = addr;
        assign stack = {STACK_W{1'b0}};
      end else begin : g_short
        assign row   = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign stack = {STACK_W{1'b0}};
      end

      // Data padded to whole columns
      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_full
        assign wdata_pad = wdata;
      end

      genvar s, c;
      for (s = 0; s < STACKS; s = s + 1) begin : g_stack
        wire select = en && (stack == s);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          if (MACRO_ROWS == 64) begin : g_64
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(row),
                .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
                .rd_out (stack_rdata[s*PAD_W+c*MACRO_W+:MACRO_W])
            );
          end else begin : g_256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(row),
                .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
                .rd_out (stack_rdata[s*PAD_W+c*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Output select by the stack of the last read
      if (STACKS > 1) begin : g_mux
        reg  [STACK_W-1:0] stack_q;
        wire [  PAD_W-1:0] selected = stack_rdata[stack_q*PAD_W+:PAD_W];

        always @(posedge clk) begin
          if (en && !we) begin
            stack_q <= stack;
          end
        end

        assign rdata = selected[WIDTH-1:0];
      end else begin : g_direct
        assign rdata = stack_rdata[WIDTH-1:0];
      end
    end
  endgenerate

endmodule
