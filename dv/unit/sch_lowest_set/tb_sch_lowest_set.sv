// Lowest-set-bit cell testbench: three shapes of the cell against a model, every vector of the
// small one and random and corner vectors of the others

module tb_sch_lowest_set;

  // Shapes: 8 entries of 5-bit data, 64 trackers by index only, 16 ways of 37-bit entries
  localparam int SMALL_N = 8;
  localparam int SMALL_INDEX_W = 3;
  localparam int SMALL_DATA_W = 5;
  localparam int WIDE_N = 64;
  localparam int WIDE_INDEX_W = 6;
  localparam int WAYS_N = 16;
  localparam int WAYS_INDEX_W = 4;
  localparam int WAYS_DATA_W = 37;
  localparam int RANDOM_VECTORS = 20000;

  string test_name;
  int checks = 0;
  bit failed = 1'b0;

  logic [SMALL_N-1:0] small_vector;
  logic [SMALL_N*SMALL_DATA_W-1:0] small_data;
  wire small_found;
  wire [SMALL_INDEX_W-1:0] small_index;
  wire [SMALL_DATA_W-1:0] small_pick;

  logic [WIDE_N-1:0] wide_vector;
  wire wide_found;
  wire [WIDE_INDEX_W-1:0] wide_index;
  wire wide_pick;

  logic [WAYS_N-1:0] ways_vector;
  logic [WAYS_N*WAYS_DATA_W-1:0] ways_data;
  wire ways_found;
  wire [WAYS_INDEX_W-1:0] ways_index;
  wire [WAYS_DATA_W-1:0] ways_pick;

  sch_lowest_set #(
      .N(SMALL_N),
      .INDEX_W(SMALL_INDEX_W),
      .DATA_W(SMALL_DATA_W)
  ) u_small (
      .vector(small_vector),
      .found(small_found),
      .index(small_index),
      .data(small_data),
      .pick(small_pick)
  );

  sch_lowest_set #(
      .N(WIDE_N),
      .INDEX_W(WIDE_INDEX_W)
  ) u_wide (
      .vector(wide_vector),
      .found(wide_found),
      .index(wide_index),
      .data({WIDE_N{1'b0}}),
      .pick(wide_pick)
  );

  sch_lowest_set #(
      .N(WAYS_N),
      .INDEX_W(WAYS_INDEX_W),
      .DATA_W(WAYS_DATA_W)
  ) u_ways (
      .vector(ways_vector),
      .found(ways_found),
      .index(ways_index),
      .data(ways_data),
      .pick(ways_pick)
  );

  task automatic fail(input string reason);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED %s: %s", test_name, reason);
      $fatal(1, "test failed");
    end
  endtask

  // Model: the first set bit from index zero up, or none
  function automatic int lowest(input logic [WIDE_N-1:0] vector, input int n);
    for (int i = 0; i < n; i++) begin
      if (vector[i]) return i;
    end
    return -1;
  endfunction

  task automatic check_small();
    int expect_index;
    logic [SMALL_DATA_W-1:0] expect_pick;
    #1;
    expect_index = lowest(WIDE_N'(small_vector), SMALL_N);
    expect_pick = (expect_index < 0) ? '0 : small_data[expect_index*SMALL_DATA_W+:SMALL_DATA_W];
    if (small_found != (expect_index >= 0) || small_index != SMALL_INDEX_W'((expect_index < 0) ? 0 : expect_index) ||
        small_pick != expect_pick) begin
      fail($sformatf("8 entries: vector %b gave found %0b index %0d data %h, expected index %0d data %h",
                     small_vector, small_found, small_index, small_pick, expect_index, expect_pick));
    end
    checks++;
  endtask

  task automatic check_wide();
    int expect_index;
    #1;
    expect_index = lowest(wide_vector, WIDE_N);
    if (wide_found != (expect_index >= 0) || wide_index != WIDE_INDEX_W'((expect_index < 0) ? 0 : expect_index) ||
        wide_pick != 1'b0) begin
      fail($sformatf("64 entries: vector %h gave found %0b index %0d, expected index %0d", wide_vector,
                     wide_found, wide_index, expect_index));
    end
    checks++;
  endtask

  task automatic check_ways();
    int expect_index;
    logic [WAYS_DATA_W-1:0] expect_pick;
    #1;
    expect_index = lowest(WIDE_N'(ways_vector), WAYS_N);
    expect_pick = (expect_index < 0) ? '0 : ways_data[expect_index*WAYS_DATA_W+:WAYS_DATA_W];
    if (ways_found != (expect_index >= 0) || ways_index != WAYS_INDEX_W'((expect_index < 0) ? 0 : expect_index) ||
        ways_pick != expect_pick) begin
      fail($sformatf("16 ways: vector %b gave found %0b index %0d data %h, expected index %0d data %h",
                     ways_vector, ways_found, ways_index, ways_pick, expect_index, expect_pick));
    end
    checks++;
  endtask

  // Random vectors with a few bits set are the interesting ones
  function automatic logic [WIDE_N-1:0] sparse_vector(input int n);
    logic [WIDE_N-1:0] vector = '0;
    int bits = $urandom_range(0, 4);
    for (int i = 0; i < bits; i++) vector[$urandom_range(0, n - 1)] = 1'b1;
    if ($urandom_range(0, 3) == 0) vector = {$urandom, $urandom};
    return vector;
  endfunction

  function automatic logic [WAYS_N*WAYS_DATA_W-1:0] random_ways_data();
    logic [WAYS_N*WAYS_DATA_W-1:0] data;
    for (int i = 0; i < WAYS_N * WAYS_DATA_W; i += 32) data[i+:32] = $urandom;
    return data;
  endfunction

  initial begin
    string test_kind;
    if (!$value$plusargs("test=%s", test_kind)) test_kind = "lowest_set";
    if (!$value$plusargs("name=%s", test_name)) test_name = test_kind;
    small_vector = '0;
    small_data = '0;
    wide_vector = '0;
    ways_vector = '0;
    ways_data = '0;

    // Every vector of the small shape, each with new data
    for (int v = 0; v < (1 << SMALL_N); v++) begin
      small_vector = SMALL_N'(v);
      small_data = {$urandom, $urandom};
      check_small();
    end

    // Corners: empty, full, each single bit and the top bit under every lower one
    for (int i = -1; i < WIDE_N; i++) begin
      wide_vector = (i < 0) ? '0 : (64'd1 << i);
      check_wide();
      wide_vector = (i < 0) ? '1 : ({WIDE_N{1'b1}} << i);
      check_wide();
    end
    for (int i = -1; i < WAYS_N; i++) begin
      ways_data = random_ways_data();
      ways_vector = (i < 0) ? '0 : (16'd1 << i);
      check_ways();
      ways_vector = (i < 0) ? '1 : ({WAYS_N{1'b1}} << i);
      check_ways();
    end

    for (int r = 0; r < RANDOM_VECTORS; r++) begin
      wide_vector = sparse_vector(WIDE_N);
      check_wide();
      ways_vector = WAYS_N'(sparse_vector(WAYS_N));
      ways_data = random_ways_data();
      check_ways();
    end

    if (checks != (1 << SMALL_N) + 2 * (WIDE_N + 1) + 2 * (WAYS_N + 1) + 2 * RANDOM_VECTORS) begin
      fail($sformatf("%0d checks made", checks));
    end
    $display("%s: %0d vectors checked", test_name, checks);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
