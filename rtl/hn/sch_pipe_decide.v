// S4 decision of the request pipeline. From the snoop filter result, the same-line holders and
// the free resources it chooses one outcome for the header (park, Retry, allocate a tracker, or
// for CleanEvict and VictimWB an answer without one), the entry the SF way takes, and the snoop,
// data buffer and memory read that go with a tracker allocation. A recall op of the failover walk
// moves its victim into the eviction buffer and leaves the way invalid.

module sch_pipe_decide (
    is_request,
    is_victim,
    is_recall,
    opcode,
    requester,
    woken,
    hold_any,
    hit,
    hit_way,
    hit_state,
    hit_sharers,
    victim_ok,
    victim_way,
    victim_state,
    tainted,
    tracker_ok,
    evict_avail,
    dbuf_avail,
    dbuf_avail_dat_wait,
    mem_rd_ok,
    park_room,
    vic_trk_capture,
    vic_trk_park,
    vic_trk_keep,
    vic_evict,
    vic_has_data,
    mirrored,
    fill_ok,
    early_ok,
    rec_room,
    wait_ok,
    blocked,
    outcome_alloc,
    outcome_park,
    outcome_retry,
    outcome_wait,
    short,
    sf_change,
    sf_way,
    sf_state,
    sf_sharers,
    sf_touch,
    evict_alloc,
    snp_kind,
    snp_vec,
    owner_wait,
    any_owner,
    buf_need,
    buf_dat_wait,
    mem_read,
    read_after,
    grant,
    pinned,
    opcode_out,
    fwd,
    vic_to_trk,
    vic_capture,
    vic_to_evict,
    vic_write,
    vic_unexpected,
    rec_first,
    rec_grant,
    rec_evict,
    rec_hold,
    fill
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_dir.vh"

  parameter AMO_EN = 1;
  parameter DCT_EN = 1;

  localparam SNP_KIND_NONE = 2'd0;
  localparam SNP_KIND_INV = 2'd1;
  localparam SNP_KIND_DGD = 2'd2;
  localparam GRANT_NONE = 3'd0;
  localparam GRANT_DATA_S = 3'd1;
  localparam GRANT_OWN = 3'd2;
  localparam GRANT_UPGRADE = 3'd3;
  localparam GRANT_IO_READ = 3'd4;
  localparam GRANT_IO_WRITE = 3'd5;
  localparam GRANT_AMO = 3'd6;
  localparam REC_NONE = 2'd0;
  localparam REC_FIRST_INV = 2'd1;
  localparam REC_FIRST_OWNER = 2'd2;
  localparam REC_FIRST_FILL = 2'd3;

  input is_request;
  input is_victim;
  input is_recall;
  input [REQ_OPC_W-1:0] opcode;
  input [AGENT_W-1:0] requester;
  input woken;
  input hold_any;
  input hit;
  input [WAY_W-1:0] hit_way;
  input [SF_STATE_W-1:0] hit_state;
  input [AGENTS-1:0] hit_sharers;
  input victim_ok;
  input [WAY_W-1:0] victim_way;
  input [SF_STATE_W-1:0] victim_state;
  input tainted;
  input tracker_ok;
  input evict_avail;
  input dbuf_avail;
  input dbuf_avail_dat_wait;
  input mem_rd_ok;
  input park_room;
  input vic_trk_capture;
  input vic_trk_park;
  input vic_trk_keep;
  input vic_evict;
  input vic_has_data;
  input mirrored;
  input fill_ok;
  input early_ok;
  input rec_room;
  input wait_ok;
  input [SHORT_W-1:0] blocked;
  output reg outcome_alloc;
  output reg outcome_park;
  output reg outcome_retry;
  output reg outcome_wait;
  output reg [SHORT_W-1:0] short;
  output reg sf_change;
  output reg [WAY_W-1:0] sf_way;
  output reg [SF_STATE_W-1:0] sf_state;
  output reg [AGENTS-1:0] sf_sharers;
  output reg sf_touch;
  output reg evict_alloc;
  output reg [1:0] snp_kind;
  output reg [AGENTS-1:0] snp_vec;
  output reg owner_wait;
  output reg any_owner;
  output reg buf_need;
  output reg buf_dat_wait;
  output reg mem_read;
  output reg read_after;
  output reg [2:0] grant;
  output reg pinned;
  output reg [REQ_OPC_W-1:0] opcode_out;
  output reg fwd;
  output reg vic_to_trk;
  output reg vic_capture;
  output reg vic_to_evict;
  output reg vic_write;
  output reg vic_unexpected;
  output reg [1:0] rec_first;
  output reg rec_grant;
  output reg rec_evict;
  output reg rec_hold;
  output reg fill;

  wire [AGENTS-1:0] requester_bit = {{(AGENTS - 1) {1'b0}}, 1'b1} << requester;
  wire hit_excl = hit && hit_state == SF_EXCL;
  wire requester_sharer = hit && |(hit_sharers & requester_bit);
  wire [AGENTS-1:0] others = hit_sharers & ~requester_bit;
  wire [AGENTS-1:0] left_sharers = hit_sharers & ~requester_bit;
  wire victim_held = victim_state == SF_SHARED || victim_state == SF_EXCL;

  wire op_rd_shared = opcode == REQ_RD_SHARED;
  wire op_rd_own = opcode == REQ_RD_OWN;
  wire op_upgrade = opcode == REQ_UPGRADE;
  wire op_clean_evict = opcode == REQ_CLEAN_EVICT;
  wire op_rd_io = opcode == REQ_RD_IO;
  wire op_wr_io = opcode == REQ_WR_IO;
  wire op_amo = (AMO_EN != 0) && opcode == REQ_AMO;
  wire cacheable = op_rd_shared || op_rd_own || op_upgrade;
  wire upgrade_kept = op_upgrade && hit && !hit_excl && requester_sharer;

  // Drop the sender from the entry: CleanEvict, and a VictimWB that leaves the sender without the line
  reg drop_sender;
  reg need_way;
  reg need_evict;
  reg need_mem;
  reg resources_ok;
  reg rec_need;

  always @(*) begin
    outcome_alloc = 1'b0;
    outcome_park = 1'b0;
    outcome_retry = 1'b0;
    outcome_wait = 1'b0;
    short = {SHORT_W{1'b0}};
    sf_change = 1'b0;
    sf_way = hit_way;
    sf_state = SF_INVALID;
    sf_sharers = {AGENTS{1'b0}};
    sf_touch = 1'b0;
    evict_alloc = 1'b0;
    snp_kind = SNP_KIND_NONE;
    snp_vec = {AGENTS{1'b0}};
    owner_wait = 1'b0;
    any_owner = 1'b0;
    buf_need = 1'b0;
    buf_dat_wait = 1'b0;
    mem_read = 1'b0;
    read_after = 1'b0;
    grant = GRANT_NONE;
    pinned = 1'b0;
    opcode_out = opcode;
    fwd = 1'b0;
    vic_to_trk = 1'b0;
    vic_capture = 1'b0;
    vic_to_evict = 1'b0;
    vic_write = 1'b0;
    vic_unexpected = 1'b0;
    drop_sender = 1'b0;
    need_way = 1'b0;
    need_evict = 1'b0;
    need_mem = 1'b0;
    resources_ok = 1'b0;
    rec_first = REC_NONE;
    rec_grant = 1'b0;
    rec_evict = 1'b0;
    rec_hold = 1'b0;
    fill = 1'b0;

    // Transaction plan, as if the header were to allocate
    if (is_request && cacheable) begin
      need_way = 1'b1;
      pinned = 1'b1;
      sf_touch = 1'b1;
      sf_way = hit ? hit_way : victim_way;
      need_evict = !hit && victim_held;
      sf_sharers = requester_bit;
      sf_state = op_rd_shared ? SF_SHARED : SF_EXCL;
      if (op_upgrade && !upgrade_kept) begin
        opcode_out = REQ_RD_OWN;
      end
      if (!hit && tainted) begin
        // the lost entry may have named any holder of this line
        snp_kind = SNP_KIND_INV;
        snp_vec = {AGENTS{1'b1}};
        any_owner = 1'b1;
        buf_need = 1'b1;
        buf_dat_wait = 1'b1;
        read_after = 1'b1;
      end else if (hit_excl) begin
        owner_wait = 1'b1;
        buf_need   = 1'b1;
        read_after = 1'b1;
        if (!requester_sharer) begin
          snp_kind = op_rd_shared ? SNP_KIND_DGD : SNP_KIND_INV;
          snp_vec = hit_sharers;
          buf_dat_wait = 1'b1;
          fwd = (DCT_EN != 0);
          if (op_rd_shared) begin
            sf_sharers = hit_sharers | requester_bit;
          end
        end
      end else if (upgrade_kept) begin
        snp_kind = (|others) ? SNP_KIND_INV : SNP_KIND_NONE;
        snp_vec  = others;
      end else begin
        buf_need = 1'b1;
        need_mem = 1'b1;
        if (!op_rd_shared) begin
          snp_kind = (|others) ? SNP_KIND_INV : SNP_KIND_NONE;
          snp_vec  = others;
        end else if (hit) begin
          sf_sharers = hit_sharers | requester_bit;
        end
      end
      grant = op_rd_shared ? GRANT_DATA_S : (upgrade_kept ? GRANT_UPGRADE : GRANT_OWN);
    end else if (is_request && op_rd_io) begin
      // The line stays in its way while the read is open, so the way must not be a victim
      grant = GRANT_IO_READ;
      buf_need = 1'b1;
      pinned = hit;
      if (!hit && tainted) begin
        // Recalled as for WrIO. A Dgd would leave the lost owner a copy that no entry lists,
        // and the failover walk could not recall it.
        snp_kind = SNP_KIND_INV;
        snp_vec = {AGENTS{1'b1}};
        any_owner = 1'b1;
        read_after = 1'b1;
        buf_dat_wait = 1'b1;
      end else if (hit_excl) begin
        owner_wait = 1'b1;
        read_after = 1'b1;
        buf_dat_wait = 1'b1;
        snp_kind = SNP_KIND_DGD;
        snp_vec = hit_sharers;
        sf_change = 1'b1;
        sf_state = SF_SHARED;
        sf_sharers = hit_sharers;
      end else begin
        need_mem = 1'b1;
      end
    end else if (is_request && (op_wr_io || op_amo)) begin
      // Every copy is recalled, the requester's own included, and the line ends Unowned
      grant = op_amo ? GRANT_AMO : GRANT_IO_WRITE;
      buf_need = 1'b1;
      buf_dat_wait = 1'b1;
      sf_change = hit;
      if (!hit && tainted) begin
        // the lost entry may have named an owner, so we ask everyone and read memory only
        // when no dirty data came back
        snp_kind = SNP_KIND_INV;
        snp_vec = {AGENTS{1'b1}};
        any_owner = 1'b1;
        read_after = 1'b1;
      end else begin
        snp_kind = (hit && |hit_sharers) ? SNP_KIND_INV : SNP_KIND_NONE;
        snp_vec  = hit ? hit_sharers : {AGENTS{1'b0}};
        if (hit_excl) begin
          owner_wait = 1'b1;
          read_after = 1'b1;
        end else begin
          need_mem = 1'b1;
        end
      end
    end

    // Mirror records, in S4 order: the victim's OwnerSnoop, then the first record of the
    // transaction, then the Grant of an Upgrade that keeps its data or of a forward. The Grant of
    // an OwnAck is queued by the tracker once its data is good.
    if (mirrored && is_request && (cacheable || op_rd_io || op_wr_io || op_amo)) begin
      if (cacheable && !hit && tainted) begin
        rec_first = op_rd_shared ? REC_NONE : REC_FIRST_INV;
        rec_hold  = !op_rd_shared;
      end else if (hit_excl) begin
        rec_first = REC_FIRST_OWNER;
        rec_grant = fwd && !op_rd_shared;
        rec_hold  = cacheable && !op_rd_shared;
      end else if (cacheable && !op_rd_shared) begin
        // early grant only once the first MirrorAck since turn-on is in
        rec_first = REC_FIRST_INV;
        rec_grant = upgrade_kept;
        rec_hold  = (|others) || !early_ok;
      end else if (op_rd_shared && hit && fill_ok) begin
        rec_first = REC_FIRST_FILL;
        fill = 1'b1;
        need_mem = 1'b0;
      end
      rec_evict = cacheable && need_evict && victim_state == SF_EXCL;
    end
    // The recall victim is always a valid way, and an owned one sends its OwnerSnoop
    if (is_recall) begin
      need_evict = 1'b1;
      rec_evict  = mirrored && victim_state == SF_EXCL;
    end
    rec_need = rec_first != REC_NONE || rec_evict;

    // Outcome
    if (is_request && op_clean_evict) begin
      drop_sender = 1'b1;
    end else if (is_request) begin
      // A read that finds every memory read slot taken is issued later by its tracker, so a
      // full memory master never turns a miss away. A resource that a waiting request has
      // claimed counts as taken for every other header.
      short[SHORT_WAY] = need_way && !hit && !(victim_ok && !blocked[SHORT_WAY]);
      short[SHORT_EVICT] = need_evict && !(evict_avail && !blocked[SHORT_EVICT]);
      short[SHORT_BUF] = buf_need && !(dbuf_avail && !blocked[SHORT_BUF]);
      short[SHORT_BUF_CAP] = buf_need && buf_dat_wait &&
          !(dbuf_avail_dat_wait && !blocked[SHORT_BUF] && !blocked[SHORT_BUF_CAP]);
      short[SHORT_REC] = rec_need && !(rec_room && !blocked[SHORT_REC]);
      resources_ok = tracker_ok && !(|short);
      if (hold_any) begin
        outcome_park  = woken || park_room;
        outcome_retry = !outcome_park;
      end else if (!resources_ok && wait_ok) begin
        // a header that holds a park entry is never retried for resources, it waits there
        outcome_park = 1'b1;
        outcome_wait = 1'b1;
      end else if (resources_ok) begin
        outcome_alloc = 1'b1;
        mem_read = need_mem && mem_rd_ok;
        read_after = read_after || (need_mem && !mem_rd_ok);
        evict_alloc = need_evict;
        sf_change = sf_change || need_way;
      end else begin
        outcome_retry = 1'b1;
      end
    end else if (is_victim) begin
      if (vic_trk_capture) begin
        vic_to_trk  = 1'b1;
        vic_capture = 1'b1;
        drop_sender = !vic_trk_keep;
      end else if (vic_evict) begin
        vic_to_evict = 1'b1;
      end else if (vic_trk_park) begin
        vic_to_trk = 1'b1;
      end else begin
        drop_sender = 1'b1;
        vic_write = vic_has_data;
        vic_unexpected = !requester_sharer && !tainted;
      end
    end else if (is_recall) begin
      if (victim_ok && evict_avail && (!rec_evict || rec_room)) begin
        evict_alloc = 1'b1;
        sf_change = 1'b1;
        sf_way = victim_way;
        sf_state = SF_INVALID;
        sf_sharers = {AGENTS{1'b0}};
      end
    end

    if (drop_sender) begin
      sf_way = hit_way;
      sf_change = requester_sharer;
      sf_sharers = left_sharers;
      sf_state = (hit_excl || !(|left_sharers)) ? SF_INVALID : SF_SHARED;
      sf_touch = 1'b0;
    end

    if (!outcome_alloc && !drop_sender && !evict_alloc) begin
      sf_change = 1'b0;
      sf_touch  = 1'b0;
    end
  end

endmodule
