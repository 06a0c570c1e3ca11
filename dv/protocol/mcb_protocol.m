-- Maunder-CCB message protocol model

-- Die-side steps between a cache, its tracker and its local home are atomic.
-- This loses no interleaving because a remote snoop waits in the tracker while
-- a response is partly received, and the local home waits for CA-B's CompAck
-- before it snoops CA-B again. The bridge's requests to the local home and its
-- snoop answers use two separate one-place channels that the home may take in
-- either order, because that order matters.
-- The remote-snoop table is the head of each SNP queue, which is exact with
-- one SNP credit. A remote request can take its remote-phase decision while a
-- local-home snoop of its line is out, because the two can cross between the
-- proxy's lookup and the snoop table. Its remote phase then waits in the table
-- for that snoop. Link init, replay, link-down and error completions are left
-- out, and the local home always grants S to a ReadShared from CA-B.

-- A held request or snoop sleeps, and only the event that ends its hold in
-- the RTL wakes it: a freed entry, a retired grant, the end of a
-- back-invalidation, the local home's Comp for a WriteBack or victim, or a
-- snoop leaving the snoop table. The proxy wakes every waiting request of the
-- event's line, and a snoop wakes only on the event of its own hold. A missed
-- wake-up leaves a state with no rule enabled once the caches stop offering
-- work, which is reported as a deadlock. A hold is checked and entered in one
-- step, so the RTL's catch of events that arrive during a lookup is not
-- modelled (the pipeline model covers it). A read that finds no free filter
-- way waits unactivated and wakes on any entry free of its home, where the
-- RTL holds it active and wakes it on a cleared busy mark. The grant table
-- never fills, and the take queue and the link-down wake are left out.

-- The constants below are overridden per run by make model, and the 3-socket
-- runs are cut to keep under five minutes (see model.mk). protocol_3s has one
-- remote line and two filter ways, so it has no back-invalidation.
-- protocol_3s_backinv checks ReadShared, ReadUnique and WriteBack, with local
-- requests to line 0 only, and its third socket asks for line 1 with
-- ReadShared only. That socket sends no ReadUnique and no WriteBack, though a
-- forwarding SnpUnique can still give it E or M and it can write the line.
-- Its reads still back-invalidate a line that the second socket is writing
-- back, and line 1 can have two remote holders, but a remote phase never
-- meets a local-home snoop in this run (protocol_3s covers that).

const
  SOCKETS: 2;
  HOME_OF_ONE: 0;
  FILTER_WAYS: 1;
  LAST_SOCKET_LINE: 2;
  LAST_SOCKET_UNIQUE: 1;
  LOCAL_ADDRS: 2;
  REMOTE_ADDRS: 2;
  ALL_REQUESTS: 1;
  REQ_CREDITS: 1;
  SNP_CREDITS: 1;
  RSP_CREDITS: 1;
  DAT_CREDITS: 1;
  MAX_CREDITS: 1;

type
  Socket: 0..SOCKETS-1;
  Addr: 0..1;
  Value: 0..1;
  Slot: 0..MAX_CREDITS-1;
  Level: 0..MAX_CREDITS;
  CacheState: enum { I, S, E, M };
  Sleep: enum { AWAKE, ON_LINE, ON_WAY, ON_ENTRY, ON_WRITEBACK, ON_GRANT };
  Class: enum { REQ, SNP, RSP, DAT };
  Opcode: enum {
    ReadShared, ReadUnique, CleanUnique, WriteBack, Evict,
    SnpShared, SnpUnique, SnpBackInv,
    Comp, CompData, SnpResp, SnpRespData, CompAck
  };

  Message: record
    op: Opcode;
    addr: Addr;
    state: CacheState;
    value: Value;
    dirty: boolean;
    fwd: boolean;
    target: Socket;
    proxy: boolean;
  end;

  Channel: record
    count: Level;
    slot: array [Slot] of Message;
  end;

  Line: record
    state: CacheState;
    value: Value;
  end;

  Tracker: record
    state: enum { T_IDLE, T_READ, T_WRITEBACK, T_EVICT };
    op: Opcode;
    value: Value;
    bufferGiven: boolean;
    gotData: boolean;
    dataHome: boolean;
    dataState: CacheState;
    dataValue: Value;
    gotComp: boolean;
    compState: CacheState;
  end;

  ProxyEntry: record
    state: enum { P_FREE, P_WAIT, P_BACKINV, P_BACKWB, P_REMOTE, P_HOME, P_SEND };
    op: Opcode;
    value: Value;
    grant: CacheState;
    forwarded: boolean;
    invalidate: array [Socket] of boolean;
    sleep: Sleep;
  end;

  FilterEntry: record
    way: boolean;
    reserved: boolean;
    present: array [Socket] of boolean;
    unique: boolean;
  end;

  Gather: record
    state: enum { G_IDLE, G_HELD, G_OUT };
    op: Opcode;
    send: array [Socket] of boolean;
    wait: array [Socket] of boolean;
    forwarder: Socket;
    forwardTo: Socket;
    kept: CacheState;
    dirty: boolean;
    value: Value;
    forwarded: boolean;
    forwardDirty: boolean;
    unforwarded: boolean;
    sleep: Sleep;
  end;

  HomeNode: record
    memory: Value;
    bridge: CacheState;
    state: enum { H_IDLE, H_WAIT };
    localOp: Opcode;
    request: record
      valid: boolean;
      op: Opcode;
      value: Value;
      owner: Socket;
      ownerAddr: Addr;
    end;
    answer: record
      valid: boolean;
      state: CacheState;
      dirty: boolean;
      value: Value;
    end;
  end;

var
  link: array [Socket] of array [Socket] of array [Class] of Channel;
  cache: array [Socket] of array [Addr] of Line;
  tracker: array [Socket] of array [Addr] of Tracker;
  proxy: array [Socket] of array [Addr] of ProxyEntry;
  filter: array [Addr] of FilterEntry;
  granted: array [Socket] of array [Addr] of boolean;
  localSnoop: array [Addr] of Gather;
  proxySnoop: array [Addr] of Gather;
  home: array [Addr] of HomeNode;
  lastWrite: array [Addr] of Value;
  frozen: boolean;

-- Helpers

function HomeOf(a: Addr): Socket;
begin
  if a = 0 then return 0; else return HOME_OF_ONE; endif;
end;

function Other(a: Addr): Addr;
begin
  if a = 0 then return 1; else return 0; endif;
end;

function Credits(c: Class): Level;
begin
  switch c
  case REQ: return REQ_CREDITS;
  case SNP: return SNP_CREDITS;
  case RSP: return RSP_CREDITS;
  else return DAT_CREDITS;
  endswitch;
end;

function Room(src: Socket; dst: Socket; c: Class): boolean;
begin
  return link[src][dst][c].count < Credits(c);
end;

function ProxyHeld(q: Socket; h: Socket): 0..2;
var n: 0..2;
begin
  n := 0;
  for a: Addr do
    if HomeOf(a) = h & proxy[q][a].state != P_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function ReqRoom(q: Socket; h: Socket): boolean;
begin
  return link[q][h][REQ].count + ProxyHeld(q, h) < REQ_CREDITS;
end;

function IsActive(q: Socket; a: Addr): boolean;
begin
  return proxy[q][a].state != P_FREE & proxy[q][a].state != P_WAIT;
end;

function LineActive(a: Addr): boolean;
begin
  return exists q: Socket do IsActive(q, a) endexists;
end;

function VictimBusy(v: Addr): boolean;
begin
  return HomeOf(Other(v)) = HomeOf(v) &
         exists q: Socket do
           proxy[q][Other(v)].state = P_BACKINV | proxy[q][Other(v)].state = P_BACKWB
         endexists;
end;

function RemotePhase(a: Addr): boolean;
begin
  return VictimBusy(a) | exists q: Socket do proxy[q][a].state = P_REMOTE endexists;
end;

function WaysUsed(h: Socket): 0..2;
var n: 0..2;
begin
  n := 0;
  for a: Addr do
    if HomeOf(a) = h & (filter[a].way | filter[a].reserved) then n := n + 1; endif;
  endfor;
  return n;
end;

function AnyPresent(a: Addr): boolean;
begin
  return exists s: Socket do filter[a].present[s] endexists;
end;

function MaxState(x: CacheState; y: CacheState): CacheState;
begin
  if x = M | y = M then return M; endif;
  if x = E | y = E then return E; endif;
  if x = S | y = S then return S; endif;
  return I;
end;

procedure Send(src: Socket; dst: Socket; c: Class; m: Message);
begin
  if link[src][dst][c].count >= Credits(c) then error "send without a credit"; endif;
  link[src][dst][c].slot[link[src][dst][c].count] := m;
  link[src][dst][c].count := link[src][dst][c].count + 1;
end;

procedure Pop(src: Socket; dst: Socket; c: Class);
var n: Level;
begin
  n := link[src][dst][c].count;
  for i: Slot do
    if i + 1 < n then link[src][dst][c].slot[i] := link[src][dst][c].slot[i + 1]; endif;
  endfor;
  undefine link[src][dst][c].slot[n - 1];
  link[src][dst][c].count := n - 1;
end;

function NewMessage(op: Opcode; a: Addr): Message;
var m: Message;
begin
  undefine m;
  m.op := op;
  m.addr := a;
  m.dirty := false;
  m.fwd := false;
  m.proxy := false;
  return m;
end;

procedure ClearTracker(q: Socket; a: Addr);
begin
  undefine tracker[q][a];
  tracker[q][a].state := T_IDLE;
end;

procedure ClearProxy(q: Socket; a: Addr);
begin
  undefine proxy[q][a];
  proxy[q][a].state := P_FREE;
end;

procedure ClearGather(var g: Gather);
begin
  undefine g;
  g.state := G_IDLE;
end;

procedure ClearRequest(a: Addr);
begin
  undefine home[a].request;
  home[a].request.valid := false;
end;

procedure ClearAnswer(a: Addr);
begin
  undefine home[a].answer;
  home[a].answer.valid := false;
end;

procedure SetLine(s: Socket; a: Addr; st: CacheState; v: Value);
begin
  cache[s][a].state := st;
  if st = I then undefine cache[s][a].value; else cache[s][a].value := v; endif;
end;

-- A request waits for its own socket's CompAck of the line, because the
-- CompAck travels on RSP and the next request can overtake it on REQ.
function LineHeld(q: Socket; a: Addr): boolean;
begin
  return granted[q][a] | LineActive(a) | VictimBusy(a) |
         !(localSnoop[a].state = G_IDLE |
           (localSnoop[a].state = G_OUT & proxy[q][a].op != WriteBack & proxy[q][a].op != Evict &
            filter[a].way & exists s: Socket do s != q & filter[a].present[s] endexists));
end;

-- The model's filter has no busy marks. A way is busy while its line is active.
function WayHeld(q: Socket; a: Addr): boolean;
begin
  return !(proxy[q][a].op = WriteBack | proxy[q][a].op = Evict | filter[a].way |
           WaysUsed(HomeOf(a)) < FILTER_WAYS |
           (HomeOf(Other(a)) = HomeOf(a) & filter[Other(a)].way &
            !LineActive(Other(a)) & !VictimBusy(Other(a))));
end;

-- A held request sleeps until an event of its line, or a freed busy mark
-- when it waits for a way, wakes it.
procedure HoldRequest(q: Socket; a: Addr);
begin
  if LineHeld(q, a) then
    proxy[q][a].sleep := ON_LINE;
  elsif WayHeld(q, a) then
    proxy[q][a].sleep := ON_WAY;
  endif;
end;

-- A local snoop also waits while a proxy WriteBack is with the local home,
-- because its filter-miss answer could reach the home before the WriteBack.
function LocalSnoopHeld(a: Addr): boolean;
begin
  return RemotePhase(a) |
         exists q: Socket do proxy[q][a].state = P_HOME & proxy[q][a].op = WriteBack endexists;
end;

-- A held local snoop sleeps until the table entry ahead of it leaves, or
-- until the local home's Comp for the WriteBack that holds it.
procedure HoldLocalSnoop(a: Addr);
begin
  if LocalSnoopHeld(a) then
    if proxySnoop[a].state != G_IDLE then
      localSnoop[a].sleep := ON_ENTRY;
    else
      localSnoop[a].sleep := ON_WRITEBACK;
    endif;
  endif;
end;

-- A back-invalidation is not sent while a local snoop of its victim is out,
-- or the local snoop's answer could overtake the victim's WriteBack. It
-- sleeps until that snoop leaves the table. A snoop with a target that owes a
-- CompAck for the line sleeps until a grant of the line retires.
procedure HoldGather(var g: Gather; a: Addr);
begin
  if g.state = G_OUT then
    if g.sleep = AWAKE then
      if g.op = SnpBackInv & localSnoop[a].state = G_OUT &
         exists s: Socket do g.send[s] endexists then
        g.sleep := ON_ENTRY;
      elsif exists s: Socket do g.send[s] & granted[s][a] endexists then
        g.sleep := ON_GRANT;
      endif;
    endif;
  endif;
end;

-- Wake-up events

-- Every event is broadcast with its line. The proxy wakes each waiting
-- request of that line whatever holds it, as the RTL compares lines only.
-- Each rule announces its events after its other updates, and a woken entry
-- whose hold has not ended sleeps again at once.
procedure WakeRequests(a: Addr);
begin
  for q: Socket do
    if proxy[q][a].state = P_WAIT then
      proxy[q][a].sleep := AWAKE;
      HoldRequest(q, a);
    endif;
  endfor;
end;

procedure WakeGather(var g: Gather; a: Addr; reason: Sleep; local: boolean);
begin
  if g.state != G_IDLE then
    if g.sleep = reason then
      g.sleep := AWAKE;
      if local & g.state = G_HELD then HoldLocalSnoop(a); endif;
      HoldGather(g, a);
    endif;
  endif;
end;

-- Free an entry and announce its line
procedure FreeProxy(q: Socket; a: Addr);
var writeBack: boolean;
begin
  writeBack := proxy[q][a].op = WriteBack;
  ClearProxy(q, a);
  WakeRequests(a);

  -- Wake requests that wait for a filter way, as a cleared busy mark does
  for r: Socket do
    for b: Addr do
      if HomeOf(b) = HomeOf(a) & proxy[r][b].state = P_WAIT then
        if proxy[r][b].sleep = ON_WAY then
          proxy[r][b].sleep := AWAKE;
          HoldRequest(r, b);
        endif;
      endif;
    endfor;
  endfor;

  if writeBack then WakeGather(localSnoop[a], a, ON_WRITEBACK, true); endif;
end;

-- Take a local snoop out of the table and announce its line
procedure RetireLocalSnoop(a: Addr);
begin
  ClearGather(localSnoop[a]);
  WakeRequests(a);
  WakeGather(proxySnoop[a], a, ON_ENTRY, false);
end;

-- Take a remote phase or back-invalidation out of the table
procedure RetireProxySnoop(a: Addr);
begin
  ClearGather(proxySnoop[a]);
  WakeGather(localSnoop[a], a, ON_ENTRY, true);
end;

-- Only local requesters read CA-B's state, so other lines leave it undefined
procedure SetBridge(a: Addr; st: CacheState);
begin
  if a < LOCAL_ADDRS then home[a].bridge := st; endif;
end;

-- Free the way once no socket is present
procedure Tidy(a: Addr);
begin
  if filter[a].way & !AnyPresent(a) then
    filter[a].way := false;
    filter[a].unique := false;
  endif;
end;

-- Present a home phase to the local home as CA-B
procedure Present(q: Socket; a: Addr; op: Opcode; v: Value; owner: Socket; ownerAddr: Addr);
begin
  if home[a].request.valid then error "second bridge request to the local home"; endif;
  home[a].request.valid := true;
  home[a].request.op := op;
  if op = WriteBack then home[a].request.value := v; endif;
  home[a].request.owner := owner;
  home[a].request.ownerAddr := ownerAddr;
end;

-- Pick the phases of an allocated read from the filter
procedure Decide(q: Socket; a: Addr);
var others: boolean;
    lowest: Socket;
    forwarding: boolean;
begin
  filter[a].present[q] := true;
  others := false;
  lowest := q;
  for s: Socket do
    if s != q & filter[a].present[s] & !others then
      others := true;
      lowest := s;
    endif;
  endfor;

  for s: Socket do proxy[q][a].invalidate[s] := false; endfor;
  if !others then
    if proxy[q][a].op = ReadShared then
      Present(q, a, ReadShared, 0, q, a);
    else
      Present(q, a, ReadUnique, 0, q, a);
    endif;
    proxy[q][a].state := P_HOME;
  else
    ClearGather(proxySnoop[a]);
    if localSnoop[a].state = G_OUT then
      proxySnoop[a].state := G_HELD;
      proxySnoop[a].sleep := ON_ENTRY;
    else
      proxySnoop[a].state := G_OUT;
      proxySnoop[a].sleep := AWAKE;
    endif;
    proxySnoop[a].unforwarded := false;
    proxySnoop[a].forwardTo := q;
    proxySnoop[a].forwarder := lowest;
    proxySnoop[a].dirty := false;
    proxySnoop[a].forwarded := false;
    proxySnoop[a].forwardDirty := false;
    forwarding := proxy[q][a].op = ReadShared | filter[a].unique;
    if proxy[q][a].op = ReadShared & !filter[a].unique then
      proxySnoop[a].op := SnpShared;
    else
      proxySnoop[a].op := SnpUnique;
    endif;
    for s: Socket do
      proxySnoop[a].send[s] := s != q & filter[a].present[s] &
                               (s = lowest | proxySnoop[a].op = SnpUnique);
      proxySnoop[a].wait[s] := proxySnoop[a].send[s];
      proxy[q][a].invalidate[s] := proxySnoop[a].send[s] & proxySnoop[a].op = SnpUnique;
    endfor;
    if !forwarding then
      undefine proxySnoop[a].forwarder;
      undefine proxySnoop[a].forwardTo;
    endif;
    proxy[q][a].state := P_REMOTE;
    HoldGather(proxySnoop[a], a);
  endif;
end;

-- Record a grant as soon as it is decided
procedure Grant(q: Socket; a: Addr);
begin
  if granted[q][a] then error "second grant before CompAck"; endif;
  granted[q][a] := true;
  for s: Socket do
    if proxy[q][a].invalidate[s] then filter[a].present[s] := false; endif;
  endfor;
  undefine proxy[q][a].invalidate;
  filter[a].unique := proxy[q][a].grant = E | proxy[q][a].grant = M;
  proxy[q][a].state := P_SEND;
  HoldGather(localSnoop[a], a);
  HoldGather(proxySnoop[a], a);
end;

-- Give the reserved way to the new line and go on
procedure FinishBackInv(q: Socket; a: Addr);
begin
  filter[a].reserved := false;
  filter[a].way := true;
  for s: Socket do filter[a].present[s] := false; endfor;
  filter[a].unique := false;
  Decide(q, a);
end;

-- Snoop answer reaching the home bridge
procedure Collect(var g: Gather; src: Socket; m: Message);
begin
  if g.state != G_OUT | !g.wait[src] | g.send[src] then error "unexpected snoop answer"; endif;
  g.wait[src] := false;
  -- Only a local-home snoop answers with the kept state
  if !m.proxy then g.kept := MaxState(g.kept, m.state); endif;
  if m.fwd then
    g.forwarded := true;
    g.forwardDirty := m.dirty;
  endif;
  if m.op = SnpRespData then
    if !m.dirty then error "clean snoop data"; endif;
    g.dirty := true;
    g.value := m.value;
  endif;
  -- Remote-phase presence is cleared with the grant
  if m.state = I & !m.proxy & !IsActive(src, m.addr) then
    filter[m.addr].present[src] := false;
  endif;
end;

function Quiet(): boolean;
begin
  return
    (forall src: Socket do forall dst: Socket do forall c: Class do
       link[src][dst][c].count = 0 endforall endforall endforall) &
    (forall s: Socket do forall a: Addr do
       tracker[s][a].state = T_IDLE & proxy[s][a].state = P_FREE & !granted[s][a]
     endforall endforall) &
    (forall a: Addr do
       home[a].state = H_IDLE & !home[a].request.valid & !home[a].answer.valid &
       localSnoop[a].state = G_IDLE & proxySnoop[a].state = G_IDLE
     endforall);
end;

startstate
begin
  undefine link;
  for src: Socket do
    for dst: Socket do
      for c: Class do
        link[src][dst][c].count := 0;
      endfor;
    endfor;
  endfor;

  for a: Addr do
    for s: Socket do
      SetLine(s, a, I, 0);
      ClearTracker(s, a);
      ClearProxy(s, a);
      granted[s][a] := false;
      filter[a].present[s] := false;
    endfor;
    filter[a].way := false;
    filter[a].reserved := false;
    filter[a].unique := false;
    ClearGather(localSnoop[a]);
    ClearGather(proxySnoop[a]);
    undefine home[a];
    home[a].memory := 0;
    SetBridge(a, I);
    home[a].state := H_IDLE;
    ClearRequest(a);
    ClearAnswer(a);
    lastWrite[a] := 0;
  endfor;
  frozen := false;
end;

-- Stop and resume new work

-- Once the caches stop offering work, every state must drain to quiet, so
-- any state with nothing enabled is reported as a deadlock.
rule "stop offering work"
  !frozen
==>
begin
  frozen := true;
end;

rule "resume work"
  frozen & Quiet()
==>
begin
  frozen := false;
end;

-- Cache writes

ruleset s: Socket; a: Addr do
  rule "write"
    !frozen & (cache[s][a].state = E | cache[s][a].state = M)
  ==>
  begin
    cache[s][a].state := M;
    cache[s][a].value := 1 - cache[s][a].value;
    lastWrite[a] := cache[s][a].value;
  end;
endruleset;

-- Remote requesters

ruleset q: Socket; a: Addr; op: Opcode do
  rule "remote request"
    !frozen & q != HomeOf(a) & tracker[q][a].state = T_IDLE & ReqRoom(q, HomeOf(a)) &
    (q != SOCKETS - 1 |
     ((LAST_SOCKET_LINE > 1 | a = LAST_SOCKET_LINE) & (LAST_SOCKET_UNIQUE = 1 | op = ReadShared))) &
    a < REMOTE_ADDRS &
    (ALL_REQUESTS = 1 | op = ReadShared | op = ReadUnique | op = WriteBack) &
    ((op = ReadShared & cache[q][a].state = I) |
     (op = ReadUnique & (cache[q][a].state = I | cache[q][a].state = S)) |
     (op = CleanUnique & cache[q][a].state = S) |
     (op = WriteBack & cache[q][a].state = M) |
     (op = Evict & (cache[q][a].state = S | cache[q][a].state = E)))
  ==>
  var m: Message;
  begin
    m := NewMessage(op, a);
    tracker[q][a].op := op;
    if op = WriteBack then
      m.value := cache[q][a].value;
      tracker[q][a].value := cache[q][a].value;
      tracker[q][a].bufferGiven := false;
      tracker[q][a].state := T_WRITEBACK;
      SetLine(q, a, I, 0);
    elsif op = Evict then
      tracker[q][a].state := T_EVICT;
      SetLine(q, a, I, 0);
    else
      tracker[q][a].state := T_READ;
      tracker[q][a].gotData := false;
      tracker[q][a].gotComp := false;
    endif;
    Send(q, HomeOf(a), REQ, m);
  end;
endruleset;

-- Remote tracker completes a read

ruleset q: Socket; a: Addr do
  rule "tracker completes read"
    tracker[q][a].state = T_READ & tracker[q][a].gotData &
    (tracker[q][a].dataHome | tracker[q][a].gotComp) & Room(q, HomeOf(a), RSP)
  ==>
  var st: CacheState;
  begin
    if tracker[q][a].dataHome & tracker[q][a].gotComp then error "Comp and home CompData for one read"; endif;
    if tracker[q][a].gotComp then st := tracker[q][a].compState; else st := tracker[q][a].dataState; endif;
    if st = I | (tracker[q][a].op != ReadShared & st = S) then error "read granted too little"; endif;
    if tracker[q][a].dataValue != lastWrite[a] then error "read returned stale data"; endif;
    SetLine(q, a, st, tracker[q][a].dataValue);
    Send(q, HomeOf(a), RSP, NewMessage(CompAck, a));
    ClearTracker(q, a);
  end;
endruleset;

-- Local requesters at the home socket

ruleset a: Addr; op: Opcode do
  rule "local request"
    !frozen & home[a].state = H_IDLE & a < LOCAL_ADDRS &
    ((op = ReadShared & cache[HomeOf(a)][a].state = I) |
     (op = ReadUnique & (cache[HomeOf(a)][a].state = I | cache[HomeOf(a)][a].state = S)))
  ==>
  var h: Socket;
  begin
    h := HomeOf(a);
    if home[a].bridge = I | (op = ReadShared & home[a].bridge = S) then
      if home[a].bridge = I then
        SetLine(h, a, E, home[a].memory);
      else
        SetLine(h, a, S, home[a].memory);
      endif;
    else
      if localSnoop[a].state != G_IDLE then error "second local-home snoop"; endif;
      home[a].state := H_WAIT;
      home[a].localOp := op;
      localSnoop[a].state := G_HELD;
      localSnoop[a].sleep := AWAKE;
      if op = ReadShared then localSnoop[a].op := SnpShared; else localSnoop[a].op := SnpUnique; endif;
      HoldLocalSnoop(a);
    endif;
  end;
endruleset;

ruleset a: Addr do
  rule "local evict"
    !frozen & home[a].state = H_IDLE & cache[HomeOf(a)][a].state != I
  ==>
  begin
    if cache[HomeOf(a)][a].state = M then home[a].memory := cache[HomeOf(a)][a].value; endif;
    SetLine(HomeOf(a), a, I, 0);
  end;
endruleset;

-- Local home serves the bridge (CA-B)

ruleset a: Addr do
  rule "home serves bridge request"
    home[a].request.valid & (home[a].state = H_IDLE | home[a].request.op = WriteBack)
  ==>
  var h: Socket;
      q: Socket;
      owner: Addr;
  begin
    h := HomeOf(a);
    q := home[a].request.owner;
    owner := home[a].request.ownerAddr;

    if home[a].request.op = WriteBack then
      home[a].memory := home[a].request.value;
      SetBridge(a, I);
      if proxy[q][owner].state = P_HOME & owner = a then
        proxy[q][owner].grant := I;
        proxy[q][owner].state := P_SEND;
      elsif proxy[q][owner].state = P_BACKWB & owner != a then
        FinishBackInv(q, owner);

        -- The victim's Comp ends the holds on its line
        WakeRequests(a);
        WakeGather(localSnoop[a], a, ON_WRITEBACK, true);
      else
        error "home completion for no proxy entry";
      endif;
    else
      -- The bridge's CompAck goes with the grant, so allocation must be done
      if proxy[q][a].state != P_HOME then error "home grant for no proxy entry"; endif;
      if !filter[a].way | !filter[a].present[q] then error "CompAck before the allocation"; endif;
      if home[a].request.op = ReadShared then
        if cache[h][a].state = M then home[a].memory := cache[h][a].value; endif;
        if cache[h][a].state != I then SetLine(h, a, S, home[a].memory); endif;
        proxy[q][a].grant := S;
        proxy[q][a].value := home[a].memory;
        SetBridge(a, S);
      else
        if cache[h][a].state = M then
          proxy[q][a].grant := M;
          proxy[q][a].value := cache[h][a].value;
        else
          proxy[q][a].grant := E;
          proxy[q][a].value := home[a].memory;
        endif;
        SetLine(h, a, I, 0);
        SetBridge(a, proxy[q][a].grant);
      endif;
      Grant(q, a);
    endif;
    ClearRequest(a);
  end;
endruleset;

ruleset a: Addr do
  rule "home takes snoop answer"
    home[a].state = H_WAIT & home[a].answer.valid
  ==>
  var h: Socket;
  begin
    h := HomeOf(a);
    if home[a].answer.dirty then home[a].memory := home[a].answer.value; endif;
    if home[a].localOp = ReadShared then
      SetLine(h, a, S, home[a].memory);
      home[a].bridge := MaxState(I, home[a].answer.state);
      if home[a].bridge = M | home[a].bridge = E then error "bridge kept E or M after SnpShared"; endif;
    else
      if home[a].answer.state != I then error "bridge kept a copy after SnpUnique"; endif;
      SetLine(h, a, E, home[a].memory);
      home[a].bridge := I;
    endif;
    home[a].state := H_IDLE;
    undefine home[a].localOp;
    ClearAnswer(a);
  end;
endruleset;

-- Inbound proxy

ruleset q: Socket; a: Addr do
  rule "proxy request sleeps"
    proxy[q][a].state = P_WAIT & proxy[q][a].sleep = AWAKE & (LineHeld(q, a) | WayHeld(q, a))
  ==>
  begin
    HoldRequest(q, a);
  end;

  rule "proxy activates"
    proxy[q][a].state = P_WAIT & proxy[q][a].sleep = AWAKE & !LineHeld(q, a) & !WayHeld(q, a)
  ==>
  var v: Addr;
  begin
    undefine proxy[q][a].sleep;
    if proxy[q][a].op = WriteBack | proxy[q][a].op = Evict then
      if !filter[a].present[q] then
        undefine proxy[q][a].value;
        proxy[q][a].grant := I;
        proxy[q][a].state := P_SEND;
      else
        filter[a].present[q] := false;
        filter[a].unique := false;
        Tidy(a);
        if proxy[q][a].op = WriteBack then
          Present(q, a, WriteBack, proxy[q][a].value, q, a);
          undefine proxy[q][a].value;
          proxy[q][a].state := P_HOME;
        else
          proxy[q][a].grant := I;
          proxy[q][a].state := P_SEND;
        endif;
      endif;
    elsif filter[a].way then
      Decide(q, a);
    elsif WaysUsed(HomeOf(a)) < FILTER_WAYS then
      filter[a].way := true;
      filter[a].unique := false;
      Decide(q, a);
    else
      v := Other(a);
      ClearGather(proxySnoop[v]);
      proxySnoop[v].state := G_OUT;
      proxySnoop[v].sleep := AWAKE;
      proxySnoop[v].op := SnpBackInv;
      proxySnoop[v].dirty := false;
      proxySnoop[v].forwarded := false;
      proxySnoop[v].forwardDirty := false;
      for s: Socket do
        proxySnoop[v].send[s] := filter[v].present[s];
        proxySnoop[v].wait[s] := filter[v].present[s];
        filter[v].present[s] := false;
      endfor;
      filter[v].way := false;
      filter[v].unique := false;
      filter[a].reserved := true;
      proxy[q][a].state := P_BACKINV;
      HoldGather(proxySnoop[v], v);
    endif;
  end;
endruleset;

-- Held snoops already sleep, and the guards repeat the holds
ruleset a: Addr; s: Socket do
  rule "proxy sends snoop"
    proxySnoop[a].state = G_OUT & proxySnoop[a].sleep = AWAKE & proxySnoop[a].send[s] &
    !granted[s][a] & (proxySnoop[a].op != SnpBackInv | localSnoop[a].state != G_OUT) &
    Room(HomeOf(a), s, SNP)
  ==>
  var m: Message;
  begin
    m := NewMessage(proxySnoop[a].op, a);
    m.proxy := true;
    if proxySnoop[a].op != SnpBackInv & !isundefined(proxySnoop[a].forwarder) then
      if proxySnoop[a].forwarder = s then
        m.fwd := true;
        m.target := proxySnoop[a].forwardTo;
      endif;
    endif;
    Send(HomeOf(a), s, SNP, m);
    proxySnoop[a].send[s] := false;
  end;
endruleset;

-- Drop the forward of a SnpUnique that waited, because the local snoop may
-- have downgraded the owner after U was read.
ruleset a: Addr do
  rule "remote phase leaves its wait"
    proxySnoop[a].state = G_HELD & proxySnoop[a].sleep = AWAKE
  ==>
  begin
    if localSnoop[a].state = G_OUT then error "remote phase woken while the local snoop is out"; endif;
    if proxySnoop[a].op = SnpUnique & !isundefined(proxySnoop[a].forwarder) then
      undefine proxySnoop[a].forwarder;
      undefine proxySnoop[a].forwardTo;
      proxySnoop[a].unforwarded := true;
    endif;
    proxySnoop[a].state := G_OUT;
    HoldGather(proxySnoop[a], a);
  end;
endruleset;

ruleset a: Addr do
  rule "proxy snoops done"
    proxySnoop[a].state = G_OUT &
    !exists s: Socket do proxySnoop[a].wait[s] endexists
  ==>
  var q: Socket;
      found: boolean;
  begin
    found := false;
    if proxySnoop[a].op = SnpBackInv then
      for r: Socket do
        if proxy[r][Other(a)].state = P_BACKINV then q := r; found := true; endif;
      endfor;
      if !found then error "back-invalidation without an owner"; endif;
      if proxySnoop[a].dirty then
        Present(q, a, WriteBack, proxySnoop[a].value, q, Other(a));
        proxy[q][Other(a)].state := P_BACKWB;
      else
        FinishBackInv(q, Other(a));
      endif;

      -- The end of the back-invalidation wakes the requests of the victim
      RetireProxySnoop(a);
      WakeRequests(a);
    else
      for r: Socket do
        if proxy[r][a].state = P_REMOTE then q := r; found := true; endif;
      endfor;
      if !found then error "remote phase without an owner"; endif;
      if proxySnoop[a].unforwarded & (proxySnoop[a].forwarded | proxySnoop[a].dirty) then
        error "data at Q from a remote phase that waited";
      endif;
      if proxySnoop[a].forwarded then
        proxy[q][a].forwarded := true;
        if proxySnoop[a].op = SnpShared then
          proxy[q][a].grant := S;
        elsif proxySnoop[a].dirty | proxySnoop[a].forwardDirty then
          proxy[q][a].grant := M;
        else
          proxy[q][a].grant := E;
        endif;
        Grant(q, a);
      elsif proxySnoop[a].dirty then
        proxy[q][a].grant := M;
        proxy[q][a].value := proxySnoop[a].value;
        Grant(q, a);
      elsif proxy[q][a].op = ReadShared then
        Present(q, a, ReadShared, 0, q, a);
        proxy[q][a].state := P_HOME;
      else
        Present(q, a, ReadUnique, 0, q, a);
        proxy[q][a].state := P_HOME;
      endif;
      RetireProxySnoop(a);
    endif;
  end;
endruleset;

ruleset q: Socket; a: Addr do
  rule "proxy responds"
    proxy[q][a].state = P_SEND &
    ((proxy[q][a].op != WriteBack & proxy[q][a].op != Evict & !proxy[q][a].forwarded &
      Room(HomeOf(a), q, DAT)) |
     ((proxy[q][a].op = WriteBack | proxy[q][a].op = Evict | proxy[q][a].forwarded) &
      Room(HomeOf(a), q, RSP)))
  ==>
  var m: Message;
  begin
    if proxy[q][a].op = WriteBack | proxy[q][a].op = Evict then
      m := NewMessage(Comp, a);
      m.state := I;
      Send(HomeOf(a), q, RSP, m);
    else
      if proxy[q][a].forwarded then
        m := NewMessage(Comp, a);
        m.state := proxy[q][a].grant;
        Send(HomeOf(a), q, RSP, m);
      else
        m := NewMessage(CompData, a);
        m.state := proxy[q][a].grant;
        m.value := proxy[q][a].value;
        Send(HomeOf(a), q, DAT, m);
      endif;
    endif;
    FreeProxy(q, a);
  end;
endruleset;

-- Snoop engine: local-home snoops of CA-B

ruleset a: Addr do
  rule "snoop engine holds"
    localSnoop[a].state = G_HELD & localSnoop[a].sleep = AWAKE & LocalSnoopHeld(a)
  ==>
  begin
    HoldLocalSnoop(a);
  end;

  rule "snoop engine looks up"
    localSnoop[a].state = G_HELD & localSnoop[a].sleep = AWAKE & !LocalSnoopHeld(a) &
    !home[a].answer.valid
  ==>
  var wb: boolean;
      owner: Socket;
  begin
    wb := false;
    for q: Socket do
      if proxy[q][a].state = P_WAIT & proxy[q][a].op = WriteBack & filter[a].present[q] then
        wb := true;
        owner := q;
      endif;
    endfor;

    if wb then
      home[a].answer.valid := true;
      home[a].answer.state := I;
      home[a].answer.dirty := true;
      home[a].answer.value := proxy[owner][a].value;
      filter[a].present[owner] := false;
      filter[a].unique := false;
      Tidy(a);
      undefine proxy[owner][a].value;
      undefine proxy[owner][a].sleep;
      proxy[owner][a].grant := I;
      proxy[owner][a].state := P_SEND;
      RetireLocalSnoop(a);
    elsif !AnyPresent(a) then
      home[a].answer.valid := true;
      home[a].answer.state := I;
      home[a].answer.dirty := false;
      RetireLocalSnoop(a);
    else
      localSnoop[a].state := G_OUT;
      localSnoop[a].kept := I;
      localSnoop[a].dirty := false;
      localSnoop[a].forwarded := false;
      localSnoop[a].forwardDirty := false;
      for s: Socket do
        localSnoop[a].send[s] := filter[a].present[s];
        localSnoop[a].wait[s] := filter[a].present[s];
      endfor;
      HoldGather(localSnoop[a], a);
    endif;
  end;
endruleset;

ruleset a: Addr; s: Socket do
  rule "snoop engine sends snoop"
    localSnoop[a].state = G_OUT & localSnoop[a].sleep = AWAKE & localSnoop[a].send[s] &
    !granted[s][a] & Room(HomeOf(a), s, SNP)
  ==>
  begin
    Send(HomeOf(a), s, SNP, NewMessage(localSnoop[a].op, a));
    localSnoop[a].send[s] := false;
  end;
endruleset;

ruleset a: Addr do
  rule "snoop engine answers"
    localSnoop[a].state = G_OUT & !home[a].answer.valid &
    !exists s: Socket do localSnoop[a].wait[s] endexists
  ==>
  begin
    home[a].answer.valid := true;
    home[a].answer.state := localSnoop[a].kept;
    home[a].answer.dirty := localSnoop[a].dirty;
    if localSnoop[a].dirty then home[a].answer.value := localSnoop[a].value; endif;
    filter[a].unique := false;
    Tidy(a);
    RetireLocalSnoop(a);
  end;
endruleset;

-- Link receivers

ruleset src: Socket; dst: Socket do
  rule "receive REQ"
    link[src][dst][REQ].count > 0
  ==>
  var m: Message;
  begin
    m := link[src][dst][REQ].slot[0];
    if HomeOf(m.addr) != dst then error "request at the wrong home"; endif;
    if proxy[src][m.addr].state != P_FREE then error "second request for a line from one socket"; endif;
    proxy[src][m.addr].state := P_WAIT;
    proxy[src][m.addr].sleep := AWAKE;
    proxy[src][m.addr].op := m.op;
    if m.op = WriteBack then proxy[src][m.addr].value := m.value; endif;
    proxy[src][m.addr].forwarded := false;
    Pop(src, dst, REQ);

    -- Try the activation holds at once, as the RTL does in its first pass
    HoldRequest(src, m.addr);
  end;

  rule "receive RSP"
    link[src][dst][RSP].count > 0
  ==>
  var m: Message;
  begin
    m := link[src][dst][RSP].slot[0];
    switch m.op
    case Comp:
      switch tracker[dst][m.addr].state
      case T_WRITEBACK, T_EVICT:
        if m.state != I then error "writeback completion with a state"; endif;
        ClearTracker(dst, m.addr);
      case T_READ:
        if tracker[dst][m.addr].gotComp |
           (tracker[dst][m.addr].gotData & tracker[dst][m.addr].dataHome) then
          error "unexpected Comp";
        endif;
        tracker[dst][m.addr].gotComp := true;
        tracker[dst][m.addr].compState := m.state;
      else
        error "Comp for an idle tracker entry";
      endswitch;
    case SnpResp:
      if m.proxy then
        Collect(proxySnoop[m.addr], src, m);
      else
        Collect(localSnoop[m.addr], src, m);
      endif;
    case CompAck:
      if !granted[src][m.addr] then error "CompAck without a grant"; endif;
      granted[src][m.addr] := false;
      WakeRequests(m.addr);
      WakeGather(localSnoop[m.addr], m.addr, ON_GRANT, true);
      WakeGather(proxySnoop[m.addr], m.addr, ON_GRANT, false);
    else
      error "bad RSP opcode";
    endswitch;
    Pop(src, dst, RSP);
  end;

  rule "receive DAT"
    link[src][dst][DAT].count > 0
  ==>
  var m: Message;
  begin
    m := link[src][dst][DAT].slot[0];
    switch m.op
    case CompData:
      if tracker[dst][m.addr].state != T_READ | tracker[dst][m.addr].gotData then
        error "unexpected CompData";
      endif;
      if m.fwd = (src = HomeOf(m.addr)) then error "CompData from the wrong socket"; endif;
      tracker[dst][m.addr].gotData := true;
      tracker[dst][m.addr].dataHome := !m.fwd;
      tracker[dst][m.addr].dataState := m.state;
      tracker[dst][m.addr].dataValue := m.value;
    case SnpRespData:
      if m.proxy then
        Collect(proxySnoop[m.addr], src, m);
      else
        Collect(localSnoop[m.addr], src, m);
      endif;
    else
      error "bad DAT opcode";
    endswitch;
    Pop(src, dst, DAT);
  end;
endruleset;

-- Remote socket answers a snoop

function SnoopHeld(q: Socket; a: Addr): boolean;
begin
  return tracker[q][a].state = T_READ & (tracker[q][a].gotData | tracker[q][a].gotComp);
end;

function SnoopReady(h: Socket; q: Socket): boolean;
var m: Message;
    have: boolean;
    dirty: boolean;
begin
  m := link[h][q][SNP].slot[0];
  if SnoopHeld(q, m.addr) then return false; endif;
  if tracker[q][m.addr].state = T_WRITEBACK then
    have := !tracker[q][m.addr].bufferGiven;
    dirty := have;
  else
    have := cache[q][m.addr].state != I;
    dirty := cache[q][m.addr].state = M;
  endif;
  if m.fwd & have then
    return Room(q, m.target, DAT) & Room(q, h, RSP);
  elsif dirty then
    return Room(q, h, DAT);
  else
    return Room(q, h, RSP);
  endif;
end;

ruleset h: Socket; q: Socket do
  rule "tracker answers snoop"
    link[h][q][SNP].count > 0 & SnoopReady(h, q)
  ==>
  var m: Message;
      a: Addr;
      have: boolean;
      dirty: boolean;
      v: Value;
      was: CacheState;
      answer: Message;
      data: Message;
  begin
    m := link[h][q][SNP].slot[0];
    a := m.addr;
    if h != HomeOf(a) then error "snoop from a socket that is not home"; endif;

    -- Give the writeback buffer's data to the first snoop only. The home that
    -- took it owns the line, and a second copy could overwrite a newer value.
    if tracker[q][a].state = T_WRITEBACK then
      have := !tracker[q][a].bufferGiven;
      dirty := have;
      if have then v := tracker[q][a].value; endif;
      tracker[q][a].bufferGiven := true;
      undefine tracker[q][a].value;
      was := M;
    else
      was := cache[q][a].state;
      have := was != I;
      dirty := was = M;
      if have then v := cache[q][a].value; endif;
    endif;

    answer := NewMessage(SnpResp, a);
    answer.proxy := m.proxy;
    answer.state := I;

    if m.op = SnpShared then
      if m.fwd & dirty then error "forwarding SnpShared met dirty data"; endif;
      if tracker[q][a].state != T_WRITEBACK & have then
        SetLine(q, a, S, v);
        answer.state := S;
      endif;
    else
      if tracker[q][a].state != T_WRITEBACK then SetLine(q, a, I, 0); endif;
    endif;

    if m.fwd & have then
      data := NewMessage(CompData, a);
      data.fwd := true;
      data.value := v;
      if m.op = SnpShared then data.state := S;
      elsif dirty then data.state := M;
      else data.state := E;
      endif;
      Send(q, m.target, DAT, data);
      answer.fwd := true;
      answer.dirty := dirty;
      Send(q, h, RSP, answer);
    elsif dirty then
      answer.op := SnpRespData;
      answer.dirty := true;
      answer.value := v;
      Send(q, h, DAT, answer);
    else
      Send(q, h, RSP, answer);
    endif;
    Pop(h, q, SNP);
  end;
endruleset;

-- Properties

invariant "single writer"
  forall a: Addr do forall s: Socket do
    (cache[s][a].state = E | cache[s][a].state = M) ->
      forall r: Socket do r != s -> cache[r][a].state = I endforall
  endforall endforall;

invariant "data"
  forall a: Addr do forall s: Socket do
    cache[s][a].state != I -> cache[s][a].value = lastWrite[a]
  endforall endforall;

invariant "filter inclusion"
  forall a: Addr do forall s: Socket do
    (s != HomeOf(a) & cache[s][a].state != I) ->
      (filter[a].present[s] |
       (proxySnoop[a].state = G_OUT & proxySnoop[a].op = SnpBackInv & proxySnoop[a].wait[s]))
  endforall endforall;

invariant "unique bit"
  forall a: Addr do forall s: Socket do
    (s != HomeOf(a) & (cache[s][a].state = E | cache[s][a].state = M) &
     !IsActive(s, a) & proxySnoop[a].state = G_IDLE) -> filter[a].unique
  endforall endforall;

-- Every quiet state has a stopped twin, so checking only those loses nothing
invariant "memory"
  (frozen & Quiet()) ->
    forall a: Addr do
      (forall s: Socket do cache[s][a].state != M endforall) -> home[a].memory = lastWrite[a]
    endforall;

-- Every hold that a snoop meets starts with a step that puts it to sleep
invariant "held snoops sleep"
  forall a: Addr do
    (localSnoop[a].state = G_OUT ->
       (localSnoop[a].sleep = AWAKE ->
          !exists s: Socket do localSnoop[a].send[s] & granted[s][a] endexists)) &
    (proxySnoop[a].state = G_OUT ->
       (proxySnoop[a].sleep = AWAKE ->
          !exists s: Socket do
            proxySnoop[a].send[s] &
            (granted[s][a] | (proxySnoop[a].op = SnpBackInv & localSnoop[a].state = G_OUT))
          endexists))
  endforall;
