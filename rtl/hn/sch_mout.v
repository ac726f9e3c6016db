// Mirror sender. Records from the S4 dispatch (two slots) are queued in order,
// numbered and sent to the partner on SNP while fewer than 32 are unretired.
// A tracker record is taken only as it leaves for egress, once the queue is
// empty, so whatever its tracker sends after it follows it on the fabric.
// MirrorAck credits retire records in order, and each retirement is handed back
// to the tracker or eviction entry that queued the record. The unit also runs
// turn-on, the drain with its Stop record, the abort of a drain with the fill
// wait that follows it, and the MirrorAck timeout. It also owns the failover
// state of the home role: the failover drain, which keeps mirroring on until
// the recall walk has ended, the Handover record behind every earlier record,
// and the handover on its MirrorAck. A HandoverRefused, or the mirror role
// yielding to the partner's Handover, ends the failover as a refused start with
// mirroring still on.

module sch_mout (
    clk,
    rst_n,
    strap_slice_id,
    strap_partner_id,
    ras_mirror_on,
    ras_fill_en,
    ras_mirror_abort,
    ras_mirror_timeout,
    ras_failover_start,
    min_promoted,
    min_mout_failover_yield,
    fo_recall_done,
    mout_min_failover_busy,
    mout_ras_mirror_active,
    mout_ras_mirror_draining,
    mout_ras_mirror_timeout,
    mout_ras_mirror_off_done,
    mout_fo_draining,
    mout_fo_handed_over,
    mout_ras_failover_done,
    mout_ras_failover_refused,
    mout_ras_mirror_on_clear,
    pipe_mout_rec_valid_s4,
    pipe_mout_rec_s4,
    mout_pipe_room,
    mout_pipe_mirrored,
    mout_pipe_fill_en,
    mout_early_ok,
    trk_mout_rec_valid,
    trk_mout_rec,
    mout_trk_rec_ready,
    trk_mout_rec_owed,
    mout_retire_valid,
    mout_retire_xid,
    mout_abort,
    mout_fill_sent_valid,
    mout_fill_sent_xid,
    mout_fill_wait_end,
    ing_mout_rsp_valid,
    ing_mout_rsp_flit,
    mout_egr_snp_valid,
    mout_egr_snp_flit,
    egr_mout_snp_ready,
    mout_ras_err_valid,
    mout_ras_err_event
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_regs.vh"

  // Queue entry: the record fields, without SRC, TGT and SEQ
  localparam TAIL_LSB = SNP_REC_OWNER_LSB;
  localparam TAIL_W = SNP_W - SNP_REC_OWNER_LSB;
  localparam E_OPC_LSB = 0;
  localparam E_XID_LSB = E_OPC_LSB + SNP_OPC_W;
  localparam E_LINE_LSB = E_XID_LSB + XID_W;
  localparam E_TAIL_LSB = E_LINE_LSB + LINE_ADDR_W;
  localparam ENTRY_W = E_TAIL_LSB + TAIL_W;

  localparam QPTR_W = 4;
  localparam QCNT_W = 5;
  localparam WPTR_W = 5;
  localparam WCNT_W = 6;
  localparam CREDITS_W = 6;
  localparam SETTLE_CYCLES = 3;
  localparam SETTLE_W = 2;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_OFF = 3'd0;
  localparam [STATE_W-1:0] ST_ON = 3'd1;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd2;
  localparam [STATE_W-1:0] ST_STOP = 3'd3;
  localparam [STATE_W-1:0] ST_FAILOVER = 3'd4;
  localparam [STATE_W-1:0] ST_HANDOVER = 3'd5;

  input clk;
  input rst_n;
  input [SLICE_W-1:0] strap_slice_id;
  input [SLICE_W-1:0] strap_partner_id;
  input ras_mirror_on;
  input ras_fill_en;
  input ras_mirror_abort;
  input [TIMER_W-1:0] ras_mirror_timeout;
  input ras_failover_start;
  input min_promoted;
  input min_mout_failover_yield;
  input fo_recall_done;
  output mout_min_failover_busy;
  output mout_ras_mirror_active;
  output mout_ras_mirror_draining;
  output reg mout_ras_mirror_timeout;
  output reg mout_ras_mirror_off_done;
  output mout_fo_draining;
  output reg mout_fo_handed_over;
  output reg mout_ras_failover_done;
  output reg mout_ras_failover_refused;
  output reg mout_ras_mirror_on_clear;
  input [1:0] pipe_mout_rec_valid_s4;
  input [2*SNP_W-1:0] pipe_mout_rec_s4;
  output reg mout_pipe_room;
  output mout_pipe_mirrored;
  output mout_pipe_fill_en;
  output reg mout_early_ok;
  input trk_mout_rec_valid;
  input [SNP_W-1:0] trk_mout_rec;
  output mout_trk_rec_ready;
  input trk_mout_rec_owed;
  output reg mout_retire_valid;
  output reg [XID_W-1:0] mout_retire_xid;
  output reg mout_abort;
  output reg mout_fill_sent_valid;
  output reg [XID_W-1:0] mout_fill_sent_xid;
  output reg mout_fill_wait_end;
  input ing_mout_rsp_valid;
  // Ingress has checked the target, and a MirrorAck names no line or id
  /* verilator lint_off UNUSEDSIGNAL */
  input [RSP_W-1:0] ing_mout_rsp_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  output mout_egr_snp_valid;
  output reg [SNP_W-1:0] mout_egr_snp_flit;
  input egr_mout_snp_ready;
  output reg mout_ras_err_valid;
  output reg [ERR_EVENT_W-1:0] mout_ras_err_event;

  // Only the record fields of a flit are kept
  /* verilator lint_off UNUSEDSIGNAL */
  function [ENTRY_W-1:0] pack_record;
    input [SNP_W-1:0] flit;
    begin
      pack_record = {
        flit[TAIL_LSB+:TAIL_W],
        flit[SNP_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W],
        flit[SNP_XID_LSB+:XID_W],
        flit[SNP_OPC_LSB+:SNP_OPC_W]
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [NODE_W-1:0] own_node = SLICE_NODE_BASE[NODE_W-1:0] + {2'b00, strap_slice_id};
  wire [NODE_W-1:0] partner_node = SLICE_NODE_BASE[NODE_W-1:0] + {2'b00, strap_partner_id};

  reg [STATE_W-1:0] state;
  reg [SETTLE_W-1:0] settle;
  reg [SEQ_W-1:0] seq;
  reg handover_out;
  reg refused;

  wire running = (state != ST_OFF);
  wire draining = (state == ST_DRAIN) || (state == ST_STOP);
  wire fo_draining = (state == ST_FAILOVER) || (state == ST_HANDOVER);
  wire mirrored = (state == ST_ON) || (state == ST_FAILOVER);

  assign mout_ras_mirror_active = running;
  assign mout_ras_mirror_draining = draining;
  assign mout_fo_draining = fo_draining;
  assign mout_pipe_mirrored = mirrored;
  assign mout_pipe_fill_en = mirrored && ras_fill_en;

  // ---------------------------------------------------------------------
  // Record queue

  reg [ENTRY_W-1:0] queue[0:MOUT_QUEUE-1];
  reg [QPTR_W-1:0] q_head;
  reg [QPTR_W-1:0] q_tail;
  reg [QCNT_W-1:0] q_count;

  wire [1:0] s4_push = pipe_mout_rec_valid_s4 & {2{running}};
  wire [1:0] s4_pushes = {1'b0, s4_push[0]} + {1'b0, s4_push[1]};
  wire [ENTRY_W-1:0] s4_entry0 = pack_record(pipe_mout_rec_s4[0+:SNP_W]);
  wire [ENTRY_W-1:0] s4_entry1 = pack_record(pipe_mout_rec_s4[SNP_W+:SNP_W]);

  // Stop goes once no earlier decision can still queue a record
  wire stop_push = (state == ST_DRAIN) && (settle == SETTLE_CYCLES[SETTLE_W-1:0])
      && !trk_mout_rec_owed && !trk_mout_rec_valid && (s4_push == 2'b00)
      && (q_count != MOUT_QUEUE[QCNT_W-1:0]);
  wire [ENTRY_W-1:0] stop_entry = {{(ENTRY_W - SNP_OPC_W) {1'b0}}, REC_STOP};

  // Handover goes once the walk has ended, by the same rule as Stop. S4 makes
  // no record from the next cycle on, because the state leaves ST_FAILOVER.
  // A yield of the mirror role ends the drain instead.
  wire handover_push = (state == ST_FAILOVER) && fo_recall_done && !min_mout_failover_yield
      && !trk_mout_rec_owed && !trk_mout_rec_valid && (s4_push == 2'b00)
      && (q_count != MOUT_QUEUE[QCNT_W-1:0]);
  wire [ENTRY_W-1:0] handover_entry = {{(ENTRY_W - SNP_OPC_W) {1'b0}}, REC_HANDOVER};

  wire [QCNT_W-1:0] q_pushes = {3'b000, s4_pushes}
      + {{(QCNT_W - 1) {1'b0}}, stop_push || handover_push};

  // ---------------------------------------------------------------------
  // Window of sent, unretired records: the xid of each, in order

  reg [XID_W:0] window[0:MIRROR_WINDOW-1];
  reg [WPTR_W-1:0] w_head;
  reg [WPTR_W-1:0] w_tail;
  reg [WCNT_W-1:0] w_count;
  reg [WCNT_W-1:0] w_retired;

  // A waiting tracker record lowers the room, so S4 stops writing, the queue
  // drains and the record goes next. S4 never writes in the cycle it goes.
  wire q_empty = (q_count == {QCNT_W{1'b0}});
  wire window_open = (w_count != MIRROR_WINDOW[WCNT_W-1:0]);
  wire trk_turn = running && q_empty && !mout_pipe_room && trk_mout_rec_valid;
  wire [ENTRY_W-1:0] q_head_entry = trk_turn ? pack_record(trk_mout_rec) : queue[q_head];
  wire [SNP_OPC_W-1:0] head_opc = q_head_entry[E_OPC_LSB+:SNP_OPC_W];
  wire head_notifies = (head_opc != REC_STOP) && (head_opc != REC_HANDOVER);

  // Once Handover has left, the partner may promote at any time, so the failover can no longer
  // be aborted. An abort that comes while Handover still waits holds the offer back for that
  // cycle, so it can never cross Handover on its way out.
  wire handover_abort = ras_mirror_abort && (state == ST_HANDOVER) && !handover_out;

  assign mout_egr_snp_valid = running && window_open && (!q_empty || trk_turn) && !handover_abort;
  wire send = mout_egr_snp_valid && egr_mout_snp_ready;
  wire q_pop = send && !trk_turn;

  // A tracker record is dropped while mirroring is off, which after an
  // abort keeps a late record from hanging its tracker
  assign mout_trk_rec_ready = (trk_turn && send) || !running;
  wire trk_wait = running && trk_mout_rec_valid && !mout_trk_rec_ready;

  // A Fill that leaves has closed its request, so the tracker's home read after a
  // FillFail or the fill wait closes nothing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mout_fill_sent_valid <= 1'b0;
    end else begin
      mout_fill_sent_valid <= send && (head_opc == REC_FILL);
    end
  end

  always @(posedge clk) begin
    mout_fill_sent_xid <= q_head_entry[E_XID_LSB+:XID_W];
  end

  always @(*) begin
    mout_egr_snp_flit = {SNP_W{1'b0}};
    mout_egr_snp_flit[SNP_OPC_LSB+:SNP_OPC_W] = head_opc;
    mout_egr_snp_flit[SNP_SRC_LSB+:NODE_W] = own_node;
    mout_egr_snp_flit[SNP_TGT_LSB+:NODE_W] = partner_node;
    mout_egr_snp_flit[SNP_XID_LSB+:XID_W] = q_head_entry[E_XID_LSB+:XID_W];
    mout_egr_snp_flit[SNP_ADDR_LSB+LINE_OFS_W+:LINE_ADDR_W] = q_head_entry[E_LINE_LSB+:LINE_ADDR_W];
    mout_egr_snp_flit[SNP_SEQ_LSB+:SEQ_W] = seq;
    mout_egr_snp_flit[TAIL_LSB+:TAIL_W] = q_head_entry[E_TAIL_LSB+:TAIL_W];
  end

  // ---------------------------------------------------------------------
  // MirrorAck

  wire [RSP_OPC_W-1:0] rsp_opc = ing_mout_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W];
  wire [CREDITS_W-1:0] rsp_credits = ing_mout_rsp_flit[RSP_CREDITS_LSB+:CREDITS_W];
  wire mirror_ack = ing_mout_rsp_valid && (rsp_opc == RSP_MIRROR_ACK);
  wire handover_refusal = ing_mout_rsp_valid && (rsp_opc == RSP_HANDOVER_REFUSED);
  wire [WCNT_W-1:0] rsp_count = {{(WCNT_W - CREDITS_W) {1'b0}}, rsp_credits};

  // Credits beyond the unretired records are dropped and logged
  wire [WCNT_W-1:0] unretired = w_count - w_retired;
  wire ack_excess = mirror_ack && ((unretired == {WCNT_W{1'b0}}) || (rsp_count > unretired));

  // A refusal must retire exactly what is left, Handover last. Any other is
  // logged and changes nothing.
  wire refusal_take = handover_refusal && (state == ST_HANDOVER) && handover_out && !refused
      && (unretired != {WCNT_W{1'b0}}) && (rsp_count == unretired);

  wire [WCNT_W-1:0] ack_credits = refusal_take ? rsp_count : !mirror_ack ? {WCNT_W{1'b0}} :
      (ack_excess ? unretired : rsp_count);
  wire rsp_unexpected = ack_excess || (handover_refusal && !refusal_take);

  // One retirement handed back per cycle
  wire retire_pop = (w_retired != {WCNT_W{1'b0}});
  wire [XID_W:0] retire_head = window[w_head];

  // ---------------------------------------------------------------------
  // Turn-on, drains and abort

  wire drain_done = (state == ST_STOP) && (q_count == {QCNT_W{1'b0}})
      && (w_count == {WCNT_W{1'b0}});
  wire handover_retired = (state == ST_HANDOVER) && (q_count == {QCNT_W{1'b0}})
      && (w_count == {WCNT_W{1'b0}});
  wire handover_done = handover_retired && !refused;
  wire refusal_done = handover_retired && refused;

  // An abort during the failover drain also ends the failover, until Handover has left
  wire abort_take = ras_mirror_abort && (draining || (state == ST_FAILOVER) || handover_abort
      || ((state == ST_ON) && !ras_mirror_on));

  // A start is taken only while mirroring runs undisturbed. A write that clears
  // MIRROR_ON in the cycle of the start loses to the start.
  wire start_ok = (state == ST_ON) && !mout_fo_handed_over && !min_promoted && !abort_take;
  wire start_take = ras_failover_start && start_ok;
  wire start_refused = ras_failover_start && !start_ok;

  // The mirror role answers a Handover by this level in the cycle it retires,
  // so a start taken in that cycle must already count
  assign mout_min_failover_busy = fo_draining || start_take;

  // Yielding before Handover is queued ends the drain at once. With Handover
  // queued we wait for the partner's refusal instead.
  wire yield_end = min_mout_failover_yield && (state == ST_FAILOVER) && !abort_take;
  wire fo_refused_end = yield_end || refusal_done;

  // CTRL.MIRROR_ON is cleared a cycle after the handover or a failover abort,
  // so a turn-on waits out that cycle
  wire turn_on = ras_mirror_on && !mout_fo_handed_over && !min_promoted
      && !mout_ras_mirror_on_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_OFF;
      settle <= {SETTLE_W{1'b0}};
      mout_abort <= 1'b0;
      mout_ras_mirror_off_done <= 1'b0;
      mout_fo_handed_over <= 1'b0;
      mout_ras_failover_done <= 1'b0;
      mout_ras_failover_refused <= 1'b0;
      mout_ras_mirror_on_clear <= 1'b0;
      handover_out <= 1'b0;
      refused <= 1'b0;
    end else begin
      handover_out <= (state == ST_HANDOVER) && !abort_take && !handover_retired
          && (handover_out || (send && (head_opc == REC_HANDOVER)));
      refused <= (state == ST_HANDOVER) && !handover_retired && (refused || refusal_take);
      mout_abort <= abort_take;
      mout_ras_mirror_off_done <= abort_take || drain_done;
      mout_ras_failover_done <= handover_done;
      mout_ras_failover_refused <= fo_refused_end;
      mout_ras_mirror_on_clear <= handover_done || (abort_take && fo_draining);
      if (handover_done) begin
        mout_fo_handed_over <= 1'b1;
      end
      if (abort_take) begin
        state <= ST_OFF;
      end else begin
        case (state)
          ST_OFF:
          if (turn_on) begin
            state <= ST_ON;
          end
          ST_ON:
          if (start_take) begin
            state <= ST_FAILOVER;
          end else if (!ras_mirror_on) begin
            state  <= ST_DRAIN;
            settle <= {SETTLE_W{1'b0}};
          end
          ST_FAILOVER:
          if (yield_end) begin
            state <= ST_ON;
          end else if (handover_push) begin
            state <= ST_HANDOVER;
          end
          ST_HANDOVER:
          if (handover_done) begin
            state <= ST_OFF;
          end else if (refusal_done) begin
            state <= ST_ON;
          end
          ST_DRAIN: begin
            if (settle != SETTLE_CYCLES[SETTLE_W-1:0]) begin
              settle <= settle + 1'b1;
            end
            if (stop_push) begin
              state <= ST_STOP;
            end
          end
          ST_STOP:
          if (drain_done) begin
            state <= ST_OFF;
          end
          default: state <= ST_OFF;
        endcase
      end
    end
  end

  // Early grants wait for the first MirrorAck after turn-on, because until the
  // mirror takes SEQ 0 it may drop a new writeback copy as a late one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mout_early_ok <= 1'b0;
    end else if ((state == ST_OFF) && turn_on) begin
      mout_early_ok <= 1'b0;
    end else if ((ack_credits != {WCNT_W{1'b0}}) || abort_take) begin
      mout_early_ok <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Queue and window state

  wire [QCNT_W-1:0] q_count_next = q_count + q_pushes - {{(QCNT_W - 1) {1'b0}}, q_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_head <= {QPTR_W{1'b0}};
      q_tail <= {QPTR_W{1'b0}};
      q_count <= {QCNT_W{1'b0}};
      mout_pipe_room <= 1'b0;
      seq <= {SEQ_W{1'b0}};
      w_head <= {WPTR_W{1'b0}};
      w_tail <= {WPTR_W{1'b0}};
      w_count <= {WCNT_W{1'b0}};
      w_retired <= {WCNT_W{1'b0}};
      mout_retire_valid <= 1'b0;
    end else if (abort_take) begin
      q_head <= {QPTR_W{1'b0}};
      q_tail <= {QPTR_W{1'b0}};
      q_count <= {QCNT_W{1'b0}};
      mout_pipe_room <= 1'b1;
      w_head <= {WPTR_W{1'b0}};
      w_tail <= {WPTR_W{1'b0}};
      w_count <= {WCNT_W{1'b0}};
      w_retired <= {WCNT_W{1'b0}};
      mout_retire_valid <= 1'b0;
    end else begin
      q_head <= q_head + {{(QPTR_W - 1) {1'b0}}, q_pop};
      q_tail <= q_tail + q_pushes[QPTR_W-1:0];
      q_count <= q_count_next;

      mout_pipe_room <= (q_count_next <= MOUT_QUEUE[QCNT_W-1:0] - 5'd2) && !trk_wait;

      if ((state == ST_OFF) && turn_on) begin
        seq <= {SEQ_W{1'b0}};
      end else if (send) begin
        seq <= seq + 1'b1;
      end

      w_tail <= w_tail + {{(WPTR_W - 1) {1'b0}}, send};
      w_head <= w_head + {{(WPTR_W - 1) {1'b0}}, retire_pop};
      w_count <= w_count + {{(WCNT_W - 1) {1'b0}}, send} - {{(WCNT_W - 1) {1'b0}}, retire_pop};
      w_retired <= w_retired + ack_credits - {{(WCNT_W - 1) {1'b0}}, retire_pop};
      mout_retire_valid <= retire_pop && retire_head[XID_W];
    end
  end

  always @(posedge clk) begin
    if (s4_push[0]) begin
      queue[q_tail] <= s4_entry0;
    end
    if (s4_push[1]) begin
      queue[q_tail+{3'b000, s4_push[0]}] <= s4_entry1;
    end
    if (stop_push) begin
      queue[q_tail] <= stop_entry;
    end
    if (handover_push) begin
      queue[q_tail] <= handover_entry;
    end
    if (send) begin
      window[w_tail] <= {head_notifies, q_head_entry[E_XID_LSB+:XID_W]};
    end
    mout_retire_xid <= retire_head[XID_W-1:0];
  end

  // ---------------------------------------------------------------------
  // MirrorAck timeout, raised once per silence

  reg [TIMER_W-1:0] silence;
  reg timed_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      silence <= {TIMER_W{1'b0}};
      timed_out <= 1'b0;
      mout_ras_mirror_timeout <= 1'b0;
    end else begin
      mout_ras_mirror_timeout <= 1'b0;
      if (mirror_ack || (unretired == {WCNT_W{1'b0}}) || abort_take) begin
        silence   <= {TIMER_W{1'b0}};
        timed_out <= 1'b0;
      end else if (!timed_out) begin
        if (silence >= ras_mirror_timeout) begin
          timed_out <= 1'b1;
          mout_ras_mirror_timeout <= 1'b1;
        end else begin
          silence <= silence + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Fill wait after an abort

  // A Fill that had left may still be served by the partner, so its tracker waits
  // MIRROR_TIMEOUT cycles after the abort before it reads home memory. One timer
  // serves every tracker, and a later abort starts it again.
  reg [TIMER_W-1:0] fill_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_wait <= {TIMER_W{1'b0}};
      mout_fill_wait_end <= 1'b0;
    end else begin
      if (abort_take) begin
        fill_wait <= ras_mirror_timeout;
        mout_fill_wait_end <= (ras_mirror_timeout == {TIMER_W{1'b0}});
      end else begin
        mout_fill_wait_end <= (fill_wait == {{(TIMER_W - 1) {1'b0}}, 1'b1});
        if (fill_wait != {TIMER_W{1'b0}}) begin
          fill_wait <= fill_wait - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Error events. An unexpected answer goes first, then an abort, then a
  // failover that ended refused, then an ignored start, and the others wait.

  reg abort_log;
  reg end_log;
  reg end_by_yield;
  reg start_log;
  wire abort_wait = abort_log || abort_take;
  wire end_wait = end_log || fo_refused_end;
  wire start_wait = start_log || start_refused;
  wire end_yielded = fo_refused_end ? yield_end : end_by_yield;
  wire [ERR_EVENT_W-1:0] rsp_event = {
    ERR_RSP_UNEXPECTED,
    ing_mout_rsp_flit[RSP_ADDR_LSB+:ADDR_W],
    ing_mout_rsp_flit[RSP_SRC_LSB+:NODE_W],
    {(ERR_ID_W - RSP_OPC_W) {1'b0}},
    rsp_opc
  };
  wire [ERR_EVENT_W-1:0] abort_event = {
    ERR_MIRROR_ABORT, {ADDR_W{1'b0}}, partner_node, {ERR_ID_W{1'b0}}
  };

  wire [ERR_EVENT_W-1:0] end_event = {
    ERR_FAILOVER_REFUSED,
    {ADDR_W{1'b0}},
    partner_node,
    end_yielded ? ERR_ID_REFUSED_YIELD : ERR_ID_REFUSED_ANSWER
  };
  wire [ERR_EVENT_W-1:0] start_event = {
    ERR_FAILOVER_REFUSED, {ADDR_W{1'b0}}, partner_node, ERR_ID_REFUSED_START
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_log <= 1'b0;
      end_log <= 1'b0;
      end_by_yield <= 1'b0;
      start_log <= 1'b0;
      mout_ras_err_valid <= 1'b0;
    end else begin
      abort_log <= abort_wait && rsp_unexpected;
      end_log <= end_wait && (rsp_unexpected || abort_wait);
      end_by_yield <= end_yielded;
      start_log <= start_wait && (rsp_unexpected || abort_wait || end_wait);
      mout_ras_err_valid <= rsp_unexpected || abort_wait || end_wait || start_wait;
    end
  end

  always @(posedge clk) begin
    if (rsp_unexpected) begin
      mout_ras_err_event <= rsp_event;
    end else if (abort_wait) begin
      mout_ras_err_event <= abort_event;
    end else if (end_wait) begin
      mout_ras_err_event <= end_event;
    end else begin
      mout_ras_err_event <= start_event;
    end
  end

endmodule
