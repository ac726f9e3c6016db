// Snoop filter checker, bound into every sch_sf

module sch_sf_chk #(
    parameter int SF_SETS = 2048,
    parameter int SF_WAYS = 16,
    parameter int WAY_W = 4,
    parameter int SF_BANKS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic sf_init_done,
    input logic pipe_sf_lookup_s1,
    input logic sf_pipe_stall_s1,
    input logic pipe_sf_hold_s2,
    input logic valid_s2,
    input logic valid_s3,
    input logic valid_s4,
    input logic [$clog2(SF_SETS)-1:0] set_s3,
    input logic [$clog2(SF_SETS)-1:0] set_s4,
    input logic [SF_WAYS-1:0] pipe_sf_pin_s3,
    input logic [SF_WAYS-1:0] broken_s3,
    input logic [SF_WAYS-1:0] empty_s3,
    input logic pipe_sf_recall_s3,
    input logic [SF_WAYS-1:0] hit_ways_s3,
    input logic sf_pipe_victim_ok_s3,
    input logic [WAY_W-1:0] sf_pipe_victim_way_s3,
    input logic sf_pipe_ecc_s3,
    input logic pipe_sf_write_s4,
    input logic pipe_sf_scrub_s4,
    input logic [WAY_W-1:0] pipe_sf_way_s4,
    input logic [SF_WAYS-1:0] broken_s4,
    input logic [SF_BANKS-1:0] bank_read,
    input logic [SF_BANKS-1:0] bank_drain,
    input logic [SF_BANKS-1:0] posted_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Pipe side
  a_lookup_after_init :
  assert property (pipe_sf_lookup_s1 |-> sf_init_done)
  else $error("sch_sf: lookup before the clear walk ended");

  a_no_take_while_held :
  assert property (valid_s2 && pipe_sf_hold_s2 |-> !(pipe_sf_lookup_s1 && !sf_pipe_stall_s1))
  else $error("sch_sf: lookup taken while S2 holds");

  a_s3_s4_sets_differ :
  assert property (valid_s3 && valid_s4 |-> set_s3 != set_s4)
  else $error("sch_sf: S3 and S4 hold the same set");

  a_write_has_header :
  assert property (pipe_sf_write_s4 |-> valid_s4)
  else $error("sch_sf: S4 write without a header");

  a_ecc_written_back :
  assert property (valid_s3 && sf_pipe_ecc_s3 |=> pipe_sf_write_s4)
  else $error("sch_sf: ECC error reported but the row was not written back");

  a_write_live_way :
  assert property (pipe_sf_write_s4 && !pipe_sf_scrub_s4 |-> !broken_s4[pipe_sf_way_s4])
  else $error("sch_sf: entry written to a BROKEN way");

  // Lookup results
  a_hit_unique :
  assert property (valid_s3 |-> $onehot0(hit_ways_s3))
  else $error("sch_sf: more than one way hits");

  a_victim_free :
  assert property (sf_pipe_victim_ok_s3 |->
      !pipe_sf_pin_s3[sf_pipe_victim_way_s3] && !broken_s3[sf_pipe_victim_way_s3])
  else $error("sch_sf: victim way is pinned or BROKEN");

  a_recall_victim_valid :
  assert property (sf_pipe_victim_ok_s3 && pipe_sf_recall_s3 |-> !empty_s3[sf_pipe_victim_way_s3])
  else $error("sch_sf: recall victim way is invalid");

  a_recall_none_left :
  assert property (valid_s3 && pipe_sf_recall_s3 && !sf_pipe_victim_ok_s3
      |-> (~empty_s3 & ~broken_s3 & ~pipe_sf_pin_s3) == '0)
  else $error("sch_sf: recall found no victim with a valid way free");

  a_stall_only_for_write :
  assert property (sf_pipe_stall_s1 && sf_init_done |-> pipe_sf_write_s4)
  else $error("sch_sf: S1 stalled without an S4 write");

  // Banks
  for (genvar b = 0; b < SF_BANKS; b++) begin : g_bank
    a_drain_when_idle :
    assert property (sf_init_done && posted_valid[b] && !bank_read[b] |-> bank_drain[b])
    else $error("sch_sf: bank %0d idle with a full posted buffer", b);

    a_one_access :
    assert property (!(bank_read[b] && bank_drain[b]))
    else $error("sch_sf: bank %0d read and drained in one cycle", b);
  end

endmodule

bind sch_sf sch_sf_chk #(
    .SF_SETS (SF_SETS),
    .SF_WAYS (SF_WAYS),
    .WAY_W   (WAY_W),
    .SF_BANKS(SF_BANKS)
) u_sch_sf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sf_init_done(sf_init_done),
    .pipe_sf_lookup_s1(pipe_sf_lookup_s1),
    .sf_pipe_stall_s1(sf_pipe_stall_s1),
    .pipe_sf_hold_s2(pipe_sf_hold_s2),
    .valid_s2(valid_s2),
    .valid_s3(valid_s3),
    .valid_s4(valid_s4),
    .set_s3(set_s3),
    .set_s4(set_s4),
    .pipe_sf_pin_s3(pipe_sf_pin_s3),
    .broken_s3(broken_s3),
    .empty_s3(empty_s3),
    .pipe_sf_recall_s3(pipe_sf_recall_s3),
    .hit_ways_s3(hit_ways_s3),
    .sf_pipe_victim_ok_s3(sf_pipe_victim_ok_s3),
    .sf_pipe_victim_way_s3(sf_pipe_victim_way_s3),
    .sf_pipe_ecc_s3(sf_pipe_ecc_s3),
    .pipe_sf_write_s4(pipe_sf_write_s4),
    .pipe_sf_scrub_s4(pipe_sf_scrub_s4),
    .pipe_sf_way_s4(pipe_sf_way_s4),
    .broken_s4(broken_s4),
    .bank_read(bank_read),
    .bank_drain(bank_drain),
    .posted_valid(posted_valid)
);
