// Park list: a parked header is offered only once every older header of its line has left
module park_order (
    clk,
    rst_n,
    park_valid,
    park_line,
    park_hold,
    park_holder,
    repark_valid,
    repark_holder,
    park_wait,
    repark_wait,
    wait_short,
    resource_free,
    release_valid,
    release_next_hold,
    release_next_holder,
    done_xid,
    pick_take,
    s4_index
);
  `include "sch_params.vh"

  input logic clk;
  input logic rst_n;
  input logic park_valid;
  input logic [LINE_ADDR_W-1:0] park_line;
  input logic park_hold;
  input logic [XID_W-1:0] park_holder;
  input logic repark_valid;
  input logic [XID_W-1:0] repark_holder;
  input logic park_wait;
  input logic repark_wait;
  input logic [SHORT_W-1:0] wait_short;
  input logic [SHORT_W-1:0] resource_free;
  input logic release_valid;
  input logic release_next_hold;
  input logic [XID_W-1:0] release_next_holder;
  input logic [XIDS-1:0] done_xid;
  input logic pick_take;
  input logic [PARK_W-1:0] s4_index;

  localparam int N = PARK_ENTRIES;

  logic park_has_prev;
  logic [PARK_W-1:0] park_prev;
  logic [PARK_W-1:0] park_index;
  logic pick_valid;
  logic [PARK_W-1:0] pick_index;
  logic [N-1:0] entry_valid;
  logic [N-1:0] entry_tail;
  logic [N*LINE_ADDR_W-1:0] entry_lines;
  logic free_valid;
  logic [PARK_W-1:0] free_index;

  sch_pipe_park #(
      .PAYLOAD_W(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .park_valid(park_valid),
      .park_payload(1'b0),
      .park_line(park_line),
      .park_has_prev(park_has_prev),
      .park_prev(park_prev),
      .park_hold(park_hold),
      .park_holder(park_holder),
      .park_index(park_index),
      .repark_valid(repark_valid),
      .repark_index(s4_index),
      .repark_holder(repark_holder),
      .park_wait(park_wait),
      .repark_wait(repark_wait),
      .wait_short(wait_short),
      .resource_free(resource_free),
      .release_valid(release_valid),
      .release_index(s4_index),
      .release_next_hold(release_next_hold),
      .release_next_holder(release_next_holder),
      .done_xid(done_xid),
      .pick_take(pick_take),
      .pick_valid(pick_valid),
      .pick_index(pick_index),
      .pick_payload(),
      .pick_line(),
      .entry_valid(entry_valid),
      .entry_tail(entry_tail),
      .entry_lines(entry_lines),
      .free_valid(free_valid),
      .free_index(free_index),
      .entry_count(),
      .claim_valid(),
      .claim_index(),
      .claim_short()
  );

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  function automatic logic [LINE_ADDR_W-1:0] line_of(input int entry);
    line_of = entry_lines[entry*LINE_ADDR_W+:LINE_ADDR_W];
  endfunction

  // The tail of the new header's line, which the pipe links it behind
  logic tail_found;
  logic [PARK_W-1:0] tail_index;
  always_comb begin
    tail_found = 1'b0;
    tail_index = '0;
    for (int i = 0; i < N; i++) begin
      if (entry_valid[i] && entry_tail[i] && line_of(i) == park_line) begin
        tail_found = 1'b1;
        tail_index = PARK_W'(i);
      end
    end
  end
  assign park_has_prev = tail_found;
  assign park_prev = tail_index;
  assign park_index = free_index;

  // Entries older than each other entry of the same line, and those now in S0 to S4
  logic [N-1:0] in_pipe;
  logic [N-1:0] older[N];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) older[i] <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (release_valid && s4_index == PARK_W'(i)) older[i] <= '0;
        if (park_valid && free_index == PARK_W'(i)) begin
          older[i] <= '0;
          for (int j = 0; j < N; j++) begin
            older[j][i] <= entry_valid[j] && line_of(j) == park_line;
          end
        end
      end
    end
  end

  assign in_pipe = dut.in_pipe_q & entry_valid;

  // One header is in S4 at a time: it parks anew, leaves, or parks again in its own entry
  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n) begin
      assume (park_valid + release_valid + repark_valid <= 1);
      assume (!park_valid || free_valid);
      assume (!(park_wait && park_valid && park_has_prev));
      assume (!pick_take || pick_valid);
      assume (!(release_valid || repark_valid) || in_pipe[s4_index]);
    end
  end

  always_comb begin
    if (rst_n) begin
      // arrival order
      for (int j = 0; j < N; j++) begin
        if (pick_valid && pick_index == PARK_W'(j)) begin
          for (int i = 0; i < N; i++) assert (!(entry_valid[i] && older[i][j]));
        end
      end
      // list shape
      for (int j = 0; j < N; j++) begin
        if (entry_valid[j] && dut.has_prev_q[j]) begin
          assert (entry_valid[dut.prev_q[j]] && older[dut.prev_q[j]][j]);
        end
        for (int i = 0; i < N; i++) begin
          if (i != j && entry_valid[i] && entry_valid[j] && entry_tail[i] && entry_tail[j]) begin
            assert (line_of(i) != line_of(j));
          end
        end
      end
    end
  end
endmodule
