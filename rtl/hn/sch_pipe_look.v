// S1 to S3 of the request pipeline. S1 starts the SF read and searches the trackers, eviction
// entries and park list for the same line and set. S2 waits while S3 holds the same set and
// gathers the ways pinned by open transactions, and S3 takes the SF row and victim into the S4
// register. A recall op of the failover walk rides along with its set only. Every stage keeps its holders and pins current with completions and S4 outcomes.

module sch_pipe_look (
    clk,
    rst_n,
    advance_s1,
    valid_s1,
    victim_s1,
    woken_s1,
    park_index_s1,
    credit_s1,
    reserved_s1,
    payload_s1,
    vic_buf_s1,
    vic_data_s1,
    line_s1,
    agent_s1,
    recall_s1,
    pipe_sf_lookup_s1,
    pipe_sf_set_s1,
    pipe_sf_tag_s1,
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
    trk_pipe_active,
    trk_pipe_line,
    trk_pipe_set,
    trk_pipe_way,
    trk_pipe_pinned,
    trk_pipe_done,
    evict_pipe_active,
    evict_pipe_line,
    evict_pipe_set,
    evict_pipe_way,
    evict_pipe_done,
    park_entry_valid,
    park_entry_lines,
    ras_pipe_nearby_mask,
    s4_alloc,
    s4_tracker,
    s4_evict,
    s4_evict_id,
    s4_park_new,
    s4_park_index,
    s4_pin,
    s4_pin_way,
    s4_victim_line,
    s4_release,
    s4_release_index,
    hold_s2,
    credit_s2,
    credit_s3,
    line_s3,
    request_s2_s3,
    busy_s2_s3,
    valid_s4,
    victim_s4,
    recall_s4,
    occupied_s4,
    woken_s4,
    park_index_s4,
    credit_s4,
    reserved_s4,
    payload_s4,
    vic_buf_s4,
    vic_data_s4,
    line_s4,
    agent_s4,
    trk_hold_s4,
    evict_hold_s4,
    park_hold_s4,
    hit_s4,
    hit_way_s4,
    hit_state_s4,
    hit_sharers_s4,
    owner_s4,
    victim_ok_s4,
    victim_way_s4,
    victim_entry_s4,
    tainted_s4,
    ecc_s4,
    nearby_s4
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_dir.vh"
  parameter SF_SETS = 2048;

  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = LINE_ADDR_W - SET_W;
  localparam ENTRY_W = SF_TAG_LSB + TAG_W;

  input clk;
  input rst_n;
  input advance_s1;
  input valid_s1;
  input victim_s1;
  input woken_s1;
  input [PARK_W-1:0] park_index_s1;
  input credit_s1;
  input reserved_s1;
  input [REQ_W-1:0] payload_s1;
  input [DBUF_W-1:0] vic_buf_s1;
  input vic_data_s1;
  input [LINE_ADDR_W-1:0] line_s1;
  input [AGENT_W-1:0] agent_s1;
  input recall_s1;
  output pipe_sf_lookup_s1;
  output [SET_W-1:0] pipe_sf_set_s1;
  output [TAG_W-1:0] pipe_sf_tag_s1;
  output pipe_sf_hold_s2;
  output [SF_WAYS-1:0] pipe_sf_pin_s3;
  output pipe_sf_recall_s3;
  input sf_pipe_occupied_s3;
  input sf_pipe_hit_s3;
  input [WAY_W-1:0] sf_pipe_hit_way_s3;
  // verilator lint_off UNUSEDSIGNAL
  // The tag matched and the class is rebuilt by the SF on every write
  input [ENTRY_W-1:0] sf_pipe_hit_entry_s3;
  // verilator lint_on UNUSEDSIGNAL
  input sf_pipe_victim_ok_s3;
  input [WAY_W-1:0] sf_pipe_victim_way_s3;
  input [ENTRY_W-1:0] sf_pipe_victim_entry_s3;
  input sf_pipe_tainted_s3;
  input sf_pipe_ecc_s3;
  input [TRACKERS-1:0] trk_pipe_active;
  input [TRACKERS*LINE_ADDR_W-1:0] trk_pipe_line;
  input [TRACKERS*SF_SET_W_MAX-1:0] trk_pipe_set;
  input [TRACKERS*WAY_W-1:0] trk_pipe_way;
  input [TRACKERS-1:0] trk_pipe_pinned;
  input [TRACKERS-1:0] trk_pipe_done;
  input [EVICT_ENTRIES-1:0] evict_pipe_active;
  input [EVICT_ENTRIES*LINE_ADDR_W-1:0] evict_pipe_line;
  input [EVICT_ENTRIES*SF_SET_W_MAX-1:0] evict_pipe_set;
  input [EVICT_ENTRIES*WAY_W-1:0] evict_pipe_way;
  input [EVICT_ENTRIES-1:0] evict_pipe_done;
  input [PARK_ENTRIES-1:0] park_entry_valid;
  input [PARK_ENTRIES*LINE_ADDR_W-1:0] park_entry_lines;
  input [AGENTS-1:0] ras_pipe_nearby_mask;
  input s4_alloc;
  input [TRK_W-1:0] s4_tracker;
  input s4_evict;
  input [EVICT_W-1:0] s4_evict_id;
  input s4_park_new;
  input [PARK_W-1:0] s4_park_index;
  input s4_pin;
  input [WAY_W-1:0] s4_pin_way;
  input [LINE_ADDR_W-1:0] s4_victim_line;
  input s4_release;
  input [PARK_W-1:0] s4_release_index;
  output hold_s2;
  output reg credit_s2;
  output reg credit_s3;
  output reg [LINE_ADDR_W-1:0] line_s3;
  output request_s2_s3;
  output busy_s2_s3;
  output reg valid_s4;
  output reg victim_s4;
  output reg recall_s4;
  output reg occupied_s4;
  output reg woken_s4;
  output reg [PARK_W-1:0] park_index_s4;
  output reg credit_s4;
  output reg reserved_s4;
  output reg [REQ_W-1:0] payload_s4;
  output reg [DBUF_W-1:0] vic_buf_s4;
  output reg vic_data_s4;
  output reg [LINE_ADDR_W-1:0] line_s4;
  output reg [AGENT_W-1:0] agent_s4;
  output reg [TRACKERS-1:0] trk_hold_s4;
  output reg [EVICT_ENTRIES-1:0] evict_hold_s4;
  output reg [PARK_ENTRIES-1:0] park_hold_s4;
  output reg hit_s4;
  output reg [WAY_W-1:0] hit_way_s4;
  output reg [SF_STATE_W-1:0] hit_state_s4;
  output reg [AGENTS-1:0] hit_sharers_s4;
  output reg [AGENT_W-1:0] owner_s4;
  output reg victim_ok_s4;
  output reg [WAY_W-1:0] victim_way_s4;
  output reg [ENTRY_W-1:0] victim_entry_s4;
  output reg tainted_s4;
  output reg ecc_s4;
  output reg nearby_s4;

  integer index;

  function [AGENT_W-1:0] encode_agent;
    input [AGENTS-1:0] vector;
    integer bit_index;
    begin
      encode_agent = {AGENT_W{1'b0}};
      for (bit_index = AGENTS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (vector[bit_index]) begin
          encode_agent = bit_index[AGENT_W-1:0];
        end
      end
    end
  endfunction

  // Stage registers
  reg valid_s2;
  reg victim_s2;
  reg recall_s2;
  reg woken_s2;
  reg [PARK_W-1:0] park_index_s2;
  reg reserved_s2;
  reg [REQ_W-1:0] payload_s2;
  reg [DBUF_W-1:0] vic_buf_s2;
  reg vic_data_s2;
  reg [LINE_ADDR_W-1:0] line_s2;
  reg [AGENT_W-1:0] agent_s2;
  reg [TRACKERS-1:0] trk_hold_s2;
  reg [EVICT_ENTRIES-1:0] evict_hold_s2;
  reg [PARK_ENTRIES-1:0] park_hold_s2;
  reg [TRACKERS-1:0] trk_same_set_s2;
  reg [EVICT_ENTRIES-1:0] evict_same_set_s2;
  reg [SF_WAYS-1:0] pin_carry_s2;

  reg valid_s3;
  reg victim_s3;
  reg recall_s3;
  reg woken_s3;
  reg [PARK_W-1:0] park_index_s3;
  reg reserved_s3;
  reg [REQ_W-1:0] payload_s3;
  reg [DBUF_W-1:0] vic_buf_s3;
  reg vic_data_s3;
  reg [AGENT_W-1:0] agent_s3;
  reg [TRACKERS-1:0] trk_hold_s3;
  reg [EVICT_ENTRIES-1:0] evict_hold_s3;
  reg [PARK_ENTRIES-1:0] park_hold_s3;
  reg [SF_WAYS-1:0] pin_s3;

  // ---------------------------------------------------------------------------------------------
  // S1 lookup and CAMs

  wire [SET_W-1:0] set_s1 = line_s1[SET_W-1:0];
  assign pipe_sf_lookup_s1 = valid_s1 && !hold_s2;
  assign pipe_sf_set_s1 = set_s1;
  assign pipe_sf_tag_s1 = line_s1[LINE_ADDR_W-1:SET_W];

  reg [TRACKERS-1:0] trk_line_match_s1;
  reg [TRACKERS-1:0] trk_set_match_s1;
  reg [EVICT_ENTRIES-1:0] evict_line_match_s1;
  reg [EVICT_ENTRIES-1:0] evict_set_match_s1;
  reg [PARK_ENTRIES-1:0] park_match_s1;

  always @(*) begin
    for (index = 0; index < TRACKERS; index = index + 1) begin
      trk_line_match_s1[index] = trk_pipe_active[index] &&
          trk_pipe_line[index*LINE_ADDR_W+:LINE_ADDR_W] == line_s1;
      trk_set_match_s1[index] = trk_pipe_active[index] &&
          trk_pipe_set[index*SF_SET_W_MAX+:SF_SET_W_MAX] == {{(SF_SET_W_MAX - SET_W) {1'b0}}, set_s1};
    end
    for (index = 0; index < EVICT_ENTRIES; index = index + 1) begin
      evict_line_match_s1[index] = evict_pipe_active[index] &&
          evict_pipe_line[index*LINE_ADDR_W+:LINE_ADDR_W] == line_s1;
      evict_set_match_s1[index] = evict_pipe_active[index] &&
          evict_pipe_set[index*SF_SET_W_MAX+:SF_SET_W_MAX] == {{(SF_SET_W_MAX - SET_W) {1'b0}}, set_s1};
    end
    // A woken head is the oldest of its line, so no parked header holds it
    for (index = 0; index < PARK_ENTRIES; index = index + 1) begin
      park_match_s1[index] = !woken_s1 && park_entry_valid[index] &&
          park_entry_lines[index*LINE_ADDR_W+:LINE_ADDR_W] == line_s1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Forwarding of completions and S4 outcomes to S1..S3

  wire [TRACKERS-1:0] s4_tracker_bit = {{(TRACKERS - 1) {1'b0}}, 1'b1} << s4_tracker;
  wire [EVICT_ENTRIES-1:0] s4_evict_bit = {{(EVICT_ENTRIES - 1) {1'b0}}, 1'b1} << s4_evict_id;
  wire [PARK_ENTRIES-1:0] s4_park_bit = {{(PARK_ENTRIES - 1) {1'b0}}, 1'b1} << s4_park_index;
  wire park_release = s4_release;
  wire [PARK_W-1:0] park_release_index = s4_release_index;
  wire [PARK_ENTRIES-1:0] park_release_bit = park_release ?
      ({{(PARK_ENTRIES - 1) {1'b0}}, 1'b1} << park_release_index) : {PARK_ENTRIES{1'b0}};
  wire [SF_WAYS-1:0] s4_pin_bit = s4_pin ? ({{(SF_WAYS - 1) {1'b0}}, 1'b1} << s4_pin_way) : {SF_WAYS{1'b0}};
  wire [SET_W-1:0] set_s4 = line_s4[SET_W-1:0];

  // Forward terms per stage: the S4 tracker, eviction entry, park entry and way pin
  wire [TRACKERS-1:0] trk_forward_s1 = (s4_alloc && line_s4 == line_s1) ? s4_tracker_bit : {TRACKERS{1'b0}};
  wire [TRACKERS-1:0] trk_forward_s2 = (s4_alloc && line_s4 == line_s2) ? s4_tracker_bit : {TRACKERS{1'b0}};
  wire [TRACKERS-1:0] trk_forward_s3 = (s4_alloc && line_s4 == line_s3) ? s4_tracker_bit : {TRACKERS{1'b0}};
  wire [EVICT_ENTRIES-1:0] evict_forward_s1 = (s4_evict && s4_victim_line == line_s1) ? s4_evict_bit :
      {EVICT_ENTRIES{1'b0}};
  wire [EVICT_ENTRIES-1:0] evict_forward_s2 = (s4_evict && s4_victim_line == line_s2) ? s4_evict_bit :
      {EVICT_ENTRIES{1'b0}};
  wire [EVICT_ENTRIES-1:0] evict_forward_s3 = (s4_evict && s4_victim_line == line_s3) ? s4_evict_bit :
      {EVICT_ENTRIES{1'b0}};
  wire [PARK_ENTRIES-1:0] park_forward_s1 = (s4_park_new && !woken_s1 && line_s4 == line_s1) ? s4_park_bit :
      {PARK_ENTRIES{1'b0}};
  wire [PARK_ENTRIES-1:0] park_forward_s2 = (s4_park_new && !woken_s2 && line_s4 == line_s2) ? s4_park_bit :
      {PARK_ENTRIES{1'b0}};
  wire [PARK_ENTRIES-1:0] park_forward_s3 = (s4_park_new && !woken_s3 && line_s4 == line_s3) ? s4_park_bit :
      {PARK_ENTRIES{1'b0}};
  wire [SF_WAYS-1:0] pin_forward_s1 = (set_s4 == line_s1[SET_W-1:0]) ? s4_pin_bit : {SF_WAYS{1'b0}};
  wire [SF_WAYS-1:0] pin_forward_s2 = (set_s4 == line_s2[SET_W-1:0]) ? s4_pin_bit : {SF_WAYS{1'b0}};
  wire [SF_WAYS-1:0] pin_forward_s3 = (set_s4 == line_s3[SET_W-1:0]) ? s4_pin_bit : {SF_WAYS{1'b0}};

  // ---------------------------------------------------------------------------------------------
  // S2: SF row read, same-set wait and way pins

  wire [SET_W-1:0] set_s2 = line_s2[SET_W-1:0];
  wire [SET_W-1:0] set_s3 = line_s3[SET_W-1:0];
  assign hold_s2 = valid_s2 && valid_s3 && set_s2 == set_s3;
  assign pipe_sf_hold_s2 = hold_s2;
  wire advance_s2 = valid_s2 && !hold_s2;

  reg [SF_WAYS-1:0] pin_s2;
  always @(*) begin
    pin_s2 = pin_carry_s2;
    for (index = 0; index < TRACKERS; index = index + 1) begin
      if (trk_same_set_s2[index] && trk_pipe_active[index] && trk_pipe_pinned[index]) begin
        pin_s2 = pin_s2 | ({{(SF_WAYS - 1) {1'b0}}, 1'b1} << trk_pipe_way[index*WAY_W+:WAY_W]);
      end
    end
    for (index = 0; index < EVICT_ENTRIES; index = index + 1) begin
      if (evict_same_set_s2[index] && evict_pipe_active[index]) begin
        pin_s2 = pin_s2 | ({{(SF_WAYS - 1) {1'b0}}, 1'b1} << evict_pipe_way[index*WAY_W+:WAY_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2  <= 1'b0;
      credit_s2 <= 1'b0;
    end else if (advance_s1) begin
      valid_s2  <= 1'b1;
      credit_s2 <= credit_s1;
    end else if (advance_s2) begin
      valid_s2  <= 1'b0;
      credit_s2 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (advance_s1) begin
      victim_s2 <= victim_s1;
      recall_s2 <= recall_s1;
      woken_s2 <= woken_s1;
      park_index_s2 <= park_index_s1;
      reserved_s2 <= reserved_s1;
      payload_s2 <= payload_s1;
      vic_buf_s2 <= vic_buf_s1;
      vic_data_s2 <= vic_data_s1;
      line_s2 <= line_s1;
      agent_s2 <= agent_s1;
      trk_hold_s2 <= (trk_line_match_s1 & ~trk_pipe_done) | trk_forward_s1;
      evict_hold_s2 <= (evict_line_match_s1 & ~evict_pipe_done) | evict_forward_s1;
      park_hold_s2 <= (park_match_s1 & ~park_release_bit) | park_forward_s1;
      trk_same_set_s2 <= trk_set_match_s1;
      evict_same_set_s2 <= evict_set_match_s1;
      pin_carry_s2 <= pin_forward_s1;
    end else begin
      trk_hold_s2   <= (trk_hold_s2 & ~trk_pipe_done) | trk_forward_s2;
      evict_hold_s2 <= (evict_hold_s2 & ~evict_pipe_done) | evict_forward_s2;
      park_hold_s2  <= (park_hold_s2 & ~park_release_bit) | park_forward_s2;
      pin_carry_s2  <= pin_carry_s2 | pin_forward_s2;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S3: hit, state and victim in the SF

  assign pipe_sf_pin_s3 = pin_s3 | pin_forward_s3;
  assign pipe_sf_recall_s3 = valid_s3 && recall_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3  <= 1'b0;
      credit_s3 <= 1'b0;
    end else begin
      valid_s3  <= advance_s2;
      credit_s3 <= advance_s2 && credit_s2;
    end
  end

  always @(posedge clk) begin
    if (advance_s2) begin
      victim_s3 <= victim_s2;
      recall_s3 <= recall_s2;
      woken_s3 <= woken_s2;
      park_index_s3 <= park_index_s2;
      reserved_s3 <= reserved_s2;
      payload_s3 <= payload_s2;
      vic_buf_s3 <= vic_buf_s2;
      vic_data_s3 <= vic_data_s2;
      line_s3 <= line_s2;
      agent_s3 <= agent_s2;
      trk_hold_s3 <= (trk_hold_s2 & ~trk_pipe_done) | trk_forward_s2;
      evict_hold_s3 <= (evict_hold_s2 & ~evict_pipe_done) | evict_forward_s2;
      park_hold_s3 <= (park_hold_s2 & ~park_release_bit) | park_forward_s2;
      pin_s3 <= pin_s2 | pin_forward_s2;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S3 to S4

  wire [AGENTS-1:0] hit_sharers_s3 = sf_pipe_hit_entry_s3[SF_SHARERS_LSB+:AGENTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4  <= 1'b0;
      credit_s4 <= 1'b0;
    end else begin
      valid_s4  <= valid_s3;
      credit_s4 <= valid_s3 && credit_s3;
    end
  end

  always @(posedge clk) begin
    victim_s4 <= victim_s3;
    recall_s4 <= recall_s3;
    woken_s4 <= woken_s3;
    park_index_s4 <= park_index_s3;
    reserved_s4 <= reserved_s3;
    payload_s4 <= payload_s3;
    vic_buf_s4 <= vic_buf_s3;
    vic_data_s4 <= vic_data_s3;
    line_s4 <= line_s3;
    agent_s4 <= agent_s3;
    trk_hold_s4 <= (trk_hold_s3 & ~trk_pipe_done) | trk_forward_s3;
    evict_hold_s4 <= (evict_hold_s3 & ~evict_pipe_done) | evict_forward_s3;
    park_hold_s4 <= (park_hold_s3 & ~park_release_bit) | park_forward_s3;
    hit_s4 <= sf_pipe_hit_s3;
    hit_way_s4 <= sf_pipe_hit_way_s3;
    hit_state_s4 <= sf_pipe_hit_entry_s3[SF_STATE_LSB+:SF_STATE_W];
    hit_sharers_s4 <= hit_sharers_s3;
    owner_s4 <= encode_agent(hit_sharers_s3);
    victim_ok_s4 <= sf_pipe_victim_ok_s3;
    victim_way_s4 <= sf_pipe_victim_way_s3;
    victim_entry_s4 <= sf_pipe_victim_entry_s3;
    tainted_s4 <= sf_pipe_tainted_s3;
    ecc_s4 <= sf_pipe_ecc_s3;
    nearby_s4 <= ras_pipe_nearby_mask[agent_s3];
    occupied_s4 <= sf_pipe_occupied_s3;
  end

  // Occupancy for the recall walk
  assign request_s2_s3 = (valid_s2 && !victim_s2 && !recall_s2) || (valid_s3 && !victim_s3 && !recall_s3);
  assign busy_s2_s3 = valid_s2 || valid_s3;

endmodule
