-- Scilla-HN pair model: failover started at either slice of a mirrored pair.

const
  NUM_AGENTS: 2;
  CHAN_DEPTH: 3;
  STREAM_DEPTH: 8;
  -- feature switches, set per run by the Makefile
  ABORT_ON: true;
  -- failover starts taken per slice
  STARTS: 1;
  -- requests issued in one run, to bound the scenario length
  REQUEST_BUDGET: 2;

type
  Agent: scalarset(NUM_AGENTS);
  -- slice 0 has the lower slice id, and slice s is the hashed home of range s
  Slice: 0..1;
  Range: 0..1;
  Value: 0..1;
  Count: 0..STREAM_DEPTH;

  MsgType: enum {
    -- agent to slice
    M_RD_OWN, M_INV_WB,
    -- slice to agent
    M_OWN_ACK, M_INV, M_RETRY, M_RETRY_GRANT, M_WRONG_HOME,
    -- records, home to mirror
    R_WRITE, R_HANDOVER, R_STOP,
    -- mirror to home
    M_MIRROR_ACK, M_HANDOVER_REFUSED
  };

  Message: record
    mtype: MsgType;
    range: Range;
    value: Value;
    credits: Count;
  end;

  Fifo: record
    count: 0..CHAN_DEPTH;
    slot: array [0..CHAN_DEPTH-1] of Message;
  end;

  Stream: record
    count: Count;
    slot: array [0..STREAM_DEPTH-1] of Message;
  end;

  AgentLine: record
    modified: boolean;
    value: Value;
    pend: boolean;
    held: boolean;
    redirected: boolean;
    -- ghost: the open request is a resend after RetryGrant
    resent: boolean;
  end;

  -- the home of one range at one slice: its memory, a one-entry snoop
  -- filter and one tracker
  Engine: record
    mem: Value;
    owned: boolean;
    owner: Agent;
    busy: boolean;
    evict: boolean;
    req: Agent;
    parked: array [Agent] of boolean;
  end;

  -- FO_WAIT: Handover queued, its answer not yet taken
  Failover: enum {FO_IDLE, FO_DRAIN, FO_WAIT, FO_HANDED};
  -- MI_ABORTED drops late MirrorAcks
  Mirroring: enum {MI_ON, MI_STOPPING, MI_OFF, MI_ABORTED};

var
  agents: array [Agent] of array [Range] of AgentLine;
  ghost: array [Range] of Value;
  requests_left: 0..REQUEST_BUDGET;

  a2s: array [Agent] of array [Slice] of Fifo;
  s2a: array [Slice] of array [Agent] of Fifo;
  -- records of slice s to its partner's mirror role, and their answers
  h2m: array [Slice] of Stream;
  m2h: array [Slice] of Fifo;

  eng: array [Slice] of array [Range] of Engine;
  fo: array [Slice] of Failover;
  mir: array [Slice] of Mirroring;
  outstanding: array [Slice] of Count;
  retry_list: array [Slice] of array [Agent] of boolean;
  starts_left: array [Slice] of 0..STARTS;
  promoted: array [Slice] of boolean;

  -- mirror role of slice s, for the partner's range
  mirror_alive: array [Slice] of boolean;
  mirror_mem: array [Slice] of Value;
  unacked: array [Slice] of Count;

  -- ghosts for the properties and covers
  accepted: boolean;
  aborted: boolean;
  early_start: array [Slice] of boolean;
  refused_by_partner: array [Slice] of boolean;
  yielded: array [Slice] of boolean;
  crossed: boolean;
  started_behind_handover: array [Slice] of boolean;
  refused_then_aborted: boolean;

-- channel helpers

procedure Send(var f: Fifo; m: Message);
begin
  assert f.count < CHAN_DEPTH "channel too small for the model";
  f.slot[f.count] := m;
  f.count := f.count + 1;
end;

procedure Pop(var f: Fifo);
begin
  for i: 0..CHAN_DEPTH-2 do
    if i + 1 < f.count then
      f.slot[i] := f.slot[i + 1];
    endif;
  endfor;
  f.count := f.count - 1;
  undefine f.slot[f.count];
end;

procedure PopStream(var f: Stream);
begin
  for i: 0..STREAM_DEPTH-2 do
    if i + 1 < f.count then
      f.slot[i] := f.slot[i + 1];
    endif;
  endfor;
  f.count := f.count - 1;
  undefine f.slot[f.count];
end;

procedure ToAgent(s: Slice; a: Agent; mtype: MsgType; r: Range; value: Value; use_value: boolean);
var m: Message;
begin
  undefine m;
  m.mtype := mtype;
  m.range := r;
  if use_value then m.value := value; endif;
  Send(s2a[s][a], m);
end;

procedure ToSlice(a: Agent; s: Slice; mtype: MsgType; r: Range; value: Value; use_value: boolean);
var m: Message;
begin
  undefine m;
  m.mtype := mtype;
  m.range := r;
  if use_value then m.value := value; endif;
  Send(a2s[a][s], m);
end;

procedure PushRecord(s: Slice; mtype: MsgType; value: Value; use_value: boolean);
var m: Message;
begin
  undefine m;
  m.mtype := mtype;
  m.range := s;
  if use_value then m.value := value; endif;
  assert h2m[s].count < STREAM_DEPTH "stream too small for the model";
  assert outstanding[s] < STREAM_DEPTH "window too small for the model";
  h2m[s].slot[h2m[s].count] := m;
  h2m[s].count := h2m[s].count + 1;
  outstanding[s] := outstanding[s] + 1;
end;

procedure Answer(m: Slice; mtype: MsgType; credits: Count);
var out: Message;
begin
  undefine out;
  out.mtype := mtype;
  out.range := 1 - m;
  out.credits := credits;
  Send(m2h[1 - m], out);
end;

-- ranges and homes

function UnderWay(s: Slice): boolean;
begin
  return fo[s] = FO_DRAIN | fo[s] = FO_WAIT;
end;

-- a slice that may grant lines of the range
function Serves(s: Slice; r: Range): boolean;
begin
  if s = r then
    return fo[s] = FO_IDLE | fo[s] = FO_DRAIN;
  endif;
  return promoted[s];
end;

-- the slice an agent sends its requests for the range to
function Target(a: Agent; r: Range): Slice;
begin
  if agents[a][r].redirected then
    return 1 - r;
  endif;
  return r;
end;

function CanRequest(a: Agent): boolean;
begin
  return requests_left > 0
    & forall r: Range do !agents[a][r].pend endforall;
end;

-- home engine

procedure WriteMemory(s: Slice; r: Range; value: Value);
begin
  eng[s][r].mem := value;
  if s = r & mir[s] = MI_ON then
    PushRecord(s, R_WRITE, value, true);
  endif;
end;

procedure Grant(s: Slice; r: Range; a: Agent);
begin
  ToAgent(s, a, M_OWN_ACK, r, eng[s][r].mem, true);
  eng[s][r].owned := true;
  eng[s][r].owner := a;
end;

procedure Recall(s: Slice; r: Range; evict: boolean);
begin
  ToAgent(s, eng[s][r].owner, M_INV, r, 0, false);
  eng[s][r].busy := true;
  eng[s][r].evict := evict;
end;

procedure Decide(s: Slice; r: Range; a: Agent);
begin
  assert !(eng[s][r].owned & eng[s][r].owner = a) "request from the recorded owner";
  if eng[s][r].busy then
    eng[s][r].parked[a] := true;
  elsif eng[s][r].owned then
    Recall(s, r, false);
    eng[s][r].req := a;
  else
    Grant(s, r, a);
  endif;
end;

procedure Complete(s: Slice; r: Range);
begin
  eng[s][r].busy := false;
  undefine eng[s][r].req;
  undefine eng[s][r].evict;
end;

procedure WakeParked(s: Slice; r: Range);
var woken: boolean;
begin
  woken := false;
  for a: Agent do
    if !woken & eng[s][r].parked[a] then
      eng[s][r].parked[a] := false;
      Decide(s, r, a);
      woken := true;
    endif;
  endfor;
end;

procedure TakeRequest(s: Slice; a: Agent; r: Range);
begin
  if s = r then
    if fo[s] = FO_HANDED then
      ToAgent(s, a, M_WRONG_HOME, r, 0, false);
    elsif UnderWay(s) then
      ToAgent(s, a, M_RETRY, r, 0, false);
      retry_list[s][a] := true;
    else
      Decide(s, r, a);
    endif;
  else
    assert promoted[s] "request at a slice that is not home of its range";
    Decide(s, r, a);
  endif;
end;

procedure TakeWriteback(s: Slice; a: Agent; r: Range; value: Value);
var req: Agent;
begin
  assert eng[s][r].busy & eng[s][r].owned & eng[s][r].owner = a "InvWB not awaited";
  WriteMemory(s, r, value);
  eng[s][r].owned := false;
  undefine eng[s][r].owner;
  if eng[s][r].evict then
    Complete(s, r);
  else
    req := eng[s][r].req;
    Complete(s, r);
    Grant(s, r, req);
  endif;
  WakeParked(s, r);
end;

-- the slice's own failover ends without a handover
procedure EndFailover(s: Slice);
begin
  fo[s] := FO_IDLE;
end;

----------------------------------------------------------------------------
-- agents

ruleset a: Agent; r: Range do

  rule "agent issues RdOwn"
    !agents[a][r].modified & CanRequest(a)
    & a2s[a][Target(a, r)].count < CHAN_DEPTH
  ==>
  begin
    requests_left := requests_left - 1;
    agents[a][r].pend := true;
    ToSlice(a, Target(a, r), M_RD_OWN, r, 0, false);
  end;

  rule "agent stores"
    agents[a][r].modified
  ==>
  begin
    agents[a][r].value := 1 - agents[a][r].value;
    ghost[r] := agents[a][r].value;
  end;

endruleset;

ruleset a: Agent; s: Slice do

  rule "agent takes a message"
    s2a[s][a].count > 0
  ==>
  var m: Message;
      r: Range;
  begin
    m := s2a[s][a].slot[0];
    r := m.range;
    Pop(s2a[s][a]);

    if m.mtype = M_OWN_ACK then
      assert agents[a][r].pend & !agents[a][r].held "OwnAck not awaited";
      assert Serves(s, r) "OwnAck from a slice that is not home";
      agents[a][r].modified := true;
      agents[a][r].value := m.value;
      agents[a][r].pend := false;
      agents[a][r].resent := false;

    elsif m.mtype = M_INV then
      assert agents[a][r].modified "Inv to an agent without the line";
      ToSlice(a, s, M_INV_WB, r, agents[a][r].value, true);
      agents[a][r].modified := false;
      undefine agents[a][r].value;

    elsif m.mtype = M_RETRY then
      assert agents[a][r].pend & !agents[a][r].held "Retry not awaited";
      agents[a][r].held := true;

    elsif m.mtype = M_RETRY_GRANT then
      assert agents[a][r].held "RetryGrant not awaited";
      agents[a][r].held := false;
      agents[a][r].resent := true;
      ToSlice(a, Target(a, r), M_RD_OWN, r, 0, false);

    elsif m.mtype = M_WRONG_HOME then
      assert agents[a][r].pend & !agents[a][r].held & !agents[a][r].redirected "WRONG_HOME not awaited";
      agents[a][r].redirected := true;
      ToSlice(a, Target(a, r), M_RD_OWN, r, 0, false);

    else
      error "agent got an unexpected message";
    endif;
  end;

endruleset;

----------------------------------------------------------------------------
-- home role

ruleset s: Slice; a: Agent do

  rule "slice takes an agent message"
    a2s[a][s].count > 0
  ==>
  var m: Message;
  begin
    m := a2s[a][s].slot[0];
    Pop(a2s[a][s]);
    if m.mtype = M_RD_OWN then
      TakeRequest(s, a, m.range);
    elsif m.mtype = M_INV_WB then
      TakeWriteback(s, a, m.range, m.value);
    else
      error "slice got an unexpected agent message";
    endif;
  end;

  -- the retry list runs again once the failover has ended
  rule "home sends RetryGrant"
    retry_list[s][a] & !UnderWay(s) & s2a[s][a].count < CHAN_DEPTH
  ==>
  begin
    retry_list[s][a] := false;
    ToAgent(s, a, M_RETRY_GRANT, s, 0, false);
  end;

endruleset;

ruleset s: Slice do

  rule "home starts failover"
    starts_left[s] > 0 & fo[s] = FO_IDLE & mir[s] = MI_ON & !promoted[s]
  ==>
  begin
    starts_left[s] := starts_left[s] - 1;
    fo[s] := FO_DRAIN;
    if !accepted then
      early_start[s] := true;
    endif;
    if exists i: 0..STREAM_DEPTH-1 do
         i < h2m[1 - s].count & h2m[1 - s].slot[i].mtype = R_HANDOVER endexists then
      started_behind_handover[s] := true;
    endif;
  end;

  -- the snoop filter walk recalls the line once the trackers are idle
  rule "home walks its snoop filter"
    fo[s] = FO_DRAIN & eng[s][s].owned & !eng[s][s].busy
    & forall a: Agent do !eng[s][s].parked[a] endforall
  ==>
  begin
    Recall(s, s, true);
  end;

  rule "home sends Handover"
    fo[s] = FO_DRAIN & !eng[s][s].owned & !eng[s][s].busy
    & forall a: Agent do !eng[s][s].parked[a] endforall
  ==>
  begin
    PushRecord(s, R_HANDOVER, 0, false);
    fo[s] := FO_WAIT;
    if fo[1 - s] = FO_WAIT then
      crossed := true;
    endif;
  end;

  -- The partner stopped answering and software aborts the drain, before
  -- Handover has left. Every record that was sent stays in the stream, so the
  -- partner works through them and the home drops their MirrorAcks.
  rule "software aborts the failover"
    ABORT_ON & fo[s] = FO_DRAIN
  ==>
  begin
    EndFailover(s);
    mir[s] := MI_ABORTED;
    outstanding[s] := 0;
    aborted := true;
    if s = 0 & refused_by_partner[1] then
      refused_then_aborted := true;
    endif;
  end;

  rule "home takes a mirror answer"
    m2h[s].count > 0
  ==>
  var m: Message;
  begin
    m := m2h[s].slot[0];
    Pop(m2h[s]);

    if mir[s] = MI_ABORTED then
      assert m.mtype = M_MIRROR_ACK "HandoverRefused after an abort";

    elsif m.mtype = M_MIRROR_ACK then
      assert m.credits > 0 & m.credits <= outstanding[s] "MirrorAck for records never sent";
      outstanding[s] := outstanding[s] - m.credits;
      if outstanding[s] = 0 & fo[s] = FO_WAIT then
        -- the MirrorAck of Handover
        fo[s] := FO_HANDED;
        mir[s] := MI_OFF;
        undefine eng[s][s];
      elsif outstanding[s] = 0 & mir[s] = MI_STOPPING then
        mir[s] := MI_OFF;
      endif;

    elsif m.mtype = M_HANDOVER_REFUSED then
      assert fo[s] = FO_WAIT "HandoverRefused while no Handover waits";
      assert m.credits = outstanding[s] "HandoverRefused credits differ from the records awaited";
      outstanding[s] := 0;
      EndFailover(s);
      refused_by_partner[s] := true;

    else
      error "home got an unexpected mirror answer";
    endif;
  end;

endruleset;

----------------------------------------------------------------------------
-- mirror role

-- Slice m takes the head of its partner's stream. Handover is accepted when
-- the own failover is not under way, and refused when it is and slice m has
-- the lower id. Otherwise it stays at the head (below).
ruleset m: Slice do

  rule "mirror takes a record"
    h2m[1 - m].count > 0 & m2h[1 - m].count < CHAN_DEPTH
    & !(h2m[1 - m].slot[0].mtype = R_HANDOVER & UnderWay(m) & m > 1 - m)
  ==>
  var rec: Message;
      p: Slice;
  begin
    p := 1 - m;
    rec := h2m[p].slot[0];
    PopStream(h2m[p]);
    assert mirror_alive[m] "record after the mirror role ended";
    assert rec.range = p "record of the wrong range";

    if rec.mtype = R_WRITE then
      mirror_mem[m] := rec.value;
      unacked[m] := unacked[m] + 1;

    elsif rec.mtype = R_STOP then
      Answer(m, M_MIRROR_ACK, unacked[m] + 1);
      unacked[m] := 0;
      mirror_alive[m] := false;
      undefine mirror_mem[m];

    elsif rec.mtype = R_HANDOVER & UnderWay(m) then
      Answer(m, M_HANDOVER_REFUSED, unacked[m] + 1);
      unacked[m] := 0;

    elsif rec.mtype = R_HANDOVER then
      assert fo[m] != FO_HANDED "Handover at a slice that has handed over";
      assert mirror_mem[m] = ghost[p] "promoted mirror holds stale data";
      assert forall a: Agent do !agents[a][p].modified endforall
             "a copy of the range outlived the walk";
      Answer(m, M_MIRROR_ACK, unacked[m] + 1);
      unacked[m] := 0;
      promoted[m] := true;
      accepted := true;
      mirror_alive[m] := false;
      eng[m][p].mem := mirror_mem[m];
      eng[m][p].owned := false;
      eng[m][p].busy := false;
      for a: Agent do eng[m][p].parked[a] := false; endfor;
      undefine mirror_mem[m];
      -- own mirroring off by a drain, the partner no longer keeps a copy
      if mir[m] = MI_ON then
        PushRecord(m, R_STOP, 0, false);
        mir[m] := MI_STOPPING;
      endif;

    else
      error "mirror got an unexpected record";
    endif;
  end;

  rule "mirror sends MirrorAck"
    unacked[m] > 0 & m2h[1 - m].count < CHAN_DEPTH
  ==>
  begin
    Answer(m, M_MIRROR_ACK, unacked[m]);
    unacked[m] := 0;
  end;

  -- The higher slice holds its partner's Handover while its own failover is
  -- under way. Before its own Handover is queued the drain ends at once as a
  -- refused start. After, it waits for the partner's refusal.
  rule "mirror yields to the partner's Handover"
    h2m[1 - m].count > 0 & h2m[1 - m].slot[0].mtype = R_HANDOVER
    & m > 1 - m & fo[m] = FO_DRAIN
  ==>
  begin
    EndFailover(m);
    yielded[m] := true;
  end;

endruleset;

----------------------------------------------------------------------------
-- start state

startstate
begin
  undefine agents;
  for a: Agent do
    for r: Range do
      agents[a][r].modified := false;
      agents[a][r].pend := false;
      agents[a][r].held := false;
      agents[a][r].redirected := false;
      agents[a][r].resent := false;
    endfor;
  endfor;
  for r: Range do ghost[r] := 0; endfor;
  requests_left := REQUEST_BUDGET;

  undefine a2s;
  undefine s2a;
  undefine h2m;
  undefine m2h;
  undefine eng;
  for a: Agent do
    for s: Slice do
      a2s[a][s].count := 0;
      s2a[s][a].count := 0;
    endfor;
  endfor;

  for s: Slice do
    h2m[s].count := 0;
    m2h[s].count := 0;
    eng[s][s].mem := 0;
    eng[s][s].owned := false;
    eng[s][s].busy := false;
    for a: Agent do eng[s][s].parked[a] := false; endfor;
    fo[s] := FO_IDLE;
    mir[s] := MI_ON;
    outstanding[s] := 0;
    for a: Agent do retry_list[s][a] := false; endfor;
    starts_left[s] := STARTS;
    promoted[s] := false;
    mirror_alive[s] := true;
    mirror_mem[s] := 0;
    unacked[s] := 0;
    early_start[s] := false;
    refused_by_partner[s] := false;
    yielded[s] := false;
    started_behind_handover[s] := false;
  endfor;

  accepted := false;
  aborted := false;
  crossed := false;
  refused_then_aborted := false;
end;

----------------------------------------------------------------------------
-- properties

function Quiet(): boolean;
begin
  return forall s: Slice do
      h2m[s].count = 0 & m2h[s].count = 0 & unacked[s] = 0
      & forall a: Agent do
          a2s[a][s].count = 0 & s2a[s][a].count = 0 & !retry_list[s][a]
        endforall
      & forall r: Range do
          Serves(s, r) ->
            (!eng[s][r].busy & forall a: Agent do !eng[s][r].parked[a] endforall)
        endforall
    endforall;
end;

-- quiet, with no failover under way and no request open
function Settled(): boolean;
begin
  return Quiet()
    & forall s: Slice do !UnderWay(s) endforall
    & forall a: Agent do forall r: Range do !agents[a][r].pend endforall endforall;
end;

invariant "never two serving homes for a range"
  forall r: Range do !(Serves(0, r) & Serves(1, r)) endforall;

-- the old home holds its range until the answer to its Handover arrives
invariant "every range has a home or one waiting for its answer"
  forall r: Range do
    Serves(0, r) | Serves(1, r) | fo[r] = FO_WAIT
  endforall;

invariant "exactly one home for every range when quiet"
  Quiet() ->
    forall r: Range do
      (Serves(0, r) | Serves(1, r)) & fo[r] != FO_WAIT
    endforall;

invariant "the lower slice hands over when both started"
  (Settled() & early_start[0] & early_start[1] & !aborted) ->
    (fo[0] = FO_HANDED & promoted[1] & !promoted[0] & fo[1] = FO_IDLE);

invariant "single writer"
  forall r: Range do
    forall a: Agent do
      agents[a][r].modified
      -> forall b: Agent do b = a | !agents[b][r].modified endforall
    endforall
  endforall;

invariant "every copy holds the last written value"
  forall a: Agent do
    forall r: Range do
      agents[a][r].modified -> agents[a][r].value = ghost[r]
    endforall
  endforall;

invariant "home memory current when quiet and unowned"
  Quiet() ->
    forall s: Slice do
      forall r: Range do
        (Serves(s, r) & forall a: Agent do !agents[a][r].modified endforall)
        -> eng[s][r].mem = ghost[r]
      endforall
    endforall;

invariant "mirror agrees with home when quiet"
  Quiet() ->
    forall s: Slice do
      (mir[s] = MI_ON & mirror_alive[1 - s] & !UnderWay(s)
       & forall a: Agent do !agents[a][s].modified endforall)
      -> mirror_mem[1 - s] = eng[s][s].mem
    endforall;

liveness "every request is served and every failover ends"
  Settled();

-- scenarios each run must reach

cover "the lower slice refuses the Handover of the higher"
  refused_by_partner[1];

cover "the higher slice yields before its own Handover is queued"
  yielded[1];

cover "Handovers cross"
  crossed;

cover "the lower slice starts while the higher slice's Handover waits"
  started_behind_handover[0];

cover "the higher slice starts while the lower slice's Handover waits"
  started_behind_handover[1];

cover "the lower slice hands over after refusing the higher"
  fo[0] = FO_HANDED & refused_by_partner[1];

cover "a refused home grants an agent it had retried"
  refused_by_partner[1] & !promoted[1] & exists a: Agent do
    s2a[1][a].count > 0 & s2a[1][a].slot[0].mtype = M_OWN_ACK
    & s2a[1][a].slot[0].range = 1 & agents[a][1].resent
  endexists;

cover "the promoted slice grants a request redirected by WRONG_HOME"
  exists a: Agent do
    exists r: Range do
      agents[a][r].redirected & s2a[1 - r][a].count > 0
      & s2a[1 - r][a].slot[0].mtype = M_OWN_ACK & s2a[1 - r][a].slot[0].range = r
    endexists
  endexists;

cover "the lower slice is aborted after refusing the higher"
  !ABORT_ON | refused_then_aborted;
