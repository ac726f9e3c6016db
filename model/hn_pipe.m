-- Scilla-HN request pipeline model: sch_pipe S0 to S4, one cycle per tick.
-- Headers carry the same-line holder bits that S1 notes and that completions
-- and older S4 outcomes update, and S4 decides from those bits alone, as the
-- RTL does. Ghost state (arrival numbers, a per-line directory) is checked
-- against what the pipe did.

const
  NUM_SRC: 2;
  NUM_LINES: 3;
  NUM_SETS: 1;
  NUM_BANKS: 1;
  NUM_WAYS: 2;
  NUM_TRK: 2;
  NUM_EVICT: 1;
  NUM_PARK: 2;
  -- arrival numbers per line, renumbered after every step
  SEQ_MAX: 4;

type
  Src: 0..NUM_SRC-1;
  Line: 0..NUM_LINES-1;
  SetId: 0..NUM_SETS-1;
  BankId: 0..NUM_BANKS-1;
  Way: 0..NUM_WAYS-1;
  TrkId: 0..NUM_TRK-1;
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

  Parked: record
    src: Src;
    op: Op;
    seq: Seq;
    in_pipe: boolean;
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
  -- one REQ header waiting per source, one read open per source
  ingress: array [Src] of Header;
  src_busy: array [Src] of boolean;
  stopped: boolean;
  ghost: array [Line] of GhostLine;
