-- Maunder-CCB filter, proxy and snoop-engine pipeline model

-- One rule is one clock cycle. Every read is presented to the local home when
-- it becomes active, as in the 2S build, and its grant may return before or
-- after the filter allocation. 4S remote phases and WriteBacks are left out
-- (the message model covers them), and every local-home snoop is SnpUnique.
-- Read-modify-write requesters are served in a fixed priority (snoop-engine
-- updates, then back-invalidation finishes, then releases, then proxy entries
-- by index).

-- A held request or snoop sleeps, and only the event that ends its hold in
-- the RTL wakes it. A waiting request wakes on any event of its line (a freed
-- entry, a retired grant, the end of a back-invalidation or a local snoop
-- leaving the table), and on any retired grant when it waits for a grant
-- entry. A read that finds no eligible victim stays active with its grant
-- entry and wakes when a RELEASE clears a busy mark. A local snoop held by a
-- back-invalidation wakes when that back-invalidation's answers are in, a
-- snoop held for a CompAck wakes on a retired grant of its line, and a
-- back-invalidation held behind a local snoop wakes when that entry is free
-- or held itself. Events of the cycle in which an entry decides to sleep wake
-- it too, as the RTL catches events during a lookup. A missed wake-up leaves
-- a state that every cycle repeats once inputs stop, which is reported as a
-- deadlock. A victim is busy until its back-invalidation's answers are in,
-- not until the FINISH write, as in the RTL. The filter's free port, the
-- lookup pause, the take queue and link-down are left out.

-- With two remote sockets the second one reads line 0 only and never evicts
-- it, and local-home snoops are limited to line 0 by make model, to keep the
-- run under five minutes.

const
  REMOTES: 2;
  LINES: 3;
  SNOOP_RESERVED: 1;
  OTHER_SOCKET_LINES: 1;
  SNOOP_LINES: 3;

type
  Remote: 0..REMOTES-1;
  Line: 0..LINES-1;
  WayIndex: 0..1;
  ProxyIndex: 0..1;
  GrantIndex: 0..1;
  SnoopIndex: 0..1;
  Age: 0..7;

  Way: record
    valid: boolean;
    tag: Line;
    present: array [Remote] of boolean;
    reserved: boolean;
    busy: boolean;
  end;

  FilterSet: record
    way: array [WayIndex] of Way;
    lru: WayIndex;
  end;

  Access: enum { A_ALLOC, A_EVICT, A_FINISH, A_RELEASE, A_CLEAR };

  Stage: record
    valid: boolean;
    kind: Access;
    owner: 0..1;
    contents: FilterSet;
  end;

  Buffer: record
    valid: boolean;
    contents: FilterSet;
  end;

  ProxyEntry: record
    state: enum { P_FREE, P_WAIT, P_ALLOC, P_RETRY, P_BIQUEUE, P_BACKINV, P_FINISH,
                  P_FINISHING, P_HOME, P_RELEASE, P_RELEASING };
    socket: Remote;
    line: Line;
    evict: boolean;
    victim: Line;
    victimPresent: array [Remote] of boolean;
    slot: GrantIndex;
    granted: boolean;
    asleep: boolean;
    grantWait: boolean;
    waitEntry: SnoopIndex;
  end;

  GrantEntry: record
    valid: boolean;
    reserved: boolean;
    socket: Remote;
    line: Line;
  end;

  SnoopEntry: record
    state: enum { S_FREE, S_READ, S_COMPARE, S_ANSWER, S_HOLD, S_OUT,
                  S_CLEAR, S_CLEARING, S_BACKINV };
    local: boolean;
    line: Line;
    owner: ProxyIndex;
    contents: FilterSet;
    target: array [Remote] of boolean;
    sent: array [Remote] of boolean;
    age: Age;
    held: boolean;
    asleep: boolean;
  end;

  SnoopTable: array [SnoopIndex] of SnoopEntry;
  ProxyTable: array [ProxyIndex] of ProxyEntry;
  GrantTable: array [GrantIndex] of GrantEntry;

var
  ram: FilterSet;
  compare: Stage;
  write: Buffer;
  writeBuffer: Buffer;
  committed: FilterSet;
  proxy: ProxyTable;
  grant: GrantTable;
  snoop: SnoopTable;
  holds: array [Remote] of array [Line] of boolean;
  frozen: boolean;

-- Helpers

procedure ClearProxy(p: ProxyIndex);
begin
  undefine proxy[p];
  proxy[p].state := P_FREE;
end;

procedure ClearSnoop(e: SnoopIndex);
begin
  undefine snoop[e];
  snoop[e].state := S_FREE;
end;

procedure ClearStage(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

procedure ClearBuffer(var b: Buffer);
begin
  undefine b;
  b.valid := false;
end;

function EmptyWay(): Way;
var w: Way;
begin
  undefine w;
  w.valid := false;
  w.reserved := false;
  w.busy := false;
  for s: Remote do w.present[s] := false; endfor;
  return w;
end;

function SameSet(x: FilterSet; y: FilterSet): boolean;
begin
  if x.lru != y.lru then return false; endif;
  for w: WayIndex do
    if x.way[w].valid != y.way[w].valid | x.way[w].reserved != y.way[w].reserved |
       x.way[w].busy != y.way[w].busy then return false; endif;
    if x.way[w].valid | x.way[w].reserved then
      if x.way[w].tag != y.way[w].tag then return false; endif;
      for s: Remote do
        if x.way[w].present[s] != y.way[w].present[s] then return false; endif;
      endfor;
    endif;
  endfor;
  return true;
end;

function Hit(x: FilterSet; l: Line; w: WayIndex): boolean;
begin
  return x.way[w].valid & x.way[w].tag = l;
end;

function AnyPresentWay(v: Way): boolean;
begin
  return exists s: Remote do v.present[s] endexists;
end;

function ProxyActive(p: ProxyEntry): boolean;
begin
  return p.state != P_FREE & p.state != P_WAIT;
end;

function Presented(p: ProxyEntry): boolean;
begin
  return ProxyActive(p) & !p.evict & !p.granted &
         p.state != P_RELEASE & p.state != P_RELEASING;
end;

-- The victim stays busy until its back-invalidation ends, as in the RTL
function VictimBusy(p: ProxyEntry; l: Line): boolean;
begin
  return (p.state = P_BIQUEUE | p.state = P_BACKINV) & p.victim = l;
end;

-- Send CompData to the requester and CompAck to the local home
procedure Complete(p: ProxyIndex);
begin
  holds[proxy[p].socket][proxy[p].line] := true;
  proxy[p].state := P_RELEASE;
end;

-- The local home has granted a read of line l and has no CompAck yet
function AckPending(l: Line): boolean;
begin
  return exists p: ProxyIndex do
           ProxyActive(proxy[p]) & proxy[p].line = l & !proxy[p].evict & proxy[p].granted &
           proxy[p].state != P_RELEASE & proxy[p].state != P_RELEASING
         endexists;
end;

function LocalSnoops(t: SnoopTable): 0..2;
var n: 0..2;
begin
  n := 0;
  for e: SnoopIndex do
    if t[e].state != S_FREE & t[e].local then n := n + 1; endif;
  endfor;
  return n;
end;

function Quiet(): boolean;
begin
  return !compare.valid & !write.valid & !writeBuffer.valid &
         (forall p: ProxyIndex do proxy[p].state = P_FREE endforall) &
         (forall g: GrantIndex do !grant[g].valid endforall) &
         (forall e: SnoopIndex do snoop[e].state = S_FREE endforall);
end;

-- A response that can return this cycle
function EventReady(event: 1..6): boolean;
begin
  switch event
  case 1, 2:
    return Presented(proxy[event - 1]) &
           !(exists e: SnoopIndex do
               snoop[e].state != S_FREE & snoop[e].local & snoop[e].line = proxy[event - 1].line
             endexists);
  case 3, 4:
    return grant[event - 3].valid;
  else
    return (snoop[event - 5].state = S_OUT | snoop[event - 5].state = S_BACKINV) &
           forall s: Remote do snoop[event - 5].target[s] -> snoop[event - 5].sent[s] endforall;
  endswitch;
end;

startstate
begin
  for w: WayIndex do ram.way[w] := EmptyWay(); endfor;
  ram.lru := 0;
  committed := ram;
  ClearStage(compare);
  ClearBuffer(write);
  ClearBuffer(writeBuffer);
  for p: ProxyIndex do ClearProxy(p); endfor;
  for g: GrantIndex do
    undefine grant[g];
    grant[g].valid := false;
    grant[g].reserved := false;
  endfor;
  for e: SnoopIndex do ClearSnoop(e); endfor;
  for s: Remote do
    for l: Line do holds[s][l] := false; endfor;
  endfor;
  frozen := false;
end;

-- Stop and resume inputs

-- Once inputs stop, responses return at once, so a state whose every cycle
-- leaves it unchanged is reported as a deadlock.
rule "stop inputs"
  !frozen
==>
begin
  frozen := true;
end;

rule "resume inputs"
  frozen & Quiet()
==>
begin
  frozen := false;
end;

-- One clock cycle with its inputs: a remote request (socket REMOTES is none),
-- a local-home snoop (line LINES is none) and one returning response.

ruleset requester: 0..REMOTES; requestLine: Line; evictIn: boolean;
        snoopLine: 0..LINES; event: 0..6 do
  rule "cycle"
    -- Cheap and selective terms first, because every instance is tried in every state
    (requester = REMOTES -> (requestLine = 0 & !evictIn)) &
    (requester != REMOTES -> (requester = 0 | (requestLine < OTHER_SOCKET_LINES & !evictIn))) &
    (snoopLine != LINES -> snoopLine < SNOOP_LINES) &
    (event != 0 -> EventReady(event)) &
    (frozen -> (requester = REMOTES & snoopLine = LINES)) &
    (requester != REMOTES ->
      (holds[requester][requestLine] = evictIn &
       (exists p: ProxyIndex do proxy[p].state = P_FREE endexists) &
       !(exists p: ProxyIndex do
           proxy[p].state != P_FREE & proxy[p].socket = requester & proxy[p].line = requestLine
         endexists))) &
    -- The local home snoops a line only after the bridge's CompAck for it
    (snoopLine != LINES ->
      (!AckPending(snoopLine) &
       ((event = 1 | event = 2) ->
         (proxy[event - 1].state = P_FREE | proxy[event - 1].state = P_HOME |
          proxy[event - 1].line != snoopLine)) &
       LocalSnoops(snoop) < 2 - SNOOP_RESERVED &
       !(exists e: SnoopIndex do
           snoop[e].state != S_FREE & snoop[e].local & snoop[e].line = snoopLine
         endexists))) &
    (frozen & event = 0 -> !exists x: 1..6 do EventReady(x) endexists)
  ==>
  var oldProxy: ProxyTable;
      oldSnoop: SnoopTable;
      oldGrant: GrantTable;
      oldRam: FilterSet;
      oldCommitted: FilterSet;
      oldCompare: Stage;
      oldWrite: Buffer;
      oldWriteBuffer: Buffer;
      bankBySnoop: boolean;
      pipelineEmpty: boolean;
      issued: boolean;
      next: FilterSet;
      owner: ProxyIndex;
      l: Line;
      s: Remote;
      found: boolean;
      victim: WayIndex;
      eligible: array [WayIndex] of boolean;
      placed: boolean;
      free: boolean;
      held: array [ProxyIndex] of boolean;
      wakeLine: array [Line] of boolean;
      backInvDone: array [Line] of boolean;
      grantRetired: array [Line] of boolean;
      anyGrantRetired: boolean;
      markCleared: boolean;
  begin
    for x: Line do
      wakeLine[x] := false;
      backInvDone[x] := false;
      grantRetired[x] := false;
    endfor;
    anyGrantRetired := false;
    markCleared := false;
    oldProxy := proxy;
    oldSnoop := snoop;
    oldGrant := grant;
    oldRam := ram;
    oldCommitted := committed;
    oldCompare := compare;
    oldWrite := write;
    oldWriteBuffer := writeBuffer;
    bankBySnoop := exists e: SnoopIndex do oldSnoop[e].state = S_READ endexists;
    pipelineEmpty := !oldCompare.valid & !oldWrite.valid & !oldWriteBuffer.valid;

    -- Write stage and write buffer
    if oldWrite.valid then
      if oldWriteBuffer.valid then error "write with the write buffer full"; endif;
      if bankBySnoop then
        writeBuffer := oldWrite;
      else
        ram := oldWrite.contents;
      endif;
      ClearBuffer(write);
    elsif oldWriteBuffer.valid & !bankBySnoop then
      ram := oldWriteBuffer.contents;
      ClearBuffer(writeBuffer);
    endif;

    -- Snoop lookup reads the newest contents
    for e: SnoopIndex do
      if oldSnoop[e].state = S_READ then
        if oldWrite.valid then
          snoop[e].contents := oldWrite.contents;
        elsif oldWriteBuffer.valid then
          snoop[e].contents := oldWriteBuffer.contents;
        else
          snoop[e].contents := oldRam;
        endif;
        if !SameSet(snoop[e].contents, oldCommitted) then error "snoop lookup read a stale set"; endif;
        snoop[e].state := S_COMPARE;
      endif;
    endfor;

    -- Compare stage decides and writes
    if oldCompare.valid then
      if !SameSet(oldCompare.contents, oldCommitted) then error "decision on a stale set"; endif;
      next := oldCompare.contents;
      owner := oldCompare.owner;
      switch oldCompare.kind
      case A_ALLOC:
        l := oldProxy[owner].line;
        s := oldProxy[owner].socket;
        found := false;
        for w: WayIndex do
          if !found & Hit(next, l, w) then
            found := true;
            next.way[w].present[s] := true;
            next.way[w].busy := true;
            next.lru := 1 - w;
          endif;
        endfor;
        for w: WayIndex do
          if !found & !next.way[w].valid & !next.way[w].reserved then
            found := true;
            next.way[w] := EmptyWay();
            next.way[w].valid := true;
            next.way[w].tag := l;
            next.way[w].present[s] := true;
            next.way[w].busy := true;
            next.lru := 1 - w;
          endif;
        endfor;
        if found & oldProxy[owner].granted then
          Complete(owner);
        elsif found then
          proxy[owner].state := P_HOME;
        else
          for w: WayIndex do
            eligible[w] := next.way[w].valid & !next.way[w].busy & !next.way[w].reserved;
          endfor;
          if eligible[next.lru] then
            victim := next.lru;
            found := true;
          elsif eligible[1 - next.lru] then
            victim := 1 - next.lru;
            found := true;
          endif;
          if found then
            proxy[owner].victim := next.way[victim].tag;
            proxy[owner].victimPresent := next.way[victim].present;
            next.way[victim] := EmptyWay();
            next.way[victim].reserved := true;
            next.way[victim].tag := l;
            next.way[victim].busy := true;
            next.lru := 1 - victim;
            proxy[owner].state := P_BIQUEUE;
            proxy[owner].asleep := false;
          else
            -- Sleep until a busy mark is cleared
            proxy[owner].state := P_RETRY;
            proxy[owner].asleep := true;
          endif;
        endif;
      case A_EVICT:
        l := oldProxy[owner].line;
        s := oldProxy[owner].socket;
        for w: WayIndex do
          if Hit(next, l, w) then
            next.way[w].present[s] := false;
            if !AnyPresentWay(next.way[w]) & !next.way[w].busy then next.way[w] := EmptyWay(); endif;
          endif;
        endfor;
        ClearProxy(owner);
        wakeLine[l] := true;
      case A_FINISH:
        l := oldProxy[owner].line;
        found := false;
        for w: WayIndex do
          if next.way[w].reserved & next.way[w].tag = l then
            found := true;
            next.way[w].reserved := false;
            next.way[w].valid := true;
            next.way[w].present[oldProxy[owner].socket] := true;
          endif;
        endfor;
        if !found then error "reserved way lost"; endif;
        if oldProxy[owner].granted then
          Complete(owner);
        else
          proxy[owner].state := P_HOME;
        endif;
      case A_RELEASE:
        l := oldProxy[owner].line;
        for w: WayIndex do
          if Hit(next, l, w) then
            next.way[w].busy := false;
            if !AnyPresentWay(next.way[w]) then next.way[w] := EmptyWay(); endif;
          endif;
        endfor;
        ClearProxy(owner);
        wakeLine[l] := true;
        markCleared := true;
      case A_CLEAR:
        l := oldSnoop[owner].line;
        for w: WayIndex do
          if Hit(next, l, w) then
            for r: Remote do
              if oldSnoop[owner].target[r] &
                 !(exists p: ProxyIndex do
                     ProxyActive(oldProxy[p]) & oldProxy[p].socket = r & oldProxy[p].line = l
                   endexists) then
                next.way[w].present[r] := false;
              endif;
            endfor;
            if !AnyPresentWay(next.way[w]) & !next.way[w].busy then next.way[w] := EmptyWay(); endif;
          endif;
        endfor;
        ClearSnoop(owner);
        wakeLine[l] := true;
      endswitch;
      committed := next;
      write.valid := true;
      write.contents := next;
      ClearStage(compare);
    endif;

    -- Put held requests to sleep, whether or not the pipeline is free
    for p: ProxyIndex do
      held[p] := false;
      if oldProxy[p].state = P_WAIT & !oldProxy[p].asleep then
        if (exists q: ProxyIndex do
              q != p & ProxyActive(oldProxy[q]) & oldProxy[q].line = oldProxy[p].line
            endexists) |
           (exists q: ProxyIndex do VictimBusy(oldProxy[q], oldProxy[p].line) endexists) |
           (exists e: SnoopIndex do
              oldSnoop[e].state != S_FREE & oldSnoop[e].local & oldSnoop[e].line = oldProxy[p].line
            endexists) |
           (exists g: GrantIndex do
              oldGrant[g].valid & oldGrant[g].socket = oldProxy[p].socket &
              oldGrant[g].line = oldProxy[p].line
            endexists) then
          held[p] := true;
          proxy[p].asleep := true;
          proxy[p].grantWait := false;
        elsif !oldProxy[p].evict &
              !exists g: GrantIndex do !oldGrant[g].valid & !oldGrant[g].reserved endexists then
          held[p] := true;
          proxy[p].asleep := true;
          proxy[p].grantWait := true;
        endif;
      endif;
    endfor;

    -- Issue one read-modify-write when the set has none in flight
    issued := false;
    if pipelineEmpty & !bankBySnoop then
      for e: SnoopIndex do
        if !issued & oldSnoop[e].state = S_CLEAR then
          issued := true;
          compare.kind := A_CLEAR;
          compare.owner := e;
          snoop[e].state := S_CLEARING;
        endif;
      endfor;
      for p: ProxyIndex do
        if !issued & oldProxy[p].state = P_FINISH then
          issued := true;
          compare.kind := A_FINISH;
          compare.owner := p;
          proxy[p].state := P_FINISHING;
        endif;
      endfor;
      for p: ProxyIndex do
        if !issued & oldProxy[p].state = P_RELEASE then
          issued := true;
          compare.kind := A_RELEASE;
          compare.owner := p;
          proxy[p].state := P_RELEASING;
        endif;
      endfor;
      for p: ProxyIndex do
        if !issued & oldProxy[p].state = P_RETRY & !oldProxy[p].asleep then
          issued := true;
          compare.kind := A_ALLOC;
          compare.owner := p;
          proxy[p].state := P_ALLOC;
          undefine proxy[p].asleep;
        endif;
      endfor;
      for p: ProxyIndex do
        if !issued & oldProxy[p].state = P_WAIT & !oldProxy[p].asleep & !held[p] then
          issued := true;
          undefine proxy[p].asleep;
          undefine proxy[p].grantWait;
          if oldProxy[p].evict then
            compare.kind := A_EVICT;
          else
            -- Reserve the grant entry now, because the read goes to the local
            -- home at once and its grant can return before the allocation ends.
            compare.kind := A_ALLOC;
            placed := false;
            for g: GrantIndex do
              if !placed & !oldGrant[g].valid & !oldGrant[g].reserved then
                placed := true;
                grant[g].reserved := true;
                proxy[p].slot := g;
              endif;
            endfor;
          endif;
          compare.owner := p;
          proxy[p].state := P_ALLOC;
        endif;
      endfor;
      if issued then
        compare.valid := true;
        compare.contents := oldRam;
      endif;
    endif;

    -- Snoop compare, answer and holds
    for e: SnoopIndex do
      if oldSnoop[e].state != S_FREE then l := oldSnoop[e].line; endif;
      switch oldSnoop[e].state
      case S_COMPARE:
        -- Check the back-invalidation hold before a miss answer, because a
        -- victim's presence lives only in its proxy entry.
        found := false;
        for w: WayIndex do
          if Hit(oldSnoop[e].contents, l, w) & AnyPresentWay(oldSnoop[e].contents.way[w]) then
            found := true;
            snoop[e].target := oldSnoop[e].contents.way[w].present;
          endif;
        endfor;
        if exists q: ProxyIndex do VictimBusy(oldProxy[q], l) endexists then
          snoop[e].state := S_HOLD;
          snoop[e].held := true;
          snoop[e].asleep := true;
          undefine snoop[e].age;
          undefine snoop[e].target;
        elsif !found then
          snoop[e].state := S_ANSWER;
        else
          snoop[e].state := S_OUT;
          snoop[e].asleep := false;
          for r: Remote do snoop[e].sent[r] := false; endfor;
        endif;
        undefine snoop[e].contents;
      case S_ANSWER:
        if !oldSnoop[e].held & oldSnoop[e].age > 3 then error "filter miss answered late"; endif;
        for r: Remote do
          if holds[r][l] then error "filter miss for a line held remotely"; endif;
        endfor;
        ClearSnoop(e);
        wakeLine[l] := true;
      case S_HOLD:
        if !oldSnoop[e].asleep then
          snoop[e].state := S_READ;
          undefine snoop[e].asleep;
        endif;
      case S_OUT, S_BACKINV:
        -- Hold the whole snoop while any socket it targets owes a CompAck
        if !oldSnoop[e].asleep then
          if exists r: Remote do
               oldSnoop[e].target[r] & !oldSnoop[e].sent[r] &
               exists g: GrantIndex do
                 oldGrant[g].valid & oldGrant[g].socket = r & oldGrant[g].line = l
               endexists
             endexists then
            snoop[e].asleep := true;
          else
            for r: Remote do
              if oldSnoop[e].target[r] then snoop[e].sent[r] := true; endif;
            endfor;
          endif;
        endif;
      else
      endswitch;
      if (snoop[e].state = S_READ | snoop[e].state = S_COMPARE | snoop[e].state = S_ANSWER) &
         !snoop[e].held then
        snoop[e].age := snoop[e].age + 1;
      endif;
    endfor;

    -- Proxy entries that need a table slot
    for p: ProxyIndex do
      switch oldProxy[p].state
      case P_BIQUEUE:
        -- Hold the back-invalidation while a local snoop of the victim that
        -- is not itself held is in the table, so its answer goes first. It
        -- sleeps until that entry is free or held.
        placed := oldProxy[p].asleep;
        for e: SnoopIndex do
          if !placed & oldSnoop[e].state != S_FREE & oldSnoop[e].state != S_HOLD &
             oldSnoop[e].local & oldSnoop[e].line = oldProxy[p].victim then
            placed := true;
            proxy[p].asleep := true;
            proxy[p].waitEntry := e;
          endif;
        endfor;
        for e: SnoopIndex do
          if !placed & oldSnoop[e].state = S_FREE & snoop[e].state = S_FREE then
            placed := true;
            snoop[e].state := S_BACKINV;
            snoop[e].local := false;
            snoop[e].line := oldProxy[p].victim;
            snoop[e].owner := p;
            snoop[e].target := oldProxy[p].victimPresent;
            snoop[e].asleep := false;
            for r: Remote do snoop[e].sent[r] := false; endfor;
            proxy[p].state := P_BACKINV;
            undefine proxy[p].asleep;
          endif;
        endfor;
      else
      endswitch;
    endfor;

    -- Returning responses
    switch event
    case 1, 2:
      owner := event - 1;
      grant[proxy[owner].slot].valid := true;
      grant[proxy[owner].slot].reserved := false;
      grant[proxy[owner].slot].socket := proxy[owner].socket;
      grant[proxy[owner].slot].line := proxy[owner].line;
      undefine proxy[owner].slot;
      proxy[owner].granted := true;
      if proxy[owner].state = P_HOME then Complete(owner); endif;
    case 3, 4:
      grantRetired[grant[event - 3].line] := true;
      wakeLine[grant[event - 3].line] := true;
      anyGrantRetired := true;
      grant[event - 3].valid := false;
      undefine grant[event - 3].socket;
      undefine grant[event - 3].line;
    case 5, 6:
      for r: Remote do
        if snoop[event - 5].target[r] then holds[r][snoop[event - 5].line] := false; endif;
      endfor;
      if snoop[event - 5].local then
        snoop[event - 5].state := S_CLEAR;
        undefine snoop[event - 5].sent;
      else
        backInvDone[snoop[event - 5].line] := true;
        wakeLine[snoop[event - 5].line] := true;
        proxy[snoop[event - 5].owner].state := P_FINISH;
        undefine proxy[snoop[event - 5].owner].victim;
        undefine proxy[snoop[event - 5].owner].victimPresent;
        ClearSnoop(event - 5);
      endif;
    else
    endswitch;

    -- New inputs
    if requester != REMOTES then
      placed := false;
      for p: ProxyIndex do
        if !placed & oldProxy[p].state = P_FREE & proxy[p].state = P_FREE then
          placed := true;
          proxy[p].state := P_WAIT;
          proxy[p].socket := requester;
          proxy[p].line := requestLine;
          proxy[p].evict := evictIn;
          proxy[p].granted := false;
          proxy[p].asleep := false;
        endif;
      endfor;
      if evictIn then holds[requester][requestLine] := false; endif;
    endif;

    if snoopLine != LINES then
      placed := false;
      for e: SnoopIndex do
        if !placed & oldSnoop[e].state = S_FREE & snoop[e].state = S_FREE then
          placed := true;
          snoop[e].state := S_READ;
          snoop[e].local := true;
          snoop[e].line := snoopLine;
          snoop[e].age := 1;
          snoop[e].held := false;
        endif;
      endfor;
      if !placed then error "no snoop entry for a local snoop"; endif;
    endif;

    -- Deliver this cycle's wake-up events, also to entries that decided to
    -- sleep in this cycle, as the RTL catches events during a lookup
    for p: ProxyIndex do
      switch proxy[p].state
      case P_WAIT:
        if proxy[p].asleep then
          if wakeLine[proxy[p].line] | (proxy[p].grantWait & anyGrantRetired) then
            proxy[p].asleep := false;
            undefine proxy[p].grantWait;
          endif;
        endif;
      case P_RETRY:
        if markCleared then proxy[p].asleep := false; endif;
      case P_BIQUEUE:
        if proxy[p].asleep then
          if snoop[proxy[p].waitEntry].state = S_FREE | snoop[proxy[p].waitEntry].state = S_HOLD then
            proxy[p].asleep := false;
            undefine proxy[p].waitEntry;
          endif;
        endif;
      else
      endswitch;
    endfor;
    for e: SnoopIndex do
      switch snoop[e].state
      case S_HOLD:
        if backInvDone[snoop[e].line] then snoop[e].asleep := false; endif;
      case S_OUT, S_BACKINV:
        if grantRetired[snoop[e].line] then snoop[e].asleep := false; endif;
      else
      endswitch;
    endfor;
  end;
endruleset;

-- Properties

invariant "inclusion"
  forall r: Remote do forall l: Line do
    holds[r][l] ->
      ((exists w: WayIndex do
          committed.way[w].valid & committed.way[w].tag = l & committed.way[w].present[r]
        endexists) |
       (exists p: ProxyIndex do
          (proxy[p].state = P_BIQUEUE | proxy[p].state = P_BACKINV) &
          proxy[p].victim = l & proxy[p].victimPresent[r]
        endexists))
  endforall endforall;

invariant "snoop never meets an unacknowledged grant"
  forall e: SnoopIndex do forall r: Remote do forall g: GrantIndex do
    ((snoop[e].state = S_OUT | snoop[e].state = S_BACKINV) & snoop[e].sent[r] &
     grant[g].valid) ->
      !(grant[g].socket = r & grant[g].line = snoop[e].line)
  endforall endforall endforall;

invariant "local snoop never runs beside a back-invalidation"
  forall e: SnoopIndex do forall f: SnoopIndex do
    (snoop[e].state = S_OUT & snoop[e].local & snoop[f].state = S_BACKINV) ->
      snoop[e].line != snoop[f].line
  endforall endforall;

invariant "one way per line"
  forall l: Line do
    !(committed.way[0].valid & committed.way[1].valid &
      committed.way[0].tag = l & committed.way[1].tag = l)
  endforall;
