// Eviction buffer: eight entries that back-invalidate the lines whose SF ways
// were taken for new lines. An entry holds its line Busy, sends one Inv to the
// holders, counts their answers and writes the owner's dirty data to memory.
// An entry whose victim was Exclusive first takes a data buffer line so that
// the owner's writeback has somewhere to land. On a mirrored line the entry
// marks its snoop mirrored and, for an owned victim, stays open until the
// mirror retires the OwnerSnoop record that S4 queued for it. Each entry keeps
// the holders it has not heard from, and an answer from anyone else, or to an
// idle entry, is dropped and reported to the trackers' error source. A holder
// whose writeback beat 0 is in our line owes us that writeback until its
// header comes, and its acks and further writebacks are refused meanwhile.

module sch_sf_evict (
    clk,
    rst_n,
    pipe_evict_alloc_s4,
    pipe_evict_line_s4,
    pipe_evict_set_s4,
    pipe_evict_way_s4,
    pipe_evict_state_s4,
    pipe_evict_sharers_s4,
    pipe_evict_mirrored_s4,
    pipe_evict_rec_s4,
    mout_retire_valid,
    mout_retire_xid,
    mout_abort,
    evict_pipe_avail,
    evict_pipe_active,
    evict_pipe_line,
    evict_pipe_set,
    evict_pipe_way,
    evict_pipe_done,
    pipe_evict_vic_s4,
    pipe_evict_vic_id_s4,
    pipe_evict_vic_flit_s4,
    pipe_evict_vic_buf_s4,
    pipe_evict_vic_has_data_s4,
    evict_dbuf_alloc_req,
    evict_dbuf_alloc_gnt,
    dbuf_pipe_line,
    evict_snp_valid,
    evict_snp_id,
    evict_snp_vec,
    evict_snp_line,
    evict_snp_mirrored,
    snp_evict_rsp_valid,
    snp_evict_rsp_flit,
    ing_rsp_wb_open,
    ing_wb_valid,
    ing_wb_src,
    ing_wb_xid,
    snp_evict_dat_valid,
    snp_evict_dat_flit,
    snp_evict_xid,
    snp_evict_src,
    snp_evict_beat,
    evict_snp_buf,
    evict_snp_buf_ok,
    evict_trk_rsp_bad,
    evict_trk_wr_valid,
    evict_trk_wr_id,
    evict_trk_wr_line_addr,
    evict_trk_wr_buf,
    trk_evict_wr_ready,
    evict_dbuf_free,
    evict_dbuf_dat_wait_done
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_dir.vh"

  parameter MIRROR_EN = 1;

  input clk;
  input rst_n;
  input pipe_evict_alloc_s4;
  input [LINE_ADDR_W-1:0] pipe_evict_line_s4;
  input [SF_SET_W_MAX-1:0] pipe_evict_set_s4;
  input [WAY_W-1:0] pipe_evict_way_s4;
  input [SF_STATE_W-1:0] pipe_evict_state_s4;
  input [AGENTS-1:0] pipe_evict_sharers_s4;
  input pipe_evict_mirrored_s4;
  input pipe_evict_rec_s4;
  input mout_retire_valid;
  input [XID_W-1:0] mout_retire_xid;
  input mout_abort;
  output reg evict_pipe_avail;
  output [EVICT_ENTRIES-1:0] evict_pipe_active;
  output [EVICT_ENTRIES*LINE_ADDR_W-1:0] evict_pipe_line;
  output [EVICT_ENTRIES*SF_SET_W_MAX-1:0] evict_pipe_set;
  output [EVICT_ENTRIES*WAY_W-1:0] evict_pipe_way;
  output reg [EVICT_ENTRIES-1:0] evict_pipe_done;
  input pipe_evict_vic_s4;
  input [EVICT_W-1:0] pipe_evict_vic_id_s4;
  // The victim's header carries nothing the entry needs
  /* verilator lint_off UNUSEDSIGNAL */
  input [DAT_W-1:0] pipe_evict_vic_flit_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  input [DBUF_W-1:0] pipe_evict_vic_buf_s4;
  input pipe_evict_vic_has_data_s4;
  output evict_dbuf_alloc_req;
  input evict_dbuf_alloc_gnt;
  input [DBUF_W-1:0] dbuf_pipe_line;
  output evict_snp_valid;
  output [EVICT_W-1:0] evict_snp_id;
  output [AGENTS-1:0] evict_snp_vec;
  output [LINE_ADDR_W-1:0] evict_snp_line;
  output evict_snp_mirrored;
  input snp_evict_rsp_valid;
  input [RSP_W-1:0] snp_evict_rsp_flit;
  input ing_rsp_wb_open;
  input ing_wb_valid;
  input [AGENT_W-1:0] ing_wb_src;
  input [XID_W-1:0] ing_wb_xid;
  input snp_evict_dat_valid;
  // Only the header fields of a DAT notice are used
  /* verilator lint_off UNUSEDSIGNAL */
  input [DAT_W-1:0] snp_evict_dat_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  input [EVICT_W-1:0] snp_evict_xid;
  input [AGENT_W-1:0] snp_evict_src;
  input snp_evict_beat;
  output [DBUF_W-1:0] evict_snp_buf;
  output evict_snp_buf_ok;
  output evict_trk_rsp_bad;
  output evict_trk_wr_valid;
  output [EVICT_W-1:0] evict_trk_wr_id;
  output [LINE_ADDR_W-1:0] evict_trk_wr_line_addr;
  output [DBUF_W-1:0] evict_trk_wr_buf;
  input trk_evict_wr_ready;
  output reg [DBUF_LINES-1:0] evict_dbuf_free;
  output reg [DBUF_LINES-1:0] evict_dbuf_dat_wait_done;

  integer i;
  genvar g;

  // Entry state
  reg [EVICT_ENTRIES-1:0] active;
  reg [EVICT_ENTRIES-1:0] buf_wait;
  reg [EVICT_ENTRIES-1:0] buf_valid;
  reg [EVICT_ENTRIES-1:0] snoop_req;
  reg [EVICT_ENTRIES-1:0] owner_pend;
  reg [EVICT_ENTRIES-1:0] dirty;
  reg [EVICT_ENTRIES-1:0] wr_req;
  reg [EVICT_ENTRIES-1:0] wait_released;
  reg [EVICT_ENTRIES-1:0] written;
  reg [EVICT_ENTRIES-1:0] mirrored;
  reg [EVICT_ENTRIES-1:0] rec_pend;
  reg [AGENTS-1:0] pending[0:EVICT_ENTRIES-1];
  reg [AGENTS-1:0] wb_owed[0:EVICT_ENTRIES-1];
  reg [LINE_ADDR_W-1:0] line[0:EVICT_ENTRIES-1];
  reg [SF_SET_W_MAX-1:0] set[0:EVICT_ENTRIES-1];
  reg [WAY_W-1:0] way[0:EVICT_ENTRIES-1];
  reg [DBUF_W-1:0] data_line[0:EVICT_ENTRIES-1];

  generate
    for (g = 0; g < EVICT_ENTRIES; g = g + 1) begin : g_export
      assign evict_pipe_line[g*LINE_ADDR_W+:LINE_ADDR_W] = line[g];
      assign evict_pipe_set[g*SF_SET_W_MAX+:SF_SET_W_MAX] = set[g];
      assign evict_pipe_way[g*WAY_W+:WAY_W] = way[g];
    end
  endgenerate
  assign evict_pipe_active = active;

  // Allocation takes the lowest free entry, chosen a cycle ahead
  reg [EVICT_W-1:0] next_id;
  reg [EVICT_W-1:0] free_low;
  wire [EVICT_ENTRIES-1:0] alloc_vec = pipe_evict_alloc_s4 ?
      ({{(EVICT_ENTRIES - 1) {1'b0}}, 1'b1} << next_id) : {EVICT_ENTRIES{1'b0}};
  wire [EVICT_ENTRIES-1:0] free_cand = ~active & ~alloc_vec;
  always @(*) begin
    free_low = {EVICT_W{1'b0}};
    for (i = EVICT_ENTRIES - 1; i >= 0; i = i - 1) begin
      if (free_cand[i]) begin
        free_low = i[EVICT_W-1:0];
      end
    end
  end

  // Picks: data buffer line, snoop, memory write
  reg [EVICT_W-1:0] buf_pick;
  reg [EVICT_W-1:0] snoop_pick;
  reg [EVICT_W-1:0] wr_low;
  reg wr_hold;
  reg [EVICT_W-1:0] wr_hold_id;
  wire [EVICT_W-1:0] wr_pick = wr_hold ? wr_hold_id : wr_low;
  wire [EVICT_ENTRIES-1:0] buf_need = active & buf_wait;
  wire [EVICT_ENTRIES-1:0] snoop_need = active & snoop_req & ~buf_wait;
  always @(*) begin
    buf_pick = {EVICT_W{1'b0}};
    snoop_pick = {EVICT_W{1'b0}};
    wr_low = {EVICT_W{1'b0}};
    for (i = EVICT_ENTRIES - 1; i >= 0; i = i - 1) begin
      if (buf_need[i]) begin
        buf_pick = i[EVICT_W-1:0];
      end
      if (snoop_need[i]) begin
        snoop_pick = i[EVICT_W-1:0];
      end
      if (wr_req[i]) begin
        wr_low = i[EVICT_W-1:0];
      end
    end
  end

  assign evict_dbuf_alloc_req = |buf_need;
  assign evict_snp_valid = |snoop_need;
  assign evict_snp_id = snoop_pick;
  // Until its snoop has gone the pending set is the snoop vector
  assign evict_snp_vec = pending[snoop_pick];
  assign evict_snp_line = line[snoop_pick];
  assign evict_snp_mirrored = mirrored[snoop_pick];
  assign evict_trk_wr_valid = |wr_req;
  assign evict_trk_wr_id = wr_pick;
  assign evict_trk_wr_line_addr = line[wr_pick];
  assign evict_trk_wr_buf = data_line[wr_pick];

  // Answers, taken only from a holder that was snooped and has not answered yet. Should one
  // holder send InvAck and InvWB in the same cycle, the writeback is its answer. Once its beat 0
  // is in our line it is the answer too, flagged by ingress for two cycles and then by wb_owed.
  wire [RSP_OPC_W-1:0] rsp_opc = snp_evict_rsp_flit[RSP_OPC_LSB+:RSP_OPC_W];
  wire [EVICT_W-1:0] rsp_id = snp_evict_rsp_flit[RSP_XID_LSB+:EVICT_W];
  wire [AGENT_W-1:0] rsp_src = snp_evict_rsp_flit[RSP_SRC_LSB+:AGENT_W];
  wire rsp_victim_sent = snp_evict_rsp_flit[RSP_VICTIM_SENT_LSB];
  wire rsp_ack = snp_evict_rsp_valid && ((rsp_opc == RSP_INV_ACK) || (rsp_opc == RSP_DGD_ACK));
  wire [DAT_OPC_W-1:0] dat_opc = snp_evict_dat_flit[DAT_OPC_LSB+:DAT_OPC_W];
  wire [EVICT_W-1:0] dat_id = snp_evict_dat_flit[DAT_XID_LSB+:EVICT_W];
  wire [AGENT_W-1:0] dat_src = snp_evict_dat_flit[DAT_SRC_LSB+:AGENT_W];
  wire dat_hdr_only = snp_evict_dat_flit[DAT_HDR_ONLY_LSB];
  wire dat_wb = snp_evict_dat_valid && ((dat_opc == DAT_INV_WB) || (dat_opc == DAT_DGD_WB));

  wire wb_event = ing_wb_valid && ing_wb_xid[XID_W-1];
  wire [EVICT_W-1:0] wb_event_id = ing_wb_xid[EVICT_W-1:0];
  wire [AGENTS-1:0] wb_event_vec = {{(AGENTS - 1) {1'b0}}, 1'b1} << ing_wb_src;

  reg [EVICT_ENTRIES-1:0] wb_take;
  reg [EVICT_ENTRIES-1:0] ack_take;
  reg [AGENTS-1:0] ack_open[0:EVICT_ENTRIES-1];
  reg [AGENTS-1:0] pending_next[0:EVICT_ENTRIES-1];
  always @(*) begin
    for (i = 0; i < EVICT_ENTRIES; i = i + 1) begin
      ack_open[i] = pending[i] & ~wb_owed[i];
      wb_take[i] = dat_wb && (dat_id == i[EVICT_W-1:0]) && active[i] && !snoop_req[i] &&
          pending[i][dat_src];
      ack_take[i] = rsp_ack && (rsp_id == i[EVICT_W-1:0]) && active[i] && !snoop_req[i] &&
          ack_open[i][rsp_src] && !ing_rsp_wb_open && !(wb_take[i] && (dat_src == rsp_src));
      pending_next[i] = pending[i] & ~({{(AGENTS - 1) {1'b0}}, ack_take[i]} << rsp_src) &
          ~({{(AGENTS - 1) {1'b0}}, wb_take[i]} << dat_src);
    end
  end
  assign evict_trk_rsp_bad = snp_evict_rsp_valid && !(|ack_take);

  // Only the owner of an Exclusive victim has a line to write into, and only beat 1 of the
  // writeback it already owes may follow that writeback's beat 0
  assign evict_snp_buf = data_line[snp_evict_xid];
  assign evict_snp_buf_ok = active[snp_evict_xid] && buf_valid[snp_evict_xid] &&
      owner_pend[snp_evict_xid] && !snoop_req[snp_evict_xid] &&
      pending[snp_evict_xid][snp_evict_src] &&
      (snp_evict_beat || !wb_owed[snp_evict_xid][snp_evict_src]);

  // Mirror record retirements
  wire retire_evict = (MIRROR_EN != 0) && mout_retire_valid &&
      (mout_retire_xid >= EVICT_XID_BASE[XID_W-1:0]);
  wire [EVICT_W-1:0] retire_id = mout_retire_xid[EVICT_W-1:0];
  wire abort = (MIRROR_EN != 0) && mout_abort;

  // A dirty line is done once its write is taken, and the entry also waits for its record
  reg [EVICT_ENTRIES-1:0] resolved;
  reg [EVICT_ENTRIES-1:0] wr_go;
  reg [EVICT_ENTRIES-1:0] finish;
  always @(*) begin
    for (i = 0; i < EVICT_ENTRIES; i = i + 1) begin
      resolved[i] = active[i] && (pending[i] == {AGENTS{1'b0}}) && !owner_pend[i] && !snoop_req[i];
      wr_go[i] = wr_req[i] && trk_evict_wr_ready && (wr_pick == i[EVICT_W-1:0]);
      finish[i] = resolved[i] && (dirty[i] ? (wr_go[i] || written[i]) : 1'b1) &&
          !(rec_pend[i] && !abort && !(retire_evict && retire_id == i[EVICT_W-1:0]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= {EVICT_ENTRIES{1'b0}};
      buf_wait <= {EVICT_ENTRIES{1'b0}};
      buf_valid <= {EVICT_ENTRIES{1'b0}};
      snoop_req <= {EVICT_ENTRIES{1'b0}};
      owner_pend <= {EVICT_ENTRIES{1'b0}};
      dirty <= {EVICT_ENTRIES{1'b0}};
      wr_req <= {EVICT_ENTRIES{1'b0}};
      wait_released <= {EVICT_ENTRIES{1'b0}};
      written <= {EVICT_ENTRIES{1'b0}};
      mirrored <= {EVICT_ENTRIES{1'b0}};
      rec_pend <= {EVICT_ENTRIES{1'b0}};
      evict_pipe_done <= {EVICT_ENTRIES{1'b0}};
      evict_pipe_avail <= 1'b0;
      wr_hold <= 1'b0;
      wr_hold_id <= {EVICT_W{1'b0}};
      next_id <= {EVICT_W{1'b0}};
      evict_dbuf_free <= {DBUF_LINES{1'b0}};
      evict_dbuf_dat_wait_done <= {DBUF_LINES{1'b0}};
      for (i = 0; i < EVICT_ENTRIES; i = i + 1) begin
        pending[i] <= {AGENTS{1'b0}};
        wb_owed[i] <= {AGENTS{1'b0}};
      end
    end else begin
      evict_pipe_avail <= |free_cand;
      wr_hold <= evict_trk_wr_valid && !trk_evict_wr_ready;
      wr_hold_id <= wr_pick;
      next_id <= free_low;
      evict_pipe_done <= finish;
      evict_dbuf_free <= {DBUF_LINES{1'b0}};
      evict_dbuf_dat_wait_done <= {DBUF_LINES{1'b0}};

      for (i = 0; i < EVICT_ENTRIES; i = i + 1) begin
        if (alloc_vec[i]) begin
          active[i] <= 1'b1;
          buf_wait[i] <= (pipe_evict_state_s4 == SF_EXCL);
          buf_valid[i] <= 1'b0;
          snoop_req[i] <= 1'b1;
          pending[i] <= pipe_evict_sharers_s4;
          wb_owed[i] <= {AGENTS{1'b0}};
          owner_pend[i] <= (pipe_evict_state_s4 == SF_EXCL);
          dirty[i] <= 1'b0;
          wr_req[i] <= 1'b0;
          wait_released[i] <= 1'b0;
          written[i] <= 1'b0;
          mirrored[i] <= (MIRROR_EN != 0) && pipe_evict_mirrored_s4;
          rec_pend[i] <= (MIRROR_EN != 0) && pipe_evict_rec_s4;
        end else if (active[i]) begin
          pending[i] <= pending_next[i];
          if (wb_event && (wb_event_id == i[EVICT_W-1:0])) begin
            wb_owed[i] <= (wb_owed[i] | wb_event_vec) & pending_next[i];
          end else begin
            wb_owed[i] <= wb_owed[i] & pending_next[i];
          end
          if (evict_dbuf_alloc_gnt && (buf_pick == i[EVICT_W-1:0])) begin
            buf_wait[i]  <= 1'b0;
            buf_valid[i] <= 1'b1;
          end
          if (evict_snp_valid && (snoop_pick == i[EVICT_W-1:0])) begin
            snoop_req[i] <= 1'b0;
          end

          // The owner is the only holder of an Exclusive victim
          if (wb_take[i]) begin
            owner_pend[i] <= 1'b0;
            if (!dat_hdr_only) begin
              dirty[i] <= 1'b1;
            end
          end
          if (ack_take[i] && !rsp_victim_sent) begin
            owner_pend[i] <= 1'b0;
          end
          // A victim that lands before our buffer line was granted cancels the request, and a
          // line granted in the same cycle goes straight back
          if (pipe_evict_vic_s4 && (pipe_evict_vic_id_s4 == i[EVICT_W-1:0])) begin
            owner_pend[i] <= 1'b0;
            if (pipe_evict_vic_has_data_s4) begin
              dirty[i] <= 1'b1;
              buf_wait[i] <= 1'b0;
              buf_valid[i] <= 1'b1;
              if (buf_valid[i]) begin
                evict_dbuf_free[data_line[i]] <= 1'b1;
              end
              if (evict_dbuf_alloc_gnt && (buf_pick == i[EVICT_W-1:0])) begin
                evict_dbuf_free[dbuf_pipe_line] <= 1'b1;
              end
            end
          end

          if (resolved[i] && !wait_released[i]) begin
            wait_released[i] <= 1'b1;
            if (buf_valid[i]) begin
              evict_dbuf_dat_wait_done[data_line[i]] <= 1'b1;
            end
          end
          if (resolved[i] && dirty[i] && !wr_req[i] && !written[i]) begin
            wr_req[i] <= 1'b1;
          end
          if (wr_go[i]) begin
            wr_req[i]  <= 1'b0;
            written[i] <= 1'b1;
          end

          // The OwnerSnoop record retires in stream order, and an abort retires it at once
          if (abort || (retire_evict && retire_id == i[EVICT_W-1:0])) begin
            rec_pend[i] <= 1'b0;
          end

          // A written line is freed by the memory master after the write
          if (finish[i]) begin
            active[i] <= 1'b0;
            wr_req[i] <= 1'b0;
            buf_valid[i] <= 1'b0;
            if (buf_valid[i] && !dirty[i]) begin
              evict_dbuf_free[data_line[i]] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < EVICT_ENTRIES; i = i + 1) begin
      if (alloc_vec[i]) begin
        line[i] <= pipe_evict_line_s4;
        set[i]  <= pipe_evict_set_s4;
        way[i]  <= pipe_evict_way_s4;
      end else if (pipe_evict_vic_s4 && (pipe_evict_vic_id_s4 == i[EVICT_W-1:0]) &&
          pipe_evict_vic_has_data_s4 && active[i]) begin
        data_line[i] <= pipe_evict_vic_buf_s4;
      end else if (evict_dbuf_alloc_gnt && (buf_pick == i[EVICT_W-1:0]) && active[i]) begin
        data_line[i] <= dbuf_pipe_line;
      end
    end
  end

endmodule
