// Bound assertions for sch_ras

module sch_ras_chk (
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic irq,
    input logic [8:0] irq_status,
    input logic [8:0] irq_enable,
    input logic [3:0] inq_count,
    input logic [3:0] log_count,
    input logic log_push,
    input logic log_full,
    input logic log_pop,
    input logic log_empty,
    input logic write_ctrl,
    input logic ras_mirror_on,
    input logic mout_ras_mirror_on_clear,
    input logic mout_ras_handed_over,
    input logic min_ras_promoted,
    input logic promoted_rise
);

  // APB protocol: setup then access, one access phase
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_psel
      && apb_penable);
  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pready |=> !apb_penable);
  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready);
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable);

  // Flops reset at the first clock edge in reset when the simulation starts from a
  // random state with reset already low, so the checks below start one edge later
  bit reset_edge_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_edge_seen <= 1'b1;

  // No access completes while the registers are held in reset
  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

  // Interrupt is the registered OR of the enabled causes
  a_irq_low_in_reset :
  assert property (@(posedge clk) reset_edge_seen && !rst_n |-> !irq);
  a_irq_matches :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(irq_status & irq_enable)));

  // Queue and log bounds
  a_inq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inq_count <= 4'd8);
  a_log_bound :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= 4'd8);
  a_log_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) log_push |-> !log_full);
  a_log_pop_entry :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop |-> !log_empty);

  // MIRROR_ON: cleared at the sender's request and at the promotion, and never
  // set once the slice has handed over or been promoted
  a_mirror_on_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mout_ras_mirror_on_clear || promoted_rise) && !write_ctrl |=> !ras_mirror_on);
  a_mirror_on_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      mout_ras_handed_over || min_ras_promoted |=> !ras_mirror_on);

endmodule

bind sch_ras sch_ras_chk u_ras_chk (.*);
