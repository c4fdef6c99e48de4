-- Chunk task messages with extents packed into open and closed blocks

const
  TaskCount: 3;
  LbaCount: 2;
  ContentCount: 2;
  BlockCount: 3;
  SlotsPerBlock: 2;
  SectorsPerBlock: 4;
  IndexSize: 2;
  CountLimit: 2;
  CloseRequests: 1;

  -- Family 1 has compressed writes with dedup on and deallocates. Family 2 is family 1
  -- with content 2 stored raw and write failures. Family 0 has every kind of task
  Family: 0;

  -- Start images, see the start state
  ImageFirst: 1;
  ImageLast: 5;

  -- Rules of the protocol, as the design has them. Each run that must fail flips one
  LiveClearedByDecrement: false;
  OpenBlockFreed: false;
  WriteFailureFreesBlock: false;
  DeleteMatchesSlot: true;

type
  TaskId: 1..TaskCount;
  TaskRef: 0..TaskCount;
  Lba: 1..LbaCount;
  Data: 0..ContentCount;
  Digest: 1..ContentCount;
  Block: 1..BlockCount;
  BlockRef: 0..BlockCount;
  Slot: 1..SlotsPerBlock;
  SlotFill: 0..SlotsPerBlock;
  Sector: 0..SectorsPerBlock - 1;
  SectorFill: 0..SectorsPerBlock;
  Length: 1..SectorsPerBlock;
  IndexEntryId: 1..IndexSize;
  Location: 0..IndexSize;
  RefCount: 0..CountLimit;
  RingIndex: 0..BlockCount - 1;
  RingSize: 0..BlockCount;
  ImageId: 1..5;

  Kind: enum { Write, Read, Dealloc };
  BlockState: enum { Free, Open, Closed };

  Phase: enum {
    Idle,
    Hash, DigestWait, Lookup, Pin,
    Allocate, BackendWrite, GiveBack, Upsert, SetLocation,
    CommitWait, L2pWrite, Decrement, FailWait,
    FreeRead, FreeDigestWait, FreeDelete, FreeLive,
    ReadWait, ReadLookup, ReadData,
    Done
  };

  Server: enum { ToIndex, ToMap, ToBackend };

  RequestOp: enum {
    IndexLookup, IndexUpsert, IndexReadLocation, IndexDelete,
    MapL2pLookup, MapL2pWrite, MapPin, MapAllocate, MapDecrement, MapSetLocation,
    MapClearLive, MapFreePush, MapGiveBack,
    BackendWriteOp, BackendReadOp
  };

  ResponseOp: enum {
    Hit, Miss, Upserted, NotIndexed, Entry, Deleted,
    L2pEntry, L2pOld, PinDone, PinFailed, Allocated, RingEmpty, Count, Ack,
    WriteDone, WriteFailed, ReadDone
  };

  Extent: record
    block: Block;
    slot: Slot;
    first: Sector;
    length: Length;
  end;

  Request: record
    server: Server;
    op: RequestOp;
    lba: Lba;
    extent: Extent;
    digest: Digest;
    location: Location;
    length: Length;
    mapped: boolean;
    data: Data;
  end;

  Response: record
    op: ResponseOp;
    extent: Extent;
    mapped: boolean;
    valid: boolean;
    digest: Digest;
    location: Location;
    zero: boolean;
    data: Data;
    writer: TaskRef;
  end;

  Task: record
    phase: Phase;
    kind: Kind;
    lba: Lba;
    dedup: boolean;
    compress: boolean;
    content: Data;
    chained: boolean;
    committed: boolean;
    indexed: boolean;
    extent: Extent;
    freeExtent: Extent;
    heldBlock: BlockRef;
    heldSlot: Slot;
    owedBlock: BlockRef;
    owedSlot: Slot;
    expect: Data;
    digestValid: boolean;
    digestKey: Digest;
    digestPrev: TaskRef;
  end;

  L2p: record
    mapped: boolean;
    extent: Extent;
    writer: TaskRef;
    data: Data;
  end;

  -- One slot of a block line, with the flash content of its sectors beside it
  SlotLine: record
    live: boolean;
    count: RefCount;
    location: Location;
    first: Sector;
    length: Length;
    data: Data;
  end;

  BlockLine: record
    state: BlockState;
    fill: SectorFill;
    used: SlotFill;
    slots: array [Slot] of SlotLine;
  end;

  IndexEntry: record
    valid: boolean;
    digest: Digest;
    extent: Extent;
  end;

var
  tasks: array [TaskId] of Task;
  nextTask: 1..TaskCount + 1;
  requestValid: array [TaskId] of boolean;
  request: array [TaskId] of Request;
  responseValid: array [TaskId] of boolean;
  response: array [TaskId] of Response;
  l2p: array [Lba] of L2p;
  blocks: array [Block] of BlockLine;
  openBlock: BlockRef;
  closesLeft: 0..CloseRequests;
  ring: array [RingIndex] of Block;
  ringHead: RingIndex;
  ringSize: RingSize;
  index: array [IndexEntryId] of IndexEntry;

-- Helpers

function compressedLength(content: Digest; compress: boolean): Length;
begin
  if !compress | (Family = 2 & content = 2) then
    return SectorsPerBlock;
  elsif content = 1 then
    return 1;
  else
    return SectorsPerBlock - 1;
  endif;
end;

function isRaw(e: Extent): boolean;
begin
  return e.length = SectorsPerBlock;
end;

function sameExtent(a: Extent; b: Extent): boolean;
begin
  return a.block = b.block & a.slot = b.slot & a.first = b.first & a.length = b.length;
end;

-- Without reads nothing looks at who wrote an L2P entry, so runs without reads leave it out
function tracksOrder(): boolean;
begin
  return Family = 0;
end;

function allCreated(): boolean;
begin
  return nextTask = TaskCount + 1;
end;

function atRest(): boolean;
begin
  return allCreated() & forall t: TaskId do tasks[t].phase = Done endforall;
end;

function digestOwner(t: TaskId): boolean;
begin
  return tasks[t].digestValid & tasks[t].digestPrev = 0;
end;

function headOfChain(t: TaskId): boolean;
begin
  for u: TaskId do
    if u < t & tasks[u].phase != Idle & tasks[u].lba = tasks[t].lba & tasks[u].chained then
      return false;
    endif;
  endfor;
  return true;
end;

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

function anyLive(b: Block): boolean;
begin
  for s: Slot do
    if s <= blocks[b].used & blocks[b].slots[s].live then
      return true;
    endif;
  endfor;
  return false;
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

-- Digest table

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
  assert !tasks[t].digestValid & !tasks[t].chained & tasks[t].heldBlock = 0 & tasks[t].owedBlock = 0
    "task retires holding state";
  tasks[t].phase := Done;
  undefine tasks[t].dedup;
  undefine tasks[t].compress;
  undefine tasks[t].content;
  undefine tasks[t].indexed;
  undefine tasks[t].extent;
  undefine tasks[t].freeExtent;
  undefine tasks[t].expect;
  undefine tasks[t].heldBlock;
  undefine tasks[t].heldSlot;
  undefine tasks[t].owedBlock;
  undefine tasks[t].owedSlot;
  undefine tasks[t].digestKey;
  undefine tasks[t].digestPrev;
end;

procedure startStore(t: TaskId; indexed: boolean);
begin
  tasks[t].indexed := indexed;
  tasks[t].phase := Allocate;
  send(t, ToMap, MapAllocate);
  request[t].length := compressedLength(tasks[t].content, tasks[t].compress);
end;

-- A raw block is pushed right after its delete, a packed extent clears its live bit
procedure endFreeSteps(t: TaskId);
begin
  tasks[t].phase := FreeLive;
  if isRaw(tasks[t].freeExtent) then
    send(t, ToMap, MapFreePush);
  else
    send(t, ToMap, MapClearLive);
  endif;
  request[t].extent := tasks[t].freeExtent;
end;

procedure startFree(t: TaskId; e: Extent; location: Location);
begin
  tasks[t].freeExtent := e;
  if location != 0 then
    tasks[t].phase := FreeRead;
    send(t, ToIndex, IndexReadLocation);
    request[t].location := location;
  else
    endFreeSteps(t);
  endif;
end;

procedure readCheck(t: TaskId; writer: TaskRef; data: Data);
begin
  assert writer = expectedWriter(t) "lookup does not see the newest older committed write";
  tasks[t].expect := data;
end;

-- Block lines and the free ring

procedure pushBlock(b: Block);
begin
  assert blocks[b].state != Free "push of a free block";
  for s: Slot do
    if s <= blocks[b].used then
      assert blocks[b].slots[s].count = 0 "push of a block with a counted extent";
      assert blocks[b].slots[s].length = SectorsPerBlock | !blocks[b].slots[s].live
        "push of a block with a live extent";
    endif;
  endfor;
  for i: IndexEntryId do
    assert !(index[i].valid & index[i].extent.block = b) "push of a block still indexed";
  endfor;
  blocks[b].state := Free;
  undefine blocks[b].fill;
  undefine blocks[b].used;
  undefine blocks[b].slots;
  ring[(ringHead + ringSize) % BlockCount] := b;
  ringSize := ringSize + 1;
end;

function popBlock(): Block;
var b: Block;
begin
  b := ring[ringHead];
  undefine ring[ringHead];
  ringHead := (ringHead + 1) % BlockCount;
  ringSize := ringSize - 1;
  assert blocks[b].state = Free "ring hands out an allocated block";
  return b;
end;

procedure closeBlock(b: Block);
begin
  assert blocks[b].state = Open & openBlock = b "close of a block that is not open";
  blocks[b].state := Closed;
  openBlock := 0;
  if !anyLive(b) then
    pushBlock(b);
  endif;
end;

procedure giveSlot(t: TaskId; b: Block; length: Length);
var s: Slot;
begin
  assert blocks[b].used < SlotsPerBlock & blocks[b].fill + length <= SectorsPerBlock
    "allocation past the end of a block";
  s := blocks[b].used + 1;
  assert isundefined(blocks[b].slots[s].count) "allocation reuses a slot of an allocated block";
  blocks[b].used := s;
  blocks[b].slots[s].live := true;
  blocks[b].slots[s].count := 1;
  blocks[b].slots[s].location := 0;
  blocks[b].slots[s].first := blocks[b].fill;
  blocks[b].slots[s].length := length;
  blocks[b].slots[s].data := 0;
  blocks[b].fill := blocks[b].fill + length;
  tasks[t].heldBlock := b;
  tasks[t].heldSlot := s;
  reply(t, Allocated);
  response[t].extent.block := b;
  response[t].extent.slot := s;
  response[t].extent.first := blocks[b].slots[s].first;
  response[t].extent.length := length;
end;

procedure startBlock(b: Block; state: BlockState);
begin
  blocks[b].state := state;
  blocks[b].fill := 0;
  blocks[b].used := 0;
  undefine blocks[b].slots;
end;

-- Clear a slot's live bit, and push its block if it is closed and nothing in it lives
procedure clearLive(b: Block; s: Slot);
begin
  blocks[b].slots[s].live := false;
  if (blocks[b].state = Closed | OpenBlockFreed) & !anyLive(b) then
    pushBlock(b);
  endif;
end;

-- Start images: extents of the two contents at LBAs 1 and 2

procedure mapLba(l: Lba; b: Block; s: Slot);
begin
  l2p[l].mapped := true;
  l2p[l].writer := 0;
  l2p[l].data := (tracksOrder() ? blocks[b].slots[s].data : 0);
  l2p[l].extent.block := b;
  l2p[l].extent.slot := s;
  l2p[l].extent.first := blocks[b].slots[s].first;
  l2p[l].extent.length := blocks[b].slots[s].length;
  blocks[b].slots[s].count := blocks[b].slots[s].count + 1;
end;

procedure storeExtent(b: Block; content: Digest; length: Length; location: Location);
var s: Slot;
begin
  s := blocks[b].used + 1;
  blocks[b].used := s;
  blocks[b].slots[s].live := true;
  blocks[b].slots[s].count := 0;
  blocks[b].slots[s].location := location;
  blocks[b].slots[s].first := blocks[b].fill;
  blocks[b].slots[s].length := length;
  blocks[b].slots[s].data := content;
  blocks[b].fill := blocks[b].fill + length;
  if location != 0 then
    index[location].valid := true;
    index[location].digest := content;
    index[location].extent.block := b;
    index[location].extent.slot := s;
    index[location].extent.first := blocks[b].slots[s].first;
    index[location].extent.length := length;
  endif;
end;

ruleset image: ImageId do
startstate "initial image"
var picked: ImageId;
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
  closesLeft := CloseRequests;
  openBlock := 0;
  for l: Lba do
    l2p[l].mapped := false;
    l2p[l].writer := 0;
    l2p[l].data := 0;
  endfor;
  for i: IndexEntryId do
    index[i].valid := false;
  endfor;
  for b: Block do
    blocks[b].state := Free;
  endfor;

  picked := image;
  if picked < ImageFirst | picked > ImageLast then
    picked := ImageFirst;
  endif;
  switch picked
  case 1:
    -- everything unmapped
  case 2:
    -- LBA 1 holds content 1, alone in the open block 1
    startBlock(1, Open);
    openBlock := 1;
    storeExtent(1, 1, compressedLength(1, true), 1);
    mapLba(1, 1, 1);
  case 3:
    -- both LBAs share the extent of content 1 in the open block 1
    startBlock(1, Open);
    openBlock := 1;
    storeExtent(1, 1, compressedLength(1, true), 1);
    mapLba(1, 1, 1);
    mapLba(2, 1, 1);
  case 4:
    -- contents 1 and 2 packed into the closed block 1, content 2 in three sectors in every family
    startBlock(1, Closed);
    storeExtent(1, 1, compressedLength(1, true), 1);
    storeExtent(1, 2, SectorsPerBlock - 1, 2);
    mapLba(1, 1, 1);
    mapLba(2, 1, 2);
  case 5:
    -- content 2 raw in block 1, content 1 in the open block 2
    startBlock(1, Closed);
    storeExtent(1, 2, compressedLength(2, false), 1);
    mapLba(2, 1, 1);
    startBlock(2, Open);
    openBlock := 2;
    storeExtent(2, 1, compressedLength(1, true), 2);
    mapLba(1, 2, 1);
  endswitch;

  ringHead := 0;
  ringSize := 0;
  for b: Block do
    if blocks[b].state = Free then
      ring[ringSize] := b;
      ringSize := ringSize + 1;
    endif;
  endfor;
endstartstate;
endruleset;

-- Task creation in dispatch order

ruleset kind: Kind; lba: Lba; content: Digest; dedup: boolean; compress: boolean do
rule "create task"
  nextTask <= TaskCount
  & (kind = Write | (content = 1 & dedup & compress))
  & (Family != 1 | kind = Dealloc | (kind = Write & dedup & compress))
  & (Family != 2 | kind = Dealloc | (kind = Write & dedup & compress))
==>
var t: TaskId;
begin
  t := nextTask;
  nextTask := nextTask + 1;
  tasks[t].kind := kind;
  tasks[t].lba := lba;
  tasks[t].chained := true;
  tasks[t].committed := false;
  tasks[t].heldBlock := 0;
  tasks[t].owedBlock := 0;
  tasks[t].digestValid := false;
  switch kind
  case Write:
    tasks[t].content := content;
    tasks[t].dedup := dedup;
    tasks[t].compress := compress;
    if dedup then
      tasks[t].phase := Hash;
    else
      startStore(t, false);
    endif;
  case Read:
    tasks[t].phase := ReadWait;
  case Dealloc:
    tasks[t].content := 0;
    tasks[t].phase := CommitWait;
  endswitch;
end;
endruleset;

-- Firmware closes every open block, once

rule "firmware close request"
  allCreated() & closesLeft > 0
==>
begin
  closesLeft := closesLeft - 1;
  if openBlock != 0 then
    closeBlock(openBlock);
  endif;
end;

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
  tasks[t].phase := Lookup;
  send(t, ToIndex, IndexLookup);
  request[t].digest := tasks[t].content;
end;

rule "free digest granted"
  allCreated() & tasks[t].phase = FreeDigestWait & digestOwner(t)
==>
begin
  tasks[t].phase := FreeDelete;
  send(t, ToIndex, IndexDelete);
  request[t].digest := tasks[t].digestKey;
  request[t].extent := tasks[t].freeExtent;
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
    request[t].extent := tasks[t].extent;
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
      tasks[t].extent := rsp.extent;
      tasks[t].phase := Pin;
      send(t, ToMap, MapPin);
      request[t].extent := rsp.extent;
      request[t].digest := tasks[t].content;
    elsif op = Miss then
      startStore(t, true);
    else
      error "unexpected response to index lookup";
    endif;

  case Pin:
    if op = PinDone then
      digestRelease(t);
      tasks[t].phase := CommitWait;
    elsif op = PinFailed then
      undefine tasks[t].extent;
      startStore(t, true);
    else
      error "unexpected response to pin";
    endif;

  case Allocate:
    if op = Allocated then
      tasks[t].extent := rsp.extent;
      tasks[t].phase := BackendWrite;
      send(t, ToBackend, BackendWriteOp);
      request[t].extent := rsp.extent;
      request[t].data := tasks[t].content;
    elsif op = RingEmpty then
      if tasks[t].digestValid then
        digestRelease(t);
      endif;
      tasks[t].phase := FailWait;
    else
      error "unexpected response to allocate";
    endif;

  case BackendWrite:
    if op = WriteDone then
      if tasks[t].indexed then
        tasks[t].phase := Upsert;
        send(t, ToIndex, IndexUpsert);
        request[t].digest := tasks[t].content;
        request[t].extent := tasks[t].extent;
      else
        tasks[t].phase := CommitWait;
      endif;
    elsif op = WriteFailed then
      tasks[t].phase := GiveBack;
      send(t, ToMap, MapGiveBack);
      request[t].extent := tasks[t].extent;
    else
      error "unexpected response to backend write";
    endif;

  case GiveBack:
    if op = Ack then
      if tasks[t].digestValid then
        digestRelease(t);
      endif;
      undefine tasks[t].extent;
      tasks[t].phase := FailWait;
    else
      error "unexpected response to extent give-back";
    endif;

  case Upsert:
    if op = Upserted then
      tasks[t].phase := SetLocation;
      send(t, ToMap, MapSetLocation);
      request[t].extent := tasks[t].extent;
      request[t].location := rsp.location;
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
      tasks[t].committed := tracksOrder();
      if rsp.mapped then
        tasks[t].freeExtent := rsp.extent;
        tasks[t].phase := Decrement;
        send(t, ToMap, MapDecrement);
        request[t].extent := rsp.extent;
      else
        retire(t);
      endif;
    else
      error "unexpected response to L2P write";
    endif;

  case Decrement:
    if op = Count then
      if rsp.zero then
        startFree(t, tasks[t].freeExtent, rsp.location);
      else
        retire(t);
      endif;
    else
      error "unexpected response to decrement";
    endif;

  case FreeRead:
    if op = Entry then
      if rsp.valid & rsp.extent.block = tasks[t].freeExtent.block
         & (rsp.extent.slot = tasks[t].freeExtent.slot | !DeleteMatchesSlot) then
        digestAcquire(t, rsp.digest);
        tasks[t].phase := FreeDigestWait;
      else
        endFreeSteps(t);
      endif;
    else
      error "unexpected response to index location read";
    endif;

  case FreeDelete:
    if op = Deleted then
      digestRelease(t);
      endFreeSteps(t);
    else
      error "unexpected response to index delete";
    endif;

  case FreeLive:
    if op = Ack then
      retire(t);
    else
      error "unexpected response to the last free step";
    endif;

  case ReadLookup:
    if op = L2pEntry then
      readCheck(t, rsp.writer, rsp.data);
      if rsp.mapped then
        tasks[t].phase := ReadData;
        send(t, ToBackend, BackendReadOp);
        request[t].extent := rsp.extent;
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

-- Index server, one operation at a time

rule "index serves"
  allCreated() & requestValid[t] & request[t].server = ToIndex
==>
var op: RequestOp;
    digest: Digest;
    found: Location;
    free: Location;
    location: Location;
    e: Extent;
begin
  op := request[t].op;
  switch op

  case IndexLookup:
    digest := request[t].digest;
    found := 0;
    for i: IndexEntryId do
      if index[i].valid & index[i].digest = digest then
        found := i;
      endif;
    endfor;
    if found != 0 then
      e := index[found].extent;
      reply(t, Hit);
      response[t].extent := e;
    else
      reply(t, Miss);
    endif;

  case IndexUpsert:
    digest := request[t].digest;
    e := request[t].extent;
    found := 0;
    free := 0;
    for i: IndexEntryId do
      if index[i].valid & index[i].digest = digest then
        found := i;
      elsif !index[i].valid & free = 0 then
        free := i;
      endif;
    endfor;
    if found = 0 then
      found := free;
    endif;
    if found != 0 then
      index[found].valid := true;
      index[found].digest := digest;
      index[found].extent := e;
      reply(t, Upserted);
      response[t].location := found;
    else
      reply(t, NotIndexed);
    endif;

  case IndexReadLocation:
    location := request[t].location;
    reply(t, Entry);
    response[t].valid := index[location].valid;
    if index[location].valid then
      response[t].digest := index[location].digest;
      response[t].extent := index[location].extent;
    endif;

  -- Delete only if the entry still names this (block, slot)
  case IndexDelete:
    digest := request[t].digest;
    e := request[t].extent;
    for i: IndexEntryId do
      if index[i].valid & index[i].digest = digest
         & index[i].extent.block = e.block & (index[i].extent.slot = e.slot | !DeleteMatchesSlot) then
        assert blocks[index[i].extent.block].slots[index[i].extent.slot].count = 0
          "delete of the index entry of a counted extent";
        index[i].valid := false;
        undefine index[i].digest;
        undefine index[i].extent;
      endif;
    endfor;
    reply(t, Deleted);

  else
    error "index request not served by the index";
  endswitch;
end;

-- Map server: L2P, block lines, the open block and the free ring. Each operation is one
-- read-modify-write under the lock of its line, so it is atomic here

rule "map serves"
  allCreated() & requestValid[t] & request[t].server = ToMap
==>
var op: RequestOp;
    lba: Lba;
    b: Block;
    s: Slot;
    length: Length;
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
      response[t].extent := old.extent;
    endif;
    response[t].writer := old.writer;
    response[t].data := old.data;

  case MapL2pWrite:
    lba := request[t].lba;
    old := l2p[lba];
    l2p[lba].mapped := request[t].mapped;
    if request[t].mapped then
      assert tasks[t].heldBlock = request[t].extent.block & tasks[t].heldSlot = request[t].extent.slot
        "commit of an extent the task does not hold";
      l2p[lba].extent := request[t].extent;
      tasks[t].heldBlock := 0;
      undefine tasks[t].heldSlot;
    else
      undefine l2p[lba].extent;
    endif;
    if tracksOrder() then
      l2p[lba].writer := t;
      l2p[lba].data := request[t].data;
    endif;
    reply(t, L2pOld);
    response[t].mapped := old.mapped;
    if old.mapped then
      response[t].extent := old.extent;
      tasks[t].owedBlock := old.extent.block;
      tasks[t].owedSlot := old.extent.slot;
    endif;

  case MapPin:
    b := request[t].extent.block;
    s := request[t].extent.slot;
    assert blocks[b].state != Free "pin reaches a freed block";
    assert s <= blocks[b].used & blocks[b].slots[s].data = request[t].digest
      & blocks[b].slots[s].first = request[t].extent.first
      & blocks[b].slots[s].length = request[t].extent.length
      "pin reaches an extent of other content";
    if blocks[b].slots[s].count = 0 | blocks[b].slots[s].count = CountLimit then
      reply(t, PinFailed);
    else
      blocks[b].slots[s].count := blocks[b].slots[s].count + 1;
      tasks[t].heldBlock := b;
      tasks[t].heldSlot := s;
      reply(t, PinDone);
    endif;

  -- Eight sectors take a block of their own, fewer go into the open block or a new one
  case MapAllocate:
    length := request[t].length;
    if length = SectorsPerBlock then
      if ringSize = 0 then
        reply(t, RingEmpty);
      else
        b := popBlock();
        startBlock(b, Closed);
        giveSlot(t, b, length);
      endif;
    elsif openBlock != 0 & blocks[openBlock].used < SlotsPerBlock
          & blocks[openBlock].fill + length <= SectorsPerBlock then
      giveSlot(t, openBlock, length);
    else
      if openBlock != 0 then
        closeBlock(openBlock);
      endif;
      if ringSize = 0 then
        reply(t, RingEmpty);
      else
        b := popBlock();
        startBlock(b, Open);
        openBlock := b;
        giveSlot(t, b, length);
      endif;
    endif;

  case MapDecrement:
    b := request[t].extent.block;
    s := request[t].extent.slot;
    assert blocks[b].state != Free & s <= blocks[b].used "decrement of a freed extent";
    assert blocks[b].slots[s].live & blocks[b].slots[s].count > 0 "decrement of a dead extent";
    blocks[b].slots[s].count := blocks[b].slots[s].count - 1;
    if tasks[t].owedBlock = b & tasks[t].owedSlot = s then
      tasks[t].owedBlock := 0;
      undefine tasks[t].owedSlot;
    else
      error "decrement the task does not owe";
    endif;
    reply(t, Count);
    response[t].zero := blocks[b].slots[s].count = 0;
    response[t].location := blocks[b].slots[s].location;
    if LiveClearedByDecrement & blocks[b].slots[s].count = 0 & blocks[b].slots[s].length < SectorsPerBlock then
      blocks[b].slots[s].live := false;
    endif;

  case MapSetLocation:
    b := request[t].extent.block;
    s := request[t].extent.slot;
    blocks[b].slots[s].location := request[t].location;
    reply(t, Ack);

  case MapClearLive:
    b := request[t].extent.block;
    s := request[t].extent.slot;
    assert blocks[b].state != Free "live bit cleared in a freed block";
    assert blocks[b].slots[s].count = 0 "live bit cleared on a counted extent";
    clearLive(b, s);
    reply(t, Ack);

  case MapFreePush:
    b := request[t].extent.block;
    assert blocks[b].state = Closed & blocks[b].used = 1 "raw free of a packed block";
    pushBlock(b);
    reply(t, Ack);

  -- A failed write gives back its extent and the count that came with it
  case MapGiveBack:
    b := request[t].extent.block;
    s := request[t].extent.slot;
    assert tasks[t].heldBlock = b & tasks[t].heldSlot = s & blocks[b].slots[s].count = 1
      "give-back of an extent the task does not hold";
    blocks[b].slots[s].count := 0;
    tasks[t].heldBlock := 0;
    undefine tasks[t].heldSlot;
    if WriteFailureFreesBlock then
      if blocks[b].state = Open then
        openBlock := 0;
      endif;
      for r: Slot do
        if r <= blocks[b].used then
          blocks[b].slots[r].live := false;
        endif;
      endfor;
      pushBlock(b);
    else
      clearLive(b, s);
    endif;
    reply(t, Ack);

  else
    error "map request not served by the map";
  endswitch;
end;

-- Back end: a write of one extent's sectors may fail after its retries

rule "backend serves"
  allCreated() & requestValid[t] & request[t].server = ToBackend
==>
var op: RequestOp;
    e: Extent;
    data: Data;
begin
  op := request[t].op;
  e := request[t].extent;
  assert blocks[e.block].state != Free "back end touches a freed block";
  assert e.slot <= blocks[e.block].used & blocks[e.block].slots[e.slot].live
    & blocks[e.block].slots[e.slot].first = e.first & blocks[e.block].slots[e.slot].length = e.length
    "back end touches sectors of no live extent";
  switch op
  case BackendWriteOp:
    blocks[e.block].slots[e.slot].data := request[t].data;
    reply(t, WriteDone);
  case BackendReadOp:
    data := blocks[e.block].slots[e.slot].data;
    reply(t, ReadDone);
    response[t].data := data;
  else
    error "backend request not served by the back end";
  endswitch;
end;

rule "backend write fails three times"
  allCreated() & requestValid[t] & request[t].server = ToBackend & request[t].op = BackendWriteOp
  & (Family = 0 | Family = 2)
==>
begin
  reply(t, WriteFailed);
end;

endruleset;

rule "at rest"
  atRest()
==>
begin
end;

-- Invariants

function l2pRefs(b: Block; s: Slot): 0..LbaCount;
var n: 0..LbaCount;
begin
  n := 0;
  for l: Lba do
    if l2p[l].mapped & l2p[l].extent.block = b & l2p[l].extent.slot = s then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function taskRefs(b: Block; s: Slot): 0..2 * TaskCount;
var n: 0..2 * TaskCount;
begin
  n := 0;
  for t: TaskId do
    if tasks[t].phase != Idle & tasks[t].phase != Done then
      if tasks[t].heldBlock = b & tasks[t].heldSlot = s then n := n + 1; endif;
      if tasks[t].owedBlock = b & tasks[t].owedSlot = s then n := n + 1; endif;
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

invariant "count equals L2P references plus pins, allocations and pending decrements"
  forall b: Block do forall s: Slot do
    (blocks[b].state != Free & s <= blocks[b].used)
      -> blocks[b].slots[s].count = l2pRefs(b, s) + taskRefs(b, s)
  endforall endforall;

invariant "L2P names only live extents of allocated blocks, with their own sectors"
  forall l: Lba do
    l2p[l].mapped ->
      (blocks[l2p[l].extent.block].state != Free
       & l2p[l].extent.slot <= blocks[l2p[l].extent.block].used
       & blocks[l2p[l].extent.block].slots[l2p[l].extent.slot].live
       & blocks[l2p[l].extent.block].slots[l2p[l].extent.slot].first = l2p[l].extent.first
       & blocks[l2p[l].extent.block].slots[l2p[l].extent.slot].length = l2p[l].extent.length)
  endforall;

invariant "the index never names a freed extent or other content"
  forall i: IndexEntryId do
    index[i].valid ->
      (blocks[index[i].extent.block].state != Free
       & index[i].extent.slot <= blocks[index[i].extent.block].used
       & blocks[index[i].extent.block].slots[index[i].extent.slot].data = index[i].digest
       & blocks[index[i].extent.block].slots[index[i].extent.slot].first = index[i].extent.first
       & blocks[index[i].extent.block].slots[index[i].extent.slot].length = index[i].extent.length)
  endforall;

invariant "no sector given to two live extents"
  forall b: Block do forall s: Slot do forall r: Slot do
    (blocks[b].state != Free & s < r & r <= blocks[b].used
     & blocks[b].slots[s].live & blocks[b].slots[r].live)
      -> (blocks[b].slots[s].first + blocks[b].slots[s].length <= blocks[b].slots[r].first
          | blocks[b].slots[r].first + blocks[b].slots[r].length <= blocks[b].slots[s].first)
  endforall endforall endforall;

invariant "extents lie below the fill pointer"
  forall b: Block do forall s: Slot do
    (blocks[b].state != Free & s <= blocks[b].used)
      -> blocks[b].slots[s].first + blocks[b].slots[s].length <= blocks[b].fill
  endforall endforall;

invariant "free ring and free blocks agree"
  forall b: Block do (blocks[b].state = Free) = inRing(b) endforall;

invariant "the open block is never on the free ring"
  (openBlock != 0 -> blocks[openBlock].state = Open)
  & forall b: Block do blocks[b].state = Open -> openBlock = b endforall;

invariant "at most one digest owner"
  forall t: TaskId do forall u: TaskId do
    (t < u & digestOwner(t) & digestOwner(u)) -> tasks[t].digestKey != tasks[u].digestKey
  endforall endforall;

invariant "at most one index entry per digest"
  forall i: IndexEntryId do forall j: IndexEntryId do
    (i < j & index[i].valid & index[j].valid) -> index[i].digest != index[j].digest
  endforall endforall;

invariant "at rest a slot is live exactly while it is counted"
  atRest() -> forall b: Block do forall s: Slot do
    (blocks[b].state != Free & s <= blocks[b].used)
      -> (blocks[b].slots[s].live = (blocks[b].slots[s].count > 0))
  endforall endforall;

invariant "at rest the index names only live extents"
  atRest() -> forall i: IndexEntryId do
    index[i].valid -> blocks[index[i].extent.block].slots[index[i].extent.slot].live
  endforall;

invariant "at rest every block is free, open or closed with a live extent"
  atRest() -> forall b: Block do
    blocks[b].state = Closed -> anyLive(b)
  endforall;
