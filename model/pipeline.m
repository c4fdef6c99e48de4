-- Key table pipelines and the block table read-modify-write, cycle by cycle

-- Part 1 is the digest table, part 2 the hazard table, part 3 the block table behind the cache.
const
  Part: 1;
  ForwardAcquire: true;
  ForwardRelease: true;
  LineLock: true;
  WriteDelay: 2;
  TagCount: 3;
  KeyCount: 2;
  Rounds: 2;
  BlockCount: 2;
  CountLimit: 3;
  CacheDepth: 3;

type
  Tag: 1..TagCount;
  TagRef: 0..TagCount;
  Key: 1..KeyCount;
  Stage: 1..WriteDelay;
  Block: 1..BlockCount;
  RefCount: 0..CountLimit;
  CacheSlot: 0..CacheDepth - 1;
  CacheFill: 0..CacheDepth;
  Arrival: 0..Rounds * TagCount;

  TableOp: enum { Acquire, Release };

  PipeEntry: record
    valid: boolean;
    op: TableOp;
    tag: Tag;
    key: Key;
    link: TagRef;
  end;

  TableEntry: record
    valid: boolean;
    key: Key;
    prev: TagRef;
  end;

  UserState: enum { Ready, Issued, Holding, Releasing, Finished };

  User: record
    state: UserState;
    key: Key;
    rounds: 0..Rounds;
    arrival: Arrival;
  end;

  BlockOp: enum { Pin, Decrement };
  RmwState: enum { RmwIdle, RmwLockWait, RmwReadWait, RmwModify, RmwDone };
  CacheOp: enum { LineRead, LineWrite };
  Line: array [Block] of RefCount;

  CacheRequest: record
    op: CacheOp;
    tag: Tag;
    line: Line;
  end;

  Rmw: record
    state: RmwState;
    op: BlockOp;
    block: Block;
    line: Line;
  end;

var
  entry: array [Tag] of TableEntry;
  pipe: array [Stage] of PipeEntry;
  user: array [Tag] of User;
  arrivals: Arrival;
  chunkData: array [Key] of TagRef;

  rmw: array [Tag] of Rmw;
  lineLock: TagRef;
  cacheQueue: array [CacheSlot] of CacheRequest;
  cacheHead: CacheSlot;
  cacheFill: CacheFill;
  memory: Line;
  trueCount: Line;
  decrementsLeft: array [Block] of RefCount;

-- Key table

function hasSuccessor(t: Tag): boolean;
begin
  for u: Tag do
    if entry[u].valid & entry[u].prev = t then
      return true;
    endif;
  endfor;
  return false;
end;

-- With forwarding, a compare treats the operations still in the pipeline as written:
-- a table tail whose release is pending is gone, and the youngest pending acquire of
-- the key is the tail.
function findTail(key: Key): TagRef;
var tail: TagRef;
begin
  tail := 0;
  for t: Tag do
    if entry[t].valid & entry[t].key = key & !hasSuccessor(t) then
      tail := t;
    endif;
  endfor;
  if ForwardRelease then
    for s: Stage do
      if pipe[s].valid & pipe[s].op = Release & tail != 0 & pipe[s].tag = tail then
        tail := 0;
      endif;
    endfor;
  endif;
  if ForwardAcquire then
    for s: Stage do
      if pipe[WriteDelay + 1 - s].valid & pipe[WriteDelay + 1 - s].op = Acquire
         & pipe[WriteDelay + 1 - s].key = key then
        tail := pipe[WriteDelay + 1 - s].tag;
      endif;
    endfor;
  endif;
  return tail;
end;

function findSuccessor(t: Tag): TagRef;
var next: TagRef;
begin
  next := 0;
  for u: Tag do
    if entry[u].valid & entry[u].prev = t then
      next := u;
    endif;
  endfor;
  if ForwardAcquire then
    for s: Stage do
      if pipe[s].valid & pipe[s].op = Acquire & pipe[s].link = t then
        next := pipe[s].tag;
      endif;
    endfor;
  endif;
  return next;
end;

function owner(t: Tag): boolean;
begin
  return entry[t].valid & entry[t].prev = 0;
end;

function inPipe(t: Tag): boolean;
begin
  for s: Stage do
    if pipe[s].valid & pipe[s].tag = t then
      return true;
    endif;
  endfor;
  return false;
end;

procedure writeStage();
var p: PipeEntry;
begin
  p := pipe[WriteDelay];
  if p.valid then
    if p.op = Acquire then
      entry[p.tag].valid := true;
      entry[p.tag].key := p.key;
      entry[p.tag].prev := p.link;
    else
      if p.link != 0 then
        if entry[p.link].valid then
          entry[p.link].prev := 0;
        endif;
      endif;
      entry[p.tag].valid := false;
      undefine entry[p.tag].key;
      undefine entry[p.tag].prev;
    endif;
  endif;
  for s: Stage do
    if WriteDelay + 1 - s > 1 then
      pipe[WriteDelay + 1 - s] := pipe[WriteDelay - s];
    endif;
  endfor;
  undefine pipe[1];
  pipe[1].valid := false;
end;

-- Compare stage: the link is found against the table as it stands at the start of the
-- cycle, so the entry that the write stage writes in this cycle is seen only by forwarding
function compare(op: TableOp; t: Tag; key: Key): TagRef;
begin
  if op = Acquire then
    return findTail(key);
  else
    return findSuccessor(t);
  endif;
end;

procedure enter(op: TableOp; t: Tag; key: Key; link: TagRef);
begin
  pipe[1].valid := true;
  pipe[1].op := op;
  pipe[1].tag := t;
  pipe[1].key := key;
  pipe[1].link := link;
end;

-- Table users see their entry once it is written

procedure observeTable();
begin
  for t: Tag do
    if user[t].state = Issued & !inPipe(t) & entry[t].valid then
      user[t].state := Holding;
    endif;
    if user[t].state = Releasing & !inPipe(t) then
      if user[t].rounds = Rounds | Part = 2 then
        user[t].state := Finished;
      else
        user[t].state := Ready;
      endif;
      if Part != 2 then
        undefine user[t].key;
      endif;
    endif;
  endfor;
end;

-- Cache with one request queue, so accesses to the line stay in order

procedure cachePush(op: CacheOp; t: Tag; line: Line);
var slot: CacheSlot;
begin
  slot := (cacheHead + cacheFill) % CacheDepth;
  cacheQueue[slot].op := op;
  cacheQueue[slot].tag := t;
  if op = LineWrite then
    cacheQueue[slot].line := line;
  endif;
  cacheFill := cacheFill + 1;
end;

procedure cacheAnswer();
var head: CacheRequest;
begin
  head := cacheQueue[cacheHead];
  undefine cacheQueue[cacheHead];
  cacheHead := (cacheHead + 1) % CacheDepth;
  cacheFill := cacheFill - 1;
  if head.op = LineRead then
    assert rmw[head.tag].state = RmwReadWait "cache answers a unit that is not waiting";
    rmw[head.tag].line := memory;
    rmw[head.tag].state := RmwModify;
  else
    memory := head.line;
  endif;
end;

-- Map unit: modify and write, releasing the line lock at write issue
procedure mapUnit();
var b: Block;
begin
  for t: Tag do
    if rmw[t].state = RmwModify & cacheFill < CacheDepth then
      b := rmw[t].block;
      for c: Block do
        assert rmw[t].line[c] = trueCount[c] "stale block table read";
      endfor;
      if rmw[t].op = Pin then
        if rmw[t].line[b] != 0 & rmw[t].line[b] != CountLimit then
          rmw[t].line[b] := rmw[t].line[b] + 1;
        endif;
      else
        assert rmw[t].line[b] > 0 "decrement of a zero count";
        rmw[t].line[b] := rmw[t].line[b] - 1;
      endif;
      trueCount := rmw[t].line;
      cachePush(LineWrite, t, rmw[t].line);
      if LineLock then
        assert lineLock = t "line write without its lock";
        lineLock := 0;
      endif;
      rmw[t].state := RmwDone;
      undefine rmw[t].line;
    endif;
  endfor;
  for t: Tag do
    if rmw[t].state = RmwLockWait & (lineLock = 0 | !LineLock) & cacheFill < CacheDepth then
      if LineLock then
        lineLock := t;
      endif;
      cachePush(LineRead, t, memory);
      rmw[t].state := RmwReadWait;
    endif;
  endfor;
end;

startstate "reset"
  undefine entry;
  undefine pipe;
  undefine user;
  undefine rmw;
  undefine cacheQueue;
  for t: Tag do
    entry[t].valid := false;
    user[t].state := Ready;
    user[t].rounds := 0;
    rmw[t].state := RmwIdle;
  endfor;
  for s: Stage do
    pipe[s].valid := false;
  endfor;
  for k: Key do
    chunkData[k] := 0;
  endfor;
  arrivals := 0;
  lineLock := 0;
  cacheHead := 0;
  cacheFill := 0;
  for b: Block do
    memory[b] := b;
    trueCount[b] := b;
    decrementsLeft[b] := b;
  endfor;
endstartstate;

-- Task that entered the hazard table on the same chunk just before t
function previousOnChunk(t: Tag): TagRef;
var previous: TagRef;
    best: Arrival;
begin
  previous := 0;
  best := 0;
  for u: Tag do
    if u != t & user[u].rounds > 0 & user[u].key = user[t].key
       & user[u].arrival < user[t].arrival & user[u].arrival > best then
      previous := u;
      best := user[u].arrival;
    endif;
  endfor;
  return previous;
end;

-- Key table cycle: the write stage, then at most one new operation compares

function tableInputLegal(op: TableOp; t: Tag; k: Key): boolean;
begin
  if op = Acquire then
    return user[t].state = Ready & user[t].rounds < Rounds;
  else
    return user[t].state = Holding & owner(t) & k = 1;
  endif;
end;

procedure tableCycle(op: TableOp; t: Tag; k: Key; idle: boolean);
var link: TagRef;
    key: Key;
begin
  if !idle then
    key := (op = Acquire ? k : user[t].key);
    link := compare(op, t, key);
  endif;
  writeStage();
  observeTable();
  if !idle then
    if op = Acquire then
      user[t].state := Issued;
      user[t].key := k;
      user[t].rounds := user[t].rounds + 1;
      arrivals := arrivals + 1;
      user[t].arrival := arrivals;
    else
      if Part = 2 then
        -- the hazard head merges the newest data of its chunk and commits its own
        assert chunkData[key] = previousOnChunk(t) "update lost: merge of stale chunk data";
        chunkData[key] := t;
      endif;
      user[t].state := Releasing;
    endif;
    enter(op, t, key, link);
  endif;
end;

rule "table idle cycle"
  Part != 3 & exists s: Stage do pipe[s].valid endexists
==>
begin
  tableCycle(Acquire, 1, 1, true);
end;

ruleset op: TableOp; t: Tag; k: Key do
rule "table cycle"
  Part != 3 & tableInputLegal(op, t, k)
==>
begin
  tableCycle(op, t, k, false);
end;
endruleset;

-- Block table cycle: the cache may answer its oldest request, then the map unit steps

ruleset answer: boolean do
rule "block table idle cycle"
  Part = 3 & (answer -> cacheFill > 0)
  & (cacheFill > 0 | exists t: Tag do rmw[t].state != RmwIdle & rmw[t].state != RmwDone endexists)
==>
begin
  if answer then
    cacheAnswer();
  endif;
  mapUnit();
end;

ruleset op: BlockOp; t: Tag; b: Block do
rule "block table cycle"
  Part = 3 & (answer -> cacheFill > 0) & rmw[t].state = RmwIdle
  & (op = Decrement -> decrementsLeft[b] > 0)
==>
begin
  if answer then
    cacheAnswer();
  endif;
  mapUnit();
  rmw[t].op := op;
  rmw[t].block := b;
  rmw[t].state := RmwLockWait;
  if op = Decrement then
    decrementsLeft[b] := decrementsLeft[b] - 1;
  endif;
end;
endruleset;
endruleset;

function atRest(): boolean;
begin
  return cacheFill = 0
    & forall s: Stage do !pipe[s].valid endforall
    & forall t: Tag do
        (user[t].state = Ready | user[t].state = Finished) & (rmw[t].state = RmwIdle | rmw[t].state = RmwDone)
      endforall;
end;

rule "at rest"
  atRest()
==>
begin
end;

-- Invariants

invariant "at most one owner per key"
  forall t: Tag do forall u: Tag do
    (t < u & owner(t) & owner(u)) -> entry[t].key != entry[u].key
  endforall endforall;

invariant "waiters link to an older live entry of their key"
  forall t: Tag do
    (entry[t].valid & entry[t].prev != 0)
    -> (entry[entry[t].prev].valid
        & entry[entry[t].prev].key = entry[t].key
        & user[entry[t].prev].arrival < user[t].arrival)
  endforall;

invariant "no two waiters behind one entry"
  forall t: Tag do forall u: Tag do
    (t < u & entry[t].valid & entry[u].valid & entry[t].prev != 0) -> entry[t].prev != entry[u].prev
  endforall endforall;

invariant "block counts at rest equal the true counts"
  (Part = 3 & atRest()) -> memory = trueCount;

liveness "every operation ends"
  atRest();
