// One-read one-write RAM wrapper for synthesis, with the ports and timing of the simulation wrapper. An
// array of up to 4,096 bits stays in flops. A larger one is tiled from fakeregfile macros: 64-bit columns
// side by side, and stacks of 64 or 128 rows chosen by the high address bits. We take the macro to return
// the old row when one address is read and written in the same cycle, as the simulation wrapper does, and
// to change rdata_out only on a read.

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

  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (WIDTH * DEPTH) > FLOP_MAX_BITS;
  localparam MACRO_W = 64;
  localparam MACRO_ROWS = (DEPTH <= 64) ? 64 : 128;
  localparam MACRO_ADDR_W = $clog2(MACRO_ROWS);
  localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam STACKS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam STACK_W = (STACKS > 1) ? $clog2(STACKS) : 1;
  localparam PAD_W = COLUMNS * MACRO_W;

  input clk;
  input re;
  input [ADDR_W-1:0] raddr;
  output [WIDTH-1:0] rdata;
  input we;
  input [ADDR_W-1:0] waddr;
  input [WIDTH-1:0] wdata;

  generate
    if (!USE_MACRO) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (re) begin
          rdata_q <= mem[raddr];
        end
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      assign rdata = rdata_q;
    end else begin : g_macro
      wire [MACRO_ADDR_W-1:0] read_row;
      wire [MACRO_ADDR_W-1:0] write_row;
      wire [STACK_W-1:0] read_stack;
      wire [STACK_W-1:0] write_stack;
      wire [PAD_W-1:0] wdata_pad;
      wire [STACKS*PAD_W-1:0] stack_rdata;

      // Rows and stacks from the addresses
      if (ADDR_W > MACRO_ADDR_W) begin : g_stacked
        assign read_row    = raddr[MACRO_ADDR_W-1:0];
        assign write_row   = waddr[MACRO_ADDR_W-1:0];
        assign read_stack  = raddr[ADDR_W-1:MACRO_ADDR_W];
        assign write_stack = waddr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_exact
        assign read_row    = raddr;
        assign write_row   = waddr;
        assign read_stack  = {STACK_W{1'b0}};
        assign write_stack = {STACK_W{1'b0}};
      end else begin : g_short
        assign read_row    = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
        assign write_row   = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};
        assign read_stack  = {STACK_W{1'b0}};
        assign write_stack = {STACK_W{1'b0}};
      end

      // Data padded to whole columns
      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_full
        assign wdata_pad = wdata;
      end

      genvar s, c;
      for (s = 0; s < STACKS; s = s + 1) begin : g_stack
        wire read_select = re && (read_stack == s);
        wire write_select = we && (write_stack == s);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          if (MACRO_ROWS == 64) begin : g_64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .raddr_in (read_row),
                .rdata_out(stack_rdata[s*PAD_W+c*MACRO_W+:MACRO_W]),
                .wen_in   (write_select),
                .waddr_in (write_row),
                .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}})
            );
          end else begin : g_128
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .raddr_in (read_row),
                .rdata_out(stack_rdata[s*PAD_W+c*MACRO_W+:MACRO_W]),
                .wen_in   (write_select),
                .waddr_in (write_row),
                .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}})
            );
          end
        end
      end

      // Output select by the stack of the last read
      if (STACKS > 1) begin : g_mux
        reg  [STACK_W-1:0] stack_q;
        wire [  PAD_W-1:0] selected = stack_rdata[stack_q*PAD_W+:PAD_W];

        always @(posedge clk) begin
          if (re) begin
            stack_q <= read_stack;
          end
        end

        assign rdata = selected[WIDTH-1:0];
      end else begin : g_direct
        assign rdata = stack_rdata[WIDTH-1:0];
      end
    end
  endgenerate

endmodule
