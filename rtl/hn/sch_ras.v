// Registers, error log and interrupts of the slice. Error events from every
// unit are registered, counted by code, and queued in source order into the
// software-visible log. Control registers drive configuration levels and
// one-cycle pulses to the units, and the interrupt is the registered OR of
// the enabled causes.

module sch_ras (
    clk,
    rst_n,
    strap_slice_id,
    strap_partner_id,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    ras_err_valid_in,
    ras_err_event_in,
    sf_ras_init_done,
    mout_ras_mirror_active,
    mout_ras_mirror_draining,
    mout_ras_failover_draining,
    mout_ras_handed_over,
    min_ras_promoted,
    trk_ras_open_trackers,
    mout_ras_mirror_timeout,
    mout_ras_failover_done,
    mout_ras_failover_refused,
    mout_ras_mirror_off_done,
    mout_ras_mirror_on_clear,
    sf_ras_inject_done,
    ras_mirror_on,
    ras_fill_en,
    ras_failover_start,
    ras_mirror_abort,
    ras_nearby_mask,
    ras_progress_timeout,
    ras_rsv_timeout,
    ras_starve_bound,
    ras_mirror_timeout,
    ras_ecc_inject_arm,
    ras_ecc_inject_double,
    ras_ecc_inject_bit_a,
    ras_ecc_inject_bit_b
);
  `include "sch_params.vh"
  `include "sch_regs.vh"

  parameter MIRROR_EN = 1;
  parameter AMO_EN = 1;
  parameter DCT_EN = 1;
  parameter SF_SETS = 2048;

  localparam SET_LOG2 = $clog2(SF_SETS);
  localparam OPEN_TRK_W = 7;
  localparam THRESHOLD_W = 16;
  localparam INQ_DEPTH = 8;
  localparam INQ_PTR_W = 3;
  localparam INQ_CNT_W = 4;
  localparam LOG_CNT_W = 4;
  localparam INC_W = 4;
  localparam COUNT_INDEX_W = 5;

  input clk;
  input rst_n;
  input [SLICE_W-1:0] strap_slice_id;
  input [SLICE_W-1:0] strap_partner_id;
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [APB_ADDR_W-1:0] apb_paddr;
  input [APB_DATA_W-1:0] apb_pwdata;
  output [APB_DATA_W-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;
  output reg irq;
  input [ERR_SRCS-1:0] ras_err_valid_in;
  input [ERR_SRCS*ERR_EVENT_W-1:0] ras_err_event_in;
  input sf_ras_init_done;
  input mout_ras_mirror_active;
  input mout_ras_mirror_draining;
  input mout_ras_failover_draining;
  input mout_ras_handed_over;
  input min_ras_promoted;
  input [OPEN_TRK_W-1:0] trk_ras_open_trackers;
  input mout_ras_mirror_timeout;
  input mout_ras_failover_done;
  input mout_ras_failover_refused;
  input mout_ras_mirror_off_done;
  input mout_ras_mirror_on_clear;
  input sf_ras_inject_done;
  output reg ras_mirror_on;
  output reg ras_fill_en;
  output reg ras_failover_start;
  output reg ras_mirror_abort;
  output reg [AGENTS-1:0] ras_nearby_mask;
  output reg [TIMER_W-1:0] ras_progress_timeout;
  output reg [TIMER_W-1:0] ras_rsv_timeout;
  output reg [TIMER_W-1:0] ras_starve_bound;
  output reg [TIMER_W-1:0] ras_mirror_timeout;
  output reg ras_ecc_inject_arm;
  output reg ras_ecc_inject_double;
  output reg [ECC_BIT_INDEX_W-1:0] ras_ecc_inject_bit_a;
  output reg [ECC_BIT_INDEX_W-1:0] ras_ecc_inject_bit_b;

  integer src;
  integer code;

  wire mirror_built = (MIRROR_EN != 0);

  // ---------------------------------------------------------------------
  // APB decode

  wire apb_access = apb_psel && apb_penable;
  wire apb_write = apb_access && apb_pwrite;
  wire count_window = (apb_paddr >= REG_ERR_COUNT_BASE)
      && (apb_paddr < REG_ERR_COUNT_BASE + 4 * ERR_COUNTERS) && (apb_paddr[1:0] == 2'b00);

  reg mapped;
  always @(*) begin
    case (apb_paddr)
      REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_NEARBY_MASK, REG_PROGRESS_TIMEOUT,
      REG_RSV_TIMEOUT, REG_STARVE_BOUND, REG_MIRROR_TIMEOUT, REG_ERR_THRESHOLD, REG_IRQ_STATUS,
      REG_IRQ_ENABLE, REG_ERRLOG_STATUS, REG_ERRLOG_CODE, REG_ERRLOG_ADDR_LO, REG_ERRLOG_ADDR_HI,
      REG_ERRLOG_POP, REG_FIRST_CODE, REG_FIRST_ADDR_LO, REG_FIRST_ADDR_HI, REG_FIRST_CLEAR,
      REG_ECC_INJECT, REG_ERR_COUNT_CLEAR:
      mapped = 1'b1;
      default: mapped = count_window;
    endcase
  end

  // PSLVERR and the read address are registered in the setup phase, so no
  // path runs from PADDR to the APB outputs. PREADY is the block's own reset,
  // so an access waits while the registers are held in reset.
  wire apb_setup = apb_psel && !apb_penable;
  wire apb_held = apb_access && !apb_pready;
  reg apb_pslverr_q;
  reg apb_read_q;
  reg [APB_ADDR_W-1:0] apb_read_addr_q;

  assign apb_pready  = rst_n;
  assign apb_pslverr = apb_pslverr_q;

  wire write_ctrl = apb_write && (apb_paddr == REG_CTRL);
  wire write_irq_status = apb_write && (apb_paddr == REG_IRQ_STATUS);
  wire write_errlog_status = apb_write && (apb_paddr == REG_ERRLOG_STATUS);
  wire write_errlog_pop = apb_write && (apb_paddr == REG_ERRLOG_POP);
  wire write_first_clear = apb_write && (apb_paddr == REG_FIRST_CLEAR);
  wire write_count_clear = apb_write && (apb_paddr == REG_ERR_COUNT_CLEAR);
  wire write_threshold = apb_write && (apb_paddr == REG_ERR_THRESHOLD);
  wire write_ecc_inject = apb_write && (apb_paddr == REG_ECC_INJECT);

  // ---------------------------------------------------------------------
  // Error events, registered

  reg [ERR_SRCS-1:0] event_valid;
  reg [ERR_EVENT_W-1:0] event_data[0:ERR_SRCS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid <= {ERR_SRCS{1'b0}};
    end else begin
      event_valid <= ras_err_valid_in;
    end
  end

  always @(posedge clk) begin
    for (src = 0; src < ERR_SRCS; src = src + 1) begin
      event_data[src] <= ras_err_event_in[src*ERR_EVENT_W+:ERR_EVENT_W];
    end
  end

  reg [ERR_CODE_W-1:0] event_code[0:ERR_SRCS-1];
  always @(*) begin
    for (src = 0; src < ERR_SRCS; src = src + 1) begin
      event_code[src] = event_data[src][ERR_EVENT_W-1-:ERR_CODE_W];
    end
  end

  // Per-code increments of this cycle
  reg [INC_W-1:0] code_inc[0:ERR_COUNTERS-1];
  reg seen_sf_uncorrectable;
  reg seen_trk_timeout;
  reg seen_mem_error;
  always @(*) begin
    seen_sf_uncorrectable = 1'b0;
    seen_trk_timeout = 1'b0;
    seen_mem_error = 1'b0;
    for (code = 0; code < ERR_COUNTERS; code = code + 1) begin
      code_inc[code] = {INC_W{1'b0}};
    end
    for (src = 0; src < ERR_SRCS; src = src + 1) begin
      if (event_valid[src]) begin
        for (code = 0; code < ERR_COUNTERS; code = code + 1) begin
          if (event_code[src] == code[ERR_CODE_W-1:0]) begin
            code_inc[code] = code_inc[code] + 1'b1;
          end
        end
        if (event_code[src] == ERR_SF_UNCORRECTABLE) begin
          seen_sf_uncorrectable = 1'b1;
        end
        if (event_code[src] == ERR_TRK_TIMEOUT) begin
          seen_trk_timeout = 1'b1;
        end
        if ((event_code[src] == ERR_MEM_POISON) ||
            (event_code[src] == ERR_MEM_SLVERR) ||
            (event_code[src] == ERR_MEM_DECERR)) begin
          seen_mem_error = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Counters, saturating

  reg [ERR_COUNT_W-1:0] err_count [0:ERR_COUNTERS-1];
  reg [ERR_COUNT_W-1:0] count_next[0:ERR_COUNTERS-1];
  reg [  ERR_COUNT_W:0] count_sum;

  always @(*) begin
    for (code = 0; code < ERR_COUNTERS; code = code + 1) begin
      count_sum = (write_count_clear ? {(ERR_COUNT_W + 1) {1'b0}} : {1'b0, err_count[code]})
          + {{(ERR_COUNT_W + 1 - INC_W) {1'b0}}, code_inc[code]};
      count_next[code] = count_sum[ERR_COUNT_W] ? {ERR_COUNT_W{1'b1}} : count_sum[ERR_COUNT_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (code = 0; code < ERR_COUNTERS; code = code + 1) begin
        err_count[code] <= {ERR_COUNT_W{1'b0}};
      end
    end else begin
      for (code = 0; code < ERR_COUNTERS; code = code + 1) begin
        err_count[code] <= count_next[code];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Input queue: every event of a cycle enters in source order while room lasts

  reg [ERR_EVENT_W-1:0] inq_entry[0:INQ_DEPTH-1];
  reg [INQ_PTR_W-1:0] inq_head;
  reg [INQ_CNT_W-1:0] inq_count;
  reg [INQ_CNT_W-1:0] inq_rank[0:ERR_SRCS-1];
  reg [INQ_CNT_W-1:0] inq_pushes;
  reg inq_dropped;

  wire [INQ_CNT_W-1:0] inq_free = INQ_DEPTH[INQ_CNT_W-1:0] - inq_count;
  wire inq_pop = (inq_count != {INQ_CNT_W{1'b0}});
  wire [INQ_PTR_W-1:0] inq_tail = inq_head + inq_count[INQ_PTR_W-1:0];

  always @(*) begin
    inq_pushes  = {INQ_CNT_W{1'b0}};
    inq_dropped = 1'b0;
    for (src = 0; src < ERR_SRCS; src = src + 1) begin
      inq_rank[src] = inq_pushes;
      if (event_valid[src]) begin
        if (inq_pushes < inq_free) begin
          inq_pushes = inq_pushes + 1'b1;
        end else begin
          inq_dropped = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inq_head  <= {INQ_PTR_W{1'b0}};
      inq_count <= {INQ_CNT_W{1'b0}};
    end else begin
      inq_head  <= inq_head + {{(INQ_PTR_W - 1) {1'b0}}, inq_pop};
      inq_count <= inq_count + inq_pushes - {{(INQ_CNT_W - 1) {1'b0}}, inq_pop};
    end
  end

  always @(posedge clk) begin
    for (src = 0; src < ERR_SRCS; src = src + 1) begin
      if (event_valid[src] && (inq_rank[src] < inq_free)) begin
        inq_entry[inq_tail+inq_rank[src][INQ_PTR_W-1:0]] <= event_data[src];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Error log

  wire log_full;
  wire log_empty;
  wire [LOG_CNT_W-1:0] log_count;
  wire [ERR_EVENT_W-1:0] log_head;
  wire log_push = inq_pop && !log_full;
  wire log_dropped = inq_pop && log_full;
  wire log_pop = write_errlog_pop && !log_empty;

  sch_fifo #(
      .WIDTH(ERR_EVENT_W),
      .DEPTH(ERRLOG_DEPTH)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .push(log_push),
      .push_data(inq_entry[inq_head]),
      .pop(log_pop),
      .pop_data(log_head),
      .empty(log_empty),
      .full(log_full),
      .count(log_count)
  );

  wire overflow_event = inq_dropped || log_dropped;
  reg  log_overflow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_overflow <= 1'b0;
    end else if (overflow_event) begin
      log_overflow <= 1'b1;
    end else if (write_errlog_status && apb_pwdata[ERRLOG_STATUS_OVERFLOW_BIT]) begin
      log_overflow <= 1'b0;
    end
  end

  // First error since the last clear, lowest source first
  reg first_valid;
  reg [ERR_EVENT_W-1:0] first_event;
  reg [ERR_EVENT_W-1:0] first_pick;
  always @(*) begin
    first_pick = {ERR_EVENT_W{1'b0}};
    for (src = ERR_SRCS - 1; src >= 0; src = src - 1) begin
      if (event_valid[src]) begin
        first_pick = event_data[src];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid <= 1'b0;
      first_event <= {ERR_EVENT_W{1'b0}};
    end else if (write_first_clear) begin
      first_valid <= 1'b0;
      first_event <= {ERR_EVENT_W{1'b0}};
    end else if (!first_valid && (|event_valid)) begin
      first_valid <= 1'b1;
      first_event <= first_pick;
    end
  end

  // ---------------------------------------------------------------------
  // Control and configuration registers

  reg [THRESHOLD_W-1:0] err_threshold;
  reg threshold_fired;
  reg [IRQ_W-1:0] irq_status;
  reg [IRQ_W-1:0] irq_enable;

  wire threshold_hit = (err_threshold != {THRESHOLD_W{1'b0}}) && (
      (err_count[ERR_MEM_POISON[COUNT_INDEX_W-1:0]] >= err_threshold) ||
      (err_count[ERR_MEM_SLVERR[COUNT_INDEX_W-1:0]] >= err_threshold) ||
      (err_count[ERR_MEM_DECERR[COUNT_INDEX_W-1:0]] >= err_threshold));
  wire threshold_start = mirror_built && threshold_hit && !threshold_fired;

  // Mirroring ends for good once the slice has handed over or been promoted
  reg promoted_seen;
  wire promoted_rise = mirror_built && min_ras_promoted && !promoted_seen;
  wire mirror_on_locked = mout_ras_handed_over || min_ras_promoted;
  wire mirror_on_clear = mirror_built && mout_ras_mirror_on_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_mirror_on <= 1'b0;
      promoted_seen <= 1'b0;
      ras_fill_en <= 1'b0;
      ras_failover_start <= 1'b0;
      ras_mirror_abort <= 1'b0;
      ras_nearby_mask <= {AGENTS{1'b0}};
      ras_progress_timeout <= PROGRESS_TIMEOUT_RESET;
      ras_rsv_timeout <= RSV_TIMEOUT_RESET;
      ras_starve_bound <= STARVE_BOUND_RESET;
      ras_mirror_timeout <= MIRROR_TIMEOUT_RESET;
      err_threshold <= {THRESHOLD_W{1'b0}};
      threshold_fired <= 1'b0;
      irq_enable <= {IRQ_W{1'b0}};
      ras_ecc_inject_arm <= 1'b0;
      ras_ecc_inject_double <= 1'b0;
      ras_ecc_inject_bit_a <= {ECC_BIT_INDEX_W{1'b0}};
      ras_ecc_inject_bit_b <= {ECC_BIT_INDEX_W{1'b0}};
    end else begin
      ras_failover_start <= threshold_start || (write_ctrl && mirror_built
          && apb_pwdata[CTRL_FAILOVER_START_BIT]);
      ras_mirror_abort <= write_ctrl && mirror_built && apb_pwdata[CTRL_MIRROR_ABORT_BIT];
      promoted_seen <= min_ras_promoted;

      // A CTRL write in the cycle of a clear is newer, so it wins
      if (write_ctrl && mirror_built) begin
        ras_mirror_on <= apb_pwdata[CTRL_MIRROR_ON_BIT] && !mirror_on_locked;
        ras_fill_en   <= apb_pwdata[CTRL_FILL_EN_BIT];
      end else if (mirror_on_clear || promoted_rise) begin
        ras_mirror_on <= 1'b0;
      end
      if (apb_write && (apb_paddr == REG_NEARBY_MASK)) begin
        ras_nearby_mask <= apb_pwdata;
      end
      if (apb_write && (apb_paddr == REG_PROGRESS_TIMEOUT)) begin
        ras_progress_timeout <= apb_pwdata[TIMER_W-1:0];
      end
      if (apb_write && (apb_paddr == REG_RSV_TIMEOUT)) begin
        ras_rsv_timeout <= apb_pwdata[TIMER_W-1:0];
      end
      if (apb_write && (apb_paddr == REG_STARVE_BOUND)) begin
        ras_starve_bound <= apb_pwdata[TIMER_W-1:0];
      end
      if (apb_write && (apb_paddr == REG_MIRROR_TIMEOUT)) begin
        ras_mirror_timeout <= apb_pwdata[TIMER_W-1:0];
      end
      if (write_threshold) begin
        err_threshold <= apb_pwdata[THRESHOLD_W-1:0];
      end

      // Threshold failover fires once until the counters or the threshold are rewritten
      if (write_threshold || write_count_clear) begin
        threshold_fired <= 1'b0;
      end else if (threshold_start) begin
        threshold_fired <= 1'b1;
      end

      if (apb_write && (apb_paddr == REG_IRQ_ENABLE)) begin
        irq_enable <= apb_pwdata[IRQ_W-1:0];
      end

      // A write that arms again wins over the completion of the last arm
      if (write_ecc_inject) begin
        ras_ecc_inject_arm <= apb_pwdata[ECC_INJECT_ARM_BIT];
        ras_ecc_inject_double <= apb_pwdata[ECC_INJECT_DOUBLE_BIT];
        ras_ecc_inject_bit_a <= apb_pwdata[ECC_INJECT_BIT_A_LSB+:ECC_BIT_INDEX_W];
        ras_ecc_inject_bit_b <= apb_pwdata[ECC_INJECT_BIT_B_LSB+:ECC_BIT_INDEX_W];
      end else if (sf_ras_inject_done) begin
        ras_ecc_inject_arm <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Interrupts: a cause set in the cycle of a clear stays set

  reg [IRQ_W-1:0] irq_set;
  always @(*) begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[IRQ_ERR_LOGGED] = log_push;
    irq_set[IRQ_LOG_OVERFLOW] = overflow_event;
    irq_set[IRQ_SF_UNCORRECTABLE] = seen_sf_uncorrectable;
    irq_set[IRQ_TRK_TIMEOUT] = seen_trk_timeout;
    irq_set[IRQ_MEM_POISON] = seen_mem_error;
    irq_set[IRQ_MIRROR_TIMEOUT] = mirror_built && mout_ras_mirror_timeout;
    irq_set[IRQ_FAILOVER_DONE] = mirror_built && mout_ras_failover_done;
    irq_set[IRQ_MIRROR_OFF_DONE] = mirror_built && mout_ras_mirror_off_done;
    irq_set[IRQ_FAILOVER_REFUSED] = mirror_built && mout_ras_failover_refused;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {IRQ_W{1'b0}};
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~(write_irq_status ? apb_pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}}))
          | irq_set;
      irq <= |(irq_status & irq_enable);
    end
  end

  // ---------------------------------------------------------------------
  // Read data

  // Each of these reads one field of an event
  /* verilator lint_off UNUSEDSIGNAL */
  function [APB_DATA_W-1:0] code_word;
    input [ERR_EVENT_W-1:0] event_word;
    begin
      code_word = {APB_DATA_W{1'b0}};
      code_word[ERRLOG_CODE_LSB+:ERR_CODE_W] = event_word[ERR_EVENT_W-1-:ERR_CODE_W];
      code_word[ERRLOG_NODE_LSB+:NODE_W] = event_word[ERR_ID_W+:NODE_W];
      code_word[ERRLOG_ID_LSB+:ERR_ID_W] = event_word[ERR_ID_W-1:0];
    end
  endfunction

  function [APB_DATA_W-1:0] addr_lo;
    input [ERR_EVENT_W-1:0] event_word;
    begin
      addr_lo = event_word[ERR_ID_W+NODE_W+:APB_DATA_W];
    end
  endfunction

  function [APB_DATA_W-1:0] addr_hi;
    input [ERR_EVENT_W-1:0] event_word;
    begin
      addr_hi = {APB_DATA_W{1'b0}};
      addr_hi[ADDR_W-APB_DATA_W-1:0] = event_word[ERR_ID_W+NODE_W+APB_DATA_W+:ADDR_W-APB_DATA_W];
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  wire [ERR_EVENT_W-1:0] log_shown = log_empty ? {ERR_EVENT_W{1'b0}} : log_head;

  wire read_count_window = (apb_read_addr_q >= REG_ERR_COUNT_BASE)
      && (apb_read_addr_q < REG_ERR_COUNT_BASE + 4 * ERR_COUNTERS)
      && (apb_read_addr_q[1:0] == 2'b00);
  wire [COUNT_INDEX_W-1:0] read_count_index = apb_read_addr_q[2+:COUNT_INDEX_W];

  reg [APB_DATA_W-1:0] read_word;
  always @(*) begin
    read_word = {APB_DATA_W{1'b0}};
    case (apb_read_addr_q)
      REG_ID: read_word = REG_ID_VALUE;
      REG_BUILD: begin
        read_word[BUILD_MIRROR_BIT] = (MIRROR_EN != 0);
        read_word[BUILD_AMO_BIT] = (AMO_EN != 0);
        read_word[BUILD_DCT_BIT] = (DCT_EN != 0);
        read_word[BUILD_SET_LOG2_LSB+:4] = SET_LOG2[3:0];
        read_word[BUILD_TRACKERS_LSB+:8] = TRACKERS[7:0];
      end
      REG_CTRL: begin
        read_word[CTRL_MIRROR_ON_BIT] = ras_mirror_on;
        read_word[CTRL_FILL_EN_BIT]   = ras_fill_en;
      end
      REG_STATUS: begin
        read_word[STATUS_INIT_DONE_BIT] = sf_ras_init_done;
        read_word[STATUS_MIRROR_ACTIVE_BIT] = mirror_built && mout_ras_mirror_active;
        read_word[STATUS_MIRROR_DRAINING_BIT] = mirror_built && mout_ras_mirror_draining;
        read_word[STATUS_FAILOVER_DRAINING_BIT] = mirror_built && mout_ras_failover_draining;
        read_word[STATUS_HANDED_OVER_BIT] = mirror_built && mout_ras_handed_over;
        read_word[STATUS_PROMOTED_BIT] = mirror_built && min_ras_promoted;
        read_word[STATUS_SLICE_ID_LSB+:SLICE_W] = strap_slice_id;
        read_word[STATUS_PARTNER_ID_LSB+:SLICE_W] = strap_partner_id;
        read_word[STATUS_OPEN_TRACKERS_LSB+:OPEN_TRK_W] = trk_ras_open_trackers;
      end
      REG_NEARBY_MASK: read_word = ras_nearby_mask;
      REG_PROGRESS_TIMEOUT: read_word[TIMER_W-1:0] = ras_progress_timeout;
      REG_RSV_TIMEOUT: read_word[TIMER_W-1:0] = ras_rsv_timeout;
      REG_STARVE_BOUND: read_word[TIMER_W-1:0] = ras_starve_bound;
      REG_MIRROR_TIMEOUT: read_word[TIMER_W-1:0] = ras_mirror_timeout;
      REG_ERR_THRESHOLD: read_word[THRESHOLD_W-1:0] = err_threshold;
      REG_IRQ_STATUS: read_word[IRQ_W-1:0] = irq_status;
      REG_IRQ_ENABLE: read_word[IRQ_W-1:0] = irq_enable;
      REG_ERRLOG_STATUS: begin
        read_word[ERRLOG_STATUS_VALID_BIT] = !log_empty;
        read_word[ERRLOG_STATUS_OVERFLOW_BIT] = log_overflow;
        read_word[ERRLOG_STATUS_COUNT_LSB+:LOG_CNT_W] = log_count;
      end
      REG_ERRLOG_CODE: read_word = code_word(log_shown);
      REG_ERRLOG_ADDR_LO: read_word = addr_lo(log_shown);
      REG_ERRLOG_ADDR_HI: read_word = addr_hi(log_shown);
      REG_FIRST_CODE: read_word = code_word(first_event);
      REG_FIRST_ADDR_LO: read_word = addr_lo(first_event);
      REG_FIRST_ADDR_HI: read_word = addr_hi(first_event);
      REG_ECC_INJECT: begin
        read_word[ECC_INJECT_ARM_BIT] = ras_ecc_inject_arm;
        read_word[ECC_INJECT_DOUBLE_BIT] = ras_ecc_inject_double;
        read_word[ECC_INJECT_BIT_A_LSB+:ECC_BIT_INDEX_W] = ras_ecc_inject_bit_a;
        read_word[ECC_INJECT_BIT_B_LSB+:ECC_BIT_INDEX_W] = ras_ecc_inject_bit_b;
      end
      default: begin
        if (read_count_window) begin
          read_word[ERR_COUNT_W-1:0] = err_count[read_count_index];
        end
      end
    endcase
  end

  // Setup-phase capture
  // These flops have no reset, because an access set up while this block is in reset must keep
  // them through its wait states. The first two clear in every other cycle, so they are known one
  // edge after the APB inputs are.
  always @(posedge clk) begin
    if (apb_setup) begin
      apb_pslverr_q <= !mapped;
      apb_read_q <= !apb_pwrite;
      apb_read_addr_q <= apb_paddr;
    end else if (!apb_held) begin
      apb_pslverr_q <= 1'b0;
      apb_read_q <= 1'b0;
    end
  end

  // The word is muxed in the access phase, so a read sees the registers as they are then
  assign apb_prdata = apb_read_q ? read_word : {APB_DATA_W{1'b0}};

endmodule
