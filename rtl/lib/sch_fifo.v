// Flop FIFO with first-word fall-through

module sch_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    pop_data,
    empty,
    full,
    count
);
  parameter WIDTH = 8;
  parameter DEPTH = 4;
  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);

  input clk;
  input rst_n;
  input push;
  input [WIDTH-1:0] push_data;
  input pop;
  output [WIDTH-1:0] pop_data;
  output empty;
  output full;
  output reg [CNT_W-1:0] count;

  reg [WIDTH-1:0] slots[0:DEPTH-1];
  reg [PTR_W-1:0] head;
  reg [PTR_W-1:0] tail;

  wire do_push = push && !full;
  wire do_pop = pop && !empty;

  assign empty = (count == {CNT_W{1'b0}});
  assign full = (count == DEPTH[CNT_W-1:0]);
  assign pop_data = slots[head];

  // Pointers wrap at DEPTH, which need not be a power of two
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= {PTR_W{1'b0}};
      tail  <= {PTR_W{1'b0}};
      count <= {CNT_W{1'b0}};
    end else begin
      if (do_push) begin
        tail <= (tail == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : tail + 1'b1;
      end
      if (do_pop) begin
        head <= (head == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : head + 1'b1;
      end
      if (do_push && !do_pop) begin
        count <= count + 1'b1;
      end else if (do_pop && !do_push) begin
        count <= count - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (do_push) begin
      slots[tail] <= push_data;
    end
  end

endmodule
