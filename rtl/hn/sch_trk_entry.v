// One home tracker. It holds a request from its S4 allocation until the grant
// has left and, for cacheable grants, its CompAck is in. Each snoop answer clears
// its agent's bit in the pending vector, owner data lands in the tracker's data
// buffer line, and a memory read waits until no dirty owner data can come. Between transactions
// the same flops hold a reservation for a retried request.
// On a mirrored line the entry also counts its records until the mirror has
// retired them, queues the Grant, Fetch and HomeWrite records it owes, and
// falls back to a home read when a mirror fill or fetch fails. An AMO hands its
// word to sch_trk_amo once the line is in, and a forwarded request sends no grant
// of ours when the owner answers with its writeback.

module sch_trk_entry (
    clk,
    rst_n,
    progress_timeout,
    rsv_timeout,
    alloc,
    alloc_requester,
    alloc_txn,
    alloc_line,
    alloc_mask,
    alloc_set,
    alloc_way,
    alloc_pinned,
    alloc_owner_wait,
    alloc_owner,
    alloc_any_owner,
    alloc_buf_valid,
    alloc_buf,
    alloc_mem_read,
    alloc_read_after,
    alloc_grant,
    alloc_fwd,
    alloc_mirrored,
    alloc_rec_count,
    alloc_rec_hold,
    alloc_fill,
    ack_load,
    ack_load_vec,
    snoop_ack,
    rsp_src,
    snoop_ack_victim_sent,
    snoop_ack_after_wb,
    comp_ack,
    dat_notice,
    dat_notice_opcode,
    dat_notice_src,
    dat_notice_hdr_only,
    wb_event,
    wb_event_src,
    lookup_src,
    lookup_opcode,
    lookup_beat,
    vic,
    vic_capture,
    vic_hdr,
    vic_buf,
    vic_has_data,
    rd_taken,
    rd_done,
    rd_poisoned,
    wr_taken,
    wr_done,
    dat_taken,
    dat_sent,
    dat_sent_poison,
    rsp_taken,
    amo_taken,
    amo_done,
    amo_done_old,
    amo_done_poison,
    wake_taken,
    reserve,
    reserve_agent,
    reserve_txn,
    reserve_claimed,
    rsv_claim,
    rsv_release,
    rsv_drop,
    rsv_sent,
    retire,
    mirror_abort,
    early_ok,
    fill_fail,
    fill_sent,
    fill_wait_end,
    rec_taken,
    buf_gnt,
    buf_gnt_line,
    active,
    line,
    set,
    way,
    pinned,
    requester,
    txn,
    mask,
    data_line,
    buf_ok,
    dat_req,
    dat_opcode,
    dat_state,
    dat_fast_ok,
    rsp_req,
    rsp_opcode,
    rsp_poison,
    amo_req,
    forwarded,
    wr_word_only,
    rd_req,
    wr_req,
    wr_buf,
    done,
    free_valid,
    free_line,
    dat_wait_done,
    wake_req,
    wake_hdr,
    wake_buf,
    wake_has_data,
    rsv,
    rsv_park,
    rsv_agent,
    rsv_txn,
    timeout_hit,
    rsv_expired,
    poison_sent,
    ack_unexpected,
    comp_unexpected,
    pending,
    mirrored,
    recs,
    rec_req,
    rec_opcode,
    rec_owed,
    buf_req,
    fail_owed
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  localparam GRANT_W = 3;
  localparam [GRANT_W-1:0] GRANT_NONE = 3'd0;
  localparam [GRANT_W-1:0] GRANT_DATA_ACK = 3'd1;
  localparam [GRANT_W-1:0] GRANT_OWN_ACK = 3'd2;
  localparam [GRANT_W-1:0] GRANT_UPGRADE_ACK = 3'd3;
  localparam [GRANT_W-1:0] GRANT_IO_READ = 3'd4;
  localparam [GRANT_W-1:0] GRANT_IO_WRITE = 3'd5;
  localparam [GRANT_W-1:0] GRANT_AMO = 3'd6;
  localparam HDR_W = DAT_DATA_LSB;
  localparam REC_W = 3;

  input clk;
  input rst_n;
  input [TIMER_W-1:0] progress_timeout;
  input [TIMER_W-1:0] rsv_timeout;
  input alloc;
  input [NODE_W-1:0] alloc_requester;
  input [TXN_W-1:0] alloc_txn;
  input [LINE_ADDR_W-1:0] alloc_line;
  input [MASK_W-1:0] alloc_mask;
  input [SF_SET_W_MAX-1:0] alloc_set;
  input [WAY_W-1:0] alloc_way;
  input alloc_pinned;
  input alloc_owner_wait;
  input [AGENT_W-1:0] alloc_owner;
  input alloc_any_owner;
  input alloc_buf_valid;
  input [DBUF_W-1:0] alloc_buf;
  input alloc_mem_read;
  input alloc_read_after;
  input [GRANT_W-1:0] alloc_grant;
  input alloc_fwd;
  input alloc_mirrored;
  input [1:0] alloc_rec_count;
  input alloc_rec_hold;
  input alloc_fill;
  input ack_load;
  input [AGENTS-1:0] ack_load_vec;
  input snoop_ack;
  input [AGENT_W-1:0] rsp_src;
  input snoop_ack_victim_sent;
  input snoop_ack_after_wb;
  input comp_ack;
  input dat_notice;
  input [DAT_OPC_W-1:0] dat_notice_opcode;
  input [AGENT_W-1:0] dat_notice_src;
  input dat_notice_hdr_only;
  input wb_event;
  input [AGENT_W-1:0] wb_event_src;
  input [AGENT_W-1:0] lookup_src;
  input [DAT_OPC_W-1:0] lookup_opcode;
  input lookup_beat;
  input vic;
  input vic_capture;
  input [HDR_W-1:0] vic_hdr;
  input [DBUF_W-1:0] vic_buf;
  input vic_has_data;
  input rd_taken;
  input rd_done;
  input rd_poisoned;
  input wr_taken;
  input wr_done;
  input dat_taken;
  input dat_sent;
  input dat_sent_poison;
  input rsp_taken;
  input amo_taken;
  input amo_done;
  input [WORD_W-1:0] amo_done_old;
  input amo_done_poison;
  input wake_taken;
  input reserve;
  input [AGENT_W-1:0] reserve_agent;
  input [TXN_W-1:0] reserve_txn;
  input reserve_claimed;
  input rsv_claim;
  input rsv_release;
  input rsv_drop;
  input rsv_sent;
  input retire;
  input mirror_abort;
  input early_ok;
  input fill_fail;
  input fill_sent;
  input fill_wait_end;
  input rec_taken;
  input buf_gnt;
  input [DBUF_W-1:0] buf_gnt_line;
  output reg active;
  output reg [LINE_ADDR_W-1:0] line;
  output reg [SF_SET_W_MAX-1:0] set;
  output reg [WAY_W-1:0] way;
  output reg pinned;
  output reg [NODE_W-1:0] requester;
  output reg [TXN_W-1:0] txn;
  output reg [MASK_W-1:0] mask;
  output reg [DBUF_W-1:0] data_line;
  output buf_ok;
  output reg dat_req;
  output [DAT_OPC_W-1:0] dat_opcode;
  output [DAT_STATE_W-1:0] dat_state;
  output dat_fast_ok;
  output reg rsp_req;
  output reg [RSP_OPC_W-1:0] rsp_opcode;
  output reg rsp_poison;
  output reg amo_req;
  output forwarded;
  output wr_word_only;
  output rd_req;
  output reg wr_req;
  output [DBUF_W-1:0] wr_buf;
  output reg done;
  output reg free_valid;
  output reg [DBUF_W-1:0] free_line;
  output reg dat_wait_done;
  output reg wake_req;
  output reg [HDR_W-1:0] wake_hdr;
  output reg [DBUF_W-1:0] wake_buf;
  output reg wake_has_data;
  output reg rsv;
  output rsv_park;
  output reg [AGENT_W-1:0] rsv_agent;
  output reg [TXN_W-1:0] rsv_txn;
  output reg timeout_hit;
  output reg rsv_expired;
  output reg poison_sent;
  output ack_unexpected;
  output comp_unexpected;
  output reg [AGENTS-1:0] pending;
  output reg mirrored;
  output reg [REC_W-1:0] recs;
  output rec_req;
  output [SNP_OPC_W-1:0] rec_opcode;
  output rec_owed;
  output buf_req;
  output fail_owed;

  reg [GRANT_W-1:0] grant;
  reg [AGENTS-1:0] wb_owed;
  reg fwd;
  reg fwd_done;
  reg acks_loaded;
  reg pending_none;
  reg comp_owed;
  reg owner_pend;
  reg [AGENT_W-1:0] owner;
  reg any_owner;
  reg owner_dirty;
  reg io_wait;
  reg buf_valid;
  reg rd_need;
  reg rd_pend;
  reg wr_pend;
  reg vic_wr_req;
  reg vic_wr_pend;
  reg [DBUF_W-1:0] vic_line;
  reg launched;
  reg dat_done;
  reg rsp_done;
  reg comp_in;
  reg wait_released;
  reg timed_out;
  reg parked;
  reg rsv_claimed;
  reg rsv_replay;
  reg rsv_entered;
  reg rsv_grant_out;
  reg [TIMER_W-1:0] timer;

  // Mirror state
  reg hold_pend;
  reg fill_pend;
  reg fill_closed;
  reg fill_held;
  reg early_hold;
  reg mirror_failed;
  reg fetch_buf;
  reg fetch_rec;
  reg fetch_wait;
  reg recovered;
  reg grant_rec_req;
  reg grant_rec_done;
  reg hw_rec;
  reg hw_dat;
  reg hw_queued;

  // Snoop answers, taken only from an agent that was snooped and has not answered yet.
  // A tainted-set miss snoops every agent, so an InvAck and the owner's InvWB can land in
  // the same cycle and both clear their bits. Should one agent send both, the writeback,
  // whose data is already in our line, is the answer and the InvAck is logged.
  // A writeback whose beat 0 is in our line sets the agent's wb_owed bit, and the writeback
  // stays the answer until its header clears pending, even if other beats from the agent end
  // it early. Ingress flags an ack in the two cycles before the bit is set.
  wire [AGENTS-1:0] pending_base = ack_load ? ack_load_vec : pending;
  wire owner_wb = active && dat_notice && ((dat_notice_opcode == DAT_INV_WB) ||
      (dat_notice_opcode == DAT_DGD_WB)) && pending_base[dat_notice_src];
  wire [AGENTS-1:0] ack_open = pending_base & ~wb_owed;
  wire ack_taken = active && snoop_ack && !snoop_ack_after_wb && ack_open[rsp_src] &&
      !(owner_wb && (dat_notice_src == rsp_src));
  assign ack_unexpected = snoop_ack && !ack_taken;
  wire [AGENTS-1:0] answered = ({{(AGENTS - 1) {1'b0}}, ack_taken} << rsp_src) |
      ({{(AGENTS - 1) {1'b0}}, owner_wb} << dat_notice_src);
  wire [AGENTS-1:0] pending_next = pending_base & ~answered;
  wire [AGENTS-1:0] wb_owed_next = (wb_owed | ({{(AGENTS - 1) {1'b0}}, wb_event} << wb_event_src))
      & pending_next;
  wire from_owner_wb = owner_wb && (any_owner || (dat_notice_src == owner));
  wire owner_clear_ack = ack_taken && !snoop_ack_victim_sent && !any_owner && (rsp_src == owner);

  // IO write data only from the requester, and CompAck only from the agent we granted
  wire from_requester = ({1'b0, dat_notice_src} == requester);
  wire io_data_in = dat_notice && (dat_notice_opcode == DAT_IO_WR_DATA) && io_wait &&
      from_requester;
  wire comp_in_now = comp_ack && active && comp_owed && !comp_in && ({1'b0, rsp_src} == requester);
  assign comp_unexpected = comp_ack && !comp_in_now;
  // A victim captured after the grant left would swap the line under egress,
  // so it is parked and handed back instead
  wire capture = vic && vic_capture && !launched;
  wire park = vic && (!vic_capture || launched);

  // A WrIO keeps its own line on capture, because IO bytes may already be in
  // it or on their way through the id lookup. The victim's line is written to
  // memory first, and the line is then read back into our line, where the
  // read fills only the bytes that the IO data left free.
  wire io_capture = capture && vic_has_data && (grant == GRANT_IO_WRITE);
  wire swap_capture = capture && vic_has_data && (grant != GRANT_IO_WRITE);
  wire vic_wr_open = vic_wr_req || vic_wr_pend;
  wire vic_wr_done = wr_done && vic_wr_pend;

  // Waiting
  // The empty set is kept in a flop of its own, because the fast grant path has no time for a
  // 32-input reduction
  wire acks_clear = acks_loaded && pending_none;
  wire resolved = active && acks_clear && !owner_pend && !io_wait;
  // An owner that forwarded the line answers with InvWB or DgdWB, and then there is nothing to read
  wire read_wanted = rd_need && !owner_dirty && !fwd_done;
  // A read issued while an older one is open could be overtaken by its stale fill
  assign rd_req = resolved && read_wanted && !vic_wr_open && !rd_pend;
  wire is_dat_grant = (grant == GRANT_DATA_ACK) || (grant == GRANT_OWN_ACK) ||
      (grant == GRANT_IO_READ);

  // Poison recovery. A poisoned home read of a mirrored line gives its buffer line back at once,
  // takes one that counts toward the DAT-in cap, sends a Fetch, and waits for RecoveryData there.
  // The old line is not kept while the new one is awaited, because it may be one of the lines
  // that reads and victims must always find. A FillFail or an abort ends the recovery with a
  // second home read into the new line.
  // A forward of an ownership request queued its Grant record in S4, so the mirror would hold a
  // Fetch for a victim from the requester, which has no line yet. Its poisoned read goes out as it is.
  wire fetch_ok = mirrored && !mirror_failed && (is_dat_grant || (grant == GRANT_AMO)) &&
      !(fwd && (grant == GRANT_OWN_ACK));
  wire fetch_start = rd_done && rd_poisoned && fetch_ok;
  wire fetching = fetch_buf || fetch_rec || fetch_wait;
  wire recovery_in = dat_notice && (dat_notice_opcode == DAT_RECOVERY_DATA) && fetch_wait;
  wire fetch_fail = fetch_wait && (fill_fail || mirror_abort);
  wire fetch_drop = fetch_rec && mirror_abort;
  // A Fill that had left when mirroring was aborted may still be served, so it waits for the
  // CompAck, a FillFail or the end of the shared fill wait. One that had not left is a home read
  // at once.
  wire fill_open = fill_pend && !comp_in && !comp_in_now;
  wire fill_left = fill_closed || fill_sent;
  wire fill_wait_over = fill_wait_end && (fill_held || (mirror_abort && fill_left));
  wire fill_lost = fill_open && (fill_fail || (mirror_abort && !fill_left) || fill_wait_over);
  assign fail_owed = active && (fill_open || fetch_wait);

  wire data_ready = resolved && !read_wanted && (!rd_pend || rd_done) && !fetch_start && !fetching;

  // An OwnAck of a mirrored line follows its Grant record, and a held grant waits for the
  // retirement of the first record of the transaction
  wire grant_rec_need = mirrored && (grant == GRANT_OWN_ACK) && !fwd;
  // An ownership grant decided before the first MirrorAck since turn-on waits for it. Only
  // entries allocated in that gap wait, because a grant left over from before a drain would
  // otherwise wait on a turn-on that sends no record.
  wire early_wait = early_hold && !early_ok && ((grant == GRANT_OWN_ACK) ||
      (grant == GRANT_UPGRADE_ACK));
  wire launch = data_ready && !launched && !hold_pend && !early_wait &&
      (!grant_rec_need || grant_rec_done);
  // A HomeWrite is queued when the line's new contents are final, and its HomeData leaves from
  // the tracker's line once the record is taken. The IO write starts it at its memory write.
  // A RdShared or RdIO that snooped every agent for a lost SF entry rewrites the mirror copy too,
  // because the owner's copy waits at the mirror for a record that takes it
  wire hw_read = any_owner && ((grant == GRANT_IO_READ) || (grant == GRANT_DATA_ACK));
  wire hw_need = mirrored && ((grant == GRANT_IO_WRITE) || (grant == GRANT_AMO) || hw_read);

  assign rec_req = fetch_rec || grant_rec_req || hw_rec;
  assign rec_opcode = fetch_rec ? REC_FETCH : (hw_rec ? REC_HOME_WRITE : REC_GRANT);
  // We owe a HomeWrite from allocation until its record is taken, because an AMO queues it only
  // at amo_done, long after launch, and Stop or Handover could leave in between. The debt always
  // ends. An IO write queues it at launch, an AMO at amo_done or never once its word is poisoned,
  // and a read once its DataAck or IoRdData has left, also after a fill that failed or a poison
  // recovery. A read that sends no data of ours (a DCT forward, a fill the mirror served) ends it
  // when the entry is freed, and an abort clears mirrored.
  wire hw_owed = hw_need && !hw_queued && !rsp_poison;
  assign rec_owed = active && mirrored && (rec_req || !launched || hw_owed);
  assign buf_req = fetch_buf;

  // The poison gate is taken here, ahead of the tracker mux, because the fast grant path has
  // no time to spare
  assign dat_fast_ok = resolved && rd_pend && !read_wanted && !launched && is_dat_grant &&
      !hold_pend && !early_wait && !grant_rec_need && !fetching && !(rd_poisoned && fetch_ok);
  // The DAT-in lookup takes each kind of data only from its sender, before any byte is written.
  // Only beat 1 of the writeback already owed may follow its beat 0.
  wire lookup_wb = (lookup_opcode == DAT_INV_WB) || (lookup_opcode == DAT_DGD_WB);
  wire lookup_wb_ok = pending[lookup_src] && (lookup_beat || !wb_owed[lookup_src]);
  wire lookup_ok = (lookup_wb && lookup_wb_ok) || ((lookup_opcode == DAT_IO_WR_DATA) &&
      io_wait && ({1'b0, lookup_src} == requester)) ||
      ((lookup_opcode == DAT_RECOVERY_DATA) && fetch_wait);
  assign buf_ok = active && buf_valid && lookup_ok;

  assign dat_opcode = hw_dat ? DAT_HOME_DATA : ((grant == GRANT_DATA_ACK) ? DAT_DATA_ACK :
      ((grant == GRANT_OWN_ACK) ? DAT_OWN_ACK : DAT_IO_RD_DATA));
  assign dat_state = hw_dat ? GRANT_I : ((grant == GRANT_DATA_ACK) ? GRANT_S :
      ((grant == GRANT_OWN_ACK) ? ((owner_dirty && !mirrored) ? GRANT_M : GRANT_E) : GRANT_I));

  assign wr_buf = vic_wr_req ? vic_line : data_line;
  assign forwarded = fwd || fill_closed;

  // An AMO writes only its word, unless memory lacks the rest of the line too (dirty owner data
  // or a mirror repair)
  assign wr_word_only = (grant == GRANT_AMO) && !owner_dirty && !recovered;

  // Completion
  wire no_write = !wr_req && !wr_pend;
  wire finished = launched && (((grant == GRANT_DATA_ACK) || (grant == GRANT_OWN_ACK)) ?
      (dat_done && comp_in && no_write) : ((grant == GRANT_UPGRADE_ACK) ? (rsp_done && comp_in) :
      ((grant == GRANT_IO_READ) ? (dat_done && no_write) : rsp_done)));
  wire mirror_done = (recs == {REC_W{1'b0}}) && !rec_req && !hw_dat;
  wire complete = active && finished && mirror_done;

  // A cacheable grant gives its buffer line back once the data has left and no
  // write needs it, instead of holding it through the CompAck round trip. An open
  // fill keeps its line for the home read that a FillFail needs.
  wire buf_spent = active && buf_valid && launched && dat_done && no_write && !complete &&
      !fill_pend && !hw_need;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      grant <= GRANT_NONE;
      fwd <= 1'b0;
      fwd_done <= 1'b0;
      amo_req <= 1'b0;
      rsp_poison <= 1'b0;
      pending <= {AGENTS{1'b0}};
      wb_owed <= {AGENTS{1'b0}};
      pending_none <= 1'b1;
      acks_loaded <= 1'b0;
      owner_pend <= 1'b0;
      any_owner <= 1'b0;
      owner_dirty <= 1'b0;
      io_wait <= 1'b0;
      buf_valid <= 1'b0;
      rd_need <= 1'b0;
      rd_pend <= 1'b0;
      wr_req <= 1'b0;
      wr_pend <= 1'b0;
      vic_wr_req <= 1'b0;
      vic_wr_pend <= 1'b0;
      launched <= 1'b0;
      dat_req <= 1'b0;
      dat_done <= 1'b0;
      rsp_req <= 1'b0;
      rsp_done <= 1'b0;
      comp_owed <= 1'b0;
      comp_in <= 1'b0;
      wait_released <= 1'b0;
      timed_out <= 1'b0;
      timer <= {TIMER_W{1'b0}};
      done <= 1'b0;
      free_valid <= 1'b0;
      dat_wait_done <= 1'b0;
      wake_req <= 1'b0;
      parked <= 1'b0;
      rsv <= 1'b0;
      rsv_claimed <= 1'b0;
      rsv_replay <= 1'b0;
      rsv_entered <= 1'b0;
      rsv_grant_out <= 1'b0;
      rsp_opcode <= RSP_WR_PULL;
      timeout_hit <= 1'b0;
      rsv_expired <= 1'b0;
      poison_sent <= 1'b0;
      pinned <= 1'b0;
      mirrored <= 1'b0;
      recs <= {REC_W{1'b0}};
      hold_pend <= 1'b0;
      fill_pend <= 1'b0;
      fill_closed <= 1'b0;
      fill_held <= 1'b0;
      early_hold <= 1'b0;
      mirror_failed <= 1'b0;
      fetch_buf <= 1'b0;
      fetch_rec <= 1'b0;
      fetch_wait <= 1'b0;
      recovered <= 1'b0;
      grant_rec_req <= 1'b0;
      grant_rec_done <= 1'b0;
      hw_rec <= 1'b0;
      hw_dat <= 1'b0;
      hw_queued <= 1'b0;
    end else begin
      done <= complete;
      free_valid <= 1'b0;
      dat_wait_done <= 1'b0;
      timeout_hit <= 1'b0;
      rsv_expired <= 1'b0;
      poison_sent <= 1'b0;

      if (alloc) begin
        active <= 1'b1;
        grant <= alloc_grant;
        fwd <= alloc_fwd;
        fwd_done <= 1'b0;
        amo_req <= 1'b0;
        rsp_poison <= 1'b0;
        pinned <= alloc_pinned;
        acks_loaded <= 1'b0;
        pending <= {AGENTS{1'b0}};
        wb_owed <= {AGENTS{1'b0}};
        pending_none <= 1'b1;
        owner_pend <= alloc_owner_wait;
        any_owner <= alloc_any_owner;
        owner_dirty <= 1'b0;
        io_wait <= (alloc_grant == GRANT_IO_WRITE);
        buf_valid <= alloc_buf_valid;
        rd_need <= alloc_read_after || ((alloc_grant == GRANT_IO_WRITE) && !alloc_mem_read);
        rd_pend <= alloc_mem_read;
        wr_req <= 1'b0;
        wr_pend <= 1'b0;
        vic_wr_req <= 1'b0;
        vic_wr_pend <= 1'b0;
        launched <= alloc_fill;
        dat_req <= 1'b0;
        dat_done <= alloc_fill;
        rsp_req <= (alloc_grant == GRANT_IO_WRITE);
        rsp_opcode <= RSP_WR_PULL;
        parked <= 1'b0;
        rsp_done <= 1'b0;
        comp_owed <= (alloc_grant == GRANT_DATA_ACK) || (alloc_grant == GRANT_OWN_ACK) ||
            (alloc_grant == GRANT_UPGRADE_ACK);
        comp_in <= 1'b0;
        wait_released <= 1'b0;
        timed_out <= 1'b0;
        timer <= {TIMER_W{1'b0}};
        rsv <= 1'b0;
        mirrored <= alloc_mirrored;
        recs <= {1'b0, alloc_rec_count};
        hold_pend <= alloc_rec_hold;
        fill_pend <= alloc_fill;
        fill_closed <= 1'b0;
        fill_held <= 1'b0;
        early_hold <= alloc_mirrored && !early_ok;
        mirror_failed <= 1'b0;
        fetch_buf <= 1'b0;
        fetch_rec <= 1'b0;
        fetch_wait <= 1'b0;
        recovered <= 1'b0;
        grant_rec_req <= 1'b0;
        grant_rec_done <= 1'b0;
        hw_rec <= 1'b0;
        hw_dat <= 1'b0;
        hw_queued <= 1'b0;
      end else if (active) begin
        // Pending snoop answers
        if (ack_load) begin
          acks_loaded <= 1'b1;
        end
        pending <= pending_next;
        wb_owed <= wb_owed_next;
        pending_none <= (pending_next == {AGENTS{1'b0}});

        // Owner data
        if (from_owner_wb || owner_clear_ack) begin
          owner_pend <= 1'b0;
        end
        if (from_owner_wb && !dat_notice_hdr_only) begin
          owner_dirty <= 1'b1;
        end
        if (from_owner_wb && fwd) begin
          fwd_done <= 1'b1;
        end
        if (capture) begin
          owner_pend <= 1'b0;
        end
        if (swap_capture) begin
          owner_dirty <= 1'b1;
          buf_valid   <= 1'b1;
          free_valid  <= buf_valid;
        end
        if (io_capture) begin
          vic_wr_req <= 1'b1;
          wr_req     <= 1'b1;
        end
        if (io_data_in) begin
          io_wait <= 1'b0;
        end

        if (park) begin
          parked <= 1'b1;
        end

        // Memory read
        if (io_capture) begin
          rd_need <= 1'b1;
        end else if (rd_taken) begin
          rd_need <= 1'b0;
          rd_pend <= 1'b1;
        end
        if (resolved && rd_need && owner_dirty) begin
          rd_need <= 1'b0;
        end
        if (rd_done) begin
          rd_pend <= 1'b0;
        end

        // DAT in no longer awaited
        if (resolved && !wait_released) begin
          wait_released <= 1'b1;
          dat_wait_done <= buf_valid;
        end

        // Grant
        if (launch) begin
          launched <= 1'b1;
          if (fwd_done) begin
            // The owner sent the grant, we only write its dirty data
            dat_done <= 1'b1;
            wr_req   <= owner_dirty;
          end else if (grant == GRANT_AMO) begin
            amo_req <= 1'b1;
          end else if (is_dat_grant) begin
            dat_req <= !dat_taken;
            wr_req  <= (owner_dirty && ((grant != GRANT_OWN_ACK) || mirrored)) || recovered;
          end else if (grant == GRANT_UPGRADE_ACK) begin
            rsp_req <= 1'b1;
            rsp_opcode <= RSP_UPGRADE_ACK;
          end else begin
            wr_req <= 1'b1;
            hw_rec <= hw_need;
          end
        end
        if (dat_taken) begin
          dat_req <= 1'b0;
        end
        if (dat_sent) begin
          dat_done <= 1'b1;
          hw_dat <= 1'b0;
          poison_sent <= dat_sent_poison && !hw_dat;
        end
        // a read's HomeWrite waits until its DataAck or IoRdData has left, as both use our DAT port
        if (dat_sent && !hw_dat && hw_read) begin
          hw_rec <= mirrored;
        end

        // Atomic, a poisoned word is answered at once and never written
        if (amo_taken) begin
          amo_req <= 1'b0;
        end
        if (amo_done) begin
          rsp_poison <= amo_done_poison;
          if (amo_done_poison) begin
            rsp_req <= 1'b1;
            rsp_opcode <= RSP_AMO_RESP;
          end else begin
            wr_req <= 1'b1;
            hw_rec <= hw_need;
          end
        end
        if (rsp_taken) begin
          rsp_req <= 1'b0;
          if (rsp_opcode != RSP_WR_PULL) begin
            rsp_done <= 1'b1;
          end
          if (rsp_poison) begin
            poison_sent <= 1'b1;
          end
        end

        // Memory write, the captured victim's line ahead of our own
        if (wr_taken) begin
          wr_req <= 1'b0;
          if (vic_wr_req) begin
            vic_wr_req  <= 1'b0;
            vic_wr_pend <= 1'b1;
          end else begin
            wr_pend <= 1'b1;
          end
        end
        if (vic_wr_done) begin
          vic_wr_pend <= 1'b0;
          free_valid  <= 1'b1;
        end else if (wr_done) begin
          wr_pend <= 1'b0;
          if (grant == GRANT_IO_WRITE) begin
            rsp_req <= 1'b1;
            rsp_opcode <= RSP_WR_DONE;
          end else if (grant == GRANT_AMO) begin
            rsp_req <= 1'b1;
            rsp_opcode <= RSP_AMO_RESP;
          end
        end

        if (comp_in_now) begin
          comp_in <= 1'b1;
        end

        if (buf_spent) begin
          free_valid <= 1'b1;
          buf_valid  <= 1'b0;
        end

        // Mirror records and their retirement
        if (mirror_abort) begin
          recs <= {REC_W{1'b0}};
        end else begin
          recs <= recs + {{(REC_W - 1) {1'b0}}, rec_taken} - {{(REC_W - 1) {1'b0}}, retire};
        end
        if (retire || mirror_abort) begin
          hold_pend <= 1'b0;
        end
        if (mirror_abort) begin
          mirrored <= 1'b0;
          grant_rec_req <= 1'b0;
          hw_rec <= 1'b0;
          if (hw_dat && dat_req && !dat_taken) begin
            dat_req <= 1'b0;
            hw_dat  <= 1'b0;
          end
        end else begin
          if (data_ready && grant_rec_need && !grant_rec_req && !grant_rec_done) begin
            grant_rec_req <= 1'b1;
          end
          if (rec_taken && !fetch_rec && !hw_rec) begin
            grant_rec_req  <= 1'b0;
            grant_rec_done <= 1'b1;
          end
          if (rec_taken && hw_rec) begin
            hw_rec    <= 1'b0;
            hw_dat    <= 1'b1;
            dat_req   <= 1'b1;
            hw_queued <= 1'b1;
          end
        end

        // Mirror fill: the grant is the mirror's until a FillFail, an abort or the fill wait
        // makes it a home read
        if (comp_in_now) begin
          fill_pend <= 1'b0;
        end
        if (fill_sent) begin
          fill_closed <= 1'b1;
        end
        if (mirror_abort && fill_open && fill_left) begin
          fill_held <= 1'b1;
        end
        if (comp_in_now || fill_lost) begin
          fill_held <= 1'b0;
        end
        if (early_ok) begin
          early_hold <= 1'b0;
        end
        if (fill_lost) begin
          fill_pend <= 1'b0;
          mirror_failed <= 1'b1;
          launched <= 1'b0;
          dat_done <= 1'b0;
          rd_need <= 1'b1;
        end

        // Fetch for a poisoned read
        if (fetch_start) begin
          fetch_buf  <= 1'b1;
          buf_valid  <= 1'b0;
          free_valid <= 1'b1;
        end
        if (fetch_buf && mirror_abort) begin
          mirror_failed <= 1'b1;
        end
        if (buf_gnt) begin
          fetch_buf <= 1'b0;
          buf_valid <= 1'b1;
          if (mirror_failed || mirror_abort) begin
            rd_need <= 1'b1;
            dat_wait_done <= 1'b1;
          end else begin
            fetch_rec <= 1'b1;
          end
        end
        if (fetch_rec && rec_taken) begin
          fetch_rec  <= 1'b0;
          fetch_wait <= 1'b1;
        end
        if (recovery_in) begin
          fetch_wait <= 1'b0;
          recovered <= 1'b1;
          dat_wait_done <= 1'b1;
        end
        if (fetch_fail || fetch_drop) begin
          fetch_rec <= 1'b0;
          fetch_wait <= 1'b0;
          mirror_failed <= 1'b1;
          rd_need <= 1'b1;
          dat_wait_done <= 1'b1;
        end

        // Progress timer
        if (timer != {TIMER_W{1'b1}}) begin
          timer <= timer + 1'b1;
        end
        if (!timed_out && (timer >= progress_timeout)) begin
          timed_out   <= 1'b1;
          timeout_hit <= 1'b1;
        end

        if (complete) begin
          active <= 1'b0;
          pinned <= 1'b0;
          free_valid <= buf_valid;
          buf_valid <= 1'b0;
          wake_req <= parked || park;
        end
      end else begin
        if (wake_taken) begin
          wake_req <= 1'b0;
        end

        // Reservation for a held or retried request
        // Once its header is in the pipe, only S4 may release it. Ingress gives back a
        // reservation whose header it answered itself, which is dropped only if no header
        // entered the pipe on it. The timer stays at zero until the RetryGrant has left on
        // RSP, because the agent can only count from the RetryGrant it receives, and that can
        // wait in the answer queue for RSP credit longer than RSV_TIMEOUT.
        if (reserve) begin
          rsv <= 1'b1;
          rsv_claimed <= reserve_claimed;
          rsv_replay <= reserve_claimed;
          rsv_entered <= 1'b0;
          rsv_grant_out <= 1'b0;
          timer <= {TIMER_W{1'b0}};
        end else if (rsv) begin
          if (rsv_claim) begin
            rsv_claimed <= 1'b1;
            rsv_entered <= 1'b1;
          end
          if (rsv_sent) begin
            rsv_grant_out <= 1'b1;
          end
          if (rsv_release || (rsv_drop && !rsv_entered && !rsv_claim)) begin
            rsv <= 1'b0;
          end else if (rsv_grant_out && (timer >= rsv_timeout) && !rsv_claimed && !rsv_claim) begin
            rsv <= 1'b0;
            rsv_expired <= 1'b1;
          end
          if (rsv_grant_out) begin
            timer <= timer + 1'b1;
          end
        end
      end
    end
  end

  // A replay's reservation holds no park entry, a RetryGrant's does
  assign rsv_park = rsv && !rsv_replay;

  // Payload
  always @(posedge clk) begin
    if (alloc) begin
      line <= alloc_line;
      set <= alloc_set;
      way <= alloc_way;
      requester <= alloc_requester;
      txn <= alloc_txn;
      mask <= alloc_mask;
      owner <= alloc_owner;
    end
    // An AMO has no byte mask, so the register keeps its old word for AMO_RESP
    if (active && amo_done) begin
      mask <= amo_done_old;
    end
    if (alloc) begin
      data_line <= alloc_buf;
    end else if (active && swap_capture) begin
      data_line <= vic_buf;
    end else if (active && buf_gnt) begin
      data_line <= buf_gnt_line;
    end
    if (active && io_capture) begin
      vic_line <= vic_buf;
    end
    if (active && vic_wr_done) begin
      free_line <= vic_line;
    end else if (active && (complete || buf_spent || swap_capture || fetch_start)) begin
      free_line <= data_line;
    end
    if (active && park) begin
      wake_hdr <= vic_hdr;
      wake_buf <= vic_buf;
      wake_has_data <= vic_has_data;
    end
    if (reserve) begin
      rsv_agent <= reserve_agent;
      rsv_txn   <= reserve_txn;
    end
  end

endmodule
