// Shadow row compare of a mirror engine job and the pool key it searches with

module sch_min_row (
    row,
    job_rec,
    job_opc,
    job_line,
    job_set,
    job_way,
    job_owner,
    job_src,
    hit_vec,
    found,
    named,
    claim_named,
    claim_hit,
    key_src,
    key_line
);
  `include "sch_params.vh"
  `include "sch_msg.vh"
  `include "sch_min.vh"
  parameter SF_SETS = 2048;

  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = LINE_ADDR_W - SET_W;
  localparam ENTRY_W = SHD_TAG_LSB + TAG_W;

  input [SF_WAYS*ENTRY_W-1:0] row;
  input job_rec;
  input [SNP_OPC_W-1:0] job_opc;
  input [LINE_ADDR_W-1:0] job_line;
  input [SET_W-1:0] job_set;
  input [WAY_W-1:0] job_way;
  input [AGENT_W-1:0] job_owner;
  input [NODE_W-1:0] job_src;
  output reg [SF_WAYS-1:0] hit_vec;
  output reg [ENTRY_W-1:0] found;
  output reg [ENTRY_W-1:0] named;
  output claim_named;
  output claim_hit;
  output [NODE_W-1:0] key_src;
  output [LINE_ADDR_W-1:0] key_line;

  integer way;

  always @(*) begin
    found = {ENTRY_W{1'b0}};
    named = {ENTRY_W{1'b0}};
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      hit_vec[way] = row[way*ENTRY_W+SHD_VALID_BIT] &&
          (row[way*ENTRY_W+SHD_TAG_LSB+:TAG_W] == job_line[LINE_ADDR_W-1:SET_W]);
      if (hit_vec[way]) begin
        found = found | row[way*ENTRY_W+:ENTRY_W];
      end
      if (job_way == way[WAY_W-1:0]) begin
        named = row[way*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // Record kinds
  wire is_place = job_rec && ((job_opc == REC_INV) || (job_opc == REC_GRANT));
  wire is_access = job_rec && ((job_opc == REC_FILL) || (job_opc == REC_FETCH) ||
      (job_opc == REC_HOME_WRITE));

  // Rule 3: a record that changes or reads an entry naming an owner first takes its victim
  wire named_owned = named[SHD_VALID_BIT] && named[SHD_OWNED_BIT];
  wire hit_owned = |hit_vec && found[SHD_OWNED_BIT];
  assign claim_named = is_place && named_owned;
  assign claim_hit   = (is_place && !named_owned && hit_owned) || (is_access && hit_owned);

  wire [NODE_W-1:0] named_owner = {{(NODE_W - AGENT_W) {1'b0}}, named[SHD_OWNER_LSB+:AGENT_W]};
  wire [NODE_W-1:0] hit_owner = {{(NODE_W - AGENT_W) {1'b0}}, found[SHD_OWNER_LSB+:AGENT_W]};
  wire [NODE_W-1:0] record_owner = {{(NODE_W - AGENT_W) {1'b0}}, job_owner};

  assign key_src = !job_rec ? job_src : (claim_named ? named_owner :
      (claim_hit ? hit_owner : record_owner));
  assign key_line = claim_named ? {named[SHD_TAG_LSB+:TAG_W], job_set} : job_line;

endmodule
