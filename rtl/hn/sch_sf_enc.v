// SECDED encoder for one snoop filter entry, with the check bits stored above the entry

module sch_sf_enc (
    entry,
    code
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

  input [ENTRY_W-1:0] entry;
  output [CODE_W-1:0] code;

  wire [CODE_W-1:0] hamming;
  reg [HAM_BITS-1:0] checks;
  integer check;

  sch_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_enc (
      .data(entry),
      .code(hamming)
  );

  // Gather the check bits from their power-of-two positions
  always @(*) begin
    for (check = 0; check < HAM_BITS; check = check + 1) begin
      checks[check] = hamming[(1<<check)-1];
    end
  end

  assign code = {hamming[HAM_W], checks, entry};

endmodule
