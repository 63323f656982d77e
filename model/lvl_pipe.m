-- CONFIGURATION
-- The make target runs several configurations and rule switches by editing
-- the constants below. The values given here are the specified design.
const
  THREADS: 2;
  LINES: 2;
  WAYS: 1;                 -- one set
  MSHRS: 2;
  VALUES: 2;
  REQ_CREDITS: 2;
  PROBE_CREDITS: 2;
  FAIR_LOAD_GRANTS: 2;     -- load grants a waiting writer may see
  LOCK_WAIT_LIMIT: 4;      -- cycles a probe may wait on a line lock
  FILL_GUARD: 4;           -- cycles a filled way is kept from victim choice

  -- operations each thread may be given (bit t for thread t)
  USE_LOAD: 3;
  USE_LR: 0;
  USE_STORE: 3;
  USE_AMO: 0;
  USE_SC: 0;
  USE_PROBES: 1;
  USE_PREFETCH: 0;         -- prefetch requests offered to the miss pipe
  USE_GRANT_ERRORS: 0;     -- the L2 may fail a GetS Grant
  PF_RESERVE: 0;           -- MSHRs kept for demand misses

  -- rule switches
  WB_CHECK: 1;             -- misses compare with the writeback buffer
  WAKE_BYPASS: 1;          -- D1 and M1 waits also see same-cycle wakes
  WB_FREE_WAKES: 1;        -- a probe that frees a writeback entry wakes
  FILL_CAM: 1;             -- fill pipeline answers the line CAM
  PROBE_LOCKS: 1;          -- probe holds the line from P0 to P1
  GRANTACK_AFTER_TAG: 1;   -- GrantAck once the tag write is readable
  SNOOP_PIPE: 1;           -- snoop events also compare LS1 to LS3
  EVICT_CLEARS_RESV: 1;
  FAIR_WRITERS: 1;         -- writers get a freed MSHR after bounded load grants
  LOCK_SAME_CYCLE: 1;      -- victim choice sees locks taken in the same cycle
  PF_FILL_WAKES: 1;        -- a prefetch fill wakes the waits on its line
  PF_ENTRY_YIELDS: 1;      -- LS1 and D1 allocate past a prefetch in the miss pipe
  PF_YIELDS_LS1: 1;        -- a prefetch drops when LS1 allocates in its cycle
  PF_DROP_PRESENT: 1;      -- a prefetch drops on a line held, in an MSHR, fill or writeback
  PF_DROP_WAITING: 1;      -- a prefetch drops while an op waits for an MSHR
  PF_COUNT_UNSENT: 1;      -- the credit check counts requests not yet sent
  MISS_PROBE_LOCK: 1;      -- the probe lock also holds off M1 for its line

  ISSUE_KINDS: 4 + VALUES;  -- load, LR, AMO, SC, store of each value
  ISSUE_CHOICES: 1 + THREADS * LINES * ISSUE_KINDS;
  PF_CHOICES: LINES;
  SERVE_CHOICES: 3;        -- Grant S, Grant E or Grant with error
  L2_LINE_CHOICES: 3 + VALUES;
  L2_CHOICES: 1 + SERVE_CHOICES * REQ_CREDITS + LINES * L2_LINE_CHOICES;

type
  Thread: 0..THREADS-1;
  Line: 0..LINES-1;
  Way: 0..WAYS-1;
  MshrId: 0..MSHRS-1;
  Value: 0..VALUES-1;
  ReqIndex: 0..REQ_CREDITS-1;
  ProbeIndex: 0..PROBE_CREDITS-1;
  LoadStage: 1..3;         -- LS1 to LS3
  FillStage: 1..3;         -- F3 writes tag, state and data
  DrainStage: 1..4;        -- D1, D2, D3, write

  L1State: enum {L1_I, L1_S, L1_E, L1_M};
  ReqKind: enum {REQ_GETS, REQ_GETM, REQ_PUTM};
  WbState: enum {WB_NONE, WB_DATA, WB_HALF, WB_ADDR};
  MshrState: enum {MS_FREE, MS_CLAIMED, MS_BUSY};
  DirState: enum {DIR_I, DIR_S, DIR_O};
  L2Busy: enum {BUSY_NONE, BUSY_GRANTACK, BUSY_PROBE_WRITE, BUSY_PROBE_READ};
  OpKind: enum {OP_NONE, OP_LOAD, OP_LR, OP_STORE, OP_AMO, OP_SC};
  OpState: enum {
    OS_ISSUE,      -- ready for the load pipe
    OS_PIPE,       -- in LS1 to LS3
    OS_WAIT_LINE,  -- waits for a fill or PutAck of its line
    OS_WAIT_MSHR,  -- waits for a freed MSHR
    OS_MISS_PIPE,
    OS_EXECUTED,   -- load returned data, not yet retired
    OS_DRAIN,      -- writer waits for D0
    OS_DRAIN_PIPE  -- writer in D1 to the write stage
  };

  CacheWay: record
    st: L1State;
    tag: Line;
    data: Value;
    reserved: boolean;     -- victim waiting for its fill
    prefetched: boolean;   -- installed by a prefetch, not yet read
    young: 0..FILL_GUARD;  -- cycles left in which the fill is not a victim
  end;

  Mshr: record
    st: MshrState;
    line: Line;
    kind: ReqKind;
    way: Way;
    sent: boolean;
    beat: 0..1;
    prefetch: boolean;     -- prefetch mark, cleared by a joining load
    origin: boolean;       -- allocated by a prefetch
  end;

  FillEntry: record
    valid: boolean;
    line: Line;
    way: Way;
    st: L1State;
    data: Value;
    prefetch: boolean;
    failed: boolean;
  end;

  WbEntry: record
    st: WbState;
    line: Line;
    data: Value;
  end;

  LoadEntry: record
    valid: boolean;
    thread: Thread;
    way: Way;              -- tag match from LS0, undefined on no match
    replay: boolean;
    data: Value;
    current: boolean;      -- data read in LS2 was the last write
  end;

  DrainEntry: record
    valid: boolean;
    thread: Thread;
    way: Way;
    data: Value;           -- AMO old value read in D2
  end;

  MissEntry: record
    valid: boolean;
    prefetch: boolean;
    line: Line;            -- prefetch line
    thread: Thread;
    mshr: MshrId;
  end;

  ProbeEntry: record
    valid: boolean;
    line: Line;
    to_shared: boolean;
    take_wb: boolean;
  end;

  Op: record
    kind: OpKind;
    line: Line;
    value: Value;
    st: OpState;
    snooped: boolean;
    data: Value;
    passed: 0..FAIR_LOAD_GRANTS+1;
  end;

  Reservation: record
    valid: boolean;
    line: Line;
  end;

  Request: record
    kind: ReqKind;
    line: Line;
    data: Value;
    prefetch: boolean;     -- GetS of a prefetch
  end;

  Probe: record
    line: Line;
    to_shared: boolean;
  end;

  ProbeAck: record
    valid: boolean;
    has_data: boolean;
    data: Value;
  end;

  GrantOut: record
    valid: boolean;
    st: L1State;
    data: Value;
    beat: 0..1;
    failed: boolean;
  end;

  State: record
    -- L1D
    way: array [Way] of CacheWay;
    mshr: array [MshrId] of Mshr;
    fill: array [FillStage] of FillEntry;
    wb: WbEntry;
    lock: array [Line] of boolean;
    probe_lock: array [Line] of boolean;
    probe_wait: 0..LOCK_WAIT_LIMIT+1;
    p1: ProbeEntry;
    ls: array [LoadStage] of LoadEntry;
    dp: array [DrainStage] of DrainEntry;
    mp: MissEntry;
    op: array [Thread] of Op;
    resv: array [Thread] of Reservation;
    grant_ack_due: array [Line] of boolean;
    drain_turn: Thread;

    -- channels
    req: array [ReqIndex] of Request;
    req_count: 0..REQ_CREDITS;
    putm_half: boolean;    -- first PutM beat sent, credit taken
    probe: array [ProbeIndex] of Probe;
    probe_count: 0..PROBE_CREDITS;
    probe_ack: array [Line] of ProbeAck;
    grant_ack: array [Line] of boolean;
    grant: array [Line] of GrantOut;
    put_ack: array [Line] of boolean;

    -- L2 and the other core
    dir: array [Line] of DirState;
    mem: array [Line] of Value;
    busy: array [Line] of L2Busy;
    pending_value: array [Line] of Value;

    -- last write in the global order, and a write by another agent to the
    -- line of each thread's reservation
    ghost: array [Line] of Value;
    foreign_write: array [Thread] of boolean;
  end;

var
  s: State;

-- HELPERS
function uses(mask: 0..7; t: Thread): boolean;
begin
  switch t
  case 0: return mask % 2 = 1;
  case 1: return (mask / 2) % 2 = 1;
  else return (mask / 4) % 2 = 1;
  endswitch;
end;

function is_writer(k: OpKind): boolean;
begin
  return k = OP_STORE | k = OP_AMO | k = OP_SC;
end;

function unique(st: L1State): boolean;
begin
  return st = L1_E | st = L1_M;
end;

function way_of(l: Line): 0..WAYS;
begin
  for w: Way do
    if s.way[w].st != L1_I & s.way[w].tag = l then
      return w;
    endif;
  endfor;
  return WAYS;
end;

function mshr_holds(l: Line): boolean;
begin
  for m: MshrId do
    if s.mshr[m].st = MS_BUSY & s.mshr[m].line = l then
      return true;
    endif;
  endfor;
  return false;
end;

function fill_holds(l: Line): boolean;
begin
  for f: FillStage do
    if s.fill[f].valid & s.fill[f].line = l then
      return true;
    endif;
  endfor;
  return false;
end;

function wb_holds(l: Line): boolean;
begin
  return s.wb.st != WB_NONE & s.wb.line = l;
end;

function free_mshr(): 0..MSHRS;
begin
  for m: MshrId do
    if s.mshr[m].st = MS_FREE then
      return m;
    endif;
  endfor;
  return MSHRS;
end;

function free_count(): 0..MSHRS;
var
  count: 0..MSHRS;
begin
  count := 0;
  for m: MshrId do
    if s.mshr[m].st = MS_FREE then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function unsent_count(): 0..MSHRS;
var
  count: 0..MSHRS;
begin
  count := 0;
  for m: MshrId do
    if s.mshr[m].st = MS_BUSY & !s.mshr[m].sent then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function any_waiting(): boolean;
begin
  for t: Thread do
    if s.op[t].kind != OP_NONE & s.op[t].st = OS_WAIT_MSHR then
      return true;
    endif;
  endfor;
  return false;
end;

-- PLRU skips locked and reserved ways and ways with an MSHR; an invalid way
-- is taken first
function victim(locked_now: array [Line] of boolean): 0..WAYS;
var
  found: 0..WAYS;
begin
  found := WAYS;
  for w: Way do
    if !s.way[w].reserved & s.way[w].young = 0 & found = WAYS then
      if s.way[w].st = L1_I then
        found := w;
      elsif !s.lock[s.way[w].tag] & !s.probe_lock[s.way[w].tag]
            & !(LOCK_SAME_CYCLE = 1 & locked_now[s.way[w].tag])
            & !mshr_holds(s.way[w].tag)
            & (s.way[w].st != L1_M | s.wb.st = WB_NONE) then
        found := w;
      endif;
    endif;
  endfor;
  return found;
end;

function l2_may_take(i: ReqIndex): boolean;
begin
  if i >= s.req_count then
    return false;
  endif;
  for j: ReqIndex do
    if j < i & s.req[j].line = s.req[i].line then
      return false;
    endif;
  endfor;
  if s.req[i].kind = REQ_PUTM then
    return !(s.putm_half & i = s.req_count - 1);
  endif;
  return s.busy[s.req[i].line] = BUSY_NONE;
end;

procedure clear_op(var o: Op);
begin
  o.kind := OP_NONE;
  undefine o.line;
  undefine o.value;
  undefine o.st;
  undefine o.snooped;
  undefine o.data;
  undefine o.passed;
end;

procedure clear_way(var c: CacheWay);
begin
  c.st := L1_I;
  c.prefetched := false;
  undefine c.tag;
  undefine c.data;
end;

procedure free_mshr_entry(var m: Mshr);
begin
  m.st := MS_FREE;
  undefine m.line;
  undefine m.kind;
  undefine m.way;
  undefine m.sent;
  undefine m.beat;
  undefine m.prefetch;
  undefine m.origin;
end;

procedure clear_wb(var e: WbEntry);
begin
  e.st := WB_NONE;
  undefine e.line;
  undefine e.data;
end;

procedure clear_load(var e: LoadEntry);
begin
  e.valid := false;
  undefine e.thread;
  undefine e.way;
  undefine e.replay;
  undefine e.data;
  undefine e.current;
end;

procedure clear_drain(var e: DrainEntry);
begin
  e.valid := false;
  undefine e.thread;
  undefine e.way;
  undefine e.data;
end;

procedure clear_fill(var e: FillEntry);
begin
  e.valid := false;
  undefine e.line;
  undefine e.way;
  undefine e.st;
  undefine e.data;
  undefine e.prefetch;
  undefine e.failed;
end;

procedure clear_miss(var e: MissEntry);
begin
  e.valid := false;
  undefine e.prefetch;
  undefine e.line;
  undefine e.thread;
  undefine e.mshr;
end;

procedure clear_probe_entry(var e: ProbeEntry);
begin
  e.valid := false;
  undefine e.line;
  undefine e.to_shared;
  undefine e.take_wb;
end;

-- Allocate MSHR m for line l in way w, evicting the line that holds w.
-- The evicted line is returned for its snoop event.
procedure allocate(var n: State; m: MshrId; l: Line;
                   kind: ReqKind; w: Way; var evicted: boolean;
                   var evict_line: Line);
begin
  evicted := false;
  if s.way[w].st != L1_I & s.way[w].tag != l then
    evicted := true;
    evict_line := s.way[w].tag;
    if s.way[w].st = L1_M then
      assert n.wb.st = WB_NONE "writeback buffer overrun";
      n.wb.st := WB_DATA;
      n.wb.line := s.way[w].tag;
      n.wb.data := s.way[w].data;
    endif;
  endif;
  -- an upgrade keeps its shared copy readable in the reserved way
  if s.way[w].st = L1_I | evicted then
    clear_way(n.way[w]);
  endif;
  n.way[w].reserved := true;
  n.mshr[m].st := MS_BUSY;
  n.mshr[m].line := l;
  n.mshr[m].kind := kind;
  n.mshr[m].way := w;
  n.mshr[m].sent := false;
  n.mshr[m].beat := 0;
  n.mshr[m].prefetch := false;
  n.mshr[m].origin := false;
end;

-- A load or LR that waits on an MSHR joins it and clears its prefetch mark
procedure join(var n: State; l: Line);
begin
  for m: MshrId do
    if s.mshr[m].st = MS_BUSY & s.mshr[m].line = l & n.mshr[m].st = MS_BUSY then
      n.mshr[m].prefetch := false;
    endif;
  endfor;
end;

-- LS1 allocates in this cycle unless the miss pipe or D1 takes the allocation
function ls1_allocates(locked_now: array [Line] of boolean): boolean;
var
  t: Thread;
  l: Line;
  w: 0..WAYS;
begin
  if !s.ls[1].valid | s.ls[1].replay then
    return false;
  endif;
  t := s.ls[1].thread;
  l := s.op[t].line;
  if !isundefined(s.ls[1].way) then
    w := s.ls[1].way;
    if s.way[w].st != L1_I & s.way[w].tag = l then
      return false;
    endif;
  endif;
  return !mshr_holds(l) & !fill_holds(l) & !wb_holds(l)
         & free_mshr() < MSHRS & !any_waiting() & victim(locked_now) < WAYS;
end;

-- INPUT CHOICES
-- Choice 0 is no input. Core choices run over thread, line and kind, and L2
-- choices over request slot and E or S, then over line and action.
function issue_kind_of(c: 0..ISSUE_CHOICES-1): OpKind;
var
  k: 0..ISSUE_KINDS-1;
begin
  if c = 0 then
    return OP_NONE;
  endif;
  k := (c - 1) % ISSUE_KINDS;
  switch k
  case 0: return OP_LOAD;
  case 1: return OP_LR;
  case 2: return OP_AMO;
  case 3: return OP_SC;
  else return OP_STORE;
  endswitch;
end;

function issue_thread_of(c: 0..ISSUE_CHOICES-1): Thread;
begin
  return c = 0 ? 0 : (c - 1) / (LINES * ISSUE_KINDS);
end;

function issue_line_of(c: 0..ISSUE_CHOICES-1): Line;
begin
  return c = 0 ? 0 : ((c - 1) / ISSUE_KINDS) % LINES;
end;

function issue_value_of(c: 0..ISSUE_CHOICES-1): Value;
begin
  return (c = 0 | (c - 1) % ISSUE_KINDS < 4) ? 0 : (c - 1) % ISSUE_KINDS - 4;
end;

function l2_action_of(c: 0..L2_CHOICES-1): 0..5;
var
  j: 0..L2_LINE_CHOICES-1;
begin
  if c = 0 then
    return 0;
  elsif c <= SERVE_CHOICES * REQ_CREDITS then
    return 1;
  endif;
  j := (c - 1 - SERVE_CHOICES * REQ_CREDITS) % L2_LINE_CHOICES;
  switch j
  case 0: return 2;
  case 1: return 3;
  case 2: return 5;
  else return 4;
  endswitch;
end;

function l2_line_of(c: 0..L2_CHOICES-1): Line;
begin
  return c <= SERVE_CHOICES * REQ_CREDITS ? 0
         : (c - 1 - SERVE_CHOICES * REQ_CREDITS) / L2_LINE_CHOICES;
end;

function l2_index_of(c: 0..L2_CHOICES-1): ReqIndex;
begin
  return (c = 0 | c > SERVE_CHOICES * REQ_CREDITS) ? 0
         : (c - 1) / SERVE_CHOICES;
end;

function l2_value_of(c: 0..L2_CHOICES-1): 0..VALUES+1;
var
  j: 0..L2_LINE_CHOICES-1;
begin
  if c = 0 then
    return 0;
  elsif c <= SERVE_CHOICES * REQ_CREDITS then
    return (c - 1) % SERVE_CHOICES;
  endif;
  j := (c - 1 - SERVE_CHOICES * REQ_CREDITS) % L2_LINE_CHOICES;
  return j < 3 ? 0 : j - 3;
end;

function issue_allowed(c: 0..ISSUE_CHOICES-1): boolean;
var
  t: Thread;
  k: OpKind;
begin
  if c = 0 then
    return true;
  endif;
  t := issue_thread_of(c);
  k := issue_kind_of(c);
  if !(s.op[t].kind = OP_NONE | s.op[t].st = OS_EXECUTED) then
    return false;
  endif;
  switch k
  case OP_LOAD: return uses(USE_LOAD, t);
  case OP_LR: return uses(USE_LR, t);
  case OP_STORE: return uses(USE_STORE, t);
  case OP_AMO: return uses(USE_AMO, t);
  case OP_SC: return uses(USE_SC, t);
  else return false;
  endswitch;
end;

function l2_allowed(c: 0..L2_CHOICES-1): boolean;
var
  l: Line;
  credit: boolean;
begin
  l := l2_line_of(c);
  credit := s.probe_count + (s.p1.valid ? 1 : 0) < PROBE_CREDITS;
  switch l2_action_of(c)
  case 0: return true;
  case 1: return l2_may_take(l2_index_of(c))
                 & (l2_value_of(c) = 0 | s.req[l2_index_of(c)].kind = REQ_GETS)
                 & (l2_value_of(c) != 2 | USE_GRANT_ERRORS = 1);
  case 2: return s.grant[l].valid & forall x: Line do
                                       !(x != l & s.grant[x].valid
                                         & s.grant[x].beat = 1) end;
  case 3: return s.put_ack[l];
  case 4: return USE_PROBES = 1 & s.busy[l] = BUSY_NONE
                 & (s.dir[l] = DIR_I | credit);
  case 5: return USE_PROBES = 1 & s.busy[l] = BUSY_NONE
                 & (s.dir[l] != DIR_O | credit);
  endswitch;
  return false;
end;

-- START
startstate "reset"
begin
  for w: Way do
    clear_way(s.way[w]);
    s.way[w].reserved := false;
    s.way[w].young := 0;
  endfor;
  for m: MshrId do
    free_mshr_entry(s.mshr[m]);
  endfor;
  for f: FillStage do
    clear_fill(s.fill[f]);
  endfor;
  clear_wb(s.wb);
  for l: Line do
    s.lock[l] := false;
    s.probe_lock[l] := false;
    s.grant_ack_due[l] := false;
    s.probe_ack[l].valid := false;
    undefine s.probe_ack[l].has_data;
    undefine s.probe_ack[l].data;
    s.grant_ack[l] := false;
    s.grant[l].valid := false;
    undefine s.grant[l].st;
    undefine s.grant[l].data;
    undefine s.grant[l].beat;
    undefine s.grant[l].failed;
    s.put_ack[l] := false;
    s.dir[l] := DIR_I;
    s.mem[l] := 0;
    s.busy[l] := BUSY_NONE;
    undefine s.pending_value[l];
    s.ghost[l] := 0;
  endfor;
  s.probe_wait := 0;
  clear_probe_entry(s.p1);
  for i: LoadStage do
    clear_load(s.ls[i]);
  endfor;
  for i: DrainStage do
    clear_drain(s.dp[i]);
  endfor;
  clear_miss(s.mp);
  for t: Thread do
    clear_op(s.op[t]);
    s.resv[t].valid := false;
    undefine s.resv[t].line;
    s.foreign_write[t] := false;
  endfor;
  s.drain_turn := 0;
  undefine s.req;
  s.req_count := 0;
  s.putm_half := false;
  undefine s.probe;
  s.probe_count := 0;
end;

-- CLOCK
-- One rule firing is one clock cycle. The core and the L2 between them give
-- at most one input per cycle, chosen freely. Every stage then computes the
-- next state from the current one.
ruleset input: 0..ISSUE_CHOICES+PF_CHOICES+L2_CHOICES-2 do

rule "cycle"
  (input < ISSUE_CHOICES -> issue_allowed(input))
  & ((input >= ISSUE_CHOICES & input < ISSUE_CHOICES + PF_CHOICES)
     -> USE_PREFETCH = 1)
  & (input >= ISSUE_CHOICES + PF_CHOICES
     -> l2_allowed(input - ISSUE_CHOICES - PF_CHOICES + 1))
==>
var
  issue: 0..ISSUE_CHOICES-1;
  l2: 0..L2_CHOICES-1;
  issue_thread: Thread;
  issue_kind: OpKind;
  issue_line: Line;
  issue_value: Value;
  l2_action: 0..5;
  l2_line: Line;
  l2_index: ReqIndex;
  l2_value: 0..VALUES+1;  -- S, E or error for a Grant, or the value written
  pf_offer: boolean;
  pf_line: Line;
  pf_allocated: boolean;
  fault: array [Line] of boolean;  -- waiting loads take an access fault
  locked_now: array [Line] of boolean;  -- locks taken in this cycle
  n: State;
  event: array [Line] of array [Thread] of boolean;  -- snoop events
  clear_resv: array [Line] of array [Thread] of boolean;
  late_wait: array [Thread] of boolean;              -- wait set in D1 or M1
  wake: array [Line] of boolean;
  way_written: array [Way] of boolean;
  port_taken: boolean;     -- third tag copy
  allocated: boolean;      -- one MSHR allocation per cycle
  tag_write: boolean;
  l: Line;
  t: Thread;
  w: 0..WAYS;
  m: 0..MSHRS;
  evicted: boolean;
  evict_line: Line;
  value: Value;
  found: boolean;
begin
  cover "AMO writes"
    USE_AMO = 0 | (s.dp[4].valid & s.op[s.dp[4].thread].kind = OP_AMO);
  cover "SC writes"
    USE_SC = 0 | (s.dp[4].valid & s.op[s.dp[4].thread].kind = OP_SC);
  cover "SC fails"
    USE_SC = 0
    | (s.dp[1].valid & s.op[s.dp[1].thread].kind = OP_SC
       & !s.resv[s.dp[1].thread].valid);
  -- reached in the configuration with one MSHR
  cover "writer waits while a load takes a freed MSHR"
    MSHRS > 1 | USE_LOAD = 0 | USE_STORE + USE_AMO + USE_SC = 0
    | exists t: Thread do
        is_writer(s.op[t].kind) & s.op[t].st = OS_WAIT_MSHR & s.op[t].passed > 0
      end;

  cover "probe waits on a drain or AMO lock"
    USE_PROBES = 0 | USE_STORE + USE_AMO + USE_SC = 0
    | (s.probe_count > 0 & s.lock[s.probe[0].line]);
  cover "probe waits on a sent PutM"
    USE_PROBES = 0 | USE_STORE + USE_AMO + USE_SC = 0
    | (s.probe_count > 0 & wb_holds(s.probe[0].line) & s.wb.st != WB_DATA);
  cover "probe takes an unsent PutM"
    USE_PROBES = 0 | USE_STORE + USE_AMO + USE_SC = 0
    | (s.p1.valid & s.p1.take_wb);
  cover "probe meets GetM from shared"
    USE_PROBES = 0 | USE_LOAD + USE_LR = 0 | USE_STORE + USE_AMO + USE_SC = 0
    | (s.probe_count > 0
       & exists x: Way do
           s.way[x].st = L1_S & s.way[x].tag = s.probe[0].line
           & s.way[x].reserved
         end);
  cover "load attaches to the fill pipeline"
    USE_LOAD = 0
    | exists t: Thread do
        s.op[t].kind = OP_LOAD & s.op[t].st = OS_WAIT_LINE
        & fill_holds(s.op[t].line) & !mshr_holds(s.op[t].line)
      end;
  cover "load waits on the writeback buffer"
    USE_LOAD = 0 | USE_STORE + USE_AMO + USE_SC = 0 | WB_CHECK = 0
    | exists t: Thread do
        s.op[t].kind = OP_LOAD & s.op[t].st = OS_WAIT_LINE
        & wb_holds(s.op[t].line)
      end;
  cover "snoop event replays a load in LS2 or LS3"
    USE_LOAD = 0 | (s.ls[3].valid & s.ls[3].replay);

  cover "probe meets a prefetch MSHR"
    USE_PREFETCH = 0 | USE_PROBES = 0
    | (s.p1.valid
       & exists x: MshrId do
           s.mshr[x].st = MS_BUSY & s.mshr[x].line = s.p1.line
           & s.mshr[x].prefetch
         end);
  cover "probe meets a prefetch MSHR that a load joined"
    USE_PREFETCH = 0 | USE_PROBES = 0 | USE_LOAD = 0
    | (s.p1.valid
       & exists x: MshrId do
           s.mshr[x].st = MS_BUSY & s.mshr[x].line = s.p1.line
           & s.mshr[x].origin & !s.mshr[x].prefetch
         end);
  cover "probe meets a prefetched line"
    USE_PREFETCH = 0 | USE_PROBES = 0
    | (s.p1.valid
       & exists x: Way do
           s.way[x].st != L1_I & s.way[x].tag = s.p1.line & s.way[x].prefetched
         end);
  cover "load joins a prefetch"
    USE_PREFETCH = 0 | USE_LOAD = 0
    | exists x: MshrId do
        s.mshr[x].st = MS_BUSY & s.mshr[x].origin & !s.mshr[x].prefetch
      end;
  cover "writer waits on a prefetch"
    USE_PREFETCH = 0 | USE_STORE + USE_AMO + USE_SC = 0
    | exists x: MshrId do
        s.mshr[x].st = MS_BUSY & s.mshr[x].prefetch
        & exists y: Thread do
            is_writer(s.op[y].kind) & s.op[y].line = s.mshr[x].line
            & s.op[y].st = OS_WAIT_LINE
          end
      end;
  cover "Grant error on a prefetch with no waiter"
    USE_PREFETCH = 0 | USE_GRANT_ERRORS = 0
    | (s.fill[3].valid & s.fill[3].failed & s.fill[3].prefetch
       & forall y: Thread do
           !(s.op[y].kind != OP_NONE & s.op[y].line = s.fill[3].line
             & s.op[y].st = OS_WAIT_LINE)
         end);
  cover "Grant error on a joined load"
    USE_GRANT_ERRORS = 0 | USE_LOAD = 0
    | (s.fill[3].valid & s.fill[3].failed
       & exists y: Thread do
           s.op[y].kind = OP_LOAD & s.op[y].line = s.fill[3].line
           & s.op[y].st = OS_WAIT_LINE
         end);

  issue := input < ISSUE_CHOICES ? input : 0;
  pf_offer := input >= ISSUE_CHOICES & input < ISSUE_CHOICES + PF_CHOICES;
  pf_line := pf_offer ? input - ISSUE_CHOICES : 0;
  l2 := input < ISSUE_CHOICES + PF_CHOICES ? 0
        : input - ISSUE_CHOICES - PF_CHOICES + 1;
  issue_kind := issue_kind_of(issue);
  issue_thread := issue_thread_of(issue);
  issue_line := issue_line_of(issue);
  issue_value := issue_value_of(issue);
  l2_action := l2_action_of(l2);
  l2_line := l2_line_of(l2);
  l2_index := l2_index_of(l2);
  l2_value := l2_value_of(l2);

  n := s;
  for x: Line do
    locked_now[x] := false;
    wake[x] := false;
    fault[x] := false;
    for y: Thread do
      event[x][y] := false;
      clear_resv[x][y] := false;
    endfor;
  endfor;
  for y: Thread do
    late_wait[y] := false;
  endfor;
  for x: Way do
    way_written[x] := false;
  endfor;
  port_taken := false;
  allocated := false;
  pf_allocated := false;
  tag_write := false;

  -- L2 TAKES ACKNOWLEDGEMENTS
  for x: Line do
    if s.grant_ack[x] then
      if s.busy[x] != BUSY_GRANTACK then
        error "GrantAck without Grant";
      endif;
      n.busy[x] := BUSY_NONE;
      n.grant_ack[x] := false;
    endif;
    if s.probe_ack[x].valid then
      if s.busy[x] != BUSY_PROBE_WRITE & s.busy[x] != BUSY_PROBE_READ then
        error "ProbeAck without probe";
      endif;
      if s.probe_ack[x].has_data then
        if s.dir[x] != DIR_O then
          error "ProbeAck with data from an L1 that does not own the line";
        endif;
        n.mem[x] := s.probe_ack[x].data;
      endif;
      if s.busy[x] = BUSY_PROBE_WRITE then
        n.mem[x] := s.pending_value[x];
        n.ghost[x] := s.pending_value[x];
        n.dir[x] := DIR_I;
        for y: Thread do
          if s.resv[y].valid & s.resv[y].line = x then
            n.foreign_write[y] := true;
          endif;
        endfor;
      else
        assert n.mem[x] = s.ghost[x] "other core reads a stale value";
        if s.dir[x] = DIR_O then
          n.dir[x] := DIR_S;
        endif;
      endif;
      n.busy[x] := BUSY_NONE;
      undefine n.pending_value[x];
      n.probe_ack[x].valid := false;
      undefine n.probe_ack[x].has_data;
      undefine n.probe_ack[x].data;
    endif;
  endfor;

  -- L2 ACTION AND L1 RESPONSE INPUTS
  switch l2_action
  case 1:
    l := s.req[l2_index].line;
    switch s.req[l2_index].kind
    case REQ_GETS, REQ_GETM:
      n.grant[l].valid := true;
      n.grant[l].beat := 0;
      n.grant[l].failed := l2_value = 2;
      if l2_value = 2 then
        -- the directory keeps its entry
        undefine n.grant[l].data;
        undefine n.grant[l].st;
      else
        n.grant[l].data := s.mem[l];
        if s.req[l2_index].kind = REQ_GETM | l2_value = 1 then
          n.grant[l].st := L1_E;
          n.dir[l] := DIR_O;
        else
          n.grant[l].st := L1_S;
          n.dir[l] := DIR_S;
        endif;
      endif;
      n.busy[l] := BUSY_GRANTACK;
    case REQ_PUTM:
      if s.dir[l] != DIR_O then
        error "PutM from an L1 that does not own the line";
      endif;
      n.mem[l] := s.req[l2_index].data;
      n.dir[l] := DIR_I;
      n.put_ack[l] := true;
    endswitch;
    for j: ReqIndex do
      if j >= l2_index & j < REQ_CREDITS - 1 then
        n.req[j] := s.req[j + 1];
      endif;
    endfor;
    undefine n.req[REQ_CREDITS - 1];
    n.req_count := s.req_count - 1;

  case 2:
    l := l2_line;
    m := MSHRS;
    for x: MshrId do
      if s.mshr[x].st = MS_BUSY & s.mshr[x].line = l & s.mshr[x].sent then
        m := x;
      endif;
    endfor;
    if m = MSHRS then
      error "Grant without outstanding request";
    endif;
    if s.grant[l].beat = 0 then
      n.grant[l].beat := 1;
      n.mshr[m].beat := 1;
    else
      -- last beat: the MSHR is free from the next cycle
      n.fill[1].valid := true;
      n.fill[1].line := l;
      n.fill[1].way := s.mshr[m].way;
      n.fill[1].prefetch := s.mshr[m].prefetch;
      n.fill[1].failed := s.grant[l].failed;
      if s.grant[l].failed then
        undefine n.fill[1].st;
        undefine n.fill[1].data;
      else
        n.fill[1].st := s.grant[l].st;
        n.fill[1].data := s.grant[l].data;
      endif;
      free_mshr_entry(n.mshr[m]);
      n.grant[l].valid := false;
      undefine n.grant[l].st;
      undefine n.grant[l].data;
      undefine n.grant[l].beat;
      undefine n.grant[l].failed;
      if GRANTACK_AFTER_TAG = 0 then
        n.grant_ack_due[l] := true;
      endif;
    endif;

  case 3:
    l := l2_line;
    if !(s.wb.st = WB_ADDR & s.wb.line = l) then
      error "PutAck without a sent PutM";
    endif;
    clear_wb(n.wb);
    n.put_ack[l] := false;
    wake[l] := true;

  case 4:
    l := l2_line;
    if s.dir[l] = DIR_I then
      n.mem[l] := l2_value;
      n.ghost[l] := l2_value;
      for y: Thread do
        if s.resv[y].valid & s.resv[y].line = l then
          n.foreign_write[y] := true;
        endif;
      endfor;
    elsif s.probe_count + (s.p1.valid ? 1 : 0) < PROBE_CREDITS then
      n.probe[s.probe_count].line := l;
      n.probe[s.probe_count].to_shared := false;
      n.probe_count := s.probe_count + 1;
      n.busy[l] := BUSY_PROBE_WRITE;
      n.pending_value[l] := l2_value;
    endif;

  case 5:
    l := l2_line;
    if s.dir[l] != DIR_O then
      assert s.mem[l] = s.ghost[l] "other core reads a stale value";
    elsif s.probe_count + (s.p1.valid ? 1 : 0) < PROBE_CREDITS then
      n.probe[s.probe_count].line := l;
      n.probe[s.probe_count].to_shared := true;
      n.probe_count := s.probe_count + 1;
      n.busy[l] := BUSY_PROBE_READ;
    endif;
  else
  endswitch;

  -- FILL PIPELINE
  for x: Way do
    if s.way[x].young > 0 then
      n.way[x].young := s.way[x].young - 1;
    endif;
  endfor;
  if s.fill[3].valid then
    l := s.fill[3].line;
    w := s.fill[3].way;
    assert s.way[w].reserved "fill into a way that is not reserved";
    n.way[w].reserved := false;
    if s.fill[3].failed then
      -- install nothing; a GetS never upgrades a shared copy
      assert s.way[w].st = L1_I "error Grant over a valid way";
    else
      n.way[w].st := s.fill[3].st;
      n.way[w].tag := l;
      n.way[w].data := s.fill[3].data;
      n.way[w].prefetched := s.fill[3].prefetch;
      n.way[w].young := FILL_GUARD;
    endif;
    way_written[w] := true;
    wake[l] := PF_FILL_WAKES = 1 | !s.fill[3].prefetch;
    fault[l] := wake[l] & s.fill[3].failed;
    if GRANTACK_AFTER_TAG = 1 then
      n.grant_ack_due[l] := true;
    endif;
    tag_write := true;
    port_taken := true;
  endif;
  n.fill[3] := s.fill[2];
  n.fill[2] := s.fill[1];
  if l2_action != 2 | s.grant[l2_line].beat = 0 then
    clear_fill(n.fill[1]);
  endif;

  -- GRANTACK
  for x: Line do
    if s.grant_ack_due[x] then
      assert !s.grant_ack[x] "acknowledgement class overflow";
      n.grant_ack[x] := true;
      n.grant_ack_due[x] := false;
    endif;
  endfor;

  -- PROBE PIPE P1
  if s.p1.valid then
    l := s.p1.line;
    w := way_of(l);
    if s.p1.take_wb then
      assert s.wb.st = WB_DATA & s.wb.line = l "probe lost its writeback entry";
      n.probe_ack[l].valid := true;
      n.probe_ack[l].has_data := true;
      n.probe_ack[l].data := s.wb.data;
      clear_wb(n.wb);
      wake[l] := WB_FREE_WAKES = 1;
    else
      n.probe_ack[l].valid := true;
      n.probe_ack[l].has_data := false;
      if w < WAYS then
        assert !way_written[w] "two writes to one way in a cycle";
        way_written[w] := true;
        if s.way[w].st = L1_M then
          n.probe_ack[l].has_data := true;
          n.probe_ack[l].data := s.way[w].data;
        endif;
        if s.p1.to_shared then
          if s.way[w].st = L1_S then
            error "probe to shared on a shared line";
          endif;
          n.way[w].st := L1_S;
        else
          clear_way(n.way[w]);
        endif;
        for y: Thread do
          event[l][y] := true;
          clear_resv[l][y] := true;
        endfor;
      endif;
    endif;
    if s.grant_ack_due[l] | s.grant_ack[l] then
      error "probe between Grant and GrantAck";
    endif;
    n.probe_lock[l] := false;
    clear_probe_entry(n.p1);
  endif;

  -- PROBE PIPE P0
  if s.probe_count > 0 & !port_taken then
    l := s.probe[0].line;
    if s.lock[l] then
      if s.probe_wait <= LOCK_WAIT_LIMIT then
        n.probe_wait := s.probe_wait + 1;
      endif;
    elsif s.wb.st != WB_NONE & s.wb.line = l & s.wb.st != WB_DATA then
      -- PutM under way: wait for PutAck
      n.probe_wait := 0;
    else
      port_taken := true;
      n.probe_wait := 0;
      n.p1.valid := true;
      n.p1.line := l;
      n.p1.to_shared := s.probe[0].to_shared;
      n.p1.take_wb := s.wb.st = WB_DATA & s.wb.line = l;
      if PROBE_LOCKS = 1 then
        n.probe_lock[l] := true;
        locked_now[l] := true;
      endif;
      for j: ProbeIndex do
        if j < PROBE_CREDITS - 1 then
          n.probe[j] := n.probe[j + 1];
        endif;
      endfor;
      undefine n.probe[PROBE_CREDITS - 1];
      n.probe_count := n.probe_count - 1;
    endif;
  endif;

  -- DRAIN WRITE STAGE
  if s.dp[4].valid then
    t := s.dp[4].thread;
    l := s.op[t].line;
    w := s.dp[4].way;
    if !(unique(s.way[w].st) & s.way[w].tag = l) then
      error "write to a line not held unique";
    endif;
    assert !way_written[w] "two writes to one way in a cycle";
    way_written[w] := true;
    switch s.op[t].kind
    case OP_AMO:
      assert s.ghost[l] = s.dp[4].data "AMO is not atomic";
      value := (s.dp[4].data + 1) % VALUES;
    case OP_SC:
      assert !s.foreign_write[t] "SC succeeds after another agent wrote the line";
      value := s.op[t].value;
    else
      value := s.op[t].value;
    endswitch;
    n.way[w].data := value;
    n.way[w].st := L1_M;
    n.ghost[l] := value;
    for y: Thread do
      if y != t then
        event[l][y] := true;
        clear_resv[l][y] := true;
        if s.resv[y].valid & s.resv[y].line = l then
          n.foreign_write[y] := true;
        endif;
      endif;
    endfor;
    n.lock[l] := false;
    locked_now[l] := true;
    clear_op(n.op[t]);
  endif;
  n.dp[4] := s.dp[3];
  n.dp[3] := s.dp[2];
  if s.dp[2].valid & s.op[s.dp[2].thread].kind = OP_AMO then
    w := s.dp[2].way;
    assert s.way[w].tag = s.op[s.dp[2].thread].line "AMO reads another line";
    n.dp[3].data := s.way[w].data;
  endif;
  clear_drain(n.dp[2]);

  -- DRAIN D1
  if s.dp[1].valid then
    t := s.dp[1].thread;
    l := s.op[t].line;
    w := way_of(l);
    if port_taken then
      n.op[t].st := OS_DRAIN;
    elsif s.op[t].kind = OP_SC & !(s.resv[t].valid & s.resv[t].line = l) then
      -- SC fails without a reservation
      port_taken := true;
      clear_op(n.op[t]);
    elsif s.lock[l] | s.probe_lock[l] then
      port_taken := true;
      n.op[t].st := OS_DRAIN;
    elsif w < WAYS & unique(s.way[w].st) then
      port_taken := true;
      n.lock[l] := true;
      locked_now[l] := true;
      n.dp[2].valid := true;
      n.dp[2].thread := t;
      n.dp[2].way := w;
      undefine n.dp[2].data;
    else
      port_taken := true;
      m := free_mshr();
      if mshr_holds(l) | (FILL_CAM = 1 & fill_holds(l))
         | (WB_CHECK = 1 & wb_holds(l)) then
        n.op[t].st := OS_WAIT_LINE;
        late_wait[t] := true;
      elsif m < MSHRS & !allocated & !any_waiting()
            & !(n.mp.valid & !(PF_ENTRY_YIELDS = 1 & n.mp.prefetch)) then
        if w = WAYS then
          w := victim(locked_now);
        endif;
        if w = WAYS then
          n.op[t].st := OS_WAIT_MSHR;
          n.op[t].passed := 0;
        else
          allocate(n, m, l, REQ_GETM, w, evicted, evict_line);
          assert !way_written[w] "two writes to one way in a cycle";
          way_written[w] := true;
          if evicted then
            for y: Thread do
              event[evict_line][y] := true;
              clear_resv[evict_line][y] := EVICT_CLEARS_RESV = 1;
            endfor;
          endif;
          allocated := true;
          n.op[t].st := OS_WAIT_LINE;
        endif;
      else
        if m < MSHRS & !allocated & !any_waiting()
           & n.mp.valid & n.mp.prefetch then
          error "a prefetch holds a demand miss behind it";
        endif;
        n.op[t].st := OS_WAIT_MSHR;
        n.op[t].passed := 0;
      endif;
    endif;
  endif;
  clear_drain(n.dp[1]);

  -- DRAIN D0
  found := false;
  for k: Thread do
    t := (s.drain_turn + k) % THREADS;
    if !found & s.op[t].kind != OP_NONE & s.op[t].st = OS_DRAIN then
      found := true;
      n.dp[1].valid := true;
      n.dp[1].thread := t;
      n.op[t].st := OS_DRAIN_PIPE;
      n.drain_turn := (t + 1) % THREADS;
    endif;
  endfor;

  -- MISS PIPE M1
  if s.mp.valid & !s.mp.prefetch & !port_taken & !allocated
     & !(MISS_PROBE_LOCK = 1 & s.probe_lock[s.op[s.mp.thread].line]) then
    port_taken := true;
    t := s.mp.thread;
    l := s.op[t].line;
    m := s.mp.mshr;
    w := way_of(l);
    if mshr_holds(l) | (FILL_CAM = 1 & fill_holds(l))
       | (WB_CHECK = 1 & wb_holds(l)) then
      n.op[t].st := OS_WAIT_LINE;
      late_wait[t] := true;
      if !is_writer(s.op[t].kind) then
        join(n, l);
      endif;
    elsif w < WAYS & (!is_writer(s.op[t].kind) | unique(s.way[w].st)) then
      n.op[t].st := is_writer(s.op[t].kind) ? OS_DRAIN : OS_ISSUE;
    else
      if w = WAYS then
        w := victim(locked_now);
      endif;
      if w = WAYS then
        n.op[t].st := OS_WAIT_MSHR;
      else
        allocate(n, m, l, is_writer(s.op[t].kind) ? REQ_GETM : REQ_GETS,
                 w, evicted, evict_line);
        assert !way_written[w] "two writes to one way in a cycle";
        way_written[w] := true;
        if evicted then
          for y: Thread do
            event[evict_line][y] := true;
            clear_resv[evict_line][y] := EVICT_CLEARS_RESV = 1;
          endfor;
        endif;
        allocated := true;
        n.op[t].st := OS_WAIT_LINE;
        if !is_writer(s.op[t].kind) then
          for y: Thread do
            if is_writer(s.op[y].kind) & s.op[y].st = OS_WAIT_MSHR
               & s.op[y].passed <= FAIR_LOAD_GRANTS then
              n.op[y].passed := s.op[y].passed + 1;
            endif;
          endfor;
        endif;
      endif;
    endif;
    if !allocated then
      free_mshr_entry(n.mshr[m]);
    endif;
    clear_miss(n.mp);
  endif;

  -- MISS PIPE M1, PREFETCH
  -- A prefetch reads the tag copy after every other reader and never waits.
  -- One writeback entry stands for the two that a prefetch leaves free.
  if s.mp.valid & s.mp.prefetch then
    l := s.mp.line;
    if !(port_taken | allocated) then
      port_taken := true;
      w := victim(locked_now);
      -- every branch but the last drops the prefetch
      if PF_DROP_PRESENT = 1
         & (way_of(l) < WAYS | mshr_holds(l) | fill_holds(l) | wb_holds(l)) then
      elsif w = WAYS then
      elsif s.way[w].st = L1_M then
      elsif free_count() <= PF_RESERVE then
      elsif PF_DROP_WAITING = 1 & any_waiting() then
      elsif s.wb.st != WB_NONE then
      elsif REQ_CREDITS - s.req_count
            - (PF_COUNT_UNSENT = 1 ? unsent_count() : 0) < 2 then
      elsif PF_YIELDS_LS1 = 1 & ls1_allocates(locked_now) then
      else
        m := free_mshr();
        allocate(n, m, l, REQ_GETS, w, evicted, evict_line);
        n.mshr[m].prefetch := true;
        n.mshr[m].origin := true;
        assert !way_written[w] "two writes to one way in a cycle";
        way_written[w] := true;
        if evicted then
          for y: Thread do
            event[evict_line][y] := true;
            clear_resv[evict_line][y] := EVICT_CLEARS_RESV = 1;
          endfor;
        endif;
        allocated := true;
        pf_allocated := true;
      endif;
    endif;
    clear_miss(n.mp);
  endif;

  -- MISS PIPE M0
  -- A freed MSHR goes to a waiting op through the miss pipe. A writer that
  -- has seen FAIR_LOAD_GRANTS loads served before it goes first.
  m := MSHRS;
  for x: MshrId do
    if m = MSHRS & s.mshr[x].st = MS_FREE & n.mshr[x].st = MS_FREE then
      m := x;
    endif;
  endfor;
  if m = MSHRS & pf_allocated & any_waiting() then
    error "a prefetch takes the MSHR of a waiting op";
  endif;
  if m < MSHRS & !n.mp.valid & any_waiting() then
    found := false;
    if FAIR_WRITERS = 1 then
      for y: Thread do
        if !found & is_writer(s.op[y].kind) & s.op[y].st = OS_WAIT_MSHR
           & s.op[y].passed >= FAIR_LOAD_GRANTS then
          found := true;
          t := y;
        endif;
      endfor;
    endif;
    for y: Thread do
      if !found & s.op[y].kind != OP_NONE & !is_writer(s.op[y].kind)
         & s.op[y].st = OS_WAIT_MSHR then
        found := true;
        t := y;
      endif;
    endfor;
    for y: Thread do
      if !found & is_writer(s.op[y].kind) & s.op[y].st = OS_WAIT_MSHR then
        found := true;
        t := y;
      endif;
    endfor;
    n.mshr[m].st := MS_CLAIMED;
    n.mp.valid := true;
    n.mp.prefetch := false;
    n.mp.thread := t;
    n.mp.mshr := m;
    n.op[t].st := OS_MISS_PIPE;
  elsif pf_offer & !n.mp.valid then
    n.mp.valid := true;
    n.mp.prefetch := true;
    n.mp.line := pf_line;
  endif;

  -- LOAD PIPE LS3
  if s.ls[3].valid then
    t := s.ls[3].thread;
    if s.ls[3].replay then
      n.op[t].st := OS_ISSUE;
    else
      assert s.ls[3].current "load returns a stale value";
      n.op[t].st := OS_EXECUTED;
      n.op[t].snooped := false;
      n.op[t].data := s.ls[3].data;
      if s.op[t].kind = OP_LR then
        n.resv[t].valid := true;
        n.resv[t].line := s.op[t].line;
        n.foreign_write[t] := false;
      endif;
    endif;
  endif;

  -- LOAD PIPE LS2
  n.ls[3] := s.ls[2];
  if s.ls[2].valid then
    w := s.ls[2].way;
    l := s.op[s.ls[2].thread].line;
    if s.way[w].st = L1_I then
      -- evicted since LS1: the bank returns a stale line
      undefine n.ls[3].data;
      n.ls[3].current := false;
    else
      n.ls[3].data := s.way[w].data;
      n.ls[3].current := s.way[w].tag = l & s.way[w].data = s.ghost[l];
    endif;
  endif;

  -- LOAD PIPE LS1
  clear_load(n.ls[2]);
  if s.ls[1].valid then
    t := s.ls[1].thread;
    l := s.op[t].line;
    w := WAYS;
    if !isundefined(s.ls[1].way) then
      w := s.ls[1].way;
      if s.way[w].st = L1_I | s.way[w].tag != l then
        w := WAYS;
      endif;
    endif;
    m := free_mshr();
    if s.ls[1].replay then
      n.op[t].st := OS_ISSUE;
    elsif w < WAYS then
      n.ls[2] := s.ls[1];
      n.ls[2].way := w;
      n.way[w].prefetched := false;
    elsif mshr_holds(l) | (FILL_CAM = 1 & fill_holds(l))
          | (WB_CHECK = 1 & wb_holds(l)) then
      n.op[t].st := OS_WAIT_LINE;
      join(n, l);
    elsif allocated
          | (n.mp.valid & !(PF_ENTRY_YIELDS = 1 & n.mp.prefetch)) then
      -- the miss pipe or a drain took the allocation: resource replay
      if (pf_allocated | (!allocated & n.mp.prefetch))
         & m < MSHRS & !any_waiting() & victim(locked_now) < WAYS then
        error "a prefetch holds a demand miss behind it";
      endif;
      n.op[t].st := OS_ISSUE;
    elsif m < MSHRS & !any_waiting() & victim(locked_now) < WAYS then
      w := victim(locked_now);
      allocate(n, m, l, REQ_GETS, w, evicted, evict_line);
      assert !way_written[w] "two writes to one way in a cycle";
      way_written[w] := true;
      if evicted then
        for y: Thread do
          event[evict_line][y] := true;
          clear_resv[evict_line][y] := EVICT_CLEARS_RESV = 1;
        endfor;
      endif;
      allocated := true;
      n.op[t].st := OS_WAIT_LINE;
    else
      n.op[t].st := OS_WAIT_MSHR;
    endif;
  endif;

  -- LOAD PIPE LS0
  -- Issue ready is low in a tag write cycle. The picker serves thread 0
  -- first, which is allowed because the model checks reachability only.
  clear_load(n.ls[1]);
  if !tag_write then
    found := false;
    for y: Thread do
      if !found & s.op[y].kind != OP_NONE & s.op[y].st = OS_ISSUE then
        found := true;
        n.op[y].st := OS_PIPE;
        n.ls[1].valid := true;
        n.ls[1].thread := y;
        n.ls[1].replay := false;
        w := way_of(s.op[y].line);
        if w < WAYS then
          n.ls[1].way := w;
        endif;
      endif;
    endfor;
  endif;

  -- REQUEST CHANNEL
  -- One beat a cycle. The second PutM beat follows the first, and a GetS or
  -- GetM goes ahead of a PutM that has not started.
  if s.putm_half then
    assert s.wb.st = WB_HALF "PutM beat without entry";
    n.putm_half := false;
    n.wb.st := WB_ADDR;
    undefine n.wb.data;
  else
    found := false;
    for x: MshrId do
      if !found & s.mshr[x].st = MS_BUSY & !s.mshr[x].sent
         & s.req_count < REQ_CREDITS then
        found := true;
        n.req[n.req_count].kind := s.mshr[x].kind;
        n.req[n.req_count].line := s.mshr[x].line;
        n.req[n.req_count].prefetch := s.mshr[x].origin;
        n.req_count := n.req_count + 1;
        n.mshr[x].sent := true;
      endif;
    endfor;
    -- a prefetch leaves a credit for the next demand request
    if exists x: MshrId do
         s.mshr[x].st = MS_BUSY & !s.mshr[x].sent & !s.mshr[x].origin
       end
       & s.req_count = REQ_CREDITS
       & (exists j: ReqIndex do
            j < s.req_count & s.req[j].kind = REQ_GETS & s.req[j].prefetch
          end)
       & !(exists j: ReqIndex do
             j < s.req_count & s.req[j].kind != REQ_PUTM & !s.req[j].prefetch
           end) then
      error "a prefetch GetS holds the credit of a demand request";
    endif;
    if !found & s.wb.st = WB_DATA & n.wb.st = WB_DATA
       & s.req_count < REQ_CREDITS & !n.probe_lock[s.wb.line] then
      -- the probe lock holds off the first beat; the L2 takes the PutM only
      -- after the second
      n.req_count := n.req_count + 1;
      n.req[n.req_count - 1].kind := REQ_PUTM;
      n.req[n.req_count - 1].line := s.wb.line;
      n.req[n.req_count - 1].data := s.wb.data;
      n.req[n.req_count - 1].prefetch := false;
      n.putm_half := true;
      n.wb.st := WB_HALF;
    endif;
  endif;

  -- CORE INPUT
  if issue_kind != OP_NONE then
    t := issue_thread;
    n.op[t].kind := issue_kind;
    n.op[t].line := issue_line;
    n.op[t].snooped := false;
    undefine n.op[t].data;
    undefine n.op[t].passed;
    if is_writer(issue_kind) then
      n.op[t].st := OS_DRAIN;
      if issue_kind = OP_STORE | issue_kind = OP_SC then
        n.op[t].value := issue_value;
      else
        undefine n.op[t].value;
      endif;
    else
      n.op[t].st := OS_ISSUE;
      undefine n.op[t].value;
    endif;
  endif;

  -- SNOOP AND WAKE EVENTS
  for x: Line do
    for y: Thread do
      if event[x][y] then
        if n.op[y].kind != OP_NONE & n.op[y].line = x
           & n.op[y].st = OS_EXECUTED then
          n.op[y].snooped := true;
        endif;

        if SNOOP_PIPE = 1 then
          for i: LoadStage do
            if i >= 2 & n.ls[i].valid & n.ls[i].thread = y
               & n.op[y].line = x then
              n.ls[i].replay := true;
            endif;
          endfor;
        endif;
        cover "eviction clears a reservation"
          USE_LR = 0 | (n.resv[y].valid & n.resv[y].line = x
                        & clear_resv[x][y] & !s.p1.valid);
        if n.resv[y].valid & n.resv[y].line = x & clear_resv[x][y] then
          n.resv[y].valid := false;
          undefine n.resv[y].line;
        endif;
      endif;
    endfor;
    if wake[x] then
      for y: Thread do
        if n.op[y].kind != OP_NONE & n.op[y].line = x
           & n.op[y].st = OS_WAIT_LINE & (WAKE_BYPASS = 1 | !late_wait[y]) then
          if fault[x] & !is_writer(n.op[y].kind) then
            -- access fault: the load leaves without data
            clear_op(n.op[y]);
          else
            n.op[y].st := is_writer(n.op[y].kind) ? OS_DRAIN : OS_ISSUE;
          endif;
        endif;
      endfor;
    endif;
  endfor;

  s := n;
end;

end;

-- PROPERTIES
invariant "L1 copy holds the last write"
  forall w: Way do
    s.way[w].st != L1_I -> s.way[w].data = s.ghost[s.way[w].tag]
  end;

invariant "single writer"
  forall w: Way do
    unique(s.way[w].st) -> s.dir[s.way[w].tag] = DIR_O
  end;

invariant "line held once"
  forall l: Line do
    (forall v: Way do forall u: Way do
       (u != v & s.way[u].st != L1_I & s.way[v].st != L1_I)
         -> (s.way[u].tag != l | s.way[v].tag != l)
     end end)
    & (forall u: MshrId do forall v: MshrId do
         (u != v & s.mshr[u].st = MS_BUSY & s.mshr[v].st = MS_BUSY)
           -> (s.mshr[u].line != l | s.mshr[v].line != l)
       end end)
    & !(mshr_holds(l) & fill_holds(l))
  end;

invariant "writeback entry excludes the line"
  WB_CHECK = 0
  | forall l: Line do
      wb_holds(l) -> (way_of(l) = WAYS & !mshr_holds(l)
                         & !fill_holds(l))
    end;

-- a lost wake leaves an op waiting on a line that has nothing in flight
invariant "every wait has a wake in flight"
  forall t: Thread do
    (s.op[t].kind != OP_NONE & s.op[t].st = OS_WAIT_LINE)
      -> (mshr_holds(s.op[t].line) | fill_holds(s.op[t].line)
          | wb_holds(s.op[t].line))
  end;

-- an executed load that no snoop event has hit must still see its value
invariant "executed load is covered"
  forall t: Thread do
    (s.op[t].kind != OP_NONE & s.op[t].st = OS_EXECUTED & !s.op[t].snooped)
      -> (way_of(s.op[t].line) < WAYS
          & s.ghost[s.op[t].line] = s.op[t].data)
  end;

invariant "reservation implies no foreign write"
  forall t: Thread do
    s.resv[t].valid -> !s.foreign_write[t]
  end;

invariant "probe waits on a lock for a bounded time"
  s.probe_wait <= LOCK_WAIT_LIMIT;

invariant "writer waits for a bounded number of load grants"
  forall t: Thread do
    (s.op[t].kind != OP_NONE & is_writer(s.op[t].kind)
     & s.op[t].st = OS_WAIT_MSHR) -> s.op[t].passed <= FAIR_LOAD_GRANTS
  end;

-- one property for all of them keeps the liveness pass short
liveness "every operation, probe and writeback completes"
  (forall t: Thread do
     s.op[t].kind = OP_NONE | s.op[t].st = OS_EXECUTED
   end)
  & s.probe_count = 0 & !s.p1.valid & s.wb.st = WB_NONE;
