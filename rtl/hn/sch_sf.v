// Snoop filter: 16 ways by SF_SETS sets in 8 single-port banks chosen by the low set bits, SECDED per entry.
// A lookup reads its bank in S1, corrects the row in S2 and finds hit and victim in S3. The header in S4
// writes its whole row into the bank's one-row posted buffer, which drains into the RAM whenever S1 leaves
// the bank idle. Every S4 row is forwarded to younger lookups of the same set in S1 and S2.

module sch_sf (
    clk,
    rst_n,
    sf_init_done,
    pipe_sf_lookup_s1,
    pipe_sf_set_s1,
    pipe_sf_tag_s1,
    sf_pipe_stall_s1,
    pipe_sf_hold_s2,
    pipe_sf_pin_s3,
    pipe_sf_recall_s3,
    sf_pipe_occupied_s3,
    sf_pipe_hit_s3,
    sf_pipe_hit_way_s3,
    sf_pipe_hit_entry_s3,
    sf_pipe_victim_ok_s3,
    sf_pipe_victim_way_s3,
    sf_pipe_victim_entry_s3,
    sf_pipe_tainted_s3,
    sf_pipe_ecc_s3,
    pipe_sf_write_s4,
    pipe_sf_scrub_s4,
    pipe_sf_way_s4,
    pipe_sf_entry_s4,
    pipe_sf_touch_s4,
    ras_sf_inject_arm,
    ras_sf_inject_double,
    ras_sf_inject_bit_a,
    ras_sf_inject_bit_b,
    sf_ras_inject_done,
    sf_ras_err_valid,
    sf_ras_err_event
);
  `include "sch_params.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"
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
  localparam ROWS = SF_SETS / SF_BANKS;
  localparam ROW_W = (SET_W > BANK_W) ? SET_W - BANK_W : 1;
  localparam TAG_W = LINE_ADDR_W - SET_W;
  localparam ENTRY_W = SF_TAG_LSB + TAG_W;
  localparam CODE_W = ENTRY_W + entry_check_bits(ENTRY_W) + 1;
  localparam ENTRIES_W = SF_WAYS * ENTRY_W;
  localparam ROW_BITS = SF_WAYS * CODE_W + PLRU_W;
  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  input clk;
  input rst_n;
  output reg sf_init_done;
  input pipe_sf_lookup_s1;
  input [SET_W-1:0] pipe_sf_set_s1;
  input [TAG_W-1:0] pipe_sf_tag_s1;
  output sf_pipe_stall_s1;
  input pipe_sf_hold_s2;
  input [SF_WAYS-1:0] pipe_sf_pin_s3;
  input pipe_sf_recall_s3;
  output sf_pipe_occupied_s3;
  output sf_pipe_hit_s3;
  output reg [WAY_W-1:0] sf_pipe_hit_way_s3;
  output reg [ENTRY_W-1:0] sf_pipe_hit_entry_s3;
  output sf_pipe_victim_ok_s3;
  output [WAY_W-1:0] sf_pipe_victim_way_s3;
  output reg [ENTRY_W-1:0] sf_pipe_victim_entry_s3;
  output sf_pipe_tainted_s3;
  output sf_pipe_ecc_s3;
  input pipe_sf_write_s4;
  input pipe_sf_scrub_s4;
  input [WAY_W-1:0] pipe_sf_way_s4;
  input [ENTRY_W-1:0] pipe_sf_entry_s4;
  input pipe_sf_touch_s4;
  input ras_sf_inject_arm;
  input ras_sf_inject_double;
  input [ECC_BIT_INDEX_W-1:0] ras_sf_inject_bit_a;
  input [ECC_BIT_INDEX_W-1:0] ras_sf_inject_bit_b;
  output sf_ras_inject_done;
  output reg sf_ras_err_valid;
  output reg [ERR_EVENT_W-1:0] sf_ras_err_event;

  genvar g;
  integer way;

  // Clear walk, one set per cycle
  reg [SET_W-1:0] walk_set;
  wire [ROW_W-1:0] walk_addr;
  wire [BANK_W-1:0] walk_bank = walk_set[BANK_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_set <= {SET_W{1'b0}};
      sf_init_done <= 1'b0;
    end else if (!sf_init_done) begin
      walk_set <= walk_set + 1'b1;
      if (walk_set == LAST_SET) begin
        sf_init_done <= 1'b1;
      end
    end
  end

  wire [CODE_W-1:0] invalid_code;
  sch_sf_enc #(
      .ENTRY_W(ENTRY_W)
  ) u_invalid_enc (
      .entry({ENTRY_W{1'b0}}),
      .code (invalid_code)
  );
  wire [ROW_BITS-1:0] invalid_row = {{PLRU_W{1'b0}}, {SF_WAYS{invalid_code}}};

  // Stage registers
  reg valid_s2;
  reg [SET_W-1:0] set_s2;
  reg [TAG_W-1:0] tag_s2;
  reg forward_s2;
  reg [ROW_BITS-1:0] forward_row_s2;
  reg valid_s3;
  reg [SET_W-1:0] set_s3;
  reg [TAG_W-1:0] tag_s3;
  reg [ENTRIES_W-1:0] entries_s3;
  reg [PLRU_W-1:0] plru_s3;
  reg [SF_WAYS-1:0] single_s3;
  reg [SF_WAYS-1:0] double_s3;
  reg valid_s4;
  reg [SET_W-1:0] set_s4;
  reg [ENTRIES_W-1:0] entries_s4;
  reg [PLRU_W-1:0] plru_s4;
  reg [SF_WAYS-1:0] single_s4;
  reg [SF_WAYS-1:0] double_s4;

  // S4 row
  wire write_s4 = valid_s4 && pipe_sf_write_s4;
  wire inject_s4 = write_s4 && ras_sf_inject_arm;
  wire [BANK_W-1:0] bank_s4 = set_s4[BANK_W-1:0];
  wire [ROW_W-1:0] addr_s4;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  wire [SF_WAYS-1:0] broken_s4;
  // verilator lint_on UNUSEDSIGNAL
  wire [ENTRIES_W-1:0] entries_new_s4;
  wire [PLRU_W-1:0] plru_new_s4;
  wire [ROW_BITS-1:0] row_code_s4;
  wire [SF_WAYS-1:0] inject_single_s4;
  wire [SF_WAYS-1:0] inject_double_s4;

  sch_sf_update #(
      .TAG_W(TAG_W)
  ) u_update (
      .entries_in(entries_s4),
      .plru_in(plru_s4),
      .double_in(double_s4),
      .way(pipe_sf_way_s4),
      .entry(pipe_sf_entry_s4),
      .scrub(pipe_sf_scrub_s4),
      .touch(pipe_sf_touch_s4),
      .inject(inject_s4),
      .inject_double(ras_sf_inject_double),
      .inject_bit_a(ras_sf_inject_bit_a),
      .inject_bit_b(ras_sf_inject_bit_b),
      .broken(broken_s4),
      .entries_out(entries_new_s4),
      .plru_out(plru_new_s4),
      .row_code(row_code_s4),
      .inject_single_way(inject_single_s4),
      .inject_double_way(inject_double_s4)
  );

  assign sf_ras_inject_done = inject_s4;

  // S1 bank access and posted buffers
  wire [BANK_W-1:0] bank_s1 = pipe_sf_set_s1[BANK_W-1:0];
  wire [ROW_W-1:0] addr_s1;
  wire [SF_BANKS-1:0] posted_valid;
  wire [ROW_W-1:0] posted_addr[0:SF_BANKS-1];
  wire [ROW_BITS-1:0] posted_row[0:SF_BANKS-1];
  wire [ROW_BITS-1:0] bank_rdata[0:SF_BANKS-1];
  reg [SF_BANKS-1:0] bank_read;
  reg [SF_BANKS-1:0] bank_drain;

  // Row address within a bank; with one row per bank it is a constant
  generate
    if (SET_W > BANK_W) begin : g_rows
      assign walk_addr = walk_set[SET_W-1:BANK_W];
      assign addr_s1   = pipe_sf_set_s1[SET_W-1:BANK_W];
      assign addr_s4   = set_s4[SET_W-1:BANK_W];
    end else begin : g_one_row
      assign walk_addr = 1'b0;
      assign addr_s1   = 1'b0;
      assign addr_s4   = 1'b0;
    end
  endgenerate

  wire posted_hit_s1 = posted_valid[bank_s1] && posted_addr[bank_s1] == addr_s1;
  wire s4_hit_s1 = write_s4 && set_s4 == pipe_sf_set_s1;

  // S4 must replace another set's row in a full buffer, so that bank drains and S1 may not read it
  wire replace_s4 = write_s4 && posted_valid[bank_s4] && posted_addr[bank_s4] != addr_s4;
  assign sf_pipe_stall_s1 = pipe_sf_lookup_s1 &&
      (!sf_init_done || (replace_s4 && bank_s4 == bank_s1 && !posted_hit_s1));
  wire take_s1 = pipe_sf_lookup_s1 && !sf_pipe_stall_s1;

  generate
    for (g = 0; g < SF_BANKS; g = g + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = g;
      wire walk_write = !sf_init_done && walk_bank == BANK;
      wire post = write_s4 && bank_s4 == BANK;
      reg valid_q;
      reg [ROW_W-1:0] addr_q;
      reg [ROW_BITS-1:0] row_q;

      always @(*) begin
        bank_read[g]  = take_s1 && bank_s1 == BANK && !posted_hit_s1;
        bank_drain[g] = sf_init_done && valid_q && !bank_read[g];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          addr_q  <= {ROW_W{1'b0}};
        end else if (post) begin
          valid_q <= 1'b1;
          addr_q  <= addr_s4;
        end else if (bank_drain[g]) begin
          valid_q <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (post) begin
          row_q <= row_code_s4;
        end
      end

      assign posted_valid[g] = valid_q;
      assign posted_addr[g]  = addr_q;
      assign posted_row[g]   = row_q;

      sch_ram_sp #(
          .WIDTH(ROW_BITS),
          .DEPTH(ROWS)
      ) u_ram (
          .clk  (clk),
          .en   (walk_write || bank_read[g] || bank_drain[g]),
          .we   (walk_write || bank_drain[g]),
          .addr (walk_write ? walk_addr : (bank_drain[g] ? addr_q : addr_s1)),
          .wdata(walk_write ? invalid_row : row_q),
          .rdata(bank_rdata[g])
      );
    end
  endgenerate

  // S2 keeps the newest copy of its set: the S4 row written this cycle, else the posted buffer
  wire advance_s2 = valid_s2 && !pipe_sf_hold_s2;
  wire s4_hit_s2 = write_s4 && set_s4 == set_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2   <= 1'b0;
      forward_s2 <= 1'b0;
    end else if (take_s1) begin
      valid_s2   <= 1'b1;
      forward_s2 <= s4_hit_s1 || posted_hit_s1;
    end else if (advance_s2) begin
      valid_s2 <= 1'b0;
    end else if (valid_s2 && s4_hit_s2) begin
      forward_s2 <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take_s1) begin
      set_s2 <= pipe_sf_set_s1;
      tag_s2 <= pipe_sf_tag_s1;
      if (s4_hit_s1) begin
        forward_row_s2 <= row_code_s4;
      end else if (posted_hit_s1) begin
        forward_row_s2 <= posted_row[bank_s1];
      end
    end else if (s4_hit_s2) begin
      forward_row_s2 <= row_code_s4;
    end
  end

  // S2 correction
  wire [BANK_W-1:0] bank_s2 = set_s2[BANK_W-1:0];
  wire [ROW_BITS-1:0] row_code_s2 = forward_s2 ? forward_row_s2 : bank_rdata[bank_s2];
  wire [ENTRIES_W-1:0] entries_s2;
  wire [SF_WAYS-1:0] single_s2;
  wire [SF_WAYS-1:0] double_s2;

  generate
    for (g = 0; g < SF_WAYS; g = g + 1) begin : g_dec
      sch_sf_dec #(
          .ENTRY_W(ENTRY_W)
      ) u_dec (
          .code(row_code_s2[g*CODE_W+:CODE_W]),
          .entry(entries_s2[g*ENTRY_W+:ENTRY_W]),
          .single_error(single_s2[g]),
          .double_error(double_s2[g])
      );
    end
  endgenerate

  // S3 takes the S4 row instead when S4 writes the same set in the cycle this header leaves S2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s3 <= advance_s2;
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    if (advance_s2) begin
      set_s3 <= set_s2;
      tag_s3 <= tag_s2;
      if (s4_hit_s2) begin
        entries_s3 <= entries_new_s4;
        plru_s3 <= plru_new_s4;
        single_s3 <= inject_single_s4;
        double_s3 <= inject_double_s4;
      end else begin
        entries_s3 <= entries_s2;
        plru_s3 <= row_code_s2[SF_WAYS*CODE_W+:PLRU_W];
        single_s3 <= single_s2;
        double_s3 <= double_s2;
      end
    end
  end

  // S3 hit
  reg [SF_WAYS-1:0] broken_s3;
  reg [SF_WAYS-1:0] empty_s3;
  reg [SF_WAYS-1:0] hit_ways_s3;
  reg [SF_WAYS*SF_CLASS_W-1:0] classes_s3;
  reg [SF_STATE_W-1:0] state;

  always @(*) begin
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      state = entries_s3[way*ENTRY_W+SF_STATE_LSB+:SF_STATE_W];
      broken_s3[way] = double_s3[way] || state == SF_BROKEN;
      empty_s3[way] = !double_s3[way] && state == SF_INVALID;
      hit_ways_s3[way] = !double_s3[way] && (state == SF_SHARED || state == SF_EXCL) &&
          entries_s3[way*ENTRY_W+SF_TAG_LSB+:TAG_W] == tag_s3;
      classes_s3[way*SF_CLASS_W+:SF_CLASS_W] = entries_s3[way*ENTRY_W+SF_CLASS_LSB+:SF_CLASS_W];
    end
  end

  always @(*) begin
    sf_pipe_hit_way_s3   = {WAY_W{1'b0}};
    sf_pipe_hit_entry_s3 = {ENTRY_W{1'b0}};
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      if (hit_ways_s3[way]) begin
        sf_pipe_hit_way_s3   = sf_pipe_hit_way_s3 | way[WAY_W-1:0];
        sf_pipe_hit_entry_s3 = sf_pipe_hit_entry_s3 | entries_s3[way*ENTRY_W+:ENTRY_W];
      end
    end
  end

  assign sf_pipe_hit_s3 = valid_s3 && |hit_ways_s3;
  assign sf_pipe_tainted_s3 = valid_s3 && |broken_s3;
  assign sf_pipe_ecc_s3 = valid_s3 && |(single_s3 | double_s3);

  // S3 victim
  wire victim_any_s3;
  wire [SF_WAYS-1:0] victim_onehot_s3;

  // A recall op of the failover walk takes only a valid way, and its set is done once no way
  // holds a valid entry
  assign sf_pipe_occupied_s3 = valid_s3 && |(~empty_s3 & ~broken_s3);
  wire [SF_WAYS-1:0] recall_skip_s3 = pipe_sf_recall_s3 ? empty_s3 : {SF_WAYS{1'b0}};

  sch_sf_victim u_victim (
      .candidate(~pipe_sf_pin_s3 & ~broken_s3 & ~recall_skip_s3),
      .empty(empty_s3),
      .classes(classes_s3),
      .plru(plru_s3),
      .victim_ok(victim_any_s3),
      .victim_way(sf_pipe_victim_way_s3),
      .victim_onehot(victim_onehot_s3)
  );

  assign sf_pipe_victim_ok_s3 = valid_s3 && victim_any_s3;

  always @(*) begin
    sf_pipe_victim_entry_s3 = {ENTRY_W{1'b0}};
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      if (victim_onehot_s3[way]) begin
        sf_pipe_victim_entry_s3 = sf_pipe_victim_entry_s3 | entries_s3[way*ENTRY_W+:ENTRY_W];
      end
    end
  end

  always @(posedge clk) begin
    if (valid_s3) begin
      set_s4 <= set_s3;
      entries_s4 <= entries_s3;
      plru_s4 <= plru_s3;
      single_s4 <= single_s3;
      double_s4 <= double_s3;
    end
  end

  // Error event for the row in S4: the lowest way with an uncorrectable error, else the lowest corrected
  // way. The address holds that way's tag and the set; after an uncorrectable error only the set is sound.
  wire [SF_WAYS-1:0] errors_s4 = single_s4 | double_s4;
  wire [SF_WAYS-1:0] report_s4 = (|double_s4) ? double_s4 : single_s4;
  wire several_s4 = |(errors_s4 & (errors_s4 - 1'b1));
  reg [WAY_W-1:0] report_way_s4;
  reg [TAG_W-1:0] report_tag_s4;

  always @(*) begin
    report_way_s4 = {WAY_W{1'b0}};
    report_tag_s4 = {TAG_W{1'b0}};
    for (way = SF_WAYS - 1; way >= 0; way = way - 1) begin
      if (report_s4[way]) begin
        report_way_s4 = way[WAY_W-1:0];
        report_tag_s4 = entries_s4[way*ENTRY_W+SF_TAG_LSB+:TAG_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_ras_err_valid <= 1'b0;
      sf_ras_err_event <= {ERR_EVENT_W{1'b0}};
    end else begin
      sf_ras_err_valid <= valid_s4 && |errors_s4;
      sf_ras_err_event <= {
        (|double_s4) ? ERR_SF_UNCORRECTABLE : ERR_SF_CORRECTED,
        report_tag_s4,
        set_s4,
        {LINE_OFS_W{1'b0}},
        {NODE_W{1'b0}},
        {(ERR_ID_W - WAY_W - 1) {1'b0}},
        several_s4,
        report_way_s4
      };
    end
  end

endmodule
