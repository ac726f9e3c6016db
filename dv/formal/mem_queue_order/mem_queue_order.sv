// Memory master class queues: each class picks its oldest slot that is not blocked
module mem_queue_order #(
    parameter int SLOTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push_a_valid,
    input logic [$clog2(SLOTS)-1:0] push_a_slot,
    input logic push_a_mirror,
    input logic push_b_valid,
    input logic [$clog2(SLOTS)-1:0] push_b_slot,
    input logic push_b_mirror,
    input logic pop_valid,
    input logic pop_mirror,
    input logic [SLOTS-1:0] blocked
);
  localparam int SLOT_W = $clog2(SLOTS);

  logic [SLOTS-1:0] push_a;
  logic [SLOTS-1:0] push_b;
  logic [SLOTS-1:0] pop;
  logic [SLOTS-1:0] home_queued;
  logic [SLOTS-1:0] mirror_queued;
  logic [SLOTS-1:0] home_pick;
  logic [SLOTS-1:0] mirror_pick;

  assign push_a = push_a_valid ? SLOTS'(1) << push_a_slot : '0;
  assign push_b = push_b_valid ? SLOTS'(1) << push_b_slot : '0;
  assign pop = !pop_valid ? '0 : pop_mirror ? mirror_pick : home_pick;

  sch_mem_queue #(
      .SLOTS(SLOTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .push_a(push_a),
      .push_a_mirror(push_a_mirror),
      .push_b(push_b),
      .push_b_mirror(push_b_mirror),
      .pop(pop),
      .blocked(blocked),
      .home_queued(home_queued),
      .mirror_queued(mirror_queued),
      .home_pick(home_pick),
      .mirror_pick(mirror_pick)
  );

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // The users push only free slots, two different ones, and pop only a picked one
  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n) begin
      assume (((push_a | push_b) & (home_queued | mirror_queued)) == '0);
      assume (!(push_a_valid && push_b_valid && push_a_slot == push_b_slot));
    end
  end

  // Reference: the class of each slot, and for one pair of slots chosen by the solver, whether
  // watch_i joined before watch_j
  logic [SLOTS-1:0] home_model;
  logic [SLOTS-1:0] mirror_model;
  logic [SLOT_W-1:0] watch_i;
  logic [SLOT_W-1:0] watch_j;
  logic i_first;
  always_ff @(posedge clk) begin
    watch_i <= watch_i;
    watch_j <= watch_j;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_model <= '0;
      mirror_model <= '0;
      i_first <= 1'b0;
    end else begin
      home_model <= (home_model & ~pop) | (push_a_mirror ? '0 : push_a) | (push_b_mirror ? '0 : push_b);
      mirror_model <= (mirror_model & ~pop) | (push_a_mirror ? push_a : '0) |
          (push_b_mirror ? push_b : '0);
      if (push_a[watch_i] && push_b[watch_j]) i_first <= 1'b1;
      else if (push_a[watch_j] && push_b[watch_i]) i_first <= 1'b0;
      else if (push_a[watch_i] || push_b[watch_i]) i_first <= 1'b0;
      else if (push_a[watch_j] || push_b[watch_j]) i_first <= 1'b1;
    end
  end

  logic [SLOTS-1:0] queued;
  logic [SLOTS-1:0] home_eligible;
  logic [SLOTS-1:0] mirror_eligible;
  assign queued = home_model | mirror_model;
  assign home_eligible = home_model & ~blocked;
  assign mirror_eligible = mirror_model & ~blocked;

  // Each class picks one eligible slot when it has any, and never watch_j while an older
  // watch_i of its class is eligible. With the pair free, that is the oldest eligible slot.
  always_comb begin
    if (rst_n) begin
      assert (home_queued == home_model && mirror_queued == mirror_model);
      assert ((home_model & mirror_model) == '0);
      assert ((home_pick & ~home_eligible) == '0 && (home_pick & (home_pick - 1'b1)) == '0);
      assert ((mirror_pick & ~mirror_eligible) == '0 && (mirror_pick & (mirror_pick - 1'b1)) == '0);
      assert ((home_eligible == '0) == (home_pick == '0));
      assert ((mirror_eligible == '0) == (mirror_pick == '0));
      if (watch_i != watch_j && i_first) begin
        if (home_eligible[watch_i] && home_eligible[watch_j]) assert (!home_pick[watch_j]);
        if (mirror_eligible[watch_i] && mirror_eligible[watch_j]) assert (!mirror_pick[watch_j]);
      end
    end
  end

  // Helpers for the induction: the matrix orders the queued slots totally, as the pair says
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < SLOTS; p++) begin
        assert (!dut.older_q[p][p]);
        for (int q = 0; q < SLOTS; q++) begin
          if (p != q && queued[p] && queued[q]) begin
            assert (dut.older_q[p][q] != dut.older_q[q][p]);
            for (int r = 0; r < SLOTS; r++) begin
              if (r != p && r != q && queued[r] && dut.older_q[p][q] && dut.older_q[q][r])
                assert (dut.older_q[p][r]);
            end
          end
        end
      end
      if (watch_i != watch_j && queued[watch_i] && queued[watch_j])
        assert (i_first == dut.older_q[watch_j][watch_i]);
    end
  end
endmodule
