// Bound assertions for the tracker array: one tracker per line, credits,
// and data buffer lines released once by their holder

module sch_trk_chk (
    clk,
    rst_n,
    pipe_trk_alloc_s4,
    pipe_trk_id_s4,
    pipe_trk_addr_s4,
    pipe_trk_buf_valid_s4,
    pipe_trk_buf_s4,
    pipe_trk_vic_s4,
    pipe_trk_vic_id_s4,
    pipe_trk_vic_capture_s4,
    pipe_trk_vic_buf_s4,
    pipe_trk_vic_has_data_s4,
    trk_pipe_active,
    trk_pipe_line,
    trk_pipe_next_free_valid,
    trk_pipe_next_free_id,
    trk_pipe_free_count,
    ing_trk_rsv_valid,
    trk_ing_rsv_ready,
    trk_ing_rsv_trk,
    trk_mem_wr_valid,
    mem_trk_wr_ready,
    trk_mem_wr_free,
    trk_mem_rd_valid,
    mem_trk_rd_ready,
    egr_trk_dat_sent,
    egr_trk_retry_grant_sent,
    egr_trk_retry_grant_trk,
    active,
    rsv,
    wake_req,
    free_valid,
    free_line,
    evict_dbuf_free,
    trk_dbuf_alloc_gnt,
    dbuf_trk_line,
    trk_mout_rec_valid,
    trk_mout_rec,
    mout_abort,
    mout_retire_valid,
    mout_retire_xid,
    recs,
    pipe_trk_mem_read_s4,
    pipe_trk_vwr_s4,
    pipe_trk_vwr_line_addr_s4,
    vwr_pop,
    vwr_head_line,
    vwr_full,
    trk_mem_rd_line_addr
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  input logic clk;
  input logic rst_n;
  input logic pipe_trk_alloc_s4;
  input logic [TRK_W-1:0] pipe_trk_id_s4;
  input logic [ADDR_W-1:0] pipe_trk_addr_s4;
  input logic pipe_trk_buf_valid_s4;
  input logic [DBUF_W-1:0] pipe_trk_buf_s4;
  input logic pipe_trk_vic_s4;
  input logic [TRK_W-1:0] pipe_trk_vic_id_s4;
  input logic pipe_trk_vic_capture_s4;
  input logic [DBUF_W-1:0] pipe_trk_vic_buf_s4;
  input logic pipe_trk_vic_has_data_s4;
  input logic [TRACKERS-1:0] trk_pipe_active;
  input logic [TRACKERS*LINE_ADDR_W-1:0] trk_pipe_line;
  input logic trk_pipe_next_free_valid;
  input logic [TRK_W-1:0] trk_pipe_next_free_id;
  input logic [TRK_W:0] trk_pipe_free_count;
  input logic ing_trk_rsv_valid;
  input logic trk_ing_rsv_ready;
  input logic [TRK_W-1:0] trk_ing_rsv_trk;
  input logic trk_mem_wr_valid;
  input logic mem_trk_wr_ready;
  input logic trk_mem_wr_free;
  input logic trk_mem_rd_valid;
  input logic mem_trk_rd_ready;
  input logic egr_trk_dat_sent;
  input logic egr_trk_retry_grant_sent;
  input logic [TRK_W-1:0] egr_trk_retry_grant_trk;
  input logic [TRACKERS-1:0] active;
  input logic [TRACKERS-1:0] rsv;
  input logic [TRACKERS-1:0] wake_req;
  input logic [TRACKERS-1:0] free_valid;
  input logic [DBUF_W-1:0] free_line[TRACKERS];
  input logic [DBUF_LINES-1:0] evict_dbuf_free;
  input logic trk_dbuf_alloc_gnt;
  input logic [DBUF_W-1:0] dbuf_trk_line;
  input logic trk_mout_rec_valid;
  input logic [SNP_W-1:0] trk_mout_rec;
  input logic mout_abort;
  input logic mout_retire_valid;
  input logic [XID_W-1:0] mout_retire_xid;
  input logic [2:0] recs[TRACKERS];
  input logic pipe_trk_mem_read_s4;
  input logic pipe_trk_vwr_s4;
  input logic [LINE_ADDR_W-1:0] pipe_trk_vwr_line_addr_s4;
  input logic vwr_pop;
  input logic [LINE_ADDR_W-1:0] vwr_head_line;
  input logic vwr_full;
  input logic [LINE_ADDR_W-1:0] trk_mem_rd_line_addr;

  // Records the trackers queue: their own kinds and ids, never in an abort cycle
  wire [SNP_OPC_W-1:0] rec_opc = trk_mout_rec[SNP_OPC_LSB+:SNP_OPC_W];
  wire [XID_W-1:0] rec_xid = trk_mout_rec[SNP_XID_LSB+:XID_W];
  a_rec_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mout_rec_valid |-> (rec_opc == REC_GRANT || rec_opc == REC_FETCH ||
      rec_opc == REC_HOME_WRITE) && rec_xid < TRACKERS && active[rec_xid[TRK_W-1:0]]);
  a_rec_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) mout_abort |-> !trk_mout_rec_valid);
  a_retire_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mout_retire_valid && !mout_abort && mout_retire_xid < TRACKERS |->
      active[mout_retire_xid[TRK_W-1:0]] && recs[mout_retire_xid[TRK_W-1:0]] != 0);

  wire [TRACKERS-1:0] free_now = ~active & ~wake_req & ~rsv;
  wire [LINE_ADDR_W-1:0] alloc_line = pipe_trk_addr_s4[ADDR_W-1:LINE_OFS_W];

  // One tracker per line
  always @(posedge clk) begin
    if (rst_n && pipe_trk_alloc_s4) begin
      for (int t = 0; t < TRACKERS; t++) begin
        a_one_per_line :
        assert (!(trk_pipe_active[t] && trk_pipe_line[t*LINE_ADDR_W+:LINE_ADDR_W] == alloc_line))
        else $error("tracker %0d allocated for a line that tracker %0d holds", pipe_trk_id_s4, t);
      end
    end
  end

  // Home reads stay behind queued victim writes of their line
  // The model counts victim writes per line from the pushes and pops alone, apart from the CAM.
  int unsigned vwr_queued[logic [LINE_ADDR_W-1:0]];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vwr_queued.delete();
    end else begin
      if (pipe_trk_alloc_s4 && pipe_trk_mem_read_s4) begin
        a_s4_read_after_vwr :
        assert (!vwr_queued.exists(alloc_line))
        else $error("S4 read of line %h while a victim write of it is queued", alloc_line);
      end
      if (trk_mem_rd_valid) begin
        a_trk_read_after_vwr :
        assert (!vwr_queued.exists(trk_mem_rd_line_addr))
        else
          $error("tracker read of line %h offered while a victim write of it is queued",
                 trk_mem_rd_line_addr);
      end
      a_vwr_room :
      assert (!(pipe_trk_vwr_s4 && vwr_full))
      else $error("victim write pushed into a full queue");
      if (vwr_pop) begin
        a_vwr_pop_queued :
        assert (vwr_queued.exists(vwr_head_line))
        else $error("victim write of line %h taken but never queued", vwr_head_line);
        if (vwr_queued.exists(vwr_head_line)) begin
          if (vwr_queued[vwr_head_line] == 1) vwr_queued.delete(vwr_head_line);
          else vwr_queued[vwr_head_line] -= 1;
        end
      end
      if (pipe_trk_vwr_s4) begin
        if (vwr_queued.exists(pipe_trk_vwr_line_addr_s4)) vwr_queued[pipe_trk_vwr_line_addr_s4] += 1;
        else vwr_queued[pipe_trk_vwr_line_addr_s4] = 1;
      end
    end
  end

  // Credits
  a_next_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_pipe_next_free_valid |-> free_now[trk_pipe_next_free_id]);
  a_rsv_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_ing_rsv_ready |-> free_now[trk_ing_rsv_trk]);
  a_rsv_not_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_rsv_valid && trk_ing_rsv_ready |-> !(pipe_trk_alloc_s4 && pipe_trk_id_s4 == trk_ing_rsv_trk));
  // Nothing gives a reservation back while its RetryGrant waits to leave
  a_retry_grant_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_trk_retry_grant_sent |-> rsv[egr_trk_retry_grant_trk]);
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) trk_pipe_free_count <= $countones(free_now));
  a_alloc_new_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_trk_alloc_s4 |=> !(trk_pipe_next_free_valid &&
      trk_pipe_next_free_id == $past(
      pipe_trk_id_s4
  )));

  // Data buffer lines held by trackers, each released exactly once. A captured
  // victim's line counts only where the tracker takes it.
  logic [TRACKERS-1:0] adopt;
  for (genvar t = 0; t < TRACKERS; t++) begin : g_adopt
    assign adopt[t] = sch_trk.g_trk[t].u_entry.capture;
  end

  logic [DBUF_LINES-1:0] held;
  logic [DBUF_LINES-1:0] take;
  logic [DBUF_LINES-1:0] release_now;
  always_comb begin
    take = '0;
    if (pipe_trk_alloc_s4 && pipe_trk_buf_valid_s4) take[pipe_trk_buf_s4] = 1'b1;
    if (pipe_trk_vic_s4 && pipe_trk_vic_has_data_s4 && adopt[pipe_trk_vic_id_s4])
      take[pipe_trk_vic_buf_s4] = 1'b1;
    if (trk_dbuf_alloc_gnt) take[dbuf_trk_line] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      release_now = '0;
      for (int t = 0; t < TRACKERS; t++) begin
        if (free_valid[t]) begin
          a_free_held :
          assert (held[free_line[t]] && !release_now[free_line[t]])
          else
            $error("tracker %0d releases data buffer line %0d it does not hold", t, free_line[t]);
          a_free_not_evict :
          assert (!evict_dbuf_free[free_line[t]])
          else
            $error(
                "data buffer line %0d released by a tracker and an eviction entry", free_line[t]
            );
          release_now[free_line[t]] = 1'b1;
        end
      end
      for (int l = 0; l < DBUF_LINES; l++) begin
        if (take[l]) begin
          a_take_free :
          assert (!held[l] || release_now[l])
          else $error("data buffer line %0d handed to a tracker while a tracker holds it", l);
        end
      end
      held <= (held & ~release_now) | take;
    end
  end

endmodule

bind sch_trk sch_trk_chk u_trk_chk (.*);
