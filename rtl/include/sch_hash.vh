// Published slice hash: XOR fold of the line address in 4-bit groups

function [SLICE_W-1:0] slice_of_line;
  input [LINE_ADDR_W-1:0] line_addr;
  reg [47:0] padded;
  integer group;
  begin
    padded = {{(48 - LINE_ADDR_W) {1'b0}}, line_addr};
    slice_of_line = {SLICE_W{1'b0}};
    for (group = 0; group < 12; group = group + 1) begin
      slice_of_line = slice_of_line ^ padded[group*4+:4];
    end
  end
endfunction
