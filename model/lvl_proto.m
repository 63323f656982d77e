-- CONFIGURATION
-- The make target edits the rule switches below to show what each
-- alternative does. The values given here are the specified protocol.
const
  LINES: 2;
  VALUES: 3;
  REQ_CREDITS: 2;          -- request class
  PROBE_CREDITS: 2;        -- probe buffer in the L1
  WB_CHECK: 2;             -- 0 none, 1 until PutM sent, 2 until PutAck
  PROBE_WAITS_ON_WB: 1;    -- probe on a sent PutM waits for PutAck
  PROBE_AFTER_GRANTACK: 1; -- L2 holds probes until GrantAck
  GETM_ALWAYS_DATA: 1;     -- Grant for GetM always carries data
  L2_IN_ORDER: 0;          -- L2 serves requests strictly in arrival order

type
  Line: scalarset(LINES);
  Value: 0..VALUES-1;
  ReqIndex: 0..REQ_CREDITS-1;
  ProbeIndex: 0..PROBE_CREDITS-1;

  L1State: enum {L1_I, L1_S, L1_E, L1_M};
  ReqKind: enum {REQ_GETS, REQ_GETM, REQ_PUTM};
  WbState: enum {WB_NONE, WB_DATA, WB_ADDR};
  DirState: enum {DIR_I, DIR_S, DIR_O};
  L2Busy: enum {BUSY_NONE, BUSY_GRANTACK, BUSY_PROBE_WRITE, BUSY_PROBE_READ};

  CacheLine: record
    st: L1State;
    data: Value;
    ack_pending: boolean;  -- Grant installed, GrantAck not yet sent
  end;

  Mshr: record
    valid: boolean;
    kind: ReqKind;
    sent: boolean;
  end;

  WbEntry: record
    st: WbState;
    line: Line;
    data: Value;
  end;

  Request: record
    kind: ReqKind;
    line: Line;
    data: Value;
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

  Grant: record
    valid: boolean;
    st: L1State;
    err: boolean;
    has_data: boolean;
    data: Value;
  end;

var
  -- L1D
  cache: array [Line] of CacheLine;
  mshr: array [Line] of Mshr;
  wb: WbEntry;

  -- channels
  req: array [ReqIndex] of Request;
  req_count: 0..REQ_CREDITS;
  probe: array [ProbeIndex] of Probe;
  probe_count: 0..PROBE_CREDITS;
  probe_ack: array [Line] of ProbeAck;
  grant_ack: array [Line] of boolean;
  grant: array [Line] of Grant;
  put_ack: array [Line] of boolean;

  -- L2 and the other core
  dir: array [Line] of DirState;
  mem: array [Line] of Value;
  busy: array [Line] of L2Busy;
  pending_value: array [Line] of Value;

  -- last write in the global order
  ghost: array [Line] of Value;

-- HELPERS
function wb_holds(l: Line): boolean;
begin
  return wb.st != WB_NONE & wb.line = l;
end;

function may_allocate(l: Line): boolean;
begin
  if WB_CHECK = 2 then
    return !wb_holds(l);
  elsif WB_CHECK = 1 then
    return !(wb.st = WB_DATA & wb.line = l);
  else
    return true;
  endif;
end;

procedure clear_line(var c: CacheLine);
begin
  c.st := L1_I;
  undefine c.data;
end;

procedure clear_wb();
begin
  wb.st := WB_NONE;
  undefine wb.line;
  undefine wb.data;
end;

procedure push_request(k: ReqKind; l: Line; d: Value);
begin
  assert req_count < REQ_CREDITS "request sent without credit";
  req[req_count].kind := k;
  req[req_count].line := l;
  if k = REQ_PUTM then
    req[req_count].data := d;
  endif;
  req_count := req_count + 1;
end;

procedure pop_request(i: ReqIndex);
begin
  for j: ReqIndex do
    if j >= i & j < REQ_CREDITS - 1 then
      req[j] := req[j + 1];
    endif;
  endfor;
  undefine req[REQ_CREDITS - 1];
  req_count := req_count - 1;
end;

procedure push_probe(l: Line; to_shared: boolean);
begin
  assert probe_count < PROBE_CREDITS "probe sent without credit";
  probe[probe_count].line := l;
  probe[probe_count].to_shared := to_shared;
  probe_count := probe_count + 1;
end;

procedure pop_probe();
begin
  for j: ProbeIndex do
    if j < PROBE_CREDITS - 1 then
      probe[j] := probe[j + 1];
    endif;
  endfor;
  undefine probe[PROBE_CREDITS - 1];
  probe_count := probe_count - 1;
end;

procedure send_probe_ack(l: Line; has_data: boolean; d: Value);
begin
  assert !probe_ack[l].valid "acknowledgement class overflow";
  probe_ack[l].valid := true;
  probe_ack[l].has_data := has_data;
  if has_data then
    probe_ack[l].data := d;
  endif;
end;

-- the L2 serves requests of one line in arrival order
function l2_may_take(i: ReqIndex): boolean;
begin
  if i >= req_count then
    return false;
  endif;
  for j: ReqIndex do
    if j < i & req[j].line = req[i].line then
      return false;
    endif;
    if L2_IN_ORDER = 1 & j < i then
      return false;
    endif;
  endfor;
  if req[i].kind = REQ_PUTM then
    return true;
  endif;
  return busy[req[i].line] = BUSY_NONE;
end;

-- START
startstate "reset"
begin
  for l: Line do
    clear_line(cache[l]);
    cache[l].ack_pending := false;
    mshr[l].valid := false;
    undefine mshr[l].kind;
    undefine mshr[l].sent;
    probe_ack[l].valid := false;
    undefine probe_ack[l].has_data;
    undefine probe_ack[l].data;
    grant_ack[l] := false;
    grant[l].valid := false;
    undefine grant[l].st;
    undefine grant[l].err;
    undefine grant[l].has_data;
    undefine grant[l].data;
    put_ack[l] := false;
    dir[l] := DIR_I;
    mem[l] := 0;
    busy[l] := BUSY_NONE;
    undefine pending_value[l];
    ghost[l] := 0;
  endfor;
  clear_wb();
  undefine req;
  req_count := 0;
  undefine probe;
  probe_count := 0;
end;

-- CORE SIDE
ruleset l: Line do

  rule "load miss allocates MSHR"
    cache[l].st = L1_I & !mshr[l].valid & may_allocate(l)
  ==>
  begin
    mshr[l].valid := true;
    mshr[l].kind := REQ_GETS;
    mshr[l].sent := false;
  end;

  rule "store needs ownership"
    (cache[l].st = L1_I | cache[l].st = L1_S) & !mshr[l].valid & may_allocate(l)
  ==>
  begin
    mshr[l].valid := true;
    mshr[l].kind := REQ_GETM;
    mshr[l].sent := false;
  end;

  ruleset v: Value do
    rule "store writes unique line"
      cache[l].st = L1_E | cache[l].st = L1_M
    ==>
    begin
      cache[l].data := v;
      cache[l].st := L1_M;
      ghost[l] := v;
    end;
  end;

  -- a line with an MSHR keeps its way reserved, so it is never a victim
  rule "evict clean line"
    (cache[l].st = L1_S | cache[l].st = L1_E) & !mshr[l].valid
  ==>
  begin
    clear_line(cache[l]);
  end;

  rule "evict dirty line to writeback buffer"
    cache[l].st = L1_M & !mshr[l].valid & wb.st = WB_NONE
  ==>
  begin
    wb.st := WB_DATA;
    wb.line := l;
    wb.data := cache[l].data;
    clear_line(cache[l]);
  end;

end;

-- L1 REQUESTS AND RESPONSES
ruleset l: Line do

  rule "send GetS or GetM"
    mshr[l].valid & !mshr[l].sent & req_count < REQ_CREDITS
  ==>
  begin
    push_request(mshr[l].kind, l, 0);
    mshr[l].sent := true;
  end;

  rule "L1 takes Grant"
    grant[l].valid
  ==>
  begin
    if !mshr[l].valid | !mshr[l].sent then
      error "Grant without outstanding request";
    endif;
    if cache[l].ack_pending then
      error "Grant while GrantAck pending";
    endif;

    if grant[l].err then
      cover "error Grant drops shared copy" cache[l].st = L1_S;
      clear_line(cache[l]);
    else
      if !grant[l].has_data & cache[l].st = L1_I then
        error "Grant without data for a line the L1 does not hold";
      endif;
      if grant[l].has_data then
        cache[l].data := grant[l].data;
      endif;
      cache[l].st := grant[l].st;
    endif;
    cache[l].ack_pending := true;

    mshr[l].valid := false;
    undefine mshr[l].kind;
    undefine mshr[l].sent;
    grant[l].valid := false;
    undefine grant[l].st;
    undefine grant[l].err;
    undefine grant[l].has_data;
    undefine grant[l].data;
  end;

  rule "send GrantAck"
    cache[l].ack_pending
  ==>
  begin
    assert !grant_ack[l] "acknowledgement class overflow";
    grant_ack[l] := true;
    cache[l].ack_pending := false;
  end;

  rule "L1 takes PutAck"
    put_ack[l]
  ==>
  begin
    if !(wb.st = WB_ADDR & wb.line = l) then
      error "PutAck without a sent PutM";
    endif;
    clear_wb();
    put_ack[l] := false;
  end;

end;

rule "send PutM"
  wb.st = WB_DATA & req_count < REQ_CREDITS
==>
begin
  push_request(REQ_PUTM, wb.line, wb.data);
  wb.st := WB_ADDR;
  undefine wb.data;
end;

-- L1 PROBE PIPELINE
-- Probes are served in arrival order from the head of the probe buffer.
rule "L1 takes probe"
  probe_count > 0
  & !(PROBE_WAITS_ON_WB = 1 & wb.st = WB_ADDR & wb.line = probe[0].line)
==>
var
  l: Line;
  to_shared: boolean;
begin
  l := probe[0].line;
  to_shared := probe[0].to_shared;
  cover "probe meets GetS" cache[l].st = L1_I & mshr[l].valid & mshr[l].sent
                           & mshr[l].kind = REQ_GETS;
  cover "probe meets GetM from shared" cache[l].st = L1_S & mshr[l].valid
                                       & mshr[l].sent;
  cover "probe takes unsent PutM" wb.st = WB_DATA & wb.line = l;

  if wb_holds(l) then
    if wb.st = WB_DATA then
      -- take the data and drop the entry, so no PutM follows
      send_probe_ack(l, true, wb.data);
      clear_wb();
    else
      send_probe_ack(l, false, 0);
    endif;
  elsif cache[l].ack_pending then
    error "probe between Grant and GrantAck";
  else
    switch cache[l].st
    case L1_I:
      send_probe_ack(l, false, 0);
    case L1_S:
      if to_shared then
        error "probe to shared on a shared line";
      endif;
      clear_line(cache[l]);
      send_probe_ack(l, false, 0);
    case L1_E:
      if to_shared then
        cache[l].st := L1_S;
      else
        clear_line(cache[l]);
      endif;
      send_probe_ack(l, false, 0);
    case L1_M:
      send_probe_ack(l, true, cache[l].data);
      if to_shared then
        cache[l].st := L1_S;
      else
        clear_line(cache[l]);
      endif;
    endswitch;
  endif;

  pop_probe();
end;

-- L2
ruleset i: ReqIndex do
  ruleset exclusive: boolean do
    ruleset err: boolean do
      rule "L2 serves request"
        l2_may_take(i)
        & !(err & exclusive)
        & (req[i].kind = REQ_GETS | !exclusive)
        & (req[i].kind != REQ_PUTM | !err)
      ==>
      var
        l: Line;
      begin
        l := req[i].line;
        switch req[i].kind
        case REQ_GETS, REQ_GETM:
          grant[l].valid := true;
          grant[l].err := err;
          if err then
            undefine grant[l].st;
            grant[l].has_data := false;
          else
            grant[l].has_data := req[i].kind = REQ_GETS | GETM_ALWAYS_DATA = 1
                                 | dir[l] != DIR_S;
            if grant[l].has_data then
              grant[l].data := mem[l];
            endif;
            if req[i].kind = REQ_GETM | exclusive then
              grant[l].st := L1_E;
              dir[l] := DIR_O;
            else
              grant[l].st := L1_S;
              dir[l] := DIR_S;
            endif;
          endif;
          if PROBE_AFTER_GRANTACK = 1 then
            busy[l] := BUSY_GRANTACK;
          endif;
        case REQ_PUTM:
          cover "PutM meets probe" busy[l] != BUSY_NONE;
          if dir[l] != DIR_O then
            error "PutM from an L1 that does not own the line";
          endif;
          mem[l] := req[i].data;
          dir[l] := DIR_I;
          if put_ack[l] then
            error "second PutAck outstanding";
          endif;
          put_ack[l] := true;
        endswitch;
        pop_request(i);
      end;
    end;
  end;
end;

ruleset l: Line do

  rule "L2 takes GrantAck"
    grant_ack[l]
  ==>
  begin
    if busy[l] = BUSY_GRANTACK then
      busy[l] := BUSY_NONE;
    elsif PROBE_AFTER_GRANTACK = 1 then
      error "GrantAck without Grant";
    endif;
    grant_ack[l] := false;
  end;

  rule "L2 takes ProbeAck"
    probe_ack[l].valid
  ==>
  begin
    if busy[l] != BUSY_PROBE_WRITE & busy[l] != BUSY_PROBE_READ then
      error "ProbeAck without probe";
    endif;
    if probe_ack[l].has_data then
      if dir[l] != DIR_O then
        error "ProbeAck with data from an L1 that does not own the line";
      endif;
      mem[l] := probe_ack[l].data;
      cover "other core reads dirty line" busy[l] = BUSY_PROBE_READ;
    endif;

    if busy[l] = BUSY_PROBE_WRITE then
      mem[l] := pending_value[l];
      ghost[l] := pending_value[l];
      dir[l] := DIR_I;
    else
      assert mem[l] = ghost[l] "other core reads a stale value";
      if dir[l] = DIR_O then
        dir[l] := DIR_S;
      endif;
    endif;

    busy[l] := BUSY_NONE;
    undefine pending_value[l];
    probe_ack[l].valid := false;
    undefine probe_ack[l].has_data;
    undefine probe_ack[l].data;
  end;

  -- OTHER CORE
  ruleset v: Value do
    rule "other core writes"
      busy[l] = BUSY_NONE
      & (dir[l] = DIR_I | probe_count < PROBE_CREDITS)
    ==>
    begin
      if dir[l] = DIR_I then
        mem[l] := v;
        ghost[l] := v;
      else
        push_probe(l, false);
        busy[l] := BUSY_PROBE_WRITE;
        pending_value[l] := v;
      endif;
    end;
  end;

  rule "other core reads"
    busy[l] = BUSY_NONE
    & (dir[l] != DIR_O | probe_count < PROBE_CREDITS)
  ==>
  begin
    if dir[l] = DIR_O then
      push_probe(l, true);
      busy[l] := BUSY_PROBE_READ;
    else
      assert mem[l] = ghost[l] "other core reads a stale value";
    endif;
  end;

end;

-- PROPERTIES
invariant "L1 copy holds the last write"
  forall l: Line do
    cache[l].st != L1_I -> cache[l].data = ghost[l]
  end;

invariant "single writer"
  forall l: Line do
    (cache[l].st = L1_E | cache[l].st = L1_M) -> dir[l] = DIR_O
  end;

invariant "writeback entry excludes the line"
  WB_CHECK != 2
  | forall l: Line do
      wb_holds(l) -> (cache[l].st = L1_I & !mshr[l].valid & !grant[l].valid)
    end;

ruleset l: Line do
  liveness "miss completes" !mshr[l].valid;
  liveness "L2 line settles" busy[l] = BUSY_NONE;
end;

cover "probe waits on sent PutM"
  probe_count > 0 & wb.st = WB_ADDR & wb.line = probe[0].line;

liveness "probes drain" probe_count = 0;
liveness "writeback drains" wb.st = WB_NONE;
