// Victim-write queue with a line CAM
//
// Idle-line victims wait here for the trackers' memory write port, and an entry leaves only when
// the memory master takes it. Until then the memory master orders no read against it, so every
// slot compares its line with the pipe's S3 line and a hit goes to S4 as a register. The pointers
// carry a wrap bit so the trackers can wait for a given slot to drain.

module sch_trk_vwr (
    clk,
    rst_n,
    push,
    push_line,
    push_buf,
    pop,
    head_line,
    head_buf,
    empty,
    full,
    head_ptr,
    tail_ptr,
    probe_line_s3,
    probe_hit_s4
);
  `include "sch_params.vh"

  parameter DEPTH = 64;
  localparam PTR_W = $clog2(DEPTH);

  input clk;
  input rst_n;
  input push;
  input [LINE_ADDR_W-1:0] push_line;
  input [DBUF_W-1:0] push_buf;
  input pop;
  output [LINE_ADDR_W-1:0] head_line;
  output [DBUF_W-1:0] head_buf;
  output empty;
  output full;
  output reg [PTR_W:0] head_ptr;
  output reg [PTR_W:0] tail_ptr;
  input [LINE_ADDR_W-1:0] probe_line_s3;
  output reg probe_hit_s4;

  reg [LINE_ADDR_W-1:0] slot_line[0:DEPTH-1];
  reg [DBUF_W-1:0] slot_buf[0:DEPTH-1];
  reg [DEPTH-1:0] slot_valid;

  wire [PTR_W-1:0] head = head_ptr[PTR_W-1:0];
  wire [PTR_W-1:0] tail = tail_ptr[PTR_W-1:0];

  assign empty = head_ptr == tail_ptr;
  assign full = (head == tail) && (head_ptr[PTR_W] != tail_ptr[PTR_W]);
  assign head_line = slot_line[head];
  assign head_buf = slot_buf[head];

  wire do_push = push && !full;
  wire do_pop = pop && !empty;

  // Pointers and valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ptr   <= {(PTR_W + 1) {1'b0}};
      tail_ptr   <= {(PTR_W + 1) {1'b0}};
      slot_valid <= {DEPTH{1'b0}};
    end else begin
      if (do_push) begin
        tail_ptr <= tail_ptr + 1'b1;
      end
      if (do_pop) begin
        head_ptr <= head_ptr + 1'b1;
      end
      slot_valid <= (slot_valid & ~({{(DEPTH - 1) {1'b0}}, do_pop} << head)) |
          ({{(DEPTH - 1) {1'b0}}, do_push} << tail);
    end
  end

  always @(posedge clk) begin
    if (do_push) begin
      slot_line[tail] <= push_line;
      slot_buf[tail]  <= push_buf;
    end
  end

  // Line CAM
  // A slot popped in the probe cycle still counts. The read then waits a little longer.
  wire [DEPTH-1:0] slot_hit_s3;
  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_cam
      assign slot_hit_s3[g] = slot_valid[g] && (slot_line[g] == probe_line_s3);
    end
  endgenerate

  wire push_hit_s3 = push && (push_line == probe_line_s3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_hit_s4 <= 1'b0;
    end else begin
      probe_hit_s4 <= (|slot_hit_s3) || push_hit_s3;
    end
  end

endmodule
