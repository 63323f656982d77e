-- CONFIGURATION
-- The make target runs several configurations and rule switches by editing
-- the constants below. The values given here are the specified design.
const
  THREADS: 2;
  LINES: 2;                -- one tag bit, so a flipped tag names the other line
  WAYS: 2;                 -- one set
  HALVES: 2;               -- 32-bit halves of a line
  MSHRS: 2;
  REQ_CREDITS: 1;
  FILL_GUARD: 2;           -- cycles a filled way is kept from victim choice
  MAINT_ENTRIES: 2;
  REPAIR_ENTRIES: 2;
  MAINT_AGE: 2;            -- cycles after which maintenance goes ahead of drains
  RETIRE_LIMIT: WAYS - 1;  -- retired ways a set may have

  -- fault budget
  TAG_FLIPS: 2;            -- transient tag bit flips
  DATA_FLIPS: 2;           -- transient data bit flips
  STUCK_BITS: 1;           -- stuck tag or data bits, flipped again after every write

  -- inputs
  USE_STORE: 3;            -- threads that store (bit t for thread t)
  USE_LOAD: 1;
  LOAD_COPIES: 2;          -- load tag copies that loads read
  USE_PROBES: 1;
  USE_STUCK_TAG: 1;
  USE_STUCK_DATA: 1;

  -- rule switches
  RECOVERY_READS_HALF: 1;  -- a recovery acts only if the half still reads uncorrectable
  DRAIN_RECOVERS_CLEAN: 1; -- a merge into a bad half of a clean line recovers and restarts
  POISON_FAULTS_ANY: 1;    -- a load of a poisoned half faults whatever the line state
  RETIRE_SKIPS_PARITY: 1;  -- a retirement takes its repaired tag, not the third copy
  MAINT_OWN_WAY: 1;        -- a maintenance group waits only on its own way's parity
  REPAIR_ALL_COPIES: 1;    -- a repair reads all three copies
  LOAD_PARITY_REPLAY: 1;   -- a load replays on bad parity in any valid way of its copy
  VICTIM_SKIPS_REPAIR: 1;  -- and a way being retired
  RETIRE_WAITS_RESERVED: 1; -- a retirement waits while an MSHR reserves its way
  REPAIR_SKIPS_RETIRING: 1; -- no repair is queued for a way being retired

type
  Thread: 0..THREADS-1;
  Line: 0..LINES-1;
  Way: 0..WAYS-1;
  Half: 0..HALVES-1;
  Copy: 0..2;              -- load copy 0, load copy 1, third copy
  Bit: 0..1;               -- tag bit or parity bit
  Value: 0..1;
  MshrId: 0..MSHRS-1;
  ReqIndex: 0..REQ_CREDITS-1;
  MaintIndex: 0..MAINT_ENTRIES-1;
  RepairIndex: 0..REPAIR_ENTRIES-1;
  DrainStage: 1..4;        -- D1, D2, D3, write

  L1State: enum {L1_I, L1_S, L1_E, L1_M};
  Code: enum {
    CODE_CLEAN,
    CODE_SINGLE,           -- one flipped bit, corrected by every reader
    CODE_DOUBLE,           -- uncorrectable
    CODE_POISON,           -- syndrome 1111111
    CODE_POISON_FLIP       -- poisoned with one more flip, reads uncorrectable
  };
  MaintKind: enum {MK_SCRUB, MK_RECOVER, MK_RETIRE};
  GroupKind: enum {GK_STORE, GK_MAINT};
  ReqKind: enum {REQ_GETM, REQ_PUTM};
  WbState: enum {WB_NONE, WB_DATA, WB_SENT};
  DirState: enum {DIR_I, DIR_S, DIR_O};
  OpState: enum {OS_DRAIN, OS_DRAIN_PIPE, OS_WAIT_LINE};
  LoadState: enum {LD_NONE, LD_LOOKUP, LD_WAIT};

  TagWord: record
    tag: Line;
    parity: Bit;           -- even parity over one tag bit is the bit itself
  end;

  DataHalf: record
    code: Code;
    value: Value;          -- undefined while uncorrectable or poisoned
  end;

  CacheWay: record
    st: L1State;
    line: Line;            -- the line the way really holds
    copy: array [Copy] of TagWord;
    half: array [Half] of DataHalf;
    reserved: boolean;
    young: 0..FILL_GUARD;
    disabled: boolean;
    history: boolean;      -- in the error history
    stuck_tag: 0..6;       -- 0 none, else 1 + 2 * copy + bit
    stuck_data: array [Half] of boolean;
  end;

  Mshr: record
    valid: boolean;
    line: Line;
    way: Way;
    sent: boolean;
  end;

  FillEntry: record
    valid: boolean;
    line: Line;
    way: Way;
    failed: boolean;
  end;

  LineData: record
    value: array [Half] of Value;
    poison: array [Half] of boolean;
  end;

  WbEntry: record
    st: WbState;
    line: Line;            -- the address it leaves with
    data: LineData;
  end;

  Store: record
    valid: boolean;
    line: Line;
    half: Half;
    whole: boolean;        -- covers the whole half, so no merge read
  end;

  MaintEntry: record
    valid: boolean;
    kind: MaintKind;
    way: Way;
    half: Half;
    tag: Line;             -- repaired tag of a retirement
  end;

  RepairWrite: record
    valid: boolean;
    way: Way;
    tag: Line;
  end;

  Group: record
    valid: boolean;
    kind: GroupKind;
    thread: Thread;
    maint: MaintEntry;
    way: Way;
    line: Line;            -- locked line
    st: L1State;           -- state read under the lock
    read: DataHalf;        -- half read in D2
    evict: LineData;       -- whole line read for a retirement
  end;

  Load: record
    st: LoadState;
    line: Line;
    copy: Copy;
    half: Half;
  end;

  Request: record
    kind: ReqKind;
    line: Line;
    data: LineData;
  end;

  Probe: record
    valid: boolean;
    line: Line;
    to_shared: boolean;
    value: Value;          -- other core's write after a probe to I
    half: Half;
  end;

  State: record
    -- L1D
    way: array [Way] of CacheWay;
    mshr: array [MshrId] of Mshr;
    fill: FillEntry;
    wb: WbEntry;
    lock: array [Line] of boolean;
    dp: array [DrainStage] of Group;
    op: array [Thread] of Store;
    op_st: array [Thread] of OpState;
    drain_turn: Thread;
    maint: array [MaintIndex] of MaintEntry;
    maint_age: 0..MAINT_AGE;
    repair: array [RepairIndex] of boolean;  -- way queued for repair, in order below
    repair_way: array [RepairIndex] of Way;
    repair_write: RepairWrite;
    load: Load;
    fatal: boolean;
    retired: 0..WAYS;

    -- channels and the L2
    req: array [ReqIndex] of Request;
    req_count: 0..REQ_CREDITS;
    probe: Probe;
    put_ack: boolean;
    dir: array [Line] of DirState;
    mem: array [Line] of LineData;
    busy: array [Line] of boolean;   -- Grant not yet installed

    -- fault budget left
    tag_flips: 0..TAG_FLIPS;
    data_flips: 0..DATA_FLIPS;
    stuck_bits: 0..STUCK_BITS;

    -- last write of every half, and whether its data is lost
    ghost: array [Line] of array [Half] of Value;
    lost: array [Line] of array [Half] of boolean;
  end;

var
  s: State;

-- HELPERS
function uses(mask: 0..3; t: Thread): boolean;
begin
  return t = 0 ? mask % 2 = 1 : mask / 2 = 1;
end;

function unique(st: L1State): boolean;
begin
  return st = L1_E | st = L1_M;
end;

function valid_way(w: Way): boolean;
begin
  return s.way[w].st != L1_I & !s.way[w].disabled;
end;

function good(word: TagWord): boolean;
begin
  return word.parity = word.tag;
end;

function readable(c: Code): boolean;
begin
  return c = CODE_CLEAN | c = CODE_SINGLE;
end;

function uncorrectable(c: Code): boolean;
begin
  return c = CODE_DOUBLE | c = CODE_POISON_FLIP;
end;

function flagged(c: Code): boolean;
begin
  return !readable(c);
end;

function flip_code(c: Code): Code;
begin
  switch c
  case CODE_CLEAN: return CODE_SINGLE;
  case CODE_SINGLE: return CODE_DOUBLE;
  case CODE_POISON: return CODE_POISON_FLIP;
  else return c;
  endswitch;
end;

function flip_word(word: TagWord; b: Bit): TagWord;
var
  out: TagWord;
begin
  out := word;
  if b = 0 then
    out.tag := 1 - word.tag;
  else
    out.parity := 1 - word.parity;
  endif;
  return out;
end;

function majority(a: TagWord; b: TagWord; c: TagWord): TagWord;
var
  out: TagWord;
begin
  out.tag := (a.tag + b.tag + c.tag >= 2) ? 1 : 0;
  out.parity := (a.parity + b.parity + c.parity >= 2) ? 1 : 0;
  return out;
end;

-- any valid way of the set with bad parity in copy c
function bad_parity_way(c: Copy): 0..WAYS;
begin
  for w: Way do
    if valid_way(w) & !good(s.way[w].copy[c]) then
      return w;
    endif;
  endfor;
  return WAYS;
end;

-- tag match in copy c
function lookup(l: Line; c: Copy): 0..WAYS;
begin
  for w: Way do
    if valid_way(w) & s.way[w].copy[c].tag = l then
      return w;
    endif;
  endfor;
  return WAYS;
end;

function mshr_holds(l: Line): boolean;
begin
  return exists m: MshrId do s.mshr[m].valid & s.mshr[m].line = l end;
end;

function fill_holds(l: Line): boolean;
begin
  return s.fill.valid & s.fill.line = l;
end;

function wb_holds(l: Line): boolean;
begin
  return s.wb.st != WB_NONE & s.wb.line = l;
end;

function under_repair(w: Way): boolean;
begin
  return (exists i: RepairIndex do s.repair[i] & s.repair_way[i] = w end)
         | (s.repair_write.valid & s.repair_write.way = w);
end;

-- from the repair write that queues it to the disable flop
function retiring(w: Way): boolean;
begin
  return (exists i: MaintIndex do
            s.maint[i].valid & s.maint[i].kind = MK_RETIRE & s.maint[i].way = w
          end)
         | (exists i: DrainStage do
              s.dp[i].valid & s.dp[i].kind = GK_MAINT
              & s.dp[i].maint.kind = MK_RETIRE & s.dp[i].maint.way = w
            end);
end;

function retirement_busy(): boolean;
begin
  return exists x: Way do retiring(x) end;
end;

-- a retirement of a dirty line past D1 holds the writeback entry for its
-- write stage
function wb_claimed(): boolean;
begin
  return exists i: DrainStage do
           i > 1 & s.dp[i].valid & s.dp[i].kind = GK_MAINT & s.dp[i].st = L1_M
           & (s.dp[i].maint.kind = MK_RETIRE | s.way[s.dp[i].way].history)
         end;
end;

function free_mshr(): 0..MSHRS;
begin
  for m: MshrId do
    if !s.mshr[m].valid then
      return m;
    endif;
  endfor;
  return MSHRS;
end;

-- PLRU skips disabled, reserved, young and locked ways, ways under repair or
-- being retired and a dirty way while the writeback buffer is busy; an invalid way goes first
function victim(locked_now: array [Line] of boolean): 0..WAYS;
var
  found: 0..WAYS;
begin
  found := WAYS;
  for w: Way do
    if found = WAYS & !s.way[w].disabled & !s.way[w].reserved
       & s.way[w].young = 0
       & !(VICTIM_SKIPS_REPAIR = 1 & (under_repair(w) | retiring(w))) then
      if s.way[w].st = L1_I then
        found := w;
      endif;
    endif;
  endfor;
  for w: Way do
    if found = WAYS & !s.way[w].disabled & !s.way[w].reserved
       & s.way[w].young = 0 & s.way[w].st != L1_I
       & !(VICTIM_SKIPS_REPAIR = 1 & (under_repair(w) | retiring(w)))
       & !s.lock[s.way[w].copy[2].tag] & !locked_now[s.way[w].copy[2].tag]
       & !mshr_holds(s.way[w].copy[2].tag)
       & (s.way[w].st != L1_M | (s.wb.st = WB_NONE & !wb_claimed())) then
      found := w;
    endif;
  endfor;
  return found;
end;

-- the copy of a half that the system must return for it: a dirty L1D way,
-- the writeback buffer, a PutM on its way, or the L2
function owner_flagged(l: Line; h: Half): boolean;
begin
  for w: Way do
    if s.way[w].st = L1_M & s.way[w].line = l then
      return flagged(s.way[w].half[h].code);
    endif;
  endfor;
  if s.wb.st = WB_DATA & s.wb.line = l then
    return s.wb.data.poison[h];
  endif;
  for i: ReqIndex do
    if i < s.req_count & s.req[i].kind = REQ_PUTM & s.req[i].line = l then
      return s.req[i].data.poison[h];
    endif;
  endfor;
  return s.mem[l].poison[h];
end;

function owner_value(l: Line; h: Half): Value;
begin
  for w: Way do
    if s.way[w].st = L1_M & s.way[w].line = l then
      return s.way[w].half[h].value;
    endif;
  endfor;
  if s.wb.st = WB_DATA & s.wb.line = l then
    return s.wb.data.value[h];
  endif;
  for i: ReqIndex do
    if i < s.req_count & s.req[i].kind = REQ_PUTM & s.req[i].line = l then
      return s.req[i].data.value[h];
    endif;
  endfor;
  return s.mem[l].value[h];
end;

-- a reader's view of a way's whole line, as the victim read and probe
-- data read deliver it: corrected, or with the poison bit
function read_line(w: Way): LineData;
var
  out: LineData;
begin
  for h: Half do
    out.poison[h] := flagged(s.way[w].half[h].code);
    if out.poison[h] then
      undefine out.value[h];
    else
      out.value[h] := s.way[w].half[h].value;
    endif;
  endfor;
  return out;
end;

procedure clear_way(var c: CacheWay);
begin
  c.st := L1_I;
  undefine c.line;
  for h: Half do
    undefine c.half[h];
  endfor;
end;

procedure clear_group(var g: Group);
begin
  g.valid := false;
  undefine g.kind;
  undefine g.thread;
  undefine g.maint;
  undefine g.way;
  undefine g.line;
  undefine g.st;
  undefine g.read;
  undefine g.evict;
end;

procedure clear_fill(var e: FillEntry);
begin
  e.valid := false;
  undefine e.line;
  undefine e.way;
  undefine e.failed;
end;

procedure clear_maint(var e: MaintEntry);
begin
  e.valid := false;
  undefine e.kind;
  undefine e.way;
  undefine e.half;
  undefine e.tag;
end;

procedure clear_load(var e: Load);
begin
  e.st := LD_NONE;
  undefine e.line;
  undefine e.copy;
  undefine e.half;
end;

procedure clear_store(var e: Store);
begin
  e.valid := false;
  undefine e.line;
  undefine e.half;
  undefine e.whole;
end;

-- write a tag into every copy of a way; a stuck bit flips again at once
procedure write_tag(var c: CacheWay; l: Line);
begin
  for k: Copy do
    c.copy[k].tag := l;
    c.copy[k].parity := l;
  endfor;
  if c.stuck_tag > 0 then
    c.copy[(c.stuck_tag - 1) / 2] :=
      flip_word(c.copy[(c.stuck_tag - 1) / 2], (c.stuck_tag - 1) % 2);
  endif;
end;

procedure write_half(var c: CacheWay; h: Half; code: Code; value: Value);
begin
  c.half[h].code := code;
  if code = CODE_CLEAN then
    c.half[h].value := value;
  else
    undefine c.half[h].value;
  endif;
  if c.stuck_data[h] then
    c.half[h].code := flip_code(code);
  endif;
end;

-- queue requests; a full queue or a match drops the request, because the
-- next reader finds the error again
procedure queue_maint(var n: State; kind: MaintKind; w: Way; h: Half; tag: Line);
var
  slot: 0..MAINT_ENTRIES;
begin
  slot := MAINT_ENTRIES;
  for i: MaintIndex do
    if n.maint[i].valid & n.maint[i].kind = kind & n.maint[i].way = w
       & (kind = MK_RETIRE | n.maint[i].half = h) then
      return;
    endif;
  endfor;
  for i: MaintIndex do
    if slot = MAINT_ENTRIES & !n.maint[i].valid then
      slot := i;
    endif;
  endfor;
  if slot < MAINT_ENTRIES then
    n.maint[slot].valid := true;
    n.maint[slot].kind := kind;
    n.maint[slot].way := w;
    n.maint[slot].half := h;
    if kind = MK_RETIRE then
      n.maint[slot].tag := tag;
    else
      undefine n.maint[slot].tag;
    endif;
  endif;
end;

procedure queue_repair(var n: State; w: Way);
var
  slot: 0..REPAIR_ENTRIES;
begin
  slot := REPAIR_ENTRIES;
  -- a repair of a way being retired would take the third copy's port from
  -- the retirement, and a stuck bit would repeat it for ever
  if REPAIR_SKIPS_RETIRING = 1 & retiring(w) then
    return;
  endif;
  if (exists i: RepairIndex do n.repair[i] & n.repair_way[i] = w end)
     | (n.repair_write.valid & n.repair_write.way = w) then
    return;
  endif;
  for i: RepairIndex do
    if slot = REPAIR_ENTRIES & !n.repair[i] then
      slot := i;
    endif;
  endfor;
  if slot < REPAIR_ENTRIES then
    n.repair[slot] := true;
    n.repair_way[slot] := w;
  endif;
end;

-- the way is retired; the eighth retirement of a set is fatal
procedure retire(var n: State; w: Way);
begin
  if s.retired >= RETIRE_LIMIT then
    n.fatal := true;
  else
    n.retired := s.retired + 1;
    n.way[w].disabled := true;
    clear_way(n.way[w]);
  endif;
end;

-- START
startstate "reset"
begin
  for w: Way do
    clear_way(s.way[w]);
    undefine s.way[w].copy;
    s.way[w].reserved := false;
    s.way[w].young := 0;
    s.way[w].disabled := false;
    s.way[w].history := false;
    s.way[w].stuck_tag := 0;
    for h: Half do
      s.way[w].stuck_data[h] := false;
    endfor;
  endfor;
  for m: MshrId do
    s.mshr[m].valid := false;
    undefine s.mshr[m].line;
    undefine s.mshr[m].way;
    undefine s.mshr[m].sent;
  endfor;
  s.fill.valid := false;
  undefine s.fill.line;
  undefine s.fill.way;
  undefine s.fill.failed;
  s.wb.st := WB_NONE;
  undefine s.wb.line;
  undefine s.wb.data;
  for l: Line do
    s.lock[l] := false;
    s.dir[l] := DIR_I;
    s.busy[l] := false;
    for h: Half do
      s.mem[l].value[h] := 0;
      s.mem[l].poison[h] := false;
      s.ghost[l][h] := 0;
      s.lost[l][h] := false;
    endfor;
  endfor;
  for i: DrainStage do
    clear_group(s.dp[i]);
  endfor;
  for t: Thread do
    clear_store(s.op[t]);
    undefine s.op_st[t];
  endfor;
  s.drain_turn := 0;
  for i: MaintIndex do
    clear_maint(s.maint[i]);
  endfor;
  s.maint_age := 0;
  for i: RepairIndex do
    s.repair[i] := false;
    undefine s.repair_way[i];
  endfor;
  s.repair_write.valid := false;
  undefine s.repair_write.way;
  undefine s.repair_write.tag;
  clear_load(s.load);
  s.fatal := false;
  s.retired := 0;
  undefine s.req;
  s.req_count := 0;
  s.probe.valid := false;
  undefine s.probe.line;
  undefine s.probe.to_shared;
  undefine s.probe.value;
  undefine s.probe.half;
  s.put_ack := false;
  s.tag_flips := TAG_FLIPS;
  s.data_flips := DATA_FLIPS;
  s.stuck_bits := STUCK_BITS;
end;

-- CLOCK
-- One rule firing is one clock cycle with at most one input: a core store or
-- load, an L2 action, or a fault. Every stage then computes the next state
-- from the current one.
procedure cycle(input: 0..10; thread: Thread; line: Line; half: Half;
                flag: boolean; copy: Copy; way: Way; bit: Bit; value: Value);
var
  n: State;
  locked_now: array [Line] of boolean;
  port_taken: boolean;     -- third tag copy
  tag_write: boolean;
  found: boolean;
  slot: 0..MAINT_ENTRIES;
  g: Group;
  e: MaintEntry;
  l: Line;
  t: Thread;
  w: 0..WAYS;
  v: 0..WAYS;
  m: 0..MSHRS;
  h: Half;
  word: TagWord;
  act: boolean;
  new_value: Value;
begin
  n := s;
  for x: Line do
    locked_now[x] := false;
  endfor;
  port_taken := false;
  tag_write := false;
  for x: Way do
    if s.way[x].young > 0 then
      n.way[x].young := s.way[x].young - 1;
    endif;
  endfor;

  -- L2 ACTIONS
  switch input
  case 2:
    -- serve the oldest request
    l := s.req[0].line;
    if s.req[0].kind = REQ_GETM then
      m := MSHRS;
      for x: MshrId do
        if s.mshr[x].valid & s.mshr[x].line = l & s.mshr[x].sent then
          m := x;
        endif;
      endfor;
      assert m < MSHRS "Grant without outstanding request";
      n.fill.valid := true;
      n.fill.line := l;
      n.fill.way := s.mshr[m].way;
      n.fill.failed := exists x: Half do s.mem[l].poison[x] end;
      n.mshr[m].valid := false;
      undefine n.mshr[m].line;
      undefine n.mshr[m].way;
      undefine n.mshr[m].sent;
      n.dir[l] := DIR_O;
      n.busy[l] := true;
    else
      if s.dir[l] != DIR_O then
        error "PutM from an L1 that does not own the line";
      endif;
      n.mem[l] := s.req[0].data;
      n.dir[l] := DIR_I;
      n.put_ack := true;
    endif;
    for j: ReqIndex do
      if j < REQ_CREDITS - 1 then
        n.req[j] := s.req[j + 1];
      endif;
    endfor;
    undefine n.req[REQ_CREDITS - 1];
    n.req_count := s.req_count - 1;

  case 3:
    assert s.wb.st = WB_SENT "PutAck without a sent PutM";
    n.wb.st := WB_NONE;
    undefine n.wb.line;
    undefine n.wb.data;
    n.put_ack := false;

  case 4:
    -- other core reads; the invariants check the L2's copy
    if s.dir[line] = DIR_O then
      n.probe.valid := true;
      n.probe.line := line;
      n.probe.to_shared := true;
      undefine n.probe.value;
      undefine n.probe.half;
    endif;

  case 5:
    -- other core writes one half
    if s.dir[line] = DIR_I then
      n.mem[line].value[half] := value;
      n.mem[line].poison[half] := false;
      n.ghost[line][half] := value;
      n.lost[line][half] := false;
    else
      n.probe.valid := true;
      n.probe.line := line;
      n.probe.to_shared := false;
      n.probe.value := value;
      n.probe.half := half;
    endif;
  else
  endswitch;

  -- FILL TAG WRITE
  if s.fill.valid then
    l := s.fill.line;
    w := s.fill.way;
    assert s.way[w].reserved "fill into a way that is not reserved";
    n.way[w].reserved := false;
    if s.fill.failed then
      clear_way(n.way[w]);
      -- the store is dropped and the thread's error bit set
      for x: Thread do
        if s.op[x].valid & s.op[x].line = l & s.op_st[x] = OS_WAIT_LINE then
          clear_store(n.op[x]);
          undefine n.op_st[x];
        endif;
      endfor;
    else
      for x: Way do
        if x != w & valid_way(x) & s.way[x].line = l then
          error "fill of a line held in another way";
        endif;
      endfor;
      n.way[w].st := L1_E;
      n.way[w].line := l;
      write_tag(n.way[w], l);
      for x: Half do
        write_half(n.way[w], x, CODE_CLEAN, s.mem[l].value[x]);
      endfor;
      n.way[w].young := FILL_GUARD;
    endif;
    n.busy[l] := false;
    clear_fill(n.fill);
    tag_write := true;
    port_taken := true;
  endif;

  -- REPAIR WRITE
  -- Only in a free tag-write slot, and only while the way is still valid.
  if s.repair_write.valid & !tag_write then
    w := s.repair_write.way;
    if valid_way(w) then
      write_tag(n.way[w], s.repair_write.tag);
      -- one retirement at a time; the next error on the pair retires it
      if s.way[w].history & !retirement_busy() then
        queue_maint(n, MK_RETIRE, w, 0, s.repair_write.tag);
      endif;
      n.way[w].history := true;
    endif;
    n.repair_write.valid := false;
    undefine n.repair_write.way;
    undefine n.repair_write.tag;
    tag_write := true;
  endif;

  -- PROBE
  -- The probe reads the third copy after the tag write, and waits on a lock,
  -- a started PutM or bad parity anywhere in the set.
  if s.probe.valid & !port_taken then
    l := s.probe.line;
    w := bad_parity_way(2);
    if s.lock[l] | (s.wb.st = WB_SENT & s.wb.line = l) then
    elsif w < WAYS then
      queue_repair(n, w);
    else
      port_taken := true;
      locked_now[l] := true;
      w := lookup(l, 2);
      if s.wb.st = WB_DATA & s.wb.line = l then
        n.mem[l] := s.wb.data;
        n.wb.st := WB_NONE;
        undefine n.wb.line;
        undefine n.wb.data;
      elsif w < WAYS then
        assert s.way[w].line = l "probe acts on another line";
        if s.way[w].st = L1_M then
          n.mem[l] := read_line(w);
        endif;
        if s.probe.to_shared then
          assert s.way[w].st != L1_S "probe to shared on a shared line";
          n.way[w].st := L1_S;
        else
          clear_way(n.way[w]);
        endif;
      endif;
      if s.probe.to_shared then
        n.dir[l] := DIR_S;
      else
        h := s.probe.half;
        n.mem[l].value[h] := s.probe.value;
        n.mem[l].poison[h] := false;
        n.ghost[l][h] := s.probe.value;
        n.lost[l][h] := false;
        n.dir[l] := DIR_I;
      endif;
      n.probe.valid := false;
      undefine n.probe.line;
      undefine n.probe.to_shared;
      undefine n.probe.value;
      undefine n.probe.half;
    endif;
  endif;

  -- REPAIR READ
  -- The repair reads the way in all three copies on the third copy's port,
  -- next after the probe, and takes a good copy, else the majority.
  if s.repair[0] & !port_taken & !s.repair_write.valid then
    port_taken := true;
    w := s.repair_way[0];
    if valid_way(w) then
      found := false;
      for k: Copy do
        if !found & good(s.way[w].copy[k]) & (REPAIR_ALL_COPIES = 1 | k = 2) then
          found := true;
          word := s.way[w].copy[k];
        endif;
      endfor;
      if !found & REPAIR_ALL_COPIES = 1 then
        word := majority(s.way[w].copy[0], s.way[w].copy[1], s.way[w].copy[2]);
        found := good(word);
      endif;
      if found then
        assert word.tag = s.way[w].line "repair writes a wrong tag";
        n.repair_write.valid := true;
        n.repair_write.way := w;
        n.repair_write.tag := word.tag;
      else
        -- tag lost
        if s.way[w].st = L1_M then
          if (exists k: Copy do good(s.way[w].copy[k]) end)
             | good(majority(s.way[w].copy[0], s.way[w].copy[1],
                             s.way[w].copy[2])) then
            error "a dirty line is dropped whose tag survives";
          endif;
          n.fatal := true;
        else
          clear_way(n.way[w]);
          n.way[w].history := true;
        endif;
      endif;
    endif;
    for i: RepairIndex do
      if i < REPAIR_ENTRIES - 1 then
        n.repair[i] := n.repair[i + 1];
        if n.repair[i + 1] then
          n.repair_way[i] := n.repair_way[i + 1];
        else
          undefine n.repair_way[i];
        endif;
      endif;
    endfor;
    n.repair[REPAIR_ENTRIES - 1] := false;
    undefine n.repair_way[REPAIR_ENTRIES - 1];
  endif;

  -- DRAIN WRITE STAGE
  if s.dp[4].valid then
    g := s.dp[4];
    l := g.line;
    w := g.way;
    if g.kind = GK_STORE then
      t := g.thread;
      h := s.op[t].half;
      if !(unique(s.way[w].st) & valid_way(w) & s.way[w].line = l) then
        error "write to a line not held unique";
      endif;
      new_value := 1 - s.ghost[l][h];
      if !s.op[t].whole & uncorrectable(g.read.code) & g.st != L1_M
         & DRAIN_RECOVERS_CLEAN = 1 then
        -- a clean line is refetched rather than merged into poison
        queue_maint(n, MK_RECOVER, w, h, 0);
        n.op_st[t] := OS_DRAIN;
      else
        if !s.op[t].whole & flagged(g.read.code) then
          -- partial writes keep the poison
          if !s.lost[l][h] then
            error "a store is merged into poison while the L2 holds the half";
          endif;
          write_half(n.way[w], h, CODE_POISON, 0);
          if uncorrectable(g.read.code) then
            queue_maint(n, MK_RECOVER, w, h, 0);
          endif;
        else
          write_half(n.way[w], h, CODE_CLEAN, new_value);
          n.ghost[l][h] := new_value;
          n.lost[l][h] := false;
        endif;
        -- a clean line turns dirty over an unread bad half: the L2's copy
        -- is stale from here on, and the recovery will poison it
        if s.way[w].st != L1_M then
          for x: Half do
            if x != h & flagged(s.way[w].half[x].code) then
              n.lost[l][x] := true;
            endif;
          endfor;
        endif;
        n.way[w].st := L1_M;
        clear_store(n.op[t]);
        undefine n.op_st[t];
      endif;
    else
      e := g.maint;
      h := e.half;
      act := false;
      if e.kind = MK_RETIRE then
        act := true;
      elsif g.read.code = CODE_SINGLE then
        -- the half read in D2 is still the last write under the lock, even if
        -- a flip has since made the array copy uncorrectable
        assert g.read.value = s.ghost[l][h] "scrub writes a stale value";
        write_half(n.way[w], h, CODE_CLEAN, g.read.value);
        n.lost[l][h] := false;
      elsif uncorrectable(g.read.code) then
        act := true;
      elsif e.kind = MK_RECOVER & RECOVERY_READS_HALF = 0 then
        act := true;
      endif;
      if act then
        if e.kind = MK_RETIRE | (s.way[w].history & !retirement_busy()) then
          if s.way[w].st = L1_M then
            assert s.wb.st = WB_NONE "writeback buffer overrun";
            if l != s.way[w].line then
              error "writeback with a wrong address";
            endif;
            n.wb.st := WB_DATA;
            n.wb.line := l;
            n.wb.data := read_line(w);
          endif;
          retire(n, w);
        else
          n.way[w].history := true;
          if s.way[w].st = L1_M then
            if !s.lost[l][h] then
              error "a half with good data is poisoned";
            endif;
            write_half(n.way[w], h, CODE_POISON, 0);
          elsif s.way[w].st != L1_I then
            -- silent clean eviction
            clear_way(n.way[w]);
          endif;
        endif;
      endif;
    endif;
    n.lock[l] := false;
  endif;

  -- DRAIN D2 AND D3
  n.dp[4] := s.dp[3];
  n.dp[3] := s.dp[2];
  if s.dp[2].valid then
    w := s.dp[2].way;
    h := s.dp[2].kind = GK_STORE ? s.op[s.dp[2].thread].half : s.dp[2].maint.half;
    if s.way[w].st != L1_I then
      n.dp[3].read := s.way[w].half[h];
    endif;
  endif;
  clear_group(n.dp[2]);

  -- DRAIN D1
  -- A group that loses the port, meets a lock or bad parity goes back to D0.
  -- A maintenance group goes back into its queue.
  if s.dp[1].valid then
    g := s.dp[1];
    found := false;      -- group goes on to D2
    if g.kind = GK_STORE then
      t := g.thread;
      l := s.op[t].line;
      v := bad_parity_way(2);
      w := lookup(l, 2);
      if port_taken | s.lock[l] | locked_now[l] then
      elsif v < WAYS then
        port_taken := true;
        queue_repair(n, v);
      elsif w < WAYS & unique(s.way[w].st) then
        port_taken := true;
        assert s.way[w].line = l "drain hits another line";
        found := true;
      else
        port_taken := true;
        m := free_mshr();
        if mshr_holds(l) | fill_holds(l) | wb_holds(l) then
          n.op_st[t] := OS_WAIT_LINE;
        elsif m < MSHRS then
          if w = WAYS then
            w := victim(locked_now);
          endif;
          if w < WAYS then
            -- evict the victim, or keep a shared copy readable while it
            -- upgrades
            if s.way[w].st != L1_I & s.way[w].line != l then
              if s.way[w].st = L1_M then
                assert s.wb.st = WB_NONE "writeback buffer overrun";
                if s.way[w].copy[2].tag != s.way[w].line then
                  error "writeback with a wrong address";
                endif;
                n.wb.st := WB_DATA;
                n.wb.line := s.way[w].copy[2].tag;
                n.wb.data := read_line(w);
              endif;
              clear_way(n.way[w]);
            endif;
            n.way[w].reserved := true;
            n.mshr[m].valid := true;
            n.mshr[m].line := l;
            n.mshr[m].way := w;
            n.mshr[m].sent := false;
            n.op_st[t] := OS_WAIT_LINE;
          endif;
        endif;
      endif;
      if found then
        n.lock[l] := true;
        locked_now[l] := true;
        n.dp[2] := g;
        n.dp[2].way := w;
        n.dp[2].line := l;
        n.dp[2].st := s.way[w].st;
      elsif n.op_st[t] = OS_DRAIN_PIPE then
        n.op_st[t] := OS_DRAIN;
      endif;
    else
      e := g.maint;
      w := e.way;
      v := bad_parity_way(2);
      if MAINT_OWN_WAY = 1 & v < WAYS & v != w then
        v := WAYS;
      endif;
      if e.kind = MK_RETIRE & RETIRE_SKIPS_PARITY = 1 then
        v := WAYS;
      endif;
      if s.way[w].disabled | (s.way[w].st = L1_I & e.kind != MK_RETIRE) then
        -- nothing left to do
      elsif port_taken then
        queue_maint(n, e.kind, w, e.half, e.tag);
      elsif v < WAYS then
        port_taken := true;
        queue_repair(n, v);
        queue_maint(n, e.kind, w, e.half, e.tag);
      else
        port_taken := true;
        l := e.kind = MK_RETIRE ? e.tag : s.way[w].copy[2].tag;
        -- a retirement of a way that an upgrade keeps reserved waits for
        -- the fill, or the fill would land in a disabled way
        if s.lock[l] | locked_now[l]
           | (s.way[w].st = L1_M & (s.wb.st != WB_NONE | wb_claimed())
              & (e.kind = MK_RETIRE | s.way[w].history))
           | (RETIRE_WAITS_RESERVED = 1 & s.way[w].reserved
              & (e.kind = MK_RETIRE | s.way[w].history)) then
          queue_maint(n, e.kind, w, e.half, e.tag);
        else
          found := true;
          n.lock[l] := true;
          locked_now[l] := true;
          n.dp[2] := g;
          n.dp[2].way := w;
          n.dp[2].line := l;
          n.dp[2].st := s.way[w].st;
        endif;
      endif;
    endif;
  endif;
  clear_group(n.dp[1]);

  -- DRAIN D0
  -- Drains go first, round robin, until the oldest maintenance request has
  -- waited MAINT_AGE cycles.
  slot := MAINT_ENTRIES;
  for i: MaintIndex do
    if slot = MAINT_ENTRIES & s.maint[i].valid then
      slot := i;
    endif;
  endfor;
  found := false;
  if slot = MAINT_ENTRIES | s.maint_age < MAINT_AGE then
    for k: Thread do
      t := (s.drain_turn + k) % THREADS;
      if !found & s.op[t].valid & s.op_st[t] = OS_DRAIN & n.op_st[t] = OS_DRAIN then
        found := true;
        n.dp[1].valid := true;
        n.dp[1].kind := GK_STORE;
        n.dp[1].thread := t;
        n.op_st[t] := OS_DRAIN_PIPE;
        n.drain_turn := (t + 1) % THREADS;
      endif;
    endfor;
  endif;
  if slot < MAINT_ENTRIES then
    if found then
      if s.maint_age < MAINT_AGE then
        n.maint_age := s.maint_age + 1;
      endif;
    else
      n.dp[1].valid := true;
      n.dp[1].kind := GK_MAINT;
      n.dp[1].maint := s.maint[slot];
      clear_maint(n.maint[slot]);
      n.maint_age := 0;
    endif;
  endif;

  -- LOAD LOOKUP
  -- Issue ready is low in a tag write cycle. A load that misses leaves for
  -- the miss path, which the drains stand for here.
  if s.load.st = LD_LOOKUP & !tag_write then
    l := s.load.line;
    h := s.load.half;
    v := bad_parity_way(s.load.copy);
    w := lookup(l, s.load.copy);
    if LOAD_PARITY_REPLAY = 0 & v < WAYS & v != w then
      v := WAYS;
    endif;
    if v < WAYS then
      queue_repair(n, v);
    elsif w = WAYS then
      clear_load(n.load);
    else
      if s.way[w].line != l then
        error "load hits another line";
      endif;
      switch s.way[w].half[h].code
      case CODE_CLEAN, CODE_SINGLE:
        assert !s.lost[l][h] & s.way[w].half[h].value = s.ghost[l][h]
          "load returns a stale value";
        if s.way[w].half[h].code = CODE_SINGLE then
          queue_maint(n, MK_SCRUB, w, h, 0);
        endif;
        clear_load(n.load);
      case CODE_POISON:
        -- access fault
        if s.way[w].st = L1_M | POISON_FAULTS_ANY = 1 then
          clear_load(n.load);
        else
          n.load.st := LD_WAIT;
        endif;
      else
        queue_maint(n, MK_RECOVER, w, h, 0);
        if s.way[w].st = L1_M then
          clear_load(n.load);
        else
          n.load.st := LD_WAIT;
        endif;
      endswitch;
    endif;
  endif;

  -- REQUEST CHANNEL
  -- One message a cycle, a GetM ahead of a PutM.
  found := false;
  for x: MshrId do
    if !found & s.mshr[x].valid & !s.mshr[x].sent & s.req_count < REQ_CREDITS then
      found := true;
      n.req[s.req_count].kind := REQ_GETM;
      n.req[s.req_count].line := s.mshr[x].line;
      undefine n.req[s.req_count].data;
      n.req_count := s.req_count + 1;
      n.mshr[x].sent := true;
    endif;
  endfor;
  if !found & s.wb.st = WB_DATA & n.wb.st = WB_DATA & s.req_count < REQ_CREDITS then
    n.req[s.req_count].kind := REQ_PUTM;
    n.req[s.req_count].line := s.wb.line;
    n.req[s.req_count].data := s.wb.data;
    n.req_count := s.req_count + 1;
    n.wb.st := WB_SENT;
    undefine n.wb.data;
  endif;

  -- CORE INPUT
  switch input
  case 0:
    n.op[thread].valid := true;
    n.op[thread].line := line;
    n.op[thread].half := half;
    n.op[thread].whole := flag;
    n.op_st[thread] := OS_DRAIN;
  case 1:
    n.load.st := LD_LOOKUP;
    n.load.line := line;
    n.load.copy := copy;
    n.load.half := half;
  else
  endswitch;

  -- FAULTS
  switch input
  case 6, 8:
    if input = 8 then
      n.way[way].stuck_tag := 1 + 2 * copy + bit;
      n.stuck_bits := s.stuck_bits - 1;
    else
      n.tag_flips := s.tag_flips - 1;
    endif;
    if n.way[way].st != L1_I & good(n.way[way].copy[copy]) then
      n.way[way].copy[copy] := flip_word(n.way[way].copy[copy], bit);
    endif;
  case 7, 9:
    if input = 9 then
      n.way[way].stuck_data[half] := true;
      n.stuck_bits := s.stuck_bits - 1;
    else
      n.data_flips := s.data_flips - 1;
    endif;
    if n.way[way].st != L1_I then
      if n.way[way].st = L1_M & n.way[way].half[half].code = CODE_SINGLE then
        n.lost[n.way[way].line][half] := true;
      endif;
      n.way[way].half[half].code := flip_code(n.way[way].half[half].code);
      if !readable(n.way[way].half[half].code) then
        undefine n.way[way].half[half].value;
      endif;
    endif;
  else
  endswitch;

  -- WAKE
  -- A store waiting on its line asks again once nothing is in flight for it,
  -- and a load waiting on a bad half replays once the half or line changed.
  for x: Thread do
    if n.op[x].valid & n.op_st[x] = OS_WAIT_LINE & !n.fill.valid
       & !(exists y: MshrId do n.mshr[y].valid & n.mshr[y].line = n.op[x].line end)
       & !(n.wb.st != WB_NONE & n.wb.line = n.op[x].line) then
      n.op_st[x] := OS_DRAIN;
    endif;
  endfor;
  if n.load.st = LD_WAIT
     & !(exists y: Way do
           n.way[y].st != L1_I & !n.way[y].disabled & n.way[y].line = n.load.line
           & flagged(n.way[y].half[n.load.half].code)
         end) then
    n.load.st := LD_LOOKUP;
  endif;

  s := n;
end;

-- RULES
-- A fatal error stops the set until software resets the block. The model
-- runs with deadlock detection for stuck states only, so this rule keeps
-- the stop from counting as a deadlock.
rule "stopped by a fatal error"
  s.fatal
==>
end;

rule "idle"
  !s.fatal
==>
  cycle(10, 0, 0, 0, false, 0, 0, 0, 0);
end;

ruleset t: Thread; l: Line; h: Half; whole: boolean do
  rule "store"
    !s.fatal & uses(USE_STORE, t) & !s.op[t].valid
  ==>
    cycle(0, t, l, h, whole, 0, 0, 0, 0);
  end;
end;

ruleset l: Line; c: 0..1; h: Half do
  rule "load"
    !s.fatal & USE_LOAD = 1 & s.load.st = LD_NONE & c < LOAD_COPIES
  ==>
    cycle(1, 0, l, h, false, c, 0, 0, 0);
  end;
end;

-- the L2 serves a line's requests only after its probe has finished
rule "L2 serves a request"
  !s.fatal & s.req_count > 0
  & (s.req[0].kind = REQ_PUTM
     | (!s.fill.valid & !s.busy[s.req[0].line]
        & !(s.probe.valid & s.probe.line = s.req[0].line)))
==>
  cycle(2, 0, 0, 0, false, 0, 0, 0, 0);
end;

rule "L2 sends PutAck"
  !s.fatal & s.put_ack
==>
  cycle(3, 0, 0, 0, false, 0, 0, 0, 0);
end;

ruleset l: Line do
  rule "other core reads"
    !s.fatal & USE_PROBES = 1 & !s.probe.valid & !s.busy[l] & s.dir[l] = DIR_O
  ==>
    cycle(4, 0, l, 0, false, 0, 0, 0, 0);
  end;
end;

-- every write changes the value, so a lost write is always seen
ruleset l: Line; h: Half do
  rule "other core writes"
    !s.fatal & USE_PROBES = 1 & !s.probe.valid & !s.busy[l]
  ==>
    cycle(5, 0, l, h, false, 0, 0, 0, 1 - s.ghost[l][h]);
  end;
end;

ruleset w: Way; c: Copy; b: Bit do
  rule "tag bit flips"
    !s.fatal & s.tag_flips > 0 & valid_way(w) & good(s.way[w].copy[c])
  ==>
    cycle(6, 0, 0, 0, false, c, w, b, 0);
  end;

  rule "tag bit sticks"
    !s.fatal & USE_STUCK_TAG = 1 & s.stuck_bits > 0 & s.way[w].stuck_tag = 0
    & !s.way[w].disabled
    & (s.way[w].st = L1_I | good(s.way[w].copy[c]))
  ==>
    cycle(8, 0, 0, 0, false, c, w, b, 0);
  end;
end;

ruleset w: Way; h: Half do
  rule "data bit flips"
    !s.fatal & s.data_flips > 0 & valid_way(w)
    & s.way[w].half[h].code != CODE_DOUBLE
    & s.way[w].half[h].code != CODE_POISON_FLIP
  ==>
    cycle(7, 0, 0, h, false, 0, w, 0, 0);
  end;

  rule "data bit sticks"
    !s.fatal & USE_STUCK_DATA = 1 & s.stuck_bits > 0 & !s.way[w].stuck_data[h]
    & !s.way[w].disabled
    & (s.way[w].st = L1_I | readable(s.way[w].half[h].code))
  ==>
    cycle(9, 0, 0, h, false, 0, w, 0, 0);
  end;
end;

-- PROPERTIES
invariant "line held once"
  forall u: Way do forall v: Way do
    (u != v & s.way[u].st != L1_I & s.way[v].st != L1_I)
      -> s.way[u].line != s.way[v].line
  end end;

invariant "retired way holds nothing"
  forall w: Way do
    s.way[w].disabled -> (s.way[w].st = L1_I & !s.way[w].reserved)
  end;

invariant "single writer"
  forall w: Way do
    unique(s.way[w].st) -> s.dir[s.way[w].line] = DIR_O
  end;

-- every half has a copy that returns its last write, unless it was lost and
-- every copy that stands for it is marked
invariant "no store is lost"
  forall l: Line do forall h: Half do
    s.lost[l][h] | (!owner_flagged(l, h) & owner_value(l, h) = s.ghost[l][h])
  end end;

invariant "poison is never dropped"
  forall l: Line do forall h: Half do
    s.lost[l][h] -> owner_flagged(l, h)
  end end;

invariant "clean copy holds the last write"
  forall w: Way do forall h: Half do
    (valid_way(w) & s.way[w].st != L1_M & readable(s.way[w].half[h].code))
      -> (!s.lost[s.way[w].line][h]
          & s.way[w].half[h].value = s.ghost[s.way[w].line][h])
  end end;

liveness "every probe, drain, load and writeback completes"
  s.fatal
  | ((forall t: Thread do !s.op[t].valid end)
     & s.load.st = LD_NONE & !s.probe.valid & s.wb.st = WB_NONE);
