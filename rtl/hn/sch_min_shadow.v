// Shadow directory of the mirror receiver: SF_SETS sets by 16 ways in one RAM with a read and a
// write port, one set per row, SECDED per entry. An entry holds the tag, the owner and a valid bit.
// A row is read in one cycle and corrected in the next, and the engine writes whole rows. An entry
// with an uncorrectable error reads as empty and marks its set lost, and the engine writes every
// entry of that set with the lost bit until the next clear walk. The walk runs after reset and
// again when asked, one set per cycle. Each row also keeps one owned bit per way under a SECDED
// code of its own, so that a lost way can still be told owned or not. When that code is
// uncorrectable too, every lost way of the row is taken as not owned, so Handover waits.

module sch_min_shadow (
    clk,
    rst_n,
    shd_init_done,
    shd_walking,
    eng_shd_walk_start,
    eng_shd_rd_valid,
    eng_shd_rd_set,
    shd_eng_entries,
    shd_eng_lost,
    shd_eng_err_single,
    shd_eng_err_double,
    shd_eng_lost_owned,
    shd_eng_owned_err,
    shd_eng_err_way,
    shd_eng_err_several,
    shd_eng_err_tag,
    eng_shd_wr_valid,
    eng_shd_wr_set,
    eng_shd_wr_entries
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_min.vh"
  parameter SF_SETS = 2048;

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

  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = LINE_ADDR_W - SET_W;
  localparam ENTRY_W = SHD_TAG_LSB + TAG_W;
  localparam CODE_W = ENTRY_W + entry_check_bits(ENTRY_W) + 1;
  localparam ROW_BITS = SF_WAYS * CODE_W;
  localparam OWNED_CHECK_W = entry_check_bits(SF_WAYS);
  localparam OWNED_HAM_W = SF_WAYS + OWNED_CHECK_W;
  localparam OWNED_CODE_W = OWNED_HAM_W + 1;
  localparam OWNED_CHECK_LSB = ROW_BITS;
  localparam OWNED_LSB = OWNED_CHECK_LSB + OWNED_CHECK_W;
  localparam OWNED_PARITY_BIT = OWNED_LSB + SF_WAYS;
  localparam RAM_W = OWNED_PARITY_BIT + 1;
  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  input clk;
  input rst_n;
  output reg shd_init_done;
  output reg shd_walking;
  input eng_shd_walk_start;
  input eng_shd_rd_valid;
  input [SET_W-1:0] eng_shd_rd_set;
  output reg [SF_WAYS*ENTRY_W-1:0] shd_eng_entries;

  // Set lost, and the ECC errors of the row read
  output reg shd_eng_lost;
  output reg shd_eng_err_single;
  output reg shd_eng_err_double;
  output reg [SF_WAYS-1:0] shd_eng_lost_owned;
  output reg shd_eng_owned_err;
  output reg [WAY_W-1:0] shd_eng_err_way;
  output reg shd_eng_err_several;
  output reg [TAG_W-1:0] shd_eng_err_tag;

  input eng_shd_wr_valid;
  input [SET_W-1:0] eng_shd_wr_set;
  input [SF_WAYS*ENTRY_W-1:0] eng_shd_wr_entries;

  genvar g;
  integer way;

  // Clear walk
  reg [SET_W-1:0] walk_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_set <= {SET_W{1'b0}};
      shd_walking <= 1'b1;
      shd_init_done <= 1'b0;
    end else if (shd_walking) begin
      walk_set <= walk_set + 1'b1;
      if (walk_set == LAST_SET) begin
        shd_walking   <= 1'b0;
        shd_init_done <= 1'b1;
      end
    end else if (eng_shd_walk_start) begin
      walk_set <= {SET_W{1'b0}};
      shd_walking <= 1'b1;
    end
  end

  // Row write from the engine
  wire [  RAM_W-1:0] write_row;
  wire [SF_WAYS-1:0] write_owned;
  generate
    for (g = 0; g < SF_WAYS; g = g + 1) begin : g_enc
      wire [ENTRY_W-1:0] next = eng_shd_wr_entries[g*ENTRY_W+:ENTRY_W];
      sch_secded_enc #(
          .DATA_W(ENTRY_W)
      ) u_enc (
          .data(next),
          .code(write_row[g*CODE_W+:CODE_W])
      );
      assign write_owned[g] = next[SHD_VALID_BIT] && next[SHD_OWNED_BIT];
    end
  endgenerate

  wire [OWNED_CODE_W-1:0] write_owned_code;
  sch_secded_enc #(
      .DATA_W(SF_WAYS)
  ) u_owned_enc (
      .data(write_owned),
      .code(write_owned_code)
  );

  // Owned code in the row: Hamming checks, then the owned bits in way order, then the overall
  // parity. Hamming position p holds data bit p - clog2(p + 1) - 1 when p is no power of two.
  generate
    for (g = 1; g <= OWNED_HAM_W; g = g + 1) begin : g_owned_write
      if ((g & (g - 1)) == 0) begin : g_check
        assign write_row[OWNED_CHECK_LSB+$clog2(g)] = write_owned_code[g-1];
      end else begin : g_data
        assign write_row[OWNED_LSB+g-$clog2(g+1)-1] = write_owned_code[g-1];
      end
    end
  endgenerate
  assign write_row[OWNED_PARITY_BIT] = write_owned_code[OWNED_HAM_W];

  // The walk writes the code of an all-zero entry, which is invalid, and no owned way
  wire [CODE_W-1:0] invalid_code;
  sch_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_invalid_enc (
      .data({ENTRY_W{1'b0}}),
      .code(invalid_code)
  );

  // The engine reads a row every cycle and writes one, so the RAM has a port for each. A read of
  // the row being written returns the old row, and the engine forwards the new one.
  wire [RAM_W-1:0] read_row;

  sch_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(SF_SETS)
  ) u_ram (
      .clk(clk),
      .re(eng_shd_rd_valid),
      .raddr(eng_shd_rd_set),
      .rdata(read_row),
      .we(shd_walking || eng_shd_wr_valid),
      .waddr(shd_walking ? walk_set : eng_shd_wr_set),
      .wdata(shd_walking ? {{OWNED_CODE_W{1'b0}}, {SF_WAYS{invalid_code}}} : write_row)
  );

  // Correct in the cycle after the read
  reg read_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s2 <= 1'b0;
    end else begin
      read_s2 <= eng_shd_rd_valid;
    end
  end

  wire [SF_WAYS*ENTRY_W-1:0] fixed_s2;
  wire [SF_WAYS-1:0] double_s2;
  wire [SF_WAYS-1:0] single_s2;
  generate
    for (g = 0; g < SF_WAYS; g = g + 1) begin : g_dec
      sch_secded_dec #(
          .DATA_W(ENTRY_W)
      ) u_dec (
          .code(read_row[g*CODE_W+:CODE_W]),
          .data(fixed_s2[g*ENTRY_W+:ENTRY_W]),
          .single_error(single_s2[g]),
          .double_error(double_s2[g])
      );
    end
  endgenerate

  // An entry with two bad bits is taken as empty, and the engine writes the row back
  reg [SF_WAYS*ENTRY_W-1:0] entries_s2;
  reg lost_s2;
  always @(*) begin
    lost_s2 = |double_s2;
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      entries_s2[way*ENTRY_W+:ENTRY_W] = double_s2[way] ? {ENTRY_W{1'b0}} :
          fixed_s2[way*ENTRY_W+:ENTRY_W];
      lost_s2 = lost_s2 || entries_s2[way*ENTRY_W+SHD_LOST_BIT];
    end
  end

  // Owned bits of the lost ways
  wire [OWNED_CODE_W-1:0] read_owned_code;
  generate
    for (g = 1; g <= OWNED_HAM_W; g = g + 1) begin : g_owned_read
      if ((g & (g - 1)) == 0) begin : g_check
        assign read_owned_code[g-1] = read_row[OWNED_CHECK_LSB+$clog2(g)];
      end else begin : g_data
        assign read_owned_code[g-1] = read_row[OWNED_LSB+g-$clog2(g+1)-1];
      end
    end
  endgenerate
  assign read_owned_code[OWNED_HAM_W] = read_row[OWNED_PARITY_BIT];

  wire [SF_WAYS-1:0] owned_s2;
  wire owned_single_s2;
  wire owned_bad_s2;
  sch_secded_dec #(
      .DATA_W(SF_WAYS)
  ) u_owned_dec (
      .code(read_owned_code),
      .data(owned_s2),
      .single_error(owned_single_s2),
      .double_error(owned_bad_s2)
  );

  // Uncorrectable owned bits count no lost way as owned. Handover may then wait for a victim that
  // never comes, but it can never retire ahead of a good owned entry.
  wire [SF_WAYS-1:0] lost_owned_s2 = double_s2 & owned_s2 & {SF_WAYS{!owned_bad_s2}};

  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  wire [SF_WAYS-1:0] entry_owned_s2;
  // verilator lint_on UNUSEDSIGNAL
  generate
    for (g = 0; g < SF_WAYS; g = g + 1) begin : g_owned
      assign entry_owned_s2[g] = fixed_s2[g*ENTRY_W+SHD_VALID_BIT] &&
          fixed_s2[g*ENTRY_W+SHD_OWNED_BIT];
    end
  endgenerate

  // Error report: the lowest way with the worst error
  wire [SF_WAYS-1:0] errors_s2 = single_s2 | double_s2;
  wire [SF_WAYS-1:0] report_s2 = (|double_s2) ? double_s2 : single_s2;
  wire [  WAY_W-1:0] report_way_s2;
  // Only the tag of the reported entry is used
  // verilator lint_off UNUSEDSIGNAL
  wire [ENTRY_W-1:0] report_entry_s2;
  // verilator lint_on UNUSEDSIGNAL
  wire [  TAG_W-1:0] report_tag_s2 = report_entry_s2[SHD_TAG_LSB+:TAG_W];

  // verilator lint_off PINCONNECTEMPTY
  sch_lowest_set #(
      .N(SF_WAYS),
      .INDEX_W(WAY_W),
      .DATA_W(ENTRY_W)
  ) u_report (
      .vector(report_s2),
      .found (),
      .index (report_way_s2),
      .data  (entries_s2),
      .pick  (report_entry_s2)
  );
  // verilator lint_on PINCONNECTEMPTY

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_eng_lost <= 1'b0;
      shd_eng_err_single <= 1'b0;
      shd_eng_err_double <= 1'b0;
      shd_eng_owned_err <= 1'b0;
    end else if (read_s2) begin
      shd_eng_lost <= lost_s2;
      shd_eng_err_single <= |single_s2;
      shd_eng_err_double <= |double_s2;
      shd_eng_owned_err <= owned_single_s2 || owned_bad_s2;
    end
  end

  always @(posedge clk) begin
    if (read_s2) begin
      shd_eng_entries <= entries_s2;
      shd_eng_lost_owned <= lost_owned_s2;
      shd_eng_err_way <= report_way_s2;
      shd_eng_err_several <= |(errors_s2 & (errors_s2 - 1'b1));
      shd_eng_err_tag <= report_tag_s2;
    end
  end

endmodule
