// Lowest set bit of a vector: its index and, with DATA_W, the data of that entry.
// An empty vector gives index zero and zero data.

module sch_lowest_set (
    vector,
    found,
    index,
    data,
    pick
);
  parameter N = 8;
  parameter INDEX_W = 3;
  parameter DATA_W = 1;

  input [N-1:0] vector;
  output found;
  output reg [INDEX_W-1:0] index;
  input [N*DATA_W-1:0] data;
  output reg [DATA_W-1:0] pick;

  // One-hot of the lowest set bit, so the index and data are plain OR trees
  wire [N-1:0] lowest = vector & ~(vector - 1'b1);

  integer bit_index;
  always @(*) begin
    index = {INDEX_W{1'b0}};
    pick  = {DATA_W{1'b0}};
    for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
      if (lowest[bit_index]) begin
        index = index | bit_index[INDEX_W-1:0];
        pick  = pick | data[bit_index*DATA_W+:DATA_W];
      end
    end
  end

  assign found = |vector;

endmodule
