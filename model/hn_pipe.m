-- Scilla-HN request pipeline model: sch_pipe S0 to S4, one header per cycle.
-- One rule is one clock cycle. Its ruleset parameters choose the new header,
-- a tracker completion and an eviction completion for that cycle. Ghost state
-- holds the directory each S4 decision implies and the arrival order of
-- headers, and the invariants compare the snoop filter image and the
-- allocation order against them.

const
  NUM_SOURCES: 2;
  NUM_LINES: 3;
  NUM_SETS: 2;
  NUM_WAYS: 1;
  NUM_TRACKERS: 2;
  NUM_HEADERS: 2;
  PARK_MAX: 1;

type
  Source: scalarset(NUM_SOURCES);
  Line: 0..NUM_LINES-1;
  Set: 0..NUM_SETS-1;
  Way: 0..NUM_WAYS-1;
  TrackerId: 0..NUM_TRACKERS-1;
  TrackerPick: 0..NUM_TRACKERS;
  HeaderId: 0..NUM_HEADERS-1;
  Stage: 1..4;
  Kind: enum {K_RD_OWN, K_CLEAN_EVICT};
  Where: enum {W_FREE, W_WOKEN, W_PIPE, W_PARKED};

  Entry: record
    valid: boolean;
    line: Line;
    holders: array [Source] of boolean;
  end;

  Row: array [Way] of Entry;

  Header: record
    where: Where;
    source: Source;
    line: Line;
    kind: Kind;
    woken: boolean;
    -- same-line holders noted in S1 and kept current by forwarding
    hold_tracker: array [TrackerId] of boolean;
    hold_evict: boolean;
    hold_header: array [HeaderId] of boolean;
    have_row: boolean;
    row: Row;
    -- S3 result
    hit: boolean;
    hit_way: Way;
    victim_ok: boolean;
    victim_way: Way;
  end;

  StageSlot: record
    full: boolean;
    id: HeaderId;
  end;

  Tracker: record
    active: boolean;
    line: Line;
    way: Way;
    source: Source;
  end;

  EvictEntry: record
    active: boolean;
    line: Line;
  end;

  ParkList: record
    count: 0..NUM_HEADERS;
    id: array [0..NUM_HEADERS-1] of HeaderId;
  end;

  WriteBuffer: record
    valid: boolean;
    set: Set;
    row: Row;
  end;

  AgentLine: record
    holds: boolean;
    requesting: boolean;
    evicting: boolean;
  end;

var
  header: array [HeaderId] of Header;
  older: array [HeaderId] of array [HeaderId] of boolean;
  stage: array [Stage] of StageSlot;
  ram: array [Set] of Row;
  buffer: WriteBuffer;
  trk: array [TrackerId] of Tracker;
  evb: EvictEntry;
  park: array [Line] of ParkList;
  agent: array [Source] of array [Line] of AgentLine;
  ghost: array [Line] of array [Source] of boolean;

function SetOf(l: Line): Set;
begin
  if l = NUM_LINES - 1 then return 1; else return 0; endif;
end;

function Live(g: HeaderId): boolean;
begin
  return header[g].where != W_FREE;
end;

function ParkedTotal(): 0..NUM_HEADERS;
var n: 0..NUM_HEADERS;
begin
  n := 0;
  for l: Line do n := n + park[l].count; endfor;
  return n;
end;

function Pinned(s: Set; w: Way): boolean;
begin
  return exists t: TrackerId do trk[t].active & SetOf(trk[t].line) = s & trk[t].way = w endexists;
end;

procedure FreeHeader(h: HeaderId);
begin
  undefine header[h];
  header[h].where := W_FREE;
  for g: HeaderId do
    older[g][h] := false;
    older[h][g] := false;
  endfor;
end;

-- insert by arrival order
procedure Park(h: HeaderId);
var l: Line;
    pos: 0..NUM_HEADERS;
begin
  l := header[h].line;
  pos := park[l].count;
  for i: 0..NUM_HEADERS-1 do
    if i < park[l].count & pos = park[l].count then
      if older[h][park[l].id[i]] then pos := i; endif;
    endif;
  endfor;
  for i := NUM_HEADERS-1 to 1 by -1 do
    if i > pos & i <= park[l].count then
      park[l].id[i] := park[l].id[i - 1];
    endif;
  endfor;
  park[l].id[pos] := h;
  park[l].count := park[l].count + 1;
  header[h].where := W_PARKED;
  header[h].have_row := false;
  undefine header[h].row;
  undefine header[h].hit;
  undefine header[h].hit_way;
  undefine header[h].victim_ok;
  undefine header[h].victim_way;
  for t: TrackerId do header[h].hold_tracker[t] := false; endfor;
  header[h].hold_evict := false;
  for g: HeaderId do header[h].hold_header[g] := false; endfor;
end;

-- the head of a park list goes back to S0 with priority
procedure WakeHead(l: Line);
var h: HeaderId;
begin
  if park[l].count > 0 then
    h := park[l].id[0];
    for i: 0..NUM_HEADERS-2 do
      if i + 1 < park[l].count then park[l].id[i] := park[l].id[i + 1]; endif;
    endfor;
    park[l].count := park[l].count - 1;
    undefine park[l].id[park[l].count];
    header[h].where := W_WOKEN;
    header[h].woken := true;
  endif;
end;

function WokenInFlight(l: Line): boolean;
begin
  return exists g: HeaderId do
    header[g].where != W_FREE & header[g].where != W_PARKED & header[g].line = l & header[g].woken
  endexists;
end;

startstate
begin
  for h: HeaderId do
    undefine header[h];
    header[h].where := W_FREE;
    for g: HeaderId do older[h][g] := false; endfor;
  endfor;
  for s: Stage do
    undefine stage[s];
    stage[s].full := false;
  endfor;
  for s: Set do
    for w: Way do
      undefine ram[s][w];
      ram[s][w].valid := false;
    endfor;
  endfor;
  undefine buffer;
  buffer.valid := false;
  for t: TrackerId do
    undefine trk[t];
    trk[t].active := false;
  endfor;
  undefine evb;
  evb.active := false;
  for l: Line do
    undefine park[l];
    park[l].count := 0;
    for a: Source do
      agent[a][l].holds := false;
      agent[a][l].requesting := false;
      agent[a][l].evicting := false;
      ghost[l][a] := false;
    endfor;
  endfor;
end;

ruleset issue: boolean; src: Source; l: Line; kind: Kind; done_trk: TrackerPick; done_evb: boolean do
rule "clock"
  -- new header only when the agent may send it and a header slot is free
  (!issue | (exists h: HeaderId do header[h].where = W_FREE endexists
             & (kind = K_RD_OWN -> (!agent[src][l].holds & !agent[src][l].requesting))
             & (kind = K_CLEAN_EVICT -> (agent[src][l].holds & !agent[src][l].requesting & !agent[src][l].evicting))))
  & (done_trk < NUM_TRACKERS -> trk[done_trk].active)
  & (done_evb -> evb.active)
==>
var h: HeaderId;
    g: HeaderId;
    s4_write: boolean;
    s4_set: Set;
    s4_row: Row;
    s4_outcome_trk: TrackerPick;     -- tracker the S4 header allocated, NUM_TRACKERS if none
    s4_parked: boolean;
    s4_id: HeaderId;
    s4_full: boolean;
    l4: Line;
    any_holder: boolean;
    free_trk: TrackerPick;
    way: Way;
    victim_line: Line;
    s1_stall: boolean;
    s2_hold: boolean;
    s1_row: Row;
    new_id: HeaderId;
    found: boolean;
    allocated: boolean;
begin
  s4_write := false;
  s4_parked := false;
  s4_outcome_trk := NUM_TRACKERS;
  s4_full := stage[4].full;
  undefine s4_set;
  undefine s4_row;
  undefine s4_id;

  -- tracker and eviction completions
  if done_trk < NUM_TRACKERS then
    l4 := trk[done_trk].line;
    agent[trk[done_trk].source][l4].holds := ghost[l4][trk[done_trk].source];
    agent[trk[done_trk].source][l4].requesting := false;
    undefine trk[done_trk];
    trk[done_trk].active := false;
    for i: Stage do
      if stage[i].full & i < 4 then
        header[stage[i].id].hold_tracker[done_trk] := false;
      endif;
    endfor;
    if !WokenInFlight(l4) then WakeHead(l4); endif;
  endif;
  if done_evb then
    l4 := evb.line;
    undefine evb;
    evb.active := false;
    for i: Stage do
      if stage[i].full & i < 4 then
        header[stage[i].id].hold_evict := false;
      endif;
    endfor;
    if !WokenInFlight(l4) then WakeHead(l4); endif;
  endif;

  -- S4 decision
  if s4_full then
    h := stage[4].id;
    s4_id := h;
    l4 := header[h].line;
    s4_set := SetOf(l4);
    s4_row := header[h].row;

    if header[h].kind = K_CLEAN_EVICT then
      -- never parks, clears the sender wherever the line is
      for w: Way do
        if s4_row[w].valid & s4_row[w].line = l4 then
          s4_row[w].holders[header[h].source] := false;
          if forall a: Source do !s4_row[w].holders[a] endforall then
            undefine s4_row[w];
            s4_row[w].valid := false;
          endif;
          s4_write := true;
        endif;
      endfor;
      ghost[l4][header[h].source] := false;
      agent[header[h].source][l4].evicting := false;
      FreeHeader(h);
    else
      any_holder := (exists t: TrackerId do header[h].hold_tracker[t] & trk[t].active endexists)
                  | (header[h].hold_evict & evb.active)
                  | (exists g2: HeaderId do header[h].hold_header[g2] & Live(g2) endexists);
      free_trk := NUM_TRACKERS;
      for t: TrackerId do
        if !trk[t].active & free_trk = NUM_TRACKERS then free_trk := t; endif;
      endfor;
      allocated := false;
      if any_holder then
        if ParkedTotal() < PARK_MAX then
          Park(h);
          s4_parked := true;
        endif;
      elsif free_trk < NUM_TRACKERS then
        if header[h].hit then
          way := header[h].hit_way;
          allocated := true;
        elsif header[h].victim_ok then
          way := header[h].victim_way;
          if s4_row[way].valid then
            if !evb.active then
              assert !Pinned(s4_set, way) "a pinned way was evicted";
              victim_line := s4_row[way].line;
              evb.active := true;
              evb.line := victim_line;
              for a: Source do
                ghost[victim_line][a] := false;
                agent[a][victim_line].holds := false;
              endfor;
              allocated := true;
            endif;
          else
            allocated := true;
          endif;
        endif;
      endif;

      if allocated then
        -- arrival order among requests for one line
        assert !(exists g2: HeaderId do Live(g2) & g2 != h & header[g2].line = l4
                 & header[g2].kind = K_RD_OWN & older[g2][h] endexists)
               "a younger request for the line was served first";
        trk[free_trk].active := true;
        trk[free_trk].line := l4;
        trk[free_trk].way := way;
        trk[free_trk].source := header[h].source;
        s4_outcome_trk := free_trk;
        undefine s4_row[way];
        s4_row[way].valid := true;
        s4_row[way].line := l4;
        for a: Source do
          s4_row[way].holders[a] := (a = header[h].source);
          ghost[l4][a] := (a = header[h].source);
          if a != header[h].source then agent[a][l4].holds := false; endif;
        endfor;
        s4_write := true;
        FreeHeader(h);
      elsif !s4_parked then
        -- Retry: the agent sends the request again later
        agent[header[h].source][l4].requesting := false;
        if header[h].woken then
          FreeHeader(h);
          if !(exists t: TrackerId do trk[t].active & trk[t].line = l4 endexists)
             & !(evb.active & evb.line = l4) & !WokenInFlight(l4) then
            WakeHead(l4);
          endif;
        else
          FreeHeader(h);
        endif;
      endif;
    endif;
  endif;

  -- S4 outcome forwarded to S1..S3
  for i: Stage do
    if stage[i].full & i < 4 & s4_full then
      g := stage[i].id;
      if header[g].hold_header[s4_id] then
        header[g].hold_header[s4_id] := false;
        if s4_outcome_trk < NUM_TRACKERS then
          header[g].hold_tracker[s4_outcome_trk] := true;
        elsif s4_parked then
          header[g].hold_header[s4_id] := true;
        endif;
      endif;
      if s4_write & header[g].have_row & SetOf(header[g].line) = s4_set then
        header[g].row := s4_row;
      endif;
    endif;
  endfor;

  -- posted write buffer: S1 stalls when S4 must post over another set's row
  s1_stall := s4_write & buffer.valid & buffer.set != s4_set & stage[1].full;
  if stage[1].full & !s1_stall then
    if buffer.valid & buffer.set = SetOf(header[stage[1].id].line) then
      s1_row := buffer.row;
    else
      s1_row := ram[SetOf(header[stage[1].id].line)];
    endif;
    if s4_write & SetOf(header[stage[1].id].line) = s4_set then
      s1_row := s4_row;
    endif;
  else
    undefine s1_row;
  endif;
  if s4_write then
    if buffer.valid & buffer.set != s4_set then
      ram[buffer.set] := buffer.row;
    endif;
    buffer.valid := true;
    buffer.set := s4_set;
    buffer.row := s4_row;
  elsif buffer.valid & !stage[1].full then
    ram[buffer.set] := buffer.row;
    undefine buffer;
    buffer.valid := false;
  endif;

  -- S3: hit and victim among unpinned ways, with any pin S4 made this cycle
  if stage[3].full then
    g := stage[3].id;
    header[g].hit := false;
    header[g].victim_ok := false;
    undefine header[g].hit_way;
    undefine header[g].victim_way;
    for w: Way do
      if header[g].row[w].valid & header[g].row[w].line = header[g].line then
        header[g].hit := true;
        header[g].hit_way := w;
      endif;
    endfor;
    for w: Way do
      if !header[g].victim_ok & !Pinned(SetOf(header[g].line), w) & !header[g].row[w].valid then
        header[g].victim_ok := true;
        header[g].victim_way := w;
      endif;
    endfor;
    for w: Way do
      if !header[g].victim_ok & !Pinned(SetOf(header[g].line), w) then
        header[g].victim_ok := true;
        header[g].victim_way := w;
      endif;
    endfor;
  endif;

  -- same-set wait in S2
  s2_hold := stage[2].full & stage[3].full
             & SetOf(header[stage[2].id].line) = SetOf(header[stage[3].id].line);

  -- advance
  stage[4] := stage[3];
  if s2_hold then
    undefine stage[3];
    stage[3].full := false;
  else
    stage[3] := stage[2];
    if s1_stall then
      undefine stage[2];
      stage[2].full := false;
    else
      stage[2] := stage[1];
      if stage[2].full then
        header[stage[2].id].have_row := true;
        header[stage[2].id].row := s1_row;
      endif;
      undefine stage[1];
      stage[1].full := false;
    endif;
  endif;

  -- S0: woken headers first, then a new header
  if !stage[1].full then
    found := false;
    for g2: HeaderId do
      if !found & header[g2].where = W_WOKEN then
        found := true;
        new_id := g2;
      endif;
    endfor;
    if !found & issue then
      for g2: HeaderId do
        if !found & header[g2].where = W_FREE then
          found := true;
          new_id := g2;
          undefine header[g2];
          header[g2].where := W_FREE;
          header[g2].source := src;
          header[g2].line := l;
          header[g2].kind := kind;
          header[g2].woken := false;
          for g3: HeaderId do
            older[g3][g2] := Live(g3);
            older[g2][g3] := false;
          endfor;
          if kind = K_RD_OWN then
            agent[src][l].requesting := true;
          else
            agent[src][l].holds := false;
            agent[src][l].evicting := true;
          endif;
        endif;
      endfor;
    endif;
    if found then
      -- S1: note every holder of the line that is older than this header
      header[new_id].where := W_PIPE;
      header[new_id].have_row := false;
      for t: TrackerId do
        header[new_id].hold_tracker[t] := trk[t].active & trk[t].line = header[new_id].line;
      endfor;
      header[new_id].hold_evict := evb.active & evb.line = header[new_id].line;
      for g3: HeaderId do
        header[new_id].hold_header[g3] := g3 != new_id & Live(g3) & header[g3].line = header[new_id].line
                                          & older[g3][new_id];
      endfor;
      stage[1].full := true;
      stage[1].id := new_id;
    endif;
  endif;
end;
endruleset;

----------------------------------------------------------------------------
-- properties

invariant "snoop filter image matches the directory"
  forall l: Line do
    forall w: Way do
      (buffer.valid & buffer.set = SetOf(l)
        -> (buffer.row[w].valid & buffer.row[w].line = l
            -> forall a: Source do buffer.row[w].holders[a] = ghost[l][a] endforall))
      & (!(buffer.valid & buffer.set = SetOf(l))
        -> (ram[SetOf(l)][w].valid & ram[SetOf(l)][w].line = l
            -> forall a: Source do ram[SetOf(l)][w].holders[a] = ghost[l][a] endforall))
    endforall
    & ((exists a: Source do ghost[l][a] endexists)
       -> exists w: Way do
            (buffer.valid & buffer.set = SetOf(l) & buffer.row[w].valid & buffer.row[w].line = l)
            | (!(buffer.valid & buffer.set = SetOf(l)) & ram[SetOf(l)][w].valid & ram[SetOf(l)][w].line = l)
          endexists)
  endforall;

invariant "no orphaned parked header"
  forall l: Line do
    park[l].count > 0 ->
      ((exists t: TrackerId do trk[t].active & trk[t].line = l endexists)
       | (evb.active & evb.line = l)
       | WokenInFlight(l))
  endforall;

invariant "an open tracker keeps its line in the snoop filter"
  forall t: TrackerId do
    trk[t].active ->
      ((buffer.valid & buffer.set = SetOf(trk[t].line)
        & buffer.row[trk[t].way].valid & buffer.row[trk[t].way].line = trk[t].line)
       | (!(buffer.valid & buffer.set = SetOf(trk[t].line))
          & ram[SetOf(trk[t].line)][trk[t].way].valid
          & ram[SetOf(trk[t].line)][trk[t].way].line = trk[t].line))
  endforall;

liveness "the pipe drains"
  forall h: HeaderId do header[h].where = W_FREE endforall
  & forall t: TrackerId do !trk[t].active endforall
  & !evb.active;
