-- Scilla-HN request pipeline model: sch_pipe S0 to S4, one cycle per rule.
-- Every header carries the same-line holder bits that S1 notes, kept current
-- by completion and S4 forwarding, and S4 decides from those bits and its
-- forwarded row alone. Ghost state (arrival numbers and a per-line directory)
-- is checked against what the pipe did.

const
  NUM_SRC: 2;
  NUM_LINES: 2;
  NUM_SETS: 1;
  NUM_BANKS: 1;
  NUM_WAYS: 1;
  NUM_TRK: 2;
  NUM_EVICT: 1;
  NUM_PARK: 2;
  -- arrival numbers per line, renumbered after every step
  SEQ_MAX: 4;
  -- bound on headers in the pipe or parked, 9 never binds
  HEADER_MAX: 9;

type
  Src: scalarset(NUM_SRC);
  Line: 0..NUM_LINES-1;
  SetId: 0..NUM_SETS-1;
  BankId: 0..NUM_BANKS-1;
  Way: 0..NUM_WAYS-1;
  TrkId: scalarset(NUM_TRK);
  EvId: 0..NUM_EVICT-1;
  ParkIdx: 0..NUM_PARK-1;
  Stage: 0..4;
  Seq: 0..SEQ_MAX;

  Op: enum {OP_RD_SHARED, OP_RD_OWN, OP_CLEAN_EVICT};
  DirState: enum {D_I, D_S, D_E};

  Entry: record
    valid: boolean;
    line: Line;
    st: DirState;
    sharers: array [Src] of boolean;
  end;

  Row: array [Way] of Entry;

  Header: record
    valid: boolean;
    src: Src;
    op: Op;
    line: Line;
    seq: Seq;
    woken: boolean;
    credit: boolean;
    -- same-line holders as the header sees them
    m_trk: array [TrkId] of boolean;
    m_ev: array [EvId] of boolean;
    m_park: boolean;
    -- SF row from S2 on, hit and victim from S3 on
    row: Row;
    hit: boolean;
    way: Way;
    victim_ok: boolean;
  end;

  Tracker: record
    active: boolean;
    done: boolean;
    line: Line;
    way: Way;
    src: Src;
  end;

  EvEntry: record
    active: boolean;
    done: boolean;
    line: Line;
    way: Way;
    sharers: array [Src] of boolean;
    st: DirState;
  end;

  -- a woken head keeps its park entry until it leaves S4
  Wake: enum {PK_WAIT, PK_WOKEN, PK_IN_PIPE};

  Parked: record
    src: Src;
    op: Op;
    seq: Seq;
    wake: Wake;
  end;

  ParkList: record
    len: 0..NUM_PARK;
    entry: array [ParkIdx] of Parked;
  end;

  WriteBuf: record
    valid: boolean;
    set: SetId;
    row: Row;
  end;

  GhostLine: record
    st: DirState;
    sharers: array [Src] of boolean;
    next_seq: Seq;
  end;

var
  pipe: array [Stage] of Header;
  sf: array [SetId] of Row;
  wbuf: array [BankId] of WriteBuf;
  trk: array [TrkId] of Tracker;
  ev: array [EvId] of EvEntry;
  park: array [Line] of ParkList;
  -- one read open per source
  src_busy: array [Src] of boolean;
  ghost: array [Line] of GhostLine;

------------------------------------------------------------------------------
-- helpers

function set_of(l: Line): SetId;
begin
  return l % NUM_SETS;
end;

function bank_of(s: SetId): BankId;
begin
  return s % NUM_BANKS;
end;

function is_read(op: Op): boolean;
begin
  return op = OP_RD_SHARED | op = OP_RD_OWN;
end;

procedure clear_hdr(var h: Header);
begin
  undefine h;
  h.valid := false;
end;

procedure clear_entry(var e: Entry);
begin
  undefine e;
  e.valid := false;
end;

-- the row a lookup of set s sees: the posted buffer when it holds s
function buffered(s: SetId): boolean;
begin
  return wbuf[bank_of(s)].valid & wbuf[bank_of(s)].set = s;
end;

procedure read_image(s: SetId; var r: Row);
begin
  if buffered(s) then
    r := wbuf[bank_of(s)].row;
  else
    r := sf[s];
  endif;
end;

function sharer_count(e: Entry): 0..NUM_SRC;
var n: 0..NUM_SRC;
begin
  n := 0;
  for a: Src do
    if e.sharers[a] then n := n + 1; endif;
  endfor;
  return n;
end;

function pinned(s: SetId; w: Way): boolean;
begin
  return (exists t: TrkId do
            trk[t].active & set_of(trk[t].line) = s & trk[t].way = w
          endexists)
       | (exists e: EvId do
            ev[e].active & set_of(ev[e].line) = s & ev[e].way = w
          endexists);
end;

function row_hit(r: Row; l: Line): boolean;
begin
  return exists w: Way do r[w].valid & r[w].line = l endexists;
end;

function row_way(r: Row; l: Line): Way;
begin
  for w: Way do
    if r[w].valid & r[w].line = l then return w; endif;
  endfor;
  return 0;
end;

-- S3 victim rule: unpinned invalid ways first, then the lowest sharer
-- class among unpinned ways, then any of those (stands for pseudo-LRU)
function victim_candidate(r: Row; s: SetId; v: Way): boolean;
var any_invalid: boolean;
var best: 0..NUM_SRC;
begin
  if pinned(s, v) then return false; endif;
  any_invalid := exists w: Way do !pinned(s, w) & !r[w].valid endexists;
  if any_invalid then return !r[v].valid; endif;
  best := NUM_SRC;
  for w: Way do
    if !pinned(s, w) & sharer_count(r[w]) < best then
      best := sharer_count(r[w]);
    endif;
  endfor;
  return sharer_count(r[v]) = best;
end;

function any_candidate(r: Row; s: SetId): boolean;
begin
  return exists w: Way do victim_candidate(r, s, w) endexists;
end;

function s3_needs_victim(): boolean;
begin
  return pipe[3].valid & is_read(pipe[3].op)
       & !row_hit(pipe[3].row, pipe[3].line)
       & any_candidate(pipe[3].row, set_of(pipe[3].line));
end;

function free_trackers(): 0..NUM_TRK;
var n: 0..NUM_TRK;
begin
  n := 0;
  for t: TrkId do
    if !trk[t].active then n := n + 1; endif;
  endfor;
  return n;
end;

function credits_held(): 0..5;
var n: 0..5;
begin
  n := 0;
  for k: Stage do
    if pipe[k].valid & pipe[k].credit then n := n + 1; endif;
  endfor;
  return n;
end;

-- directory state a read leaves behind
procedure apply_read(op: Op; a: Src; var st: DirState;
                     var sh: array [Src] of boolean);
begin
  if op = OP_RD_OWN then
    st := D_E;
    for b: Src do sh[b] := (b = a); endfor;
  else
    if st = D_I then
      for b: Src do sh[b] := false; endfor;
    endif;
    st := D_S;
    sh[a] := true;
  endif;
end;

procedure remove_park_head(l: Line);
begin
  for i: ParkIdx do
    if i < park[l].len - 1 then
      park[l].entry[i] := park[l].entry[i + 1];
    endif;
  endfor;
  undefine park[l].entry[park[l].len - 1];
  park[l].len := park[l].len - 1;
end;

function park_total(): 0..NUM_PARK * NUM_LINES;
var n: 0..NUM_PARK * NUM_LINES;
begin
  n := 0;
  for l: Line do n := n + park[l].len; endfor;
  return n;
end;

-- an older read of the same line is still waiting somewhere
function older_pending(l: Line; q: Seq; me: Stage): boolean;
begin
  return (exists k: Stage do
            k != me & pipe[k].valid & is_read(pipe[k].op)
            & pipe[k].line = l & pipe[k].seq < q
          endexists)
       | (exists i: ParkIdx do
            i < park[l].len & park[l].entry[i].seq < q
          endexists);
end;

-- keep arrival numbers dense: each waiting read of a line is numbered by
-- its rank among them, because a retried read leaves a gap
procedure renumber();
var rank: Seq;
var pipe_seq: array [Stage] of Seq;
var park_seq: array [ParkIdx] of Seq;
begin
  for l: Line do
    undefine pipe_seq;
    undefine park_seq;
    rank := 0;
    for k: Stage do
      if pipe[k].valid & !pipe[k].woken & is_read(pipe[k].op)
         & pipe[k].line = l then
        rank := rank + 1;
        pipe_seq[k] := 0;
        for j: Stage do
          if pipe[j].valid & !pipe[j].woken & is_read(pipe[j].op) & pipe[j].line = l
             & pipe[j].seq < pipe[k].seq then
            pipe_seq[k] := pipe_seq[k] + 1;
          endif;
        endfor;
        for i: ParkIdx do
          if i < park[l].len & park[l].entry[i].seq < pipe[k].seq then
            pipe_seq[k] := pipe_seq[k] + 1;
          endif;
        endfor;
      endif;
    endfor;
    for i: ParkIdx do
      if i < park[l].len then
        rank := rank + 1;
        park_seq[i] := 0;
        for j: Stage do
          if pipe[j].valid & !pipe[j].woken & is_read(pipe[j].op) & pipe[j].line = l
             & pipe[j].seq < park[l].entry[i].seq then
            park_seq[i] := park_seq[i] + 1;
          endif;
        endfor;
        for i2: ParkIdx do
          if i2 < park[l].len & park[l].entry[i2].seq < park[l].entry[i].seq then
            park_seq[i] := park_seq[i] + 1;
          endif;
        endfor;
      endif;
    endfor;
    -- a woken head shares the number of its park entry
    for k: Stage do
      if pipe[k].valid & is_read(pipe[k].op) & pipe[k].line = l then
        if pipe[k].woken then
          pipe[k].seq := park_seq[0];
        else
          pipe[k].seq := pipe_seq[k];
        endif;
      endif;
    endfor;
    for i: ParkIdx do
      if i < park[l].len then
        park[l].entry[i].seq := park_seq[i];
      endif;
    endfor;
    ghost[l].next_seq := rank;
  endfor;
end;

function work_pending(): boolean;
begin
  return (exists k: Stage do pipe[k].valid endexists)
       | (exists l: Line do
            park[l].len > 0 & park[l].entry[0].wake = PK_WOKEN
          endexists)
       | (exists b: BankId do wbuf[b].valid endexists)
       | (exists t: TrkId do trk[t].active & trk[t].done endexists)
       | (exists e: EvId do ev[e].active & ev[e].done endexists);
end;

------------------------------------------------------------------------------
-- what a source may send next

-- headers in the pipe or parked, a woken head counted once
function headers_held(): 0..5 + NUM_PARK * NUM_LINES;
var n: 0..5 + NUM_PARK * NUM_LINES;
begin
  n := park_total();
  for k: Stage do
    if pipe[k].valid & !pipe[k].woken then n := n + 1; endif;
  endfor;
  return n;
end;

function may_send(a: Src; l: Line; op: Op): boolean;
begin
  if headers_held() >= HEADER_MAX then return false; endif;
  if is_read(op) then
    return !src_busy[a]
         & (op = OP_RD_SHARED -> !ghost[l].sharers[a])
         & (op = OP_RD_OWN -> !(ghost[l].st = D_E & ghost[l].sharers[a]));
  else
    return !src_busy[a] & ghost[l].st = D_S & ghost[l].sharers[a]
         & !(exists k: Stage do
               pipe[k].valid & pipe[k].src = a & pipe[k].line = l
             endexists);
  endif;
end;

------------------------------------------------------------------------------
-- completions, any time after allocation

ruleset t: TrkId do
  rule "tracker completes"
    trk[t].active & !trk[t].done
  ==>
  begin
    trk[t].done := true;
  end;
endruleset;

ruleset e: EvId do
  rule "eviction entry completes"
    ev[e].active & !ev[e].done
  ==>
  begin
    ev[e].done := true;
  end;
endruleset;

------------------------------------------------------------------------------
-- one clock cycle of S0 to S4; offer says whether source n sends (nl, nop)

ruleset v: Way; offer: boolean; n: Src; nl: Line; nop: Op do
  rule "cycle"
    (!offer -> (work_pending() & nl = 0 & nop = OP_RD_SHARED))
    & (offer -> may_send(n, nl, nop))
    & (s3_needs_victim()
         -> victim_candidate(pipe[3].row, set_of(pipe[3].line), v))
    & (!s3_needs_victim() -> v = 0)
  ==>
  var l: Line;
  var s: SetId;
  var w: Way;
  var b: BankId;
  var new_row: Row;
  var r: Row;
  var s4_write: boolean;
  var s4_set: SetId;
  var allocated: boolean;
  var parked: boolean;
  var alloc_t: TrkId;
  var ev_alloc: boolean;
  var ev_id: EvId;
  var victim_line: Line;
  var trk_held: boolean;
  var ev_held: boolean;
  var park_held: boolean;
  var unmatched: boolean;
  var retry: boolean;
  var found: boolean;
  var hold2: boolean;
  var stall1: boolean;
  var s1_adv: boolean;
  var h0: Header;
  begin
    s4_write := false;
    allocated := false;
    parked := false;
    ev_alloc := false;
    undefine s4_set;
    undefine alloc_t;
    undefine ev_id;
    undefine victim_line;
    undefine new_row;

    -- a finished eviction leaves its line untracked before S4 decides
    for e: EvId do
      if ev[e].active & ev[e].done then
        ghost[ev[e].line].st := D_I;
        for a: Src do ghost[ev[e].line].sharers[a] := false; endfor;
      endif;
    endfor;

    -- S4 decision
    if pipe[4].valid then
      alias h: pipe[4] do
      l := h.line;
      s := set_of(l);
      retry := false;
      unmatched := false;

      if h.op = OP_CLEAN_EVICT then
        new_row := h.row;
        if row_hit(new_row, l) then
          w := row_way(new_row, l);
          new_row[w].sharers[h.src] := false;
          if sharer_count(new_row[w]) = 0 then clear_entry(new_row[w]); endif;
          s4_write := true;
          s4_set := s;
        endif;
        for e: EvId do
          if h.m_ev[e] & !ev[e].done then
            ev[e].sharers[h.src] := false;
            if (forall a: Src do !ev[e].sharers[a] endforall) then
              ev[e].st := D_I;
            endif;
          endif;
        endfor;
        ghost[l].sharers[h.src] := false;
        if (forall a: Src do !ghost[l].sharers[a] endforall) then
          ghost[l].st := D_I;
        endif;
      else
        trk_held := exists t: TrkId do h.m_trk[t] & !trk[t].done endexists;
        ev_held := exists e: EvId do h.m_ev[e] & !ev[e].done endexists;
        if h.woken then
          assert park[l].len > 0 & park[l].entry[0].wake = PK_IN_PIPE
                 & park[l].entry[0].src = h.src "woken header lost its entry";
          if trk_held | ev_held then
            -- back to the front of its list behind the new holder
            park[l].entry[0].wake := PK_WAIT;
            parked := true;
          else
            unmatched := true;
          endif;
        else
          park_held := h.m_park & park[l].len > 0;
          if trk_held | ev_held | park_held then
            if park_total() < NUM_PARK then
              park[l].entry[park[l].len].src := h.src;
              park[l].entry[park[l].len].op := h.op;
              park[l].entry[park[l].len].seq := h.seq;
              park[l].entry[park[l].len].wake := PK_WAIT;
              park[l].len := park[l].len + 1;
              parked := true;
            else
              retry := true;
            endif;
          else
            unmatched := true;
          endif;
        endif;

        if unmatched then
          new_row := h.row;
          if row_hit(h.row, l) then
            w := row_way(h.row, l);
          elsif !h.victim_ok then
            retry := true;
          else
            w := h.way;
            if h.row[w].valid then
              found := false;
              for e: EvId do
                if !found & !ev[e].active then
                  found := true;
                  ev_id := e;
                endif;
              endfor;
              if found then
                ev_alloc := true;
                victim_line := h.row[w].line;
              else
                retry := true;
              endif;
            endif;
            if !retry then
              clear_entry(new_row[w]);
              new_row[w].valid := true;
              new_row[w].line := l;
              new_row[w].st := D_I;
              for a: Src do new_row[w].sharers[a] := false; endfor;
            endif;
          endif;
        endif;

        if unmatched & !retry then
          assert !(exists t: TrkId do
                     trk[t].active & !trk[t].done & trk[t].line = l
                   endexists) "second tracker for a line";
          assert !(exists e: EvId do
                     ev[e].active & !ev[e].done & ev[e].line = l
                   endexists) "tracker opened beside an eviction entry";
          assert !older_pending(l, h.seq, 4) "allocation out of arrival order";
          assert row_hit(h.row, l)
                 | (!(exists t: TrkId do
                        trk[t].active & !trk[t].done & set_of(trk[t].line) = s
                        & trk[t].way = w
                      endexists)
                    & !(exists e: EvId do
                          ev[e].active & !ev[e].done & set_of(ev[e].line) = s
                          & ev[e].way = w
                        endexists)) "pinned way replaced";
          if ev_alloc then
            ev[ev_id].active := true;
            ev[ev_id].done := false;
            ev[ev_id].line := victim_line;
            ev[ev_id].way := w;
            ev[ev_id].st := h.row[w].st;
            ev[ev_id].sharers := h.row[w].sharers;
          endif;
          apply_read(h.op, h.src, new_row[w].st, new_row[w].sharers);
          found := false;
          for t: TrkId do
            if !found & !trk[t].active then
              found := true;
              alloc_t := t;
            endif;
          endfor;
          assert found "no tracker behind a credit";
          trk[alloc_t].active := true;
          trk[alloc_t].done := false;
          trk[alloc_t].line := l;
          trk[alloc_t].way := w;
          trk[alloc_t].src := h.src;
          allocated := true;
          s4_write := true;
          s4_set := s;
          apply_read(h.op, h.src, ghost[l].st, ghost[l].sharers);
          if h.woken then remove_park_head(l); endif;
        endif;

        if retry then
          src_busy[h.src] := false;
          if h.woken then
            remove_park_head(l);
            if park[l].len > 0 then park[l].entry[0].wake := PK_WOKEN; endif;
          endif;
        endif;
      endif;
      endalias;
    endif;

    -- stalls
    hold2 := pipe[2].valid & pipe[3].valid
           & set_of(pipe[2].line) = set_of(pipe[3].line);
    stall1 := false;
    if s4_write then
      b := bank_of(s4_set);
      stall1 := wbuf[b].valid & wbuf[b].set != s4_set;
    endif;
    s1_adv := pipe[1].valid & !hold2 & !stall1;

    -- posted writes: drain when S1 leaves the bank alone, then S4 writes
    for bk: BankId do
      if wbuf[bk].valid
         & !(s1_adv & bank_of(set_of(pipe[1].line)) = bk) then
        sf[wbuf[bk].set] := wbuf[bk].row;
        undefine wbuf[bk];
        wbuf[bk].valid := false;
      endif;
    endfor;
    if s4_write then
      b := bank_of(s4_set);
      assert !(wbuf[b].valid & wbuf[b].set != s4_set) "posted row overwritten";
      wbuf[b].valid := true;
      wbuf[b].set := s4_set;
      wbuf[b].row := new_row;
    endif;

    -- forward the S4 result to S2 and S3 (S1 reads after it below)
    for k: 2..3 do
      if pipe[k].valid & pipe[4].valid then
        if s4_write & set_of(pipe[k].line) = s4_set then
          pipe[k].row := new_row;
        endif;
        if pipe[k].line = pipe[4].line then
          if allocated then pipe[k].m_trk[alloc_t] := true; endif;
          if parked then pipe[k].m_park := true; endif;
        endif;
        -- new eviction entry for the victim line
        if ev_alloc & pipe[k].line = victim_line then
          pipe[k].m_ev[ev_id] := true;
        endif;
      endif;
    endfor;

    -- S3: hit, way and victim
    if pipe[3].valid then
      alias h: pipe[3] do
      if row_hit(h.row, h.line) then
        h.hit := true;
        h.way := row_way(h.row, h.line);
        h.victim_ok := false;
      else
        h.hit := false;
        if is_read(h.op) & any_candidate(h.row, set_of(h.line)) then
          h.victim_ok := true;
          h.way := v;
        else
          h.victim_ok := false;
        endif;
      endif;
      endalias;
    endif;

    -- completions free their entries and wake their park lists
    for t: TrkId do
      if trk[t].active & trk[t].done then
        l := trk[t].line;
        src_busy[trk[t].src] := false;
        undefine trk[t];
        trk[t].active := false;
        for k: 2..3 do
          if pipe[k].valid then pipe[k].m_trk[t] := false; endif;
        endfor;
        if park[l].len > 0 & park[l].entry[0].wake = PK_WAIT then
          park[l].entry[0].wake := PK_WOKEN;
        endif;
      endif;
    endfor;
    for e: EvId do
      if ev[e].active & ev[e].done then
        l := ev[e].line;
        undefine ev[e];
        ev[e].active := false;
        for k: 2..3 do
          if pipe[k].valid then pipe[k].m_ev[e] := false; endif;
        endfor;
        if park[l].len > 0 & park[l].entry[0].wake = PK_WAIT then
          park[l].entry[0].wake := PK_WOKEN;
        endif;
      endif;
    endfor;

    -- S1: CAMs and the SF read, taken in the cycle the header moves on
    if s1_adv then
      alias h: pipe[1] do
      for t: TrkId do
        h.m_trk[t] := trk[t].active & trk[t].line = h.line;
      endfor;
      for e: EvId do
        h.m_ev[e] := ev[e].active & ev[e].line = h.line;
      endfor;
      h.m_park := park[h.line].len > 0;
      read_image(set_of(h.line), r);
      h.row := r;
      endalias;
    endif;

    -- advance
    pipe[4] := pipe[3];
    if hold2 then
      clear_hdr(pipe[3]);
    else
      pipe[3] := pipe[2];
      if stall1 then
        clear_hdr(pipe[2]);
      else
        pipe[2] := pipe[1];
        pipe[1] := pipe[0];
        clear_hdr(pipe[0]);

        -- S0: woken headers, then new ones
        clear_hdr(h0);
        found := false;
        for ln: Line do
          if !found & park[ln].len > 0 & park[ln].entry[0].wake = PK_WOKEN then
            found := true;
            l := ln;
          endif;
        endfor;
        if found then
          if free_trackers() > credits_held() then
            h0.valid := true;
            h0.src := park[l].entry[0].src;
            h0.op := park[l].entry[0].op;
            h0.line := l;
            h0.seq := park[l].entry[0].seq;
            h0.woken := true;
            h0.credit := true;
            park[l].entry[0].wake := PK_IN_PIPE;
          else
            -- no tracker credit: Retry at S0, and the next head wakes
            src_busy[park[l].entry[0].src] := false;
            remove_park_head(l);
            if park[l].len > 0 then park[l].entry[0].wake := PK_WOKEN; endif;
          endif;
        elsif offer then
          if is_read(nop) & !(free_trackers() > credits_held()) then
            -- answered Retry at S0
          else
            h0.valid := true;
            h0.src := n;
            h0.op := nop;
            h0.line := nl;
            h0.woken := false;
            h0.credit := is_read(nop);
            if is_read(nop) then
              src_busy[n] := true;
              assert ghost[nl].next_seq < SEQ_MAX "arrival number range";
              h0.seq := ghost[nl].next_seq;
              ghost[nl].next_seq := ghost[nl].next_seq + 1;
            else
              h0.seq := 0;
            endif;
          endif;
        endif;
        pipe[0] := h0;
      endif;
    endif;

    renumber();
  end;
endruleset;

------------------------------------------------------------------------------

startstate
begin
  for k: Stage do clear_hdr(pipe[k]); endfor;
  for st: SetId do
    for w: Way do clear_entry(sf[st][w]); endfor;
  endfor;
  for bk: BankId do
    undefine wbuf[bk];
    wbuf[bk].valid := false;
  endfor;
  for t: TrkId do
    undefine trk[t];
    trk[t].active := false;
  endfor;
  for e: EvId do
    undefine ev[e];
    ev[e].active := false;
  endfor;
  for l: Line do
    undefine park[l];
    park[l].len := 0;
    ghost[l].st := D_I;
    for a: Src do ghost[l].sharers[a] := false; endfor;
    ghost[l].next_seq := 0;
  endfor;
  for a: Src do src_busy[a] := false; endfor;
end;

------------------------------------------------------------------------------
-- checks

function image_hit(l: Line): boolean;
begin
  if buffered(set_of(l)) then
    return row_hit(wbuf[bank_of(set_of(l))].row, l);
  else
    return row_hit(sf[set_of(l)], l);
  endif;
end;

function entry_matches(e: Entry; l: Line): boolean;
begin
  return !(e.valid & e.line = l)
       | (e.st = ghost[l].st
          & forall a: Src do e.sharers[a] = ghost[l].sharers[a] endforall);
end;

invariant "SF image through the posted buffers matches the directory"
  forall l: Line do
    ((ghost[l].st != D_I)
       = (image_hit(l)
          | exists e: EvId do
              ev[e].active & ev[e].line = l & ev[e].st != D_I
            endexists))
    & (forall w: Way do
         (buffered(set_of(l)) -> entry_matches(wbuf[bank_of(set_of(l))].row[w], l))
         & (!buffered(set_of(l)) -> entry_matches(sf[set_of(l)][w], l))
       endforall)
    & (forall e: EvId do
         (ev[e].active & ev[e].line = l)
           -> (ev[e].st = ghost[l].st
               & forall a: Src do ev[e].sharers[a] = ghost[l].sharers[a] endforall)
       endforall)
  endforall;

invariant "a line is in one place"
  forall l: Line do
    !((exists e: EvId do ev[e].active & ev[e].line = l endexists) & image_hit(l))
    & (forall st: SetId do forall w1: Way do forall w2: Way do
         (w1 != w2 & sf[st][w1].valid & sf[st][w2].valid)
           -> sf[st][w1].line != sf[st][w2].line
       endforall endforall endforall)
  endforall;

invariant "one holder per line"
  (forall t1: TrkId do forall t2: TrkId do
     (t1 != t2 & trk[t1].active & trk[t2].active) -> trk[t1].line != trk[t2].line
   endforall endforall)
  & (forall t: TrkId do forall e: EvId do
       (trk[t].active & ev[e].active) -> trk[t].line != ev[e].line
     endforall endforall)
  & (forall e1: EvId do forall e2: EvId do
       (e1 != e2 & ev[e1].active & ev[e2].active) -> ev[e1].line != ev[e2].line
     endforall endforall);

invariant "an open tracker keeps its way"
  forall t: TrkId do
    trk[t].active ->
      ((buffered(set_of(trk[t].line))
         -> (wbuf[bank_of(set_of(trk[t].line))].row[trk[t].way].valid
             & wbuf[bank_of(set_of(trk[t].line))].row[trk[t].way].line = trk[t].line))
       & (!buffered(set_of(trk[t].line))
         -> (sf[set_of(trk[t].line)][trk[t].way].valid
             & sf[set_of(trk[t].line)][trk[t].way].line = trk[t].line)))
  endforall;

invariant "every parked header has a holder or is being woken"
  forall l: Line do
    (park[l].len > 0 & park[l].entry[0].wake = PK_WAIT)
      -> ((exists t: TrkId do trk[t].active & trk[t].line = l endexists)
          | (exists e: EvId do ev[e].active & ev[e].line = l endexists))
  endforall;

invariant "only the head of a list is woken"
  forall l: Line do
    forall i: ParkIdx do
      (i > 0 & i < park[l].len) -> park[l].entry[i].wake = PK_WAIT
    endforall
  endforall;

invariant "credits cover the reads in the pipe"
  credits_held() <= free_trackers();
