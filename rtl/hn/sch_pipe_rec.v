// Mirror records of one S4 dispatch, in the two slots that the mirror sender queues in order.
// An owned victim's OwnerSnoop takes slot 0 so that the mirror sees its owner snooped before
// the line that takes the way. The transaction's first record follows it, and an Upgrade that
// keeps its data adds its Grant behind the Inv.

module sch_pipe_rec (
    alloc,
    evict_alloc,
    rec_first,
    rec_grant,
    rec_evict,
    line,
    way,
    hit_way,
    owner,
    requester,
    txn,
    tracker,
    victim_line,
    victim_way,
    victim_sharers,
    evict_id,
    rec_valid,
    rec_flits,
    trk_rec_count
);
  `include "sch_params.vh"
  `include "sch_msg.vh"

  parameter SF_SETS = 2048;

  localparam SET_W = $clog2(SF_SETS);
  localparam [1:0] FIRST_NONE = 2'd0;
  localparam [1:0] FIRST_INV = 2'd1;
  localparam [1:0] FIRST_OWNER = 2'd2;
  localparam [1:0] FIRST_FILL = 2'd3;

  input alloc;
  input evict_alloc;
  input [1:0] rec_first;
  input rec_grant;
  input rec_evict;
  input [LINE_ADDR_W-1:0] line;
  input [WAY_W-1:0] way;
  input [WAY_W-1:0] hit_way;
  input [AGENT_W-1:0] owner;
  input [AGENT_W-1:0] requester;
  input [TXN_W-1:0] txn;
  input [TRK_W-1:0] tracker;
  input [LINE_ADDR_W-1:0] victim_line;
  input [WAY_W-1:0] victim_way;
  input [AGENTS-1:0] victim_sharers;
  input [EVICT_W-1:0] evict_id;
  output [1:0] rec_valid;
  output [2*SNP_W-1:0] rec_flits;
  output [1:0] trk_rec_count;

  function [SNP_W-1:0] record;
    input [SNP_OPC_W-1:0] opcode;
    input [LINE_ADDR_W-1:0] rec_line;
    input [WAY_W-1:0] rec_way;
    input [AGENT_W-1:0] rec_owner;
    input [XID_W-1:0] xid;
    begin
      record = {SNP_W{1'b0}};
      record[SNP_OPC_LSB+:SNP_OPC_W] = opcode;
      record[SNP_XID_LSB+:XID_W] = xid;
      record[SNP_ADDR_LSB+:ADDR_W] = {rec_line, {LINE_OFS_W{1'b0}}};
      record[SNP_REC_OWNER_LSB+:NODE_W] = {1'b0, rec_owner};
      record[SNP_REC_SET_LSB+:SF_SET_W_MAX] = {
        {(SF_SET_W_MAX - SET_W) {1'b0}}, rec_line[SET_W-1:0]
      };
      record[SNP_REC_WAY_LSB+:WAY_W] = rec_way;
    end
  endfunction

  // Records of the transaction
  wire [XID_W-1:0] trk_xid = {1'b0, tracker};
  reg  [SNP_W-1:0] first;
  always @(*) begin
    case (rec_first)
      FIRST_INV: first = record(REC_INV, line, way, {AGENT_W{1'b0}}, trk_xid);
      FIRST_OWNER: first = record(REC_OWNER_SNOOP, line, hit_way, owner, trk_xid);
      default: first = record(REC_FILL, line, way, {AGENT_W{1'b0}}, trk_xid);
    endcase
    if (rec_first == FIRST_FILL) begin
      first[SNP_REC_NODE_LSB+:NODE_W] = {1'b0, requester};
      first[SNP_REC_TXN_LSB+:TXN_W]   = txn;
    end
  end
  wire [  SNP_W-1:0] grant = record(REC_GRANT, line, way, requester, trk_xid);

  // OwnerSnoop of the victim, for its eviction entry
  wire [AGENT_W-1:0] victim_owner;

  // The owner is the lowest sharer, only its index is used
  /* verilator lint_off PINCONNECTEMPTY */
  sch_lowest_set #(
      .N(AGENTS),
      .INDEX_W(AGENT_W)
  ) u_victim_owner (
      .vector(victim_sharers),
      .found (),
      .index (victim_owner),
      .data  ({AGENTS{1'b0}}),
      .pick  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [XID_W-1:0] evict_xid = EVICT_XID_BASE[XID_W-1:0] + {{(XID_W - EVICT_W) {1'b0}}, evict_id};
  wire [SNP_W-1:0] victim = record(
      REC_OWNER_SNOOP, victim_line, victim_way, victim_owner, evict_xid
  );

  // Slots
  wire first_valid = alloc && rec_first != FIRST_NONE;
  wire victim_valid = evict_alloc && rec_evict;

  assign rec_valid = {victim_valid ? first_valid : alloc && rec_grant, victim_valid || first_valid};
  assign rec_flits = victim_valid ? {first, victim} : {grant, first};
  assign trk_rec_count = {1'b0, rec_first != FIRST_NONE} + {1'b0, rec_grant};

endmodule
