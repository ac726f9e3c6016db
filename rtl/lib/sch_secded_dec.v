// SECDED decoder matching sch_secded_enc: corrects one bit, flags two

module sch_secded_dec (
    code,
    data,
    single_error,
    double_error
);
  parameter DATA_W = 64;

  function integer check_bits;
    input integer width;
    integer bits;
    begin
      bits = 1;
      while ((1 << bits) < width + bits + 1) begin
        bits = bits + 1;
      end
      check_bits = bits;
    end
  endfunction

  localparam HAM_BITS = check_bits(DATA_W);
  localparam HAM_W = DATA_W + HAM_BITS;
  localparam CODE_W = HAM_W + 1;

  input [CODE_W-1:0] code;
  output reg [DATA_W-1:0] data;
  output reg single_error;
  output reg double_error;

  integer position;
  integer data_index;
  integer check;
  reg [HAM_BITS-1:0] syndrome;
  reg parity_error;
  reg [HAM_W-1:0] fixed;

  always @(*) begin
    // Syndrome over the Hamming part, parity over the whole word
    for (check = 0; check < HAM_BITS; check = check + 1) begin
      syndrome[check] = 1'b0;
      for (position = 1; position <= HAM_W; position = position + 1) begin
        if ((position & (1 << check)) != 0) begin
          syndrome[check] = syndrome[check] ^ code[position-1];
        end
      end
    end
    parity_error = ^code;

    // A non-zero syndrome with even parity is two flipped bits
    single_error = parity_error;
    double_error = !parity_error && (syndrome != {HAM_BITS{1'b0}});

    fixed = code[HAM_W-1:0];
    for (position = 1; position <= HAM_W; position = position + 1) begin
      if (parity_error && (syndrome == position[HAM_BITS-1:0])) begin
        fixed[position-1] = !fixed[position-1];
      end
    end

    data = {DATA_W{1'b0}};
    data_index = 0;
    for (position = 1; position <= HAM_W; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        data[data_index] = fixed[position-1];
        data_index = data_index + 1;
      end
    end
  end

endmodule
