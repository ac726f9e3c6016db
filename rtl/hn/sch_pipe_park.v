// Park list: 32 parked request headers kept as one linked list per line, oldest first.
// Only a list head waits on a holder (a tracker or an eviction entry). When that holder
// completes, the head is woken and offered to S0, and its entry stays allocated until its
// S4 outcome frees it or parks it again in place, so arrival order within a line never changes.
// A head refused in S4 for lack of a resource waits in its entry instead. One waiting entry at a
// time holds the claim, handed round-robin, and is offered to S0 only once the resources it was
// short of are free. The pipe refuses those resources to every other header while the claim is held.

module sch_pipe_park (
    clk,
    rst_n,
    park_valid,
    park_payload,
    park_line,
    park_has_prev,
    park_prev,
    park_hold,
    park_holder,
    park_index,
    repark_valid,
    repark_index,
    repark_holder,
    park_wait,
    repark_wait,
    wait_short,
    resource_free,
    release_valid,
    release_index,
    release_next_hold,
    release_next_holder,
    done_xid,
    pick_take,
    pick_valid,
    pick_index,
    pick_payload,
    pick_line,
    entry_valid,
    entry_tail,
    entry_lines,
    free_valid,
    free_index,
    entry_count,
    claim_valid,
    claim_index,
    claim_short
);
  `include "sch_params.vh"
  parameter PAYLOAD_W = 64;

  input clk;
  input rst_n;
  input park_valid;
  input [PAYLOAD_W-1:0] park_payload;
  input [LINE_ADDR_W-1:0] park_line;
  input park_has_prev;
  input [PARK_W-1:0] park_prev;
  input park_hold;
  input [XID_W-1:0] park_holder;
  input [PARK_W-1:0] park_index;
  input repark_valid;
  input [PARK_W-1:0] repark_index;
  input [XID_W-1:0] repark_holder;
  input park_wait;
  input repark_wait;
  input [SHORT_W-1:0] wait_short;
  input [SHORT_W-1:0] resource_free;
  input release_valid;
  input [PARK_W-1:0] release_index;
  input release_next_hold;
  input [XID_W-1:0] release_next_holder;
  input [XIDS-1:0] done_xid;
  input pick_take;
  output pick_valid;
  output [PARK_W-1:0] pick_index;
  output [PAYLOAD_W-1:0] pick_payload;
  output [LINE_ADDR_W-1:0] pick_line;
  output [PARK_ENTRIES-1:0] entry_valid;
  output [PARK_ENTRIES-1:0] entry_tail;
  output [PARK_ENTRIES*LINE_ADDR_W-1:0] entry_lines;
  output free_valid;
  output [PARK_W-1:0] free_index;
  output reg [PARK_W:0] entry_count;
  output claim_valid;
  output [PARK_W-1:0] claim_index;
  output [SHORT_W-1:0] claim_short;

  reg [PARK_ENTRIES-1:0] valid_q;
  reg [PARK_ENTRIES-1:0] tail_q;
  reg [PARK_ENTRIES-1:0] has_prev_q;
  reg [PARK_ENTRIES-1:0] hold_q;
  reg [PARK_ENTRIES-1:0] in_pipe_q;
  reg [PARK_ENTRIES-1:0] wait_q;
  reg [SHORT_W-1:0] short_q[0:PARK_ENTRIES-1];
  reg claim_q;
  reg [PARK_W-1:0] claim_entry_q;
  reg [PARK_W-1:0] prev_q[0:PARK_ENTRIES-1];
  reg [XID_W-1:0] holder_q[0:PARK_ENTRIES-1];
  wire [PARK_ENTRIES*PAYLOAD_W-1:0] payload_flat;
  wire [(1<<XID_W)-1:0] done_padded = {{((1 << XID_W) - XIDS) {1'b0}}, done_xid};
  integer entry;

  // Claim of the waiting entries
  wire [PARK_ENTRIES-1:0] claim_bit = {{(PARK_ENTRIES - 1) {1'b0}}, claim_q} << claim_entry_q;
  wire claim_ready = !(|(short_q[claim_entry_q] & ~resource_free));
  wire [PARK_ENTRIES-1:0] waiting = valid_q & wait_q;
  wire claim_ended = claim_q && !waiting[claim_entry_q];

  assign claim_valid = claim_q;
  assign claim_index = claim_entry_q;
  assign claim_short = short_q[claim_entry_q];

  // Round-robin: the first waiting entry above the last claim, else the lowest
  wire [PARK_ENTRIES-1:0] above_claim = ~({{(PARK_ENTRIES - 1) {1'b0}}, 1'b1} << claim_entry_q) &
      ~(({{(PARK_ENTRIES - 1) {1'b0}}, 1'b1} << claim_entry_q) - 1'b1);
  wire claim_above_valid;
  wire [PARK_W-1:0] claim_above;
  wire claim_low_valid;
  wire [PARK_W-1:0] claim_low;
  wire claim_next_valid = claim_low_valid;
  wire [PARK_W-1:0] claim_next = claim_above_valid ? claim_above : claim_low;

  // verilator lint_off PINCONNECTEMPTY
  sch_lowest_set #(
      .N(PARK_ENTRIES),
      .INDEX_W(PARK_W)
  ) u_claim_above (
      .vector(waiting & above_claim),
      .found (claim_above_valid),
      .index (claim_above),
      .data  ({PARK_ENTRIES{1'b0}}),
      .pick  ()
  );

  sch_lowest_set #(
      .N(PARK_ENTRIES),
      .INDEX_W(PARK_W)
  ) u_claim_low (
      .vector(waiting),
      .found (claim_low_valid),
      .index (claim_low),
      .data  ({PARK_ENTRIES{1'b0}}),
      .pick  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Heads with no holder are offered to S0, lowest index first. A waiting entry goes only with
  // the claim and the resources it lacked.
  wire [PARK_ENTRIES-1:0] woken = valid_q & ~has_prev_q & ~hold_q & ~in_pipe_q &
      (~wait_q | (claim_bit & {PARK_ENTRIES{claim_ready}}));

  // The payload and line are taken by index below, so the cells pick no data
  // verilator lint_off PINCONNECTEMPTY
  sch_lowest_set #(
      .N(PARK_ENTRIES),
      .INDEX_W(PARK_W)
  ) u_pick (
      .vector(woken),
      .found (pick_valid),
      .index (pick_index),
      .data  ({PARK_ENTRIES{1'b0}}),
      .pick  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign pick_payload = payload_flat[pick_index*PAYLOAD_W+:PAYLOAD_W];
  assign pick_line = entry_lines[pick_index*LINE_ADDR_W+:LINE_ADDR_W];

  // Free entry and count
  // verilator lint_off PINCONNECTEMPTY
  sch_lowest_set #(
      .N(PARK_ENTRIES),
      .INDEX_W(PARK_W)
  ) u_free (
      .vector(~valid_q),
      .found (free_valid),
      .index (free_index),
      .data  ({PARK_ENTRIES{1'b0}}),
      .pick  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always @(*) begin
    entry_count = {(PARK_W + 1) {1'b0}};
    for (entry = PARK_ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      entry_count = entry_count + {{PARK_W{1'b0}}, valid_q[entry]};
    end
  end

  assign entry_valid = valid_q;
  assign entry_tail  = tail_q;

  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  wire [PARK_ENTRIES*PARK_W-1:0] prev_flat;
  wire [ PARK_ENTRIES*XID_W-1:0] holder_flat;
  // verilator lint_on UNUSEDSIGNAL

  genvar g;
  generate
    for (g = 0; g < PARK_ENTRIES; g = g + 1) begin : g_lines
      reg [LINE_ADDR_W-1:0] line_r;
      reg [  PAYLOAD_W-1:0] payload_r;

      // Flops per entry rather than an array, which synthesis would take for a memory
      always @(posedge clk) begin
        if (park_valid && park_index == g) begin
          line_r <= park_line;
          payload_r <= park_payload;
        end
      end

      assign entry_lines[g*LINE_ADDR_W+:LINE_ADDR_W] = line_r;
      assign payload_flat[g*PAYLOAD_W+:PAYLOAD_W] = payload_r;
      assign prev_flat[g*PARK_W+:PARK_W] = prev_q[g];
      assign holder_flat[g*XID_W+:XID_W] = holder_q[g];
    end
  endgenerate

  // Entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {PARK_ENTRIES{1'b0}};
      tail_q <= {PARK_ENTRIES{1'b0}};
      has_prev_q <= {PARK_ENTRIES{1'b0}};
      hold_q <= {PARK_ENTRIES{1'b0}};
      in_pipe_q <= {PARK_ENTRIES{1'b0}};
      wait_q <= {PARK_ENTRIES{1'b0}};
      claim_q <= 1'b0;
      claim_entry_q <= {PARK_W{1'b0}};
      for (entry = 0; entry < PARK_ENTRIES; entry = entry + 1) begin
        prev_q[entry]   <= {PARK_W{1'b0}};
        holder_q[entry] <= {XID_W{1'b0}};
        short_q[entry]  <= {SHORT_W{1'b0}};
      end
    end else begin
      // the claim ends when its entry stops waiting, and passes on a cycle later
      if (claim_ended) begin
        claim_q <= 1'b0;
      end else if (!claim_q && claim_next_valid) begin
        claim_q <= 1'b1;
        claim_entry_q <= claim_next;
      end

      for (entry = 0; entry < PARK_ENTRIES; entry = entry + 1) begin
        // completions clear the wait, whoever the entry waits on
        if (hold_q[entry] && done_padded[holder_q[entry]]) begin
          hold_q[entry] <= 1'b0;
        end

        if (pick_take && pick_index == entry[PARK_W-1:0]) begin
          in_pipe_q[entry] <= 1'b1;
        end

        // the successor of a released head becomes the head
        if (release_valid && release_index == entry[PARK_W-1:0]) begin
          valid_q[entry] <= 1'b0;
          tail_q[entry] <= 1'b0;
          hold_q[entry] <= 1'b0;
          in_pipe_q[entry] <= 1'b0;
          wait_q[entry] <= 1'b0;
        end else if (release_valid && valid_q[entry] && has_prev_q[entry] &&
                     prev_q[entry] == release_index) begin
          has_prev_q[entry] <= 1'b0;
          hold_q[entry] <= release_next_hold;
          holder_q[entry] <= release_next_holder;
        end

        // a waiting entry keeps what it was short of before, so its claim only grows
        if (repark_valid && repark_index == entry[PARK_W-1:0]) begin
          in_pipe_q[entry] <= 1'b0;
          hold_q[entry] <= !repark_wait;
          holder_q[entry] <= repark_holder;
          wait_q[entry] <= repark_wait;
          short_q[entry] <= repark_wait ? (short_q[entry] | wait_short) : {SHORT_W{1'b0}};
        end

        if (park_valid && park_index == entry[PARK_W-1:0]) begin
          valid_q[entry] <= 1'b1;
          tail_q[entry] <= 1'b1;
          has_prev_q[entry] <= park_has_prev;
          prev_q[entry] <= park_prev;
          hold_q[entry] <= park_hold;
          holder_q[entry] <= park_holder;
          in_pipe_q[entry] <= 1'b0;
          wait_q[entry] <= park_wait;
          short_q[entry] <= park_wait ? wait_short : {SHORT_W{1'b0}};
        end else if (park_valid && park_has_prev && park_prev == entry[PARK_W-1:0]) begin
          tail_q[entry] <= 1'b0;
        end
      end
    end
  end

endmodule
