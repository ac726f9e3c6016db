// Synthesis RAM wrapper on the macro models against a plain array, under random traffic
`timescale 1ns / 1ps

module tb_ram_models;
  parameter DUAL = 1;
  parameter WIDTH = 256;
  parameter DEPTH = 128;
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg clk = 1'b0;
  always #1.25 clk = !clk;

  reg read;
  reg write;
  reg [ADDR_W-1:0] read_addr;
  reg [ADDR_W-1:0] write_addr;
  reg [WIDTH-1:0] write_data;
  wire [WIDTH-1:0] read_data;

  generate
    if (DUAL) begin : g_1r1w
      sch_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk(clk),
          .re(read),
          .raddr(read_addr),
          .rdata(read_data),
          .we(write),
          .waddr(write_addr),
          .wdata(write_data)
      );
    end else begin : g_sp
      sch_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk(clk),
          .en(read || write),
          .we(write),
          .addr(write ? write_addr : read_addr),
          .wdata(write_data),
          .rdata(read_data)
      );
    end
  endgenerate

  // Expected contents and read data
  logic [WIDTH-1:0] expected[DEPTH];
  logic [WIDTH-1:0] expected_read;
  bit written[DEPTH];
  bit read_known = 1'b0;
  int cycles;
  int reads = 0;
  int collisions = 0;
  int failures = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) word[bit_index+:32] = $urandom;
    return word;
  endfunction

  always @(posedge clk) begin
    if (read && (!DUAL ? !write : 1'b1)) begin
      read_known <= written[read_addr];
      expected_read <= expected[read_addr];
      reads <= reads + 1;
      if (DUAL && write && read_addr == write_addr) collisions <= collisions + 1;
    end
    if (write) begin
      expected[write_addr] <= write_data;
      written[write_addr] <= 1'b1;
    end
  end

  // Read data holds between reads, so it is compared in every cycle once it is known
  always @(negedge clk) begin
    if (read_known && read_data !== expected_read) begin
      failures++;
      if (failures <= 10) $error("read data %h, expected %h", read_data, expected_read);
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    read = 1'b0;
    write = 1'b0;
    read_addr = '0;
    write_addr = '0;
    write_data = '0;

    // Fill every row once, then mixed traffic with the read often on the written row
    for (int row = 0; row < DEPTH; row++) begin
      @(posedge clk);
      #0.5;
      write = 1'b1;
      write_addr = ADDR_W'(row);
      write_data = random_word();
    end
    repeat (cycles) begin
      @(posedge clk);
      #0.5;
      write = ($urandom % 3) == 0;
      read = ($urandom % 2) == 0;
      write_addr = ADDR_W'($urandom % DEPTH);
      read_addr = (($urandom % 4) == 0) ? write_addr : ADDR_W'($urandom % DEPTH);
      write_data = random_word();
    end
    @(posedge clk);
    #0.5;
    read = 1'b0;
    write = 1'b0;
    repeat (2) @(negedge clk);

    if (DUAL)
      $display("ram_models: 1r1w %0d x %0d, %0d reads, %0d on the row being written, %0d mismatches", DEPTH,
               WIDTH, reads, collisions, failures);
    else $display("ram_models: sp %0d x %0d, %0d reads, %0d mismatches", DEPTH, WIDTH, reads, failures);
    if (failures == 0 && reads > cycles / 4) $display("ram_models: PASS");
    else $error("ram_models: FAIL");
    $finish;
  end

endmodule
