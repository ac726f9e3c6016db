// Flop queue with two pushes and one pop per cycle, first-word fall-through

module sch_mem_queue (
    clk,
    rst_n,
    push_a,
    push_a_data,
    push_b,
    push_b_data,
    pop,
    head,
    empty
);
  parameter WIDTH = 8;
  parameter DEPTH = 32;
  localparam PTR_W = $clog2(DEPTH);

  input clk;
  input rst_n;
  input push_a;
  input [WIDTH-1:0] push_a_data;
  input push_b;
  input [WIDTH-1:0] push_b_data;
  input pop;
  output [WIDTH-1:0] head;
  output empty;

  reg [WIDTH-1:0] entries[0:DEPTH-1];
  reg [PTR_W-1:0] read_ptr;
  reg [PTR_W-1:0] write_ptr;
  reg [PTR_W:0] count;

  // Push A lands first when both push in one cycle
  wire [PTR_W-1:0] write_ptr_b = push_a ? write_ptr + 1'b1 : write_ptr;
  wire do_pop = pop && (count != {(PTR_W + 1) {1'b0}});

  assign head  = entries[read_ptr];
  assign empty = (count == {(PTR_W + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr <= {PTR_W{1'b0}};
      write_ptr <= {PTR_W{1'b0}};
      count <= {(PTR_W + 1) {1'b0}};
    end else begin
      write_ptr <= write_ptr + {{(PTR_W - 1) {1'b0}}, push_a} + {{(PTR_W - 1) {1'b0}}, push_b};
      read_ptr <= read_ptr + {{(PTR_W - 1) {1'b0}}, do_pop};
      count <= count + {{PTR_W{1'b0}}, push_a} + {{PTR_W{1'b0}}, push_b} - {{PTR_W{1'b0}}, do_pop};
    end
  end

  always @(posedge clk) begin
    if (push_a) begin
      entries[write_ptr] <= push_a_data;
    end
    if (push_b) begin
      entries[write_ptr_b] <= push_b_data;
    end
  end

endmodule
