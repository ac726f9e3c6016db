// Snoop filter S4 row update: applies the pipe's entry, class and pseudo-LRU touch to the row read
// in S3, marks ways with an uncorrectable error BROKEN and encodes the row again, so every corrected
// entry is written back. A pending ECC injection flips bits of the written way's code word only.

module sch_sf_update (
    entries_in,
    plru_in,
    double_in,
    way,
    entry,
    scrub,
    touch,
    inject,
    inject_double,
    inject_bit_a,
    inject_bit_b,
    broken,
    entries_out,
    plru_out,
    row_code,
    inject_single_way,
    inject_double_way
);
  `include "sch_params.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"
  parameter TAG_W = 35;

  function integer entry_check_bits;
    input integer data_bits;
    integer bits;
    begin
      bits = 1;
      while ((1 << bits) < data_bits + bits + 1) begin
        bits = bits + 1;
      end
      entry_check_bits = bits;
    end
  endfunction

  localparam ENTRY_W = SF_TAG_LSB + TAG_W;
  localparam CODE_W = ENTRY_W + entry_check_bits(ENTRY_W) + 1;
  localparam ENTRIES_W = SF_WAYS * ENTRY_W;
  localparam ROW_BITS = SF_WAYS * CODE_W + PLRU_W;

  input [ENTRIES_W-1:0] entries_in;
  input [PLRU_W-1:0] plru_in;
  input [SF_WAYS-1:0] double_in;
  input [WAY_W-1:0] way;
  input [ENTRY_W-1:0] entry;
  input scrub;
  input touch;
  input inject;
  input inject_double;
  input [ECC_BIT_INDEX_W-1:0] inject_bit_a;
  input [ECC_BIT_INDEX_W-1:0] inject_bit_b;
  output reg [SF_WAYS-1:0] broken;
  output reg [ENTRIES_W-1:0] entries_out;
  output reg [PLRU_W-1:0] plru_out;
  output [ROW_BITS-1:0] row_code;
  output [SF_WAYS-1:0] inject_single_way;
  output [SF_WAYS-1:0] inject_double_way;

  reg [1:0] count[0:AGENTS-1];
  reg [2:0] sum;
  reg [SF_CLASS_W-1:0] sharer_class;
  reg [ENTRY_W-1:0] new_entry;
  reg [ENTRY_W-1:0] current;
  reg [SF_WAYS-1:0] written;
  reg [CODE_W-1:0] flip;
  integer agent;
  integer width;
  integer way_index;
  integer level;
  integer position;

  // Sharer class, a popcount that saturates at three
  always @(*) begin
    for (agent = 0; agent < AGENTS; agent = agent + 1) begin
      count[agent] = {1'b0, entry[SF_SHARERS_LSB+agent]};
    end
    for (width = AGENTS / 2; width >= 1; width = width / 2) begin
      for (agent = 0; agent < width; agent = agent + 1) begin
        sum = {1'b0, count[2*agent]} + {1'b0, count[2*agent+1]};
        count[agent] = sum[2] ? 2'd3 : sum[1:0];
      end
    end
    case (count[0])
      2'd0, 2'd1: sharer_class = SF_CLASS_ONE;
      2'd2: sharer_class = SF_CLASS_TWO;
      default: sharer_class = SF_CLASS_MANY;
    endcase
    new_entry = entry;
    new_entry[SF_CLASS_LSB+:SF_CLASS_W] = sharer_class;
  end

  // Entries
  always @(*) begin
    for (way_index = 0; way_index < SF_WAYS; way_index = way_index + 1) begin
      current = entries_in[way_index*ENTRY_W+:ENTRY_W];
      broken[way_index] = double_in[way_index] || current[SF_STATE_LSB+:SF_STATE_W] == SF_BROKEN;
      written[way_index] = !scrub && way == way_index[WAY_W-1:0];
      if (written[way_index]) begin
        current = new_entry;
      end
      if (broken[way_index]) begin
        current[SF_STATE_LSB+:SF_STATE_W] = SF_BROKEN;
      end
      entries_out[way_index*ENTRY_W+:ENTRY_W] = current;
    end
  end

  // Pseudo-LRU points away from the touched way
  always @(*) begin
    plru_out = plru_in;
    for (level = 0; level < WAY_W; level = level + 1) begin
      if (touch) begin
        plru_out[(1<<level)-1+({{(32-WAY_W) {1'b0}}, way}>>(WAY_W-level))] = !way[WAY_W-1-level];
      end
    end
  end

  // Injection mask; an index past the code word flips nothing
  always @(*) begin
    for (position = 0; position < CODE_W; position = position + 1) begin
      flip[position] = (inject_bit_a == position[ECC_BIT_INDEX_W-1:0]) ^
          (inject_double && inject_bit_b == position[ECC_BIT_INDEX_W-1:0]);
    end
  end

  // Readers that take this row before it reaches the RAM see the injected error in these flags
  wire bit_a_in = {{(32 - ECC_BIT_INDEX_W) {1'b0}}, inject_bit_a} < CODE_W;
  wire bit_b_in = inject_double && {{(32 - ECC_BIT_INDEX_W) {1'b0}}, inject_bit_b} < CODE_W;
  wire [SF_WAYS-1:0] way_onehot = {{(SF_WAYS - 1) {1'b0}}, 1'b1} << way;
  assign inject_single_way = (inject && (bit_a_in ^ bit_b_in)) ? way_onehot : {SF_WAYS{1'b0}};
  assign inject_double_way = (inject && bit_a_in && bit_b_in && inject_bit_a != inject_bit_b) ?
      way_onehot : {SF_WAYS{1'b0}};

  // Encode
  genvar g;
  generate
    for (g = 0; g < SF_WAYS; g = g + 1) begin : g_enc
      localparam [WAY_W-1:0] WAY = g;
      wire [CODE_W-1:0] code;
      sch_sf_enc #(
          .ENTRY_W(ENTRY_W)
      ) u_enc (
          .entry(entries_out[g*ENTRY_W+:ENTRY_W]),
          .code (code)
      );
      assign row_code[g*CODE_W+:CODE_W] = (inject && way == WAY) ? code ^ flip : code;
    end
  endgenerate
  assign row_code[SF_WAYS*CODE_W+:PLRU_W] = plru_out;

endmodule
