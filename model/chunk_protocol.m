-- Chunk task messages between the sequencer, the index, the map and block table, and the back end

const
  TaskCount: 3;
  LbaCount: 2;
  ContentCount: 2;
  BlockCount: 3;
  SlotCount: 2;
  CountLimit: 3;

  -- Family 1 has only writes and deallocates, family 2 no verify mode, 0 everything
  Family: 0;
  ImageSet: 0;

type
  TaskId: 1..TaskCount;
  TaskRef: 0..TaskCount;
  Lba: 1..LbaCount;
  Data: 0..ContentCount;
  Digest: 1..ContentCount;
  Block: 1..BlockCount;
  BlockRef: 0..BlockCount;
  Slot: 1..SlotCount;
  SlotRef: 0..SlotCount;
  RefCount: 0..CountLimit;
  RingIndex: 0..BlockCount - 1;
  RingSize: 0..BlockCount;

  Kind: enum { Write, Partial, Read, Dealloc };

  Phase: enum {
    Idle,
    Hash, DigestWait, Lookup, Pin, Verify, Drop,
    Allocate, BackendWrite, Upsert, SetLocation,
    CommitWait, L2pWrite, Decrement, FailWait,
    FreeRead, FreeDigestWait, FreeDelete, FreePush,
    OldWait, OldLookup, OldRead,
    ReadWait, ReadLookup, ReadData,
    Done
  };

  Server: enum { ToIndex, ToMap, ToBackend };

  RequestOp: enum {
    IndexLookup, IndexUpsert, IndexReadSlot, IndexDelete,
    MapL2pLookup, MapL2pWrite, MapPin, MapAllocate, MapDecrement, MapSetLocation, MapFreePush,
    BackendWriteOp, BackendReadOp, BackendVerifyOp
  };

  ResponseOp: enum {
    Hit, Miss, Upserted, NotIndexed, Entry, Deleted,
    L2pEntry, L2pOld, PinDone, PinFailed, Allocated, RingEmpty, Count, Ack,
    ReadDone, Match, Mismatch
  };

  Request: record
    server: Server;
    op: RequestOp;
    lba: Lba;
    block: Block;
    digest: Digest;
    slot: Slot;
    mapped: boolean;
    data: Data;
  end;

  Response: record
    op: ResponseOp;
    block: Block;
    mapped: boolean;
    valid: boolean;
    digest: Digest;
    slot: SlotRef;
    zero: boolean;
    data: Data;
    writer: TaskRef;
  end;

  Task: record
    phase: Phase;
    kind: Kind;
    lba: Lba;
    verify: boolean;
    content: Data;
    chained: boolean;
    committed: boolean;
    indexed: boolean;
    block: Block;
    oldBlock: Block;
    held: BlockRef;
    owed: BlockRef;
    freeBlock: Block;
    expect: Data;
    digestValid: boolean;
    digestKey: Digest;
    digestPrev: TaskRef;
  end;

  L2p: record
    mapped: boolean;
    block: Block;
    writer: TaskRef;
    data: Data;
  end;

  BlockEntry: record
    used: boolean;
    count: RefCount;
    slot: SlotRef;
    data: Data;
  end;

  IndexEntry: record
    valid: boolean;
    digest: Digest;
    block: Block;
  end;

var
  tasks: array [TaskId] of Task;
  nextTask: 1..TaskCount + 1;
  requestValid: array [TaskId] of boolean;
  request: array [TaskId] of Request;
  responseValid: array [TaskId] of boolean;
  response: array [TaskId] of Response;
  l2p: array [Lba] of L2p;
  blocks: array [Block] of BlockEntry;
  ring: array [RingIndex] of Block;
  ringHead: RingIndex;
  ringSize: RingSize;
  index: array [Slot] of IndexEntry;

-- Helpers

function merge(old: Data; patch: Digest): Digest;
begin
  if old = 0 then
    return patch;
  else
    return (old + patch) % ContentCount + 1;
  endif;
end;

-- Every task enters its chain before any step runs, which loses no order because a task only waits on older ones
function allCreated(): boolean;
begin
  return nextTask = TaskCount + 1;
end;

function digestOwner(t: TaskId): boolean;
begin
  return tasks[t].digestValid & tasks[t].digestPrev = 0;
end;

function finishedWithChunk(u: TaskId): boolean;
begin
  return tasks[u].phase != Idle & !tasks[u].chained;
end;

-- A commit or an old-data lookup waits for every older task on the chunk
function headOfChain(t: TaskId): boolean;
begin
  for u: TaskId do
    if u < t & tasks[u].phase != Idle & tasks[u].lba = tasks[t].lba & tasks[u].chained then
      return false;
    endif;
  endfor;
  return true;
end;

-- A read lookup waits only for older writes, partial writes and deallocates
function readReady(t: TaskId): boolean;
begin
  for u: TaskId do
    if u < t & tasks[u].phase != Idle & tasks[u].lba = tasks[t].lba
       & tasks[u].kind != Read & tasks[u].chained then
      return false;
    endif;
  endfor;
  return true;
end;

-- Newest older task on the chunk that committed, or 0 for the initial image
function expectedWriter(t: TaskId): TaskRef;
var newest: TaskRef;
begin
  newest := 0;
  for u: TaskId do
    if u < t & tasks[u].phase != Idle & tasks[u].lba = tasks[t].lba
       & tasks[u].kind != Read & tasks[u].committed then
      newest := u;
    endif;
  endfor;
  return newest;
end;

procedure send(t: TaskId; server: Server; op: RequestOp);
begin
  assert !requestValid[t] & !responseValid[t] "second request outstanding";
  requestValid[t] := true;
  request[t].server := server;
  request[t].op := op;
end;

procedure reply(t: TaskId; op: ResponseOp);
begin
  requestValid[t] := false;
  undefine request[t];
  responseValid[t] := true;
  response[t].op := op;
end;

procedure consume(t: TaskId);
begin
  responseValid[t] := false;
  undefine response[t];
end;

-- Digest table, one entry per task tag, linked behind the youngest entry of the key
procedure digestAcquire(t: TaskId; key: Digest);
var tail: TaskRef;
begin
  tail := 0;
  for u: TaskId do
    if tasks[u].digestValid & tasks[u].digestKey = key then
      if !exists v: TaskId do tasks[v].digestValid & tasks[v].digestPrev = u endexists then
        tail := u;
      endif;
    endif;
  endfor;
  tasks[t].digestValid := true;
  tasks[t].digestKey := key;
  tasks[t].digestPrev := tail;
end;

procedure digestRelease(t: TaskId);
begin
  assert digestOwner(t) "release by a task that does not own its digest";
  for u: TaskId do
    if tasks[u].digestValid & tasks[u].digestPrev = t then
      tasks[u].digestPrev := 0;
    endif;
  endfor;
  tasks[t].digestValid := false;
  undefine tasks[t].digestKey;
  undefine tasks[t].digestPrev;
end;

procedure retire(t: TaskId);
begin
  assert !tasks[t].digestValid & !tasks[t].chained & tasks[t].held = 0 & tasks[t].owed = 0
    "task retires holding state";
  tasks[t].phase := Done;
  undefine tasks[t].verify;
  undefine tasks[t].content;
  undefine tasks[t].indexed;
  undefine tasks[t].block;
  undefine tasks[t].oldBlock;
  undefine tasks[t].freeBlock;
  undefine tasks[t].expect;
  undefine tasks[t].held;
  undefine tasks[t].owed;
  undefine tasks[t].digestKey;
  undefine tasks[t].digestPrev;
end;

procedure startStore(t: TaskId; indexed: boolean);
begin
  tasks[t].indexed := indexed;
  tasks[t].phase := Allocate;
  send(t, ToMap, MapAllocate);
end;

procedure startFree(t: TaskId; b: Block; slot: SlotRef);
begin
  tasks[t].freeBlock := b;
  if slot != 0 then
    tasks[t].phase := FreeRead;
    send(t, ToIndex, IndexReadSlot);
    request[t].slot := slot;
  else
    tasks[t].phase := FreePush;
    send(t, ToMap, MapFreePush);
    request[t].block := b;
  endif;
end;

-- A freeing task that came from a verify drop goes on to store its chunk unindexed
procedure endFree(t: TaskId);
begin
  undefine tasks[t].freeBlock;
  if tasks[t].chained then
    startStore(t, false);
  else
    retire(t);
  endif;
end;

procedure sendLookup(t: TaskId);
begin
  tasks[t].phase := Lookup;
  send(t, ToIndex, IndexLookup);
  request[t].digest := tasks[t].content;
end;

procedure readCheck(t: TaskId; writer: TaskRef; data: Data);
begin
  assert writer = expectedWriter(t) "lookup does not see the newest older committed write";
  tasks[t].expect := data;
end;

-- Start states: each LBA unmapped or holding one of the contents, one block per content

ruleset first: Data; second: Data do
startstate "initial image"
var image: array [Lba] of Data;
begin
  undefine tasks;
  undefine request;
  undefine response;
  undefine ring;
  undefine index;
  undefine l2p;
  undefine blocks;
  for t: TaskId do
    tasks[t].phase := Idle;
    tasks[t].digestValid := false;
    requestValid[t] := false;
    responseValid[t] := false;
  endfor;
  nextTask := 1;

  -- Without partial writes, LBAs and contents are interchangeable: keep one image of each kind
  image[1] := first;
  image[2] := second;
  if Family = 1 then
    if image[1] = 0 then
      image[1] := image[2];
      image[2] := 0;
    endif;
    if image[1] = 2 then
      image[1] := 1;
      image[2] := (image[2] = 0 ? 0 : 3 - image[2]);
    endif;
  endif;

  -- Image set 1 keeps the images with at most one block in use, set 2 the others
  if ImageSet = 1 & image[1] != 0 & image[2] != 0 & image[1] != image[2] then
    image[2] := image[1];
  endif;
  if ImageSet = 2 & !(image[1] != 0 & image[2] != 0 & image[1] != image[2]) then
    image[1] := 1;
    image[2] := 2;
  endif;

  for b: Block do
    blocks[b].used := false;
    blocks[b].count := 0;
  endfor;
  for s: Slot do
    index[s].valid := false;
  endfor;

  for l: Lba do
    l2p[l].writer := 0;
    l2p[l].data := image[l];
    if l2p[l].data = 0 then
      l2p[l].mapped := false;
    else
      l2p[l].mapped := true;
      l2p[l].block := l2p[l].data;
      blocks[l2p[l].data].used := true;
      blocks[l2p[l].data].count := blocks[l2p[l].data].count + 1;
      blocks[l2p[l].data].data := l2p[l].data;
      blocks[l2p[l].data].slot := l2p[l].data;
      index[l2p[l].data].valid := true;
      index[l2p[l].data].digest := l2p[l].data;
      index[l2p[l].data].block := l2p[l].data;
    endif;
  endfor;

  ringHead := 0;
  ringSize := 0;
  for b: Block do
    if !blocks[b].used then
      ring[ringSize] := b;
      ringSize := ringSize + 1;
    endif;
  endfor;
endstartstate;
endruleset;

-- Task creation in dispatch order

ruleset kind: Kind; lba: Lba; content: Digest; verify: boolean do
rule "create task"
  nextTask <= TaskCount
  & (kind = Write | kind = Partial | (content = 1 & !verify))
  & (kind = Write | !verify)
  & (Family != 1 | kind = Write | kind = Dealloc)
  & (Family != 2 | !verify)
==>
var t: TaskId;
begin
  t := nextTask;
  nextTask := nextTask + 1;
  tasks[t].kind := kind;
  tasks[t].lba := lba;
  tasks[t].verify := verify;
  tasks[t].chained := true;
  tasks[t].committed := false;
  tasks[t].held := 0;
  tasks[t].owed := 0;
  tasks[t].digestValid := false;
  switch kind
  case Write:
    tasks[t].content := content;
    tasks[t].phase := Hash;
  case Partial:
    tasks[t].content := content;
    tasks[t].phase := OldWait;
  case Read:
    tasks[t].phase := ReadWait;
  case Dealloc:
    tasks[t].content := 0;
    tasks[t].phase := CommitWait;
  endswitch;
end;
endruleset;

-- Sequencer steps that send without a response

ruleset t: TaskId do

rule "digest acquire"
  allCreated() & tasks[t].phase = Hash
==>
begin
  digestAcquire(t, tasks[t].content);
  tasks[t].phase := DigestWait;
end;

rule "digest granted"
  allCreated() & tasks[t].phase = DigestWait & digestOwner(t)
==>
begin
  sendLookup(t);
end;

rule "free digest granted"
  allCreated() & tasks[t].phase = FreeDigestWait & digestOwner(t)
==>
begin
  tasks[t].phase := FreeDelete;
  send(t, ToIndex, IndexDelete);
  request[t].digest := tasks[t].digestKey;
  request[t].block := tasks[t].freeBlock;
end;

rule "commit"
  allCreated() & tasks[t].phase = CommitWait & headOfChain(t)
==>
begin
  tasks[t].phase := L2pWrite;
  send(t, ToMap, MapL2pWrite);
  request[t].lba := tasks[t].lba;
  request[t].mapped := tasks[t].kind != Dealloc;
  if tasks[t].kind != Dealloc then
    request[t].block := tasks[t].block;
  endif;
  request[t].data := tasks[t].content;
end;

rule "failed write leaves its chain"
  allCreated() & tasks[t].phase = FailWait & headOfChain(t)
==>
begin
  tasks[t].chained := false;
  retire(t);
end;

rule "old data lookup"
  allCreated() & tasks[t].phase = OldWait & headOfChain(t)
==>
begin
  tasks[t].phase := OldLookup;
  send(t, ToMap, MapL2pLookup);
  request[t].lba := tasks[t].lba;
end;

rule "read lookup"
  allCreated() & tasks[t].phase = ReadWait & readReady(t)
==>
begin
  tasks[t].phase := ReadLookup;
  send(t, ToMap, MapL2pLookup);
  request[t].lba := tasks[t].lba;
end;

-- Sequencer response handling, where a response that the phase does not expect is an error

rule "sequencer response"
  allCreated() & responseValid[t]
==>
var op: ResponseOp;
    rsp: Response;
begin
  rsp := response[t];
  op := rsp.op;
  consume(t);
  switch tasks[t].phase

  case Lookup:
    if op = Hit then
      tasks[t].block := rsp.block;
      tasks[t].phase := Pin;
      send(t, ToMap, MapPin);
      request[t].block := rsp.block;
      request[t].digest := tasks[t].content;
    elsif op = Miss then
      startStore(t, true);
    else
      error "unexpected response to index lookup";
    endif;

  case Pin:
    if op = PinDone then
      digestRelease(t);
      if tasks[t].verify then
        tasks[t].phase := Verify;
        send(t, ToBackend, BackendVerifyOp);
        request[t].block := tasks[t].block;
        request[t].data := tasks[t].content;
      else
        tasks[t].phase := CommitWait;
      endif;
    elsif op = PinFailed then
      startStore(t, true);
    else
      error "unexpected response to pin";
    endif;

  case Verify:
    if op = Match then
      tasks[t].phase := CommitWait;
    elsif op = Mismatch then
      tasks[t].phase := Drop;
      send(t, ToMap, MapDecrement);
      request[t].block := tasks[t].block;
    else
      error "unexpected response to verify read";
    endif;

  case Drop:
    if op = Count then
      if rsp.zero then
        startFree(t, tasks[t].block, rsp.slot);
      else
        startStore(t, false);
      endif;
    else
      error "unexpected response to pin drop";
    endif;

  case Allocate:
    if op = Allocated then
      tasks[t].block := rsp.block;
      tasks[t].phase := BackendWrite;
      send(t, ToBackend, BackendWriteOp);
      request[t].block := rsp.block;
      request[t].data := tasks[t].content;
    elsif op = RingEmpty then
      -- Capacity Exceeded: the task waits for its turn in the chain, as the
      -- sequencer does, and leaves it without an L2P write
      if tasks[t].digestValid then
        digestRelease(t);
      endif;
      tasks[t].phase := FailWait;
    else
      error "unexpected response to allocate";
    endif;

  case BackendWrite:
    if op = Ack then
      if tasks[t].indexed then
        tasks[t].phase := Upsert;
        send(t, ToIndex, IndexUpsert);
        request[t].digest := tasks[t].content;
        request[t].block := tasks[t].block;
      else
        tasks[t].phase := CommitWait;
      endif;
    else
      error "unexpected response to backend write";
    endif;

  case Upsert:
    if op = Upserted then
      tasks[t].phase := SetLocation;
      send(t, ToMap, MapSetLocation);
      request[t].block := tasks[t].block;
      request[t].slot := rsp.slot;
    elsif op = NotIndexed then
      digestRelease(t);
      tasks[t].phase := CommitWait;
    else
      error "unexpected response to upsert";
    endif;

  case SetLocation:
    if op = Ack then
      digestRelease(t);
      tasks[t].phase := CommitWait;
    else
      error "unexpected response to index location write";
    endif;

  case L2pWrite:
    if op = L2pOld then
      tasks[t].chained := false;
      tasks[t].committed := true;
      if rsp.mapped then
        tasks[t].oldBlock := rsp.block;
        tasks[t].phase := Decrement;
        send(t, ToMap, MapDecrement);
        request[t].block := rsp.block;
      else
        retire(t);
      endif;
    else
      error "unexpected response to L2P write";
    endif;

  case Decrement:
    if op = Count then
      if rsp.zero then
        startFree(t, tasks[t].oldBlock, rsp.slot);
      else
        retire(t);
      endif;
    else
      error "unexpected response to decrement";
    endif;

  case FreeRead:
    if op = Entry then
      if rsp.valid & rsp.block = tasks[t].freeBlock then
        digestAcquire(t, rsp.digest);
        tasks[t].phase := FreeDigestWait;
      else
        tasks[t].phase := FreePush;
        send(t, ToMap, MapFreePush);
        request[t].block := tasks[t].freeBlock;
      endif;
    else
      error "unexpected response to index slot read";
    endif;

  case FreeDelete:
    if op = Deleted then
      digestRelease(t);
      tasks[t].phase := FreePush;
      send(t, ToMap, MapFreePush);
      request[t].block := tasks[t].freeBlock;
    else
      error "unexpected response to index delete";
    endif;

  case FreePush:
    if op = Ack then
      endFree(t);
    else
      error "unexpected response to free push";
    endif;

  case OldLookup:
    if op = L2pEntry then
      readCheck(t, rsp.writer, rsp.data);
      if rsp.mapped then
        tasks[t].phase := OldRead;
        send(t, ToBackend, BackendReadOp);
        request[t].block := rsp.block;
      else
        assert rsp.data = 0 "unmapped entry with data";
        tasks[t].content := merge(0, tasks[t].content);
        undefine tasks[t].expect;
        tasks[t].phase := Hash;
      endif;
    else
      error "unexpected response to old-data lookup";
    endif;

  case OldRead:
    if op = ReadDone then
      assert rsp.data = tasks[t].expect "old data is not the newest older write";
      tasks[t].content := merge(rsp.data, tasks[t].content);
      undefine tasks[t].expect;
      tasks[t].phase := Hash;
    else
      error "unexpected response to old-data read";
    endif;

  case ReadLookup:
    if op = L2pEntry then
      readCheck(t, rsp.writer, rsp.data);
      if rsp.mapped then
        tasks[t].phase := ReadData;
        send(t, ToBackend, BackendReadOp);
        request[t].block := rsp.block;
      else
        assert rsp.data = 0 "unmapped entry with data";
        tasks[t].chained := false;
        retire(t);
      endif;
    else
      error "unexpected response to read lookup";
    endif;

  case ReadData:
    if op = ReadDone then
      assert rsp.data = tasks[t].expect "read returns data other than the newest older write";
      tasks[t].chained := false;
      retire(t);
    else
      error "unexpected response to backend read";
    endif;

  else
    error "response in a phase that expects none";
  endswitch;
end;

-- Index server: one operation at a time under its bucket locks

rule "index serves"
  allCreated() & requestValid[t] & request[t].server = ToIndex
==>
var op: RequestOp;
    digest: Digest;
    block: Block;
    found: SlotRef;
    free: SlotRef;
    slot: Slot;
begin
  op := request[t].op;
  switch op

  case IndexLookup:
    digest := request[t].digest;
    found := 0;
    for s: Slot do
      if index[s].valid & index[s].digest = digest then
        found := s;
      endif;
    endfor;
    if found != 0 then
      block := index[found].block;
      reply(t, Hit);
      response[t].block := block;
    else
      reply(t, Miss);
    endif;

  case IndexUpsert:
    digest := request[t].digest;
    block := request[t].block;
    found := 0;
    free := 0;
    for s: Slot do
      if index[s].valid & index[s].digest = digest then
        found := s;
      elsif !index[s].valid & free = 0 then
        free := s;
      endif;
    endfor;
    if found = 0 then
      found := free;
    endif;
    if found != 0 then
      index[found].valid := true;
      index[found].digest := digest;
      index[found].block := block;
      reply(t, Upserted);
      response[t].slot := found;
    else
      reply(t, NotIndexed);
    endif;

  case IndexReadSlot:
    slot := request[t].slot;
    reply(t, Entry);
    response[t].valid := index[slot].valid;
    if index[slot].valid then
      response[t].digest := index[slot].digest;
      response[t].block := index[slot].block;
    endif;

  case IndexDelete:
    digest := request[t].digest;
    block := request[t].block;
    for s: Slot do
      if index[s].valid & index[s].digest = digest & index[s].block = block then
        index[s].valid := false;
        undefine index[s].digest;
        undefine index[s].block;
      endif;
    endfor;
    reply(t, Deleted);

  else
    error "index request not served by the index";
  endswitch;
end;

-- Map server: L2P tables, block table and free ring

rule "map serves"
  allCreated() & requestValid[t] & request[t].server = ToMap
==>
var op: RequestOp;
    lba: Lba;
    block: Block;
    old: L2p;
begin
  op := request[t].op;
  switch op

  case MapL2pLookup:
    lba := request[t].lba;
    old := l2p[lba];
    reply(t, L2pEntry);
    response[t].mapped := old.mapped;
    if old.mapped then
      response[t].block := old.block;
    endif;
    response[t].writer := old.writer;
    response[t].data := old.data;

  case MapL2pWrite:
    lba := request[t].lba;
    old := l2p[lba];
    l2p[lba].mapped := request[t].mapped;
    if request[t].mapped then
      assert tasks[t].held = request[t].block "commit of a block the task does not hold";
      l2p[lba].block := request[t].block;
      tasks[t].held := 0;
    else
      undefine l2p[lba].block;
    endif;
    l2p[lba].writer := t;
    l2p[lba].data := request[t].data;
    reply(t, L2pOld);
    response[t].mapped := old.mapped;
    if old.mapped then
      response[t].block := old.block;
      tasks[t].owed := old.block;
    endif;

  case MapPin:
    block := request[t].block;
    assert blocks[block].used "pin reaches a freed block";
    assert blocks[block].data = request[t].digest "pin reaches a reallocated block";
    if blocks[block].count = 0 | blocks[block].count = CountLimit then
      reply(t, PinFailed);
    else
      blocks[block].count := blocks[block].count + 1;
      tasks[t].held := block;
      reply(t, PinDone);
    endif;

  case MapAllocate:
    if ringSize = 0 then
      reply(t, RingEmpty);
    else
      block := ring[ringHead];
      undefine ring[ringHead];
      ringHead := (ringHead + 1) % BlockCount;
      ringSize := ringSize - 1;
      assert !blocks[block].used & blocks[block].count = 0 "ring hands out a live block";
      blocks[block].used := true;
      blocks[block].count := 1;
      blocks[block].slot := 0;
      blocks[block].data := 0;
      tasks[t].held := block;
      reply(t, Allocated);
      response[t].block := block;
    endif;

  case MapDecrement:
    block := request[t].block;
    assert blocks[block].used & blocks[block].count > 0 "decrement of a free block";
    blocks[block].count := blocks[block].count - 1;
    if tasks[t].owed = block then
      tasks[t].owed := 0;
    elsif tasks[t].held = block then
      tasks[t].held := 0;
    else
      error "decrement the task does not owe";
    endif;
    reply(t, Count);
    response[t].zero := blocks[block].count = 0;
    response[t].slot := blocks[block].slot;

  case MapSetLocation:
    blocks[request[t].block].slot := request[t].slot;
    reply(t, Ack);

  case MapFreePush:
    block := request[t].block;
    assert blocks[block].used & blocks[block].count = 0 "push of a live block";
    for s: Slot do
      assert !(index[s].valid & index[s].block = block) "push of a block still indexed";
    endfor;
    blocks[block].used := false;
    undefine blocks[block].slot;
    undefine blocks[block].data;
    ring[(ringHead + ringSize) % BlockCount] := block;
    ringSize := ringSize + 1;
    reply(t, Ack);

  else
    error "map request not served by the map";
  endswitch;
end;

-- Back end: writes, reads and verify reads, any of which may see a corrupted block

rule "backend serves"
  allCreated() & requestValid[t] & request[t].server = ToBackend
==>
var op: RequestOp;
    block: Block;
    data: Data;
begin
  op := request[t].op;
  block := request[t].block;
  assert blocks[block].used "back end touches a freed block";
  switch op
  case BackendWriteOp:
    blocks[block].data := request[t].data;
    reply(t, Ack);
  case BackendReadOp:
    data := blocks[block].data;
    reply(t, ReadDone);
    response[t].data := data;
  case BackendVerifyOp:
    assert blocks[block].count > 0 "verify of an unpinned block";
    if blocks[block].data = request[t].data then
      reply(t, Match);
    else
      reply(t, Mismatch);
    endif;
  else
    error "backend request not served by the back end";
  endswitch;
end;

rule "backend verify sees corrupted data"
  allCreated() & requestValid[t] & request[t].server = ToBackend & request[t].op = BackendVerifyOp
==>
begin
  assert blocks[request[t].block].used & blocks[request[t].block].count > 0 "verify of an unpinned block";
  reply(t, Mismatch);
end;

endruleset;

rule "at rest"
  nextTask = TaskCount + 1 & forall t: TaskId do tasks[t].phase = Done endforall
==>
begin
end;

-- Invariants

function l2pRefs(b: Block): 0..LbaCount;
var n: 0..LbaCount;
begin
  n := 0;
  for l: Lba do
    if l2p[l].mapped & l2p[l].block = b then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function taskRefs(b: Block): 0..2 * TaskCount;
var n: 0..2 * TaskCount;
begin
  n := 0;
  for t: TaskId do
    if tasks[t].phase != Idle & tasks[t].phase != Done then
      if tasks[t].held = b then n := n + 1; endif;
      if tasks[t].owed = b then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function inRing(b: Block): boolean;
begin
  for i: RingIndex do
    if i < ringSize & ring[(ringHead + i) % BlockCount] = b then
      return true;
    endif;
  endfor;
  return false;
end;

invariant "count equals L2P references plus pins and pending decrements"
  forall b: Block do
    blocks[b].used -> blocks[b].count = l2pRefs(b) + taskRefs(b)
  endforall;

invariant "at rest every count equals the L2P entries naming the block"
  (nextTask = TaskCount + 1 & forall t: TaskId do tasks[t].phase = Done endforall)
  -> forall b: Block do
       (blocks[b].used -> blocks[b].count = l2pRefs(b)) & (!blocks[b].used -> l2pRefs(b) = 0)
     endforall;

invariant "free ring and used blocks partition the block space"
  forall b: Block do blocks[b].used = !inRing(b) endforall;

invariant "L2P names only used blocks"
  forall l: Lba do l2p[l].mapped -> blocks[l2p[l].block].used endforall;

invariant "at most one digest owner"
  forall t: TaskId do forall u: TaskId do
    (t < u & digestOwner(t) & digestOwner(u)) -> tasks[t].digestKey != tasks[u].digestKey
  endforall endforall;

invariant "at most one index entry per digest"
  forall s: Slot do forall r: Slot do
    (s < r & index[s].valid & index[r].valid) -> index[s].digest != index[r].digest
  endforall endforall;

invariant "index names used blocks of its own content"
  forall s: Slot do
    index[s].valid -> (blocks[index[s].block].used & blocks[index[s].block].data = index[s].digest)
  endforall;

