// SECDED encoder: Hamming code over positions 1..N plus an overall parity bit on top
// Codeword bit i-1 holds Hamming position i; check bits sit at the powers of two.

module sch_secded_enc (
    data,
    code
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

  input [DATA_W-1:0] data;
  output reg [CODE_W-1:0] code;

  integer position;
  integer data_index;
  integer check;
  reg [HAM_W-1:0] spread;
  reg parity;

  always @(*) begin
    // Place data bits at the non-power-of-two positions
    spread = {HAM_W{1'b0}};
    data_index = 0;
    for (position = 1; position <= HAM_W; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        spread[position-1] = data[data_index];
        data_index = data_index + 1;
      end
    end

    // Check bits
    for (check = 0; check < HAM_BITS; check = check + 1) begin
      parity = 1'b0;
      for (position = 1; position <= HAM_W; position = position + 1) begin
        if ((position & (1 << check)) != 0) begin
          parity = parity ^ spread[position-1];
        end
      end
      spread[(1<<check)-1] = parity;
    end

    code = {^spread, spread};
  end

endmodule
