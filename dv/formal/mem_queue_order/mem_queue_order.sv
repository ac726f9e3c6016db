// Memory master class queue: entries leave in the order they came, push A ahead of push B
module mem_queue_order #(
    parameter int WIDTH = 3,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push_a,
    input logic [WIDTH-1:0] push_a_data,
    input logic push_b,
    input logic [WIDTH-1:0] push_b_data,
    input logic pop
);
  logic [WIDTH-1:0] head;
  logic empty;

  sch_mem_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .push_a(push_a),
      .push_a_data(push_a_data),
      .push_b(push_b),
      .push_b_data(push_b_data),
      .pop(pop),
      .head(head),
      .empty(empty)
  );

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Reference: a shift register, oldest entry at index 0
  logic [WIDTH-1:0] model[DEPTH];
  logic [$clog2(DEPTH+1)-1:0] count;
  logic popped;
  logic [$clog2(DEPTH+1)-1:0] kept;
  assign popped = pop && (count != 0);
  assign kept = count - popped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (popped && i + 1 < DEPTH) model[i] <= model[i+1];
        if (push_a && i == kept) model[i] <= push_a_data;
        if (push_b && i == kept + push_a) model[i] <= push_b_data;
      end
      count <= kept + push_a + push_b;
    end
  end

  // The users hold a slot for every queued entry, so a queue never overflows
  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n) assume (kept + push_a + push_b <= DEPTH);
  end

  always_comb begin
    if (rst_n) begin
      assert (empty == (count == 0));
      assert (empty || head == model[0]);
    end
  end
endmodule
