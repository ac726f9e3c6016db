// SECDED decoder for one snoop filter entry stored as {parity, checks, entry}

module sch_sf_dec (
    code,
    entry,
    single_error,
    double_error
);
  parameter ENTRY_W = 71;

  function integer entry_check_bits;
    input integer width;
    integer bits;
    begin
      bits = 1;
      while ((1 << bits) < width + bits + 1) begin
        bits = bits + 1;
      end
      entry_check_bits = bits;
    end
  endfunction

  localparam HAM_BITS = entry_check_bits(ENTRY_W);
  localparam HAM_W = ENTRY_W + HAM_BITS;
  localparam CODE_W = HAM_W + 1;

  input [CODE_W-1:0] code;
  output [ENTRY_W-1:0] entry;
  output single_error;
  output double_error;

  reg [CODE_W-1:0] hamming;
  integer position;
  integer data_index;
  integer check;

  // Put entry and check bits back in Hamming order
  always @(*) begin
    hamming = {CODE_W{1'b0}};
    data_index = 0;
    check = 0;
    for (position = 1; position <= HAM_W; position = position + 1) begin
      if ((position & (position - 1)) == 0) begin
        hamming[position-1] = code[ENTRY_W+check];
        check = check + 1;
      end else begin
        hamming[position-1] = code[data_index];
        data_index = data_index + 1;
      end
    end
    hamming[HAM_W] = code[CODE_W-1];
  end

  sch_secded_dec #(
      .DATA_W(ENTRY_W)
  ) u_dec (
      .code(hamming),
      .data(entry),
      .single_error(single_error),
      .double_error(double_error)
  );

endmodule
