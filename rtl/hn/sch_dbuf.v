// Data buffer: 64 lines of two 256-bit beats with a byte mask and poison state per beat.
// Every write goes through a two-stage pipe: W0 picks a writer and updates the mask, W1 writes
// the RAM. A write that does not cover the whole beat reads the beat in W0 and merges in W1,
// because the RAM has no write mask. Reads see every write accepted in W0 up to their own
// cycle, through a one-entry forward of the RAM write port and of a plain W0 write. Poison is
// written in W1 too, and a read reports its line poisoned if either beat holds a poisoned byte.

module sch_dbuf (
    clk,
    rst_n,
    dbuf_pipe_avail,
    dbuf_pipe_avail_dat_wait,
    dbuf_pipe_line,
    pipe_dbuf_alloc_s4,
    pipe_dbuf_alloc_dat_wait_s4,
    dbuf_ing_avail,
    dbuf_ing_line,
    ing_dbuf_want,
    ing_dbuf_alloc,
    trk_dbuf_free,
    mem_dbuf_free,
    ing_dbuf_free,
    egr_dbuf_free,
    trk_dbuf_dat_wait_done,
    dbuf_mem_ar_hold,
    mem_dbuf_wr_valid,
    mem_dbuf_wr_line,
    mem_dbuf_wr_beat,
    mem_dbuf_wr_data,
    mem_dbuf_wr_poison,
    ing_dbuf_wr_valid,
    dbuf_ing_wr_ready,
    ing_dbuf_wr_line,
    ing_dbuf_wr_beat,
    ing_dbuf_wr_data,
    ing_dbuf_wr_be,
    ing_dbuf_wr_merge,
    ing_dbuf_wr_poison,
    amo_dbuf_wr_valid,
    dbuf_amo_wr_ready,
    amo_dbuf_wr_line,
    amo_dbuf_wr_beat,
    amo_dbuf_wr_data,
    amo_dbuf_wr_be,
    egr_dbuf_rd_valid,
    dbuf_egr_rd_ready,
    egr_dbuf_rd_line,
    egr_dbuf_rd_beat,
    dbuf_egr_rd_data,
    dbuf_egr_rd_poison,
    mem_dbuf_rd_valid,
    dbuf_mem_rd_ready,
    mem_dbuf_rd_line,
    mem_dbuf_rd_beat,
    dbuf_mem_rd_data,
    dbuf_mem_rd_poison,
    amo_dbuf_rd_valid,
    dbuf_amo_rd_ready,
    amo_dbuf_rd_line,
    amo_dbuf_rd_beat,
    dbuf_amo_rd_data,
    dbuf_amo_rd_poison
);
  `include "sch_params.vh"

  localparam BEAT_ADDR_W = DBUF_W + BEAT_W;
  localparam COUNT_W = DBUF_W + 1;
  localparam AR_HOLD_LAST = DBUF_AR_HOLD_WAIT - 1;

  input clk;
  input rst_n;

  // Allocation
  output reg dbuf_pipe_avail;
  output reg dbuf_pipe_avail_dat_wait;
  output reg [DBUF_W-1:0] dbuf_pipe_line;
  input pipe_dbuf_alloc_s4;
  input pipe_dbuf_alloc_dat_wait_s4;
  output reg dbuf_ing_avail;
  output reg [DBUF_W-1:0] dbuf_ing_line;
  input ing_dbuf_want;
  input ing_dbuf_alloc;

  // Release
  input [DBUF_LINES-1:0] trk_dbuf_free;
  input [DBUF_LINES-1:0] mem_dbuf_free;
  input [DBUF_LINES-1:0] ing_dbuf_free;
  input [DBUF_LINES-1:0] egr_dbuf_free;
  input [DBUF_LINES-1:0] trk_dbuf_dat_wait_done;

  // No new memory reads while DAT in has waited too long
  output reg dbuf_mem_ar_hold;

  // Memory read data, never refused
  input mem_dbuf_wr_valid;
  input [DBUF_W-1:0] mem_dbuf_wr_line;
  input [BEAT_W-1:0] mem_dbuf_wr_beat;
  input [DATA_W-1:0] mem_dbuf_wr_data;
  input mem_dbuf_wr_poison;

  // DAT in
  input ing_dbuf_wr_valid;
  output dbuf_ing_wr_ready;
  input [DBUF_W-1:0] ing_dbuf_wr_line;
  input [BEAT_W-1:0] ing_dbuf_wr_beat;
  input [DATA_W-1:0] ing_dbuf_wr_data;
  input [BEAT_BYTES-1:0] ing_dbuf_wr_be;
  input ing_dbuf_wr_merge;
  input ing_dbuf_wr_poison;

  // AMO result
  input amo_dbuf_wr_valid;
  output dbuf_amo_wr_ready;
  input [DBUF_W-1:0] amo_dbuf_wr_line;
  input [BEAT_W-1:0] amo_dbuf_wr_beat;
  input [DATA_W-1:0] amo_dbuf_wr_data;
  input [BEAT_BYTES-1:0] amo_dbuf_wr_be;

  // Read ports
  input egr_dbuf_rd_valid;
  output dbuf_egr_rd_ready;
  input [DBUF_W-1:0] egr_dbuf_rd_line;
  input [BEAT_W-1:0] egr_dbuf_rd_beat;
  output [DATA_W-1:0] dbuf_egr_rd_data;
  output dbuf_egr_rd_poison;
  input mem_dbuf_rd_valid;
  output dbuf_mem_rd_ready;
  input [DBUF_W-1:0] mem_dbuf_rd_line;
  input [BEAT_W-1:0] mem_dbuf_rd_beat;
  output [DATA_W-1:0] dbuf_mem_rd_data;
  output dbuf_mem_rd_poison;
  input amo_dbuf_rd_valid;
  output dbuf_amo_rd_ready;
  input [DBUF_W-1:0] amo_dbuf_rd_line;
  input [BEAT_W-1:0] amo_dbuf_rd_beat;
  output [DATA_W-1:0] dbuf_amo_rd_data;
  output dbuf_amo_rd_poison;

  integer i;

  // Line state
  reg [DBUF_LINES-1:0] dbuf_free_q;
  reg [DBUF_LINES-1:0] dbuf_dat_wait_q;
  reg [BEAT_BYTES-1:0] dbuf_mask_q[0:DBUF_BEATS-1];
  reg [DBUF_BEATS-1:0] dbuf_fill_poison_q;
  reg [DBUF_BEATS-1:0] dbuf_mark_poison_q;

  // Allocation and release
  wire dbuf_alloc_a = pipe_dbuf_alloc_s4;
  wire dbuf_alloc_b = ing_dbuf_alloc;
  // Decoders are gated compares rather than shifts, so an index not yet written stays harmless
  genvar g;
  wire [DBUF_LINES-1:0] dbuf_alloc_a_vec;
  generate
    for (g = 0; g < DBUF_LINES; g = g + 1) begin : g_alloc_a
      localparam [DBUF_W-1:0] INDEX = g;
      assign dbuf_alloc_a_vec[g] = dbuf_alloc_a && (dbuf_pipe_line == INDEX);
    end
  endgenerate
  wire [DBUF_LINES-1:0] dbuf_alloc_b_vec;
  generate
    for (g = 0; g < DBUF_LINES; g = g + 1) begin : g_alloc_b
      localparam [DBUF_W-1:0] INDEX = g;
      assign dbuf_alloc_b_vec[g] = dbuf_alloc_b && (dbuf_ing_line == INDEX);
    end
  endgenerate
  wire [DBUF_LINES-1:0] dbuf_release = trk_dbuf_free | mem_dbuf_free | ing_dbuf_free | egr_dbuf_free;
  wire [DBUF_LINES-1:0] dbuf_free_next = (dbuf_free_q & ~dbuf_alloc_a_vec & ~dbuf_alloc_b_vec) |
      dbuf_release;

  // The new dat_wait line is added after the count so that S4 timing stays off the adder
  wire [DBUF_LINES-1:0] dbuf_dat_wait_kept = dbuf_dat_wait_q & ~trk_dbuf_dat_wait_done &
      ~dbuf_release;
  wire dbuf_dat_wait_add = dbuf_alloc_a && pipe_dbuf_alloc_dat_wait_s4;
  wire [DBUF_LINES-1:0] dbuf_dat_wait_next = dbuf_dat_wait_kept |
      (dbuf_dat_wait_add ? dbuf_alloc_a_vec : {DBUF_LINES{1'b0}});

  reg [COUNT_W-1:0] dbuf_dat_wait_kept_count;
  reg [DBUF_W-1:0] dbuf_low_free;
  reg [DBUF_W-1:0] dbuf_high_free;
  always @(*) begin
    dbuf_dat_wait_kept_count = {COUNT_W{1'b0}};
    dbuf_low_free = {DBUF_W{1'b0}};
    dbuf_high_free = {DBUF_W{1'b0}};
    for (i = 0; i < DBUF_LINES; i = i + 1) begin
      dbuf_dat_wait_kept_count = dbuf_dat_wait_kept_count +
          {{(COUNT_W - 1) {1'b0}}, dbuf_dat_wait_kept[i]};
      if (dbuf_free_next[DBUF_LINES-1-i]) begin
        dbuf_low_free = DBUF_LINES[DBUF_W-1:0] - 1'b1 - i[DBUF_W-1:0];
      end
      if (dbuf_free_next[i]) begin
        dbuf_high_free = i[DBUF_W-1:0];
      end
    end
  end

  wire dbuf_any_free = |dbuf_free_next;
  wire dbuf_cap_left = dbuf_dat_wait_add ?
      (dbuf_dat_wait_kept_count < DBUF_DAT_WAIT_MAX - 1) :
      (dbuf_dat_wait_kept_count < DBUF_DAT_WAIT_MAX);

  // Port A takes the lowest free line and port B the highest, so B needs two free lines. While
  // ingress waits for a line with beat 1 of a victim at the head of DAT in, a last free line is
  // kept for port B, because the pipe could otherwise take every line as it frees and stall DAT in.
  wire dbuf_one_free = dbuf_any_free && (dbuf_low_free == dbuf_high_free);
  wire dbuf_ing_first = ing_dbuf_want && dbuf_one_free;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_free_q <= {DBUF_LINES{1'b1}};
      dbuf_dat_wait_q <= {DBUF_LINES{1'b0}};
      dbuf_pipe_avail <= 1'b0;
      dbuf_pipe_avail_dat_wait <= 1'b0;
      dbuf_pipe_line <= {DBUF_W{1'b0}};
      dbuf_ing_avail <= 1'b0;
      dbuf_ing_line <= {DBUF_W{1'b0}};
    end else begin
      dbuf_free_q <= dbuf_free_next;
      dbuf_dat_wait_q <= dbuf_dat_wait_next;
      dbuf_pipe_avail <= dbuf_any_free && !dbuf_ing_first;
      dbuf_pipe_avail_dat_wait <= dbuf_any_free && !dbuf_ing_first && dbuf_cap_left;
      dbuf_pipe_line <= dbuf_low_free;
      dbuf_ing_avail <= dbuf_any_free && (!dbuf_one_free || ing_dbuf_want);
      dbuf_ing_line <= dbuf_high_free;
    end
  end

  // Read port choice
  wire dbuf_rd_any = egr_dbuf_rd_valid || mem_dbuf_rd_valid || amo_dbuf_rd_valid;
  wire [BEAT_ADDR_W-1:0] dbuf_rd_addr = egr_dbuf_rd_valid ? {egr_dbuf_rd_line, egr_dbuf_rd_beat} :
      mem_dbuf_rd_valid ? {mem_dbuf_rd_line, mem_dbuf_rd_beat} :
      {amo_dbuf_rd_line, amo_dbuf_rd_beat};

  // W0 mask lookups
  wire [BEAT_ADDR_W-1:0] dbuf_mem_addr = {mem_dbuf_wr_line, mem_dbuf_wr_beat};
  wire [BEAT_ADDR_W-1:0] dbuf_ing_addr = {ing_dbuf_wr_line, ing_dbuf_wr_beat};
  wire [BEAT_ADDR_W-1:0] dbuf_amo_addr = {amo_dbuf_wr_line, amo_dbuf_wr_beat};
  wire [BEAT_BYTES-1:0] dbuf_mem_mask = dbuf_mask_q[dbuf_mem_addr];
  wire [BEAT_BYTES-1:0] dbuf_ing_mask = dbuf_mask_q[dbuf_ing_addr];

  // Memory data fills only bytes not yet written and leaves the mask alone, because it is
  // older than any data the agents sent
  wire [BEAT_BYTES-1:0] dbuf_mem_be = ~dbuf_mem_mask;
  wire [BEAT_BYTES-1:0] dbuf_ing_be = ing_dbuf_wr_merge ? (ing_dbuf_wr_be & ~dbuf_ing_mask) :
      ing_dbuf_wr_be;
  wire dbuf_mem_rmw = (|dbuf_mem_be) && !(&dbuf_mem_be);
  wire dbuf_ing_rmw = (|dbuf_ing_be) && !(&dbuf_ing_be);
  wire dbuf_amo_rmw = (|amo_dbuf_wr_be) && !(&amo_dbuf_wr_be);

  // W0 choice: memory first, then DAT in, then AMO. A merge needs the read port, and reads
  // take it ahead of DAT in and AMO merges, except for a DAT-in merge under the AR hold.
  wire dbuf_ing_rd_first = dbuf_mem_ar_hold && ing_dbuf_wr_valid && !mem_dbuf_wr_valid &&
      dbuf_ing_rmw;
  wire dbuf_rd_port_taken = (mem_dbuf_wr_valid && dbuf_mem_rmw) || dbuf_ing_rd_first;
  assign dbuf_ing_wr_ready = !mem_dbuf_wr_valid &&
      (dbuf_mem_ar_hold || !(dbuf_ing_rmw && dbuf_rd_any));
  assign dbuf_amo_wr_ready = !mem_dbuf_wr_valid && !ing_dbuf_wr_valid &&
      !(dbuf_amo_rmw && dbuf_rd_any);
  wire dbuf_ing_take = ing_dbuf_wr_valid && dbuf_ing_wr_ready;
  wire dbuf_amo_take = amo_dbuf_wr_valid && dbuf_amo_wr_ready;

  wire dbuf_w0_valid = mem_dbuf_wr_valid || dbuf_ing_take || dbuf_amo_take;
  wire [BEAT_ADDR_W-1:0] dbuf_w0_addr = mem_dbuf_wr_valid ? dbuf_mem_addr :
      dbuf_ing_take ? dbuf_ing_addr : dbuf_amo_addr;
  wire [DATA_W-1:0] dbuf_w0_data = mem_dbuf_wr_valid ? mem_dbuf_wr_data :
      dbuf_ing_take ? ing_dbuf_wr_data : amo_dbuf_wr_data;
  wire [BEAT_BYTES-1:0] dbuf_w0_be = mem_dbuf_wr_valid ? dbuf_mem_be :
      dbuf_ing_take ? dbuf_ing_be : amo_dbuf_wr_be;
  wire dbuf_w0_rmw = mem_dbuf_wr_valid ? dbuf_mem_rmw : dbuf_ing_take ? dbuf_ing_rmw : dbuf_amo_rmw;
  wire dbuf_w0_plain = dbuf_w0_valid && (&dbuf_w0_be);
  wire dbuf_w0_line_mark = dbuf_ing_take || dbuf_amo_take;
  wire [BEAT_BYTES-1:0] dbuf_w0_offered = dbuf_ing_take ? ing_dbuf_wr_be : amo_dbuf_wr_be;

  // AR hold
  // Memory data cannot wait, so a long run of R beats would keep the head of DAT in off W0 for
  // as long as reads keep coming. Once the head has been refused DBUF_AR_HOLD_WAIT cycles, sch_mem
  // issues no new read until the head is written. The reads already issued then drain, and the
  // head goes in the first cycle without a memory beat.
  reg [DBUF_AR_HOLD_W-1:0] dbuf_ing_wait_q;
  wire dbuf_ing_refused = ing_dbuf_wr_valid && !dbuf_ing_wr_ready;
  wire dbuf_ing_wait_full = (dbuf_ing_wait_q == AR_HOLD_LAST[DBUF_AR_HOLD_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_ing_wait_q  <= {DBUF_AR_HOLD_W{1'b0}};
      dbuf_mem_ar_hold <= 1'b0;
    end else begin
      if (!dbuf_ing_refused) begin
        dbuf_ing_wait_q <= {DBUF_AR_HOLD_W{1'b0}};
      end else if (!dbuf_ing_wait_full) begin
        dbuf_ing_wait_q <= dbuf_ing_wait_q + 1'b1;
      end
      dbuf_mem_ar_hold <= dbuf_ing_refused && (dbuf_mem_ar_hold || dbuf_ing_wait_full);
    end
  end

  // Read port grants
  assign dbuf_egr_rd_ready = !dbuf_rd_port_taken;
  assign dbuf_mem_rd_ready = !dbuf_rd_port_taken && !egr_dbuf_rd_valid;
  assign dbuf_amo_rd_ready = !dbuf_rd_port_taken && !egr_dbuf_rd_valid && !mem_dbuf_rd_valid;
  wire dbuf_rd_take = dbuf_rd_any && !dbuf_rd_port_taken;
  wire dbuf_w0_read = dbuf_w0_valid && dbuf_w0_rmw;

  // W1 stage
  reg dbuf_w1_valid;
  reg dbuf_w1_rmw;
  reg [BEAT_ADDR_W-1:0] dbuf_w1_addr;
  reg [DATA_W-1:0] dbuf_w1_data;
  reg [BEAT_BYTES-1:0] dbuf_w1_be;

  // RAM and forward
  wire [DATA_W-1:0] dbuf_ram_rdata;
  reg dbuf_fwd_hit;
  reg [DATA_W-1:0] dbuf_fwd_data;
  wire [DATA_W-1:0] dbuf_rd_view = dbuf_fwd_hit ? dbuf_fwd_data : dbuf_ram_rdata;

  reg [DATA_W-1:0] dbuf_merged;
  always @(*) begin
    for (i = 0; i < BEAT_BYTES; i = i + 1) begin
      dbuf_merged[i*8+:8] = dbuf_w1_be[i] ? dbuf_w1_data[i*8+:8] : dbuf_rd_view[i*8+:8];
    end
  end

  wire dbuf_ram_we = dbuf_w1_valid && (|dbuf_w1_be);
  wire [DATA_W-1:0] dbuf_ram_wdata = dbuf_w1_rmw ? dbuf_merged : dbuf_w1_data;
  wire dbuf_ram_re = dbuf_w0_read || dbuf_rd_take;
  wire [BEAT_ADDR_W-1:0] dbuf_ram_raddr = dbuf_w0_read ? dbuf_w0_addr : dbuf_rd_addr;

  sch_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DBUF_BEATS)
  ) u_ram (
      .clk  (clk),
      .re   (dbuf_ram_re),
      .raddr(dbuf_ram_raddr),
      .rdata(dbuf_ram_rdata),
      .we   (dbuf_ram_we),
      .waddr(dbuf_w1_addr),
      .wdata(dbuf_ram_wdata)
  );

  // A plain write in W0 is newer than the W1 write, so it wins the forward
  wire dbuf_fwd_w0 = dbuf_w0_plain && (dbuf_w0_addr == dbuf_ram_raddr);
  wire dbuf_fwd_w1 = dbuf_ram_we && (dbuf_w1_addr == dbuf_ram_raddr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_w1_valid <= 1'b0;
      dbuf_fwd_hit  <= 1'b0;
    end else begin
      dbuf_w1_valid <= dbuf_w0_valid;
      if (dbuf_ram_re) begin
        dbuf_fwd_hit <= dbuf_fwd_w0 || dbuf_fwd_w1;
      end
    end
  end

  always @(posedge clk) begin
    if (dbuf_w0_valid) begin
      dbuf_w1_rmw  <= dbuf_w0_rmw;
      dbuf_w1_addr <= dbuf_w0_addr;
      dbuf_w1_data <= dbuf_w0_data;
      dbuf_w1_be   <= dbuf_w0_be;
    end
    if (dbuf_ram_re) begin
      dbuf_fwd_data <= dbuf_fwd_w0 ? dbuf_w0_data : dbuf_ram_wdata;
    end
  end

  // Beat poison
  // Memory data and an owner's merged data fill every byte not yet marked, so a fill that writes a
  // byte sets the fill poison of its beat to its own. Other DAT-in writes keep their own poison
  // and clear the fill poison once the beat is marked in full, by the write alone or with the
  // bytes marked before it. The second case needs a mask that no fill has set to all ones, so a
  // merge that leaves unmarked bytes keeps its poison with the marked bytes instead. AMO results
  // leave the poison alone, because an AMO never writes a poisoned beat.
  //
  // The poison bits are written in W1 from the kind, poison and byte enables of the write and the
  // mask that W0 looked up, which keeps the W0 mask lookup off the poison flops. Writes to one beat
  // still go in order, because the mask itself is updated in W0.
  wire [DBUF_W-1:0] dbuf_w0_line = dbuf_w0_addr[BEAT_ADDR_W-1:BEAT_W];
  wire dbuf_w0_fresh = dbuf_alloc_b && (dbuf_w0_line == dbuf_ing_line);
  wire [BEAT_BYTES-1:0] dbuf_w0_old_mask = dbuf_w0_fresh ? {BEAT_BYTES{1'b0}} :
      dbuf_mask_q[dbuf_w0_addr];

  // W1 poison stage
  // Nothing writes a free line, so W0 never meets a pipe allocation of its own line. The update is
  // dropped from the poison bits all the same, because that clear follows every write of its
  // cycle.
  wire dbuf_w0_cleared = dbuf_alloc_a && (dbuf_w0_line == dbuf_pipe_line);
  reg dbuf_w1_mem;
  reg dbuf_w1_ing;
  reg dbuf_w1_cleared;
  reg dbuf_w1_merge;
  reg dbuf_w1_poison;
  reg [BEAT_BYTES-1:0] dbuf_w1_old_mask;
  reg [BEAT_BYTES-1:0] dbuf_w1_offered;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_w1_mem <= 1'b0;
      dbuf_w1_ing <= 1'b0;
      dbuf_w1_cleared <= 1'b0;
    end else begin
      dbuf_w1_mem <= mem_dbuf_wr_valid;
      dbuf_w1_ing <= dbuf_ing_take;
      dbuf_w1_cleared <= dbuf_w0_cleared;
    end
  end

  always @(posedge clk) begin
    if (dbuf_w0_valid) begin
      dbuf_w1_merge <= ing_dbuf_wr_merge;
      dbuf_w1_poison <= mem_dbuf_wr_valid ? mem_dbuf_wr_poison : ing_dbuf_wr_poison;
      dbuf_w1_old_mask <= dbuf_w0_old_mask;
      dbuf_w1_offered <= ing_dbuf_wr_be;
    end
  end

  // W1 poison terms
  wire dbuf_w1_wrote = |dbuf_w1_be;
  wire dbuf_w1_all = &dbuf_w1_offered;
  wire dbuf_w1_full = &(dbuf_w1_old_mask | dbuf_w1_offered);
  wire dbuf_w1_covered = dbuf_w1_all || (!(&dbuf_w1_old_mask) && dbuf_w1_full);
  wire dbuf_w1_fill = dbuf_w1_mem || (dbuf_w1_ing && dbuf_w1_merge && dbuf_w1_full);
  wire dbuf_w1_over = dbuf_w1_ing && !dbuf_w1_merge;
  wire dbuf_w1_merge_mark = dbuf_w1_ing && dbuf_w1_merge && !dbuf_w1_full;
  wire dbuf_w1_ing_poison = dbuf_w1_poison && dbuf_w1_wrote;
  wire dbuf_fill_write = (dbuf_w1_fill && dbuf_w1_wrote) || (dbuf_w1_over && dbuf_w1_covered);
  wire dbuf_fill_value = dbuf_w1_poison && (dbuf_w1_mem || dbuf_w1_merge);
  wire dbuf_mark_write = (dbuf_w1_over && (dbuf_w1_all || dbuf_w1_ing_poison)) ||
      (dbuf_w1_merge_mark && dbuf_w1_ing_poison);
  wire dbuf_mark_value = dbuf_w1_ing_poison;
  wire dbuf_fill_store = dbuf_fill_write && !dbuf_w1_cleared;
  wire dbuf_mark_store = dbuf_mark_write && !dbuf_w1_cleared;
  wire [DBUF_W-1:0] dbuf_w1_line = dbuf_w1_addr[BEAT_ADDR_W-1:BEAT_W];

  // Read poison
  // A read must see every W0 write up to its own cycle, and the last of them reaches the poison
  // bits only in the cycle after. The read therefore takes the bits of its beats with the W1
  // update of its cycle, and the port applies the W1 update of the next cycle to them. Both
  // steps start from flops, so no W0 mask lookup reaches the read's poison.
  reg [BEATS-1:0] dbuf_rd_fill_now;
  reg [BEATS-1:0] dbuf_rd_mark_now;
  reg [BEATS-1:0] dbuf_rd_fill_q;
  reg [BEATS-1:0] dbuf_rd_mark_q;
  reg [DBUF_W-1:0] dbuf_rd_line_q;
  reg [BEATS-1:0] dbuf_rd_fill_late;
  reg [BEATS-1:0] dbuf_rd_mark_late;
  reg dbuf_rd_beat_hit;
  reg dbuf_rd_late_hit;
  wire [DBUF_W-1:0] dbuf_rd_line = dbuf_rd_addr[BEAT_ADDR_W-1:BEAT_W];
  wire dbuf_w1_rd_hit = dbuf_w1_line == dbuf_rd_line;
  wire dbuf_w1_late_hit = dbuf_w1_line == dbuf_rd_line_q;
  always @(*) begin
    for (i = 0; i < BEATS; i = i + 1) begin
      dbuf_rd_beat_hit = dbuf_w1_rd_hit && (dbuf_w1_addr[BEAT_W-1:0] == i[BEAT_W-1:0]);
      dbuf_rd_fill_now[i] = (dbuf_rd_beat_hit && dbuf_fill_store) ? dbuf_fill_value :
          dbuf_fill_poison_q[{dbuf_rd_line, i[BEAT_W-1:0]}];
      dbuf_rd_mark_now[i] = (dbuf_rd_beat_hit && dbuf_mark_store) ? dbuf_mark_value :
          dbuf_mark_poison_q[{dbuf_rd_line, i[BEAT_W-1:0]}];
      dbuf_rd_late_hit = dbuf_w1_late_hit && (dbuf_w1_addr[BEAT_W-1:0] == i[BEAT_W-1:0]);
      dbuf_rd_fill_late[i] = (dbuf_rd_late_hit && dbuf_fill_write) ? dbuf_fill_value :
          dbuf_rd_fill_q[i];
      dbuf_rd_mark_late[i] = (dbuf_rd_late_hit && dbuf_mark_write) ? dbuf_mark_value :
          dbuf_rd_mark_q[i];
    end
  end
  wire dbuf_rd_poison = (|dbuf_rd_fill_late) || (|dbuf_rd_mark_late);

  // Mask follows W0 and poison follows W1. Allocation clears come after the W1 update, which may
  // belong to the old use of the line. Ingress writes beat 1 of a victim in the cycle it takes
  // the line, so that W0 write starts from an empty mask and its poison lands in the next cycle,
  // after the clear. A pipe allocation clears the mask last.
  always @(posedge clk) begin
    if (dbuf_rd_take) begin
      dbuf_rd_fill_q <= dbuf_rd_fill_now;
      dbuf_rd_mark_q <= dbuf_rd_mark_now;
      dbuf_rd_line_q <= dbuf_rd_line;
    end
    if (dbuf_fill_store) begin
      dbuf_fill_poison_q[dbuf_w1_addr] <= dbuf_fill_value;
    end
    if (dbuf_mark_store) begin
      dbuf_mark_poison_q[dbuf_w1_addr] <= dbuf_mark_value;
    end
    if (dbuf_alloc_b) begin
      for (i = 0; i < BEATS; i = i + 1) begin
        dbuf_fill_poison_q[{dbuf_ing_line, i[BEAT_W-1:0]}] <= 1'b0;
        dbuf_mark_poison_q[{dbuf_ing_line, i[BEAT_W-1:0]}] <= 1'b0;
        dbuf_mask_q[{dbuf_ing_line, i[BEAT_W-1:0]}] <= {BEAT_BYTES{1'b0}};
      end
    end
    if (dbuf_w0_line_mark) begin
      dbuf_mask_q[dbuf_w0_addr] <= dbuf_w0_old_mask | dbuf_w0_offered;
    end
    if (dbuf_alloc_a) begin
      for (i = 0; i < BEATS; i = i + 1) begin
        dbuf_fill_poison_q[{dbuf_pipe_line, i[BEAT_W-1:0]}] <= 1'b0;
        dbuf_mark_poison_q[{dbuf_pipe_line, i[BEAT_W-1:0]}] <= 1'b0;
        dbuf_mask_q[{dbuf_pipe_line, i[BEAT_W-1:0]}] <= {BEAT_BYTES{1'b0}};
      end
    end
  end

  // Read data, one shared bus
  assign dbuf_egr_rd_data   = dbuf_rd_view;
  assign dbuf_mem_rd_data   = dbuf_rd_view;
  assign dbuf_amo_rd_data   = dbuf_rd_view;
  assign dbuf_egr_rd_poison = dbuf_rd_poison;
  assign dbuf_mem_rd_poison = dbuf_rd_poison;
  assign dbuf_amo_rd_poison = dbuf_rd_poison;

endmodule
